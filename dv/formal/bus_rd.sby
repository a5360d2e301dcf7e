# bursts: at most four bursts in flight and none across 4 KB, unbounded (PDR).
# Each client may have four requests in flight, each in a slot {client, index}
# of the reader. One slot chosen by the solver is followed in the other tasks.
# transfers: every burst belongs to one request and stays within one part of
# it, each beat reaches the client of its burst (and no other) one cycle later
# with its data, the last beat of every request is marked last, and a request
# commits once, after its last beat, in the order the requests finished, with
# the count it was given and its first error. Unbounded, by k-induction at
# depth 2 with invariants that tie the harness queues to the issue queue, the
# address generator, the tracker and the commit queue, and the held slots to
# the reader's slots of each client.
# addr: the followed slot's bursts start at the next address of the current
# part (HEAD's entry, then BASE after the ring's end). Unbounded, by
# k-induction at depth 2, with the transfers invariants and those that tie
# the followed slot's next address and base to the issue queue and the
# address generator.
# Left out everywhere: the done pulse and count to the client and their order,
# refused and zero requests, and the fairness of the lookup arbitration. The
# unit tests check the dones.
[tasks]
bursts
transfers
addr

[options]
bursts: mode prove
transfers: mode prove
transfers: depth 2
addr: mode prove
addr: depth 2

[engines]
bursts: abc pdr
transfers: smtbmc bitwuzla
addr: smtbmc bitwuzla

[script]
bursts: read_slang --top cpg_bus_rd_fv -I . -G CHECK_DATA=0 -G CHECK_COMMIT=0 cpg_fifo_sync.v cpg_bus_ring_port.v cpg_bus_rd.v cpg_bus_rd_fv.sv
transfers: read_slang --top cpg_bus_rd_fv -I . -G CHECK_BURSTS=0 -G CHECK_ADDR=0 cpg_fifo_sync.v cpg_bus_ring_port.v cpg_bus_rd.v cpg_bus_rd_fv.sv
addr: read_slang --top cpg_bus_rd_fv -I . -G CHECK_BURSTS=0 -G CHECK_COMMIT=0 cpg_fifo_sync.v cpg_bus_ring_port.v cpg_bus_rd.v cpg_bus_rd_fv.sv
prep -top cpg_bus_rd_fv

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_bus_defs.vh
../../rtl/cpg_fifo_sync.v
../../rtl/cpg_bus_ring_port.v
../../rtl/cpg_bus_rd.v
cpg_bus_rd_fv.sv
