# The aiding words, with one channel followed from the ports. The first use of
# the channel at or after the block of its last aid gets the aid's word, later
# uses get it as the word in force, and no use before the block gets it. A
# command or a time break ends the aid, and the AIDING status follows. The
# other channels' requests are free. Both builds' channel counts, unbounded by
# k-induction.
[tasks]
l1 ch24
l1l5 ch36

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
ch24: read_slang --top cpg_loop_aiding_fv -I . -G NUM_CH=24 cpg_loop_aiding.v cpg_loop_aiding_fv.sv
ch36: read_slang --top cpg_loop_aiding_fv -I . -G NUM_CH=36 cpg_loop_aiding.v cpg_loop_aiding_fv.sv
prep -top cpg_loop_aiding_fv
# the channel arrays as flops, which the solver handles far faster
memory_map
opt -full

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_loop_aiding.v
cpg_loop_aiding_fv.sv
