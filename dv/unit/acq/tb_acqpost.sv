// Unit testbench for cpg_acqpost alone, fed with the model's partial sums
`timescale 1ns / 1ps
`include "cpg_defs.vh"

module tb_acqpost;

  localparam longint CYCLE_LIMIT_DEFAULT = 200_000_000;
  localparam int HYPOTHESES = 512;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic reg_req_valid = 1'b0;
  logic reg_req_write = 1'b0;
  logic [15:0] reg_req_addr = '0;
  logic [31:0] reg_req_wdata = '0;
  wire reg_rsp_valid;
  wire [31:0] reg_rsp_rdata;
  wire reg_rsp_error;
  wire [`CPG_IRQ_W-1:0] irq_event;

  logic [1:0] post_start = '0;
  logic [1439:0] post_param = '0;
  logic [1:0] post_end = '0;
  logic [7:0] post_end_status = '0;
  logic [1:0] post_seg_late = '0;
  wire [1:0] post_free;
  wire [7:0] post_free_status;
  wire [1:0] ps_free;
  wire [63:0] cell_sat;
  logic [63:0] mf_sat = '0;
  logic ps_valid = 1'b0;
  logic ps_slot = 1'b0;
  logic [8:0] ps_hyp = '0;
  logic [31:0] ps_data = '0;

  logic ho_req_valid = 1'b0;
  wire ho_req_ready;
  logic [15:0] ho_req_result = '0;
  logic [2:0] ho_req_peak = '0;
  wire ho_rsp_valid;
  wire ho_rsp_ok;
  wire [1023:0] ho_rsp_seed;

  wire wr_req_valid;
  logic wr_req_ready = 1'b0;
  logic wr_req_accept = 1'b0;
  wire [7:0] wr_req_ring;
  wire [13:0] wr_req_beats;
  wire wr_data_valid;
  logic wr_data_ready = 1'b0;
  wire [127:0] wr_data;
  logic wr_done_valid = 1'b0;
  logic wr_done_error = 1'b0;

  cpg_acqpost #(
      .L5_EN(1)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_req_valid   (reg_req_valid),
      .reg_req_write   (reg_req_write),
      .reg_req_addr    (reg_req_addr),
      .reg_req_wdata   (reg_req_wdata),
      .reg_rsp_valid   (reg_rsp_valid),
      .reg_rsp_rdata   (reg_rsp_rdata),
      .reg_rsp_error   (reg_rsp_error),
      .irq_event       (irq_event),
      .post_start      (post_start),
      .post_param      (post_param),
      .post_end        (post_end),
      .post_end_status (post_end_status),
      .post_seg_late   (post_seg_late),
      .post_free       (post_free),
      .post_free_status(post_free_status),
      .ps_free         (ps_free),
      .cell_sat        (cell_sat),
      .mf_sat          (mf_sat),
      .ps_valid        (ps_valid),
      .ps_slot         (ps_slot),
      .ps_hyp          (ps_hyp),
      .ps_data         (ps_data),
      .ho_req_valid    (ho_req_valid),
      .ho_req_ready    (ho_req_ready),
      .ho_req_result   (ho_req_result),
      .ho_req_peak     (ho_req_peak),
      .ho_rsp_valid    (ho_rsp_valid),
      .ho_rsp_ok       (ho_rsp_ok),
      .ho_rsp_seed     (ho_rsp_seed),
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (wr_req_ready),
      .wr_req_accept   (wr_req_accept),
      .wr_req_ring     (wr_req_ring),
      .wr_req_beats    (wr_req_beats),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .wr_done_valid   (wr_done_valid),
      .wr_done_error   (wr_done_error)
  );

  `include "acq_scenario.svh"

  int errors = 0;

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // DMA writer: the record and the map of slot 0
  // ---------------------------------------------------------------------------
  logic [1023:0] record;
  logic [127:0] map_beats[8192];
  bit record_seen = 1'b0;
  bit map_seen = 1'b0;

  initial begin
    forever begin
      @(posedge clk);
      if (wr_req_valid && rst_n) begin
        int ring;
        int beats;
        int taken;
        ring  = int'(wr_req_ring);
        beats = int'(wr_req_beats);
        wr_req_ready  <= 1'b1;
        wr_req_accept <= 1'b1;
        @(posedge clk);
        wr_req_ready  <= 1'b0;
        wr_req_accept <= 1'b0;
        taken = 0;
        wr_data_ready <= 1'b1;
        while (taken < beats) begin
          @(posedge clk);
          if (wr_data_valid && wr_data_ready) begin
            if (ring == 129) record[128*taken+:128] = wr_data;
            else map_beats[taken] = wr_data;
            taken++;
          end
        end
        wr_data_ready <= 1'b0;
        repeat (4) @(posedge clk);
        wr_done_valid <= 1'b1;
        @(posedge clk);
        wr_done_valid <= 1'b0;
        if (ring == 129) record_seen = 1'b1;
        else map_seen = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // search start and partial sums
  // ---------------------------------------------------------------------------
  function automatic logic [1439:0] search_param();
    logic [719:0] param;
    param = '0;
    param[31:0] = {4'd0, 1'b0, 3'(get(0, "coh_log2")), 2'd0, 1'(get(0, "band")), 1'b0, 20'd0};
    param[63:32] = 32'(get(0, "start_block"));
    param[95:64] = {
      5'd0,
      11'(get(0, "code_sec")),
      4'(get(0, "fe_shift")),
      4'(get(0, "mf_shift")),
      2'd0,
      6'(get(0, "noncoh"))
    };
    param[159:128] = 32'(get(0, "bin"));
    param[191:160] = 32'(get(0, "rate_step"));
    param[671:640] = 32'(get(0, "kaid"));
    param[672] = 1'b1;
    param[675:673] = 3'(get(0, "coh_log2"));
    param[681:676] = 6'(get(0, "noncoh"));
    param[682] = 1'(get(0, "band"));
    return {720'd0, param};
  endfunction

  int credits = 2;

  always @(posedge clk) begin
    if (ps_free[0]) credits = credits + 1;
  end

  task automatic feed(input string path, input longint milliseconds);
    int fd;
    logic [31:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"can't open ", path});
      return;
    end
    for (longint g = 0; g < milliseconds; g++) begin
      while (credits == 0) @(posedge clk);
      credits = credits - 1;
      for (int h = 0; h < HYPOTHESES; h++) begin
        if ($fscanf(fd, "%h", word) != 1) begin
          fail($sformatf("%s ends at millisecond %0d", path, g));
          $fclose(fd);
          return;
        end
        @(posedge clk);
        ps_valid <= 1'b1;
        ps_hyp   <= 9'(h);
        ps_data  <= word;
      end
      @(posedge clk);
      ps_valid <= 1'b0;
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // checks
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] map_cell(int rate, int bin_index, int hyp);
    int address;
    address = (16 * rate + bin_index) * 128 + hyp / 4;
    return map_beats[address][32*(hyp%4)+:32];
  endfunction

  function automatic logic [15:0] clamp16(longint value);
    return (value > 65535) ? 16'hffff : 16'(value);
  endfunction

  task automatic check_record();
    longint floor_value;
    longint peak;
    logic [15:0] field;
    int hyp;
    int bin_index;
    int rate;
    real block_db;
    real det_db;
    logic [31:0] neighbour;
    floor_value = longint'(record[127:96]);
    if (record[19:16] != 4'd0) fail($sformatf("record status %0d", record[19:16]));
    if (floor_value != ex[0]["fix_floor"]) begin
      fail($sformatf("floor %0d, model %0d", floor_value, ex[0]["fix_floor"]));
    end
    for (int p = 0; p < 8; p++) begin
      field = 16'(record[32*(28+p/2)+16*(p%2)+:16]);
      if (longint'(record[32*(20+p)+:32]) != ex[0][$sformatf(
              "fix_peak_power%0d", p
          )] || longint'(field) != ex[0][$sformatf(
              "fix_peak_index%0d", p
          )]) begin
        fail($sformatf(
             "peak %0d: %0d at %h, model %0d at %h",
             p,
             record[32*(20+p)+:32],
             field,
             ex[0][$sformatf(
                 "fix_peak_power%0d", p
             )],
             ex[0][$sformatf(
                 "fix_peak_index%0d", p
             )]
             ));
      end
    end
    if (record[32*6+:32] != {clamp16(ex[0]["fix_sat_cell"]), clamp16(ex[0]["fix_sat_mf"])}) begin
      fail($sformatf("saturation word %h", record[32*6+:32]));
    end

    // the peak is the detector's cell, above both neighbouring hypotheses
    field = record[32*28+:16];
    hyp = int'(field[8:0]);
    bin_index = int'(field[12:9]);
    rate = int'(field[14:13]);
    if (hyp != ex[0]["det_hyp"] || bin_index != ex[0]["det_bin"] || rate != ex[0]["det_rate"]) begin
      fail($sformatf(
           "peak at (%0d, %0d, %0d), detector at (%0d, %0d, %0d)",
           hyp,
           bin_index,
           rate,
           ex[0]["det_hyp"],
           ex[0]["det_bin"],
           ex[0]["det_rate"]
           ));
    end
    peak = longint'(record[32*20+:32]);
    if (!map_seen) begin
      fail("no map written");
    end else begin
      for (int side = -1; side <= 1; side += 2) begin
        if (hyp + side >= 0 && hyp + side < HYPOTHESES) begin
          neighbour = map_cell(rate, bin_index, hyp + side);
          if (2 * longint'(neighbour) > peak) begin
            fail(
                $sformatf(
                "hypothesis %0d holds %0d, more than half the peak %0d", hyp + side, neighbour, peak
                ));
          end
          $display("neighbour %0d: %.3f of the peak", hyp + side, real'(neighbour) / real'(peak));
        end
      end
    end

    block_db = 10.0 * $log10(real'(peak) / real'(floor_value));
    det_db   = real'(ex[0]["det_stat_mdb"]) / 1000.0;
    $display("statistic: block %.3f dB, detector %.3f dB, difference %.3f dB, drift %0d hypotheses",
             block_db, det_db, block_db - det_db, ex[0]["drift_hyp"]);
    if (block_db - det_db > 1.0 || block_db - det_db < -1.0) begin
      fail("statistic more than 1 dB from the detector");
    end
  endtask

  // watchdog
  longint cycle_limit = CYCLE_LIMIT_DEFAULT;
  initial begin
    void'($value$plusargs("cycles=%d", cycle_limit));
    wait (cycle >= cycle_limit);
    $error("watchdog: %0d cycles", cycle_limit);
    $display("RESULT: FAIL");
    $finish;
  end

  initial begin
    string model;
    string path;
    string command;
    longint milliseconds;
    int status;
    if (!$value$plusargs("case=%s", path)) begin
      fail("no +case");
    end else if (!$value$plusargs("model=%s", model)) begin
      fail("no +model");
    end else begin
      read_pairs(path, cs[0]);
      command = {"python3 ", model, "/acq_drift.py ", path, " ."};
      status  = $system(command);
      if (status != 0) begin
        fail($sformatf("%s exited with %0d", command, status));
      end else begin
        read_pairs("drift.expect", ex[0]);
        milliseconds = (get(0, "noncoh") + 1) << get(0, "coh_log2");
        mf_sat[31:0] = 32'(ex[0]["fix_sat_mf"]);
        post_param   = search_param();
        rst_n <= 1'b0;
        repeat (10) @(posedge clk);
        rst_n <= 1'b1;
        repeat (5) @(posedge clk);
        post_start[0] <= 1'b1;
        @(posedge clk);
        post_start[0] <= 1'b0;
        feed("partial.hex", milliseconds);
        wait (post_free[0]);
        repeat (20) @(posedge clk);
        if ($test$plusargs("dump_map")) $writememh("map.hex", map_beats);
        if (!record_seen) fail("no record written");
        else check_record();
        $display("%0d partial sums of %0d ms in %0d cycles", milliseconds * HYPOTHESES,
                 milliseconds, cycle);
      end
    end
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
