# The mitigation chain of one band: a count picked at random leaves once and
# in its place, each stage is given it with its own restart, switch and block
# start, and the gain and the applied state of each notch stage change only on
# a block start, switch or restart. The requantizer's step decision and the
# |z|^2 each notch stage decides on are cut to free values, which takes the
# products and sums out of the proof and covers every decision they can
# reach. Unbounded, by PDR.
[tasks]
order

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top cpg_fe_chain_fv -I . cpg_fe_blank.v cpg_fe_notch.v cpg_fe_notch_mult.v cpg_fe_requant.v cpg_fe_chain.v cpg_fe_chain_fv.sv
prep -top cpg_fe_chain_fv
# A renamed signal must stop the proof rather than drop its cut
select -assert-count 1 cpg_fe_chain_fv/u_dut.u_requant.step_down_reg
select -assert-count 1 cpg_fe_chain_fv/u_dut.u_requant.step_up_reg
select -assert-count 1 cpg_fe_chain_fv/u_dut.u_notch0.zmag_after
select -assert-count 1 cpg_fe_chain_fv/u_dut.u_notch1.zmag_after
cutpoint cpg_fe_chain_fv/u_dut.u_requant.step_down_reg cpg_fe_chain_fv/u_dut.u_requant.step_up_reg
cutpoint cpg_fe_chain_fv/u_dut.u_notch0.zmag_after cpg_fe_chain_fv/u_dut.u_notch1.zmag_after
# The notch stages' pipeline arrays are mapped to flops, because as memories
# their read ports reached the solver undriven and would be free values.
memory_map
opt -full

[files]
../../rtl/cpg_fe_mit_defs.vh
../../rtl/cpg_fe_blank.v
../../rtl/cpg_fe_notch.v
../../rtl/cpg_fe_notch_mult.v
../../rtl/cpg_fe_requant.v
../../rtl/cpg_fe_chain.v
cpg_fe_chain_fv.sv
