// Lane-level testbench for cpg_corr, driven by a case file
`timescale 1ns / 1ps
`include "cpg_defs.vh"
`include "cpg_corr_defs.vh"

module tb_corr;

  parameter L5_EN = 0;

  localparam NL = `CPG_MAX_LANES;
  localparam NCH = `CPG_MAX_CH;
  localparam int NUM_LANES = L5_EN ? 4 : 2;
  localparam real CORE_MHZ = 360.0;

  // ---------------------------------------------------------------------------
  // Clock, reset and design ports
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.389 clk = ~clk;

  reg                                 reg_req_valid = 1'b0;
  reg                                 reg_req_write = 1'b0;
  reg  [         `CPG_REG_ADDR_W-1:0] reg_req_addr = '0;
  reg  [         `CPG_REG_DATA_W-1:0] reg_req_wdata = '0;
  wire                                reg_rsp_valid;
  wire [         `CPG_REG_DATA_W-1:0] reg_rsp_rdata;
  wire                                reg_rsp_error;
  wire [              `CPG_IRQ_W-1:0] irq_event;
  reg                                 time_break = 1'b0;

  reg                                 l1_stream_valid = 1'b0;
  reg  [            `CPG_INDEX_W-1:0] l1_stream_index = '0;
  reg  [        `CPG_L1_SAMPLE_W-1:0] l1_stream_i = '0;
  reg  [        `CPG_L1_SAMPLE_W-1:0] l1_stream_q = '0;
  reg                                 l1_stream_ok = 1'b0;
  reg                                 l5_stream_valid = 1'b0;
  reg  [            `CPG_INDEX_W-1:0] l5_stream_index = '0;
  reg  [        `CPG_L5_SAMPLE_W-1:0] l5_stream_i = '0;
  reg  [        `CPG_L5_SAMPLE_W-1:0] l5_stream_q = '0;
  reg                                 l5_stream_ok = 1'b0;
  reg                                 epoch_enable = 1'b0;
  reg  [            `CPG_INDEX_W-1:0] epoch_index = '1;
  reg  [        `CPG_EPOCH_NUM_W-1:0] epoch_number = '0;

  wire [                      NL-1:0] seg_req_valid;
  reg  [                      NL-1:0] seg_req_ready = '0;
  wire [        NL*`CPG_TARGET_W-1:0] seg_req_target;
  reg  [                      NL-1:0] seg_rsp_valid = '0;
  reg  [                      NL-1:0] seg_rsp_present = '0;
  reg  [           NL*`CPG_SEG_W-1:0] seg_rsp_data = '0;
  wire [                      NL-1:0] seg_pop_valid;
  wire [        NL*`CPG_TARGET_W-1:0] seg_pop_target;
  wire [                      NL-1:0] tcfg_req_valid;
  reg  [                      NL-1:0] tcfg_req_ready = '0;
  wire [        NL*`CPG_TARGET_W-1:0] tcfg_req_target;
  reg  [                      NL-1:0] tcfg_rsp_valid = '0;
  reg  [          NL*`CPG_TCFG_W-1:0] tcfg_rsp_data = '0;
  wire [                      NL-1:0] code_req_valid;
  reg  [                      NL-1:0] code_req_ready = '0;
  wire [        NL*`CPG_TARGET_W-1:0] code_req_target;
  wire [                      NL-1:0] code_req_secondary;
  wire [NL*`CPG_CODE_WORD_ADDR_W-1:0] code_req_word;
  reg  [                      NL-1:0] code_rsp_valid = '0;
  reg  [     NL*`CPG_CODE_WORD_W-1:0] code_rsp_data = '0;
  wire [                      NL-1:0] ctab_req_valid;
  reg  [                      NL-1:0] ctab_req_ready = '0;
  wire [            NL*`CPG_CH_W-1:0] ctab_req_channel;
  wire [                      NL-1:0] ctab_req_parity;
  reg  [                      NL-1:0] ctab_rsp_valid = '0;
  reg  [          NL*`CPG_CORR_W-1:0] ctab_rsp_data = '0;
  wire [                      NL-1:0] mbox_req_valid;
  reg  [                      NL-1:0] mbox_req_ready = '0;
  wire [            NL*`CPG_CH_W-1:0] mbox_req_channel;
  reg  [                      NL-1:0] mbox_rsp_valid = '0;
  reg  [           NL*`CPG_CMD_W-1:0] mbox_rsp_data = '0;
  wire [                      NL-1:0] dump_valid;
  reg  [                      NL-1:0] dump_ready = '0;
  wire [          NL*`CPG_DUMP_W-1:0] dump_data;
  wire [                      NL-1:0] snap_valid;
  reg  [                      NL-1:0] snap_ready = '0;
  wire [          NL*`CPG_SNAP_W-1:0] snap_data;
  wire [                      NL-1:0] lane_done_valid;
  wire [         NL*`CPG_BLOCK_W-1:0] lane_done_block;
  wire [                     NCH-1:0] chan_running;
  wire [     `CPG_MAX_CH*`CPG_RUN_W-1:0] chan_run;
  wire [     `CPG_MAX_CH*`CPG_SEQ_W-1:0] chan_cmd_seq;

  cpg_corr #(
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
      .time_break        (time_break),
      .l1_stream_valid   (l1_stream_valid),
      .l1_stream_index   (l1_stream_index),
      .l1_stream_i       (l1_stream_i),
      .l1_stream_q       (l1_stream_q),
      .l1_stream_ok      (l1_stream_ok),
      .l5_stream_valid   (l5_stream_valid),
      .l5_stream_index   (l5_stream_index),
      .l5_stream_i       (l5_stream_i),
      .l5_stream_q       (l5_stream_q),
      .l5_stream_ok      (l5_stream_ok),
      .epoch_enable      (epoch_enable),
      .l1_epoch_index    (epoch_index),
      .l1_epoch_number   (epoch_number),
      .l5_epoch_index    (epoch_index),
      .l5_epoch_number   (epoch_number),
      .seg_req_valid     (seg_req_valid),
      .seg_req_ready     (seg_req_ready),
      .seg_req_target    (seg_req_target),
      .seg_rsp_valid     (seg_rsp_valid),
      .seg_rsp_present   (seg_rsp_present),
      .seg_rsp_data      (seg_rsp_data),
      .seg_pop_valid     (seg_pop_valid),
      .seg_pop_target    (seg_pop_target),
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
      .code_rsp_data     (code_rsp_data),
      .ctab_req_valid    (ctab_req_valid),
      .ctab_req_ready    (ctab_req_ready),
      .ctab_req_channel  (ctab_req_channel),
      .ctab_req_parity   (ctab_req_parity),
      .ctab_rsp_valid    (ctab_rsp_valid),
      .ctab_rsp_data     (ctab_rsp_data),
      .mbox_req_valid    (mbox_req_valid),
      .mbox_req_ready    (mbox_req_ready),
      .mbox_req_channel  (mbox_req_channel),
      .mbox_rsp_valid    (mbox_rsp_valid),
      .mbox_rsp_data     (mbox_rsp_data),
      .dump_valid        (dump_valid),
      .dump_ready        (dump_ready),
      .dump_data         (dump_data),
      .snap_valid        (snap_valid),
      .snap_ready        (snap_ready),
      .snap_data         (snap_data),
      .lane_done_valid   (lane_done_valid),
      .lane_done_block   (lane_done_block),
      .chan_running      (chan_running),
      .chan_run          (chan_run),
      .chan_cmd_seq      (chan_cmd_seq)
  );

  // ---------------------------------------------------------------------------
  // Case data
  // ---------------------------------------------------------------------------
  typedef struct {
    int vis;
    logic [`CPG_CMD_W-1:0] word;
  } mbox_entry_t;
  typedef struct {
    int vis;
    logic [`CPG_CORR_W-1:0] word;
  } ctab_entry_t;
  typedef struct {
    int vis;
    logic [`CPG_SEG_W-1:0] word;
  } seg_entry_t;

  string                              case_name;
  int                                 band;
  int                                 first_block;
  int                                 num_blocks;
  int                                 last_block;
  int                                 sample_cycles;
  int                                 lanes_used        [  $];
  int                                 budget;
  bit                                 fast_lookups;
  int                                 break_after = -1;
  int                                 restart_block;
  int                                 restart_blocks;
  int                                 expect_overrun;
  int                                 count_late_corr;
  int                                 count_seg_late;
  longint                             stall_start       [  $];
  longint                             stall_end         [  $];
  logic        [     `CPG_TCFG_W-1:0] tcfg              [NCH];
  int                                 spacing1          [NCH];
  int                                 spacing2          [NCH];
  logic        [`CPG_CODE_WORD_W-1:0] code_mem          [int];
  mbox_entry_t                        mbox_q            [NCH] [$];
  ctab_entry_t                        ctab_q            [NCH] [$];
  logic        [     `CPG_CORR_W-1:0] ctab_live         [NCH] [2];
  bit                                 ctab_live_valid   [NCH] [2];
  logic        [     `CPG_CORR_W-1:0] trigger_q         [NCH] [$];
  seg_entry_t                         seg_q             [NCH] [$];
  longint                             epoch_idx_q       [  $];
  int                                 epoch_num_q       [  $];
  logic        [     `CPG_DUMP_W-1:0] exp_dump          [NCH] [$];
  logic        [     `CPG_SNAP_W-1:0] exp_snap          [NCH] [$];
  int unsigned                        sample_seed;
  logic        [                11:0] sample_word       [  $];
  bit                                 sample_bad        [  $];
  int                                 status_ch         [  $];
  logic        [                31:0] status_word       [  $];
  longint                             missing_q         [  $];
  int                                 invalid_q         [  $];

  int                                 errors = 0;
  int                                 mbox_count        [NCH];
  int                                 got_dumps         [NCH];
  int                                 got_snaps         [NCH];
  int                                 overrun_dumps = 0;
  longint                             cycle = 0;
  int                                 max_cycles_seen   [ NL];
  int                                 done_blocks       [ NL];
  int                                 next_done         [ NL];
  bit                                 finished = 0;

  function automatic int code_key(int target, int secondary, int word);
    return target * 1024 + secondary * 512 + word;
  endfunction

  // NCO state of a model case at each block start, after and before its events
  int                          state_channel = -1;
  logic [`CPG_NCO_STATE_W-1:0] state_start        [int];
  logic [`CPG_CODE_RATE_W-1:0] state_rate         [int];
  logic [`CPG_NCO_STATE_W-1:0] state_entry        [int];

  task automatic clear_case();
    lanes_used.delete();
    stall_start.delete();
    stall_end.delete();
    code_mem.delete();
    epoch_idx_q.delete();
    epoch_num_q.delete();
    missing_q.delete();
    invalid_q.delete();
    status_ch.delete();
    status_word.delete();
    sample_word.delete();
    sample_bad.delete();
    for (int ch = 0; ch < NCH; ch++) begin
      mbox_q[ch].delete();
      ctab_q[ch].delete();
      trigger_q[ch].delete();
      seg_q[ch].delete();
      exp_dump[ch].delete();
      exp_snap[ch].delete();
      ctab_live_valid[ch] = '{1'b0, 1'b0};
      mbox_count[ch]      = 0;
      got_dumps[ch]       = 0;
      got_snaps[ch]       = 0;
    end
    for (int l = 0; l < NL; l++) begin
      next_done[l]   = 0;
      done_blocks[l] = 0;
    end
    overrun_dumps = 0;
  endtask

  // One sample a line as in a model case: I in bits 11:6, Q in bits 5:0
  task automatic read_samples(input string path);
    int fd;
    logic [11:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open sample file %s", path);
      $display("RESULT: FAIL");
      $finish;
    end
    while ($fscanf(
        fd, "%h", word
    ) == 1) begin
      sample_word.push_back(word);
      sample_bad.push_back(1'b0);
    end
    $fclose(fd);
  endtask

  task automatic read_case(input string path);
    int fd;
    string line, key;
    int ch, vis, sec, word, a, b, c;
    longint la, lb;
    // wide enough for a command or a dump
    logic [((`CPG_DUMP_W > `CPG_CMD_W) ? `CPG_DUMP_W : `CPG_CMD_W)-1:0] wide;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open case file %s", path);
      $display("RESULT: FAIL");
      $finish;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 2) continue;
      void'($sscanf(line, "%s", key));
      case (key)
        "case": void'($sscanf(line, "case %s", case_name));
        "band": void'($sscanf(line, "band %d", band));
        "first_block": void'($sscanf(line, "first_block %d", first_block));
        "blocks": void'($sscanf(line, "blocks %d", num_blocks));
        "last_block": void'($sscanf(line, "last_block %d", last_block));
        "sample_cycles": void'($sscanf(line, "sample_cycles %d", sample_cycles));
        "budget": void'($sscanf(line, "budget %d", budget));
        "break": void'($sscanf(line, "break %d %d %d", break_after, restart_block, restart_blocks));
        "expect_overrun": void'($sscanf(line, "expect_overrun %d", expect_overrun));
        "count_late_corr": void'($sscanf(line, "count_late_corr %d", count_late_corr));
        "count_seg_late": void'($sscanf(line, "count_seg_late %d", count_seg_late));
        "lanes": begin
          string rest;
          rest = line.substr(6, line.len() - 1);
          while (rest.len() > 0) begin
            if ($sscanf(rest, "%d", a) != 1) break;
            lanes_used.push_back(a);
            while (rest.len() > 0 && rest[0] != " ") rest = rest.substr(1, rest.len() - 1);
            while (rest.len() > 0 && rest[0] == " ") rest = rest.substr(1, rest.len() - 1);
          end
        end
        "stall": begin
          void'($sscanf(line, "stall %d %d", la, lb));
          stall_start.push_back(la);
          stall_end.push_back(lb);
        end
        "tcfg": begin
          void'($sscanf(line, "tcfg %d %h", ch, wide));
          tcfg[ch] = wide[`CPG_TCFG_W-1:0];
        end
        "spacing": begin
          void'($sscanf(line, "spacing %d %d %d", ch, a, b));
          spacing1[ch] = a;
          spacing2[ch] = b;
        end
        "code": begin
          void'($sscanf(line, "code %d %d %d %h", ch, sec, word, wide));
          code_mem[code_key(ch, sec, word)] = wide[`CPG_CODE_WORD_W-1:0];
        end
        "mbox": begin
          mbox_entry_t e;
          void'($sscanf(line, "mbox %d %d %h", ch, vis, wide));
          e.vis  = vis;
          e.word = wide[`CPG_CMD_W-1:0];
          mbox_q[ch].push_back(e);
        end
        "ctab": begin
          ctab_entry_t e;
          void'($sscanf(line, "ctab %d %d %h", ch, vis, wide));
          e.vis  = vis;
          e.word = wide[`CPG_CORR_W-1:0];
          ctab_q[ch].push_back(e);
        end
        "trigger": begin
          void'($sscanf(line, "trigger %d %h", ch, wide));
          trigger_q[ch].push_back(wide[`CPG_CORR_W-1:0]);
        end
        "seg": begin
          seg_entry_t e;
          void'($sscanf(line, "seg %d %d %h", ch, vis, wide));
          e.vis  = vis;
          e.word = wide[`CPG_SEG_W-1:0];
          seg_q[ch].push_back(e);
        end
        "epoch": begin
          void'($sscanf(line, "epoch %d %d", la, a));
          epoch_idx_q.push_back(la);
          epoch_num_q.push_back(a);
        end
        "status": begin
          int d;
          void'($sscanf(line, "status %d %d %d %d %d", ch, a, b, c, d));
          status_ch.push_back(ch);
          status_word.push_back({8'd0, 8'(c), 8'(b), 6'd0, 1'(d), 1'(a)});
        end
        "dump": begin
          void'($sscanf(line, "dump %d %h", ch, wide));
          exp_dump[ch].push_back(wide[`CPG_DUMP_W-1:0]);
        end
        "snap": begin
          void'($sscanf(line, "snap %d %h", ch, wide));
          exp_snap[ch].push_back(wide[`CPG_SNAP_W-1:0]);
        end
        "samples": void'($sscanf(line, "samples %d", sample_seed));
        "sample_file": begin
          string sample_path;
          void'($sscanf(line, "sample_file %s", sample_path));
          read_samples(sample_path);
        end
        "missing": begin
          void'($sscanf(line, "missing %d", la));
          missing_q.push_back(la);
        end
        "invalid_block": begin
          void'($sscanf(line, "invalid_block %d", a));
          invalid_q.push_back(a);
        end
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  // A lane case folder written by the reference model: one channel from its START
  task automatic read_model_case(input string dir);
    logic [63:0] params[0:18];
    logic [`CPG_TCFG_W-1:0] tcfg_word[0:0];
    logic [63:0] primary[0:`CPG_CODE_WORDS_PRIMARY-1];
    logic [63:0] secondary[0:`CPG_CODE_WORDS_SECONDARY-1];
    logic [`CPG_CMD_W-1:0] command[0:0];
    logic [`CPG_SEG_W-1:0] segments[0:255];
    logic [`CPG_CORR_W-1:0] corrections[0:1023];
    logic [31:0] corr_visible[0:1023];
    logic [63:0] blocks[0:4095];
    logic [`CPG_DUMP_W-1:0] dumps[0:1023];
    logic [`CPG_SNAP_W-1:0] snaps[0:1023];
    logic [11:0] samples[0:262143];
    logic [`CPG_NCO_STATE_W-1:0] starts[0:4095];
    logic [`CPG_CODE_RATE_W-1:0] rates[0:4095];
    logic [`CPG_NCO_STATE_W-1:0] entries[0:4096];
    int ch, nseg, ncorr, ndump, nsnap, nsample;
    $readmemh({dir, "/params.hex"}, params);
    $readmemh({dir, "/tcfg.hex"}, tcfg_word);
    $readmemh({dir, "/code.hex"}, primary);
    $readmemh({dir, "/secondary.hex"}, secondary);
    $readmemh({dir, "/command.hex"}, command);
    $readmemh({dir, "/segments.hex"}, segments);
    $readmemh({dir, "/corrections.hex"}, corrections);
    $readmemh({dir, "/corr_visible.hex"}, corr_visible);
    $readmemh({dir, "/blocks.hex"}, blocks);
    $readmemh({dir, "/dumps.hex"}, dumps);
    $readmemh({dir, "/snapshots.hex"}, snaps);
    $readmemh({dir, "/samples.hex"}, samples);
    $readmemh({dir, "/block_start.hex"}, starts);
    $readmemh({dir, "/block_rate.hex"}, rates);
    $readmemh({dir, "/context.hex"}, entries);
    band          = int'(params[0]);
    ch            = int'(params[1]);
    first_block   = int'(params[3]);
    num_blocks    = int'(params[4]) + 2;
    last_block    = first_block + int'(params[4]) - 1;
    spacing1[ch]  = int'(params[5]);
    spacing2[ch]  = int'(params[6]);
    nseg          = int'(params[12]);
    ncorr         = int'(params[13]);
    ndump         = int'(params[14]);
    nsnap         = int'(params[15]);
    nsample       = int'(params[16]);
    sample_cycles = 2;
    if (ncorr > $size(corrections) || nseg > $size(segments)) begin
      $error("lane case %s has %0d corrections and %0d segments, more than the testbench holds", dir,
             ncorr, nseg);
      $display("RESULT: FAIL");
      $finish;
    end
    lanes_used.push_back(ch < 24 ? ch / 12 : 2 + (ch - 24) / 6);
    tcfg[ch] = tcfg_word[0];
    for (int w = 0; w < `CPG_CODE_WORDS_PRIMARY; w++) code_mem[code_key(ch, 0, w)] = primary[w];
    for (int w = 0; w < `CPG_CODE_WORDS_SECONDARY; w++) begin
      code_mem[code_key(ch, 1, w)] = secondary[w];
    end
    begin
      mbox_entry_t e;
      e.vis  = first_block;
      e.word = command[0];
      mbox_q[ch].push_back(e);
    end
    for (int n = 0; n < nseg; n++) begin
      seg_entry_t e;
      e.vis  = first_block;
      e.word = segments[n];
      seg_q[ch].push_back(e);
    end
    for (int n = 0; n < ncorr; n++) begin
      ctab_entry_t e;
      e.vis  = int'(corr_visible[n]);
      e.word = corrections[n];
      ctab_q[ch].push_back(e);
    end
    // An entry is looked up at the blocks of its due block's parity, from the one
    // after the START on, and is late when the first of them that sees it is past
    // its block. A later entry of the same parity seen by then replaces it.
    for (int n = 0; n < ncorr; n++) begin
      longint due;
      longint applied;
      bit replaced;
      due = longint'(corrections[n][`CPG_CORR_BLOCK]);
      applied = due;
      if (longint'(corr_visible[n]) > applied) applied = longint'(corr_visible[n]);
      if (longint'(first_block) + 1 > applied) applied = longint'(first_block) + 1;
      if ((applied - due) % 2 != 0) applied++;
      replaced = 1'b0;
      for (int m = n + 1; m < ncorr; m++) begin
        if (corrections[m][`CPG_CORR_BLOCK_LSB] == corrections[n][`CPG_CORR_BLOCK_LSB] &&
            longint'(corr_visible[m]) <= applied) begin
          replaced = 1'b1;
        end
      end
      if (corrections[n][`CPG_CORR_RUN] == params[2][`CPG_RUN_W-1:0] && !replaced &&
          applied > due) begin
        count_late_corr++;
      end
    end
    state_channel = ch;
    for (int k = 0; k < int'(params[4]); k++) begin
      state_start[first_block+k] = starts[k];
      state_rate[first_block+k]  = rates[k];
      state_entry[first_block+k] = entries[k];
    end
    state_entry[first_block+int'(params[4])] = entries[int'(params[4])];
    for (int n = 0; n < ndump; n++) exp_dump[ch].push_back(dumps[n]);
    for (int n = 0; n < nsnap; n++) exp_snap[ch].push_back(snaps[n]);
    // an invalid block marks its zero samples as missing, or its first sample if none is
    for (int n = 0; n < nsample; n++) begin
      sample_word.push_back(samples[n]);
      sample_bad.push_back(!blocks[n/1024][0] && samples[n] == 12'd0);
    end
    for (int k = 0; k < int'(params[4]); k++) begin
      if (!blocks[k][0]) begin
        bit any;
        any = 0;
        for (int n = 1024 * k; n < 1024 * k + 1024 && n < nsample; n++) any |= sample_bad[n];
        if (!any) sample_bad[1024*k] = 1'b1;
      end
      if (blocks[k][1]) begin
        epoch_idx_q.push_back(
            (longint'(first_block) + longint'(k)) * 1024 + longint'(blocks[k][11:2]));
        epoch_num_q.push_back(int'(blocks[k][63:32]));
      end
    end
    case_name = dir;
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  semaphore reg_lock = new(1);

  task automatic reg_access(input bit write, input [15:0] addr, input [31:0] wdata,
                            output [31:0] rdata, output bit error);
    reg_lock.get(1);
    @(posedge clk);
    reg_req_valid <= 1'b1;
    reg_req_write <= write;
    reg_req_addr  <= addr;
    reg_req_wdata <= wdata;
    @(posedge clk);
    reg_req_valid <= 1'b0;
    while (!reg_rsp_valid) @(posedge clk);
    rdata = reg_rsp_rdata;
    error = reg_rsp_error;
    reg_lock.put(1);
  endtask

  task automatic reg_write(input [15:0] addr, input [31:0] wdata, input bit expect_error);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error != expect_error) begin
      $error("register write %h: error %0d, expected %0d", addr, error, expect_error);
      errors++;
    end
  endtask

  task automatic reg_read(input [15:0] addr, output [31:0] rdata, input bit expect_error);
    bit error;
    reg_access(1'b0, addr, 32'd0, rdata, error);
    if (error != expect_error) begin
      $error("register read %h: error %0d, expected %0d", addr, error, expect_error);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lookup servers: random ready, one to three cycles of latency, in order
  // ---------------------------------------------------------------------------
  // +fast_lookups: always ready, answered in the next cycle, so turn timing is the lane's own
  function automatic longint latency();
    return fast_lookups ? 1 : longint'($urandom_range(1, 3));
  endfunction

  function automatic bit take_request();
    return fast_lookups || ($urandom_range(0, 3) != 0);
  endfunction

  function automatic int lookup_block(int ch);
    return first_block + mbox_count[ch] - 1;
  endfunction

  function automatic logic [`CPG_CMD_W-1:0] mbox_answer(int ch);
    logic [`CPG_CMD_W-1:0] answer;
    int blk;
    answer = '0;
    blk = lookup_block(ch);
    for (int n = 0; n < mbox_q[ch].size(); n++)
    if (mbox_q[ch][n].vis <= blk) answer = mbox_q[ch][n].word;
    return answer;
  endfunction

  // The table keeps an entry per channel and parity of the due block
  function automatic logic [`CPG_CORR_W-1:0] ctab_answer(int ch, bit parity);
    logic [`CPG_CORR_W-1:0] answer;
    int blk;
    answer = '0;
    blk = lookup_block(ch);
    for (int n = 0; n < ctab_q[ch].size(); n++) begin
      if (ctab_q[ch][n].vis <= blk && ctab_q[ch][n].word[`CPG_CORR_BLOCK_LSB] == parity) begin
        answer = ctab_q[ch][n].word;
      end
    end
    if (ctab_live_valid[ch][parity]) answer = ctab_live[ch][parity];
    return answer;
  endfunction

  typedef struct {
    longint due;
    logic [`CPG_CMD_W-1:0] data;
    bit present;
  } pending_t;

  pending_t mbox_pend[NL][$];
  pending_t ctab_pend[NL][$];
  pending_t seg_pend [NL][$];
  pending_t tcfg_pend[NL][$];
  pending_t code_pend[NL][$];

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    for (int l = 0; l < NL; l++) begin
      pending_t p;
      int ch;
      if (!rst_n) begin
        // the servers are reset with the design and owe nothing afterwards
        mbox_pend[l].delete();
        ctab_pend[l].delete();
        seg_pend[l].delete();
        tcfg_pend[l].delete();
        code_pend[l].delete();
        mbox_rsp_valid[l] <= 1'b0;
        ctab_rsp_valid[l] <= 1'b0;
        seg_rsp_valid[l]  <= 1'b0;
        tcfg_rsp_valid[l] <= 1'b0;
        code_rsp_valid[l] <= 1'b0;
        continue;
      end
      // mailbox
      if (mbox_req_valid[l] && mbox_req_ready[l]) begin
        ch = int'(mbox_req_channel[l*`CPG_CH_W+:`CPG_CH_W]);
        mbox_count[ch]++;
        p.due = cycle + latency();
        p.data = mbox_answer(ch);
        p.present = 1'b1;
        mbox_pend[l].push_back(p);
      end
      if (ctab_req_valid[l] && ctab_req_ready[l]) begin
        ch = int'(ctab_req_channel[l*`CPG_CH_W+:`CPG_CH_W]);
        if (ctab_req_parity[l] != 1'(lookup_block(ch) % 2)) begin
          $error("channel %0d looked up parity %0d for block %0d", ch, ctab_req_parity[l],
                 lookup_block(ch));
          errors++;
        end
        p.due = cycle + latency();
        p.data = '0;
        p.data[`CPG_CORR_W-1:0] = ctab_answer(ch, ctab_req_parity[l]);
        p.present = 1'b1;
        ctab_pend[l].push_back(p);
      end
      if (seg_req_valid[l] && seg_req_ready[l]) begin
        ch = int'(seg_req_target[l*`CPG_TARGET_W+:`CPG_TARGET_W]);
        p.due = cycle + latency();
        p.data = '0;
        p.present = 1'b0;
        if (seg_q[ch].size() > 0 && seg_q[ch][0].vis <= lookup_block(ch)) begin
          p.data[`CPG_SEG_W-1:0] = seg_q[ch][0].word;
          p.present = 1'b1;
        end
        seg_pend[l].push_back(p);
      end
      if (seg_pop_valid[l]) begin
        ch = int'(seg_pop_target[l*`CPG_TARGET_W+:`CPG_TARGET_W]);
        if (seg_q[ch].size() == 0) begin
          $error("segment pop for channel %0d with an empty queue", ch);
          errors++;
        end else begin
          void'(seg_q[ch].pop_front());
        end
      end
      if (tcfg_req_valid[l] && tcfg_req_ready[l]) begin
        ch = int'(tcfg_req_target[l*`CPG_TARGET_W+:`CPG_TARGET_W]);
        p.due = cycle + latency();
        p.data = '0;
        p.data[`CPG_TCFG_W-1:0] = tcfg[ch];
        p.present = 1'b1;
        tcfg_pend[l].push_back(p);
      end
      if (code_req_valid[l] && code_req_ready[l]) begin
        int key;
        ch = int'(code_req_target[l*`CPG_TARGET_W+:`CPG_TARGET_W]);
        key = code_key(ch, int'(code_req_secondary[l]), int'(code_req_word[l*8+:8]));
        p.due = cycle + latency();
        p.data = '0;
        if (code_mem.exists(key)) p.data[`CPG_CODE_WORD_W-1:0] = code_mem[key];
        p.present = 1'b1;
        code_pend[l].push_back(p);
      end

      // responses, at most one per port per cycle and never before the due cycle
      mbox_rsp_valid[l] <= 1'b0;
      ctab_rsp_valid[l] <= 1'b0;
      seg_rsp_valid[l]  <= 1'b0;
      tcfg_rsp_valid[l] <= 1'b0;
      code_rsp_valid[l] <= 1'b0;
      if (mbox_pend[l].size() > 0 && mbox_pend[l][0].due <= cycle) begin
        p = mbox_pend[l].pop_front();
        mbox_rsp_valid[l] <= 1'b1;
        mbox_rsp_data[l*`CPG_CMD_W+:`CPG_CMD_W] <= p.data;
      end
      if (ctab_pend[l].size() > 0 && ctab_pend[l][0].due <= cycle) begin
        p = ctab_pend[l].pop_front();
        ctab_rsp_valid[l] <= 1'b1;
        ctab_rsp_data[l*`CPG_CORR_W+:`CPG_CORR_W] <= p.data[`CPG_CORR_W-1:0];
      end
      if (seg_pend[l].size() > 0 && seg_pend[l][0].due <= cycle) begin
        p = seg_pend[l].pop_front();
        seg_rsp_valid[l] <= 1'b1;
        seg_rsp_present[l] <= p.present;
        seg_rsp_data[l*`CPG_SEG_W+:`CPG_SEG_W] <= p.data[`CPG_SEG_W-1:0];
      end
      if (tcfg_pend[l].size() > 0 && tcfg_pend[l][0].due <= cycle) begin
        p = tcfg_pend[l].pop_front();
        tcfg_rsp_valid[l] <= 1'b1;
        tcfg_rsp_data[l*`CPG_TCFG_W+:`CPG_TCFG_W] <= p.data[`CPG_TCFG_W-1:0];
      end
      if (code_pend[l].size() > 0 && code_pend[l][0].due <= cycle) begin
        p = code_pend[l].pop_front();
        code_rsp_valid[l] <= 1'b1;
        code_rsp_data[l*`CPG_CODE_WORD_W+:`CPG_CODE_WORD_W] <= p.data[`CPG_CODE_WORD_W-1:0];
      end

      // ready with some backpressure
      mbox_req_ready[l] <= take_request();
      ctab_req_ready[l] <= take_request();
      seg_req_ready[l]  <= take_request();
      tcfg_req_ready[l] <= take_request();
      code_req_ready[l] <= take_request();
    end
  end

  // ---------------------------------------------------------------------------
  // Stream and epochs
  // ---------------------------------------------------------------------------
  longint stream_at = 0;

  // samples from xorshift32, the same sequence the case writer used
  int unsigned stream_state;
  real credit = 0.0;
  bit stream_done = 1'b0;
  bit stop_stream = 1'b0;

  task automatic play_blocks(input int from_block, input int blocks);
    longint base;
    longint index;
    int unsigned state;
    bit ok;
    int nibble[4];
    int value_i, value_q;
    base  = longint'(from_block) * 1024;
    state = stream_state;
    for (int n = 0; n < blocks * 1024; n++) begin
      if (stop_stream) break;
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      index = base + longint'(n);
      ok = 1'b1;
      foreach (missing_q[k]) if (missing_q[k] == index) ok = 1'b0;
      foreach (invalid_q[k]) if (invalid_q[k] == int'(index >> 10)) ok = 1'b0;
      for (int b = 0; b < 4; b++) nibble[b] = int'((state >> (4 * b)) & 15) - 8;
      if (sample_word.size() > 0) begin
        // samples given by the model, padded with zeros past its last block
        value_i = 0;
        value_q = 0;
        if (n < sample_word.size()) begin
          value_i = int'($signed(sample_word[n][11:6]));
          value_q = int'($signed(sample_word[n][5:0]));
          ok      = !sample_bad[n];
        end
      end else if (!ok) begin
        value_i = 0;
        value_q = 0;
      end else if (band == 0) begin
        value_i = 2 * nibble[0] + 1 + 2 * nibble[1] + 1;
        value_q = 2 * nibble[2] + 1 + 2 * nibble[3] + 1;
      end else begin
        value_i = 2 * nibble[0] + 1;
        value_q = 2 * nibble[2] + 1;
      end
      if (sample_cycles > 0) begin
        repeat (sample_cycles - 1) @(posedge clk);
      end else begin
        // nominal rate: 360 MHz over 20.46 or 40.92 Msps
        credit += CORE_MHZ / ((band != 0) ? 40.92 : 20.46);
        while (credit >= 2.0) begin
          @(posedge clk);
          credit -= 1.0;
        end
        credit -= 1.0;
      end
      if (band == 0) begin
        l1_stream_valid <= 1'b1;
        l1_stream_index <= index;
        l1_stream_i     <= value_i[5:0];
        l1_stream_q     <= value_q[5:0];
        l1_stream_ok    <= ok;
      end else begin
        l5_stream_valid <= 1'b1;
        l5_stream_index <= index;
        l5_stream_i     <= value_i[4:0];
        l5_stream_q     <= value_q[4:0];
        l5_stream_ok    <= ok;
      end
      stream_at = index;
      @(posedge clk);
      l1_stream_valid <= 1'b0;
      l5_stream_valid <= 1'b0;
      if (epoch_idx_q.size() > 0 && epoch_idx_q[0] == index) begin
        void'(epoch_idx_q.pop_front());
        void'(epoch_num_q.pop_front());
      end
      epoch_index  <= (epoch_idx_q.size() > 0) ? epoch_idx_q[0] : '1;
      epoch_number <= (epoch_num_q.size() > 0) ? epoch_num_q[0] : '0;
    end
    stream_state = state;
  endtask

  // A time break after the lanes have finished a block, then the count starts again
  task automatic play_stream();
    stream_state = sample_seed;
    if (break_after < 0) begin
      play_blocks(first_block, num_blocks);
    end else begin
      play_blocks(first_block, break_after - first_block + 1);
      foreach (lanes_used[n]) while (next_done[lanes_used[n]] <= break_after) @(posedge clk);
      repeat (20) @(posedge clk);
      time_break <= 1'b1;
      @(posedge clk);
      time_break <= 1'b0;
      repeat (5) @(posedge clk);
      if (chan_running != '0) begin
        $error("channels still running after the time break: %h", chan_running);
        errors++;
      end
      for (int ch = 0; ch < NCH; ch++) mbox_count[ch] = 0;
      first_block = restart_block;
      foreach (lanes_used[n]) next_done[lanes_used[n]] = restart_block;
      repeat (20) @(posedge clk);
      play_blocks(restart_block, restart_blocks);
    end
    stream_done = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Output monitors
  // ---------------------------------------------------------------------------
  // +dump_log: every dump taken, as channel and word
  int dump_log = 0;
  longint max_cycles = 4_000_000;

  function automatic bit stalled();
    foreach (stall_start[n]) if (stream_at >= stall_start[n] && stream_at < stall_end[n]) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    for (int l = 0; l < NL; l++) begin
      dump_ready[l] <= !stalled();
      snap_ready[l] <= fast_lookups || ($urandom_range(0, 4) != 0);
    end
  end

  always @(posedge clk) begin
    for (int l = 0; l < NL; l++) begin
      if (!rst_n) continue;
      if (dump_valid[l] && dump_ready[l]) begin
        logic [`CPG_DUMP_W-1:0] got;
        logic [`CPG_DUMP_W-1:0] want;
        logic [`CPG_DUMP_W-1:0] mask;
        logic [17:0] dump_flags;
        int ch;
        got = dump_data[l*`CPG_DUMP_W+:`CPG_DUMP_W];
        ch = int'(got[`CPG_DUMP_CHANNEL]);
        mask = '1;
        dump_flags = got[`CPG_DUMP_FLAGS];
        if (expect_overrun != 0 && dump_flags[`CPG_DFLAG_OVERRUN]) begin
          // overwritten samples make the sums and flags of this dump unknowable
          mask[`CPG_DUMP_ACC]   = '0;
          mask[`CPG_DUMP_FLAGS] = '0;
          overrun_dumps++;
        end
        if (got_dumps[ch] < exp_dump[ch].size()) begin
          want = exp_dump[ch][got_dumps[ch]];
          if ((got & mask) !== (want & mask)) begin
            $error("channel %0d dump %0d mismatch", ch, got_dumps[ch]);
            $display("  got  %h", got);
            $display("  want %h", want);
            $display("  got  period %0d index %0d flags %h", got[`CPG_DUMP_PERIOD],
                     got[`CPG_DUMP_EPOCH_INDEX], got[`CPG_DUMP_FLAGS]);
            $display("  want period %0d index %0d flags %h", want[`CPG_DUMP_PERIOD],
                     want[`CPG_DUMP_EPOCH_INDEX], want[`CPG_DUMP_FLAGS]);
            errors++;
          end
        end
        if (dump_log != 0) $fwrite(dump_log, "%0d %h\n", ch, got);
        got_dumps[ch]++;
        // the loop's correction for this dump, due two blocks after its epoch block
        if (trigger_q[ch].size() > 0) begin
          logic [`CPG_CORR_W-1:0] entry;
          entry = trigger_q[ch].pop_front();
          entry[`CPG_CORR_BLOCK] = got[`CPG_DUMP_BLOCK] + 2;
          ctab_live[ch][entry[`CPG_CORR_BLOCK_LSB]] = entry;
          ctab_live_valid[ch][entry[`CPG_CORR_BLOCK_LSB]] = 1'b1;
        end
      end
      if (snap_valid[l] && snap_ready[l]) begin
        logic [`CPG_SNAP_W-1:0] got;
        logic [9:0] flags;
        int ch;
        got = snap_data[l*`CPG_SNAP_W+:`CPG_SNAP_W];
        ch  = int'(got[`CPG_SNAP_CHANNEL]);
        if (got_snaps[ch] < exp_snap[ch].size()) begin
          flags = got[`CPG_SNAP_FLAGS];
          if (got !== exp_snap[ch][got_snaps[ch]] &&
              !(expect_overrun != 0 && flags[`CPG_SFLAG_INVALID_BLOCK])) begin
            $error("channel %0d snapshot %0d mismatch", ch, got_snaps[ch]);
            $display("  got  %h", got);
            $display("  want %h", exp_snap[ch][got_snaps[ch]]);
            errors++;
          end
        end
        got_snaps[ch]++;
      end
      if (lane_done_valid[l]) begin
        int blk;
        blk = int'(lane_done_block[l*`CPG_BLOCK_W+:`CPG_BLOCK_W]);
        if (next_done[l] == 0) next_done[l] = first_block;
        if (blk != next_done[l]) begin
          $error("lane %0d done with block %0d, expected %0d", l, blk, next_done[l]);
          errors++;
        end
        next_done[l] = blk + 1;
        done_blocks[l]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // NCO state of a model case, bit for bit at every block start
  // ---------------------------------------------------------------------------
  // Each turn of the case channel loads the running context and the block-start
  // values of F, the F step and G, which must equal the model's state after the
  // block's correction and segment switch. The prediction context written back
  // must equal the model's state entering the next block.
  int state_turns = 0;
  int state_stores = 0;
  int corr_blocks_checked = 0;

  function automatic logic [`CPG_FREQ_W-1:0] rate_step(input [`CPG_NCO_STATE_W-1:0] state);
    return `CPG_FREQ_W'($signed(state[`CPG_NCO_RATE_P]) >>> `CPG_RATE_SHIFT) +
        `CPG_FREQ_W'($signed(state[`CPG_NCO_RATE_O]) >>> `CPG_RATE_SHIFT);
  endfunction

  // The running context keeps the noise LFSR of the next sample to correlate, which is
  // CPG_CORR_LAG samples before the block start
  function automatic logic [`CPG_PN_W-1:0] lfsr_after(input [`CPG_PN_W-1:0] seed, input int steps);
    logic [`CPG_PN_W-1:0] state;
    state = seed;
    repeat (steps) state = {state[`CPG_PN_W-2:0], state[22] ^ state[17]};
    return state;
  endfunction

  // a correction was applied where the model's offset part changes at the block start
  function automatic bit corrected(int blk);
    logic [`CPG_NCO_STATE_W-1:0] entering;
    logic [`CPG_NCO_STATE_W-1:0] started;
    entering = state_entry[blk];
    started  = state_start[blk];
    return entering[`CPG_NCO_FREQ_O] != started[`CPG_NCO_FREQ_O] ||
        entering[`CPG_NCO_RATE_O] != started[`CPG_NCO_RATE_O] ||
        entering[`CPG_NCO_CODE_DLL] != started[`CPG_NCO_CODE_DLL];
  endfunction

  task automatic check_turn(input int ch, input int blk, input [`CPG_CTXB_W-1:0] ctx,
                            input [`CPG_FREQ_W-1:0] freq, input [`CPG_FREQ_W-1:0] step,
                            input [`CPG_CODE_RATE_W-1:0] code_rate);
    logic [`CPG_NCO_STATE_W-1:0] want;
    logic [`CPG_NCO_STATE_W-1:0] last;
    if (ch != state_channel || !state_start.exists(blk)) return;
    want = state_start[blk];
    if (state_start.exists(blk - 1)) begin
      last = state_start[blk-1];
      want[`CPG_NCO_PN] = lfsr_after(last[`CPG_NCO_PN], `CPG_BLOCK_LEN - `CPG_CORR_LAG);
    end
    state_turns++;
    if (corrected(blk)) corr_blocks_checked++;
    if (ctx[`CPG_CTXB_PHASE] !== want[`CPG_NCO_PHASE] ||
        ctx[`CPG_CTXB_CODE_FRAC] !== want[`CPG_NCO_CODE_FRAC] ||
        ctx[`CPG_CTXB_CODE_CHIP] !== want[`CPG_NCO_CODE_CHIP] ||
        ctx[`CPG_CTXB_CODE_PERIOD] !== want[`CPG_NCO_CODE_PERIOD] ||
        ctx[`CPG_CTXB_SEC_INDEX] !== want[`CPG_NCO_SEC_INDEX] ||
        ctx[`CPG_CTXB_PN] !== want[`CPG_NCO_PN] ||
        freq !== want[`CPG_NCO_FREQ_P] + want[`CPG_NCO_FREQ_O] || step !== rate_step(
            want
        ) || code_rate !== state_rate[blk]) begin
      $error("channel %0d NCO state at the start of block %0d differs from the model", ch, blk);
      $display("  got  P %h C %h.%h.%h sec %0d pn %h", ctx[`CPG_CTXB_PHASE],
               ctx[`CPG_CTXB_CODE_PERIOD], ctx[`CPG_CTXB_CODE_CHIP], ctx[`CPG_CTXB_CODE_FRAC],
               ctx[`CPG_CTXB_SEC_INDEX], ctx[`CPG_CTXB_PN]);
      $display("  want P %h C %h.%h.%h sec %0d pn %h", want[`CPG_NCO_PHASE],
               want[`CPG_NCO_CODE_PERIOD], want[`CPG_NCO_CODE_CHIP], want[`CPG_NCO_CODE_FRAC],
               want[`CPG_NCO_SEC_INDEX], want[`CPG_NCO_PN]);
      $display("  got  F %h step %h G %h", freq, step, code_rate);
      $display("  want F %h step %h G %h", want[`CPG_NCO_FREQ_P] + want[`CPG_NCO_FREQ_O],
               rate_step(want), state_rate[blk]);
      errors++;
    end
  endtask

  task automatic check_store(input int ch, input int blk, input [`CPG_CTXA_W-1:0] ctx);
    logic [`CPG_NCO_STATE_W-1:0] want;
    if (ch != state_channel || !state_entry.exists(blk + 1) || !state_start.exists(blk)) return;
    want = state_entry[blk+1];
    state_stores++;
    if (ctx[`CPG_CTXA_FREQ_P] !== want[`CPG_NCO_FREQ_P] ||
        ctx[`CPG_CTXA_FREQ_O] !== want[`CPG_NCO_FREQ_O] ||
        ctx[`CPG_CTXA_RATE_P] !== want[`CPG_NCO_RATE_P] ||
        ctx[`CPG_CTXA_RATE_O] !== want[`CPG_NCO_RATE_O] ||
        ctx[`CPG_CTXA_JERK] !== want[`CPG_NCO_JERK] ||
        ctx[`CPG_CTXA_CODE_SEG] !== want[`CPG_NCO_CODE_SEG] ||
        ctx[`CPG_CTXA_CODE_DLL] !== want[`CPG_NCO_CODE_DLL]) begin
      $error("channel %0d prediction context after block %0d differs from the model", ch, blk);
      $display("  got  Fp %h Fo %h Rp %h Ro %h J %h Gseg %h Gdll %h", ctx[`CPG_CTXA_FREQ_P],
               ctx[`CPG_CTXA_FREQ_O], ctx[`CPG_CTXA_RATE_P], ctx[`CPG_CTXA_RATE_O],
               ctx[`CPG_CTXA_JERK], ctx[`CPG_CTXA_CODE_SEG], ctx[`CPG_CTXA_CODE_DLL]);
      $display("  want Fp %h Fo %h Rp %h Ro %h J %h Gseg %h Gdll %h", want[`CPG_NCO_FREQ_P],
               want[`CPG_NCO_FREQ_O], want[`CPG_NCO_RATE_P], want[`CPG_NCO_RATE_O],
               want[`CPG_NCO_JERK], want[`CPG_NCO_CODE_SEG], want[`CPG_NCO_CODE_DLL]);
      errors++;
    end
  endtask

  // Reads the lane's load and the prep's write-back, inside the design
  for (genvar l = 0; l < 2; l++) begin : g_state_l1
    always @(posedge clk) begin
      if (rst_n && state_channel >= 0) begin
        if (u_dut.g_l1_lane[l].u_lane.load_now &&
            u_dut.g_l1_lane[l].u_lane.plan_kind == `CPG_PLAN_RUN) begin
          check_turn(int'(u_dut.g_l1_lane[l].u_lane.plan_global_channel),
                     int'(u_dut.g_l1_lane[l].u_lane.plan_block), u_dut.g_l1_lane[l].u_lane.load_ctx,
                     u_dut.g_l1_lane[l].u_lane.plan_freq, u_dut.g_l1_lane[l].u_lane.plan_rate,
                     u_dut.g_l1_lane[l].u_lane.plan_code_rate);
        end
        if (u_dut.g_l1_lane[l].u_lane.u_prep.ctxa_write) begin
          check_store(int'(u_dut.g_l1_lane[l].u_lane.u_prep.global_channel),
                      int'(u_dut.g_l1_lane[l].u_lane.u_prep.block_reg),
                      u_dut.g_l1_lane[l].u_lane.u_prep.ctxa_wdata);
        end
      end
    end
  end

  if (L5_EN) begin : g_state_l5
    for (genvar l = 2; l < 4; l++) begin : g_lane
      always @(posedge clk) begin
        if (rst_n && state_channel >= 0) begin
          if (u_dut.g_l5.g_l5_lane[l].u_lane.load_now &&
              u_dut.g_l5.g_l5_lane[l].u_lane.plan_kind == `CPG_PLAN_RUN) begin
            check_turn(int'(u_dut.g_l5.g_l5_lane[l].u_lane.plan_global_channel),
                       int'(u_dut.g_l5.g_l5_lane[l].u_lane.plan_block),
                       u_dut.g_l5.g_l5_lane[l].u_lane.load_ctx,
                       u_dut.g_l5.g_l5_lane[l].u_lane.plan_freq,
                       u_dut.g_l5.g_l5_lane[l].u_lane.plan_rate,
                       u_dut.g_l5.g_l5_lane[l].u_lane.plan_code_rate);
          end
          if (u_dut.g_l5.g_l5_lane[l].u_lane.u_prep.ctxa_write) begin
            check_store(int'(u_dut.g_l5.g_l5_lane[l].u_lane.u_prep.global_channel),
                        int'(u_dut.g_l5.g_l5_lane[l].u_lane.u_prep.block_reg),
                        u_dut.g_l5.g_l5_lane[l].u_lane.u_prep.ctxa_wdata);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt pulses, counted since the last reset
  // ---------------------------------------------------------------------------
  int irq_overrun = 0;
  int irq_late_corr = 0;
  int irq_seg_late = 0;
  bit irq_unknown = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_overrun   <= 0;
      irq_late_corr <= 0;
      irq_seg_late  <= 0;
    end else begin
      if ($isunknown(irq_event) && !irq_unknown) begin
        $error("interrupt lines unknown: %b", irq_event);
        irq_unknown <= 1'b1;
        errors++;
      end
      if (irq_event[`CPG_IRQ_LANE_OVERRUN] === 1'b1) irq_overrun <= irq_overrun + 1;
      if (irq_event[`CPG_IRQ_LATE_CORR] === 1'b1) irq_late_corr <= irq_late_corr + 1;
      if (irq_event[`CPG_IRQ_SEG_LATE] === 1'b1) irq_seg_late <= irq_seg_late + 1;
    end
  end

  // One pulse can stand for events of several lanes, and never for none
  task automatic check_counter(input string name, input [31:0] value, input int pulses,
                               input bit exact);
    if ($isunknown(value)) begin
      $error("%s counter unknown: %h", name, value);
      errors++;
    end else if ((value != 0) != (pulses != 0) || longint'(value) < longint'(pulses) ||
                 (exact && longint'(value) != longint'(pulses))) begin
      $error("%s counter %0d after %0d interrupt pulses", name, value, pulses);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle budget: the cycles each lane spends on a block, read after each block
  // ---------------------------------------------------------------------------
  task automatic watch_budget();
    logic [31:0] value;
    int seen[NL];
    forever begin
      @(posedge clk);
      foreach (lanes_used[n]) begin
        int l;
        l = lanes_used[n];
        if (done_blocks[l] > seen[l] + 0 && done_blocks[l] >= 2) begin
          seen[l] = done_blocks[l];
          reg_read(`CPG_REGION_CORR + 16'h30 + 16'(4 * l), value, 1'b0);
          if (int'(value) > max_cycles_seen[l]) max_cycles_seen[l] = int'(value);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    string name;
    string root;
    string sweep_band;
    logic [31:0] value;
    int lanes_finished;
    if (!$value$plusargs("root=%s", root)) root = ".";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("dump_log=%s", path)) dump_log = $fopen(path, "w");
    if ($value$plusargs("bias_sweep=%s", sweep_band)) begin
      // the zero-Doppler delay sweep of the code-bias check, written by its script
      dump_log = $fopen("bias_dumps.txt", "w");
      if ($system(
              {"python3 ", root, "/dv/unit/bias/bias_lane.py write --band ", sweep_band, " --out bias"}
          ) != 0) begin
        $error("the sweep case was not written");
        $display("RESULT: FAIL");
        $finish;
      end
      read_case("bias/case.txt");
    end else if ($value$plusargs("model_case=%s", name)) begin
      // the reference model writes the case into this run's folder
      if ($system(
              {"PYTHONPATH=", root, "/dv/model python3 -m cpg_model lane-cases --out model ", name}
          ) != 0) begin
        $error("the model did not write lane case %s", name);
        $display("RESULT: FAIL");
        $finish;
      end
      read_model_case({"model/", name});
    end else if ($value$plusargs("case=%s", path)) begin
      read_case(path);
    end else begin
      $error("no +case= or +model_case= given");
      $display("RESULT: FAIL");
      $finish;
    end
    fast_lookups = $test$plusargs("fast_lookups");
    $display("case %s: blocks %0d to %0d", case_name, first_block, last_block);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // register map checks and spacing
    reg_read(`CPG_REGION_CORR + 16'h00, value, 1'b0);
    reg_read(`CPG_REGION_CORR + 16'h40, value, 1'b1);
    reg_write(`CPG_REGION_CORR + 16'h00, 32'd1, 1'b1);
    reg_write(`CPG_REGION_CORR_CH + 16'h0004, 32'd0, 1'b1);
    reg_write(`CPG_REGION_CORR_CH + 16'h0000, 32'h0000_0303, 1'b1);
    reg_read(16'(`CPG_REGION_CORR_CH + (L5_EN ? 36 : 24) * 32), value, 1'b1);
    for (int ch = 0; ch < NCH; ch++) begin
      if (spacing1[ch] != 0) begin
        reg_write(16'(`CPG_REGION_CORR_CH + ch * 32), {
                  19'd0, 5'(spacing2[ch]), 3'd0, 5'(spacing1[ch])}, 1'b0);
        reg_read(16'(`CPG_REGION_CORR_CH + ch * 32), value, 1'b0);
        if (value != {19'd0, 5'(spacing2[ch]), 3'd0, 5'(spacing1[ch])}) begin
          $error("spacing of channel %0d reads %h", ch, value);
          errors++;
        end
      end
    end

    epoch_enable <= 1'b1;
    epoch_index  <= (epoch_idx_q.size() > 0) ? epoch_idx_q[0] : '1;
    epoch_number <= (epoch_num_q.size() > 0) ? epoch_num_q[0] : '0;

    if ($test$plusargs("reset_mid")) begin
      // Reset in mid traffic, with lanes busy and lookups owed, then play the case again
      stream_state = sample_seed;
      fork
        play_blocks(first_block, num_blocks);
      join_none
      while (stream_at < first_block * 64'sd1024 + 64'sd4396) @(posedge clk);
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      stop_stream = 1'b1;
      repeat (10) @(posedge clk);
      if (dump_valid != '0 || snap_valid != '0 || lane_done_valid != '0 || chan_running != '0 ||
          mbox_req_valid != '0 || code_req_valid != '0 || reg_rsp_valid) begin
        $error("outputs active in reset");
        errors++;
      end
      // a register access in the first cycle out of reset
      rst_n         <= 1'b1;
      reg_req_valid <= 1'b1;
      reg_req_write <= 1'b0;
      reg_req_addr  <= `CPG_REGION_CORR_CH;
      @(posedge clk);
      reg_req_valid <= 1'b0;
      while (!reg_rsp_valid) @(posedge clk);
      if (reg_rsp_error || reg_rsp_rdata != {19'd0, 5'd20, 3'd0, 5'd10}) begin
        $error("spacing of channel 0 after reset: %h, error %0d", reg_rsp_rdata, reg_rsp_error);
        errors++;
      end
      repeat (20) @(posedge clk);
      stop_stream = 1'b0;
      clear_case();
      read_case(path);
      for (int ch = 0; ch < NCH; ch++) begin
        if (spacing1[ch] != 0) begin
          reg_write(16'(`CPG_REGION_CORR_CH + ch * 32), {
                    19'd0, 5'(spacing2[ch]), 3'd0, 5'(spacing1[ch])}, 1'b0);
        end
      end
      epoch_index  <= (epoch_idx_q.size() > 0) ? epoch_idx_q[0] : '1;
      epoch_number <= (epoch_num_q.size() > 0) ? epoch_num_q[0] : '0;
      $display("reset in mid traffic done, playing the case again");
    end

    if (budget != 0)
      fork
        watch_budget();
      join_none
    fork
      play_stream();
    join_none

    // run until every lane under test has finished the last modelled block
    lanes_finished = 0;
    while (!stream_done || lanes_finished < lanes_used.size()) begin
      @(posedge clk);
      lanes_finished = 0;
      foreach (lanes_used[n]) if (next_done[lanes_used[n]] > last_block) lanes_finished++;
      if (cycle > max_cycles) begin
        $error("timeout: lanes stopped before block %0d", last_block);
        errors++;
        break;
      end
    end
    repeat (200) @(posedge clk);

    // every expected dump and snapshot arrived
    for (int ch = 0; ch < NCH; ch++) begin
      if (got_dumps[ch] < exp_dump[ch].size()) begin
        $error("channel %0d: %0d dumps, expected %0d", ch, got_dumps[ch], exp_dump[ch].size());
        errors++;
      end
      if (got_snaps[ch] < exp_snap[ch].size()) begin
        $error("channel %0d: %0d snapshots, expected %0d", ch, got_snaps[ch], exp_snap[ch].size());
        errors++;
      end
    end

    // counters
    reg_read(`CPG_REGION_CORR + 16'h00, value, 1'b0);
    if ((expect_overrun != 0) ? (value === 0) : (value !== 0)) begin
      $error("overrun counter %0d", value);
      errors++;
    end
    check_counter("overrun", value, irq_overrun, lanes_used.size() == 1);
    if (expect_overrun != 0 && overrun_dumps == 0) begin
      $error("no dump flagged with the overrun");
      errors++;
    end
    reg_read(`CPG_REGION_CORR + 16'h04, value, 1'b0);
    check_counter("late correction", value, irq_late_corr, 1'b0);
    if (int'(value) != count_late_corr) begin
      $error("late correction counter %0d, expected %0d", value, count_late_corr);
      errors++;
    end
    reg_read(`CPG_REGION_CORR + 16'h08, value, 1'b0);
    check_counter("late segment", value, irq_seg_late, 1'b0);
    if (int'(value) != count_seg_late) begin
      $error("late segment counter %0d, expected %0d", value, count_seg_late);
      errors++;
    end
    foreach (status_ch[n]) begin
      reg_read(`CPG_REGION_CORR_CH + 16'(status_ch[n] * 32 + 4), value, 1'b0);
      if (value != status_word[n]) begin
        $error("channel %0d status %h, expected %h", status_ch[n], value, status_word[n]);
        errors++;
      end
    end
    foreach (lanes_used[n]) begin
      reg_read(`CPG_REGION_CORR + 16'h20 + 16'(4 * lanes_used[n]), value, 1'b0);
      if (int'(value) < last_block) begin
        $error("lane %0d last block %0d", lanes_used[n], value);
        errors++;
      end
    end
    reg_read(`CPG_REGION_CORR + 16'h10, value, 1'b0);
    if (value[23:16] != 0) begin
      $error("lane error bits %h", value[23:16]);
      errors++;
    end
    foreach (mbox_q[ch]) begin
      if (seg_q[ch].size() != 0 && seg_q[ch][0].vis <= last_block) begin
        $error("channel %0d: %0d segments left", ch, seg_q[ch].size());
        errors++;
      end
    end

    if (budget != 0) begin
      foreach (lanes_used[n]) begin
        int  l;
        real load;
        l = lanes_used[n];
        load = 100.0 * max_cycles_seen[l] / (1024.0 * CORE_MHZ / ((band != 0) ? 40.92 : 20.46));
        $display("lane %0d: at most %0d cycles per block, load %0.1f%%", l, max_cycles_seen[l],
                 load);
        if (load > 72.5) begin
          $error("lane %0d over the cycle budget", l);
          errors++;
        end
        if (fast_lookups && max_cycles_seen[l] > 1047 * ((l < 2) ? 12 : 6) + 8) begin
          $error("lane %0d over the turn overhead with single-cycle lookups", l);
          errors++;
        end
      end
    end

    // every block of a model case checked at its start and its write-back
    if (state_channel >= 0) begin
      int corr_blocks;
      corr_blocks = 0;
      foreach (state_start[k]) corr_blocks += corrected(k);
      $display(
          "channel %0d: NCO state checked at %0d block starts (%0d with a correction), %0d write-backs",
          state_channel, state_turns, corr_blocks_checked, state_stores);
      if (state_turns != state_start.size() || state_stores != state_start.size() ||
          corr_blocks_checked != corr_blocks) begin
        $error(
            "NCO state checked at %0d block starts and %0d write-backs of %0d, %0d of %0d corrections",
            state_turns, state_stores, state_start.size(), corr_blocks_checked, corr_blocks);
        errors++;
      end
    end

    for (int ch = 0; ch < NCH; ch++) begin
      if (exp_dump[ch].size() > 0 || exp_snap[ch].size() > 0) begin
        $display("channel %0d: %0d dumps, %0d snapshots checked", ch, exp_dump[ch].size(),
                 exp_snap[ch].size());
      end
    end
    if (dump_log != 0) $fclose(dump_log);
    if (sweep_band != "") begin
      if ($system(
              {"python3 ", root, "/dv/unit/bias/bias_lane.py check --band ", sweep_band,
                   " --out bias --dumps bias_dumps.txt"}
          ) != 0) begin
        $error("code-bias sweep on the lanes failed");
        errors++;
      end
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
    end
    $finish;
  end

endmodule
