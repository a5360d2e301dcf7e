+incdir+../../../rtl
+incdir+.
../../../rtl/cpg_ram_sp.v
../../../rtl/cpg_fifo_sync.v
../../../rtl/cpg_bus_axil.v
../../../rtl/cpg_bus_global.v
../../../rtl/cpg_bus_ring.v
../../../rtl/cpg_bus_ring_port.v
../../../rtl/cpg_bus_rd.v
../../../rtl/cpg_bus_wr.v
../../../rtl/cpg_bus.v
../../checkers/cpg_fifo_sync_chk.sv
../../checkers/cpg_axi_chk.sv
../../checkers/cpg_axil_chk.sv
../../checkers/cpg_bus_chk.sv
bus_axi_mem.sv
bus_reg_stub.sv
tb_bus.sv
