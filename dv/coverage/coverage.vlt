`verilator_config

// Only the Verilog RTL is measured. The testbenches, checkers and cover points
// are all SystemVerilog, and a pattern on their folders would also match the
// RTL, which the file lists reach through them (dv/tb/../../rtl).
coverage_off -file "*.sv"
coverage_off -file "*.svh"
