tb_nco_precision.sv
