+incdir+../../../rtl
../../../rtl/cpg_ram_sp.v
../../../rtl/cpg_chan_mbox.v
../../../rtl/cpg_chan_state.v
../../../rtl/cpg_chan.v
../../checkers/cpg_chan_chk.sv
tb_chan.sv
