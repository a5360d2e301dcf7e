// Assertions for cpg_fe_mit and its register blocks
`include "cpg_fe_mit_defs.vh"

module cpg_fe_mit_chk #(
    parameter L5_EN = 0
) (
    input        clk,
    input        rst_n,
    input        s_valid,
    input        s_ready,
    input [63:0] s_count,
    input        s_restart,
    input        s_gap,
    input        s_l1_present,
    input [ 3:0] s_l1_i,
    input [ 3:0] s_l1_q,
    input        s_l5_present,
    input [ 3:0] s_l5_i,
    input [ 3:0] s_l5_q,
    input        m_valid,
    input [63:0] m_count,
    input        m_restart,
    input        m_l1_summary_valid,
    input        m_l5_summary_valid,
    input [ 1:0] out_valid
);

  localparam int DEPTH = `CPG_MIT_DELAY;
  localparam int PACE = `CPG_MIT_PACE;

  wire take = s_valid && s_ready;

  // input handshake
  offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && !s_ready |=> s_valid && $stable(s_count) && $stable(s_restart) && $stable(s_gap)
          && $stable(s_l1_present) && $stable(s_l1_i) && $stable(s_l1_q)
          && $stable(s_l5_present) && $stable(s_l5_i) && $stable(s_l5_q))
  else $error("count %0d withdrawn or changed while the chain was not ready", $sampled(s_count));

  // Our own copy of the delay line: the count that a take pushes out, and
  // whether it is present on some band
  longint       line_count  [$];
  bit           line_present[$];
  longint       leaving     [$];
  longint       cycle;
  longint       last_leave;
  bit           leave_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_count.delete();
      line_present.delete();
      leaving.delete();
      cycle      <= 0;
      leave_seen <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (take) begin
        if (line_count.size() == DEPTH) begin
          if (line_present[0]) begin
            if (leave_seen && cycle - last_leave < longint'(PACE))
              $error("present entries left the delay line %0d cycles apart", cycle - last_leave);
            leave_seen <= 1'b1;
            last_leave <= cycle;
          end
          leaving.push_back(line_count.pop_front());
          void'(line_present.pop_front());
        end
        line_count.push_back(longint'(s_count));
        line_present.push_back(s_l1_present || (L5_EN != 0 && s_l5_present));
      end
      if (m_valid) begin
        if (leaving.size() == 0) begin
          $error("count %0d left the chain without being pushed out", m_count);
        end else begin
          longint expected;
          expected = leaving.pop_front();
          if (longint'(m_count) != expected)
            $error("count %0d left the chain, expected %0d", m_count, expected);
        end
      end
    end
  end

  // output counts
  logic        out_seen;
  logic [63:0] out_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_seen <= 1'b0;
    end else if (m_valid) begin
      out_seen <= 1'b1;
      out_last <= m_count;
    end
  end

  count_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && out_seen && !m_restart |-> m_count == out_last + 1)
  else $error("count %0d left the chain after %0d", m_count, out_last);

  bands_together :
  assert property (@(posedge clk) disable iff (!rst_n) L5_EN != 0 |-> out_valid[1] == out_valid[0])
  else $error("the band chains are out of step");

  // summaries
  l1_summary_at_block_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_l1_summary_valid |-> m_valid && (&m_count[`CPG_MIT_L1_BLOCK_LOG2-1:0]))
  else $error("L1 summary with count %0d", m_count);

  l5_summary_at_block_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_l5_summary_valid |-> L5_EN != 0 && m_valid && (&m_count[`CPG_MIT_L5_BLOCK_LOG2-1:0]))
  else $error("L5 summary with count %0d", m_count);

endmodule

bind cpg_fe_mit cpg_fe_mit_chk #(
    .L5_EN(L5_EN)
) u_cpg_fe_mit_chk (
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
    .m_l1_summary_valid(m_l1_summary_valid),
    .m_l5_summary_valid(m_l5_summary_valid),
    .out_valid         (out_valid)
);

// One band's APPLY: a restart entering the chain drops the pending APPLY
// unless an APPLY accepted in that cycle replaces it, and the switch count is
// the first count of the pending block.
module cpg_fe_mit_regs_chk (
    input        clk,
    input        rst_n,
    input        take,
    input        take_restart,
    input        take_block_start,
    input [31:0] take_block,
    input        apply_switch,
    input        apply_write,
    input        apply_ok,
    input        pending_reg,
    input [31:0] pending_block_reg
);

  pending_dropped_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && take_restart && pending_reg && !(apply_write && apply_ok) |=> !pending_reg)
  else $error("APPLY still pending after a restart");

  no_switch_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n) apply_switch |-> !take_restart)
  else $error("configuration switched at a restart");

  switch_at_pending_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_switch |-> take && take_block_start && pending_reg && take_block == pending_block_reg)
  else $error("switch away from the first count of block %0d", pending_block_reg);

  pending_until_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_reg && !apply_switch && !(take && take_restart) |=> pending_reg)
  else $error("APPLY dropped without a switch or a restart");

  cover_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) take && take_restart && pending_reg);

  cover_switch :
  cover property (@(posedge clk) disable iff (!rst_n) apply_switch);

endmodule

bind cpg_fe_mit_regs cpg_fe_mit_regs_chk u_cpg_fe_mit_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .take             (take),
    .take_restart     (take_restart),
    .take_block_start (take_block_start),
    .take_block       (take_block),
    .apply_switch     (apply_switch),
    .apply_write      (apply_write),
    .apply_ok         (apply_ok),
    .pending_reg      (pending_reg),
    .pending_block_reg(pending_block_reg)
);
