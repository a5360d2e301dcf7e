# Mutant M032 widens a zero pad that the assignment truncates again, so the
# expression (and with it cpg_acqmf_nco) is unchanged for every input.
[gold]
read_verilog -sv m032_gold.v
prep -top sec_word_expr

[gate]
read_verilog -sv m032_gate.v
prep -top sec_word_expr

[strategy sat]
use sat
