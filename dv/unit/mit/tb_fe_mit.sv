// Unit testbench for cpg_fe_mit against the reference model
`timescale 1ns / 1ps

module tb_fe_mit #(
    parameter L5_EN = 1
);

  localparam real CLK_HALF = 1.389;
  localparam real FE_HALF = 12.219;
  localparam int RSP_LIMIT = 64;
  localparam int SHOWN_LIMIT = 20;
  localparam int FIFO_DEPTH = 16;

  // clocks and reset
  logic clk = 1'b0;
  logic fe_clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLK_HALF) clk = ~clk;
  always #(FE_HALF) fe_clk = ~fe_clk;

  // DUT ports
  logic s_valid = 1'b0;
  wire s_ready;
  logic [63:0] s_count = '0;
  logic s_restart = 1'b0;
  logic s_gap = 1'b0;
  logic s_l1_present = 1'b0;
  logic [3:0] s_l1_i = '0;
  logic [3:0] s_l1_q = '0;
  logic s_l5_present = 1'b0;
  logic [3:0] s_l5_i = '0;
  logic [3:0] s_l5_q = '0;

  wire m_valid;
  wire [63:0] m_count;
  wire m_restart;
  wire m_gap;
  wire m_l1_present;
  wire m_l1_blanked;
  wire [3:0] m_l1_i;
  wire [3:0] m_l1_q;
  wire [3:0] m_l1_raw_i;
  wire [3:0] m_l1_raw_q;
  wire m_l5_present;
  wire m_l5_blanked;
  wire [3:0] m_l5_i;
  wire [3:0] m_l5_q;
  wire [3:0] m_l5_raw_i;
  wire [3:0] m_l5_raw_q;
  wire m_l1_summary_valid;
  wire [3:0] m_l1_summary;
  wire m_l5_summary_valid;
  wire [3:0] m_l5_summary;

  logic reg_req_valid = 1'b0;
  logic reg_req_write = 1'b0;
  logic [15:0] reg_req_addr = '0;
  logic [31:0] reg_req_wdata = '0;
  wire reg_rsp_valid;
  wire [31:0] reg_rsp_rdata;
  wire reg_rsp_error;
  wire irq_overload;
  wire irq_notch;

  cpg_fe_mit #(
      .L5_EN(L5_EN)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_valid           (s_valid),
      .s_ready           (s_ready),
      .s_count           (s_count),
      .s_restart         (s_restart),
      .s_gap             (s_gap),
      .s_l1_present      (s_l1_present),
      .s_l1_i            (s_l1_i),
      .s_l1_q            (s_l1_q),
      .s_l5_present      (s_l5_present),
      .s_l5_i            (s_l5_i),
      .s_l5_q            (s_l5_q),
      .m_valid           (m_valid),
      .m_count           (m_count),
      .m_restart         (m_restart),
      .m_gap             (m_gap),
      .m_l1_present      (m_l1_present),
      .m_l1_blanked      (m_l1_blanked),
      .m_l1_i            (m_l1_i),
      .m_l1_q            (m_l1_q),
      .m_l1_raw_i        (m_l1_raw_i),
      .m_l1_raw_q        (m_l1_raw_q),
      .m_l5_present      (m_l5_present),
      .m_l5_blanked      (m_l5_blanked),
      .m_l5_i            (m_l5_i),
      .m_l5_q            (m_l5_q),
      .m_l5_raw_i        (m_l5_raw_i),
      .m_l5_raw_q        (m_l5_raw_q),
      .m_l1_summary_valid(m_l1_summary_valid),
      .m_l1_summary      (m_l1_summary),
      .m_l5_summary_valid(m_l5_summary_valid),
      .m_l5_summary      (m_l5_summary),
      .reg_req_valid     (reg_req_valid),
      .reg_req_write     (reg_req_write),
      .reg_req_addr      (reg_req_addr),
      .reg_req_wdata     (reg_req_wdata),
      .reg_rsp_valid     (reg_rsp_valid),
      .reg_rsp_rdata     (reg_rsp_rdata),
      .reg_rsp_error     (reg_rsp_error),
      .irq_overload      (irq_overload),
      .irq_notch         (irq_notch)
  );

  // case steps and expected outputs
  typedef struct {
    byte kind;
    int idle;
    longint count;
    bit restart;
    bit gap;
    bit [1:0] present;
    bit [3:0] code_i[2];
    bit [3:0] code_q[2];
    int address;
    bit [31:0] data;
    bit error;
    string text;
  } step_t;

  typedef struct {
    longint count;
    bit restart;
    bit gap;
    bit present[2];
    bit blanked[2];
    bit [3:0] code_i[2];
    bit [3:0] code_q[2];
    bit [3:0] raw_i[2];
    bit [3:0] raw_q[2];
    bit compare[2];
    bit summary_valid[2];
    bit [3:0] summary[2];
  } output_t;

  step_t steps[$];
  output_t expected[$];
  int outputs_total;
  int overload_pulses_expected;
  int notch_pulses_least;
  int notch_pulses_most;

  int errors = 0;
  int checks = 0;
  int shown = 0;
  longint cycle = 0;
  longint cycle_limit = 40_000_000;

  task automatic fail(input string message);
    errors = errors + 1;
    if (shown < SHOWN_LIMIT) $error("%s", message);
    shown = shown + 1;
  endtask

  function automatic int field_count(input byte kind);
    case (kind)
      "I": return 10;
      "O": return 21;
      "W", "R": return 3;
      "X": return 3;
      "P", "M": return 1;
      default: return -1;
    endcase
  endfunction

  task automatic load_case(input string path);
    int file;
    byte kind;
    string line;
    step_t step;
    output_t out;
    longint values[21];
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("RESULT: FAIL");
      $fatal(1, "cannot open %s", path);
    end
    while ($fscanf(
        file, " %c", kind
    ) == 1) begin
      if (kind == "#" || kind == "N") begin
        void'($fgets(line, file));
        if (kind == "N") begin
          step = '{default: 0, text: line.substr(1, line.len() - 2)};
          step.kind = kind;
          steps.push_back(step);
        end
        continue;
      end
      if (field_count(kind) < 0) begin
        $display("RESULT: FAIL");
        $fatal(1, "%s: unknown step %c", path, kind);
      end
      for (int index = 0; index < field_count(kind); index++) begin
        if ($fscanf(file, "%d", values[index]) != 1) begin
          $display("RESULT: FAIL");
          $fatal(1, "%s: short %c line", path, kind);
        end
      end
      step = '{default: 0, text: ""};
      step.kind = kind;
      case (kind)
        "I": begin
          step.idle = int'(values[0]);
          step.count = values[1];
          step.restart = values[2][0];
          step.gap = values[3][0];
          step.present = {values[7][0], values[4][0]};
          step.code_i = '{values[5][3:0], values[8][3:0]};
          step.code_q = '{values[6][3:0], values[9][3:0]};
          steps.push_back(step);
        end
        "W", "R": begin
          step.address = int'(values[0]);
          step.data = values[1][31:0];
          step.error = values[2][0];
          steps.push_back(step);
        end
        "P", "M": begin
          step.idle = int'(values[0]);
          steps.push_back(step);
        end
        "X": begin
          overload_pulses_expected = int'(values[0]);
          notch_pulses_least = int'(values[1]);
          notch_pulses_most = int'(values[2]);
        end
        default: begin
          out.count = values[0];
          out.restart = values[1][0];
          out.gap = values[2][0];
          for (int band = 0; band < 2; band++) begin
            out.present[band] = values[3+7*band][0];
            out.blanked[band] = values[4+7*band][0];
            out.code_i[band] = values[5+7*band][3:0];
            out.code_q[band] = values[6+7*band][3:0];
            out.raw_i[band] = values[7+7*band][3:0];
            out.raw_q[band] = values[8+7*band][3:0];
            out.compare[band] = values[9+7*band][0];
            out.summary_valid[band] = values[17+2*band][0];
            out.summary[band] = values[18+2*band][3:0];
          end
          expected.push_back(out);
        end
      endcase
    end
    $fclose(file);
    outputs_total = expected.size();
  endtask

  // We drive every input with blocking assignments on the falling edge and learn of
  // takes and answers from counters kept on the rising edge. Under Verilator a task
  // waiting on the rising edge saw the DUT's new values and lost counts.
  longint takes = 0;
  int answers = 0;
  bit [31:0] answer_data;
  bit answer_error;

  always @(posedge clk) begin
    if (s_valid && s_ready) takes <= takes + 1;
    if (reg_rsp_valid) begin
      answers <= answers + 1;
      answer_data <= reg_rsp_rdata;
      answer_error <= reg_rsp_error;
    end
  end

  // register access
  task automatic access (input step_t step);
    int waited;
    int answered;
    string what;
    what = step.kind == "W" ? "write" : "read";
    answered = answers;
    s_valid = 1'b0;
    reg_req_valid = 1'b1;
    reg_req_write = step.kind == "W";
    reg_req_addr = step.address[15:0];
    reg_req_wdata = step.kind == "W" ? step.data : 32'h0;
    @(negedge clk);
    reg_req_valid = 1'b0;
    waited = 0;
    while (answers == answered && waited < RSP_LIMIT) begin
      @(negedge clk);
      waited = waited + 1;
    end
    @(negedge clk);
    checks = checks + 1;
    if (answers != answered + 1) begin
      fail($sformatf("%0d answers to the %s of 0x%04h", answers - answered, what, step.address));
    end else if (answer_error !== step.error) begin
      fail(
          $sformatf(
          "%s of 0x%04h (0x%08h): error %b, model %b", what, step.address, step.data, answer_error, step.error
          ));
    end else if (step.kind == "R" && !step.error && answer_data !== step.data) begin
      fail($sformatf("read of 0x%04h: 0x%08h, model 0x%08h", step.address, answer_data, step.data));
    end
  endtask

  // band-side pacing, one sample per fe_clk edge
  bit paced = 1'b0;
  longint produced = 0;
  longint consumed = 0;
  longint level_most = 0;

  always @(posedge fe_clk) begin
    if (paced) produced <= produced + 1;
  end

  // measurement phases of the throughput test
  longint phase_cycles[4];
  longint phase_takes[4];
  longint phase_present[4];
  int phase = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (phase != 0) phase_cycles[phase] <= phase_cycles[phase] + 1;
    if (phase != 0 && s_valid && s_ready) begin
      phase_takes[phase] <= phase_takes[phase] + 1;
      if (s_l1_present || (L5_EN && s_l5_present)) phase_present[phase] <= phase_present[phase] + 1;
    end
  end

  task automatic drive(input step_t step);
    longint taken;
    if (paced) begin
      while (produced <= consumed) begin
        s_valid = 1'b0;
        @(negedge clk);
      end
      if (produced - consumed > level_most) level_most = produced - consumed;
    end else if (step.idle > 0) begin
      s_valid = 1'b0;
      repeat (step.idle) @(negedge clk);
    end
    taken = takes;
    s_valid = 1'b1;
    s_count = step.count;
    s_restart = step.restart;
    s_gap = step.gap;
    s_l1_present = step.present[0];
    s_l1_i = step.code_i[0];
    s_l1_q = step.code_q[0];
    s_l5_present = step.present[1];
    s_l5_i = step.code_i[1];
    s_l5_q = step.code_q[1];
    while (takes == taken) @(negedge clk);
    consumed = consumed + 1;
  endtask

  // output comparison
  longint received = 0;
  int overload_pulses = 0;
  int notch_pulses = 0;
  real tone_step = 0.0;
  bit tone_on = 1'b0;
  real tone_re[2];
  real tone_im[2];
  longint tone_samples = 0;

  function automatic string band_name(input int band);
    return band == 0 ? "L1" : "L5";
  endfunction

  task automatic compare_band(input output_t exp, input int band, input bit present, input bit blanked,
                              input bit [3:0] code_i, input bit [3:0] code_q, input bit [3:0] raw_i,
                              input bit [3:0] raw_q, input bit summary_valid, input bit [3:0] summary);
    string where;
    where = $sformatf("count %0d %s", exp.count, band_name(band));
    if (present !== exp.present[band] || blanked !== exp.blanked[band])
      fail($sformatf(
           "%s: present %b blanked %b, model %b %b",
           where,
           present,
           blanked,
           exp.present[band],
           exp.blanked[band]
           ));
    if (raw_i !== exp.raw_i[band] || raw_q !== exp.raw_q[band])
      fail($sformatf(
           "%s: raw %0d %0d, model %0d %0d",
           where,
           $signed(
               raw_i
           ),
           $signed(
               raw_q
           ),
           $signed(
               exp.raw_i[band]
           ),
           $signed(
               exp.raw_q[band]
           )
           ));
    if (exp.compare[band] && (code_i !== exp.code_i[band] || code_q !== exp.code_q[band]))
      fail($sformatf(
           "%s: code %0d %0d, model %0d %0d",
           where,
           $signed(
               code_i
           ),
           $signed(
               code_q
           ),
           $signed(
               exp.code_i[band]
           ),
           $signed(
               exp.code_q[band]
           )
           ));
    if (summary_valid !== exp.summary_valid[band] || (summary_valid && summary !== exp.summary[band]))
      fail($sformatf(
           "%s: summary %b %04b, model %b %04b",
           where,
           summary_valid,
           summary,
           exp.summary_valid[band],
           exp.summary[band]
           ));
  endtask

  always @(posedge clk) begin
    output_t exp;
    real angle;
    if (rst_n) begin
      if (irq_overload) overload_pulses <= overload_pulses + 1;
      if (irq_notch) notch_pulses <= notch_pulses + 1;
      if (!m_valid && (m_l1_summary_valid || (L5_EN && m_l5_summary_valid)))
        fail($sformatf("summary without an output count at cycle %0d", cycle));
      if (m_valid) begin
        received <= received + 1;
        checks = checks + 1;
        if (expected.size() == 0) begin
          fail($sformatf("output count %0d beyond the model's", m_count));
        end else begin
          exp = expected.pop_front();
          if (m_count !== exp.count || m_restart !== exp.restart || m_gap !== exp.gap)
            fail($sformatf(
                 "output count %0d restart %b gap %b, model %0d %b %b",
                 m_count,
                 m_restart,
                 m_gap,
                 exp.count,
                 exp.restart,
                 exp.gap
                 ));
          compare_band(exp, 0, m_l1_present, m_l1_blanked, m_l1_i, m_l1_q, m_l1_raw_i, m_l1_raw_q,
                       m_l1_summary_valid, m_l1_summary);
          if (L5_EN)
            compare_band(exp, 1, m_l5_present, m_l5_blanked, m_l5_i, m_l5_q, m_l5_raw_i, m_l5_raw_q,
                         m_l5_summary_valid, m_l5_summary);
          if (tone_on && 2 * received >= longint'(outputs_total)) begin
            angle = tone_step * real'(m_count);
            if (m_l1_present && !m_l1_blanked) begin
              tone_re[0] += real'(2 * $signed(
                  m_l1_i
              ) + 1) * $cos(
                  angle
              ) + real'(2 * $signed(
                  m_l1_q
              ) + 1) * $sin(
                  angle
              );
              tone_im[0] += real'(2 * $signed(
                  m_l1_q
              ) + 1) * $cos(
                  angle
              ) - real'(2 * $signed(
                  m_l1_i
              ) + 1) * $sin(
                  angle
              );
              tone_re[1] += real'(2 * $signed(
                  m_l1_raw_i
              ) + 1) * $cos(
                  angle
              ) + real'(2 * $signed(
                  m_l1_raw_q
              ) + 1) * $sin(
                  angle
              );
              tone_im[1] += real'(2 * $signed(
                  m_l1_raw_q
              ) + 1) * $cos(
                  angle
              ) - real'(2 * $signed(
                  m_l1_raw_i
              ) + 1) * $sin(
                  angle
              );
              tone_samples <= tone_samples + 1;
            end
          end
        end
      end
    end
  end

  // test sequence
  initial begin
    string root;
    string test;
    string build;
    string path;
    string command;
    int seed;
    real tone_mhz;
    real power[2];
    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("test=%s", test)) begin
      $display("RESULT: FAIL");
      $fatal(1, "no +test");
    end
    if (!$value$plusargs("case_seed=%d", seed)) seed = 1;
    if ($value$plusargs("cycles=%d", cycle_limit)) $display("cycle limit %0d", cycle_limit);
    if ($value$plusargs("tone_mhz=%f", tone_mhz)) begin
      tone_on   = 1'b1;
      tone_step = 2.0 * 3.14159265358979 * tone_mhz / 40.92;
      tone_re   = '{0.0, 0.0};
      tone_im   = '{0.0, 0.0};
    end
    build = L5_EN ? "l1l5" : "l1";
    path = {"mit_", test, ".case"};
    command = $sformatf(
        "python3 %s/dv/unit/mit/mit_case.py --test %s --build %s --seed %0d --out %s",
        root,
        test,
        build,
        seed,
        path
    );
    if ($system(command) != 0) begin
      $display("RESULT: FAIL");
      $fatal(1, "%s failed", command);
    end
    load_case(path);
    $display("case %s: %0d steps, %0d outputs", path, steps.size(), outputs_total);

    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    foreach (steps[index]) begin
      case (steps[index].kind)
        "I": drive(steps[index]);
        "W", "R": access (steps[index]);
        "P": begin
          s_valid = 1'b0;
          repeat (steps[index].idle) @(negedge clk);
        end
        "N": $display("%s", steps[index].text);
        "M": begin
          phase = steps[index].idle;
          paced = phase == 2;
          produced = consumed;
        end
        default: ;
      endcase
    end
    s_valid = 1'b0;
    paced   = 1'b0;
    phase   = 0;

    checks  = checks + 1;
    if (expected.size() != 0)
      fail($sformatf(
           "%0d output counts of the model never came, the next is count %0d",
           expected.size(),
           expected[0].count
           ));
    checks = checks + 1;
    if (overload_pulses != overload_pulses_expected)
      fail($sformatf("irq_overload pulsed %0d times, model %0d", overload_pulses, overload_pulses_expected));
    checks = checks + 1;
    if (notch_pulses < notch_pulses_least || notch_pulses > notch_pulses_most)
      fail($sformatf(
           "irq_notch pulsed %0d times, model %0d to %0d", notch_pulses, notch_pulses_least, notch_pulses_most
           ));
    for (int which = 1; which < 4; which += 2) begin
      if (phase_takes[which] != 0) begin
        $display(
            "throughput: %0d counts (%0d present) in %0d cycles with the input always waiting, %.2f cycles per count",
            phase_takes[which], phase_present[which], phase_cycles[which],
            real'(phase_cycles[which]) / real'(phase_takes[which]));
        checks = checks + 1;
        if (phase_cycles[which] > 6 * phase_present[which] + phase_takes[which] - phase_present[which] + 96)
          fail($sformatf(
               "%0d cycles for %0d present and %0d missing counts",
               phase_cycles[which],
               phase_present[which],
               phase_takes[which] - phase_present[which]
               ));
      end
    end
    if (phase_takes[2] != 0) begin
      $display(
          "throughput: %0d counts at 40.92 Msps in %0d cycles, %.2f cycles per count, input queue at most %0d",
          phase_takes[2], phase_cycles[2], real'(phase_cycles[2]) / real'(phase_takes[2]), level_most);
      checks = checks + 1;
      if (level_most >= longint'(FIFO_DEPTH)) fail($sformatf("input queue reached %0d entries", level_most));
    end
    if (tone_on && tone_samples != 0) begin
      for (int which = 0; which < 2; which++) begin
        power[which] = (tone_re[which] ** 2 + tone_im[which] ** 2) / real'(tone_samples) ** 2;
      end
      $display("residual tone power at %.3f MHz over %0d samples: %.4f against %.4f at the input (%.1f dB)",
               tone_mhz, tone_samples, power[0], power[1], 10.0 * $log10(power[0] / power[1]));
    end
    $display("%0d outputs, %0d checks, %0d errors", received, checks, errors);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

  initial begin
    wait (cycle >= cycle_limit);
    $error("watchdog: %0d cycles", cycle_limit);
    $display("RESULT: FAIL");
    $finish;
  end

endmodule

module tb_fe_mit_l1;
  tb_fe_mit #(.L5_EN(0)) u_tb ();
endmodule
