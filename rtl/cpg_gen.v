// Code generation unit: target configuration, code memory and C/A fill.
//
// The unit owns the per-target configuration and the code memory, and serves
// both to the lanes, the search slots and the handover engine through lookup
// ports. Software reaches the code memory through a target, slot and index
// window and a data register that moves 32 chips per access, so each write is a
// read-modify-write of one 64-bit word. We hold the fill engine off while such a
// write is in flight so that a fill word can't land between its read and write.
`include "cpg_defs.vh"
`include "cpg_gen_defs.vh"

module cpg_gen #(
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

    // target configuration lookups
    input  [              `CPG_NUM_TCFG_CLIENTS-1:0] tcfg_req_valid,
    output [              `CPG_NUM_TCFG_CLIENTS-1:0] tcfg_req_ready,
    input  [`CPG_NUM_TCFG_CLIENTS*`CPG_TARGET_W-1:0] tcfg_req_target,
    output [              `CPG_NUM_TCFG_CLIENTS-1:0] tcfg_rsp_valid,
    output [  `CPG_NUM_TCFG_CLIENTS*`CPG_TCFG_W-1:0] tcfg_rsp_data,

    // code memory lookups
    input  [                      `CPG_NUM_CODE_CLIENTS-1:0] code_req_valid,
    output [                      `CPG_NUM_CODE_CLIENTS-1:0] code_req_ready,
    input  [        `CPG_NUM_CODE_CLIENTS*`CPG_TARGET_W-1:0] code_req_target,
    input  [                      `CPG_NUM_CODE_CLIENTS-1:0] code_req_secondary,
    input  [`CPG_NUM_CODE_CLIENTS*`CPG_CODE_WORD_ADDR_W-1:0] code_req_word,
    output [                      `CPG_NUM_CODE_CLIENTS-1:0] code_rsp_valid,
    output [     `CPG_NUM_CODE_CLIENTS*`CPG_CODE_WORD_W-1:0] code_rsp_data
);

  localparam NUM_CH = L5_EN ? (`CPG_NUM_L1_CH + `CPG_NUM_L5_CH) : `CPG_NUM_L1_CH;
  localparam NT = NUM_CH + `CPG_NUM_SLOTS;
  localparam TW = `CPG_TARGET_W;
  localparam DW = `CPG_CODE_WORD_W;
  localparam [TW-1:0] LAST_TARGET = NT - 1;
  localparam [15:0] TARGET_REGION = `CPG_REGION_TARGET;
  localparam [15:0] LOCAL_REGION = `CPG_REGION_GEN;
  localparam [8:0] PRIMARY_STEPS = `CPG_CODE_WORDS_PRIMARY * 2;
  localparam [8:0] SECONDARY_STEPS = `CPG_CODE_WORDS_SECONDARY * 2;

  localparam [1:0] MEM_IDLE = 2'd0;
  localparam [1:0] MEM_READ = 2'd1;
  localparam [1:0] MEM_WAIT = 2'd2;
  localparam [1:0] MEM_WRITE = 2'd3;

  assign irq_event = {`CPG_IRQ_W{1'b0}};

  // Accesses are word aligned, so the byte lane bits carry nothing
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                1:0] unused_byte_lane = reg_req_addr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // address decode
  wire                       in_target_region = (reg_req_addr[15:12] == TARGET_REGION[15:12]);
  wire                       in_local_region = (reg_req_addr[15:8] == LOCAL_REGION[15:8]);
  wire [    `CPG_GREG_W-1:0] local_offset = reg_req_addr[7:2];
  wire                       local_valid = reg_req_valid && !in_target_region;

  // target configuration
  wire                       tcfg_reg_done;
  wire [`CPG_REG_DATA_W-1:0] tcfg_reg_rdata;
  wire                       tcfg_reg_error;

  cpg_gen_tcfg #(
      .L5_EN(L5_EN)
  ) u_tcfg (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_valid      (reg_req_valid && in_target_region),
      .reg_write      (reg_req_write),
      .reg_target     (reg_req_addr[11:6]),
      .reg_offset     (reg_req_addr[5:2]),
      .reg_wdata      (reg_req_wdata),
      .reg_done       (tcfg_reg_done),
      .reg_rdata      (tcfg_reg_rdata),
      .reg_error      (tcfg_reg_error),
      .tcfg_req_valid (tcfg_req_valid),
      .tcfg_req_ready (tcfg_req_ready),
      .tcfg_req_target(tcfg_req_target),
      .tcfg_rsp_valid (tcfg_rsp_valid),
      .tcfg_rsp_data  (tcfg_rsp_data)
  );

  // code window registers
  reg [TW-1:0] code_target_reg;
  reg code_select_reg;
  reg [8:0] code_step_reg;
  reg [1:0] mem_state_reg;
  reg mem_write_reg;
  reg [`CPG_REG_DATA_W-1:0] mem_wdata_reg;
  reg [DW-1:0] mem_word_reg;

  wire [8:0] slot_steps = code_select_reg ? SECONDARY_STEPS : PRIMARY_STEPS;
  wire window_ok = (code_target_reg <= LAST_TARGET) && (code_step_reg < slot_steps);
  wire [8:0] next_step = (code_step_reg == slot_steps - 1'b1) ? 9'd0 : code_step_reg + 1'b1;

  // fill engine
  reg [7:0] fill_prn_reg;
  reg fill_done_reg;
  reg fill_refused_reg;
  wire fill_prn_known;
  wire fill_busy;
  wire fill_finish;
  wire fill_mem_valid;
  wire fill_mem_ready;
  wire [TW-1:0] fill_mem_target;
  wire [`CPG_CODE_WORD_ADDR_W-1:0] fill_mem_word;
  wire [DW-1:0] fill_mem_wdata;

  wire fill_command = local_valid && reg_req_write && (local_offset == `CPG_GREG_FILL_CMD);
  wire fill_accept = fill_command && !fill_busy && fill_prn_known &&
      (code_target_reg <= LAST_TARGET);

  cpg_gen_ca_fill u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (fill_accept),
      .start_prn   (reg_req_wdata[7:0]),
      .start_target(code_target_reg),
      .prn_known   (fill_prn_known),
      .busy        (fill_busy),
      .finish      (fill_finish),
      .mem_valid   (fill_mem_valid),
      .mem_ready   (fill_mem_ready),
      .mem_target  (fill_mem_target),
      .mem_word    (fill_mem_word),
      .mem_wdata   (fill_mem_wdata)
  );

  // code memory
  wire reg_mem_valid = (mem_state_reg == MEM_READ) || (mem_state_reg == MEM_WRITE);
  wire reg_mem_ready;
  wire reg_mem_rsp_valid;
  wire [DW-1:0] reg_mem_rsp_data;
  wire [DW-1:0] merged_word = code_step_reg[0] ? {mem_wdata_reg, reg_mem_rsp_data[31:0]} :
      {reg_mem_rsp_data[63:32], mem_wdata_reg};

  cpg_gen_codemem #(
      .L5_EN(L5_EN)
  ) u_codemem (
      .clk               (clk),
      .rst_n             (rst_n),
      .code_req_valid    (code_req_valid),
      .code_req_ready    (code_req_ready),
      .code_req_target   (code_req_target),
      .code_req_secondary(code_req_secondary),
      .code_req_word     (code_req_word),
      .code_rsp_valid    (code_rsp_valid),
      .code_rsp_data     (code_rsp_data),
      .reg_mem_valid     (reg_mem_valid),
      .reg_mem_ready     (reg_mem_ready),
      .reg_mem_write     (mem_state_reg == MEM_WRITE),
      .reg_mem_target    (code_target_reg),
      .reg_mem_secondary (code_select_reg),
      .reg_mem_word      (code_step_reg[8:1]),
      .reg_mem_wdata     (mem_word_reg),
      .reg_mem_rsp_valid (reg_mem_rsp_valid),
      .reg_mem_rsp_data  (reg_mem_rsp_data),
      .fill_mem_valid    (fill_mem_valid),
      .fill_mem_ready    (fill_mem_ready),
      .fill_mem_hold     (mem_write_reg && (mem_state_reg != MEM_IDLE)),
      .fill_mem_target   (fill_mem_target),
      .fill_mem_word     (fill_mem_word),
      .fill_mem_wdata    (fill_mem_wdata)
  );

  // local registers and the data window sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      code_target_reg  <= {TW{1'b0}};
      code_select_reg  <= 1'b0;
      code_step_reg    <= 9'd0;
      mem_state_reg    <= MEM_IDLE;
      mem_write_reg    <= 1'b0;
      mem_wdata_reg    <= {`CPG_REG_DATA_W{1'b0}};
      mem_word_reg     <= {DW{1'b0}};
      fill_prn_reg     <= 8'd0;
      fill_done_reg    <= 1'b0;
      fill_refused_reg <= 1'b0;
      reg_rsp_valid    <= 1'b0;
      reg_rsp_rdata    <= {`CPG_REG_DATA_W{1'b0}};
      reg_rsp_error    <= 1'b0;
    end else begin
      reg_rsp_valid <= tcfg_reg_done;
      reg_rsp_rdata <= tcfg_reg_rdata;
      reg_rsp_error <= tcfg_reg_error;

      if (fill_finish) begin
        fill_done_reg <= 1'b1;
      end

      if (local_valid) begin
        reg_rsp_valid <= 1'b1;
        reg_rsp_error <= 1'b0;
        reg_rsp_rdata <= {`CPG_REG_DATA_W{1'b0}};

        if (!in_local_region) begin
          reg_rsp_error <= 1'b1;
        end else begin
          case (local_offset)
            `CPG_GREG_CODE_TARGET: begin
              if (reg_req_write) begin
                code_target_reg <= reg_req_wdata[TW-1:0];
              end
              reg_rsp_rdata <= {{(`CPG_REG_DATA_W - TW) {1'b0}}, code_target_reg};
            end
            `CPG_GREG_CODE_SELECT: begin
              if (reg_req_write) begin
                code_select_reg <= reg_req_wdata[0];
              end
              reg_rsp_rdata <= {31'd0, code_select_reg};
            end
            `CPG_GREG_CODE_INDEX: begin
              if (reg_req_write) begin
                code_step_reg <= reg_req_wdata[13:5];
              end
              reg_rsp_rdata <= {18'd0, code_step_reg, 5'd0};
            end
            `CPG_GREG_CODE_DATA: begin
              if (window_ok) begin
                reg_rsp_valid <= 1'b0;
                mem_state_reg <= MEM_READ;
                mem_write_reg <= reg_req_write;
                mem_wdata_reg <= reg_req_wdata;
              end else begin
                reg_rsp_error <= 1'b1;
              end
            end
            `CPG_GREG_FILL_CMD: begin
              if (reg_req_write) begin
                fill_prn_reg     <= reg_req_wdata[7:0];
                fill_done_reg    <= 1'b0;
                fill_refused_reg <= !fill_accept;
              end
              reg_rsp_rdata <= {24'd0, fill_prn_reg};
            end
            `CPG_GREG_FILL_STATUS: begin
              reg_rsp_error <= reg_req_write;
              reg_rsp_rdata <= {29'd0, fill_refused_reg, fill_done_reg, fill_busy};
            end
            default: begin
              reg_rsp_error <= 1'b1;
            end
          endcase
        end
      end

      case (mem_state_reg)
        MEM_READ: begin
          if (reg_mem_ready) begin
            mem_state_reg <= MEM_WAIT;
          end
        end
        MEM_WAIT: begin
          if (reg_mem_rsp_valid) begin
            if (mem_write_reg) begin
              mem_word_reg  <= merged_word;
              mem_state_reg <= MEM_WRITE;
            end else begin
              mem_state_reg <= MEM_IDLE;
              code_step_reg <= next_step;
              reg_rsp_valid <= 1'b1;
              reg_rsp_error <= 1'b0;
              reg_rsp_rdata <= code_step_reg[0] ? reg_mem_rsp_data[63:32] : reg_mem_rsp_data[31:0];
            end
          end
        end
        MEM_WRITE: begin
          if (reg_mem_ready) begin
            mem_state_reg <= MEM_IDLE;
            code_step_reg <= next_step;
            reg_rsp_valid <= 1'b1;
            reg_rsp_error <= 1'b0;
            reg_rsp_rdata <= {`CPG_REG_DATA_W{1'b0}};
          end
        end
        default: ;
      endcase
    end
  end

endmodule
