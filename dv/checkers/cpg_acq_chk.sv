// Assertions on the acquisition block's ports and internal handshakes
`include "cpg_acq_defs.vh"

module cpg_acq_chk #(
    parameter L5_EN       = 0,
    parameter SAMP_COPIES = (L5_EN != 0) ? `CPG_AMF_L5_ADDR_COPIES + 1 : 2
) (
    input clk,
    input rst_n,

    input mf_reg_req_valid,
    input post_reg_req_valid,
    input mf_reg_rsp_valid,
    input post_reg_rsp_valid,

    input [1:0] seg_req_valid,
    input [1:0] seg_req_ready,
    input [1:0] tcfg_req_valid,
    input [1:0] tcfg_req_ready,
    input [1:0] code_req_valid,
    input [1:0] code_req_ready,
    input [1:0] slot_enable,

    input ho_req_valid,
    input ho_req_ready,
    input ho_rsp_valid,

    input       rd_req_valid,
    input       rd_req_ready,
    input [7:0] rd_req_ring,
    input [4:0] rd_req_count,

    input        wr_req_valid,
    input        wr_req_ready,
    input        wr_req_accept,
    input [ 7:0] wr_req_ring,
    input [13:0] wr_req_beats,
    input         wr_data_valid,
    input         wr_data_ready,
    input [127:0] wr_data,
    input         wr_done_valid,

    input         beat_valid,
    input         beat_ready,
    input [127:0] beat_data,
    input         skid_valid,
    input [127:0] skid_data,

    input [SAMP_COPIES*15-1:0] samp_rd_addr
);

  // lookup requests are held until taken
  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_slot
      assert property (@(posedge clk) disable iff (!rst_n)
          seg_req_valid[s] && !seg_req_ready[s] |=> seg_req_valid[s])
      else $error("seg request of slot %0d dropped", s);
      assert property (@(posedge clk) disable iff (!rst_n)
          tcfg_req_valid[s] && !tcfg_req_ready[s] |=> tcfg_req_valid[s])
      else $error("tcfg request of slot %0d dropped", s);
      assert property (@(posedge clk) disable iff (!rst_n)
          code_req_valid[s] && !code_req_ready[s] |=> code_req_valid[s])
      else $error("code request of slot %0d dropped", s);
      // an idle slot asks for nothing new
      assert property (@(posedge clk) disable iff (!rst_n)
          $rose(seg_req_valid[s]) |-> slot_enable[s])
      else $error("segment lookup from idle slot %0d", s);
    end
  endgenerate

  // DMA requests are held, stable, and name the slots' rings only
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(rd_req_ring) &&
      $stable(rd_req_count))
  else $error("assistance read request changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_ring >= 8'd64) && (rd_req_ring < 8'd128) &&
      (rd_req_count >= 5'd1) && (rd_req_count <= 5'd16))
  else $error("bad assistance read request");
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(wr_req_ring) &&
      $stable(wr_req_beats))
  else $error("write request changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> ((wr_req_ring == 8'd129) && (wr_req_beats == 14'd8)) ||
      ((wr_req_ring >= 8'd130) && (wr_req_ring <= 8'd131) && (wr_req_beats == 14'd8192)))
  else $error("bad write request");

  // beats of a record: exactly the reserved count, none otherwise
  int beats_owed;

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_owed <= 0;
    end else begin
      if (wr_req_valid && wr_req_ready && wr_req_accept) begin
        beats_owed <= int'(wr_req_beats);
      end else if (wr_data_valid && wr_data_ready) begin
        beats_owed <= beats_owed - 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid |-> beats_owed > 0)
  else $error("write beat with no record reserved");
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(wr_data))
  else $error("write beat changed before it was taken");

  // write data slice: every beat in goes out once, in order
  int slice_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      slice_held <= 0;
    end else begin
      slice_held <= slice_held + int'(beat_valid && beat_ready) -
          int'(wr_data_valid && wr_data_ready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      slice_held == int'(wr_data_valid) + int'(skid_valid))
  else $error("write data slice lost or repeated a beat");
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> wr_data_valid)
  else $error("write data skid register holds a beat behind an empty output");
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_valid && wr_data_ready |=> wr_data_valid && (wr_data == $past(skid_data)))
  else $error("write data skid beat not sent next");
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_ready && (!wr_data_valid || wr_data_ready) |=>
      wr_data_valid && (wr_data == $past(beat_data)))
  else $error("write beat not sent on the cycle after it was taken");

  // one response per register request and per handover lookup
  int mf_open;
  int post_open;
  int ho_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      mf_open   <= 0;
      post_open <= 0;
      ho_open   <= 0;
    end else begin
      mf_open   <= mf_open + int'(mf_reg_req_valid) - int'(mf_reg_rsp_valid);
      post_open <= post_open + int'(post_reg_req_valid) - int'(post_reg_rsp_valid);
      ho_open   <= ho_open + int'(ho_req_valid && ho_req_ready) - int'(ho_rsp_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (mf_open >= 0) && (mf_open <= 1) && (post_open >= 0) && (post_open <= 1))
  else $error("register response without a request, or two requests open");
  assert property (@(posedge clk) disable iff (!rst_n) (ho_open >= 0) && (ho_open <= 1))
  else $error("handover response without a request");
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_reg_req_valid |-> ##[1:64] mf_reg_rsp_valid)
  else $error("acqmf register request unanswered");
  assert property (@(posedge clk) disable iff (!rst_n)
      post_reg_req_valid |-> ##[1:64] post_reg_rsp_valid)
  else $error("acqpost register request unanswered");
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> !wr_data_valid)
  else $error("write beat after the record was done");

  // every copy of the sample read address holds the same value
  genvar copy;
  generate
    for (copy = 1; copy < SAMP_COPIES; copy = copy + 1) begin : g_samp_copy
      assert property (@(posedge clk) disable iff (!rst_n)
          samp_rd_addr[copy*15+:15] == samp_rd_addr[14:0])
      else $error("sample read address copy %0d differs from copy 0", copy);
    end
  endgenerate

