[tasks]
order
reset handshake
flush handshake
settle handshake

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
order: read_slang --top cpg_fifo_async_fv -G WIDTH=1 cpg_sync.v cpg_fifo_async.v cpg_fifo_async_fv.sv
order: prep -top cpg_fifo_async_fv
reset: read_slang --top cpg_fifo_async_reset_fv -G CHECK=0 cpg_sync.v cpg_fifo_async.v cpg_fifo_async_reset_fv.sv
# The flush task runs on a two-entry FIFO to keep the proof short. The
# handshake does not depend on the depth.
flush: read_slang --top cpg_fifo_async_reset_fv -G CHECK=1 -G DEPTH_LOG2=1 cpg_sync.v cpg_fifo_async.v cpg_fifo_async_reset_fv.sv
settle: read_slang --top cpg_fifo_async_reset_fv -G CHECK=2 cpg_sync.v cpg_fifo_async.v cpg_fifo_async_reset_fv.sv
handshake: prep -top cpg_fifo_async_reset_fv

[files]
../../rtl/cpg_sync.v
../../rtl/cpg_fifo_async.v
cpg_fifo_async_fv.sv
cpg_fifo_async_reset_fv.sv
