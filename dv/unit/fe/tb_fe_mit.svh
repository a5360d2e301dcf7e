  // -------------------------------------------------------------------------
  // Mitigation chain with every stage off: the streams stay those of the band
  // history, which the scoreboard checks bit for bit
  // -------------------------------------------------------------------------
  localparam [15:0] MIT_BASE = 16'h8000;
  localparam [15:0] MIT_BAND_STRIDE = 16'h0100;

  // reset values of the staged words, from the specification
  typedef struct {
    logic [7:0]  offset;
    logic [31:0] value;
  } mit_word_t;

  mit_word_t mit_reset_words[11] = '{
      '{8'h00, 32'h0000_0000},
      '{8'h04, 32'd200},
      '{8'h08, 32'h0100_1000},
      '{8'h10, 32'h0000_1660},
      '{8'h14, 32'h0000_0000},
      '{8'h18, 32'h4000_8000},
      '{8'h20, 32'h0000_1660},
      '{8'h24, 32'h0000_0000},
      '{8'h28, 32'h4000_8000},
      '{8'h30, 32'h0000_1000},
      '{8'h34, 32'h0200_0040}
  };

  // every stage still off, with the other fields moved from their reset values
  mit_word_t mit_off_words[11] = '{
      '{8'h00, 32'h0064_0700},
      '{8'h04, 32'd450},
      '{8'h08, 32'h0003_0010},
      '{8'h10, 32'h0000_2880},
      '{8'h14, 32'he000_2000},
      '{8'h18, 32'h0100_0200},
      '{8'h20, 32'h0000_0620},
      '{8'h24, 32'h0000_3fff},
      '{8'h28, 32'h7fff_8000},
      '{8'h30, 32'h0000_1000},
      '{8'h34, 32'h0800_0080}
  };

  // writes that break a field's range or rule
  mit_word_t mit_bad_words[10] = '{
      '{8'h04, 32'd1},
      '{8'h04, 32'd451},
      '{8'h10, 32'h0000_1263},
      '{8'h10, 32'h0000_1290},
      '{8'h10, 32'h0000_0560},
      '{8'h14, 32'h0000_4001},
      '{8'h18, 32'h4000_4000},
      '{8'h30, 32'h0000_0000},
      '{8'h34, 32'h0801_0040},
      '{8'h24, 32'h3000_3000}
  };

  int mit_summaries[2] = '{0, 0};
  int mit_irqs = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (l1_summary_valid) begin
        mit_summaries[0]++;
        if (!count_valid || count[10:0] != 11'h7ff)
          fail($sformatf("L1 summary away from a block's last count (count %0d)", count));
        if (l1_summary != 4'd0) fail($sformatf("L1 summary %h with every stage off", l1_summary));
      end
      if (l5_summary_valid) begin
        mit_summaries[1]++;
        if (L5_EN == 0) fail("L5 summary in the L1 build");
        if (!count_valid || count[9:0] != 10'h3ff)
          fail($sformatf("L5 summary away from a block's last count (count %0d)", count));
        if (l5_summary != 4'd0) fail($sformatf("L5 summary %h with every stage off", l5_summary));
      end
      if (irq_event[21:20] != 2'b00) mit_irqs++;
    end
  end

  function automatic logic [15:0] mit_addr(input int band, input logic [7:0] offset);
    return MIT_BASE + MIT_BAND_STRIDE * 16'(band) + {8'd0, offset};
  endfunction

  task automatic mit_read(input int band, input [7:0] offset, output [31:0] rdata);
    bit error;
    @(posedge clk);
    reg_access_at(1'b0, mit_addr(band, offset), 32'd0, rdata, error);
    if (error) fail($sformatf("read of band %0d offset 0x%02h answered with an error", band, offset));
  endtask

  task automatic mit_write(input int band, input [7:0] offset, input [31:0] wdata,
                           input bit refused);
    bit error;
    logic [31:0] rdata;
    @(posedge clk);
    reg_access_at(1'b1, mit_addr(band, offset), wdata, rdata, error);
    if (error != refused)
      fail($sformatf("write of %h to band %0d offset 0x%02h answered error %0d", wdata, band,
                     offset, error));
  endtask

  task automatic mit_expect(input int band, input [7:0] offset, input [31:0] value,
                            input string what);
    logic [31:0] rdata;
    mit_read(band, offset, rdata);
    if (rdata !== value)
      fail($sformatf("band %0d %s (0x%02h) reads %h, expected %h", band, what, offset, rdata, value));
  endtask

  task automatic mit_check_words(input int band, input [7:0] base, input mit_word_t words[11],
                                 input string what);
    foreach (words[i]) mit_expect(band, base + words[i].offset, words[i].value, what);
  endtask

  task automatic mit_check_status(input int band);
    mit_expect(band, 8'h80, 32'd0, "MIT_BLANKED");
    mit_expect(band, 8'h84, 32'd0, "MIT_PULSES");
    mit_expect(band, 8'h88, 32'd0, "MIT_OVERLOADS");
    mit_expect(band, 8'h8c, 32'd0, "MIT_STATUS");
    mit_expect(band, 8'h90, 32'd0, "MIT_NOTCH_STATE_Z 0");
    mit_expect(band, 8'h94, 32'd0, "MIT_NOTCH_ZMAG 0");
    mit_expect(band, 8'h98, 32'd0, "MIT_NOTCH_REFUSED 0");
    mit_expect(band, 8'h9c, 32'd0, "MIT_NOTCH_SAT 0");
    mit_expect(band, 8'ha0, 32'd0, "MIT_NOTCH_STATE_Z 1");
    mit_expect(band, 8'ha4, 32'd0, "MIT_NOTCH_ZMAG 1");
    mit_expect(band, 8'ha8, 32'd0, "MIT_NOTCH_REFUSED 1");
    mit_expect(band, 8'hac, 32'd0, "MIT_NOTCH_SAT 1");
    mit_expect(band, 8'hb0, 32'd256, "MIT_GAIN");
    mit_expect(band, 8'hb4, 32'd0, "MIT_REQUANT_SAT");
  endtask

  task automatic mit_check_unmapped(input int band);
    bit error;
    logic [31:0] rdata;
    logic [7:0] unmapped[$] = '{8'h0c, 8'h1c, 8'h2c, 8'h4c, 8'h7c, 8'hb8, 8'hfc};
    logic [7:0] read_only[$] = '{8'h3c, 8'h40, 8'h74, 8'h78, 8'h80, 8'h8c, 8'hb0};
    foreach (unmapped[i]) begin
      @(posedge clk);
      reg_access_at(1'b0, mit_addr(band, unmapped[i]), 32'd0, rdata,
                    error);
      if (!error) fail($sformatf("read of unmapped mitigation offset 0x%02h not refused", unmapped[i]));
    end
    foreach (read_only[i]) begin
      @(posedge clk);
      reg_access_at(1'b1, mit_addr(band, read_only[i]), 32'h1, rdata,
                    error);
      if (!error) fail($sformatf("write of read-only mitigation offset 0x%02h not refused", read_only[i]));
    end
  endtask

  // APPLY two blocks after the block of the latest count out of the chain,
  // which is at most one block behind the latest count taken
  task automatic mit_apply(input int band, output logic [31:0] block);
    logic [31:0] rdata;
    int log2;
    log2 = (band == 0) ? 11 : 10;
    block = 32'(last_count_seen >> log2) + 32'd2;
    mit_write(band, 8'h38, block, 1'b0);
    mit_expect(band, 8'h38, block, "MIT_APPLY");
    mit_read(band, 8'h3c, rdata);
    if (rdata[0] !== 1'b1 || rdata[1] !== 1'b0) fail($sformatf("MIT_APPLY_STATUS %h after an APPLY", rdata));
  endtask

  task automatic test_mit_off();
    logic [31:0] block[2];
    logic [31:0] rdata;
    bit error;
    int bands;

    bands = (L5_EN != 0) ? 2 : 1;
    start_capture();
    drop_pct = 5;
    repeat (200) @(posedge fe_clk);

    // reset values and the map
    for (int band = 0; band < bands; band++) begin
      mit_check_words(band, 8'h00, mit_reset_words, "staged word");
      mit_check_words(band, 8'h40, mit_reset_words, "word in force");
      mit_expect(band, 8'h38, 32'd0, "MIT_APPLY");
      mit_expect(band, 8'h3c, 32'd0, "MIT_APPLY_STATUS");
      mit_expect(band, 8'h78, 32'd0, "MIT_FORCE_BLOCK");
      mit_check_status(band);
      mit_check_unmapped(band);
    end
    if (L5_EN == 0) begin
      @(posedge clk);
      reg_access_at(1'b0, MIT_BASE + MIT_BAND_STRIDE, 32'd0, rdata, error);
      if (!error) fail("L5 mitigation block answered in the L1 build");
      @(posedge clk);
      reg_access_at(1'b1, MIT_BASE + MIT_BAND_STRIDE + 16'h38, 32'd0, rdata, error);
      if (!error) fail("L5 APPLY answered in the L1 build");
    end

    // refused writes change nothing
    for (int band = 0; band < bands; band++) begin
      foreach (mit_bad_words[i]) mit_write(band, mit_bad_words[i].offset, mit_bad_words[i].value, 1'b1);
      mit_check_words(band, 8'h00, mit_reset_words, "staged word after refused writes");
      // |zp|^2 of exactly 2^28 is accepted
      mit_write(band, 8'h14, 32'h0000_4000, 1'b0);
      mit_expect(band, 8'h14, 32'h0000_4000, "MIT_NOTCH_Z 0");
    end

    // stage a configuration with every stage off and put it in force
    for (int band = 0; band < bands; band++) begin
      foreach (mit_off_words[i]) mit_write(band, mit_off_words[i].offset, mit_off_words[i].value, 1'b0);
      mit_check_words(band, 8'h00, mit_off_words, "staged word");
      mit_check_words(band, 8'h40, mit_reset_words, "word in force before the APPLY");
      mit_apply(band, block[band]);
    end

    // the core clock stops, so gaps are filled through the chain
    drop_pct = 0;
    repeat (8) @(posedge fe_clk);
    for (int i = 0; i < 3; i++) begin
      hold_core_clock(1000 + $urandom_range(2000));
      repeat (300 + $urandom_range(300)) @(posedge fe_clk);
    end
    drop_pct = 5;
    while (last_count_seen < (longint'(block[0]) + 1) << 11) @(posedge clk);
    settle_and_check_counters(1'b1);
    for (int band = 0; band < bands; band++) begin
      mit_expect(band, 8'h3c, 32'h0000_0008, "MIT_APPLY_STATUS after the switch");
      mit_expect(band, 8'h78, block[band], "MIT_FORCE_BLOCK");
      mit_check_words(band, 8'h40, mit_off_words, "word in force");
    end

    // an APPLY cancelled by an fe reset
    for (int band = 0; band < bands; band++) begin
      mit_write(band, 8'h38, block[band] + 32'd1000, 1'b0);
    end
    fe_reset_pulse(2 + $urandom_range(6));
    repeat (400) @(posedge fe_clk);
    for (int band = 0; band < bands; band++) begin
      mit_expect(band, 8'h3c, 32'h0000_000c, "MIT_APPLY_STATUS after the fe reset");
      mit_check_words(band, 8'h40, mit_off_words, "word in force after the fe reset");
      mit_check_status(band);
    end

    repeat (6000) @(posedge fe_clk);
    settle_and_check_counters(1'b0);
    for (int band = 0; band < bands; band++) mit_check_status(band);
    if (mit_summaries[0] == 0) fail("no L1 block summary");
    if (L5_EN != 0 && mit_summaries[1] == 0) fail("no L5 block summary");
    if (mit_irqs != 0) fail($sformatf("%0d mitigation interrupts with every stage off", mit_irqs));
    $display("%0d L1 and %0d L5 block summaries", mit_summaries[0], mit_summaries[1]);
  endtask
