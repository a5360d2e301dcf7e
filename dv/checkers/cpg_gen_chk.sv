// Assertions for cpg_gen and cpg_gen_nco_jump

// One lookup port: held requests, bounded wait, fixed latency
module cpg_gen_lookup_chk #(
    parameter string NAME = "lookup",
    parameter N = 1,
    parameter KEY_W = 1,
    parameter LATENCY = 1,
    parameter WAIT_MAX = 1
) (
    input               clk,
    input               rst_n,
    input [      N-1:0] req_valid,
    input [      N-1:0] req_ready,
    input [N*KEY_W-1:0] req_key,
    input [      N-1:0] rsp_valid
);

  genvar c;
  generate
    for (c = 0; c < N; c = c + 1) begin : g_client
      wire                valid = req_valid[c];
      wire                ready = req_ready[c];
      wire  [  KEY_W-1:0] key = req_key[c*KEY_W+:KEY_W];
      int                 wait_cycles;
      logic [LATENCY-1:0] accepted;

      always @(posedge clk) begin
        if (!rst_n || !valid || ready) begin
          wait_cycles <= 0;
        end else begin
          wait_cycles <= wait_cycles + 1;
        end
      end

      // a waiting request stays as it was
      logic             was_waiting;
      logic [KEY_W-1:0] last_key;

      always @(posedge clk) begin
        was_waiting <= rst_n && valid && !ready;
        last_key    <= key;
      end

      request_held :
      assert property (@(posedge clk) disable iff (!rst_n) was_waiting |-> valid && key == last_key)
      else $error("%s client %0d dropped or changed a waiting request", NAME, c);

      ready_only_when_valid :
      assert property (@(posedge clk) disable iff (!rst_n) ready |-> valid)
      else $error("%s client %0d ready without a request", NAME, c);

      accepted_in_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < WAIT_MAX)
      else $error("%s client %0d waited %0d cycles", NAME, c, wait_cycles);

      // acceptances delayed by the latency
      always @(posedge clk) begin
        if (!rst_n) begin
          accepted <= '0;
        end else begin
          accepted <= (accepted << 1) | LATENCY'(valid && ready);
        end
      end

      answered_in_order :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[c] == accepted[LATENCY-1])
      else
        $error(
            "%s client %0d: answer %0d, %0d cycles after acceptance expected %0d",
            NAME,
            c,
            rsp_valid[c],
            LATENCY,
            accepted[LATENCY-1]
        );
    end
  endgenerate

endmodule

module cpg_gen_chk #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    input reg_req_valid,
    input reg_rsp_valid,
    input [19:0] irq_event,

    input [ 6:0] tcfg_req_valid,
    input [ 6:0] tcfg_req_ready,
    input [41:0] tcfg_req_target,
    input [ 6:0] tcfg_rsp_valid,

    input [ 5:0] code_req_valid,
    input [ 5:0] code_req_ready,
    input [35:0] code_req_target,
    input [ 5:0] code_req_secondary,
    input [47:0] code_req_word,
    input [ 5:0] code_rsp_valid,

    input       fill_mem_valid,
    input       fill_mem_ready,
    input       fill_mem_hold,
    input [7:0] fill_mem_word,
    input       fill_busy
);

  // register port: one answer per request within 64 cycles
  logic reg_open;
  int   reg_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_open   <= 1'b0;
      reg_cycles <= 0;
    end else begin
      if (reg_req_valid) begin
        reg_open   <= 1'b1;
        reg_cycles <= 0;
      end else if (reg_rsp_valid) begin
        reg_open <= 1'b0;
      end else if (reg_open) begin
        reg_cycles <= reg_cycles + 1;
      end
    end
  end

  reg_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid |-> !reg_open)
  else $error("register request while another is open");

  reg_answer_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> reg_open)
  else $error("register answer without a request");

  reg_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cycles < 64)
  else $error("register request unanswered after 64 cycles");

  no_interrupts :
  assert property (@(posedge clk) disable iff (!rst_n) irq_event == '0)
  else $error("gen raised an interrupt");

  // lookup ports
  cpg_gen_lookup_chk #(
      .NAME    ("tcfg"),
      .N       (7),
      .KEY_W   (6),
      .LATENCY (2),
      .WAIT_MAX(8)
  ) u_tcfg_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(tcfg_req_valid),
      .req_ready(tcfg_req_ready),
      .req_key  (tcfg_req_target),
      .rsp_valid(tcfg_rsp_valid)
  );

  wire [6*15-1:0] code_key;

  genvar c;
  generate
    for (c = 0; c < 6; c = c + 1) begin : g_code_key
      assign code_key[c*15+:15] = {
        code_req_target[c*6+:6], code_req_secondary[c], code_req_word[c*8+:8]
      };
    end
  endgenerate

  cpg_gen_lookup_chk #(
      .NAME    ("code"),
      .N       (6),
      .KEY_W   (15),
      .LATENCY (3),
      .WAIT_MAX(8)
  ) u_code_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(code_req_valid),
      .req_ready(code_req_ready),
      .req_key  (code_key),
      .rsp_valid(code_rsp_valid)
  );

  // fill engine
  fill_write_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) fill_mem_ready |-> fill_mem_valid && !fill_mem_hold)
  else $error("fill word written during a register read-modify-write");

  fill_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fill_mem_valid |-> fill_busy && fill_mem_word < 16)
  else $error("fill word %0d outside a fill", fill_mem_word);

