// Testbench for cpg_fifo_sync
`timescale 1ns / 1ps

module tb_lib_fifo_sync;

  localparam AGENTS = 3;

  string  test_name;
  integer transfers;
  integer max_cycles;
  integer cycles;
  integer resets;
  integer valid_pct;
  integer ready_pct;
  reg     clk;
  reg     rst_n;

  integer errors              [AGENTS];
  integer sent                [AGENTS];
  integer received            [AGENTS];
  integer received_since_reset[AGENTS];
  integer first_cycle_pushes  [AGENTS];
  logic   idle                [AGENTS];

  lib_fifo_sync_agent #(
      .WIDTH  (16),
      .DEPTH  (4),
      .COUNT_W(3)
  ) u_depth4 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .transfers           (transfers),
      .valid_pct           (valid_pct),
      .ready_pct           (ready_pct),
      .errors              (errors[0]),
      .sent                (sent[0]),
      .received            (received[0]),
      .received_since_reset(received_since_reset[0]),
      .first_cycle_pushes  (first_cycle_pushes[0]),
      .idle                (idle[0])
  );

  lib_fifo_sync_agent #(
      .WIDTH  (12),
      .DEPTH  (3),
      .COUNT_W(2)
  ) u_depth3 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .transfers           (transfers),
      .valid_pct           (valid_pct),
      .ready_pct           (ready_pct),
      .errors              (errors[1]),
      .sent                (sent[1]),
      .received            (received[1]),
      .received_since_reset(received_since_reset[1]),
      .first_cycle_pushes  (first_cycle_pushes[1]),
      .idle                (idle[1])
  );

  lib_fifo_sync_agent #(
      .WIDTH  (8),
      .DEPTH  (1),
      .COUNT_W(1)
  ) u_depth1 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .transfers           (transfers),
      .valid_pct           (valid_pct),
      .ready_pct           (ready_pct),
      .errors              (errors[2]),
      .sent                (sent[2]),
      .received            (received[2]),
      .received_since_reset(received_since_reset[2]),
      .first_cycle_pushes  (first_cycle_pushes[2]),
      .idle                (idle[2])
  );

  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog after %0d cycles", cycles);
    end
  end

  function automatic bit all_idle();
    all_idle = 1'b1;
    for (int i = 0; i < AGENTS; i++) all_idle &= idle[i];
  endfunction

  task automatic pulse_reset(input integer length);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    resets = resets + 1;
  endtask

  initial begin
    integer total_errors;
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("transfers=%d", transfers)) transfers = 4000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    cycles = 0;
    resets = 0;
    valid_pct = 50;
    ready_pct = 50;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Rates change every few hundred cycles so the FIFOs run full and empty
    fork
      begin
        while (!all_idle()) begin
          repeat ($urandom_range(100, 400)) @(posedge clk);
          valid_pct = $urandom_range(5, 100);
          ready_pct = $urandom_range(5, 100);
        end
      end
      begin
        if (test_name == "reset") begin
          repeat (20) begin
            repeat ($urandom_range(30, 300)) @(posedge clk);
            pulse_reset($urandom_range(1, 4));
          end
        end
      end
    join

    // Traffic must still flow after the last reset
    for (int i = 0; i < AGENTS; i++) begin
      if (transfers < sent[i] + 100) transfers = sent[i] + 100;
    end
    @(posedge clk);
    while (!all_idle()) @(posedge clk);
    repeat (4) @(posedge clk);

    total_errors = 0;
    for (int i = 0; i < AGENTS; i++) begin
      $display("agent %0d: sent %0d, received %0d, first-cycle pushes %0d", i, sent[i],
               received[i], first_cycle_pushes[i]);
      total_errors += errors[i];
      if (received_since_reset[i] < 100) begin
        $error("agent %0d: only %0d entries after the last reset", i, received_since_reset[i]);
        total_errors++;
      end
      if (test_name == "reset" && first_cycle_pushes[i] < resets) begin
        $error("agent %0d: %0d first-cycle pushes for %0d resets", i, first_cycle_pushes[i],
               resets);
        total_errors++;
      end
    end
    if (test_name != "traffic" && test_name != "reset") begin
      $error("unknown test %s", test_name);
      total_errors++;
    end
    $display("resets %0d, cycles %0d", resets, cycles);
    if (total_errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule
