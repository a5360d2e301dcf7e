# Mutant M013 changes the target that the table read takes in a cycle with no
# grant. Such a read is never answered, so the design is proved equal to the
# mutant once each response word is qualified by its valid bit.
[gold]
read_verilog -sv -I../../../rtl ../../../rtl/cpg_gen_arbiter.v ../../../rtl/cpg_gen_tcfg.v m013_wrap.v
prep -flatten -top cpg_m013_wrap
memory_map

[gate]
exec -expect-return 0 -- python3 apply_row.py M013 build/formal/mutants/m013_gate.v
read_verilog -sv -I../../../rtl ../../../rtl/cpg_gen_arbiter.v ../../../build/formal/mutants/m013_gate.v m013_wrap.v
prep -flatten -top cpg_m013_wrap
memory_map

# The response path and its control stay unmatched, so they are proved as one
# partition with the valid bits that qualify the data.
[match *]
gold-nomatch reset_seen_reg
gold-nomatch u_tcfg.grant*
gold-nomatch u_tcfg.u_arbiter.*
gold-nomatch u_tcfg.request
gold-nomatch u_tcfg.pipe_*
gold-nomatch u_tcfg.read_word
gold-nomatch u_tcfg.table_flat
gold-nomatch u_tcfg.target_all
gold-nomatch u_tcfg.i
gold-nomatch u_tcfg.rsp_data_reg
gold-nomatch u_tcfg.reg_read_pending_reg
gold-nomatch u_tcfg.reg_rsp_pending_reg
gold-nomatch u_tcfg.tcfg_*
gold-nomatch u_tcfg.reg_*
gold-nomatch reg_done
gold-nomatch reg_error
gold-nomatch reg_rdata
gold-nomatch req_ready
gold-nomatch rsp_*

[collect *]
group *_seen

# The table registers need a one-step check only, the response path needs PDR
[strategy sat]
use sat
depth 1
noapply cpg_m013_wrap.reg_seen

[strategy pdr]
use sby
engine abc pdr
xprop off
apply cpg_m013_wrap.reg_seen
