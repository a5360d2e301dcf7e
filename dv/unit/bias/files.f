tb_bias.sv
