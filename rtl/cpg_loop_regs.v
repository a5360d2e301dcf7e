// Loop registers: global settings and counters at 0x0400, per-channel settings
// and status at 0x6000. Coefficients sit in a RAM whose read port the
// integration stage has first call on, so a register read of a coefficient
// waits for a free cycle.
`include "cpg_defs.vh"
`include "cpg_loop_defs.vh"

module cpg_loop_regs #(
    parameter NUM_CH = 24
) (
    input clk,
    input rst_n,

    // register port
    input                        reg_req_valid,
    input                        reg_req_write,
    input  [`CPG_REG_ADDR_W-1:0] reg_req_addr,
    input  [`CPG_REG_DATA_W-1:0] reg_req_wdata,
    output                       reg_rsp_valid,
    output [`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    output                       reg_rsp_error,

    // global settings
    output [ 3:0] cn0_avg,
    output [ 3:0] amp_avg,
    output [ 3:0] lock_avg,
    output [ 7:0] pl_ratio,
    output [ 7:0] lock_in,
    output [ 7:0] lock_out,
    output [23:0] fl_thresh,
    output [15:0] cl_thresh,
    output [ 7:0] bs_thresh,
    output [ 7:0] mm_window,
    output [ 7:0] mm_thresh,

    // per-channel settings
    output [`CPG_LOOP_LEN_W*NUM_CH-1:0] int_len,
    output [`CPG_LOOP_LEN_W*NUM_CH-1:0] sym_len,
    output [                NUM_CH-1:0] assist_en,
    output [             32*NUM_CH-1:0] assist_start,
    output                              assist_restart_valid,
    output                              clear_underrun_valid,
    output                              clear_mismatch_valid,
    output [             `CPG_CH_W-1:0] write_channel,

    // coefficient reads by the integration stage
    input                       cfg_read_valid,
    input  [$clog2(NUM_CH)+3:0] cfg_read_addr,
    output [              31:0] cfg_read_data,

    // status read-back
    input [            NUM_CH-1:0] active,
    input [`CPG_MODE_W*NUM_CH-1:0] mode,
    input [ `CPG_RUN_W*NUM_CH-1:0] run,
    input [            NUM_CH-1:0] bit_sync,
    input [          5*NUM_CH-1:0] bit_edge,
    input [            NUM_CH-1:0] underrun_sticky,
    input [            NUM_CH-1:0] mismatch_sticky,
    input                          start_valid,
    input [         `CPG_CH_W-1:0] start_channel,
    input                          lstat_valid,
    input [         `CPG_CH_W-1:0] lstat_channel,
    input [      `CPG_LSTAT_W-1:0] lstat_data,

    // aiding words of one channel, taken two cycles after the channel is set
    output [`CPG_CH_W-1:0] aiding_channel,
    input  [          8:0] aiding_status,

    // record counts
    input [31:0] records_count,
    input [31:0] records_lost,

    // counter events
    input [`CPG_LOOP_NUM_COUNTERS-1:0] count_events
);

  localparam CW = `CPG_CH_W;
  localparam LW = `CPG_LOOP_LEN_W;
  localparam NCNT = `CPG_LOOP_NUM_COUNTERS;
  localparam IDX_W = $clog2(NUM_CH);
  localparam [31:0] LAST_CH_WORD = NUM_CH - 1;
  localparam [IDX_W-1:0] LAST_INDEX = LAST_CH_WORD[IDX_W-1:0];
  localparam SPAN = 1 << IDX_W;

  localparam [2:0] RSP_IDLE = 3'd0;
  localparam [2:0] RSP_READY = 3'd1;
  localparam [2:0] RSP_CFG = 3'd2;
  localparam [2:0] RSP_LSTAT = 3'd3;
  localparam [2:0] RSP_AIDING = 3'd4;
  localparam [2:0] RSP_AIDING_DATA = 3'd5;

  // Decode
  wire channel_region = (reg_req_addr[15:12] == 4'h6);
  wire [CW-1:0] channel = reg_req_addr[11:6];
  wire [3:0] word = reg_req_addr[5:2];
  wire [7:0] offset = reg_req_addr[7:0];
  wire channel_ok = (channel < NUM_CH);
  wire [IDX_W-1:0] index = channel[IDX_W-1:0];
  wire          cfg_word = (word == `CPG_LOOP_CH_CN0_OFFSET) ||
      (word >= `CPG_LOOP_CH_K_PP && word <= `CPG_LOOP_CH_SHIFT_FD);

  // Global registers
  reg [3:0] cn0_avg_reg;
  reg [3:0] amp_avg_reg;
  reg [3:0] lock_avg_reg;
  reg [7:0] pl_ratio_reg;
  reg [7:0] lock_in_reg;
  reg [7:0] lock_out_reg;
  reg [23:0] fl_thresh_reg;
  reg [15:0] cl_thresh_reg;
  reg [7:0] bs_thresh_reg;
  reg [7:0] mm_window_reg;
  reg [7:0] mm_thresh_reg;
  reg [31:0] counter_reg[0:NCNT-1];

  // Per-channel settings in flops
  reg [LW-1:0] int_len_reg[0:NUM_CH-1];
  reg [LW-1:0] sym_len_reg[0:NUM_CH-1];
  reg [NUM_CH-1:0] assist_en_reg;
  reg [31:0] assist_start_reg[0:NUM_CH-1];

  // Response
  reg [2:0] rsp_state_reg;
  reg [CW-1:0] aiding_channel_reg;
  reg rsp_valid_reg;
  reg [31:0] rsp_data_reg;
  reg rsp_error_reg;
  reg [IDX_W+3:0] pending_addr_reg;

  // Read data of flop registers
  reg [31:0] global_read;
  reg global_mapped;
  reg global_read_only;
  reg [31:0] channel_read;

  always @(*) begin
    global_read      = 32'd0;
    global_mapped    = 1'b1;
    global_read_only = 1'b0;
    case (offset)
      `CPG_LOOP_REG_AVG_CTRL:  global_read = {20'd0, lock_avg_reg, amp_avg_reg, cn0_avg_reg};
      `CPG_LOOP_REG_LOCK_CTRL: global_read = {8'd0, lock_out_reg, lock_in_reg, pl_ratio_reg};
      `CPG_LOOP_REG_FL_THRESH: global_read = {8'd0, fl_thresh_reg};
      `CPG_LOOP_REG_CL_THRESH: global_read = {16'd0, cl_thresh_reg};
      `CPG_LOOP_REG_BS_THRESH: global_read = {24'd0, bs_thresh_reg};
      `CPG_LOOP_REG_MM_CTRL:   global_read = {16'd0, mm_thresh_reg, mm_window_reg};
      `CPG_LOOP_REG_DUMPS: begin
        global_read      = counter_reg[`CPG_LOOP_CNT_DUMPS];
        global_read_only = 1'b1;
      end
      `CPG_LOOP_REG_INVALID: begin
        global_read      = counter_reg[`CPG_LOOP_CNT_INVALID];
        global_read_only = 1'b1;
      end
      `CPG_LOOP_REG_STALE: begin
        global_read      = counter_reg[`CPG_LOOP_CNT_STALE];
        global_read_only = 1'b1;
      end
      `CPG_LOOP_REG_PARTIAL: begin
        global_read      = counter_reg[`CPG_LOOP_CNT_PARTIAL];
        global_read_only = 1'b1;
      end
      `CPG_LOOP_REG_INTEGRATIONS: begin
        global_read      = counter_reg[`CPG_LOOP_CNT_INTEGRATIONS];
        global_read_only = 1'b1;
      end
      `CPG_LOOP_REG_DISCARDED: begin
        global_read      = counter_reg[`CPG_LOOP_CNT_DISCARDED];
        global_read_only = 1'b1;
      end
      `CPG_LOOP_REG_UNDERRUNS: begin
        global_read      = counter_reg[`CPG_LOOP_CNT_UNDERRUNS];
        global_read_only = 1'b1;
      end
      `CPG_LOOP_REG_MISMATCHES: begin
        global_read      = counter_reg[`CPG_LOOP_CNT_MISMATCHES];
        global_read_only = 1'b1;
      end
      `CPG_LOOP_REG_FETCH_ERRORS: begin
        global_read      = counter_reg[`CPG_LOOP_CNT_FETCH_ERRORS];
        global_read_only = 1'b1;
      end
      `CPG_LOOP_REG_RECORDS: begin
        global_read      = records_count;
        global_read_only = 1'b1;
      end
      `CPG_LOOP_REG_RECORDS_LOST: begin
        global_read      = records_lost;
        global_read_only = 1'b1;
      end
      default:                 global_mapped = 1'b0;
    endcase
  end

  // Status fields padded with zeros to every index, so that no read by index
  // passes their end
  wire [`CPG_MODE_W*SPAN-1:0] mode_by_index = {{(`CPG_MODE_W * (SPAN - NUM_CH)) {1'b0}}, mode};
  wire [`CPG_RUN_W*SPAN-1:0] run_by_index = {{(`CPG_RUN_W * (SPAN - NUM_CH)) {1'b0}}, run};
  wire [5*SPAN-1:0] bit_edge_by_index = {{(5 * (SPAN - NUM_CH)) {1'b0}}, bit_edge};

  always @(*) begin
    channel_read = 32'd0;
    case (word)
      `CPG_LOOP_CH_CTRL: begin
        channel_read[`CPG_LOOP_CTRL_INT_LEN] =
            (index <= LAST_INDEX) ? int_len_reg[index] : {LW{1'b0}};
        channel_read[`CPG_LOOP_CTRL_SYM_LEN] =
            (index <= LAST_INDEX) ? sym_len_reg[index] : {LW{1'b0}};
        channel_read[`CPG_LOOP_CTRL_ASSIST_EN] =
            (index <= LAST_INDEX) ? assist_en_reg[index] : 1'b0;
      end
      `CPG_LOOP_CH_ASSIST_START:
      channel_read = (index <= LAST_INDEX) ? assist_start_reg[index] : 32'd0;
      default: begin
        channel_read[0] = (index <= LAST_INDEX) ? active[index] : 1'b0;
        channel_read[2:1] = mode_by_index[index*`CPG_MODE_W+:`CPG_MODE_W];
        channel_read[15:8] = run_by_index[index*`CPG_RUN_W+:`CPG_RUN_W];
        channel_read[16] = (index <= LAST_INDEX) ? bit_sync[index] : 1'b0;
        channel_read[21:17] = bit_edge_by_index[index*5+:5];
        channel_read[`CPG_LOOP_STATUS_UNDERRUN] =
            (index <= LAST_INDEX) ? underrun_sticky[index] : 1'b0;
        channel_read[`CPG_LOOP_STATUS_MISMATCH] =
            (index <= LAST_INDEX) ? mismatch_sticky[index] : 1'b0;
      end
    endcase
  end

  // Request classes
  wire mapped_channel = channel_region && channel_ok && (word != 4'd3);
  wire is_cfg = channel_region && channel_ok && cfg_word;
  wire is_lstat = channel_region && channel_ok && (word == `CPG_LOOP_CH_LSTAT);
  wire is_aiding = channel_region && channel_ok && (word == `CPG_LOOP_CH_AIDING);
  wire request_error = channel_region ?
      (!mapped_channel || (reg_req_write && (is_lstat || is_aiding))) :
      (!global_mapped || (reg_req_write && global_read_only));

  // Coefficient RAM, one 32-bit word per register, sixteen words per channel
  wire cfg_write = reg_req_valid && reg_req_write && is_cfg;
  wire cfg_reg_read = (rsp_state_reg == RSP_CFG) && !cfg_read_valid;
  reg [31:0] cfg_write_data;
  wire [31:0] cfg_ram_data;
  reg cfg_read_done_reg;

  always @(*) begin
    case (word)
      `CPG_LOOP_CH_CN0_OFFSET: cfg_write_data = {16'd0, reg_req_wdata[15:0]};
      `CPG_LOOP_CH_SHIFT_P: cfg_write_data = reg_req_wdata & 32'h003f3f3f;
      `CPG_LOOP_CH_SHIFT_FD: cfg_write_data = reg_req_wdata & 32'h3f3f3f3f;
      default: cfg_write_data = reg_req_wdata;
    endcase
  end

  cpg_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (NUM_CH * 16),
      .ADDR_W(IDX_W + 4)
  ) u_cfg (
      .clk    (clk),
      .wr_en  (cfg_write),
      .wr_addr({index, word}),
      .wr_data(cfg_write_data),
      .rd_en  (cfg_read_valid || cfg_reg_read),
      .rd_addr(cfg_read_valid ? cfg_read_addr : pending_addr_reg),
      .rd_data(cfg_ram_data)
  );

  assign cfg_read_data = cfg_ram_data;

  // Last status word of each channel
  reg  [NUM_CH-1:0] lstat_seen_reg;
  reg               lstat_seen_read_reg;
  wire [      31:0] lstat_ram_data;

  cpg_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (NUM_CH),
      .ADDR_W(IDX_W)
  ) u_lstat (
      .clk    (clk),
      .wr_en  (lstat_valid),
      .wr_addr(lstat_channel[IDX_W-1:0]),
      .wr_data(lstat_data),
      .rd_en  (reg_req_valid && is_lstat),
      .rd_addr(index),
      .rd_data(lstat_ram_data)
  );

  // Register access
  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      cn0_avg_reg        <= 4'd5;
      amp_avg_reg        <= 4'd5;
      lock_avg_reg       <= 4'd3;
      pl_ratio_reg       <= 8'd24;
      lock_in_reg        <= 8'd8;
      lock_out_reg       <= 8'd16;
      fl_thresh_reg      <= 24'd838861;
      cl_thresh_reg      <= 16'd6400;
      bs_thresh_reg      <= 8'd16;
      mm_window_reg      <= 8'd128;
      mm_thresh_reg      <= 8'd44;
      assist_en_reg      <= {NUM_CH{1'b0}};
      lstat_seen_reg     <= {NUM_CH{1'b0}};
      rsp_state_reg      <= RSP_IDLE;
      rsp_valid_reg      <= 1'b0;
      rsp_error_reg      <= 1'b0;
      cfg_read_done_reg  <= 1'b0;
      aiding_channel_reg <= {CW{1'b0}};
      for (c = 0; c < NUM_CH; c = c + 1) begin
        int_len_reg[c]      <= 5'd1;
        sym_len_reg[c]      <= 5'd20;
        assist_start_reg[c] <= 32'd0;
      end
      for (c = 0; c < NCNT; c = c + 1) begin
        counter_reg[c] <= 32'd0;
      end
    end else begin
      rsp_valid_reg     <= 1'b0;
      cfg_read_done_reg <= cfg_reg_read;

      // Counters
      for (c = 0; c < NCNT; c = c + 1) begin
        if (count_events[c]) begin
          counter_reg[c] <= counter_reg[c] + 32'd1;
        end
      end

      // Status words of the run
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (lstat_valid && lstat_channel == c[CW-1:0]) begin
          lstat_seen_reg[c] <= 1'b1;
        end
        if (start_valid && start_channel == c[CW-1:0]) begin
          lstat_seen_reg[c] <= 1'b0;
        end
      end

      case (rsp_state_reg)
        RSP_IDLE: begin
          if (reg_req_valid) begin
            rsp_error_reg    <= request_error;
            pending_addr_reg <= {index, word};
            if (request_error || reg_req_write) begin
              rsp_state_reg <= RSP_READY;
              rsp_data_reg  <= 32'd0;
            end else if (is_cfg) begin
              rsp_state_reg <= RSP_CFG;
            end else if (is_aiding) begin
              rsp_state_reg      <= RSP_AIDING;
              aiding_channel_reg <= channel;
            end else if (is_lstat) begin
              rsp_state_reg       <= RSP_LSTAT;
              lstat_seen_read_reg <= (index <= LAST_INDEX) ? lstat_seen_reg[index] : 1'b0;
            end else begin
              rsp_state_reg <= RSP_READY;
              rsp_data_reg  <= channel_region ? channel_read : global_read;
            end

            // Writes
            if (reg_req_write && !request_error) begin
              if (!channel_region) begin
                case (offset)
                  `CPG_LOOP_REG_AVG_CTRL: begin
                    cn0_avg_reg  <= reg_req_wdata[3:0];
                    amp_avg_reg  <= reg_req_wdata[7:4];
                    lock_avg_reg <= reg_req_wdata[11:8];
                  end
                  `CPG_LOOP_REG_LOCK_CTRL: begin
                    pl_ratio_reg <= reg_req_wdata[7:0];
                    lock_in_reg  <= reg_req_wdata[15:8];
                    lock_out_reg <= reg_req_wdata[23:16];
                  end
                  `CPG_LOOP_REG_FL_THRESH: fl_thresh_reg <= reg_req_wdata[23:0];
                  `CPG_LOOP_REG_CL_THRESH: cl_thresh_reg <= reg_req_wdata[15:0];
                  `CPG_LOOP_REG_BS_THRESH: bs_thresh_reg <= reg_req_wdata[7:0];
                  `CPG_LOOP_REG_MM_CTRL: begin
                    mm_window_reg <= reg_req_wdata[7:0];
                    mm_thresh_reg <= reg_req_wdata[15:8];
                  end
                  default: begin
                  end
                endcase
              end else if (word == `CPG_LOOP_CH_CTRL) begin
                int_len_reg[index]   <= reg_req_wdata[`CPG_LOOP_CTRL_INT_LEN];
                sym_len_reg[index]   <= reg_req_wdata[`CPG_LOOP_CTRL_SYM_LEN];
                assist_en_reg[index] <= reg_req_wdata[`CPG_LOOP_CTRL_ASSIST_EN];
              end else if (word == `CPG_LOOP_CH_ASSIST_START) begin
                assist_start_reg[index] <= reg_req_wdata;
              end
            end
          end
        end
        RSP_READY: begin
          rsp_valid_reg <= 1'b1;
          rsp_state_reg <= RSP_IDLE;
        end
        RSP_CFG: begin
          if (cfg_read_done_reg) begin
            rsp_valid_reg <= 1'b1;
            rsp_data_reg  <= cfg_ram_data;
            rsp_state_reg <= RSP_IDLE;
          end
        end
        RSP_AIDING: begin
          rsp_state_reg <= RSP_AIDING_DATA;
        end
        RSP_AIDING_DATA: begin
          rsp_valid_reg <= 1'b1;
          rsp_data_reg  <= {23'd0, aiding_status};
          rsp_state_reg <= RSP_IDLE;
        end
        default: begin
          rsp_valid_reg <= 1'b1;
          rsp_data_reg  <= lstat_seen_read_reg ? lstat_ram_data : 32'd0;
          rsp_state_reg <= RSP_IDLE;
        end
      endcase
    end
  end

  // Events of a write
  wire channel_write = reg_req_valid && reg_req_write && channel_region && channel_ok &&
      (rsp_state_reg == RSP_IDLE);

  assign assist_restart_valid = channel_write && (word == `CPG_LOOP_CH_CTRL) &&
      reg_req_wdata[`CPG_LOOP_CTRL_ASSIST_EN] &&
      !((index <= LAST_INDEX) ? assist_en_reg[index] : 1'b0);
  assign clear_underrun_valid = channel_write && (word == `CPG_LOOP_CH_STATUS) &&
      reg_req_wdata[`CPG_LOOP_STATUS_UNDERRUN];
  assign clear_mismatch_valid = channel_write && (word == `CPG_LOOP_CH_STATUS) &&
      reg_req_wdata[`CPG_LOOP_STATUS_MISMATCH];
  assign write_channel = channel;
  assign aiding_channel = aiding_channel_reg;

  // Outputs
  assign reg_rsp_valid = rsp_valid_reg;
  assign reg_rsp_rdata = rsp_data_reg;
  assign reg_rsp_error = rsp_error_reg;

  assign cn0_avg = cn0_avg_reg;
  assign amp_avg = amp_avg_reg;
  assign lock_avg = lock_avg_reg;
  assign pl_ratio = pl_ratio_reg;
  assign lock_in = lock_in_reg;
  assign lock_out = lock_out_reg;
  assign fl_thresh = fl_thresh_reg;
  assign cl_thresh = cl_thresh_reg;
  assign bs_thresh = bs_thresh_reg;
  assign mm_window = mm_window_reg;
  assign mm_thresh = mm_thresh_reg;

  genvar g;
  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_settings
      assign int_len[g*LW+:LW]      = int_len_reg[g];
      assign sym_len[g*LW+:LW]      = sym_len_reg[g];
      assign assist_start[g*32+:32] = assist_start_reg[g];
    end
  endgenerate

  assign assist_en = assist_en_reg;

endmodule
