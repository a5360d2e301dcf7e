// Testbench for cpg_gen_nco_jump
`timescale 1ns / 1ps

module tb_gen_jump;

  localparam SW = 590;
  // cycles from a jump entering to its result
  localparam LATENCY = 6;

  string          test_name;
  int             jumps;
  int             max_cycles;
  int             cycles;
  int             errors;
  int             checked;
  int             wraps_at_last;
  int             wraps;

  logic           clk;
  logic           rst_n;
  logic           in_valid;
  logic  [SW-1:0] in_state;
  logic  [  39:0] in_code_rate;
  logic  [  13:0] in_code_len;
  logic  [  10:0] in_steps;
  logic  [  15:0] in_tag;
  wire            out_valid;
  wire   [SW-1:0] out_state;
  wire            out_wrap;
  wire   [  15:0] out_tag;

  cpg_gen_nco_jump #(
      .TAG_W(16)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_state    (in_state),
      .in_code_rate(in_code_rate),
      .in_code_len (in_code_len),
      .in_steps    (in_steps),
      .in_tag      (in_tag),
      .out_valid   (out_valid),
      .out_state   (out_state),
      .out_wrap    (out_wrap),
      .out_tag     (out_tag)
  );

  task automatic fail(input string message);
    errors = errors + 1;
    $error("%s", message);
  endtask

  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // State word fields
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [95:0] phase;
    logic [63:0] freq_p;
    logic [63:0] freq_o;
    logic [63:0] rate_p;
    logic [63:0] rate_o;
    logic [31:0] jerk;
    logic [31:0] code_seg;
    logic [31:0] code_dll;
    logic [39:0] frac;
    logic [13:0] chip;
    logic [31:0] period;
    logic [10:0] sec_index;
    logic [22:0] pn;
    logic [21:0] spare;
  } nco_t;

  function automatic logic [SW-1:0] pack(nco_t s);
    return {
      s.spare,
      s.pn,
      s.sec_index,
      s.period,
      s.chip,
      s.frac,
      s.code_dll,
      s.code_seg,
      s.jerk,
      s.rate_o,
      s.rate_p,
      s.freq_o,
      s.freq_p,
      s.phase
    };
  endfunction

  // Per-sample steps of the NCO rules
  function automatic nco_t step_samples(nco_t s, logic [39:0] rate, logic [13:0] len, int n,
                                        output bit wrapped);
    logic [63:0] freq;
    logic [54:0] x;
    wrapped = 0;
    for (int k = 0; k < n; k++) begin
      freq = s.freq_p + s.freq_o;
      s.phase = s.phase + {{32{freq[63]}}, freq};
      s.freq_p = s.freq_p + 64'($signed(s.rate_p) >>> 8);
      s.freq_o = s.freq_o + 64'($signed(s.rate_o) >>> 8);
      x = {1'b0, s.chip, s.frac} + 55'(rate);
      if (x >= {1'b0, len, 40'd0}) begin
        x = x - {1'b0, len, 40'd0};
        s.period = s.period + 1;
        wrapped = 1;
      end
      s.chip = x[53:40];
      s.frac = x[39:0];
    end
    return s;
  endfunction

  // F = F_p + F_o must not leave the signed 64-bit range over the jump
  function automatic bit frequency_in_range(nco_t s, int n);
    logic signed [127:0] f0 = 128'($signed(s.freq_p)) + 128'($signed(s.freq_o));
    logic signed [127:0] r = 128'($signed(s.rate_p) >>> 8) + 128'($signed(s.rate_o) >>> 8);
    logic signed [127:0] fk;
    // F is wrapped to 64 bits before the ramp adds to it
    f0 = 128'($signed(64'(f0)));
    for (int k = 0; k < n; k += (n > 64 ? 16 : 1)) begin
      fk = f0 + 128'(k) * r;
      if (fk >= 128'sh8000_0000_0000_0000 || fk < -128'sh8000_0000_0000_0000) return 0;
    end
    fk = f0 + 128'(n - 1) * r;
    if (n > 0 && (fk >= 128'sh8000_0000_0000_0000 || fk < -128'sh8000_0000_0000_0000)) return 0;
    return 1;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [63:0] rand_signed(int bits);
    logic [63:0] v = rand64();
    v = $signed(v) >>> (64 - bits);
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and check queues
  // ---------------------------------------------------------------------------
  logic [SW-1:0] expect_state[$];
  bit            expect_wrap [$];
  logic [  15:0] expect_tag  [$];
  int            entry_cycle [$];

  always @(posedge clk) begin
    if (rst_n && in_valid) entry_cycle.push_back(cycles);
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expect_state.size() == 0) begin
        fail("result without a jump");
      end else begin
        logic [SW-1:0] state;
        bit            wrap;
        logic [  15:0] tag;
        state = expect_state.pop_front();
        wrap  = expect_wrap.pop_front();
        tag   = expect_tag.pop_front();
        checked++;
        if (cycles - entry_cycle.pop_front() != LATENCY) begin
          fail($sformatf("jump %0d: result not %0d cycles after its entry", tag, LATENCY));
        end
        if (out_tag !== tag) begin
          fail($sformatf("tag %0d, expected %0d", out_tag, tag));
        end
        if (out_state !== state) begin
          fail($sformatf(
               "jump %0d: state differs\n  got      %h\n  expected %h", tag, out_state, state));
        end
        if (out_wrap !== wrap) begin
          fail($sformatf("jump %0d: wrap %0d, expected %0d", tag, out_wrap, wrap));
        end
      end
    end
  end

  task automatic draw(output nco_t s, output logic [39:0] rate, output logic [13:0] len,
                      output int n, input int kind);
    logic [54:0] start;
    logic [54:0] advance;
    n = (kind % 7 == 0) ? 1024 : (kind % 11 == 0) ? $urandom_range(0, 2) : $urandom_range(0, 1024);
    s.phase = {$urandom(), rand64()};
    s.jerk = $urandom();
    s.code_seg = $urandom();
    s.code_dll = $urandom();
    s.period = (kind % 5 == 0) ? 32'hffff_ffff : $urandom();
    s.sec_index = 11'($urandom());
    s.pn = 23'($urandom());
    s.spare = 22'($urandom());
    case (kind % 4)
      0: begin
        // realistic Doppler and rate
        s.freq_p = rand_signed(58);
        s.freq_o = rand_signed(50);
        s.rate_p = rand_signed(56);
        s.rate_o = rand_signed(48);
        rate = (kind % 8 == 0) ? 40'd274877906944 : 40'd54975581389 + 40'($signed(rand_signed(24)));
      end
      1: begin
        // Doppler crossing zero inside the jump
        s.rate_p = rand_signed(60);
        s.rate_o = rand_signed(40);
        s.freq_o = rand_signed(40);
        s.freq_p = -(64'($urandom_range(0, n)) * 64'($signed(s.rate_p) >>> 8)) - s.freq_o;
        rate     = 40'(rand64());
      end
      2: begin
        // wide values, no ramp
        s.freq_p = rand64();
        s.freq_o = rand64();
        s.rate_p = 64'($urandom_range(0, 255));
        s.rate_o = -64'($urandom_range(0, 255));
        rate     = 40'(rand64());
      end
      default: begin
        // wide ramp, moderate frequency
        s.freq_p = rand_signed(61);
        s.freq_o = rand_signed(61);
        s.rate_p = rand_signed(62);
        s.rate_o = rand_signed(62);
        rate     = 40'(rand64()) >> $urandom_range(0, 20);
      end
    endcase

    // code length long enough for one wrap at most
    advance = 55'(rate) * 55'(n);
    len = 14'($urandom_range(int'(advance >> 40) + 1, 10230));
    if (kind % 3 == 0 && n > 0 && rate != 0) begin
      // wrap on the last step: start + n*G just reaches L
      start = {1'b0, len, 40'd0} - advance + (55'(rand64()) % 55'(rate));
    end else begin
      start = 55'(rand64()) % {1'b0, len, 40'd0};
    end
    s.chip = start[53:40];
    s.frac = start[39:0];
  endtask

  task automatic run_jumps();
    nco_t        s;
    nco_t        e;
    logic [39:0] rate;
    logic [13:0] len;
    int          n;
    bit          wrapped;
    int          issued = 0;
    int          kind = 0;

    while (issued < jumps) begin
      draw(s, rate, len, n, kind);
      kind++;
      if ({1'b0, s.chip, s.frac} >= {1'b0, len, 40'd0}) continue;
      if (!frequency_in_range(s, n)) continue;
      e = step_samples(s, rate, len, n, wrapped);
      if (wrapped) wraps++;
      if (wrapped && n > 0) begin
        nco_t earlier;
        bit   wrapped_before;
        earlier = step_samples(s, rate, len, n - 1, wrapped_before);
        if (!wrapped_before) wraps_at_last++;
      end

      // random gaps, mostly back to back
      while ($urandom_range(
          0, 3
      ) == 0) begin
        @(posedge clk);
        in_valid <= 1'b0;
      end
      @(posedge clk);
      in_valid     <= 1'b1;
      in_state     <= pack(s);
      in_code_rate <= rate;
      in_code_len  <= len;
      in_steps     <= 11'(n);
      in_tag       <= 16'(issued);
      expect_state.push_back(pack(e));
      expect_wrap.push_back(wrapped);
      expect_tag.push_back(16'(issued));
      issued++;
    end
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (10) @(posedge clk);
    if (expect_state.size() != 0 || checked != jumps) begin
      fail($sformatf("%0d jumps checked of %0d", checked, jumps));
    end
    $display("jumps: %0d checked, %0d with a wrap, %0d wrapping on the last step", checked, wraps,
             wraps_at_last);
    if (wraps_at_last < jumps / 20) begin
      fail("too few jumps wrap on their last step");
    end
  endtask

  initial begin
    errors        = 0;
    cycles        = 0;
    checked       = 0;
    wraps         = 0;
    wraps_at_last = 0;
    in_valid      = 1'b0;
    in_state      = '0;
    in_code_rate  = '0;
    in_code_len   = 14'd1;
    in_steps      = '0;
    in_tag        = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("jumps=%d", jumps)) jumps = 400;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "random": run_jumps();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule
