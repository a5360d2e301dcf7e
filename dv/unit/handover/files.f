+incdir+../../../rtl
../../../rtl/cpg_gen_nco_jump.v
../../../rtl/cpg_chan_ff_rate.v
../../../rtl/cpg_chan_ff_seg.v
../../../rtl/cpg_chan_ff_acc.v
../../../rtl/cpg_chan_ff.v
../../checkers/cpg_chan_ff_chk.sv
tb_handover.sv
