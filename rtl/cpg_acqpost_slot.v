// Cells of one search slot: dechirp and DFT, non-coherent sums, final scan.
//
// Each partial sum of the matched filter is taken through 64 groups of one
// rate and one bin. A group reads the 128 coherent words (four cells each) in
// hypothesis order, adds the partial sums rotated by the group's twiddle and
// writes them back, one word every two cycles so that the single-port RAM
// alternates reads and writes. At the last partial sum of a block the rotated
// cells are not written back: their power goes to the non-coherent word of
// the hypothesis shifted by the group's code drift, lined up from two
// consecutive coherent words. After the last block one scan forms the noise
// floor and the peak list and feeds the map beats.
`include "cpg_defs.vh"
`include "cpg_acq_defs.vh"

module cpg_acqpost_slot (
    input clk,
    input rst_n,

    // search
    input                            start,
    input [       `CPG_APARAM_W-1:0] param,
    input                            stop,
    input [`CPG_SEARCH_STATUS_W-1:0] stop_status,

    // partial sums of this slot
    input                    ps_valid,
    input  [`CPG_AHYP_W-1:0] ps_hyp,
    input  [           31:0] ps_data,
    output                   ps_free,

    // result to the writer
    output                            rec_valid,
    output [`CPG_SEARCH_STATUS_W-1:0] rec_status,
    output [                    31:0] rec_floor,
    output [                   255:0] rec_power,
    output [                   119:0] rec_index,
    input                             rec_done,

    // map beats
    output         map_want,
    input          map_grant,
    input          map_refuse,
    output         map_beat_valid,
    input          map_beat_ready,
    output [127:0] map_beat_data,

    output                            free,
    output [`CPG_SEARCH_STATUS_W-1:0] free_status,
    output [                    31:0] sat_count,
    output                            sat_first
);

  localparam SW = `CPG_SEARCH_STATUS_W;

  localparam [3:0] P_IDLE = 4'd0;
  localparam [3:0] P_MATH = 4'd1;
  localparam [3:0] P_WAIT = 4'd2;
  localparam [3:0] P_SETUP = 4'd3;
  localparam [3:0] P_TABLE = 4'd4;
  localparam [3:0] P_ISSUE = 4'd5;
  localparam [3:0] P_DRAIN = 4'd6;
  localparam [3:0] P_NEXT = 4'd7;
  localparam [3:0] P_MAP = 4'd8;
  localparam [3:0] P_SCAN = 4'd9;
  localparam [3:0] P_RECORD = 4'd10;
  localparam [3:0] P_STOP = 4'd11;
  localparam [3:0] P_FREE = 4'd12;
  localparam [3:0] P_GAP = 4'd13;

  reg [3:0] state_reg;
  reg [SW-1:0] status_reg;

  // ---------------------------------------------------------------------------
  // parameters
  // ---------------------------------------------------------------------------
  reg [31:0] bin_reg;
  reg [31:0] rate_step_reg;
  reg [31:0] kaid_reg;
  reg [2:0] coh_log2_reg;
  reg [5:0] noncoh_reg;
  reg band_reg;
  reg map_reg;

  wire [31:0] ms_samples = band_reg ? `CPG_AL5_MS_SAMPLES : `CPG_AL1_MS_SAMPLES;
  wire [31:0] ms_squared = band_reg ? 32'd1674446400 : 32'd418611600;

  // ---------------------------------------------------------------------------
  // start products: u = B Q, rho = (RS Q^2) >>> 24, Df and Dr
  // ---------------------------------------------------------------------------
  reg [1:0] math_step_reg;
  reg math_start_reg;
  reg math_last_reg;
  reg [63:0] mul_a;
  reg [31:0] mul_b;
  wire mul_done;
  wire [95:0] mul_product;
  reg [47:0] u_reg;
  reg [47:0] rho_reg;
  reg [31:0] df_reg;
  reg [31:0] dr_reg;

  // u and rho are 2^-48 cycle and K_aid 2^-38 chip per cycle, so a shift of 53
  // gives the drift in 2^-32 hypothesis (half chip)
  localparam DRIFT_SHIFT = 53;

  always @(*) begin
    case (math_step_reg)
      2'd0: begin
        mul_a = {32'd0, bin_reg};
        mul_b = ms_samples;
      end
      2'd1: begin
        mul_a = {{32{rate_step_reg[31]}}, rate_step_reg};
        mul_b = ms_squared;
      end
      2'd2: begin
        mul_a = {16'd0, u_reg};
        mul_b = kaid_reg;
      end
      default: begin
        mul_a = {{16{rho_reg[47]}}, rho_reg};
        mul_b = kaid_reg;
      end
    endcase
  end

  cpg_acqmf_mul #(
      .A_W(64),
      .B_W(32)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (math_start_reg),
      .a      (mul_a),
      .b      (mul_b),
      .done   (mul_done),
      .product(mul_product)
  );

  // ---------------------------------------------------------------------------
  // partial-sum buffer, two banks of 128 words of four sums
  // ---------------------------------------------------------------------------
  reg [31:0] ps_hold_reg[0:2];
  reg ps_we_reg;
  reg [7:0] ps_wa_reg;
  reg [127:0] ps_wd_reg;
  reg ps_wbank_reg;
  reg [1:0] ps_full_reg;
  reg ps_rbank_reg;
  reg ps_free_reg;
  wire ps_re;
  wire [7:0] ps_ra;
  wire [127:0] ps_rd;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      ps_we_reg    <= 1'b0;
      ps_wbank_reg <= 1'b0;
    end else begin
      ps_we_reg <= 1'b0;
      if (ps_valid) begin
        if (ps_hyp[1:0] == 2'd3) begin
          ps_we_reg <= 1'b1;
          ps_wa_reg <= {ps_wbank_reg, ps_hyp[8:2]};
          ps_wd_reg <= {ps_data, ps_hold_reg[2], ps_hold_reg[1], ps_hold_reg[0]};
          if (ps_hyp[8:2] == 7'd127) begin
            ps_wbank_reg <= ~ps_wbank_reg;
          end
        end else begin
          ps_hold_reg[ps_hyp[1:0]] <= ps_data;
        end
      end
    end
  end

  wire ps_bank_filled = ps_we_reg && (ps_wa_reg[6:0] == 7'd127);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      ps_full_reg <= 2'd0;
    end else begin
      ps_full_reg <= ps_full_reg + {1'b0, ps_bank_filled} - {1'b0, ps_free_reg};
    end
  end

  cpg_ram_1r1w #(
      .WIDTH (128),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_partial (
      .clk    (clk),
      .wr_en  (ps_we_reg),
      .wr_addr(ps_wa_reg),
      .wr_data(ps_wd_reg),
      .rd_en  (ps_re),
      .rd_addr(ps_ra),
      .rd_data(ps_rd)
  );

  // ---------------------------------------------------------------------------
  // position in the search
  // ---------------------------------------------------------------------------
  reg [12:0] g_reg;
  reg [12:0] total_reg;
  reg [6:0] k_reg;
  reg [5:0] b_reg;
  reg [47:0] bin_phase_reg;
  reg [47:0] chirp_phase_reg;
  reg [47:0] chirp_step_reg;
  reg [63:0] drift_x_reg;
  reg [63:0] drift_y_reg;
  reg [63:0] drift_z_reg;

  // The drain step only loads sums that were formed while the groups ran,
  // in two registered halves, because a 64-bit add does not fit in one cycle.
  // Every operand is settled a group or more before the drain.
  wire [47:0] bin_phase_sum;
  wire [47:0] chirp_phase_sum;
  wire [47:0] chirp_step_sum;
  wire [63:0] drift_x_sum;
  wire [63:0] drift_y_sum;
  wire [63:0] drift_z_sum;

  wire [6:0] last_k = (7'd1 << coh_log2_reg) - 1'b1;
  wire block_end = (k_reg == last_k);
  wire first_ps = (k_reg == 7'd0);
  wire first_block = (b_reg == 6'd0);

  // group: rate r, bin d
  reg [1:0] rate_reg;
  reg [3:0] bin_index_reg;
  reg [47:0] phase_reg;
  reg [47:0] phase_row_reg;
  reg [63:0] delta_reg;
  reg [63:0] delta_row_reg;

  // next group values, formed during the issue like the drain sums
  wire [47:0] phase_bin_sum;
  wire [47:0] phase_row_sum;
  wire [63:0] delta_bin_sum;
  wire [63:0] delta_row_sum;

  // Start values of a pass, -(x << 3) - (y << 1) as ~(x << 3) + ~(y << 1) + 2.
  // The pass waits in P_WAIT until they are formed from the settled terms.
  wire [47:0] phase_start;
  wire [63:0] delta_start;
  reg [1:0] wait_count_reg;
  wire start_ready = (wait_count_reg == 2'd2);

  // group constants for the words it issues
  reg [15:0] tw_cos_reg;
  reg [15:0] tw_sin_reg;
  reg [31:0] v_start_reg;
  reg [1:0] offset_reg;
  wire [15:0] table_cos;
  wire [15:0] table_sin;
  wire [47:0] phase_rounded = phase_reg + 48'h20_0000_0000;

  cpg_acqpost_twiddle u_twiddle (
      .clk      (clk),
      .index    (phase_rounded[47:38]),
      .cos_value(table_cos),
      .sin_value(table_sin)
  );

  // drift of the group in hypotheses, and where its virtual words start
  wire [63:0] delta_rounded = delta_reg + 64'h8000_0000;
  wire [31:0] delta_hyp = delta_rounded[63:32];
  wire [31:0] lead = -delta_hyp;

  // issue counter
  reg [7:0] count_reg;
  reg phase_bit_reg;
  wire [7:0] words_in_group = block_end ? 8'd129 : 8'd128;
  wire [31:0] virtual_word = v_start_reg + {24'd0, count_reg};
  wire in_range = (virtual_word[31:7] == 25'd0);
  wire issue_now = (state_reg == P_ISSUE) && !phase_bit_reg;
  wire group_last = issue_now && (count_reg == words_in_group - 1'b1);

  // ---------------------------------------------------------------------------
  // control
  // ---------------------------------------------------------------------------
  reg free_reg;
  reg math_busy_reg;
  wire scan_done;
  wire pipe_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= P_IDLE;
      status_reg     <= `CPG_SEARCH_OK;
      math_start_reg <= 1'b0;
      math_last_reg  <= 1'b0;
      math_busy_reg  <= 1'b0;
      free_reg       <= 1'b0;
      ps_free_reg    <= 1'b0;
      phase_bit_reg  <= 1'b0;
    end else begin
      math_start_reg <= 1'b0;
      math_last_reg  <= (state_reg == P_MATH) && mul_done && (math_step_reg == 2'd3);
      free_reg       <= 1'b0;
      ps_free_reg    <= 1'b0;
      phase_bit_reg  <= (state_reg == P_ISSUE) ? ~phase_bit_reg : 1'b0;

      if (stop && (state_reg != P_IDLE) && (state_reg < P_MAP)) begin
        status_reg <= stop_status;
        state_reg  <= P_STOP;
      end else begin
        case (state_reg)
          P_IDLE: begin
            if (start) begin
              status_reg     <= `CPG_SEARCH_OK;
              state_reg      <= P_MATH;
              math_start_reg <= 1'b1;
            end
          end
          P_MATH: begin
            if (math_last_reg) begin
              state_reg <= P_WAIT;
            end else if (mul_done && (math_step_reg != 2'd3)) begin
              math_start_reg <= 1'b1;
            end
          end
          P_WAIT: begin
            if ((ps_full_reg != 2'd0) && start_ready) begin
              state_reg <= P_SETUP;
            end
          end
          P_SETUP: state_reg <= P_TABLE;
          P_TABLE: state_reg <= P_GAP;
          // Groups issue four cycles apart so that reads stay on even and
          // writes on odd cycles of both RAMs.
          P_GAP:   state_reg <= P_ISSUE;
          P_ISSUE: begin
            if (group_last) begin
              state_reg <= ((rate_reg == 2'd3) && (bin_index_reg == 4'd15)) ? P_DRAIN : P_SETUP;
            end
          end
          P_DRAIN: begin
            if (pipe_empty) begin
              state_reg   <= P_NEXT;
              ps_free_reg <= 1'b1;
            end
          end
          P_NEXT: begin
            state_reg <= (g_reg == total_reg) ? (map_reg ? P_MAP : P_SCAN) : P_WAIT;
          end
          P_MAP: begin
            if (map_grant || map_refuse) begin
              state_reg <= P_SCAN;
            end
          end
          P_SCAN: begin
            if (scan_done) begin
              state_reg <= P_RECORD;
            end
          end
          P_RECORD: begin
            if (rec_done) begin
              state_reg <= P_FREE;
            end
          end
          P_STOP: begin
            if (pipe_empty && !math_busy_reg && !math_start_reg) begin
              state_reg <= (status_reg == `CPG_SEARCH_ABORTED) ? P_FREE : P_RECORD;
            end
          end
          P_FREE: begin
            free_reg  <= 1'b1;
            state_reg <= P_IDLE;
          end
          default: state_reg <= P_IDLE;
        endcase
      end
      if (math_start_reg) begin
        math_busy_reg <= 1'b1;
      end else if (mul_done) begin
        math_busy_reg <= 1'b0;
      end
    end
  end

  // start products
  always @(posedge clk) begin
    if (state_reg == P_IDLE) begin
      math_step_reg <= 2'd0;
    end else if (mul_done) begin
      case (math_step_reg)
        2'd0: u_reg <= mul_product[47:0];
        2'd1: rho_reg <= mul_product[71:24];
        2'd2: df_reg <= mul_product[DRIFT_SHIFT+31:DRIFT_SHIFT];
        default: dr_reg <= mul_product[DRIFT_SHIFT+31:DRIFT_SHIFT];
      endcase
      math_step_reg <= math_step_reg + 1'b1;
    end
  end

  // parameters and position
  reg  [ 2:0] drift_x_shift_reg;
  reg  [ 3:0] drift_y_shift_reg;
  reg  [ 3:0] drift_z_shift_reg;
  reg  [63:0] drift_x_step_reg;
  reg  [63:0] drift_z_step_reg;
  wire [ 2:0] param_coh_log2 = param[`CPG_APARAM_COH_LOG2];

  always @(posedge clk) begin
    if ((state_reg == P_IDLE) && start) begin
      bin_reg           <= param[`CPG_AREC_BIN];
      rate_step_reg     <= param[`CPG_AREC_RATE_STEP];
      kaid_reg          <= param[`CPG_APARAM_KAID];
      coh_log2_reg      <= param[`CPG_APARAM_COH_LOG2];
      noncoh_reg        <= param[`CPG_APARAM_NONCOH];
      band_reg          <= param[`CPG_APARAM_BAND];
      map_reg           <= param[`CPG_APARAM_MAP];
      total_reg         <= ({7'd0, param[`CPG_APARAM_NONCOH]} + 13'd1) << param_coh_log2;

      drift_x_shift_reg <= param_coh_log2 - 1'b1;
      drift_y_shift_reg <= {param_coh_log2, 1'b0} - 4'd3;
      drift_z_shift_reg <= {param_coh_log2, 1'b0};
    end

    // The drift terms start one cycle after the last product, from Df and Dr
    // in their registers, so that no shifter sits behind the multiplier.
    if (math_last_reg) begin
      g_reg            <= 13'd0;
      k_reg            <= 7'd0;
      b_reg            <= 6'd0;
      bin_phase_reg    <= 48'd0;
      chirp_phase_reg  <= 48'd0;
      chirp_step_reg   <= rho_reg;
      drift_x_reg      <= {{32{df_reg[31]}}, df_reg} << drift_x_shift_reg;
      drift_y_reg      <= {{32{dr_reg[31]}}, dr_reg} << drift_y_shift_reg;
      drift_z_reg      <= {{32{dr_reg[31]}}, dr_reg} << drift_z_shift_reg;
      drift_x_step_reg <= {{32{df_reg[31]}}, df_reg} << coh_log2_reg;
      drift_z_step_reg <= {{32{dr_reg[31]}}, dr_reg} << drift_z_shift_reg;
    end

    // chirp_step_reg runs one step ahead, so each phase update is one add
    if (state_reg == P_DRAIN && pipe_empty) begin
      g_reg           <= g_reg + 1'b1;
      chirp_step_reg  <= chirp_step_sum;
      chirp_phase_reg <= chirp_phase_sum;
      if (block_end) begin
        k_reg         <= 7'd0;
        b_reg         <= b_reg + 1'b1;
        bin_phase_reg <= 48'd0;
        drift_x_reg   <= drift_x_sum;
        drift_y_reg   <= drift_y_sum;
        drift_z_reg   <= drift_z_sum;
      end else begin
        k_reg         <= k_reg + 1'b1;
        bin_phase_reg <= bin_phase_sum;
      end
    end
  end

  cpg_acqpost_sum #(
      .WIDTH(48),
      .LOW_W(24)
  ) u_bin_phase_sum (
      .clk(clk),
      .a  (bin_phase_reg),
      .b  (u_reg),
      .c  (2'd0),
      .sum(bin_phase_sum)
  );

  cpg_acqpost_sum #(
      .WIDTH(48),
      .LOW_W(24)
  ) u_chirp_step_sum (
      .clk(clk),
      .a  (chirp_step_reg),
      .b  (rho_reg),
      .c  (2'd0),
      .sum(chirp_step_sum)
  );

  cpg_acqpost_sum #(
      .WIDTH(48),
      .LOW_W(24)
  ) u_chirp_phase_sum (
      .clk(clk),
      .a  (chirp_phase_reg),
      .b  (chirp_step_reg),
      .c  (2'd0),
      .sum(chirp_phase_sum)
  );

  cpg_acqpost_sum #(
      .WIDTH(64),
      .LOW_W(32)
  ) u_drift_x_sum (
      .clk(clk),
      .a  (drift_x_reg),
      .b  (drift_x_step_reg),
      .c  (2'd0),
      .sum(drift_x_sum)
  );

  cpg_acqpost_sum #(
      .WIDTH(64),
      .LOW_W(32)
  ) u_drift_y_sum (
      .clk(clk),
      .a  (drift_y_reg),
      .b  (drift_z_reg),
      .c  (2'd0),
      .sum(drift_y_sum)
  );

  cpg_acqpost_sum #(
      .WIDTH(64),
      .LOW_W(32)
  ) u_drift_z_sum (
      .clk(clk),
      .a  (drift_z_reg),
      .b  (drift_z_step_reg),
      .c  (2'd0),
      .sum(drift_z_sum)
  );

  cpg_acqpost_sum #(
      .WIDTH(48),
      .LOW_W(24)
  ) u_phase_start (
      .clk(clk),
      .a  (~(bin_phase_reg << 3)),
      .b  (~(chirp_phase_reg << 1)),
      .c  (2'd2),
      .sum(phase_start)
  );

  cpg_acqpost_sum #(
      .WIDTH(64),
      .LOW_W(32)
  ) u_delta_start (
      .clk(clk),
      .a  (~(drift_x_reg << 3)),
      .b  (~(drift_y_reg << 1)),
      .c  (2'd2),
      .sum(delta_start)
  );

  // Groups are at least 256 cycles apart, so these sums are ready at the
  // last word of a group.
  cpg_acqpost_sum #(
      .WIDTH(48),
      .LOW_W(24)
  ) u_phase_bin_sum (
      .clk(clk),
      .a  (phase_reg),
      .b  (bin_phase_reg),
      .c  (2'd0),
      .sum(phase_bin_sum)
  );

  cpg_acqpost_sum #(
      .WIDTH(48),
      .LOW_W(24)
  ) u_phase_row_sum (
      .clk(clk),
      .a  (phase_row_reg),
      .b  (chirp_phase_reg),
      .c  (2'd0),
      .sum(phase_row_sum)
  );

  cpg_acqpost_sum #(
      .WIDTH(64),
      .LOW_W(32)
  ) u_delta_bin_sum (
      .clk(clk),
      .a  (delta_reg),
      .b  (drift_x_reg),
      .c  (2'd0),
      .sum(delta_bin_sum)
  );

  cpg_acqpost_sum #(
      .WIDTH(64),
      .LOW_W(32)
  ) u_delta_row_sum (
      .clk(clk),
      .a  (delta_row_reg),
      .b  (drift_y_reg),
      .c  (2'd0),
      .sum(delta_row_sum)
  );

  always @(posedge clk) begin
    if (!rst_n || (state_reg != P_WAIT)) begin
      wait_count_reg <= 2'd0;
    end else if (!start_ready) begin
      wait_count_reg <= wait_count_reg + 1'b1;
    end
  end

  // group sequence: d inner, r outer
  always @(posedge clk) begin
    if (state_reg == P_WAIT) begin
      rate_reg      <= 2'd0;
      bin_index_reg <= 4'd0;
      phase_row_reg <= phase_start;
      phase_reg     <= phase_start;
      delta_row_reg <= delta_start;
      delta_reg     <= delta_start;
    end
    if (state_reg == P_TABLE) begin
      tw_cos_reg <= table_cos;
      tw_sin_reg <= table_sin;
    end
    // Only the last partial sum of a block moves to the drifted words; the
    // others must reach every coherent word, whatever the drift.
    if (state_reg == P_SETUP) begin
      v_start_reg <= block_end ? {{2{lead[31]}}, lead[31:2]} : 32'd0;
      offset_reg  <= lead[1:0];
    end
    if (group_last) begin
      if (bin_index_reg == 4'd15) begin
        bin_index_reg <= 4'd0;
        rate_reg      <= rate_reg + 1'b1;
        phase_row_reg <= phase_row_sum;
        phase_reg     <= phase_row_sum;
        delta_row_reg <= delta_row_sum;
        delta_reg     <= delta_row_sum;
      end else begin
        bin_index_reg <= bin_index_reg + 1'b1;
        phase_reg     <= phase_bin_sum;
        delta_reg     <= delta_bin_sum;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg != P_ISSUE) begin
      count_reg <= 8'd0;
    end else if (issue_now) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // cells
  // ---------------------------------------------------------------------------
  wire [127:0] nc_data;
  wire cells_busy;
  wire scan_read;
  wire [12:0] scan_addr;

  assign ps_re = issue_now && in_range;
  assign ps_ra = {ps_rbank_reg, virtual_word[6:0]};

  cpg_acqpost_cells u_cells (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .issue      (issue_now),
      .issue_range(in_range),
      .issue_addr ({rate_reg, bin_index_reg, virtual_word[6:0]}),
      .first_ps   (first_ps),
      .block_end  (block_end),
      .first_block(first_block),
      .tw_cos     (tw_cos_reg),
      .tw_sin     (tw_sin_reg),
      .offset     (offset_reg),
      .emit       (count_reg != 8'd0),
      .nc_word    (count_reg[6:0] - 1'b1),
      .ps_rdata   (ps_rd),
      .scan_read  (scan_read),
      .scan_addr  (scan_addr),
      .nc_data    (nc_data),
      .busy       (cells_busy),
      .sat_count  (sat_count),
      .sat_first  (sat_first)
  );

  assign pipe_empty = !issue_now && !cells_busy && (state_reg != P_ISSUE);

  // ---------------------------------------------------------------------------
  // final scan
  // ---------------------------------------------------------------------------
  reg map_on_reg;
  wire [46:0] scan_sum;

  cpg_acqpost_scan u_scan (
      .clk       (clk),
      .start     (start),
      .active    (state_reg == P_SCAN),
      .map_on    (map_on_reg),
      .read      (scan_read),
      .read_addr (scan_addr),
      .read_data (nc_data),
      .beat_valid(map_beat_valid),
      .beat_ready(map_beat_ready),
      .beat_data (map_beat_data),
      .done      (scan_done),
      .sum       (scan_sum),
      .power     (rec_power),
      .index     (rec_index)
  );

  always @(posedge clk) begin
    if (state_reg == P_IDLE) begin
      map_on_reg <= 1'b0;
    end else if ((state_reg == P_MAP) && map_grant) begin
      map_on_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      ps_rbank_reg <= 1'b0;
    end else if (ps_free_reg) begin
      ps_rbank_reg <= ~ps_rbank_reg;
    end
  end

  wire ok_result = (status_reg == `CPG_SEARCH_OK);

  assign rec_valid   = (state_reg == P_RECORD);
  assign rec_status  = status_reg;
  assign rec_floor   = ok_result ? scan_sum[46:15] : 32'd0;
  assign map_want    = (state_reg == P_MAP);
  assign ps_free     = ps_free_reg;
  assign free        = free_reg;
  assign free_status = status_reg;

  // the head words other than the steps and K are the writer's
  // verilator lint_off UNUSEDSIGNAL
  wire unused_bits = ^{param, noncoh_reg, mul_product, phase_rounded[37:0], delta_rounded[31:0],
      scan_sum[14:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
