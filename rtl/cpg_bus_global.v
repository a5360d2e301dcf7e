// Global registers, interrupts and ring error summary of cpg_bus
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus_global #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    // access from the register slave, answered in the same cycle
    input                              glb_valid,
    input                              glb_write,
    input      [`CPG_GLB_OFFSET_W-1:0] glb_offset,
    input      [  `CPG_REG_DATA_W-1:0] glb_wdata,
    output reg [  `CPG_REG_DATA_W-1:0] glb_rdata,
    output reg                         glb_error,

    // interrupt sources
    input [ `CPG_IRQ_REG_W-1:0] irq_events,
    input                   ring_stop_valid,
    input                   ring_clear_valid,
    input [`CPG_RING_W-1:0] ring_event_id,

    output reg irq
);

  localparam NT = L5_EN ? 38 : 26;
  localparam NUM_CH = L5_EN ? 36 : 24;
  localparam NUM_LANES = L5_EN ? 4 : 2;
  localparam IW = `CPG_IRQ_REG_W;
  localparam DW = `CPG_REG_DATA_W;
  localparam NUM_OUT = `CPG_NUM_OUT_RINGS;

  localparam [7:0] CHANNELS_FIELD = NUM_CH;
  localparam [7:0] TARGETS_FIELD = NT;
  localparam [3:0] LANES_FIELD = NUM_LANES;
  localparam [3:0] SLOTS_FIELD = `CPG_NUM_SLOTS;
  localparam L5_FIELD = (L5_EN != 0);
  localparam [DW-1:0] CONFIG_VALUE = {
    7'd0, L5_FIELD, SLOTS_FIELD, LANES_FIELD, TARGETS_FIELD, CHANNELS_FIELD
  };

  reg  [     DW-1:0] scratch_reg;
  reg  [     IW-1:0] status_reg;
  reg  [     IW-1:0] enable_reg;
  reg  [     NT-1:0] pred_error_reg;
  reg  [     NT-1:0] assist_error_reg;
  reg  [NUM_OUT-1:0] out_error_reg;

  wire [       63:0] pred_map;
  wire [       63:0] assist_map;
  wire [      159:0] error_map;
  wire               write_scratch;
  wire               write_status;
  wire               write_enable;
  wire [     IW-1:0] events;
  wire [     IW-1:0] status_next;
  wire [     IW-1:0] enable_next;

  assign pred_map   = {{(64 - NT) {1'b0}}, pred_error_reg};
  assign assist_map = {{(64 - NT) {1'b0}}, assist_error_reg};
  assign error_map  = {{(32 - NUM_OUT) {1'b0}}, out_error_reg, assist_map, pred_map};

  // register reads and write checks
  always @(*) begin
    glb_rdata = {DW{1'b0}};
    glb_error = 1'b0;
    case (glb_offset)
      `CPG_GLB_ID: begin
        glb_rdata = `CPG_BUS_ID_VALUE;
        glb_error = glb_write;
      end
      `CPG_GLB_VERSION: begin
        glb_rdata = `CPG_BUS_VERSION_VALUE;
        glb_error = glb_write;
      end
      `CPG_GLB_CONFIG: begin
        glb_rdata = CONFIG_VALUE;
        glb_error = glb_write;
      end
      `CPG_GLB_SCRATCH: glb_rdata = scratch_reg;
      `CPG_GLB_IRQ_STATUS: glb_rdata = {{(DW - IW) {1'b0}}, status_reg};
      `CPG_GLB_IRQ_ENABLE: glb_rdata = {{(DW - IW) {1'b0}}, enable_reg};
      `CPG_GLB_IRQ_PENDING: begin
        glb_rdata = {{(DW - IW) {1'b0}}, status_reg & enable_reg};
        glb_error = glb_write;
      end
      `CPG_GLB_RING_ERROR0: begin
        glb_rdata = error_map[31:0];
        glb_error = glb_write;
      end
      `CPG_GLB_RING_ERROR1: begin
        glb_rdata = error_map[63:32];
        glb_error = glb_write;
      end
      `CPG_GLB_RING_ERROR2: begin
        glb_rdata = error_map[95:64];
        glb_error = glb_write;
      end
      `CPG_GLB_RING_ERROR3: begin
        glb_rdata = error_map[127:96];
        glb_error = glb_write;
      end
      `CPG_GLB_RING_ERROR4: begin
        glb_rdata = error_map[159:128];
        glb_error = glb_write;
      end
      default: glb_error = 1'b1;
    endcase
    if (glb_error) begin
      glb_rdata = {DW{1'b0}};
    end
  end

  assign write_scratch = glb_valid & glb_write & (glb_offset == `CPG_GLB_SCRATCH);
  assign write_status = glb_valid & glb_write & (glb_offset == `CPG_GLB_IRQ_STATUS);
  assign write_enable = glb_valid & glb_write & (glb_offset == `CPG_GLB_IRQ_ENABLE);

  // interrupts, where a new event beats a clearing write
  assign events = irq_events | ({{(IW - 1) {1'b0}}, ring_stop_valid} << `CPG_IRQ_RING_ERROR);
  assign status_next = (status_reg & ~(write_status ? glb_wdata[IW-1:0] : {IW{1'b0}})) | events;
  assign enable_next = write_enable ? glb_wdata[IW-1:0] : enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scratch_reg <= {DW{1'b0}};
      status_reg  <= {IW{1'b0}};
      enable_reg  <= {IW{1'b0}};
      irq         <= 1'b0;
    end else begin
      if (write_scratch) begin
        scratch_reg <= glb_wdata;
      end
      status_reg <= status_next;
      enable_reg <= enable_next;
      irq        <= |(status_next & enable_next);
    end
  end

  // ring error summary
  wire ring_event;

  assign ring_event = ring_stop_valid | ring_clear_valid;

  genvar g;

  generate
    for (g = 0; g < NT; g = g + 1) begin : g_input_error
      localparam [7:0] PRED_ID = g;
      localparam [7:0] ASSIST_ID = 64 + g;

      always @(posedge clk) begin
        if (!rst_n) begin
          pred_error_reg[g]   <= 1'b0;
          assist_error_reg[g] <= 1'b0;
        end else if (ring_event) begin
          if (ring_event_id == PRED_ID) begin
            pred_error_reg[g] <= ring_stop_valid;
          end
          if (ring_event_id == ASSIST_ID) begin
            assist_error_reg[g] <= ring_stop_valid;
          end
        end
      end
    end

    for (g = 0; g < NUM_OUT; g = g + 1) begin : g_output_error
      localparam [7:0] OUT_ID = 128 + g;

      always @(posedge clk) begin
        if (!rst_n) begin
          out_error_reg[g] <= 1'b0;
        end else if (ring_event && (ring_event_id == OUT_ID)) begin
          out_error_reg[g] <= ring_stop_valid;
        end
      end
    end
  endgenerate

endmodule
