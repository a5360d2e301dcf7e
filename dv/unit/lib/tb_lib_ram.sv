// Testbench for the RAM wrappers
`timescale 1ns / 1ps

module tb_lib_ram;

  localparam AGENTS = 4;

  integer cycles;
  integer busy_pct;
  reg     clk;
  integer errors    [AGENTS];
  integer reads     [AGENTS];
  integer collisions[AGENTS];
  integer past_end  [AGENTS];

  lib_ram_agent #(
      .WIDTH    (12),
      .DEPTH    (16),
      .ADDR_W   (4),
      .TWO_PORTS(0)
  ) u_sp16 (
      .clk       (clk),
      .busy_pct  (busy_pct),
      .errors    (errors[0]),
      .reads     (reads[0]),
      .collisions(collisions[0]),
      .past_end  (past_end[0])
  );

  lib_ram_agent #(
      .WIDTH    (7),
      .DEPTH    (12),
      .ADDR_W   (4),
      .TWO_PORTS(0)
  ) u_sp12 (
      .clk       (clk),
      .busy_pct  (busy_pct),
      .errors    (errors[1]),
      .reads     (reads[1]),
      .collisions(collisions[1]),
      .past_end  (past_end[1])
  );

  lib_ram_agent #(
      .WIDTH    (12),
      .DEPTH    (16),
      .ADDR_W   (4),
      .TWO_PORTS(1)
  ) u_1r1w16 (
      .clk       (clk),
      .busy_pct  (busy_pct),
      .errors    (errors[2]),
      .reads     (reads[2]),
      .collisions(collisions[2]),
      .past_end  (past_end[2])
  );

  lib_ram_agent #(
      .WIDTH    (7),
      .DEPTH    (12),
      .ADDR_W   (4),
      .TWO_PORTS(1)
  ) u_1r1w12 (
      .clk       (clk),
      .busy_pct  (busy_pct),
      .errors    (errors[3]),
      .reads     (reads[3]),
      .collisions(collisions[3]),
      .past_end  (past_end[3])
  );

  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  initial begin
    integer total_cycles;
    integer total_errors;
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = 20000;
    total_errors = 0;
    for (cycles = 0; cycles < total_cycles; cycles++) begin
      if (cycles % 500 == 0) busy_pct = $urandom_range(10, 100);
      @(posedge clk);
    end
    for (int i = 0; i < AGENTS; i++) begin
      $display("agent %0d: reads %0d, collisions %0d, past the end %0d", i, reads[i],
               collisions[i], past_end[i]);
      total_errors += errors[i];
      if (reads[i] < total_cycles / 10) begin
        $error("agent %0d: only %0d reads", i, reads[i]);
        total_errors++;
      end
    end
    if (collisions[2] == 0 || collisions[3] == 0) begin
      $error("no read of the address being written");
      total_errors++;
    end
    if (past_end[1] == 0 || past_end[3] == 0) begin
      $error("no read past the last word");
      total_errors++;
    end
    if (total_errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule
