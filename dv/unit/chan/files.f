+incdir+../../../rtl
+incdir+../common
../../../rtl/cpg_ram_sp.v
../../../rtl/cpg_gen_nco_jump.v
../../../rtl/cpg_chan_ff_rate.v
../../../rtl/cpg_chan_ff_seg.v
../../../rtl/cpg_chan_ff_acc.v
../../../rtl/cpg_chan_ff.v
../../../rtl/cpg_chan_mbox.v
../../../rtl/cpg_chan_state.v
../../../rtl/cpg_chan.v
../../checkers/cpg_chan_ff_chk.sv
../../checkers/cpg_chan_chk.sv
tb_chan.sv
