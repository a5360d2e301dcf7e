// Ring-table port of a DMA engine in cpg_bus.
//
// We hold one operation at a time towards the ring table: a queued commit
// goes first, otherwise the client picked by the engine's arbiter is looked
// up. The operation is loaded while the port is free, stays valid until the
// table takes it and then waits for its result, after which the port is free
// again. The DMA reader and writer each carry one.
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus_ring_port #(
    parameter CW = 1,
    parameter RW = `CPG_RING_W,
    parameter SW = `CPG_RD_COUNT_W
) (
    input clk,
    input rst_n,

    // lookup and commit requests
    input           pick_valid,
    input  [CW-1:0] pick,
    input  [RW-1:0] pick_ring,
    input  [SW-1:0] pick_size,
    input           commit_valid,
    input  [CW-1:0] commit_client,
    input  [RW-1:0] commit_ring,
    input  [SW-1:0] commit_size,
    input  [   1:0] commit_resp,
    output          commit_pop,
    output          free,
    output [CW-1:0] last_client,

    // operation held
    output          op_valid,
    input           op_ready,
    output          op_commit,
    output [CW-1:0] op_client,
    output [RW-1:0] op_ring,
    output [SW-1:0] op_size,
    output [   1:0] op_resp,
    input           res_valid
);

  reg          valid_reg;
  reg          wait_reg;
  reg          commit_reg;
  reg [CW-1:0] client_reg;
  reg [RW-1:0] ring_reg;
  reg [SW-1:0] size_reg;
  reg [   1:0] resp_reg;
  reg [CW-1:0] last_client_reg;

  assign free        = ~valid_reg & ~wait_reg;
  assign commit_pop  = free & commit_valid;
  assign last_client = last_client_reg;
  assign op_valid    = valid_reg;
  assign op_commit   = commit_reg;
  assign op_client   = client_reg;
  assign op_ring     = ring_reg;
  assign op_size     = size_reg;
  assign op_resp     = resp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= 1'b0;
      wait_reg        <= 1'b0;
      last_client_reg <= {CW{1'b0}};
    end else begin
      if (free && (commit_valid || pick_valid)) begin
        valid_reg <= 1'b1;
      end else if (op_ready) begin
        valid_reg <= 1'b0;
      end
      if (op_ready) begin
        wait_reg <= 1'b1;
      end else if (res_valid) begin
        wait_reg <= 1'b0;
      end
      if (free && !commit_valid && pick_valid) begin
        last_client_reg <= pick;
      end
    end
  end

  always @(posedge clk) begin
    if (free) begin
      if (commit_valid) begin
        commit_reg <= 1'b1;
        client_reg <= commit_client;
        ring_reg   <= commit_ring;
        size_reg   <= commit_size;
        resp_reg   <= commit_resp;
      end else begin
        commit_reg <= 1'b0;
        client_reg <= pick;
        ring_reg   <= pick_ring;
        size_reg   <= pick_size;
        resp_reg   <= `CPG_AXI_RESP_OKAY;
      end
    end
  end

endmodule
