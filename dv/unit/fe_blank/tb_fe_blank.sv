// Pulse blanker testbench, driven by the blanker's vector file
`include "cpg_fe_mit_defs.vh"

module tb_fe_blank;

  localparam SIDE_W = 24;
  localparam LATENCY = `CPG_MIT_BLANK_LATENCY;
  localparam DEPTH = `CPG_MIT_DELAY;
  localparam CW = `CPG_MIT_CODE_W;
  localparam integer MAX_REPORTED = 20;

  typedef struct {
    integer line;
    integer idle;
    bit     present;
    integer i;
    integer q;
    bit     restart;
    bit     switch_;
    bit     config_given;
    integer config_[6];
    bit     out_valid;
    bit     out_present;
    integer out_i;
    integer out_q;
    bit     out_blanked;
    bit     out_overload;
    bit     pulse;
    bit     overload;
  } record_t;

  typedef struct {
    integer  due;
    integer  index;
    record_t record;
  } expect_t;

  reg                                 clk;
  reg                                 rst_n;

  reg                                 in_valid;
  reg                                 in_present;
  reg      [                  CW-1:0] in_i;
  reg      [                  CW-1:0] in_q;
  reg                                 in_restart;
  reg                                 in_switch;
  reg      [              SIDE_W-1:0] in_side;
  reg                                 cfg_enable;
  reg      [      `CPG_MIT_PRE_W-1:0] cfg_pre;
  reg      [     `CPG_MIT_POST_W-1:0] cfg_post;
  reg      [`CPG_MIT_THRESHOLD_W-1:0] cfg_threshold;
  reg      [      `CPG_MIT_RUN_W-1:0] cfg_max_run;
  reg      [      `CPG_MIT_RUN_W-1:0] cfg_release;

  wire                                out_valid;
  wire                                out_present;
  wire     [                  CW-1:0] out_i;
  wire     [                  CW-1:0] out_q;
  wire                                out_blanked;
  wire                                out_overload;
  wire     [              SIDE_W-1:0] out_side;
  wire                                pulse_event;
  wire                                overload_event;
  wire                                blanked_event;
  wire                                window_open;
  wire                                hold;

  record_t                            records            [$];
  expect_t                            pending            [$];
  integer                             in_force           [6];
  integer                             cycle;
  integer                             errors;
  integer                             compared;
  integer                             left_present;
  integer                             left_blanked;
  integer                             pulses;
  integer                             overloads;
  integer                             expected_blanked;
  integer                             expected_pulses;
  integer                             expected_overloads;

  cpg_fe_blank #(
      .SIDE_W(SIDE_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_present    (in_present),
      .in_i          (in_i),
      .in_q          (in_q),
      .in_restart    (in_restart),
      .in_switch     (in_switch),
      .in_side       (in_side),
      .cfg_enable    (cfg_enable),
      .cfg_pre       (cfg_pre),
      .cfg_post      (cfg_post),
      .cfg_threshold (cfg_threshold),
      .cfg_max_run   (cfg_max_run),
      .cfg_release   (cfg_release),
      .out_valid     (out_valid),
      .out_present   (out_present),
      .out_i         (out_i),
      .out_q         (out_q),
      .out_blanked   (out_blanked),
      .out_overload  (out_overload),
      .out_side      (out_side),
      .pulse_event   (pulse_event),
      .overload_event(overload_event),
      .blanked_event (blanked_event),
      .window_open   (window_open),
      .hold          (hold)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  task automatic finish_fail(input string message);
    $error("%s", message);
    $display("RESULT: FAIL");
    $finish;
  endtask

  task automatic mismatch(input integer line, input string field, input integer expected,
                          input integer seen);
    errors = errors + 1;
    if (errors > MAX_REPORTED) return;
    if (line > 0) begin
      $error("line %0d: %s expected %0d, seen %0d", line, field, expected, seen);
    end else begin
      $error("cycle %0d: %s expected %0d, seen %0d", cycle, field, expected, seen);
    end
  endtask

  // Vector file
  function automatic void split(input string text, output string words[$]);
    string word;
    words.delete();
    word = "";
    for (int index = 0; index < text.len(); index++) begin
      if (text[index] == " " || text[index] == "\t" || text[index] == "\n" || text[index] == 8'h0d)
        begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(text[index])};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic bit is_number(input string word);
    if (word.len() == 0) return 1'b0;
    for (int index = 0; index < word.len(); index++) begin
      if (!(word[index] inside {["0" : "9"]}) && !(index == 0 && word[index] == "-" && word.len() > 1))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic numbers(input string path, input integer line, input string words[$],
                         input integer first, input integer count, output integer values[]);
    values = new[count];
    for (int index = 0; index < count; index++) begin
      if (!is_number(words[first+index])) begin
        finish_fail($sformatf("%s line %0d: %s is not a number", path, line, words[first+index]));
      end
      // atoi of a signed word differs between simulators, so the sign is taken apart
      if (words[first+index][0] == "-") begin
        values[index] = -words[first+index].substr(1, words[first+index].len() - 1).atoi();
      end else begin
        values[index] = words[first+index].atoi();
      end
    end
  endtask

  task automatic read_vectors(input string path);
    integer  file;
    integer  line;
    integer  number       [];
    integer  staged       [6 ];
    string   text;
    string   words        [$ ];
    record_t record;
    bit      config_given;
    file = $fopen(path, "r");
    if (file == 0) finish_fail($sformatf("cannot open %s", path));
    line = 0;
    config_given = 1'b0;
    while (!$feof(
        file
    )) begin
      text = "";
      if ($fgets(text, file) == 0) break;
      line = line + 1;
      split(text, words);
      if (words.size() == 0 || words[0][0] == "#") continue;
      if (words[0] == "C") begin
        if (words.size() != 7) finish_fail($sformatf("%s line %0d: malformed C line", path, line));
        numbers(path, line, words, 1, 6, number);
        foreach (staged[index]) staged[index] = number[index];
        config_given = 1'b1;
      end else if (words[0] == "S") begin
        if (words.size() != 16 || words[7] != "|") begin
          finish_fail($sformatf("%s line %0d: malformed S line", path, line));
        end
        words.delete(7);
        numbers(path, line, words, 1, 14, number);
        record.line         = line;
        record.idle         = number[0];
        record.present      = number[1] != 0;
        record.i            = number[2];
        record.q            = number[3];
        record.restart      = number[4] != 0;
        record.switch_      = number[5] != 0;
        record.config_given = config_given && record.switch_;
        record.config_      = staged;
        record.out_valid    = number[6] != 0;
        record.out_present  = number[7] != 0;
        record.out_i        = number[8];
        record.out_q        = number[9];
        record.out_blanked  = number[10] != 0;
        record.out_overload = number[11] != 0;
        record.pulse        = number[12] != 0;
        record.overload     = number[13] != 0;
        if (records.size() == 0 && !record.switch_) begin
          finish_fail($sformatf(
                      "%s line %0d: the first count puts no configuration in force", path, line));
        end
        if (record.i < -8 || record.i > 7 || record.q < -8 || record.q > 7 || record.idle < 0) begin
          finish_fail($sformatf("%s line %0d: value out of range", path, line));
        end
        records.push_back(record);
      end else begin
        finish_fail($sformatf("%s line %0d: unknown record %s", path, line, words[0]));
      end
    end
    $fclose(file);
    if (records.size() == 0) finish_fail($sformatf("%s holds no counts", path));
  endtask

  // Any value may stand on the inputs between counts
  task automatic drive_idle();
    in_valid      = 1'b0;
    in_present    = 1'($urandom);
    in_i          = CW'($urandom);
    in_q          = CW'($urandom);
    in_restart    = 1'($urandom);
    in_switch     = 1'($urandom);
    in_side       = SIDE_W'($urandom);
    cfg_enable    = 1'($urandom);
    cfg_pre       = `CPG_MIT_PRE_W'($urandom);
    cfg_post      = `CPG_MIT_POST_W'($urandom);
    cfg_threshold = `CPG_MIT_THRESHOLD_W'($urandom);
    cfg_max_run   = `CPG_MIT_RUN_W'($urandom);
    cfg_release   = `CPG_MIT_RUN_W'($urandom);
  endtask

  task automatic drive_count(input record_t record, input integer index);
    if (record.config_given) in_force = record.config_;
    in_valid      = 1'b1;
    in_present    = record.present;
    in_i          = record.i[CW-1:0];
    in_q          = record.q[CW-1:0];
    in_restart    = record.restart;
    in_switch     = record.switch_;
    in_side       = index[SIDE_W-1:0];
    cfg_enable    = in_force[0] != 0;
    cfg_pre       = in_force[1][`CPG_MIT_PRE_W-1:0];
    cfg_post      = in_force[2][`CPG_MIT_POST_W-1:0];
    cfg_threshold = in_force[3][`CPG_MIT_THRESHOLD_W-1:0];
    cfg_max_run   = in_force[4][`CPG_MIT_RUN_W-1:0];
    cfg_release   = in_force[5][`CPG_MIT_RUN_W-1:0];
  endtask

  task automatic check_flag(input integer line, input string field, input bit expected,
                            input logic seen);
    if (seen !== expected) mismatch(line, field, int'(expected), int'(seen));
  endtask

  task automatic check_code(input integer line, input string field, input integer expected,
                            input logic [CW-1:0] seen);
    if (int'($signed(seen)) != expected) mismatch(line, field, expected, int'($signed(seen)));
  endtask

  // Outputs of this cycle against the count that is due, if any
  task automatic check_outputs();
    expect_t expect_;
    record_t record;
    if (pending.size() == 0 || pending[0].due != cycle) begin
      check_flag(0, "out_valid with no count due", 1'b0, out_valid);
      check_flag(0, "pulse_event with no count due", 1'b0, pulse_event);
      check_flag(0, "overload_event with no count due", 1'b0, overload_event);
      check_flag(0, "blanked_event with no count due", 1'b0, blanked_event);
      return;
    end
    expect_  = pending.pop_front();
    record   = expect_.record;
    compared = compared + 1;
    check_flag(record.line, "ovalid", record.out_valid, out_valid);
    check_flag(record.line, "pulse", record.pulse, pulse_event);
    check_flag(record.line, "overload", record.overload, overload_event);
    check_flag(record.line, "blanked_event",
               record.out_valid && record.out_present && record.out_blanked, blanked_event);
    pulses    = pulses + int'(pulse_event);
    overloads = overloads + int'(overload_event);
    if (record.out_valid && out_valid) begin
      check_flag(record.line, "opresent", record.out_present, out_present);
      check_code(record.line, "oi", record.out_i, out_i);
      check_code(record.line, "oq", record.out_q, out_q);
      check_flag(record.line, "oblanked", record.out_blanked, out_blanked);
      check_flag(record.line, "ooverload", record.out_overload, out_overload);
      if (out_side !== SIDE_W'(expect_.index - DEPTH)) begin
        mismatch(record.line, "side (index of the count)", expect_.index - DEPTH, int'(out_side));
      end
      left_present = left_present + int'(out_present);
      left_blanked = left_blanked + int'(out_present && out_blanked);
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cycle = cycle + 1;
    check_outputs();
  endtask

  initial begin
    string  path;
    string  root;
    string  options;
    string  command;
    integer model_seed;
    integer extra_idle;
    integer limit;
    integer blanked_bound;
    integer config_[6];
    real    share;

    errors = 0;
    compared = 0;
    left_present = 0;
    left_blanked = 0;
    pulses = 0;
    overloads = 0;
    cycle = 0;
    in_force = '{0, 0, 0, 200, 1024, 256};
    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("extra_idle=%d", extra_idle)) extra_idle = 0;

    // Vectors from the model or a directed case into the run folder, or a file given by name
    if ($value$plusargs("model_seed=%d", model_seed)) begin
      if (!$value$plusargs("model_options=%s", options)) options = "";
      for (int index = 0; index < options.len(); index++) begin
        if (options[index] == ",") options.putc(index, 8'h20);
      end
      path = "blank.vec";
      command = $sformatf(
          "PYTHONPATH=%s/dv/model python3 -m cpg_model mit-vectors --stage blank --seed %0d --out %s %s",
          root,
          model_seed,
          path,
          options
      );
      $display("%s", command);
      if ($system(command) != 0) finish_fail("the model did not write the vector file");
    end else if ($value$plusargs("case=%s", options)) begin
      path = "blank.vec";
      command = $sformatf("python3 %s/dv/unit/fe_blank/blank_case.py %s %s", root, options, path);
      $display("%s", command);
      if ($system(command) != 0) finish_fail($sformatf("case %s was not written", options));
    end else if (!$value$plusargs("vectors=%s", path)) begin
      finish_fail("no +model_seed=, +case= or +vectors= given");
    end
    read_vectors(path);

    // Every window blanks at most max(MAX_RUN, 1) samples as they enter and PRE
    // more by its reach-back, whatever the input, which bounds the blanked share.
    expected_blanked = 0;
    expected_pulses = 0;
    expected_overloads = 0;
    blanked_bound = 0;
    config_ = in_force;
    foreach (records[index]) begin
      if (records[index].config_given) config_ = records[index].config_;
      expected_blanked += int'(records[index].out_valid && records[index].out_present
                               && records[index].out_blanked);
      expected_pulses += int'(records[index].pulse);
      expected_overloads += int'(records[index].overload);
      if (records[index].pulse) blanked_bound += (config_[4] > 1 ? config_[4] : 1) + config_[1];
    end

    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    foreach (records[index]) begin
      repeat (records[index].idle + (extra_idle > 0 ? $urandom_range(
          extra_idle, 0
      ) : 0)) begin
        drive_idle();
        tick();
      end
      drive_count(records[index], index);
      pending.push_back('{cycle + LATENCY, index, records[index]});
      tick();
    end
    drive_idle();
    repeat (LATENCY + 4) tick();
    if (compared != records.size()) mismatch(0, "counts compared", records.size(), compared);

    // Totals, and the bounds a test asks for
    $display("%0d counts compared, %0d left present, %0d blanked, %0d pulses, %0d overloads",
             compared, left_present, left_blanked, pulses, overloads);
    if (left_blanked != expected_blanked)
      mismatch(0, "blanked total", expected_blanked, left_blanked);
    if (pulses != expected_pulses) mismatch(0, "pulse total", expected_pulses, pulses);
    if (overloads != expected_overloads)
      mismatch(0, "overload total", expected_overloads, overloads);
    if (left_present == 0) mismatch(0, "present counts left", 1, 0);
    if ($value$plusargs("min_pulses=%d", limit) && pulses < limit) begin
      mismatch(0, "pulses at least", limit, pulses);
    end
    if ($value$plusargs("min_overloads=%d", limit) && overloads < limit) begin
      mismatch(0, "overloads at least", limit, overloads);
    end
    if ($value$plusargs("min_blanked=%d", limit) && left_blanked < limit) begin
      mismatch(0, "blanked at least", limit, left_blanked);
    end
    share = left_present > 0 ? 1.0 * left_blanked / left_present : 0.0;
    $display("blanked share %0.4f, at most %0d blanked by the windows opened", share,
             blanked_bound);
    if (left_blanked > blanked_bound) mismatch(0, "blanked at most", blanked_bound, left_blanked);

    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("%0d mismatches", errors);
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule
