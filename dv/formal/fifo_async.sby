[tasks]
order
reset

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
order: read_slang --top cpg_fifo_async_fv -G WIDTH=1 cpg_sync.v cpg_fifo_async.v cpg_fifo_async_fv.sv
order: prep -top cpg_fifo_async_fv
reset: read_slang --top cpg_fifo_async_reset_fv cpg_sync.v cpg_fifo_async.v cpg_fifo_async_reset_fv.sv
reset: prep -top cpg_fifo_async_reset_fv

[files]
../../rtl/cpg_sync.v
../../rtl/cpg_fifo_async.v
cpg_fifo_async_fv.sv
cpg_fifo_async_reset_fv.sv
