[tasks]
ctab3 ctab
ctab4 ctab
mbox3 mbox
mbox4 mbox

[options]
mode prove

[engines]
abc pdr

[script]
ctab3: read_slang --top cpg_loop_ctab_fv -I . -G NUM_CH=3 cpg_ram_1r1w.v cpg_loop_ctab.v cpg_loop_ctab_fv.sv
ctab4: read_slang --top cpg_loop_ctab_fv -I . -G NUM_CH=4 cpg_ram_1r1w.v cpg_loop_ctab.v cpg_loop_ctab_fv.sv
mbox3: read_slang --top cpg_chan_mbox_fv -I . -G NUM_CH=3 cpg_ram_sp.v cpg_chan_mbox.v cpg_chan_mbox_fv.sv
mbox4: read_slang --top cpg_chan_mbox_fv -I . -G NUM_CH=4 cpg_ram_sp.v cpg_chan_mbox.v cpg_chan_mbox_fv.sv
ctab: prep -top cpg_loop_ctab_fv
mbox: prep -top cpg_chan_mbox_fv
# Undefined values become free values, so the proof holds whatever they are
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_ram_defs.vh
../../rtl/cpg_ram_1r1w.v
../../rtl/cpg_ram_sp.v
../../rtl/cpg_loop_ctab.v
../../rtl/cpg_chan_mbox.v
cpg_loop_ctab_fv.sv
cpg_chan_mbox_fv.sv