endmodule

bind cpg_acq cpg_acq_chk #(
    .L5_EN(L5_EN)
) u_acq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .mf_reg_req_valid  (mf_reg_req_valid),
    .post_reg_req_valid(post_reg_req_valid),
    .mf_reg_rsp_valid  (mf_reg_rsp_valid),
    .post_reg_rsp_valid(post_reg_rsp_valid),
    .seg_req_valid     (seg_req_valid),
    .seg_req_ready     (seg_req_ready),
    .tcfg_req_valid    (tcfg_req_valid),
    .tcfg_req_ready    (tcfg_req_ready),
    .code_req_valid    (code_req_valid),
    .code_req_ready    (code_req_ready),
    .slot_enable       (slot_enable),
    .ho_req_valid      (ho_req_valid),
    .ho_req_ready      (ho_req_ready),
    .ho_rsp_valid      (ho_rsp_valid),
    .rd_req_valid      (rd_req_valid),
    .rd_req_ready      (rd_req_ready),
    .rd_req_ring       (rd_req_ring),
    .rd_req_count      (rd_req_count),
    .wr_req_valid      (wr_req_valid),
    .wr_req_ready      (wr_req_ready),
    .wr_req_accept     (wr_req_accept),
    .wr_req_ring       (wr_req_ring),
    .wr_req_beats      (wr_req_beats),
    .wr_data_valid     (wr_data_valid),
    .wr_data_ready     (wr_data_ready),
    .wr_data           (wr_data),
    .wr_done_valid     (wr_done_valid),
    .beat_valid        (u_post.beat_valid),
    .beat_ready        (u_post.beat_ready),
    .beat_data         (u_post.beat_data),
    .skid_valid        (u_post.skid_valid_reg),
    .skid_data         (u_post.skid_data_reg),
    .samp_rd_addr      (u_mf.samp_rd_addr)
);
