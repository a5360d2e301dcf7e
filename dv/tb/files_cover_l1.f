-F files_l1.f
cpg_tb_cover.sv
