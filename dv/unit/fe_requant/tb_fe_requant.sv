// Requantizer testbench, driven by the requantizer's vector file
`include "cpg_fe_mit_defs.vh"

module tb_fe_requant;

  localparam SIDE_W = 32;
  localparam LATENCY = `CPG_MIT_REQUANT_LATENCY;
  localparam XW = `CPG_MIT_X_W;
  localparam CW = `CPG_MIT_CODE_W;
  localparam GW = `CPG_MIT_GAIN_W;
  localparam TW = `CPG_MIT_TARGET_W;
  localparam MW = `CPG_MIT_MIN_W;
  localparam integer MAX_REPORTED = 20;

  typedef struct {
    integer line;
    integer idle;
    bit     present;
    bit     blanked;
    bit     restart;
    bit     switch_;
    bit     block_start;
    integer y_re;
    integer y_im;
    bit     config_given;
    integer config_[4];
    integer out_i;
    integer out_q;
    integer gain;
    integer sat;
  } record_t;

  typedef struct {
    integer  due;
    integer  index;
    record_t record;
  } expect_t;

  reg                               clk;
  reg                               rst_n;

  reg                               in_valid;
  reg                               in_present;
  reg                               in_blanked;
  reg      [                XW-1:0] in_y_re;
  reg      [                XW-1:0] in_y_im;
  reg                               in_restart;
  reg                               in_switch;
  reg                               in_block_start;
  reg      [            SIDE_W-1:0] in_side;
  reg                               cfg_auto;
  reg      [                GW-1:0] cfg_gain;
  reg      [                TW-1:0] cfg_target;
  reg      [                MW-1:0] cfg_min;

  wire                              out_valid;
  wire                              out_present;
  wire                              out_blanked;
  wire     [                CW-1:0] out_i;
  wire     [                CW-1:0] out_q;
  wire     [            SIDE_W-1:0] out_side;
  wire     [                GW-1:0] gain;
  wire     [`CPG_MIT_REQ_SAT_W-1:0] sat_inc;

  record_t                          records        [$];
  expect_t                          pending        [$];
  integer                           cycle;
  integer                           errors;
  integer                           compared;
  integer                           saturations;
  integer                           gain_steps;

  cpg_fe_requant #(
      .SIDE_W(SIDE_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_present    (in_present),
      .in_blanked    (in_blanked),
      .in_y_re       (in_y_re),
      .in_y_im       (in_y_im),
      .in_restart    (in_restart),
      .in_switch     (in_switch),
      .in_block_start(in_block_start),
      .in_side       (in_side),
      .cfg_auto      (cfg_auto),
      .cfg_gain      (cfg_gain),
      .cfg_target    (cfg_target),
      .cfg_min       (cfg_min),
      .out_valid     (out_valid),
      .out_present   (out_present),
      .out_blanked   (out_blanked),
      .out_i         (out_i),
      .out_q         (out_q),
      .out_side      (out_side),
      .gain          (gain),
      .sat_inc       (sat_inc)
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
  task automatic read_vectors(input string path);
    integer  file;
    integer  line;
    integer  count;
    integer  bar;
    integer  number       [12];
    string   text;
    record_t record;
    bit      config_given;
    integer  staged       [ 4];
    file = $fopen(path, "r");
    if (file == 0) finish_fail($sformatf("cannot open %s", path));
    line = 0;
    config_given = 1'b0;
    staged = '{0, 0, 0, 0};
    while (!$feof(
        file
    )) begin
      text = "";
      if ($fgets(text, file) == 0) break;
      line = line + 1;
      while (text.len() > 0 && (text[text.len()-1] == "\n" || text[text.len()-1] == "\r")) begin
        text = text.substr(0, text.len() - 2);
      end
      if (text.len() == 0 || text[0] == "#") continue;
      if (text[0] == "C") begin
        count = $sscanf(text, "C %d %d %d %d", staged[0], staged[1], staged[2], staged[3]);
        if (count != 4) finish_fail($sformatf("%s line %0d: malformed C line", path, line));
        config_given = 1'b1;
      end else if (text[0] == "S") begin
        // the expected part follows a lone bar, blanked out before reading numbers
        bar = -1;
        for (int index = 0; index < text.len(); index++) begin
          if (text[index] == "|") begin
            if (bar >= 0) finish_fail($sformatf("%s line %0d: two bars", path, line));
            bar = index;
          end
        end
        if (bar < 0) finish_fail($sformatf("%s line %0d: no bar", path, line));
        text.putc(bar, 8'h20);
        count = $sscanf(
            text,
            "S %d %d %d %d %d %d %d %d %d %d %d %d",
            number[0],
            number[1],
            number[2],
            number[3],
            number[4],
            number[5],
            number[6],
            number[7],
            number[8],
            number[9],
            number[10],
            number[11]
        );
        if (count != 12) finish_fail($sformatf("%s line %0d: malformed S line", path, line));
        record.line         = line;
        record.idle         = number[0];
        record.present      = number[1] != 0;
        record.blanked      = number[2] != 0;
        record.restart      = number[3] != 0;
        record.switch_      = number[4] != 0;
        record.block_start  = number[5] != 0;
        record.y_re         = number[6];
        record.y_im         = number[7];
        record.out_i        = number[8];
        record.out_q        = number[9];
        record.gain         = number[10];
        record.sat          = number[11];
        record.config_given = config_given && record.switch_;
        record.config_      = staged;
        if (records.size() == 0 && !record.switch_) begin
          finish_fail(
              $sformatf(
              "%s line %0d: the first count does not put a configuration in force", path, line));
        end
        if (record.y_re < -32768 || record.y_re > 32767 || record.y_im < -32768 ||
            record.y_im > 32767 || record.idle < 0) begin
          finish_fail($sformatf("%s line %0d: value out of range", path, line));
        end
        records.push_back(record);
      end else begin
        finish_fail($sformatf("%s line %0d: unknown record", path, line));
      end
    end
    $fclose(file);
    if (records.size() == 0) finish_fail($sformatf("%s holds no counts", path));
  endtask

  // Any value may stand on the inputs between counts, and on the configuration
  // except at a switch, since the requantizer keeps its own copy
  task automatic drive_idle();
    in_valid       = 1'b0;
    in_present     = 1'($urandom);
    in_blanked     = 1'($urandom);
    in_y_re        = XW'($urandom);
    in_y_im        = XW'($urandom);
    in_restart     = 1'($urandom);
    in_switch      = 1'($urandom);
    in_block_start = 1'($urandom);
    in_side        = SIDE_W'($urandom);
    cfg_auto       = 1'($urandom);
    cfg_gain       = GW'($urandom);
    cfg_target     = TW'($urandom);
    cfg_min        = MW'($urandom);
  endtask

  task automatic drive_count(input record_t record, input integer index);
    in_valid       = 1'b1;
    in_present     = record.present;
    in_blanked     = record.blanked;
    in_y_re        = record.y_re[XW-1:0];
    in_y_im        = record.y_im[XW-1:0];
    in_restart     = record.restart;
    in_switch      = record.switch_;
    in_block_start = record.block_start;
    in_side        = index[SIDE_W-1:0];
    if (record.config_given) begin
      cfg_auto   = record.config_[0] != 0;
      cfg_gain   = record.config_[1][GW-1:0];
      cfg_target = record.config_[2][TW-1:0];
      cfg_min    = record.config_[3][MW-1:0];
    end
  endtask

  task automatic check_flag(input integer line, input string field, input bit expected,
                            input logic seen);
    if (seen !== expected) mismatch(line, field, int'(expected), int'(seen));
  endtask

  task automatic check_code(input integer line, input string field, input integer expected,
                            input logic [CW-1:0] seen);
    if ($isunknown(seen) || int'($signed(seen)) != expected) begin
      mismatch(line, field, expected, int'($signed(seen)));
    end
  endtask

  // Outputs of this cycle against the count that is due, if any
  task automatic check_outputs();
    expect_t expect_;
    record_t record;
    if (pending.size() == 0 || pending[0].due != cycle) begin
      check_flag(0, "out_valid with no count due", 1'b0, out_valid);
      if (sat_inc !== 0) mismatch(0, "sat_inc with no count due", 0, int'(sat_inc));
      return;
    end
    expect_  = pending.pop_front();
    record   = expect_.record;
    compared = compared + 1;
    check_flag(record.line, "out_valid", 1'b1, out_valid);
    check_flag(record.line, "out_present", record.present, out_present);
    check_flag(record.line, "out_blanked", record.blanked, out_blanked);
    check_code(record.line, "oi", record.out_i, out_i);
    check_code(record.line, "oq", record.out_q, out_q);
    if (gain !== GW'(record.gain)) mismatch(record.line, "gain", record.gain, int'(gain));
    if (sat_inc !== 2'(record.sat)) mismatch(record.line, "sat", record.sat, int'(sat_inc));
    if (out_side !== SIDE_W'(expect_.index)) begin
      mismatch(record.line, "side (index of the count)", expect_.index, int'(out_side));
    end
    saturations = saturations + record.sat;
  endtask

  task automatic tick();
    @(negedge clk);
    cycle = cycle + 1;
    check_outputs();
  endtask

  // What the case exercises, from the vectors alone: gain steps, and AUTO block
  // starts that held the gain because the block before had fewer than MIN
  // present samples that were not blanked
  task automatic tally_case(output integer steps, output integer held, output integer short_blocks);
    bit     auto_;
    integer least;
    integer counted;
    integer gain_before;
    steps = 0;
    held = 0;
    short_blocks = 0;
    auto_ = 1'b0;
    least = 0;
    counted = 0;
    gain_before = 256;
    foreach (records[index]) begin
      if (records[index].restart || records[index].switch_) begin
        counted = 0;
      end else if (records[index].block_start) begin
        if (auto_ && counted < least) begin
          short_blocks = short_blocks + 1;
          if (records[index].gain == gain_before) held = held + 1;
        end
        if (auto_ && records[index].gain != gain_before) steps = steps + 1;
        counted = 0;
      end
      if (records[index].config_given) begin
        auto_ = records[index].config_[0] != 0;
        least = records[index].config_[3];
      end
      if (records[index].present && !records[index].blanked) counted = counted + 1;
      gain_before = records[index].gain;
    end
  endtask

  initial begin
    string  path;
    string  root;
    string  options;
    string  command;
    integer model_seed;
    integer limit;
    integer steps;
    integer held;
    integer short_blocks;

    errors = 0;
    compared = 0;
    saturations = 0;
    cycle = 0;
    if (!$value$plusargs("root=%s", root)) root = ".";

    // Vectors from the model into the run folder, or a file given by name
    if ($value$plusargs("model_seed=%d", model_seed)) begin
      if (!$value$plusargs("model_options=%s", options)) options = "";
      for (int index = 0; index < options.len(); index++) begin
        if (options[index] == ",") options.putc(index, 8'h20);
      end
      path = "requant.vec";
      command = $sformatf(
          "PYTHONPATH=%s/dv/model python3 -m cpg_model mit-vectors --stage requant --seed %0d --out %s %s",
          root,
          model_seed,
          path,
          options
      );
      $display("%s", command);
      if ($system(command) != 0) finish_fail("the model did not write the vector file");
    end else if (!$value$plusargs("vectors=%s", path)) begin
      finish_fail("no +model_seed= or +vectors= given");
    end
    read_vectors(path);
    tally_case(steps, held, short_blocks);

    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    foreach (records[index]) begin
      repeat (records[index].idle) begin
        drive_idle();
        tick();
      end
      drive_count(records[index], index);
      pending.push_back('{cycle + LATENCY, index, records[index]});
      tick();
    end
    drive_idle();
    repeat (LATENCY + 4) tick();
    if (pending.size() != 0) mismatch(0, "counts never compared", 0, pending.size());

    // Totals, and the bounds a test asks for
    $display(
        "%0d counts compared, %0d saturations, %0d gain steps, %0d of %0d short AUTO blocks held",
        compared, saturations, steps, held, short_blocks);
    if (held != short_blocks)
      mismatch(0, "short AUTO blocks that held the gain", short_blocks, held);
    if ($value$plusargs("min_steps=%d", limit) && steps < limit) begin
      mismatch(0, "gain steps at least", limit, steps);
    end
    if ($value$plusargs("min_held=%d", limit) && held < limit) begin
      mismatch(0, "short AUTO blocks held at least", limit, held);
    end
    if ($value$plusargs("min_saturations=%d", limit) && saturations < limit) begin
      mismatch(0, "saturations at least", limit, saturations);
    end

    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("%0d mismatches", errors);
      $display("RESULT: FAIL");
    end
    $finish;
  end

endmodule
