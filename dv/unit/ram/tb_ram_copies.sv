// Testbench for the two-port RAM wrapper with copies of the read address
`timescale 1ns / 1ps

module tb_ram_copies;

  localparam AGENTS = 3;

  integer cycles;
  integer busy_pct;
  integer window_base;
  reg     clk;
  integer errors      [AGENTS];
  integer reads       [AGENTS];
  integer checked     [AGENTS];

  // 40 macro rows, five per copy
  ram_tiles_agent #(
      .WIDTH    (16),
      .DEPTH    (20460),
      .ADDR_W   (15),
      .TWO_PORTS(1),
      .RD_COPIES(8)
  ) u_1r1w_16x20460 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[0]),
      .reads      (reads[0]),
      .checked    (checked[0])
  );

  // 4 macro rows on 3 copies, so copy 0 has two rows
  ram_tiles_agent #(
      .WIDTH    (16),
      .DEPTH    (2046),
      .ADDR_W   (11),
      .TWO_PORTS(1),
      .RD_COPIES(3)
  ) u_1r1w_16x2046 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[1]),
      .reads      (reads[1]),
      .checked    (checked[1])
  );

  // At the flop limit, which reads copy 0
  ram_tiles_agent #(
      .WIDTH    (32),
      .DEPTH    (128),
      .ADDR_W   (7),
      .TWO_PORTS(1),
      .RD_COPIES(4)
  ) u_1r1w_32x128 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[2]),
      .reads      (reads[2]),
      .checked    (checked[2])
  );

  // Macro count, from +macro_models
  cpg_macro_census_chk u_census ();

  `include "ram_tiles_run.svh"

endmodule
