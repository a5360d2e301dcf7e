# Sequence and run numbers of the channel state machines. One channel is
# followed, with free commits, status words and time breaks after a reset at
# the start, and a lane model that acts on its lookup's entry while at most 83
# entries have been written since. 3 and 4 channels, unbounded by k-induction.
[tasks]
ch3
ch4

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
ch3: read_slang --top cpg_chan_seq_fv -I . -G NUM_CH=3 cpg_chan_state.v cpg_chan_seq_fv.sv
ch4: read_slang --top cpg_chan_seq_fv -I . -G NUM_CH=4 cpg_chan_state.v cpg_chan_seq_fv.sv
prep -top cpg_chan_seq_fv
flatten
memory_map
opt -full
# Reads past the followed channel's slice are free, and never used
setundef -anyseq

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_chan_defs.vh
../../rtl/cpg_chan_state.v
cpg_chan_seq_fv.sv
