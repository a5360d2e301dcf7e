// Formal harness of the DMA reader cpg_bus_rd: burst shape and the number of
// bursts in flight, with clients, ring table and memory answering freely
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus_rd_fv (
    input                                           clk,
    input                                           rst_n,
    input [                `CPG_NUM_RD_CLIENTS-1:0] rd_req_valid,
    input [    `CPG_NUM_RD_CLIENTS*`CPG_RING_W-1:0] rd_req_ring,
    input [`CPG_NUM_RD_CLIENTS*`CPG_RD_COUNT_W-1:0] rd_req_count,
    input                                           op_ready,
    input                                           res_valid,
    input [                        `CPG_TRES_W-1:0] res_status,
    input                                           res_error,
    input [                    `CPG_RD_COUNT_W-1:0] res_count,
    input [                   `CPG_BEAT_ADDR_W-1:0] res_addr,
    input [                   `CPG_BEAT_ADDR_W-1:0] res_base,
    input [                                    5:0] res_first_beats,
    input [                                    5:0] res_second_beats,
    input                                           commit_done,
    input                                           ar_ready,
    input                                           r_valid,
    input [                    `CPG_AXI_DATA_W-1:0] r_data,
    input [                                    1:0] r_resp,
    input                                           r_last
);

  localparam NC = `CPG_NUM_RD_CLIENTS;
  localparam NW = `CPG_RD_COUNT_W;

  wire [              NC-1:0] rd_req_ready;
  wire [              NC-1:0] rd_data_valid;
  wire [ `CPG_AXI_DATA_W-1:0] rd_data_beat;
  wire [              NC-1:0] rd_data_last;
  wire [              NC-1:0] rd_done_valid;
  wire [           NC*NW-1:0] rd_done_count;
  wire [              NC-1:0] rd_done_error;
  wire                        op_valid;
  wire                        op_commit;
  wire [     `CPG_RING_W-1:0] op_ring;
  wire [              NW-1:0] op_count;
  wire [                 1:0] op_resp;
  wire                        ar_valid;
  wire [`CPG_BEAT_ADDR_W-1:0] ar_beat_addr;
  wire [                 3:0] ar_len;

  cpg_bus_rd u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req_ring     (rd_req_ring),
      .rd_req_count    (rd_req_count),
      .rd_data_valid   (rd_data_valid),
      .rd_data_beat    (rd_data_beat),
      .rd_data_last    (rd_data_last),
      .rd_done_valid   (rd_done_valid),
      .rd_done_count   (rd_done_count),
      .rd_done_error   (rd_done_error),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op_commit       (op_commit),
      .op_ring         (op_ring),
      .op_count        (op_count),
      .op_resp         (op_resp),
      .res_valid       (res_valid),
      .res_status      (res_status),
      .res_error       (res_error),
      .res_count       (res_count),
      .res_addr        (res_addr),
      .res_base        (res_base),
      .res_first_beats (res_first_beats),
      .res_second_beats(res_second_beats),
      .commit_done     (commit_done),
      .ar_valid        (ar_valid),
      .ar_ready        (ar_ready),
      .ar_beat_addr    (ar_beat_addr),
      .ar_len          (ar_len),
      .r_valid         (r_valid),
      .r_data          (r_data),
      .r_resp          (r_resp),
      .r_last          (r_last)
  );

  // reset in the first cycle only
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) assume (rst_n == started_reg);

  // the table answers each taken operation once, and a taken read has beats
  reg op_open_reg;

  always @(posedge clk) begin
    if (!rst_n) op_open_reg <= 1'b0;
    else if (op_valid && op_ready) op_open_reg <= 1'b1;
    else if (res_valid) op_open_reg <= 1'b0;
  end

  always @(*) begin
    if (!op_open_reg || (op_valid && op_ready)) assume (!res_valid);
    if (res_valid && !op_commit && res_status == `CPG_TRES_TAKEN) assume (res_first_beats != 0);
  end

  // bursts in flight: taken on AR, finished by their last beat
  reg        ar_hold_reg;
  reg  [3:0] open_reg;

  wire       ar_new = ar_valid && !ar_hold_reg;
  wire       ar_take = ar_valid && ar_ready;
  wire       r_end = r_valid && r_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_hold_reg <= 1'b0;
      open_reg    <= 4'd0;
    end else begin
      ar_hold_reg <= ar_valid && !ar_ready;
      open_reg    <= open_reg + ar_take - r_end;
    end
  end

  always @(*) begin
    if (open_reg == 0) assume (!r_valid);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // at most four bursts in flight, none across 4 KB
      assert (open_reg <= `CPG_AXI_MAX_OUTSTANDING);
      if (ar_new) assert ({1'b0, ar_beat_addr[7:0]} + {5'd0, ar_len} <= 9'd255);
    end
  end

endmodule
