# Mutant M016 changes the target that the lookup reads in a cycle with no
# grant. Such a read leaves the RAM disabled and is never answered, so the
# design is proved equal to the mutant once the present flag is qualified by
# its valid bit and the RAM address by the read enable.
[gold]
read_verilog -sv -I../../../rtl ../../../rtl/cpg_gen_arbiter.v ../../../rtl/cpg_pred_lookup.v m016_wrap.v
prep -flatten -top cpg_m016_wrap

[gate]
exec -expect-return 0 -- python3 apply_row.py M016 build/formal/mutants/m016_gate.v
read_verilog -sv -I../../../rtl ../../../rtl/cpg_gen_arbiter.v ../../../build/formal/mutants/m016_gate.v m016_wrap.v
prep -flatten -top cpg_m016_wrap

[match *]
gold-nomatch u_lookup.*
gold-nomatch rsp_*
gold-nomatch rd_*

[collect *]
group *

[strategy sat]
use sat
depth 6
