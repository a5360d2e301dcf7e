`verilator_config

// The clock gate model is a latch by design; elaboration black-boxes it
lint_off -rule LATCH -file "*/rtl/cpg_clock_gate.v"

// The bus re-synchronizes the core reset for the gates on its AXI ports, so
// that net is both a synchronous reset and an asynchronous clear
lint_off -rule SYNCASYNCNET -file "*/rtl/cpg_reset_sync.v" -match "*u_core_reset_sync.chain_reg*"
