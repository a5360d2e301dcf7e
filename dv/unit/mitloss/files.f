tb_mitloss.sv
