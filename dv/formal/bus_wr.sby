# The burst shape closes by PDR. Data lengths and the commit rule do not close
# by PDR or induction within the budget, so they are bounded.
[tasks]
bursts
data data_group
commit commit_group

[options]
bursts: mode prove
data: mode bmc
data: depth 14
commit: mode bmc
commit: depth 14

[engines]
bursts: abc pdr
data: abc bmc3
commit: abc bmc3

[script]
bursts: read_slang --top cpg_bus_wr_fv -I . -G CHECK_DATA=0 -G CHECK_COMMIT=0 cpg_fifo_sync.v cpg_bus_wr.v cpg_bus_wr_fv.sv
data_group: read_slang --top cpg_bus_wr_fv -I . -G CHECK_BURSTS=0 -G CHECK_COMMIT=0 cpg_fifo_sync.v cpg_bus_wr.v cpg_bus_wr_fv.sv
commit_group: read_slang --top cpg_bus_wr_fv -I . -G MAX_BEATS=4 -G CHECK_BURSTS=0 -G CHECK_DATA=0 cpg_fifo_sync.v cpg_bus_wr.v cpg_bus_wr_fv.sv
prep -top cpg_bus_wr_fv

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_bus_defs.vh
../../rtl/cpg_fifo_sync.v
../../rtl/cpg_bus_wr.v
cpg_bus_wr_fv.sv
