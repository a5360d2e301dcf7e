// The lane testbench on the L1/L5 build
module tb_corr_l5;

  tb_corr #(.L5_EN(1)) u_tb ();

endmodule
