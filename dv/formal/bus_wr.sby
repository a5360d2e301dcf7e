# bursts: at most four bursts open and none across 4 KB, unbounded (PDR).
# The three clients tag their data and rings with their number.
# data: each W burst has the length of its AW burst and the beats of one
# client, for records of up to 40 beats. Unbounded, by k-induction at depth 6
# with invariants that tie the harness queues to the order queue, the write
# buffer and the response tracker.
# commit: a record commits once, after the responses of all its beats, with
# the error of any of them, for records of up to 40 beats. Unbounded, by
# k-induction at depth 3 with the data invariants and invariants that add up
# each client's beats answered, in flight and still to cut, tie the tracker's
# record-end flags and the commit queue to them, and keep the table port and
# the error flags consistent with the harness records.
# Data values other than the client tag in bit 0 and the address arithmetic
# past the 4 KB check are left out.
[tasks]
bursts
data data_group
commit commit_group

[options]
bursts: mode prove
data: mode prove
data: depth 6
commit: mode prove
commit: depth 3

[engines]
bursts: abc pdr
data: smtbmc yices
commit: smtbmc bitwuzla

[script]
bursts: read_slang --top cpg_bus_wr_fv -I . -G CHECK_DATA=0 -G CHECK_COMMIT=0 cpg_fifo_sync.v cpg_bus_ring_port.v cpg_bus_wr.v cpg_bus_wr_fv.sv
data_group: read_slang --top cpg_bus_wr_fv -I . -G CHECK_BURSTS=0 -G CHECK_COMMIT=0 cpg_fifo_sync.v cpg_bus_ring_port.v cpg_bus_wr.v cpg_bus_wr_fv.sv
commit_group: read_slang --top cpg_bus_wr_fv -I . -G CHECK_BURSTS=0 -G CHECK_DATA=0 cpg_fifo_sync.v cpg_bus_ring_port.v cpg_bus_wr.v cpg_bus_wr_fv.sv
prep -top cpg_bus_wr_fv

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_bus_defs.vh
../../rtl/cpg_fifo_sync.v
../../rtl/cpg_bus_ring_port.v
../../rtl/cpg_bus_wr.v
cpg_bus_wr_fv.sv
