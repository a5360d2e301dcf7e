[tasks]
bursts

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top cpg_bus_rd_fv -I . cpg_fifo_sync.v cpg_bus_rd.v cpg_bus_rd_fv.sv
prep -top cpg_bus_rd_fv

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_bus_defs.vh
../../rtl/cpg_fifo_sync.v
../../rtl/cpg_bus_rd.v
cpg_bus_rd_fv.sv
