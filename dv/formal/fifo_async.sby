[tasks]
order

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --top cpg_fifo_async_fv -G WIDTH=1 cpg_sync.v cpg_fifo_async.v cpg_fifo_async_fv.sv
prep -top cpg_fifo_async_fv

[files]
../../rtl/cpg_sync.v
../../rtl/cpg_fifo_async.v
cpg_fifo_async_fv.sv
