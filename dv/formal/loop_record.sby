# The record path under a free bus that keeps the write client protocol. Every
# record that comes in is written, counted in RECORDS_LOST or still held, a
# record is dropped only with eight held, and every accepted record sends
# exactly eight beats, each within a few cycles when the bus takes them. The
# payload and the loss counts play no part. Both builds' channel counts,
# unbounded by k-induction.
[tasks]
l1 ch24
l1l5 ch36

[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
ch24: read_slang --top cpg_loop_record_fv -I . -G NUM_CH=24 cpg_ram_1r1w.v cpg_fifo_sync.v cpg_loop_record.v cpg_loop_record_fv.sv
ch36: read_slang --top cpg_loop_record_fv -I . -G NUM_CH=36 cpg_ram_1r1w.v cpg_fifo_sync.v cpg_loop_record.v cpg_loop_record_fv.sv
prep -top cpg_loop_record_fv

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_ram_defs.vh
../../rtl/cpg_ram_1r1w.v
../../rtl/cpg_fifo_sync.v
../../rtl/cpg_loop_record.v
cpg_loop_record_fv.sv
