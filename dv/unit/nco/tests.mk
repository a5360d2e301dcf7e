# Open-loop carrier NCO integration against the exact polynomial over one second
TESTS += nco_precision
nco_precision_FILES := dv/unit/nco/files.f
nco_precision_TOP := tb_nco_precision
nco_precision_SEED := 1
