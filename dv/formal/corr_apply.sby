# A correction is applied once per run and table value, in the run it names,
# once due, and a due one is applied within a block. One channel of three and
# one (seq, run) pair chosen by the solver are followed, with free commands,
# table writes, lookup answers, halts and turn timing after a reset at the
# start. The harness keeps the channel's stored SEEN and SEQ by the rules and
# checks every decision and write-back of the lane against them.
# once: unbounded, by k-induction at depth 24 with invariants that tie the
# stored word, the turn in flight and the table answer to the harness.
# due: the same, and at most one block ends while the followed entry is due, of
# the channel's run and not applied, counted from its last write or the
# channel's START, and likewise from the lane's last answer (the checker's
# form). Unbounded, by k-induction at depth 24.
# The MAC program is cut: it ends after any number of cycles, so its results
# and timing are left out, and so are segments, commands' own checks and the
# running context.
[tasks]
once
due

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
once: read_slang --top cpg_corr_apply_fv -I . -G NUM_CH=3 -G CH_AW=2 cpg_ram_sp.v cpg_corr_mac.v cpg_corr_prep.v cpg_corr_apply_fv.sv
due: read_slang --top cpg_corr_apply_fv -I . -G NUM_CH=3 -G CH_AW=2 -G RESPONSE=1 cpg_ram_sp.v cpg_corr_mac.v cpg_corr_prep.v cpg_corr_apply_fv.sv
prep -top cpg_corr_apply_fv
flatten
# the MAC program ends after a free number of cycles
cutpoint cpg_corr_apply_fv/u_dut.mac_done_reg
memory_map
opt -full
setundef -anyseq

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_corr_defs.vh
../../rtl/cpg_ram_defs.vh
../../rtl/cpg_ram_sp.v
../../rtl/cpg_corr_mac.v
../../rtl/cpg_corr_prep.v
cpg_corr_apply_fv.sv
