// Tracking loops. Dumps from the lanes pass through the intake stage, which
// wipes and sums them into integrations, and complete integrations through the
// integration stage, which writes the channel's correction and status. The
// channel's run, mode and sticky status live here, next to the command port.
// The aiding words sit beside them, and discriminator records leave through a
// FIFO to the bus writer.
`include "cpg_defs.vh"
`include "cpg_loop_defs.vh"

module cpg_loop #(
    parameter L5_EN = 0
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
    output [     `CPG_IRQ_W-1:0] irq_event,

    input time_break,

    // dumps from the lanes
    input  [            `CPG_MAX_LANES-1:0] dump_valid,
    output [            `CPG_MAX_LANES-1:0] dump_ready,
    input  [`CPG_MAX_LANES*`CPG_DUMP_W-1:0] dump_data,

    // correction lookups from the lanes
    input  [            `CPG_MAX_LANES-1:0] ctab_req_valid,
    output [            `CPG_MAX_LANES-1:0] ctab_req_ready,
    input  [  `CPG_MAX_LANES*`CPG_CH_W-1:0] ctab_req_channel,
    input  [            `CPG_MAX_LANES-1:0] ctab_req_parity,
    output [            `CPG_MAX_LANES-1:0] ctab_rsp_valid,
    output [`CPG_MAX_LANES*`CPG_CORR_W-1:0] ctab_rsp_data,

    // commands from channel control
    input                   loop_cmd_valid,
    input [  `CPG_CH_W-1:0] loop_cmd_channel,
    input [ `CPG_RUN_W-1:0] loop_cmd_run,
    input [            1:0] loop_cmd_kind,
    input [`CPG_MODE_W-1:0] loop_cmd_mode,
    input [ `CPG_AID_W-1:0] loop_cmd_aiding,

    // AIDING commands from channel control
    input                    loop_aid_valid,
    input [   `CPG_CH_W-1:0] loop_aid_channel,
    input [  `CPG_AID_W-1:0] loop_aid_word,
    input [`CPG_BLOCK_W-1:0] loop_aid_block,

    // loop status
    output                    lstat_valid,
    output [   `CPG_CH_W-1:0] lstat_channel,
    output [`CPG_LSTAT_W-1:0] lstat_data,

    // assistance reads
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

    // discriminator record writes
    output                       wr_req_valid,
    input                        wr_req_ready,
    input                        wr_req_accept,
    output [    `CPG_RING_W-1:0] wr_req_ring,
    output [`CPG_WR_BEATS_W-1:0] wr_req_beats,
    output                       wr_data_valid,
    input                        wr_data_ready,
    output [`CPG_AXI_DATA_W-1:0] wr_data,
    input                        wr_done_valid,
    input                        wr_done_error
);

  localparam NUM_CH = L5_EN ? `CPG_MAX_CH : `CPG_NUM_L1_CH;
  localparam CW = `CPG_CH_W;
  localparam RW = `CPG_RUN_W;
  localparam MDW = `CPG_MODE_W;
  localparam LW = `CPG_LOOP_LEN_W;
  localparam IDX_W = $clog2(NUM_CH);
  localparam [31:0] LAST_CH_WORD = NUM_CH - 1;
  localparam [IDX_W-1:0] LAST_INDEX = LAST_CH_WORD[IDX_W-1:0];

  // Commands
  wire command_ok = loop_cmd_valid && (loop_cmd_channel < NUM_CH);
  wire start_valid = command_ok && (loop_cmd_kind == `CPG_CMD_START);
  wire stop_valid = command_ok && (loop_cmd_kind == `CPG_CMD_STOP);
  wire mode_valid = command_ok && (loop_cmd_kind != `CPG_CMD_START) &&
      (loop_cmd_kind != `CPG_CMD_STOP);

  reg [NUM_CH-1:0] active_reg;
  reg [RW-1:0] run_reg[0:NUM_CH-1];
  reg [MDW-1:0] mode_reg[0:NUM_CH-1];
  reg [NUM_CH-1:0] pending_reg;
  reg [NUM_CH-1:0] underrun_reg;
  reg [NUM_CH-1:0] in_underrun_reg;
  reg [NUM_CH-1:0] fallback_reg;
  reg [NUM_CH-1:0] mismatch_reg;
  reg irq_underrun_reg;
  reg irq_mismatch_reg;

  // Links between the parts
  wire record_valid;
  wire record_ready;
  wire [`CPG_LOOP_REC_W-1:0] record_data;
  wire queue_valid;
  wire queue_ready;
  wire [`CPG_LOOP_REC_W-1:0] queue_data;
  // The queue depth is not needed here, only in the bound checker
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL
  wire done_valid;
  wire [CW-1:0] done_channel;
  wire mismatch_valid;
  wire fallback_valid;
  wire underrun_valid;
  wire wiped_valid;
  wire [CW-1:0] event_channel;
  wire [IDX_W-1:0] event_index = event_channel[IDX_W-1:0];
  wire event_in_underrun = (event_index <= LAST_INDEX) ? in_underrun_reg[event_index] : 1'b0;
  wire assist_restart_valid;
  wire clear_underrun_valid;
  wire clear_mismatch_valid;
  wire [CW-1:0] write_channel;
  wire corr_valid;
  wire [CW-1:0] corr_channel;
  wire [`CPG_CORR_W-1:0] corr_data;
  wire cfg_read_valid;
  wire [$clog2(NUM_CH)+3:0] cfg_read_addr;
  wire [31:0] cfg_read_data;
  wire [`CPG_LOOP_NUM_COUNTERS-1:0] count_events;
  wire lookup_valid;
  wire [CW-1:0] lookup_channel;
  wire [`CPG_LOOP_SYM_W-1:0] lookup_symbol;
  wire lookup_done;
  wire lookup_found;
  wire lookup_bit;
  wire seen_valid;
  wire fetch_error;
  wire [NUM_CH-1:0] bit_sync;
  wire [5*NUM_CH-1:0] bit_edge;
  wire use_valid;
  wire [CW-1:0] use_channel;
  wire [`CPG_BLOCK_W-1:0] use_block;
  wire [`CPG_AID_W-1:0] use_word;
  wire [CW-1:0] aiding_channel;
  wire [8:0] aiding_status;
  wire rec_valid;
  wire [`CPG_DREC_W-1:0] rec_data;
  wire irq_record;
  wire [31:0] records_count;
  wire [31:0] records_lost;

  // Settings
  wire [3:0] cn0_avg;
  wire [3:0] amp_avg;
  wire [3:0] lock_avg;
  wire [7:0] pl_ratio;
  wire [7:0] lock_in;
  wire [7:0] lock_out;
  wire [23:0] fl_thresh;
  wire [15:0] cl_thresh;
  wire [7:0] bs_thresh;
  wire [7:0] mm_window;
  wire [7:0] mm_thresh;
  wire [LW*NUM_CH-1:0] int_len;
  wire [LW*NUM_CH-1:0] sym_len;
  wire [NUM_CH-1:0] assist_en;
  wire [32*NUM_CH-1:0] assist_start;

  // Channel state and sticky status
  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= {NUM_CH{1'b0}};
      pending_reg      <= {NUM_CH{1'b0}};
      underrun_reg     <= {NUM_CH{1'b0}};
      in_underrun_reg  <= {NUM_CH{1'b0}};
      fallback_reg     <= {NUM_CH{1'b0}};
      mismatch_reg     <= {NUM_CH{1'b0}};
      irq_underrun_reg <= 1'b0;
      irq_mismatch_reg <= 1'b0;
      for (c = 0; c < NUM_CH; c = c + 1) begin
        run_reg[c]  <= {RW{1'b0}};
        mode_reg[c] <= `CPG_MODE_OFF;
      end
    end else begin
      irq_underrun_reg <= underrun_valid && !event_in_underrun;
      irq_mismatch_reg <= mismatch_valid;
      for (c = 0; c < NUM_CH; c = c + 1) begin
        // commands
        if (start_valid && loop_cmd_channel == c[CW-1:0]) begin
          active_reg[c] <= 1'b1;
          run_reg[c]    <= loop_cmd_run;
          mode_reg[c]   <= loop_cmd_mode;
        end
        if (stop_valid && loop_cmd_channel == c[CW-1:0]) begin
          active_reg[c] <= 1'b0;
        end
        if (mode_valid && loop_cmd_channel == c[CW-1:0] && active_reg[c]) begin
          mode_reg[c] <= loop_cmd_mode;
        end
        if (time_break) begin
          active_reg[c] <= 1'b0;
        end

        // integration interlock
        if (record_valid && record_ready && record_data[`CPG_LOOP_REC_CHANNEL] == c[CW-1:0]) begin
          pending_reg[c] <= 1'b1;
        end
        if (done_valid && done_channel == c[CW-1:0]) begin
          pending_reg[c] <= 1'b0;
        end

        // sticky status, events win over clearing writes
        if ((clear_underrun_valid && write_channel == c[CW-1:0])) begin
          underrun_reg[c] <= 1'b0;
        end
        if (clear_mismatch_valid && write_channel == c[CW-1:0]) begin
          fallback_reg[c] <= 1'b0;
          mismatch_reg[c] <= 1'b0;
        end
        if (wiped_valid && event_channel == c[CW-1:0]) begin
          in_underrun_reg[c] <= 1'b0;
        end
        if ((start_valid && loop_cmd_channel == c[CW-1:0]) ||
            (assist_restart_valid && write_channel == c[CW-1:0])) begin
          underrun_reg[c]    <= 1'b0;
          in_underrun_reg[c] <= 1'b0;
          fallback_reg[c]    <= 1'b0;
          mismatch_reg[c]    <= 1'b0;
        end
        if (underrun_valid && event_channel == c[CW-1:0]) begin
          underrun_reg[c]    <= 1'b1;
          in_underrun_reg[c] <= 1'b1;
        end
        if (mismatch_valid && done_channel == c[CW-1:0]) begin
          mismatch_reg[c] <= 1'b1;
        end
        if (fallback_valid && done_channel == c[CW-1:0]) begin
          fallback_reg[c] <= 1'b1;
        end
      end
    end
  end

  // Flat views of per-channel state
  wire [ RW*NUM_CH-1:0] run_flat;
  wire [MDW*NUM_CH-1:0] mode_flat;

  genvar g;
  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_flat
      assign run_flat[g*RW+:RW]    = run_reg[g];
      assign mode_flat[g*MDW+:MDW] = mode_reg[g];
    end
  endgenerate

  // Register file
  cpg_loop_regs #(
      .NUM_CH(NUM_CH)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_req_valid       (reg_req_valid),
      .reg_req_write       (reg_req_write),
      .reg_req_addr        (reg_req_addr),
      .reg_req_wdata       (reg_req_wdata),
      .reg_rsp_valid       (reg_rsp_valid),
      .reg_rsp_rdata       (reg_rsp_rdata),
      .reg_rsp_error       (reg_rsp_error),
      .cn0_avg             (cn0_avg),
      .amp_avg             (amp_avg),
      .lock_avg            (lock_avg),
      .pl_ratio            (pl_ratio),
      .lock_in             (lock_in),
      .lock_out            (lock_out),
      .fl_thresh           (fl_thresh),
      .cl_thresh           (cl_thresh),
      .bs_thresh           (bs_thresh),
      .mm_window           (mm_window),
      .mm_thresh           (mm_thresh),
      .int_len             (int_len),
      .sym_len             (sym_len),
      .assist_en           (assist_en),
      .assist_start        (assist_start),
      .assist_restart_valid(assist_restart_valid),
      .clear_underrun_valid(clear_underrun_valid),
      .clear_mismatch_valid(clear_mismatch_valid),
      .write_channel       (write_channel),
      .cfg_read_valid      (cfg_read_valid),
      .cfg_read_addr       (cfg_read_addr),
      .cfg_read_data       (cfg_read_data),
      .active              (active_reg),
      .mode                (mode_flat),
      .run                 (run_flat),
      .bit_sync            (bit_sync),
      .bit_edge            (bit_edge),
      .underrun_sticky     (underrun_reg),
      .mismatch_sticky     (mismatch_reg),
      .aiding_channel      (aiding_channel),
      .aiding_status       (aiding_status),
      .records_count       (records_count),
      .records_lost        (records_lost),
      .start_valid         (start_valid),
      .start_channel       (loop_cmd_channel),
      .lstat_valid         (lstat_valid),
      .lstat_channel       (lstat_channel),
      .lstat_data          (lstat_data),
      .count_events        (count_events)
  );

  // Intake stage
  cpg_loop_intake #(
      .NUM_CH(NUM_CH)
  ) u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .dump_valid     (dump_valid),
      .dump_ready     (dump_ready),
      .dump_data      (dump_data),
      .active         (active_reg),
      .run            (run_flat),
      .pending        (pending_reg),
      .fallback       (fallback_reg),
      .assist_en      (assist_en),
      .int_len        (int_len),
      .sym_len        (sym_len),
      .assist_start   (assist_start),
      .bs_thresh      (bs_thresh),
      .start_valid    (start_valid),
      .stop_valid     (stop_valid),
      .command_channel(loop_cmd_channel),
      .time_break     (time_break),
      .lookup_valid   (lookup_valid),
      .lookup_channel (lookup_channel),
      .lookup_symbol  (lookup_symbol),
      .lookup_done    (lookup_done),
      .lookup_found   (lookup_found),
      .lookup_bit     (lookup_bit),
      .seen_valid     (seen_valid),
      .record_valid   (record_valid),
      .record_ready   (record_ready),
      .record_data    (record_data),
      .underrun_valid (underrun_valid),
      .wiped_valid    (wiped_valid),
      .event_channel  (event_channel),
      .count_dump     (count_events[`CPG_LOOP_CNT_DUMPS]),
      .count_invalid  (count_events[`CPG_LOOP_CNT_INVALID]),
      .count_stale    (count_events[`CPG_LOOP_CNT_STALE]),
      .count_partial  (count_events[`CPG_LOOP_CNT_PARTIAL]),
      .count_discard  (count_events[`CPG_LOOP_CNT_DISCARDED]),
      .count_underrun (count_events[`CPG_LOOP_CNT_UNDERRUNS]),
      .bit_sync       (bit_sync),
      .bit_edge       (bit_edge)
  );

  // Assistance buffer and fetcher
  cpg_loop_assist #(
      .NUM_CH(NUM_CH)
  ) u_assist (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (active_reg),
      .assist_en     (assist_en),
      .flush_valid   (start_valid || assist_restart_valid),
      .flush_channel (start_valid ? loop_cmd_channel : write_channel),
      .lookup_valid  (lookup_valid),
      .lookup_channel(lookup_channel),
      .lookup_symbol (lookup_symbol),
      .lookup_done   (lookup_done),
      .lookup_found  (lookup_found),
      .lookup_bit    (lookup_bit),
      .seen_valid    (seen_valid),
      .seen_channel  (event_channel),
      .fetch_error   (fetch_error),
      .rd_req_valid  (rd_req_valid),
      .rd_req_ready  (rd_req_ready),
      .rd_req_ring   (rd_req_ring),
      .rd_req_count  (rd_req_count),
      .rd_data_valid (rd_data_valid),
      .rd_data       (rd_data),
      .rd_data_last  (rd_data_last),
      .rd_done_valid (rd_done_valid),
      .rd_done_count (rd_done_count),
      .rd_done_error (rd_done_error)
  );

  assign count_events[`CPG_LOOP_CNT_FETCH_ERRORS] = fetch_error;
  assign count_events[`CPG_LOOP_CNT_MISMATCHES]   = mismatch_valid;

  // Records waiting for the integration stage
  cpg_fifo_sync #(
      .WIDTH  (`CPG_LOOP_REC_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(record_valid),
      .s_ready(record_ready),
      .s_data (record_data),
      .m_valid(queue_valid),
      .m_ready(queue_ready),
      .m_data (queue_data),
      .count  (queue_count)
  );

  // Integration stage
  cpg_loop_integ #(
      .NUM_CH(NUM_CH)
  ) u_integ (
      .clk              (clk),
      .rst_n            (rst_n),
      .record_valid     (queue_valid),
      .record_ready     (queue_ready),
      .record_data      (queue_data),
      .active           (active_reg),
      .run              (run_flat),
      .mode             (mode_flat),
      .fallback         (fallback_reg),
      .start_valid      (start_valid),
      .stop_valid       (stop_valid),
      .command_channel  (loop_cmd_channel),
      .time_break       (time_break),
      .cn0_avg          (cn0_avg),
      .amp_avg          (amp_avg),
      .lock_avg         (lock_avg),
      .pl_ratio         (pl_ratio),
      .lock_in          (lock_in),
      .lock_out         (lock_out),
      .fl_thresh        (fl_thresh),
      .cl_thresh        (cl_thresh),
      .mm_window        (mm_window),
      .mm_thresh        (mm_thresh),
      .cfg_read_valid   (cfg_read_valid),
      .cfg_read_addr    (cfg_read_addr),
      .cfg_read_data    (cfg_read_data),
      .corr_valid       (corr_valid),
      .corr_channel     (corr_channel),
      .corr_data        (corr_data),
      .lstat_valid      (lstat_valid),
      .lstat_channel    (lstat_channel),
      .lstat_data       (lstat_data),
      .done_valid       (done_valid),
      .done_channel     (done_channel),
      .mismatch_valid   (mismatch_valid),
      .fallback_valid   (fallback_valid),
      .count_integration(count_events[`CPG_LOOP_CNT_INTEGRATIONS]),
      .use_valid        (use_valid),
      .use_channel      (use_channel),
      .use_block        (use_block),
      .use_word         (use_word),
      .rec_valid        (rec_valid),
      .rec_data         (rec_data)
  );

  // Aiding words in force and pending
  cpg_loop_aiding #(
      .NUM_CH(NUM_CH)
  ) u_aiding (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (command_ok),
      .cmd_channel   (loop_cmd_channel),
      .cmd_kind      (loop_cmd_kind),
      .cmd_aiding    (loop_cmd_aiding),
      .aid_valid     (loop_aid_valid && (loop_aid_channel < NUM_CH)),
      .aid_channel   (loop_aid_channel),
      .aid_word      (loop_aid_word),
      .aid_block     (loop_aid_block),
      .time_break    (time_break),
      .use_valid     (use_valid),
      .use_channel   (use_channel),
      .use_block     (use_block),
      .use_word      (use_word),
      .status_channel(aiding_channel),
      .status_data   (aiding_status)
  );

  // Record FIFO and bus writes
  cpg_loop_record #(
      .NUM_CH(NUM_CH)
  ) u_record (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (rec_valid),
      .rec_data     (rec_data),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req_accept(wr_req_accept),
      .wr_req_ring  (wr_req_ring),
      .wr_req_beats (wr_req_beats),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_done_valid(wr_done_valid),
      .wr_done_error(wr_done_error),
      .irq_record   (irq_record),
      .records_count(records_count),
      .records_lost (records_lost)
  );

  // Correction table
  cpg_loop_ctab #(
      .NUM_CH(NUM_CH)
  ) u_ctab (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_valid     (corr_valid),
      .write_channel   (corr_channel),
      .write_data      (corr_data),
      .clear_valid     (start_valid),
      .clear_channel   (loop_cmd_channel),
      .ctab_req_valid  (ctab_req_valid),
      .ctab_req_ready  (ctab_req_ready),
      .ctab_req_channel(ctab_req_channel),
      .ctab_req_parity (ctab_req_parity),
      .ctab_rsp_valid  (ctab_rsp_valid),
      .ctab_rsp_data   (ctab_rsp_data)
  );

  // Interrupts
  assign irq_event = ({{(`CPG_IRQ_W - 1) {1'b0}}, irq_underrun_reg} << `CPG_IRQ_ASSIST_UNDERRUN) |
      ({{(`CPG_IRQ_W - 1) {1'b0}}, irq_mismatch_reg} << `CPG_IRQ_WIPE_MISMATCH) |
      ({{(`CPG_IRQ_W - 1) {1'b0}}, irq_record} << `CPG_IRQ_DISC_RECORD);

endmodule
