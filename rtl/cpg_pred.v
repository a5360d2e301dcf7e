// Prediction segment queues.
//
// Every target has a queue of its next four segments in one two-port RAM, with
// its head and level in flops. The fetch engine fills the queues from the
// targets' prediction rings and the lookup port serves the heads to the lanes
// and search slots, which pop a head once they have applied it. A flush from
// channel control trims one queue back to the segments that switch before its
// block. When pops, a commit and a flush meet on one target in one cycle, the
// flush goes first, then the pops leave from the head while the commit adds at
// the tail.
`include "cpg_defs.vh"
`include "cpg_pred_defs.vh"

module cpg_pred #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    // register port
    input                            reg_req_valid,
    input                            reg_req_write,
    input      [`CPG_REG_ADDR_W-1:0] reg_req_addr,
    input      [`CPG_REG_DATA_W-1:0] reg_req_wdata,
    output reg                       reg_rsp_valid,
    output reg [`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    output reg                       reg_rsp_error,
    output     [     `CPG_IRQ_W-1:0] irq_event,

    input                        time_break,
    input [`CPG_MAX_TARGETS-1:0] target_enable,

    // flush from channel control and ring moves
    input                      flush_valid,
    input  [`CPG_TARGET_W-1:0] flush_target,
    input  [ `CPG_BLOCK_W-1:0] flush_block,
    output                     flush_done,
    output                     skip_req_valid,
    input                      skip_req_ready,
    output [  `CPG_RING_W-1:0] skip_req_ring,
    input                      tail_wake_valid,
    input  [`CPG_TARGET_W-1:0] tail_wake_target,

    // DMA read client
    output                       rd_req_valid,
    input                        rd_req_ready,
    output [    `CPG_RING_W-1:0] rd_req_ring,
    output [`CPG_RD_COUNT_W-1:0] rd_req_count,
    input                        rd_data_valid,
    input  [`CPG_AXI_DATA_W-1:0] rd_data,
    input                        rd_data_last,
    input                        rd_done_valid,
    input  [`CPG_RD_COUNT_W-1:0] rd_done_count,
    input                        rd_done_error,

    // segment lookups and pops
    input  [              `CPG_NUM_SEG_CLIENTS-1:0] seg_req_valid,
    output [              `CPG_NUM_SEG_CLIENTS-1:0] seg_req_ready,
    input  [`CPG_NUM_SEG_CLIENTS*`CPG_TARGET_W-1:0] seg_req_target,
    output [              `CPG_NUM_SEG_CLIENTS-1:0] seg_rsp_valid,
    output [              `CPG_NUM_SEG_CLIENTS-1:0] seg_rsp_present,
    output [   `CPG_NUM_SEG_CLIENTS*`CPG_SEG_W-1:0] seg_rsp_data,
    input  [              `CPG_NUM_SEG_CLIENTS-1:0] seg_pop_valid,
    input  [`CPG_NUM_SEG_CLIENTS*`CPG_TARGET_W-1:0] seg_pop_target
);

  localparam NUM_CH = L5_EN ? (`CPG_NUM_L1_CH + `CPG_NUM_L5_CH) : `CPG_NUM_L1_CH;
  localparam NT = NUM_CH + `CPG_NUM_SLOTS;
  localparam NC = `CPG_NUM_SEG_CLIENTS;
  localparam TW = `CPG_TARGET_W;
  localparam QL = `CPG_PRED_QUEUE_LOG2;
  localparam CW = `CPG_PRED_COUNT_W;
  localparam AW = TW + QL;
  localparam DW = `CPG_REG_DATA_W;
  localparam [15:0] LOCAL_REGION = `CPG_REGION_PRED;
  localparam RAM_DEPTH = NT * `CPG_PRED_QUEUE_DEPTH;
  localparam RAM_AW = $clog2(RAM_DEPTH);

  // one bit of a per-target vector
  function pick_bit;
    input [NT-1:0] bits;
    input [TW-1:0] index;
    integer k;
    begin
      pick_bit = 1'b0;
      for (k = 0; k < NT; k = k + 1) begin
        if (index == k[TW-1:0]) begin
          pick_bit = bits[k];
        end
      end
    end
  endfunction

  assign irq_event = {`CPG_IRQ_W{1'b0}};

  // Targets beyond the build carry zeros, and accesses are word aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     `CPG_MAX_TARGETS-1:0] unused_enable = target_enable;
  wire [                      1:0] unused_byte_lane = reg_req_addr[1:0];
  wire [                DW-TW-1:0] unused_wdata = reg_req_wdata[DW-1:TW];
  /* verilator lint_on UNUSEDSIGNAL */

  wire [                   NT-1:0] enable = target_enable[NT-1:0];
  wire [                   NT-1:0] empty = ~enable | {NT{time_break}};
  wire [                NT*CW-1:0] queue_count;
  wire [                NT*QL-1:0] queue_head;

  // fetch engine
  wire                             ram_wr_en;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                   AW-1:0] ram_wr_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           `CPG_SEG_W-1:0] ram_wr_data;
  wire                             commit_valid;
  wire [                   TW-1:0] commit_target;
  wire [                   CW-1:0] commit_count;
  wire [                   NT-1:0] in_flight;
  wire [                   NT-1:0] resting;
  wire                             trim_valid;
  wire [                   TW-1:0] trim_target;
  wire [`CPG_PRED_QUEUE_DEPTH-1:0] trim_after;
  wire                             hold;
  wire [                   TW-1:0] hold_target;
  wire                             fetch_pulse;
  wire                             error_pulse;

  cpg_pred_fetch #(
      .NT(NT)
  ) u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_break       (time_break),
      .target_enable    (enable),
      .queue_count      (queue_count),
      .queue_head       (queue_head),
      .flush_valid      (flush_valid),
      .flush_target     (flush_target),
      .flush_hold       (hold),
      .flush_hold_target(hold_target),
      .tail_wake_valid  (tail_wake_valid),
      .tail_wake_target (tail_wake_target),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req_ring      (rd_req_ring),
      .rd_req_count     (rd_req_count),
      .rd_data_valid    (rd_data_valid),
      .rd_data          (rd_data),
      .rd_data_last     (rd_data_last),
      .rd_done_valid    (rd_done_valid),
      .rd_done_count    (rd_done_count),
      .rd_done_error    (rd_done_error),
      .ram_wr_en        (ram_wr_en),
      .ram_wr_addr      (ram_wr_addr),
      .ram_wr_data      (ram_wr_data),
      .commit_valid     (commit_valid),
      .commit_target    (commit_target),
      .commit_count     (commit_count),
      .in_flight        (in_flight),
      .resting          (resting),
      .fetch_pulse      (fetch_pulse),
      .error_pulse      (error_pulse)
  );

  cpg_pred_flush #(
      .NT   (NT),
      .L5_EN(L5_EN)
  ) u_flush (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_break    (time_break),
      .flush_valid   (flush_valid),
      .flush_target  (flush_target),
      .flush_block   (flush_block),
      .flush_done    (flush_done),
      .skip_req_valid(skip_req_valid),
      .skip_req_ready(skip_req_ready),
      .skip_req_ring (skip_req_ring),
      .ram_wr_en     (ram_wr_en),
      .ram_wr_addr   (ram_wr_addr),
      .ram_wr_start  (ram_wr_data[63:0]),
      .trim_valid    (trim_valid),
      .trim_target   (trim_target),
      .trim_after    (trim_after),
      .hold          (hold),
      .hold_target   (hold_target)
  );

  // queue heads and levels
  genvar t;
  generate
    for (t = 0; t < NT; t = t + 1) begin : g_queue
      localparam [TW-1:0] THIS_TARGET = t;

      reg     [CW-1:0] count_reg;
      reg     [QL-1:0] head_reg;
      reg     [CW-1:0] pops;
      integer          c;

      always @(*) begin
        pops = {CW{1'b0}};
        for (c = 0; c < NC; c = c + 1) begin
          if (seg_pop_valid[c] && (seg_pop_target[c*TW+:TW] == THIS_TARGET)) begin
            pops = pops + 1'b1;
          end
        end
      end

      // trim: keep the segments ahead of the first one at or after the block
      reg     [CW-1:0] kept;
      reg     [QL-1:0] slot;
      integer          i;

      always @(*) begin
        kept = count_reg;
        for (i = `CPG_PRED_QUEUE_DEPTH - 1; i >= 0; i = i - 1) begin
          slot = head_reg + i[QL-1:0];
          if ((i[CW-1:0] < count_reg) && trim_after[slot]) begin
            kept = i[CW-1:0];
          end
        end
      end

      wire          trim_here = trim_valid && (trim_target == THIS_TARGET);
      wire [CW-1:0] remaining = trim_here ? kept : count_reg;
      wire [CW-1:0] taken = (pops > remaining) ? remaining : pops;
      wire          commit_here = commit_valid && (commit_target == THIS_TARGET);
      wire [CW-1:0] added = commit_here ? commit_count : {CW{1'b0}};

      always @(posedge clk) begin
        if (!rst_n || empty[t]) begin
          count_reg <= {CW{1'b0}};
          head_reg  <= {QL{1'b0}};
        end else begin
          count_reg <= remaining - taken + added;
          head_reg  <= head_reg + taken[QL-1:0];
        end
      end

      assign queue_count[t*CW+:CW] = count_reg;
      assign queue_head[t*QL+:QL]  = head_reg;
    end
  endgenerate

  // segment RAM, row {target, slot}. The top target bit is always zero in the
  // L1 build, where the RAM has half the rows.
  wire                  ram_rd_en;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        AW-1:0] ram_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`CPG_SEG_W-1:0] ram_rd_data;

  cpg_ram_1r1w #(
      .WIDTH (`CPG_SEG_W),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_AW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr[RAM_AW-1:0]),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr[RAM_AW-1:0]),
      .rd_data(ram_rd_data)
  );

  cpg_pred_lookup #(
      .NT(NT)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_count    (queue_count),
      .queue_head     (queue_head),
      .seg_req_valid  (seg_req_valid),
      .seg_req_ready  (seg_req_ready),
      .seg_req_target (seg_req_target),
      .seg_rsp_valid  (seg_rsp_valid),
      .seg_rsp_present(seg_rsp_present),
      .seg_rsp_data   (seg_rsp_data),
      .ram_rd_en      (ram_rd_en),
      .ram_rd_addr    (ram_rd_addr),
      .ram_rd_data    (ram_rd_data)
  );

  // registers
  reg     [         DW-1:0] fetch_count_reg;
  reg     [         DW-1:0] entry_count_reg;
  reg     [         CW-1:0] entry_add_reg;
  reg     [         DW-1:0] error_count_reg;
  reg     [         TW-1:0] level_target_reg;

  wire    [`CPG_PREG_W-1:0] offset = reg_req_addr[7:2];
  wire                      in_region = (reg_req_addr[15:8] == LOCAL_REGION[15:8]);
  wire    [         DW-1:0] level_word;
  reg     [         CW-1:0] level_count;
  reg                       level_resting;
  reg                       level_fetch;
  integer                   j;

  always @(*) begin
    level_count   = {CW{1'b0}};
    level_resting = 1'b0;
    level_fetch   = 1'b0;
    for (j = 0; j < NT; j = j + 1) begin
      if (level_target_reg == j[TW-1:0]) begin
        level_count   = queue_count[j*CW+:CW];
        level_resting = resting[j];
        level_fetch   = in_flight[j];
      end
    end
  end

  assign level_word = {22'd0, level_resting, level_fetch, 5'd0, level_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_count_reg  <= {DW{1'b0}};
      entry_count_reg  <= {DW{1'b0}};
      entry_add_reg    <= {CW{1'b0}};
      error_count_reg  <= {DW{1'b0}};
      level_target_reg <= {TW{1'b0}};
      reg_rsp_valid    <= 1'b0;
      reg_rsp_rdata    <= {DW{1'b0}};
      reg_rsp_error    <= 1'b0;
    end else begin
      if (fetch_pulse) begin
        fetch_count_reg <= fetch_count_reg + 1'b1;
      end
      // The entries that join are counted a cycle later, so the time break
      // port reaches only a register and not the counter's adder
      entry_add_reg <= (commit_valid && !pick_bit(
          empty, commit_target
      )) ? commit_count : {CW{1'b0}};
      entry_count_reg <= entry_count_reg + {{(DW - CW) {1'b0}}, entry_add_reg};
      if (error_pulse) begin
        error_count_reg <= error_count_reg + 1'b1;
      end

      reg_rsp_valid <= reg_req_valid;
      reg_rsp_rdata <= {DW{1'b0}};
      reg_rsp_error <= 1'b0;

      if (reg_req_valid) begin
        if (!in_region) begin
          reg_rsp_error <= 1'b1;
        end else begin
          case (offset)
            `CPG_PREG_FETCH_COUNT: begin
              reg_rsp_error <= reg_req_write;
              reg_rsp_rdata <= fetch_count_reg;
            end
            `CPG_PREG_ENTRY_COUNT: begin
              reg_rsp_error <= reg_req_write;
              reg_rsp_rdata <= entry_count_reg;
            end
            `CPG_PREG_ERROR_COUNT: begin
              reg_rsp_error <= reg_req_write;
              reg_rsp_rdata <= error_count_reg;
            end
            `CPG_PREG_LEVEL_TARGET: begin
              if (reg_req_write) begin
                level_target_reg <= reg_req_wdata[TW-1:0];
              end
              reg_rsp_rdata <= {{(DW - TW) {1'b0}}, level_target_reg};
            end
            `CPG_PREG_LEVEL: begin
              reg_rsp_error <= reg_req_write;
              reg_rsp_rdata <= level_word;
            end
            default: begin
              reg_rsp_error <= 1'b1;
            end
          endcase
        end
      end
    end
  end

endmodule
