[tasks]
depth4 d4
depth3 d3
depth2 d2

[options]
mode prove

[engines]
abc pdr

[script]
d4: read_slang --top cpg_fifo_sync_fv -G DEPTH=4 -G COUNT_W=3 cpg_fifo_sync.v cpg_fifo_sync_fv.sv
d3: read_slang --top cpg_fifo_sync_fv -G DEPTH=3 -G COUNT_W=2 cpg_fifo_sync.v cpg_fifo_sync_fv.sv
d2: read_slang --top cpg_fifo_sync_fv -G DEPTH=2 -G COUNT_W=2 cpg_fifo_sync.v cpg_fifo_sync_fv.sv
prep -top cpg_fifo_sync_fv

[files]
../../rtl/cpg_fifo_sync.v
cpg_fifo_sync_fv.sv
