# A table value is applied at most once per run while the table holds it, in the
# run it names, once due, and a due one is applied within a block of its parity.
# One channel of three and one table value (SEQ, run and due block) chosen by the
# solver are followed, with free commands, table writes, lookup answers, halts
# and turn timing after a reset at the start. The harness keeps the channel's
# stored SEEN, SEQ and due block of each parity by the rules and checks every
# decision and write-back of the lane against them.
# once: unbounded, by k-induction at depth 24 with invariants that tie the
# stored word, the turn in flight and the table answer to the harness.
# due: the same, and at most one block of the followed parity ends while the
# table holds the followed value, due, of the channel's run and not applied since
# it was written, counted from its last write or the channel's START. The same
# holds for the value the lane's lookup last answered, counted from that answer
# (the checker's form). Applied means that the harness saw the lane decide to
# apply it, never the SEQ and block the lane stored. The table writes are assumed
# never to repeat the run and due block of the last entry applied from their
# parity in the run, which the loop keeps within the 2^32-block limit of the
# correlator specification. Unbounded, by k-induction at depth 24.
# The MAC program is cut: it ends after any number of cycles, so its results
# and timing are left out, and so are segments, commands' own checks and the
# running context.
[tasks]
once
due

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
once: read_slang --top cpg_corr_apply_fv -I . -G NUM_CH=3 -G CH_AW=2 cpg_ram_sp.v cpg_corr_mac.v cpg_corr_prep.v cpg_corr_apply_fv.sv
due: read_slang --top cpg_corr_apply_fv -I . -G NUM_CH=3 -G CH_AW=2 -G RESPONSE=1 cpg_ram_sp.v cpg_corr_mac.v cpg_corr_prep.v cpg_corr_apply_fv.sv
prep -top cpg_corr_apply_fv
flatten
# the MAC program ends after a free number of cycles
cutpoint cpg_corr_apply_fv/u_dut.mac_done_reg
memory_map
opt -full
setundef -anyseq

[files]
../../rtl/cpg_defs.vh
../../rtl/cpg_corr_defs.vh
../../rtl/cpg_ram_defs.vh
../../rtl/cpg_ram_sp.v
../../rtl/cpg_corr_mac.v
../../rtl/cpg_corr_prep.v
cpg_corr_apply_fv.sv
