tb_model.sv
