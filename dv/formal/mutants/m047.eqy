# Mutant M047 resets the registered copy of the tracker enable high instead of
# low. In the first cycle after reset no summary is registered and nothing is
# gathered or waiting, so either value leaves the same state, and from the
# next cycle on the copy follows the enable again.
[gold]
read_verilog -sv -I../../../rtl ../../../rtl/cpg_time_mit.v
prep -flatten -top cpg_time_mit

[gate]
exec -expect-return 0 -- python3 apply_row.py M047 build/formal/mutants/m047_gate.v
read_verilog -sv -I../../../rtl ../../../build/formal/mutants/m047_gate.v
prep -flatten -top cpg_time_mit

[match *]
gold-nomatch enable_reg

[collect *]
group *

[strategy sat]
use sat
depth 6
