# Copies of the reset synchronizer's last stage. With multiclock on, SymbiYosys
# runs clk2fflogic: the clock and the input are free on a global time step, so
# the input can fall, and rise again, anywhere between two edges as the pin
# can. async2sync would hold the input for a whole cycle and could not show a
# low pulse that ends before the next edge.
[tasks]
s2o2
s2o3
s3o2
s3o3

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
s2o2: read_slang --top cpg_reset_sync_fv -G STAGES=2 -G OUTPUTS=2 cpg_reset_sync.v cpg_reset_sync_fv.sv
s2o3: read_slang --top cpg_reset_sync_fv -G STAGES=2 -G OUTPUTS=3 cpg_reset_sync.v cpg_reset_sync_fv.sv
s3o2: read_slang --top cpg_reset_sync_fv -G STAGES=3 -G OUTPUTS=2 cpg_reset_sync.v cpg_reset_sync_fv.sv
s3o3: read_slang --top cpg_reset_sync_fv -G STAGES=3 -G OUTPUTS=3 cpg_reset_sync.v cpg_reset_sync_fv.sv
prep -top cpg_reset_sync_fv

[files]
../../rtl/cpg_reset_sync.v
cpg_reset_sync_fv.sv
