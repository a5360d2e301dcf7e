// Unit testbench for cpg_fe_notch: the model's per-stage vectors, field by field
`timescale 1ns / 1ps
`include "cpg_fe_mit_defs.vh"

module tb_fe_notch;

  localparam real CLK_HALF = 1.389;
  localparam SIDE_W = 32;
  localparam LATENCY = `CPG_MIT_NOTCH_LATENCY;
  localparam STATE_LATENCY = `CPG_MIT_NOTCH_STATE_LATENCY;
  localparam ERROR_LIMIT = 20;
  localparam int ADAPT = int'(`CPG_MIT_MODE_ADAPT);
  localparam int FIXED = int'(`CPG_MIT_MODE_FIXED);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLK_HALF) clk = ~clk;

  logic in_valid = 1'b0;
  logic in_present = 1'b0;
  logic in_blanked = 1'b0;
  logic [15:0] in_x_re = '0;
  logic [15:0] in_x_im = '0;
  logic in_restart = 1'b0;
  logic in_switch = 1'b0;
  logic in_block_start = 1'b0;
  logic [1:0] cfg_mode = '0;
  logic [3:0] cfg_k = 4'd6;
  logic [5:0] cfg_m = 6'd18;
  logic [15:0] cfg_zp_re = '0;
  logic [15:0] cfg_zp_im = '0;
  logic [15:0] cfg_detect_on = 16'h8000;
  logic [15:0] cfg_detect_off = 16'h4000;
  logic [SIDE_W-1:0] in_side = '0;

  wire out_valid;
  wire out_present;
  wire out_blanked;
  wire [15:0] out_y_re;
  wire [15:0] out_y_im;
  wire out_applied;
  wire [SIDE_W-1:0] out_side;
  wire applied;
  wire applied_change;
  wire [23:0] z_re;
  wire [23:0] z_im;
  wire [45:0] zmag;
  wire refused_event;
  wire [2:0] sat_inc;

  cpg_fe_notch #(
      .SIDE_W(SIDE_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_present    (in_present),
      .in_blanked    (in_blanked),
      .in_x_re       (in_x_re),
      .in_x_im       (in_x_im),
      .in_restart    (in_restart),
      .in_switch     (in_switch),
      .in_block_start(in_block_start),
      .cfg_mode      (cfg_mode),
      .cfg_k         (cfg_k),
      .cfg_m         (cfg_m),
      .cfg_zp_re     (cfg_zp_re),
      .cfg_zp_im     (cfg_zp_im),
      .cfg_detect_on (cfg_detect_on),
      .cfg_detect_off(cfg_detect_off),
      .in_side       (in_side),
      .out_valid     (out_valid),
      .out_present   (out_present),
      .out_blanked   (out_blanked),
      .out_y_re      (out_y_re),
      .out_y_im      (out_y_im),
      .out_applied   (out_applied),
      .out_side      (out_side),
      .applied       (applied),
      .applied_change(applied_change),
      .z_re          (z_re),
      .z_im          (z_im),
      .zmag          (zmag),
      .refused_event (refused_event),
      .sat_inc       (sat_inc)
  );

  // one S line of the vector file
  typedef struct {
    int line;
    int idle;
    bit present;
    bit blanked;
    bit restart;
    bit switch_flag;
    bit block_start;
    int x_re;
    int x_im;
    int y_re;
    int y_im;
    bit out_blanked;
    bit applied;
    int z_re;
    int z_im;
    longint zmag;
    bit refused;
    int sat;
  } record_t;

  typedef struct {
    int mode;
    int k;
    int m;
    int zp_re;
    int zp_im;
    int detect_on;
    int detect_off;
  } config_t;

  record_t records[$];
  config_t configs[$];
  int config_of[$];

  // figures of the file, for the coverage the test asks for
  int seen_switches;
  int seen_k_up;
  int seen_k_down;
  int seen_applied;
  int seen_fixed;
  int seen_refused;
  int seen_sat;
  int seen_restart;
  int seen_blanked;
  int seen_missing;
  int seen_rise;
  int seen_ahead_restart;
  int seen_ahead_switch;
  int seen_refused_small_m;

  int errors = 0;

  task automatic fail_field(input int line, input string field, input longint expected,
                            input longint seen);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $error("line %0d: %s expected %0d, seen %0d", line, field, expected, seen);
    end
  endtask

  task automatic read_vectors(input string path);
    int handle;
    string text;
    int line;
    int fields;
    int k_in_force;
    int mode_in_force;
    int m_in_force;
    bit applied_before;
    record_t record;
    config_t setting;
    string bar;
    string tag;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open the vector file %s", path);
    end
    line = 0;
    k_in_force = 6;
    mode_in_force = 0;
    m_in_force = 18;
    applied_before = 1'b0;
    while ($fgets(
        text, handle
    ) != 0) begin
      line++;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      if (text[0] == "C") begin
        fields = $sscanf(
            text,
            "%s %d %d %d %d %d %d %d",
            tag,
            setting.mode,
            setting.k,
            setting.m,
            setting.zp_re,
            setting.zp_im,
            setting.detect_on,
            setting.detect_off
        );
        if (fields != 8) $fatal(1, "line %0d: %0d fields in a C line", line, fields);
        configs.push_back(setting);
        continue;
      end
      if (text[0] != "S") $fatal(1, "line %0d: unknown record %s", line, text);
      fields = $sscanf(
          text,
          "%s %d %d %d %d %d %d %d %d %s %d %d %d %d %d %d %d %d %d",
          tag,
          record.idle,
          record.present,
          record.blanked,
          record.restart,
          record.switch_flag,
          record.block_start,
          record.x_re,
          record.x_im,
          bar,
          record.y_re,
          record.y_im,
          record.out_blanked,
          record.applied,
          record.z_re,
          record.z_im,
          record.zmag,
          record.refused,
          record.sat
      );
      if (fields != 19 || bar != "|") $fatal(1, "line %0d: %0d fields in an S line", line, fields);
      record.line = line;
      if (record.switch_flag) begin
        if (configs.size() == 0) $fatal(1, "line %0d: a switch with no C line before it", line);
        config_of.push_back(configs.size() - 1);
        setting = configs[configs.size()-1];
        seen_switches++;
        if (mode_in_force == ADAPT && setting.mode == ADAPT && applied_before) begin
          if (setting.k > k_in_force) seen_k_up++;
          if (setting.k < k_in_force) seen_k_down++;
        end
        k_in_force = setting.k;
        m_in_force = setting.m;
        mode_in_force = setting.mode;
      end else begin
        config_of.push_back(-1);
      end
      if (records.size() == 0 && !record.switch_flag) begin
        $fatal(1, "line %0d: the first count puts no configuration in force", line);
      end
      if (record.applied && mode_in_force == ADAPT) seen_applied++;
      if (mode_in_force == FIXED && record.present) seen_fixed++;
      if (record.block_start && !record.switch_flag && !record.restart && mode_in_force == ADAPT &&
          !applied_before && record.applied) begin
        seen_rise++;
      end
      if (record.refused) seen_refused++;
      if (record.refused && m_in_force <= 10) seen_refused_small_m++;
      if (record.sat != 0) seen_sat++;
      if (record.restart && mode_in_force == ADAPT && applied_before) seen_restart++;
      if (record.blanked && record.applied) seen_blanked++;
      if (!record.present) seen_missing++;
      applied_before = record.applied;
      records.push_back(record);
    end
    $fclose(handle);
    $display("vectors %s: %0d counts, %0d configurations", path, records.size(), configs.size());
  endtask

  // the test names what its vectors must hold, so a file that misses it fails
  task automatic check_needs();
    string needs;
    $display("vectors hold: %0d switches, K up %0d and down %0d on a locked notch", seen_switches,
             seen_k_up, seen_k_down);
    $display("  %0d applied in ADAPT, %0d applied at a block start, %0d in FIXED", seen_applied,
             seen_rise, seen_fixed);
    $display("  %0d refused (%0d with M at most 10), %0d saturating", seen_refused,
             seen_refused_small_m, seen_sat);
    $display("  %0d restarts of an applied notch, %0d blanked while applied, %0d missing",
             seen_restart, seen_blanked, seen_missing);
    $display("  %0d restarts and %0d configurations just ahead of a sample", seen_ahead_restart,
             seen_ahead_switch);
    if (!$value$plusargs("needs=%s", needs)) return;
    for (int start = 0; start < needs.len();) begin
      int stop = start;
      string need;
      int have;
      while (stop < needs.len() && needs[stop] != ",") stop++;
      need  = needs.substr(start, stop - 1);
      start = stop + 1;
      case (need)
        "applied": have = seen_applied;
        "rise": have = seen_rise;
        "ahead_restart": have = seen_ahead_restart;
        "ahead_switch": have = seen_ahead_switch;
        "refused_small_m": have = seen_refused_small_m;
        "k_up": have = seen_k_up;
        "k_down": have = seen_k_down;
        "k_both": have = (seen_k_up >= 2 && seen_k_down >= 2) ? 1 : 0;
        "fixed": have = seen_fixed;
        "refused": have = seen_refused;
        "sat": have = seen_sat;
        "restart": have = seen_restart;
        "blanked": have = seen_blanked;
        "missing": have = seen_missing;
        default: begin
          $error("unknown need %s", need);
          have = 1;
          errors++;
        end
      endcase
      if (have == 0) begin
        $error("the vectors hold no case of %s", need);
        errors++;
      end
    end
  endtask

  // every count comes out once, in order, LATENCY edges after it went in, and
  // its state shows STATE_LATENCY edges after it
  int out_index = 0;
  int state_index = 0;
  longint edge_number = 0;
  longint issued[$];

  always @(posedge clk) begin
    record_t record;
    edge_number = edge_number + 1;
    if (rst_n && in_valid) issued.push_back(edge_number);
    if (rst_n && out_valid) begin
      if (out_index >= records.size()) begin
        errors++;
        $error("an output beyond the %0d counts sent", records.size());
      end else begin
        record = records[out_index];
        if (out_side != record.line)
          fail_field(record.line, "side", longint'(record.line), longint'(out_side));
        if (edge_number - issued[out_index] != LATENCY) begin
          fail_field(record.line, "latency", longint'(LATENCY),
                     longint'(edge_number - issued[out_index]));
        end
        if (out_present != record.present)
          fail_field(record.line, "present", longint'(record.present), longint'(out_present));
        if (int'($signed(out_y_re)) != record.y_re)
          fail_field(record.line, "y_re", longint'(record.y_re), longint'($signed(out_y_re)));
        if (int'($signed(out_y_im)) != record.y_im)
          fail_field(record.line, "y_im", longint'(record.y_im), longint'($signed(out_y_im)));
        if (out_blanked != record.out_blanked) begin
          fail_field(record.line, "blanked", longint'(record.out_blanked), longint'(out_blanked));
        end
        if (out_applied != record.applied)
          fail_field(record.line, "applied", longint'(record.applied), longint'(out_applied));
        if (refused_event != record.refused)
          fail_field(record.line, "refused", longint'(record.refused), longint'(refused_event));
        if (int'(sat_inc) != record.sat)
          fail_field(record.line, "sat", longint'(record.sat), longint'(sat_inc));
      end
      out_index++;
    end else if (rst_n && (refused_event || sat_inc != 0)) begin
      errors++;
      $error("refused or saturation count without an output");
    end
    if (rst_n && state_index < issued.size() &&
        edge_number == issued[state_index] + STATE_LATENCY) begin
      record = records[state_index];
      if (int'($signed(z_re)) != record.z_re)
        fail_field(record.line, "z_re", longint'(record.z_re), longint'($signed(z_re)));
      if (int'($signed(z_im)) != record.z_im)
        fail_field(record.line, "z_im", longint'(record.z_im), longint'($signed(z_im)));
      if (longint'(zmag) != record.zmag)
        fail_field(record.line, "zmag", longint'(record.zmag), longint'(zmag));
      if (applied != record.applied)
        fail_field(record.line, "applied level", longint'(record.applied), longint'(applied));
      state_index++;
    end
  end

  // +pace=tight sends every count as early as the pacing allows, so the result
  // must not depend on the spacing the file gives
  task automatic drive_all();
    bit tight;
    int gap;
    int idle;
    int sent_at;
    int event_at[$];
    bit event_switch[$];
    tight = $test$plusargs("pace=tight");
    gap = `CPG_MIT_PACE;
    sent_at = 0;
    for (int index = 0; index < records.size(); index++) begin
      record_t record;
      record = records[index];
      in_valid <= 1'b0;
      idle = record.idle;
      if (tight) idle = (record.present && gap < `CPG_MIT_PACE) ? `CPG_MIT_PACE - gap : 0;
      repeat (idle) @(posedge clk);
      gap = gap + idle;
      sent_at = sent_at + idle;

      // a present sample with a restart or a new configuration on a missing
      // count up to four cycles ahead of it reads state that count has not
      // committed yet
      while (event_at.size() > 0 && sent_at - event_at[0] > `CPG_MIT_NOTCH_STATE_LATENCY - 2) begin
        void'(event_at.pop_front());
        void'(event_switch.pop_front());
      end
      if (record.present) begin
        foreach (event_at[position]) begin
          if (event_switch[position]) seen_ahead_switch++;
          else seen_ahead_restart++;
        end
      end else if (record.restart || record.switch_flag) begin
        event_at.push_back(sent_at);
        event_switch.push_back(record.switch_flag);
      end
      if (record.switch_flag) begin
        config_t setting;
        setting = configs[config_of[index]];
        cfg_mode       <= setting.mode[1:0];
        cfg_k          <= setting.k[3:0];
        cfg_m          <= setting.m[5:0];
        cfg_zp_re      <= setting.zp_re[15:0];
        cfg_zp_im      <= setting.zp_im[15:0];
        cfg_detect_on  <= setting.detect_on[15:0];
        cfg_detect_off <= setting.detect_off[15:0];
      end
      in_valid       <= 1'b1;
      in_present     <= record.present;
      in_blanked     <= record.blanked;
      in_x_re        <= record.x_re[15:0];
      in_x_im        <= record.x_im[15:0];
      in_restart     <= record.restart;
      in_switch      <= record.switch_flag;
      in_block_start <= record.block_start;
      in_side        <= record.line;
      @(posedge clk);
      gap = record.present ? 1 : gap + 1;
      sent_at++;
      if (errors > ERROR_LIMIT) break;
    end
    in_valid   <= 1'b0;
    in_switch  <= 1'b0;
    in_restart <= 1'b0;
  endtask

  initial begin
    string path;
    string root;
    string options;
    int seed;
    if (!$value$plusargs("root=%s", root)) root = ".";
    if ($value$plusargs("vectors=%s", path)) begin
      read_vectors(path);
    end else if ($value$plusargs("vector_seed=%d", seed)) begin
      // the reference model writes the vectors into this run's folder
      if (!$value$plusargs("vector_options=%s", options)) options = "";
      foreach (options[position]) if (options[position] == ":") options[position] = " ";
      if ($system(
              $sformatf(
                  {
                    "PYTHONPATH=%s/dv/model python3 -m cpg_model mit-vectors --stage notch",
                    " --seed %0d --out vectors.txt %s"
                  },
                  root,
                  seed,
                  options
              )
          ) != 0) begin
        $error("the model did not write the notch vectors");
        $display("RESULT: FAIL");
        $finish;
      end
      read_vectors("vectors.txt");
    end else begin
      $error("no +vectors= or +vector_seed= given");
      $display("RESULT: FAIL");
      $finish;
    end
    if (records.size() == 0) begin
      $error("the vector file holds no count");
      errors++;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    drive_all();
    repeat (LATENCY + 5) @(posedge clk);
    check_needs();

    if (errors == 0 && out_index != records.size()) begin
      errors++;
      $error("%0d outputs for %0d counts", out_index, records.size());
    end
    if (errors == 0 && state_index != records.size()) begin
      errors++;
      $error("state checked for %0d of %0d counts", state_index, records.size());
    end
    if (errors == 0) begin
      $display("%0d counts compared", records.size());
      $display("RESULT: PASS");
    end else begin
      $display("%0d mismatches", errors);
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule
