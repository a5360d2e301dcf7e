// Testbench for the RAM wrappers on the macro path
`timescale 1ns / 1ps

module tb_ram_tiles;

  localparam AGENTS = 13;

  integer cycles;
  integer busy_pct;
  integer window_base;
  reg     clk;
  integer errors      [AGENTS];
  integer reads       [AGENTS];
  integer checked     [AGENTS];

  ram_tiles_agent #(
      .WIDTH    (89),
      .DEPTH    (128),
      .ADDR_W   (7),
      .TWO_PORTS(0)
  ) u_sp_89x128 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[0]),
      .reads      (reads[0]),
      .checked    (checked[0])
  );

  ram_tiles_agent #(
      .WIDTH    (64),
      .DEPTH    (7296),
      .ADDR_W   (13),
      .TWO_PORTS(0)
  ) u_sp_64x7296 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[1]),
      .reads      (reads[1]),
      .checked    (checked[1])
  );

  ram_tiles_agent #(
      .WIDTH    (1382),
      .DEPTH    (16),
      .ADDR_W   (4),
      .TWO_PORTS(0)
  ) u_sp_1382x16 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[2]),
      .reads      (reads[2]),
      .checked    (checked[2])
  );

  ram_tiles_agent #(
      .WIDTH    (530),
      .DEPTH    (36),
      .ADDR_W   (6),
      .TWO_PORTS(0)
  ) u_sp_530x36 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[3]),
      .reads      (reads[3]),
      .checked    (checked[3])
  );

  ram_tiles_agent #(
      .WIDTH    (32),
      .DEPTH    (864),
      .ADDR_W   (10),
      .TWO_PORTS(0)
  ) u_sp_32x864 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[4]),
      .reads      (reads[4]),
      .checked    (checked[4])
  );

  ram_tiles_agent #(
      .WIDTH    (64),
      .DEPTH    (64),
      .ADDR_W   (6),
      .TWO_PORTS(0)
  ) u_sp_64x64 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[5]),
      .reads      (reads[5]),
      .checked    (checked[5])
  );

  ram_tiles_agent #(
      .WIDTH    (16),
      .DEPTH    (20460),
      .ADDR_W   (15),
      .TWO_PORTS(1)
  ) u_1r1w_16x20460 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[6]),
      .reads      (reads[6]),
      .checked    (checked[6])
  );

  ram_tiles_agent #(
      .WIDTH    (32),
      .DEPTH    (576),
      .ADDR_W   (10),
      .TWO_PORTS(1)
  ) u_1r1w_32x576 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[7]),
      .reads      (reads[7]),
      .checked    (checked[7])
  );

  ram_tiles_agent #(
      .WIDTH    (256),
      .DEPTH    (152),
      .ADDR_W   (8),
      .TWO_PORTS(1)
  ) u_1r1w_256x152 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[8]),
      .reads      (reads[8]),
      .checked    (checked[8])
  );

  ram_tiles_agent #(
      .WIDTH    (192),
      .DEPTH    (36),
      .ADDR_W   (6),
      .TWO_PORTS(1)
  ) u_1r1w_192x36 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[9]),
      .reads      (reads[9]),
      .checked    (checked[9])
  );

  ram_tiles_agent #(
      .WIDTH    (16),
      .DEPTH    (2046),
      .ADDR_W   (11),
      .TWO_PORTS(1)
  ) u_1r1w_16x2046 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[10]),
      .reads      (reads[10]),
      .checked    (checked[10])
  );

  ram_tiles_agent #(
      .WIDTH    (128),
      .DEPTH    (72),
      .ADDR_W   (7),
      .TWO_PORTS(1)
  ) u_1r1w_128x72 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[11]),
      .reads      (reads[11]),
      .checked    (checked[11])
  );

  ram_tiles_agent #(
      .WIDTH    (64),
      .DEPTH    (64),
      .ADDR_W   (6),
      .TWO_PORTS(1)
  ) u_1r1w_64x64 (
      .clk        (clk),
      .busy_pct   (busy_pct),
      .window_base(window_base),
      .errors     (errors[12]),
      .reads      (reads[12]),
      .checked    (checked[12])
  );

  // Macro count, from +macro_models
  cpg_macro_census_chk u_census ();

  `include "ram_tiles_run.svh"

endmodule
