[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top cpg_bus_axil_fv -I . cpg_bus_axil.v cpg_bus_axil_fv.sv
prep -top cpg_bus_axil_fv

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_bus_defs.vh
../../rtl/cpg_bus_axil.v
cpg_bus_axil_fv.sv
