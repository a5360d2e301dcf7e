// Testbench for cpg_gen
`timescale 1ns / 1ps
`include "cpg_defs.vh"

module tb_gen #(
    parameter L5_EN = 0
);

  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam NT = NUM_CH + 2;
  localparam NTC = 7;
  localparam NCC = 6;
  localparam WORDS_PER_TARGET = 192;

  // register map
  localparam [15:0] GEN_BASE = 16'h0700;
  localparam [15:0] TARGET_BASE = 16'h3000;
  localparam [15:0] CODE_TARGET = GEN_BASE + 16'h00;
  localparam [15:0] CODE_SELECT = GEN_BASE + 16'h04;
  localparam [15:0] CODE_INDEX = GEN_BASE + 16'h08;
  localparam [15:0] CODE_DATA = GEN_BASE + 16'h0c;
  localparam [15:0] FILL_CMD = GEN_BASE + 16'h10;
  localparam [15:0] FILL_STATUS = GEN_BASE + 16'h14;
  localparam [15:0] T_CODE_LEN = 16'h00;
  localparam [15:0] T_SEC_LEN = 16'h04;
  localparam [15:0] T_BOC = 16'h08;
  localparam [15:0] T_BAND = 16'h0c;
  localparam [15:0] T_KAID = 16'h10;
  localparam [15:0] T_NOM_LO = 16'h14;
  localparam [15:0] T_NOM_HI = 16'h18;

  // reset values of the configuration (round(2^38/1540), round(2^40 * 0.05),
  // 2^38, round(2^38/115))
  localparam [31:0] L1_KAID = 32'd178492147;
  localparam [39:0] L1_NOM = 40'd54975581389;
  localparam [31:0] L5_KAID = 32'd2390242669;
  localparam [39:0] L5_NOM = 40'd274877906944;

  // Settings
  string               test_name;
  int                  max_cycles;
  int                  cycles;
  int                  errors;
  int                  lookup_cycles;

  // Design ports
  logic                clk;
  logic                rst_n;
  logic                reg_req_valid;
  logic                reg_req_write;
  logic  [       15:0] reg_req_addr;
  logic  [       31:0] reg_req_wdata;
  wire                 reg_rsp_valid;
  wire   [       31:0] reg_rsp_rdata;
  wire                 reg_rsp_error;
  wire   [`CPG_IRQ_W-1:0] irq_event;

  wire   [    NTC-1:0] tcfg_req_valid;
  wire   [    NTC-1:0] tcfg_req_ready;
  wire   [  NTC*6-1:0] tcfg_req_target;
  wire   [    NTC-1:0] tcfg_rsp_valid;
  wire   [NTC*128-1:0] tcfg_rsp_data;
  wire   [    NCC-1:0] code_req_valid;
  wire   [    NCC-1:0] code_req_ready;
  wire   [  NCC*6-1:0] code_req_target;
  wire   [    NCC-1:0] code_req_secondary;
  wire   [  NCC*8-1:0] code_req_word;
  wire   [    NCC-1:0] code_rsp_valid;
  wire   [ NCC*64-1:0] code_rsp_data;

  cpg_gen #(
      .L5_EN(L5_EN)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_req_valid     (reg_req_valid),
      .reg_req_write     (reg_req_write),
      .reg_req_addr      (reg_req_addr),
      .reg_req_wdata     (reg_req_wdata),
      .reg_rsp_valid     (reg_rsp_valid),
      .reg_rsp_rdata     (reg_rsp_rdata),
      .reg_rsp_error     (reg_rsp_error),
      .irq_event         (irq_event),
      .tcfg_req_valid    (tcfg_req_valid),
      .tcfg_req_ready    (tcfg_req_ready),
      .tcfg_req_target   (tcfg_req_target),
      .tcfg_rsp_valid    (tcfg_rsp_valid),
      .tcfg_rsp_data     (tcfg_rsp_data),
      .code_req_valid    (code_req_valid),
      .code_req_ready    (code_req_ready),
      .code_req_target   (code_req_target),
      .code_req_secondary(code_req_secondary),
      .code_req_word     (code_req_word),
      .code_rsp_valid    (code_rsp_valid),
      .code_rsp_data     (code_rsp_data)
  );

  // Clock and watchdog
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
  // Reference copies of the configuration and the code memory
  // ---------------------------------------------------------------------------
  logic [13:0] model_len     [                 NT];
  logic [11:0] model_sec_len [                 NT];
  logic        model_boc     [                 NT];
  logic        model_band    [                 NT];
  logic [31:0] model_kaid    [                 NT];
  logic [39:0] model_nom     [                 NT];
  logic [63:0] model_code    [NT*WORDS_PER_TARGET];
  logic        model_code_set[NT*WORDS_PER_TARGET];

  function automatic bit is_l5_channel(int t);
    return (t >= 24) && (t < NUM_CH);
  endfunction

  task automatic model_reset();
    for (int t = 0; t < NT; t++) begin
      model_len[t]     = is_l5_channel(t) ? 14'd10230 : 14'd1023;
      model_sec_len[t] = 12'd0;
      model_boc[t]     = 1'b0;
      model_band[t]    = is_l5_channel(t);
      model_kaid[t]    = is_l5_channel(t) ? L5_KAID : L1_KAID;
      model_nom[t]     = is_l5_channel(t) ? L5_NOM : L1_NOM;
    end
  endtask

  function automatic logic [127:0] model_tcfg(int t);
    if (t >= NT) return '0;
    return {
      24'd0,
      model_nom[t],
      model_kaid[t],
      4'd0,
      model_band[t],
      model_boc[t],
      model_sec_len[t],
      model_len[t]
    };
  endfunction

  function automatic int word_index(int t, bit secondary, int word);
    return t * WORDS_PER_TARGET + (secondary ? 160 + word : word);
  endfunction

  // ---------------------------------------------------------------------------
  // Register master
  // ---------------------------------------------------------------------------
  `include "reg_master.svh"

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input bit expect_error = 0);
    logic [31:0] rdata;
    bit          error;
    reg_access(1'b1, addr, data, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("write 0x%04h: error %0d, expected %0d", addr, error, expect_error));
    end
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input bit expect_error = 0, input bit at_edge = 0);
    bit error;
    reg_access(1'b0, addr, 32'd0, data, error, at_edge);
    if (error != expect_error) begin
      fail($sformatf("read 0x%04h: error %0d, expected %0d", addr, error, expect_error));
    end
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== value) begin
      fail($sformatf("read 0x%04h: 0x%08h, expected 0x%08h", addr, data, value));
    end
  endtask

  function automatic logic [15:0] target_reg(int t, logic [15:0] offset);
    return TARGET_BASE + 16'(t * 64) + offset;
  endfunction

  // Window on one slot
  task automatic code_window(int t, bit secondary, int index);
    reg_write(CODE_TARGET, 32'(t));
    reg_write(CODE_SELECT, 32'(secondary));
    reg_write(CODE_INDEX, 32'(index));
  endtask

  // Random code for a whole slot through the data register
  task automatic load_slot(int t, bit secondary);
    int          accesses = secondary ? 64 : 320;
    logic [31:0] chips;
    code_window(t, secondary, 0);
    for (int k = 0; k < accesses; k++) begin
      int w = word_index(t, secondary, k / 2);
      chips = $urandom();
      reg_write(CODE_DATA, chips);
      if (k % 2 == 0) begin
        model_code[w][31:0] = chips;
      end else begin
        model_code[w][63:32] = chips;
        model_code_set[w]    = 1'b1;
      end
    end
  endtask

  task automatic check_slot_words(int t, bit secondary, int first_word, int words);
    logic [31:0] data;
    code_window(t, secondary, first_word * 64);
    for (int k = 0; k < 2 * words; k++) begin
      int w = word_index(t, secondary, first_word + k / 2);
      reg_read(CODE_DATA, data);
      if (data !== model_code[w][32*(k%2)+:32]) begin
        fail($sformatf(
             "target %0d %s chips %0d: 0x%08h, expected 0x%08h",
             t,
             secondary ? "secondary" : "primary",
             (first_word * 64) + 32 * k,
             data,
             model_code[w][32*(k%2)+:32]
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // C/A reference generator: G2 delayed by the PRN's delay, as in IS-GPS-200
  // (Navstar GPS Space Segment/Navigation User Segment Interfaces), section
  // 3.2.1.3 and Table 3-Ia for PRN 1 to 32, and section 6.3.7.1, Table 6-I, for
  // PRN 120 to 158.
  // ---------------------------------------------------------------------------
  int gps_delay[32] = '{
      5,
      6,
      7,
      8,
      17,
      18,
      139,
      140,
      141,
      251,
      252,
      254,
      255,
      256,
      257,
      258,
      469,
      470,
      471,
      472,
      473,
      474,
      509,
      512,
      513,
      514,
      515,
      516,
      859,
      860,
      861,
      862
  };
  int sbas_delay[39] = '{
      145,
      175,
      52,
      21,
      237,
      235,
      886,
      657,
      634,
      762,
      355,
      1012,
      176,
      603,
      130,
      359,
      595,
      68,
      386,
      797,
      456,
      499,
      883,
      307,
      127,
      211,
      121,
      118,
      163,
      628,
      853,
      484,
      289,
      811,
      202,
      1021,
      463,
      568,
      904
  };

  // first ten chips of PRN 1 to 32 in octal, Table 3-Ia of the same document
  int first_ten_octal[32] = '{
      'o1440,
      'o1620,
      'o1710,
      'o1744,
      'o1133,
      'o1455,
      'o1131,
      'o1454,
      'o1626,
      'o1504,
      'o1642,
      'o1750,
      'o1764,
      'o1772,
      'o1775,
      'o1776,
      'o1156,
      'o1467,
      'o1633,
      'o1715,
      'o1746,
      'o1763,
      'o1063,
      'o1706,
      'o1743,
      'o1761,
      'o1770,
      'o1774,
      'o1127,
      'o1453,
      'o1625,
      'o1712
  };

  bit g1_seq[1023];
  bit g2_seq[1023];

  task automatic build_lfsr_sequences();
    bit [10:1] g1 = '1;
    bit [10:1] g2 = '1;
    for (int i = 0; i < 1023; i++) begin
      g1_seq[i] = g1[10];
      g2_seq[i] = g2[10];
      g1 = {g1[9:1], g1[3] ^ g1[10]};
      g2 = {g2[9:1], g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10]};
    end
  endtask

  function automatic logic [1023:0] ca_code(int prn);
    int            delay = (prn <= 32) ? gps_delay[prn-1] : sbas_delay[prn-120];
    logic [1023:0] code = '0;
    for (int i = 0; i < 1023; i++) begin
      code[i] = g1_seq[i] ^ g2_seq[(i-delay+1023)%1023];
    end
    return code;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup clients
  // ---------------------------------------------------------------------------
  bit lookups_on;
  bit read_fill;
  int read_low;
  int read_high;
  int request_pct;
  int fill_target;
  logic [63:0] fill_new_word[16];
  int tcfg_issued;
  int tcfg_answered;
  int code_issued;
  int code_answered;
  int code_either;

  genvar gc;
  generate
    for (gc = 0; gc < NTC; gc++) begin : g_tcfg_client
      logic         valid;
      logic [  5:0] target;
      logic [127:0] expect_q[$];

      assign tcfg_req_valid[gc] = valid;
      assign tcfg_req_target[gc*6+:6] = target;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid  <= 1'b0;
          target <= '0;
          expect_q.delete();
        end else begin
          if (valid && tcfg_req_ready[gc]) begin
            expect_q.push_back(model_tcfg(int'(target)));
            tcfg_issued++;
          end
          if (!valid || tcfg_req_ready[gc]) begin
            valid <= lookups_on && ($urandom_range(0, 99) < request_pct);
            target <= ($urandom_range(
                0, 15
            ) == 0) ? 6'($urandom_range(
                NT, 63
            )) : 6'($urandom_range(
                0, NT - 1
            ));
          end
        end
      end

      always @(posedge clk) begin
        if (rst_n && tcfg_rsp_valid[gc]) begin
          if (expect_q.size() == 0) begin
            fail($sformatf("tcfg client %0d: answer without a request", gc));
          end else begin
            logic [127:0] expected;
            expected = expect_q.pop_front();
            tcfg_answered++;
            if (tcfg_rsp_data[gc*128+:128] !== expected) begin
              fail($sformatf(
                   "tcfg client %0d: 0x%032h, expected 0x%032h",
                   gc,
                   tcfg_rsp_data[gc*128+:128],
                   expected
                   ));
            end
          end
        end
      end
    end

    for (gc = 0; gc < NCC; gc++) begin : g_code_client
      logic        valid;
      logic [ 5:0] target;
      logic        secondary;
      logic [ 7:0] word;
      logic [63:0] expect_q  [$];
      logic [63:0] other_q   [$];
      bit          either_q  [$];

      assign code_req_valid[gc] = valid;
      assign code_req_target[gc*6+:6] = target;
      assign code_req_secondary[gc] = secondary;
      assign code_req_word[gc*8+:8] = word;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid <= 1'b0;
          target <= '0;
          secondary <= 1'b0;
          word <= '0;
          expect_q.delete();
          other_q.delete();
          either_q.delete();
        end else begin
          if (valid && code_req_ready[gc]) begin
            bit in_range;
            int w;
            bit filling;
            in_range = (int'(target) < NT) && (secondary ? (word < 8'd32) : (word < 8'd160));
            w = word_index(int'(target), secondary, int'(word));
            filling = (int'(target) == fill_target) && !secondary && (word < 8'd16);
            expect_q.push_back(in_range ? model_code[w] : 64'd0);
            other_q.push_back(filling ? fill_new_word[word[3:0]] : 64'd0);
            either_q.push_back(filling);
            code_issued++;
          end
          if (!valid || code_req_ready[gc]) begin
            int pick;
            pick = $urandom_range(0, 31);
            valid <= lookups_on && ($urandom_range(0, 99) < request_pct);
            secondary <= $urandom_range(0, 3) == 0;
            if (pick == 0) begin
              target <= 6'($urandom_range(NT, 63));
              word   <= 8'($urandom_range(0, 255));
            end else if (pick == 1) begin
              target <= 6'($urandom_range(read_low, read_high));
              word   <= 8'($urandom_range(160, 255));
            end else if (pick < 8 && read_fill) begin
              target <= 6'(fill_target);
              word   <= 8'($urandom_range(0, 17));
            end else begin
              // secondary words 32 and up are out of range, answered with zeros
              target <= 6'($urandom_range(read_low, read_high));
              word   <= 8'($urandom_range(0, 159));
            end
          end
        end
      end

      always @(posedge clk) begin
        if (rst_n && code_rsp_valid[gc]) begin
          if (expect_q.size() == 0) begin
            fail($sformatf("code client %0d: answer without a request", gc));
          end else begin
            logic [63:0] expected;
            logic [63:0] other;
            bit          either;
            logic [63:0] got;
            expected = expect_q.pop_front();
            other = other_q.pop_front();
            either = either_q.pop_front();
            got = code_rsp_data[gc*64+:64];
            code_answered++;
            if (either && (got === other) && (got !== expected)) begin
              code_either++;
            end else if (got !== expected) begin
              fail($sformatf(
                   "code client %0d: 0x%016h, expected 0x%016h%s",
                   gc,
                   got,
                   expected,
                   either ? $sformatf(
                       " or 0x%016h", other
                   ) : ""
                   ));
            end
          end
        end
      end
    end
  endgenerate

  task automatic drain_lookups();
    lookups_on = 1'b0;
    repeat (32) @(posedge clk);
    if (tcfg_issued != tcfg_answered || code_issued != code_answered) begin
      fail($sformatf(
           "lookups unanswered: tcfg %0d of %0d, code %0d of %0d",
           tcfg_answered,
           tcfg_issued,
           code_answered,
           code_issued
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic check_tcfg_registers(int t);
    reg_expect(target_reg(t, T_CODE_LEN), 32'(model_len[t]));
    reg_expect(target_reg(t, T_SEC_LEN), 32'(model_sec_len[t]));
    reg_expect(target_reg(t, T_BOC), 32'(model_boc[t]));
    reg_expect(target_reg(t, T_BAND), 32'(model_band[t]));
    reg_expect(target_reg(t, T_KAID), model_kaid[t]);
    reg_expect(target_reg(t, T_NOM_LO), model_nom[t][31:0]);
    reg_expect(target_reg(t, T_NOM_HI), 32'(model_nom[t][39:32]));
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic [31:0] value;

    // reset values
    for (int t = 0; t < NT; t++) begin
      check_tcfg_registers(t);
    end

    // unmapped offsets and targets
    for (logic [15:0] offset = 16'h1c; offset < 16'h40; offset += 4) begin
      reg_read(target_reg(3, offset), data, 1);
      reg_write(target_reg(3, offset), 32'h1, 1);
    end
    reg_read(target_reg(NT, T_CODE_LEN), data, 1);
    reg_write(target_reg(NT, T_CODE_LEN), 32'd5, 1);
    reg_read(target_reg(63, T_KAID), data, 1);
    for (logic [15:0] offset = 16'h18; offset < 16'h100; offset += 4) begin
      reg_read(GEN_BASE + offset, data, 1);
      reg_write(GEN_BASE + offset, 32'h0, 1);
    end
    reg_write(FILL_STATUS, 32'h0, 1);

    // fields, with clamping
    for (int n = 0; n < 200; n++) begin
      int t = $urandom_range(0, NT - 1);
      case ($urandom_range(
          0, 6
      ))
        0: begin
          value = (n % 4 == 0) ?
              32'd0 : (n % 4 == 1) ? $urandom_range(10231, 70000) : $urandom_range(1, 10230);
          reg_write(target_reg(t, T_CODE_LEN), value);
          model_len[t] = (value == 0) ? 14'd1 : (value > 10230) ? 14'd10230 : 14'(value);
        end
        1: begin
          value = (n % 3 == 0) ? $urandom_range(2049, 9000) : $urandom_range(0, 2048);
          reg_write(target_reg(t, T_SEC_LEN), value);
          model_sec_len[t] = (value > 2048) ? 12'd2048 : 12'(value);
        end
        2: begin
          value = $urandom();
          reg_write(target_reg(t, T_BOC), value);
          model_boc[t] = value[0];
        end
        3: begin
          bit writable = (L5_EN != 0) && (t == NUM_CH);
          value = $urandom();
          reg_write(target_reg(t, T_BAND), value, !writable);
          if (writable) model_band[t] = value[0];
        end
        4: begin
          value = $urandom();
          reg_write(target_reg(t, T_KAID), value);
          model_kaid[t] = value;
        end
        5: begin
          value = $urandom();
          reg_write(target_reg(t, T_NOM_LO), value);
          model_nom[t][31:0] = value;
        end
        default: begin
          value = $urandom();
          reg_write(target_reg(t, T_NOM_HI), value);
          model_nom[t][39:32] = value[7:0];
        end
      endcase
    end
    for (int t = 0; t < NT; t++) begin
      check_tcfg_registers(t);
    end

    // band of both slots and of the first and last channel
    reg_write(target_reg(0, T_BAND), 32'd1, 1);
    reg_write(target_reg(NUM_CH - 1, T_BAND), 32'd0, 1);
    reg_write(target_reg(NUM_CH + 1, T_BAND), 32'd1, 1);
    reg_write(target_reg(NUM_CH, T_BAND), 32'd1, L5_EN == 0);
    if (L5_EN != 0) model_band[NUM_CH] = 1'b1;
    reg_expect(target_reg(NUM_CH, T_BAND), 32'(model_band[NUM_CH]));
    reg_expect(target_reg(NUM_CH + 1, T_BAND), 32'd0);

    // window registers
    reg_write(CODE_TARGET, 32'hffff_ff25);
    reg_expect(CODE_TARGET, 32'h25);
    reg_write(CODE_SELECT, 32'h3);
    reg_expect(CODE_SELECT, 32'h1);
    reg_write(CODE_INDEX, 32'hffff_ffff);
    reg_expect(CODE_INDEX, 32'h3fe0);

    // data register on random words, both halves of one word kept
    for (int n = 0; n < 120; n++) begin
      int          t = $urandom_range(0, NT - 1);
      bit          secondary = 1'($urandom_range(0, 1));
      int          step = $urandom_range(0, secondary ? 63 : 319);
      int          w = word_index(t, secondary, step / 2);
      logic [31:0] chips = $urandom();
      code_window(t, secondary, step * 32 + $urandom_range(0, 31));
      reg_write(CODE_DATA, chips);
      model_code[w][32*(step%2)+:32] = chips;
      reg_expect(CODE_INDEX, 32'(((step + 1) % (secondary ? 64 : 320)) * 32));
      code_window(t, secondary, step * 32);
      reg_expect(CODE_DATA, chips);
      if (model_code_set[w]) begin
        code_window(t, secondary, (step ^ 1) * 32);
        reg_expect(CODE_DATA, model_code[w][32*((step%2)^1)+:32]);
      end
    end

    // both halves of a word, then the wrap at the slot end
    for (int side = 0; side < 2; side++) begin
      bit secondary = side[0];
      int last = secondary ? 2016 : 10208;
      int w = word_index(NT - 1, secondary, last / 64);
      code_window(NT - 1, secondary, last - 32);
      reg_write(CODE_DATA, 32'h1234_5678);
      reg_write(CODE_DATA, 32'h9abc_def0);
      model_code[w]     = 64'h9abc_def0_1234_5678;
      model_code_set[w] = 1'b1;
      reg_expect(CODE_INDEX, 32'd0);
      code_window(NT - 1, secondary, last - 32);
      reg_expect(CODE_DATA, 32'h1234_5678);
      reg_expect(CODE_DATA, 32'h9abc_def0);
      reg_expect(CODE_INDEX, 32'd0);
    end

    // accesses outside the window are refused and leave the index
    code_window(0, 0, 10240);
    reg_read(CODE_DATA, data, 1);
    reg_write(CODE_DATA, 32'h0, 1);
    reg_expect(CODE_INDEX, 32'd10240);
    code_window(0, 1, 2048);
    reg_read(CODE_DATA, data, 1);
    reg_expect(CODE_INDEX, 32'd2048);
    code_window(NT, 0, 0);
    reg_read(CODE_DATA, data, 1);
    reg_write(CODE_DATA, 32'h0, 1);
    reg_expect(CODE_INDEX, 32'd0);
  endtask

  task automatic load_all_code();
    for (int t = 0; t < NT; t++) begin
      load_slot(t, 1'b0);
      load_slot(t, 1'b1);
    end
  endtask

  task automatic wait_fill_done(input int limit, output logic [31:0] status);
    int polls = 0;
    do begin
      reg_read(FILL_STATUS, status);
      polls++;
    end while (status[0] && polls < limit);
    if (status[0]) begin
      fail("fill still busy");
    end
  endtask

  task automatic check_fill(int prn, int t);
    logic [1023:0] code = ca_code(prn);
    logic [  31:0] data;
    for (int w = 0; w < 16; w++) begin
      model_code[word_index(t, 0, w)]     = code[64*w+:64];
      model_code_set[word_index(t, 0, w)] = 1'b1;
    end
    code_window(t, 0, 0);
    for (int k = 0; k < 32; k++) begin
      reg_read(CODE_DATA, data);
      if (data !== code[32*k+:32]) begin
        fail($sformatf(
             "PRN %0d chips %0d to %0d: 0x%08h, expected 0x%08h",
             prn,
             32 * k,
             32 * k + 31,
             data,
             code[32*k+:32]
             ));
      end
      if (k == 0 && prn <= 32) begin
        logic [9:0] first;
        for (int i = 0; i < 10; i++) first[9-i] = data[i];
        if (first != 10'(first_ten_octal[prn-1])) begin
          fail($sformatf(
               "PRN %0d first ten chips %04o, expected %04o", prn, first, first_ten_octal[prn-1]));
        end
      end
    end
  endtask

  task automatic test_fill();
    logic [31:0] status;
    int          prns    [$];
    int          bad_prns[7] = '{0, 33, 37, 119, 159, 200, 255};
    for (int p = 1; p <= 32; p++) prns.push_back(p);
    for (int p = 120; p <= 158; p++) prns.push_back(p);

    // every PRN
    foreach (prns[i]) begin
      int prn = prns[i];
      int t = i % NT;
      reg_write(CODE_TARGET, 32'(t));
      reg_write(FILL_CMD, 32'(prn));
      reg_read(FILL_STATUS, status);
      if (status[2:0] != 3'b001) begin
        fail($sformatf("PRN %0d: status 0x%0h right after the command", prn, status));
      end
      wait_fill_done(2000, status);
      if (status[2:0] != 3'b010) begin
        fail($sformatf("PRN %0d: status 0x%0h at the end", prn, status));
      end
      reg_expect(FILL_CMD, 32'(prn));
      check_fill(prn, t);
    end

    // unknown PRNs and targets are refused
    foreach (bad_prns[i]) begin
      reg_write(FILL_CMD, 32'(bad_prns[i]));
      reg_expect(FILL_STATUS, 32'b100);
      reg_expect(FILL_CMD, 32'(bad_prns[i]));
    end
    reg_write(CODE_TARGET, 32'(NT));
    reg_write(FILL_CMD, 32'd1);
    reg_expect(FILL_STATUS, 32'b100);

    // a command while busy is refused and the running fill ends normally
    reg_write(CODE_TARGET, 32'd1);
    reg_write(FILL_CMD, 32'd7);
    reg_write(CODE_TARGET, 32'd2);
    reg_write(FILL_CMD, 32'd8);
    reg_read(FILL_STATUS, status);
    if (status[2:0] != 3'b101) begin
      fail($sformatf("second command: status 0x%0h", status));
    end
    wait_fill_done(2000, status);
    if (status[2:0] != 3'b110) begin
      fail($sformatf("after a refused second command: status 0x%0h", status));
    end
    check_fill(7, 1);
  endtask

  task automatic test_lookups();
    logic [  31:0] data;
    logic [  31:0] status;
    logic [1023:0] prn_code;
    load_all_code();

    // a fill target that the clients read while it is rewritten
    fill_target = NT - 2;
    read_fill   = 1'b1;
    prn_code    = ca_code(3);
    for (int w = 0; w < 16; w++) begin
      fill_new_word[w] = prn_code[64*w+:64];
    end

    request_pct = 60;
    lookups_on  = 1'b1;
    for (int round = 0; round < 3; round++) begin
      request_pct = (round == 0) ? 60 : (round == 1) ? 100 : 20;
      reg_write(CODE_TARGET, 32'(fill_target));
      reg_write(CODE_SELECT, 32'd0);
      reg_write(FILL_CMD, 32'd3);
      // register traffic on other words meanwhile
      for (int n = 0; n < 60; n++) begin
        int          t = $urandom_range(0, NT - 3);
        bit          secondary = 1'($urandom_range(0, 1));
        int          step = $urandom_range(0, secondary ? 63 : 319);
        logic [31:0] chips = $urandom();
        int          w = word_index(t, secondary, step / 2);
        code_window(t, secondary, step * 32);
        reg_expect(CODE_DATA, model_code[w][32*(step%2)+:32]);
        reg_read(target_reg(t, T_KAID), data);
      end
      wait_fill_done(2000, status);
      for (int w = 0; w < 16; w++) begin
        model_code[word_index(fill_target, 0, w)] = fill_new_word[w];
      end
      repeat (lookup_cycles) @(posedge clk);
    end
    drain_lookups();
    $display("lookups: tcfg %0d, code %0d, %0d during a fill saw the new word", tcfg_answered,
             code_answered, code_either);
    if (code_answered < 1000 || tcfg_answered < 1000) begin
      fail("too few lookups answered");
    end
    check_slot_words(fill_target, 0, 0, 16);
  endtask

  task automatic test_reset();
    logic [31:0] status;
    bit          error;

    // clients read only the loaded target while a fill runs on another
    load_slot(5, 1'b0);
    load_slot(5, 1'b1);
    reg_write(target_reg(5, T_CODE_LEN), 32'd77);
    model_len[5] = 14'd77;
    read_low     = 5;
    read_high    = 5;
    request_pct  = 80;
    lookups_on   = 1'b1;
    reg_write(CODE_TARGET, 32'd9);
    reg_write(FILL_CMD, 32'd11);
    repeat (300) @(posedge clk);

    // reset in mid-traffic
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    lookups_on    = 1'b0;
    tcfg_issued   = 0;
    tcfg_answered = 0;
    code_issued   = 0;
    code_answered = 0;
    model_reset();
    @(posedge clk);

    // a register read in the first cycle after the release
    rst_n <= 1'b1;
    reg_access(1'b0, FILL_STATUS, 32'd0, status, error, 1);
    if (error || status != 32'd0) begin
      fail($sformatf("fill status 0x%0h, error %0d, in the first cycle after reset", status, error
           ));
    end
    lookups_on  = 1'b1;
    request_pct = 100;
    check_tcfg_registers(5);
    reg_expect(CODE_TARGET, 32'd0);
    reg_expect(CODE_INDEX, 32'd0);
    repeat (500) @(posedge clk);
    drain_lookups();
    if (code_answered < 500) begin
      fail("too few lookups after reset");
    end

    // the code memory keeps its words across a reset
    check_slot_words(5, 0, 0, 160);
    check_slot_words(5, 1, 0, 32);
  endtask

  initial begin
    errors        = 0;
    cycles        = 0;
    lookups_on    = 1'b0;
    request_pct   = 0;
    fill_target   = NT + 5;
    read_fill     = 1'b0;
    read_low      = 0;
    read_high     = NT - 1;
    tcfg_issued   = 0;
    tcfg_answered = 0;
    code_issued   = 0;
    code_answered = 0;
    code_either   = 0;
    reg_req_valid = 1'b0;
    reg_req_write = 1'b0;
    reg_req_addr  = '0;
    reg_req_wdata = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "registers";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("lookup_cycles=%d", lookup_cycles)) lookup_cycles = 3000;
    for (int w = 0; w < NT * WORDS_PER_TARGET; w++) begin
      model_code[w]     = 64'hx;
      model_code_set[w] = 1'b0;
    end
    model_reset();
    build_lfsr_sequences();

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "registers": test_registers();
      "fill":      test_fill();
      "lookups":   test_lookups();
      "reset":     test_reset();
      default:     fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule

// The L1/L5 build of the same testbench
module tb_gen_l1l5;
  tb_gen #(.L5_EN(1)) u_tb ();
endmodule
