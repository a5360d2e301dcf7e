// Aiding words of the tracking loops. Every channel keeps the word in force and
// one pending word with the block from which it applies. A use names a channel
// and the block of the integration's last dump and gets the word for that
// integration a cycle later. A pending word that is due is handed out and
// becomes the word in force in the same step.
//
// A use is ordered before a command, an aid or a time break of the same cycle:
// it sees the state of the cycle before, and the other request then acts on
// the state that the use left. A START or STOP and an aid of the same channel
// in one cycle leave the aid without effect, and a time break overrides both.
`include "cpg_defs.vh"

module cpg_loop_aiding #(
    parameter NUM_CH = 24
) (
    input clk,
    input rst_n,

    // START and STOP from channel control
    input                  cmd_valid,
    input [ `CPG_CH_W-1:0] cmd_channel,
    input [           1:0] cmd_kind,
    input [`CPG_AID_W-1:0] cmd_aiding,

    // accepted AIDING commands
    input                    aid_valid,
    input [   `CPG_CH_W-1:0] aid_channel,
    input [  `CPG_AID_W-1:0] aid_word,
    input [`CPG_BLOCK_W-1:0] aid_block,

    input time_break,

    // word used by an integration
    input                     use_valid,
    input  [   `CPG_CH_W-1:0] use_channel,
    input  [`CPG_BLOCK_W-1:0] use_block,
    output [  `CPG_AID_W-1:0] use_word,

    // AIDING status register
    input  [`CPG_CH_W-1:0] status_channel,
    output [          8:0] status_data
);

  localparam AW = `CPG_AID_W;
  localparam BW = `CPG_BLOCK_W;
  localparam IDX_W = $clog2(NUM_CH);
  localparam [31:0] NUM_CH_WORD = NUM_CH;
  localparam [`CPG_CH_W-1:0] CH_LIMIT = NUM_CH_WORD[`CPG_CH_W-1:0];

  reg [AW-1:0] force_reg[0:NUM_CH-1];
  reg [AW-1:0] pend_word_reg[0:NUM_CH-1];
  reg [BW-1:0] pend_block_reg[0:NUM_CH-1];
  reg [NUM_CH-1:0] pend_valid_reg;
  reg [AW-1:0] use_word_reg;

  // Requests of this cycle
  wire cmd_ok = cmd_valid && (cmd_channel < CH_LIMIT);
  wire start_valid = cmd_ok && (cmd_kind == `CPG_CMD_START);
  wire stop_valid = cmd_ok && (cmd_kind == `CPG_CMD_STOP);
  wire aid_ok = aid_valid && (aid_channel < CH_LIMIT);
  wire use_ok = use_valid && (use_channel < CH_LIMIT);

  // Use lookup
  // Every channel compares its own pending block, so the decision to apply a
  // word does not wait for the channel mux and the subtraction in series.
  wire [IDX_W-1:0] use_index = use_channel[IDX_W-1:0];
  wire [AW-1:0] use_force = use_ok ? force_reg[use_index] : {AW{1'b0}};
  wire [AW-1:0] use_pend_word = use_ok ? pend_word_reg[use_index] : {AW{1'b0}};
  wire [NUM_CH-1:0] apply_hit;

  genvar g;

  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_due
      localparam [31:0] CH_WORD = g;
      localparam [`CPG_CH_W-1:0] CH = CH_WORD[`CPG_CH_W-1:0];

      wire [BW-1:0] distance = use_block - pend_block_reg[g];

      assign apply_hit[g] = use_valid && (use_channel == CH) && pend_valid_reg[g] &&
          !distance[BW-1];
    end
  endgenerate

  wire use_apply = |apply_hit;

  integer c;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= {NUM_CH{1'b0}};
      use_word_reg   <= {AW{1'b0}};
      for (c = 0; c < NUM_CH; c = c + 1) begin
        force_reg[c]      <= {AW{1'b0}};
        pend_word_reg[c]  <= {AW{1'b0}};
        pend_block_reg[c] <= {BW{1'b0}};
      end
    end else begin
      use_word_reg <= use_apply ? use_pend_word : use_force;

      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (time_break) begin
          force_reg[c]      <= {AW{1'b0}};
          pend_valid_reg[c] <= 1'b0;
        end else if ((start_valid || stop_valid) && cmd_channel == c[`CPG_CH_W-1:0]) begin
          force_reg[c]      <= start_valid ? cmd_aiding : {AW{1'b0}};
          pend_valid_reg[c] <= 1'b0;
        end else begin
          if (apply_hit[c]) begin
            force_reg[c]      <= use_pend_word;
            pend_valid_reg[c] <= 1'b0;
          end
          if (aid_ok && aid_channel == c[`CPG_CH_W-1:0]) begin
            pend_word_reg[c]  <= aid_word;
            pend_block_reg[c] <= aid_block;
            pend_valid_reg[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Status read, combinational
  wire [IDX_W-1:0] status_index = status_channel[IDX_W-1:0];
  wire status_ok = (status_channel < CH_LIMIT);
  wire status_pend = status_ok && pend_valid_reg[status_index];
  wire [AW-1:0] status_pend_word = status_pend ? pend_word_reg[status_index] : {AW{1'b0}};
  wire [AW-1:0] status_force = status_ok ? force_reg[status_index] : {AW{1'b0}};

  assign status_data = {status_pend, status_pend_word, status_force};
  assign use_word = use_word_reg;

endmodule
