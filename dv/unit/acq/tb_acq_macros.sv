// Macro census and read check in the acquisition testbench
bind tb_acq cpg_macro_census_chk u_macro_census ();

// reads of the macro kinds the census finds in the unit
bind fakeram7_2048x39 acq_macro_reads u_reads (
    .clk (clk),
    .read(ce_in && !we_in)
);
bind fakeram7_64x256 acq_macro_reads u_reads (
    .clk (clk),
    .read(ce_in && !we_in)
);
bind fakeregfile_128x64 acq_macro_reads u_reads (
    .clk (rclk),
    .read(ren_in)
);
