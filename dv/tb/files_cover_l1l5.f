-F files_l1l5.f
cpg_tb_cover.sv