endmodule

module cpg_gen_nco_jump_chk (
    input        clk,
    input        rst_n,
    input        in_valid,
    input [10:0] in_steps,
    input [13:0] in_code_len,
    input [13:0] in_chip,
    input        stage1_valid,
    input [10:0] stage1_steps,
    input [10:0] stage1_steps_copy,
    input [18:0] stage1_ramp,
    input [18:0] stage1_ramp_copy,
    input        stage3_valid,
    input [14:0] stage3_chip,
    input [ 1:0] stage3_carry,
    input [13:0] stage3_len
);

  steps_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_steps <= 1024)
  else $error("jump of %0d steps", in_steps);

  code_len_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_code_len >= 1 && in_code_len <= 10230 && in_chip < in_code_len)
  else $error("jump with chip %0d and code length %0d", in_chip, in_code_len);

  one_wrap_at_most :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage3_valid |-> stage3_chip + {13'd0, stage3_carry} < {stage3_len, 1'b0})
  else $error("jump wraps the code more than once");

  operand_copies_equal :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage1_valid |-> stage1_steps_copy == stage1_steps && stage1_ramp_copy == stage1_ramp)
  else $error("slice products formed from a stale copy of n or the ramp");

endmodule

bind cpg_gen cpg_gen_chk #(
    .L5_EN(L5_EN)
) u_cpg_gen_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .reg_req_valid     (reg_req_valid),
    .reg_rsp_valid     (reg_rsp_valid),
    .irq_event         (irq_event),
    .tcfg_req_valid    (tcfg_req_valid),
    .tcfg_req_ready    (tcfg_req_ready),
    .tcfg_req_target   (tcfg_req_target),
    .tcfg_rsp_valid    (tcfg_rsp_valid),
    .code_req_valid    (code_req_valid),
    .code_req_ready    (code_req_ready),
    .code_req_target   (code_req_target),
    .code_req_secondary(code_req_secondary),
    .code_req_word     (code_req_word),
    .code_rsp_valid    (code_rsp_valid),
    .fill_mem_valid    (fill_mem_valid),
    .fill_mem_ready    (fill_mem_ready),
    .fill_mem_hold     (mem_write_reg && (mem_state_reg != 2'd0)),
    .fill_mem_word     (fill_mem_word),
    .fill_busy         (fill_busy)
);

bind cpg_gen_nco_jump cpg_gen_nco_jump_chk u_cpg_gen_nco_jump_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (in_valid),
    .in_steps         (in_steps),
    .in_code_len      (in_code_len),
    .in_chip          (in_state[501:488]),
    .stage1_valid     (valid_reg[1]),
    .stage1_steps     (steps1_reg),
    .stage1_steps_copy(steps_copy1_reg),
    .stage1_ramp      (ramp1_reg),
    .stage1_ramp_copy (ramp_copy1_reg),
    .stage3_valid     (valid_reg[3]),
    .stage3_chip      (chip3_reg),
    .stage3_carry     (chip_carry3_reg),
    .stage3_len       (len3_reg)
);
