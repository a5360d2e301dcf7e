# Register header compiles and matches the specification's addresses
TESTS += regs_header
regs_header_FILES := dv/unit/regs/files.f
regs_header_TOP := tb_regs
regs_header_SEED := 1
