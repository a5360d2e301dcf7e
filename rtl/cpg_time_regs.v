// Time registers
`include "cpg_defs.vh"
`include "cpg_time_defs.vh"

module cpg_time_regs (
    input clk,
    input rst_n,

    input                        reg_req_valid,
    input                        reg_req_write,
    input  [`CPG_REG_ADDR_W-1:0] reg_req_addr,
    input  [`CPG_REG_DATA_W-1:0] reg_req_wdata,
    output                       reg_rsp_valid,
    output [`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    output                       reg_rsp_error,

    // control
    output                    epoch_en,
    output                    pps_en,
    output [`CPG_COUNT_W-1:0] epoch_start,
    output [            31:0] epoch_period,
    output [            31:0] pps_width,

    // change command
    output                       cmd_valid,
    output                       cmd_is_set,
    output [   `CPG_COUNT_W-1:0] cmd_count,
    output [`CPG_TIME_SEC_W-1:0] cmd_sec,
    output [`CPG_TIME_SUB_W-1:0] cmd_sub,
    output [               31:0] cmd_rate,
    input                        change_busy,
    input                        change_refused,

    // status
    input time_break,
    input time_valid,

    // epochs
    input [`CPG_EPOCH_NUM_W-1:0] next_epoch_number,
    input [    `CPG_COUNT_W-1:0] next_epoch_count,

    // live time
    input [   `CPG_COUNT_W-1:0] live_count,
    input [`CPG_TIME_SEC_W-1:0] live_sec,
    input [`CPG_TIME_SUB_W-1:0] live_sub,
    input [`CPG_TIME_SUB_W-1:0] live_rate,

    // last pulse
    input                       pps_done,
    input                       pps_done_late,
    input [`CPG_TIME_SEC_W-1:0] pps_sec,
    input [   `CPG_COUNT_W-1:0] pps_count,
    input [`CPG_TIME_SUB_W-1:0] pps_residual,
    input [               31:0] pps_skipped,

    // events
    input  [                3:0] event_ready,
    input                        event_overflow,
    input  [   `CPG_COUNT_W-1:0] event_count,
    input  [`CPG_TIME_SEC_W-1:0] event_sec,
    input  [`CPG_TIME_SUB_W-1:0] event_sub,
    input                        event_valid,
    output                       event_pop,
    output                       event_overflow_clear
);

  localparam FW = `CPG_TIME_SUB_FRAC_W;
  localparam SW = `CPG_TIME_SUB_W;
  localparam [31:0] SECOND_SAMPLES = `CPG_NOMINAL_SPS;
  localparam [31:0] PERIOD_MIN = 32'd40920;
  localparam [31:0] WIDTH_RESET = 32'd4092000;

  reg                     epoch_en_reg;
  reg                     pps_en_reg;
  reg  [`CPG_COUNT_W-1:0] epoch_start_reg;
  reg  [            31:0] epoch_period_reg;
  reg  [            31:0] pps_width_reg;
  reg                     break_reg;
  reg                     refused_reg;
  reg                     pps_late_reg;

  reg  [`CPG_COUNT_W-1:0] change_count_reg;
  reg  [            31:0] change_sec_reg;
  reg  [            31:0] change_frac_reg;
  reg  [            31:0] change_samples_reg;
  reg  [            31:0] change_rate_reg;
  reg                     cmd_valid_reg;
  reg                     cmd_is_set_reg;

  // snapshots taken by the low-word reads
  reg  [            31:0] next_hi_reg;
  reg  [            31:0] count_hi_reg;
  reg  [            31:0] sec_snap_reg;
  reg  [            31:0] frac_snap_reg;
  reg  [            31:0] samples_snap_reg;
  reg  [            31:0] pps_count_hi_reg;

  reg                     rsp_valid_reg;
  reg  [            31:0] rsp_rdata_reg;
  reg                     rsp_error_reg;
  reg                     pop_reg;
  reg                     overflow_clear_reg;

  wire [             7:0] offset;
  wire                    read;
  wire                    write;
  reg  [            31:0] read_data;
  reg                     mapped;
  reg                     writable;
  reg                     bad_value;
  wire                    reject;
  wire [            31:0] status;

  // The bus decodes the region, and the rate word is read as its offset
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             7:0] unused_region = reg_req_addr[15:8];
  wire [            25:0] unused_rate = live_rate[SW-1:32];
  /* verilator lint_on UNUSEDSIGNAL */

  assign offset = reg_req_addr[`CPG_TIME_OFFSET_W-1:0];
  assign read = reg_req_valid & !reg_req_write;
  assign write = reg_req_valid & reg_req_write;

  assign status = {
    26'd0, pps_late_reg, event_overflow, refused_reg, change_busy, time_valid, break_reg
  };

  // decode
  always @(*) begin
    read_data = 32'd0;
    mapped    = 1'b1;
    writable  = 1'b0;
    bad_value = 1'b0;
    case (offset)
      `CPG_TIME_R_CTRL: begin
        read_data[`CPG_TIME_CTRL_EPOCH_EN] = epoch_en_reg;
        read_data[`CPG_TIME_CTRL_PPS_EN] = pps_en_reg;
        writable = 1'b1;
      end
      `CPG_TIME_R_STATUS: begin
        read_data = status;
        writable  = 1'b1;
      end
      `CPG_TIME_R_EPOCH_START_LO: begin
        read_data = epoch_start_reg[31:0];
        writable  = 1'b1;
        bad_value = reg_req_wdata[0];
      end
      `CPG_TIME_R_EPOCH_START_HI: begin
        read_data = epoch_start_reg[63:32];
        writable  = 1'b1;
      end
      `CPG_TIME_R_EPOCH_PERIOD: begin
        read_data = epoch_period_reg;
        writable  = 1'b1;
        bad_value = reg_req_wdata[0] | (reg_req_wdata < PERIOD_MIN);
      end
      `CPG_TIME_R_EPOCH_NUMBER: read_data = next_epoch_number;
      `CPG_TIME_R_EPOCH_NEXT_LO: read_data = next_epoch_count[31:0];
      `CPG_TIME_R_EPOCH_NEXT_HI: read_data = next_hi_reg;
      `CPG_TIME_R_COUNT_LO: read_data = live_count[31:0];
      `CPG_TIME_R_COUNT_HI: read_data = count_hi_reg;
      `CPG_TIME_R_SEC: read_data = sec_snap_reg;
      `CPG_TIME_R_FRAC: read_data = frac_snap_reg;
      `CPG_TIME_R_SAMPLES: read_data = samples_snap_reg;
      `CPG_TIME_R_RATE: read_data = live_rate[31:0];
      `CPG_TIME_R_CHANGE_COUNT_LO: begin
        read_data = change_count_reg[31:0];
        writable  = 1'b1;
      end
      `CPG_TIME_R_CHANGE_COUNT_HI: begin
        read_data = change_count_reg[63:32];
        writable  = 1'b1;
      end
      `CPG_TIME_R_CHANGE_SEC: begin
        read_data = change_sec_reg;
        writable  = 1'b1;
      end
      `CPG_TIME_R_CHANGE_FRAC: begin
        read_data = change_frac_reg;
        writable  = 1'b1;
      end
      `CPG_TIME_R_CHANGE_SAMPLES: begin
        read_data = change_samples_reg;
        writable  = 1'b1;
        bad_value = (reg_req_wdata >= SECOND_SAMPLES);
      end
      `CPG_TIME_R_CHANGE_RATE: begin
        read_data = change_rate_reg;
        writable  = 1'b1;
      end
      `CPG_TIME_R_CHANGE_CMD: begin
        writable = 1'b1;
        bad_value = (reg_req_wdata[1:0] != `CPG_TIME_CMD_SET) &
            (reg_req_wdata[1:0] != `CPG_TIME_CMD_STEER) | (reg_req_wdata[31:2] != 30'd0);
      end
      `CPG_TIME_R_PPS_WIDTH: begin
        read_data = pps_width_reg;
        writable  = 1'b1;
      end
      `CPG_TIME_R_PPS_SEC: read_data = pps_sec;
      `CPG_TIME_R_PPS_COUNT_LO: read_data = pps_count[31:0];
      `CPG_TIME_R_PPS_COUNT_HI: read_data = pps_count_hi_reg;
      `CPG_TIME_R_PPS_FRAC: read_data = pps_residual[FW-1:0];
      `CPG_TIME_R_PPS_SAMPLES: read_data = {{(32 - SW + FW) {1'b0}}, pps_residual[SW-1:FW]};
      `CPG_TIME_R_PPS_SKIPPED: read_data = pps_skipped;
      `CPG_TIME_R_PPS_FLAGS: read_data = {31'd0, pps_done_late};
      `CPG_TIME_R_EVENT_STATUS: read_data = {23'd0, event_overflow, 4'd0, event_ready};
      `CPG_TIME_R_EVENT_COUNT_LO: read_data = event_count[31:0];
      `CPG_TIME_R_EVENT_COUNT_HI: read_data = event_count[63:32];
      `CPG_TIME_R_EVENT_SEC: read_data = event_sec;
      `CPG_TIME_R_EVENT_FRAC: read_data = event_sub[FW-1:0];
      `CPG_TIME_R_EVENT_SAMPLES: read_data = {{(32 - SW + FW) {1'b0}}, event_sub[SW-1:FW]};
      `CPG_TIME_R_EVENT_FLAGS: read_data = {31'd0, event_valid};
      `CPG_TIME_R_EVENT_POP: writable = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // Changes cannot be written while one is being taken, so the command
  // fields stay put for the scheduler
  assign reject = !mapped | (write & (!writable | bad_value)) |
      (write & change_busy & (offset >= `CPG_TIME_R_CHANGE_COUNT_LO) &
       (offset <= `CPG_TIME_R_CHANGE_RATE));

  // access
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_en_reg       <= 1'b0;
      pps_en_reg         <= 1'b0;
      epoch_start_reg    <= {`CPG_COUNT_W{1'b0}};
      epoch_period_reg   <= PERIOD_MIN;
      pps_width_reg      <= WIDTH_RESET;
      change_count_reg   <= {`CPG_COUNT_W{1'b0}};
      change_sec_reg     <= 32'd0;
      change_frac_reg    <= 32'd0;
      change_samples_reg <= 32'd0;
      change_rate_reg    <= 32'd0;
      cmd_valid_reg      <= 1'b0;
      cmd_is_set_reg     <= 1'b0;
      next_hi_reg        <= 32'd0;
      count_hi_reg       <= 32'd0;
      sec_snap_reg       <= 32'd0;
      frac_snap_reg      <= 32'd0;
      samples_snap_reg   <= 32'd0;
      pps_count_hi_reg   <= 32'd0;
      rsp_valid_reg      <= 1'b0;
      rsp_rdata_reg      <= 32'd0;
      rsp_error_reg      <= 1'b0;
      pop_reg            <= 1'b0;
      overflow_clear_reg <= 1'b0;
    end else begin
      rsp_valid_reg      <= reg_req_valid;
      cmd_valid_reg      <= 1'b0;
      pop_reg            <= 1'b0;
      overflow_clear_reg <= 1'b0;
      if (reg_req_valid) begin
        rsp_error_reg <= reject;
        rsp_rdata_reg <= (reg_req_write | !mapped) ? 32'd0 : read_data;
      end

      if (write & !reject) begin
        case (offset)
          `CPG_TIME_R_CTRL: begin
            epoch_en_reg <= reg_req_wdata[`CPG_TIME_CTRL_EPOCH_EN];
            pps_en_reg   <= reg_req_wdata[`CPG_TIME_CTRL_PPS_EN];
          end
          `CPG_TIME_R_STATUS: overflow_clear_reg <= reg_req_wdata[`CPG_TIME_ST_EVENT_OVERFLOW];
          `CPG_TIME_R_EPOCH_START_LO: epoch_start_reg[31:0] <= reg_req_wdata;
          `CPG_TIME_R_EPOCH_START_HI: epoch_start_reg[63:32] <= reg_req_wdata;
          `CPG_TIME_R_EPOCH_PERIOD: epoch_period_reg <= reg_req_wdata;
          `CPG_TIME_R_CHANGE_COUNT_LO: change_count_reg[31:0] <= reg_req_wdata;
          `CPG_TIME_R_CHANGE_COUNT_HI: change_count_reg[63:32] <= reg_req_wdata;
          `CPG_TIME_R_CHANGE_SEC: change_sec_reg <= reg_req_wdata;
          `CPG_TIME_R_CHANGE_FRAC: change_frac_reg <= reg_req_wdata;
          `CPG_TIME_R_CHANGE_SAMPLES: change_samples_reg <= reg_req_wdata;
          `CPG_TIME_R_CHANGE_RATE: change_rate_reg <= reg_req_wdata;
          `CPG_TIME_R_CHANGE_CMD: begin
            cmd_valid_reg  <= 1'b1;
            cmd_is_set_reg <= (reg_req_wdata[1:0] == `CPG_TIME_CMD_SET);
          end
          `CPG_TIME_R_PPS_WIDTH: pps_width_reg <= reg_req_wdata;
          `CPG_TIME_R_EVENT_POP: pop_reg <= 1'b1;
          default: ;
        endcase
      end

      if (read & (offset == `CPG_TIME_R_EPOCH_NEXT_LO)) begin
        next_hi_reg <= next_epoch_count[63:32];
      end
      if (read & (offset == `CPG_TIME_R_COUNT_LO)) begin
        count_hi_reg     <= live_count[63:32];
        sec_snap_reg     <= live_sec;
        frac_snap_reg    <= live_sub[FW-1:0];
        samples_snap_reg <= {{(32 - SW + FW) {1'b0}}, live_sub[SW-1:FW]};
      end
      if (read & (offset == `CPG_TIME_R_PPS_COUNT_LO)) begin
        pps_count_hi_reg <= pps_count[63:32];
      end
    end
  end

  // sticky status
  always @(posedge clk) begin
    if (!rst_n) begin
      break_reg    <= 1'b0;
      refused_reg  <= 1'b0;
      pps_late_reg <= 1'b0;
    end else begin
      if (time_break) begin
        break_reg <= 1'b1;
      end else if (write & (offset == `CPG_TIME_R_STATUS) & reg_req_wdata[`CPG_TIME_ST_BREAK]) begin
        break_reg <= 1'b0;
      end
      if (change_refused) begin
        refused_reg <= 1'b1;
      end else if (write & (offset == `CPG_TIME_R_STATUS) & reg_req_wdata[`CPG_TIME_ST_REFUSED]) begin
        refused_reg <= 1'b0;
      end
      if (pps_done & pps_done_late) begin
        pps_late_reg <= 1'b1;
      end else if (write & (offset == `CPG_TIME_R_STATUS) & reg_req_wdata[`CPG_TIME_ST_PPS_LATE]) begin
        pps_late_reg <= 1'b0;
      end
    end
  end

  assign reg_rsp_valid        = rsp_valid_reg;
  assign reg_rsp_rdata        = rsp_rdata_reg;
  assign reg_rsp_error        = rsp_error_reg;
  assign epoch_en             = epoch_en_reg;
  assign pps_en               = pps_en_reg;
  assign epoch_start          = epoch_start_reg;
  assign epoch_period         = epoch_period_reg;
  assign pps_width            = pps_width_reg;
  assign cmd_valid            = cmd_valid_reg;
  assign cmd_is_set           = cmd_is_set_reg;
  assign cmd_count            = change_count_reg;
  assign cmd_sec              = change_sec_reg;
  assign cmd_sub              = {change_samples_reg[SW-FW-1:0], change_frac_reg};
  assign cmd_rate             = change_rate_reg;
  assign event_pop            = pop_reg;
  assign event_overflow_clear = overflow_clear_reg;

endmodule
