// Testbench for the synchronizers and the clock gate
`timescale 1ns / 1ps

module tb_lib_sync;

  integer        errors;
  integer        cycles;
  integer        total_cycles;
  integer        gated_pulses;
  integer        expected_pulses;
  integer        async_resets;
  reg            clk;
  reg            rst_n;

  // Bit synchronizers
  reg      [2:0] wide_d;
  wire     [2:0] wide_q;
  reg            deep_d;
  wire           deep_q;
  logic    [2:0] wide_history    [$];
  logic          deep_history    [$];

  // Reset synchronizers
  reg            rst_n_in;
  wire           rst_n_out2;
  wire           rst_n_out3;
  wire     [1:0] rst_n_copies2;
  wire     [2:0] rst_n_copies3;
  integer        release_edges;

  // Clock gate
  reg            enable;
  reg            test_enable;
  wire           gated_clk;
  realtime       last_rise;
  realtime       last_fall;

  cpg_sync #(
      .WIDTH      (3),
      .STAGES     (2),
      .RESET_VALUE(3'b101)
  ) u_sync_wide (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (wide_d),
      .q    (wide_q)
  );

  cpg_sync #(
      .WIDTH      (1),
      .STAGES     (3),
      .RESET_VALUE(1'b1)
  ) u_sync_deep (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (deep_d),
      .q    (deep_q)
  );

  cpg_reset_sync #(
      .STAGES(2)
  ) u_reset_sync2 (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out2)
  );

  cpg_reset_sync #(
      .STAGES(3)
  ) u_reset_sync3 (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out3)
  );

  cpg_reset_sync #(
      .STAGES (2),
      .OUTPUTS(2)
  ) u_reset_sync2_copies (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_copies2)
  );

  cpg_reset_sync #(
      .STAGES (3),
      .OUTPUTS(3)
  ) u_reset_sync3_copies (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_copies3)
  );

  cpg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .gated_clk  (gated_clk)
  );

  task automatic fail(input string message);
    errors = errors + 1;
    $error("%s", message);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) last_rise = $realtime;
  always @(negedge clk) last_fall = $realtime;

  // Bit synchronizers: q is d delayed by the stage count, reset value while in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      wide_history = {3'b101, 3'b101};
      deep_history = {1'b1, 1'b1, 1'b1};
    end else begin
      if (wide_q !== wide_history[0]) begin
        fail($sformatf("wide sync %b, expected %b", wide_q, wide_history[0]));
      end
      if (deep_q !== deep_history[0]) begin
        fail($sformatf("deep sync %b, expected %b", deep_q, deep_history[0]));
      end
      void'(wide_history.pop_front());
      void'(deep_history.pop_front());
      wide_history.push_back(wide_d);
      deep_history.push_back(deep_d);
    end
    wide_d <= 3'($urandom);
    deep_d <= 1'($urandom);
  end

  // Reset synchronizers: release after exactly the stage count of edges
  always @(posedge clk) begin
    if (!rst_n_in) begin
      release_edges = 0;
    end else begin
      if (rst_n_out2 !== (release_edges >= 2)) begin
        fail($sformatf("2-stage reset sync %b after %0d edges", rst_n_out2, release_edges));
      end
      if (rst_n_out3 !== (release_edges >= 3)) begin
        fail($sformatf("3-stage reset sync %b after %0d edges", rst_n_out3, release_edges));
      end
      if (rst_n_copies2 !== {2{release_edges >= 2}}) begin
        fail($sformatf("2-stage outputs %b after %0d edges", rst_n_copies2, release_edges));
      end
      if (rst_n_copies3 !== {3{release_edges >= 3}}) begin
        fail($sformatf("3-stage outputs %b after %0d edges", rst_n_copies3, release_edges));
      end
      release_edges = release_edges + 1;
    end
  end

  // Assertion reaches the output at once, between clock edges
  always @(negedge rst_n_in) begin
    async_resets = async_resets + 1;
    #0.001;
    if (rst_n_out2 !== 1'b0 || rst_n_out3 !== 1'b0) begin
      fail("reset sync output not low right after the input fell");
    end
    if (rst_n_copies2 !== 2'b00 || rst_n_copies3 !== 3'b000) begin
      fail($sformatf("copies %b and %b not low after the fall", rst_n_copies2, rst_n_copies3));
    end
  end

  // Copies agree with output 0 after every change, between edges too
  always @(rst_n_copies2 or rst_n_copies3) begin
    #0.001;
    if (rst_n_copies2 !== {2{rst_n_copies2[0]}} || rst_n_copies3 !== {3{rst_n_copies3[0]}}) begin
      fail($sformatf("reset sync copies disagree: %b and %b", rst_n_copies2, rst_n_copies3));
    end
  end

  // Clock gate: a pulse for each cycle enabled just before the rising edge,
  // and edges only where the clock has them
  always @(posedge clk) begin
    if (enable === 1'b1 || test_enable === 1'b1) expected_pulses = expected_pulses + 1;
  end

  always @(posedge gated_clk) begin
    gated_pulses = gated_pulses + 1;
    if (!clk || $realtime != last_rise) fail("gated clock rose away from a clock edge");
  end

  always @(negedge gated_clk) begin
    if (clk || $realtime != last_fall) fail("gated clock fell away from a clock edge");
  end

  // Enables and the reset input change at random points, never on an edge
  initial begin
    enable = 1'b0;
    test_enable = 1'b0;
    forever begin
      repeat ($urandom_range(1, 6)) @(clk);
      #(0.25 + $urandom_range(0, 45) / 10.0);
      if ($urandom_range(0, 3) == 0) test_enable = ~test_enable;
      else enable = ~enable;
    end
  end

  initial begin
    rst_n_in = 1'b0;
    forever begin
      repeat ($urandom_range(2, 40)) @(clk);
      #(0.25 + $urandom_range(0, 45) / 10.0);
      rst_n_in = ~rst_n_in;
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = 20000;
    errors = 0;
    gated_pulses = 0;
    expected_pulses = 0;
    async_resets = 0;
    release_edges = 0;
    rst_n = 1'b0;
    wide_d = '0;
    deep_d = 1'b0;
    for (cycles = 0; cycles < total_cycles; cycles++) begin
      @(posedge clk);
      if (cycles % 97 == 3) rst_n <= 1'b0;
      else rst_n <= 1'b1;
    end
    #1;
    if (gated_pulses != expected_pulses) begin
      fail($sformatf("%0d gated pulses, expected %0d", gated_pulses, expected_pulses));
    end
    if (async_resets < 10) fail("too few reset sync assertions");
    $display("gated pulses %0d, reset sync assertions %0d", gated_pulses, async_resets);
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule
