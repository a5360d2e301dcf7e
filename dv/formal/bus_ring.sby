# The ring table, with the table RAM replaced by a model that keeps one entry
# chosen by the solver. Every write of that entry after the reset sweep comes
# from an operation on its ring. A commit without error moves TAIL (writer) by
# one or HEAD (reader) by its count, wrapping at SIZE, and clears BUSY. A
# commit with an error clears ENABLE and BUSY, sets STOPPED and RESP, keeps
# both pointers and raises the stop event. A lookup is taken only by reserving
# an enabled, idle ring that is not stopped, so after a stop nothing is taken
# or committed until software enables the ring again. Register writes keep
# BUSY and move the hardware pointer only while the ring is disabled and idle.
# A ring move of an input ring sets HEAD to TAIL and nothing else, whatever
# ENABLE and STOPPED, and marks a ring that is BUSY so that the read's commit
# keeps HEAD (or stops the ring on an error); a move of any other id writes
# nothing. The TAIL wake pulses exactly after an applied TAIL write of a
# prediction ring.
# The entry keeps HEAD and TAIL below SIZE, and a commit in the table never
# names an invalid ring.
# The reader and the writer are assumed to commit only a ring they hold a taken
# transfer of. The reader's transfers proof shows, without a bound, that each
# commit belongs to a taken request whose beats have all arrived, and the
# writer's commit proof shows the same for records and their write responses.
# Left out: register read data, lookup addresses, burst splits and the L1/L5
# table size. Unbounded, by k-induction at depth 4.
[tasks]
table

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top cpg_bus_ring_fv -I . cpg_ram_sp_watch_fv.sv cpg_bus_ring.v cpg_bus_ring_fv.sv
prep -top cpg_bus_ring_fv

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_bus_defs.vh
../../rtl/cpg_bus_ring.v
cpg_ram_sp_watch_fv.sv
cpg_bus_ring_fv.sv
