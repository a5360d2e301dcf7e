`verilator_config

// The clock gate model is a latch by design; elaboration black-boxes it
lint_off -rule LATCH -file "*/rtl/cpg_clock_gate.v"
