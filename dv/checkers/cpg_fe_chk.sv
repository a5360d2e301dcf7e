// Assertions for cpg_fe
module cpg_fe_chk #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,
    input fe_clk,
    input fe_rst_n,

    input        fifo_s_valid,
    input        fifo_s_ready,
    input [82:0] fifo_s_data,
    input        crossing_reset_fe,

    input        l1_stream_valid,
    input [63:0] l1_stream_index,
    input [ 5:0] l1_stream_i,
    input [ 5:0] l1_stream_q,
    input        l1_stream_ok,
    input        l5_stream_valid,
    input [63:0] l5_stream_index,
    input [ 4:0] l5_stream_i,
    input [ 4:0] l5_stream_q,
    input        l5_stream_ok,
    input        count_valid,
    input [63:0] count,
    input        fe_restart,

    input        reg_req_valid,
    input        reg_rsp_valid,
    input [19:0] irq_event,

    input pps_req_valid,
    input pps_req_ready,
    input [63:0] pps_req_count,
    input [31:0] pps_req_width
);

  // Write side: counts increase between restarts
  logic        fe_seen;
  logic [63:0] fe_last_count;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      fe_seen <= 1'b0;
    end else if (fifo_s_valid && fifo_s_ready) begin
      fe_seen       <= 1'b1;
      fe_last_count <= fifo_s_data[63:0];
    end
  end

  entry_count_increases :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      fifo_s_valid && fifo_s_ready && fe_seen && !fifo_s_data[82]
      |-> fifo_s_data[63:0] > fe_last_count)
  else $error("FIFO entry count %0d not above the previous %0d", fifo_s_data[63:0], fe_last_count);

  no_write_when_full :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) fifo_s_valid |-> fifo_s_ready)
  else $error("FIFO write offered while full or in reset");

  no_write_in_reset :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) crossing_reset_fe |-> !fifo_s_valid)
  else $error("FIFO written while the crossing is in reset");

  // Core side: one count per sample, gapless between restarts
  logic        count_seen;
  logic [63:0] last_count;
  logic        l1_seen;
  logic [63:0] l1_last_index;
  logic        l1_restart_open;
  logic        l5_seen;
  logic [63:0] l5_last_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_seen      <= 1'b0;
      l1_seen         <= 1'b0;
      l5_seen         <= 1'b0;
      l1_restart_open <= 1'b0;
    end else begin
      if (count_valid) begin
        count_seen <= 1'b1;
        last_count <= count;
      end
      if (l1_stream_valid) begin
        l1_seen       <= 1'b1;
        l1_last_index <= l1_stream_index;
      end
      if (fe_restart) begin
        l1_restart_open <= 1'b1;
      end else if (l1_stream_valid) begin
        l1_restart_open <= 1'b0;
      end
      if (l5_stream_valid) begin
        l5_seen       <= 1'b1;
        l5_last_index <= l5_stream_index;
      end
    end
  end

  count_gapless :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid && count_seen && !fe_restart |-> count == last_count + 1)
  else $error("count %0d after %0d", count, last_count);

  l1_index_gapless :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_stream_valid && l1_seen && !l1_restart_open && !fe_restart
      |-> l1_stream_index == l1_last_index + 1)
  else $error("L1 index %0d after %0d", l1_stream_index, l1_last_index);

  l5_index_gapless :
  assert property (@(posedge clk) disable iff (!rst_n)
      l5_stream_valid && l5_seen && !fe_restart |-> l5_stream_index == l5_last_index + 1)
  else $error("L5 index %0d after %0d", l5_stream_index, l5_last_index);

  l5_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      l5_stream_valid |-> count_valid && l5_stream_index == count)
  else $error("L5 sample without its count");

  restart_with_count :
  assert property (@(posedge clk) disable iff (!rst_n) fe_restart |-> count_valid)
  else $error("fe_restart without a sample");

  // Samples that are not ok carry zero levels, and levels stay in range
  l1_zero_when_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_stream_valid && !l1_stream_ok |-> l1_stream_i == 0 && l1_stream_q == 0)
  else $error("L1 sample not ok with nonzero level");

  l5_zero_when_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
      l5_stream_valid && !l5_stream_ok |-> l5_stream_i == 0 && l5_stream_q == 0)
  else $error("L5 sample not ok with nonzero level");

  l1_levels_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_stream_valid && l1_stream_ok |-> !l1_stream_i[0] && !l1_stream_q[0]
          && $signed(l1_stream_i) >= -30 && $signed(l1_stream_i) <= 30
          && $signed(l1_stream_q) >= -30 && $signed(l1_stream_q) <= 30)
  else $error("L1 pair sum out of range");

  l5_levels_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
      l5_stream_valid && l5_stream_ok |-> l5_stream_i[0] && l5_stream_q[0])
  else $error("L5 level not odd");

  no_l5_in_l1_build :
  assert property (@(posedge clk) disable iff (!rst_n) L5_EN == 0 |-> !l5_stream_valid)
  else $error("L5 stream in the L1 build");

  // Register port and interrupts
  logic reg_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_open <= 1'b0;
    end else if (reg_req_valid) begin
      reg_open <= 1'b1;
    end else if (reg_rsp_valid) begin
      reg_open <= 1'b0;
    end
  end

  reg_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> reg_open || $past(reg_req_valid))
  else $error("register response without a request");

  reg_answers :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid |-> ##[1:64] reg_rsp_valid)
  else $error("register request not answered");

  irq_own_bits :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_event & ~20'h00002) == 0)
  else $error("interrupt outside FE_LOSS");

  // PPS request handshake
  pps_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pps_req_valid && !pps_req_ready |=> pps_req_valid && $stable(pps_req_count)
          && $stable(pps_req_width))
  else $error("PPS request dropped or changed while waiting");

endmodule

bind cpg_fe cpg_fe_chk #(
    .L5_EN(L5_EN)
) u_cpg_fe_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fe_clk           (fe_clk),
    .fe_rst_n         (fe_rst_n),
    .fifo_s_valid     (fifo_s_valid),
    .fifo_s_ready     (fifo_s_ready),
    .fifo_s_data      (fifo_s_data),
    .crossing_reset_fe(crossing_reset_fe),
    .l1_stream_valid  (l1_stream_valid),
    .l1_stream_index  (l1_stream_index),
    .l1_stream_i      (l1_stream_i),
    .l1_stream_q      (l1_stream_q),
    .l1_stream_ok     (l1_stream_ok),
    .l5_stream_valid  (l5_stream_valid),
    .l5_stream_index  (l5_stream_index),
    .l5_stream_i      (l5_stream_i),
    .l5_stream_q      (l5_stream_q),
    .l5_stream_ok     (l5_stream_ok),
    .count_valid      (count_valid),
    .count            (count),
    .fe_restart       (fe_restart),
    .reg_req_valid    (reg_req_valid),
    .reg_rsp_valid    (reg_rsp_valid),
    .irq_event        (irq_event),
    .pps_req_valid    (pps_req_valid),
    .pps_req_ready    (pps_req_ready),
    .pps_req_count    (pps_req_count),
    .pps_req_width    (pps_req_width)
);
