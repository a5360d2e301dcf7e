// Target configuration table and its lookup port.
//
// Every target keeps its code lengths, BOC flag, band, aiding ratio and nominal
// code rate in flops. One round-robin arbiter shares a single table read among
// the seven lookup clients and the register port, so a request is accepted
// within eight cycles and answered two cycles after it is accepted.
`include "cpg_defs.vh"
`include "cpg_gen_defs.vh"

module cpg_gen_tcfg #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    // register access, target region
    input                            reg_valid,
    input                            reg_write,
    input      [  `CPG_TARGET_W-1:0] reg_target,
    input      [    `CPG_TREG_W-1:0] reg_offset,
    input      [`CPG_REG_DATA_W-1:0] reg_wdata,
    output reg                       reg_done,
    output reg [`CPG_REG_DATA_W-1:0] reg_rdata,
    output reg                       reg_error,

    // lookups
    input      [              `CPG_NUM_TCFG_CLIENTS-1:0] tcfg_req_valid,
    output     [              `CPG_NUM_TCFG_CLIENTS-1:0] tcfg_req_ready,
    input      [`CPG_NUM_TCFG_CLIENTS*`CPG_TARGET_W-1:0] tcfg_req_target,
    output reg [              `CPG_NUM_TCFG_CLIENTS-1:0] tcfg_rsp_valid,
    output     [  `CPG_NUM_TCFG_CLIENTS*`CPG_TCFG_W-1:0] tcfg_rsp_data
);

  localparam NUM_CH = L5_EN ? (`CPG_NUM_L1_CH + `CPG_NUM_L5_CH) : `CPG_NUM_L1_CH;
  localparam NT = NUM_CH + `CPG_NUM_SLOTS;
  localparam NC = `CPG_NUM_TCFG_CLIENTS;
  localparam NR = NC + 1;
  localparam TW = `CPG_TARGET_W;
  localparam CW = `CPG_TCFG_W;
  localparam [TW-1:0] LAST_TARGET = NT - 1;
  localparam [TW-1:0] SLOT0_TARGET = NUM_CH;
  localparam [31:0] MAX_CODE_LEN = `CPG_CODE_MAX_CHIPS;
  localparam [31:0] MAX_SEC_LEN = `CPG_SEC_MAX_CHIPS;

  // register decode
  wire target_ok = (reg_target <= LAST_TARGET);
  wire offset_ok = (reg_offset <= `CPG_TREG_CODE_NOM_HI);
  wire band_writable = (L5_EN != 0) && (reg_target == SLOT0_TARGET);
  wire write_ok = target_ok && offset_ok && ((reg_offset != `CPG_TREG_BAND) || band_writable);
  wire write_now = reg_valid && reg_write && write_ok;

  // clamped field values
  wire [`CPG_CODE_LEN_W-1:0] code_len_in = (reg_wdata == 32'd0) ? 14'd1 :
      (reg_wdata > MAX_CODE_LEN) ? MAX_CODE_LEN[`CPG_CODE_LEN_W-1:0] :
      reg_wdata[`CPG_CODE_LEN_W-1:0];
  wire [`CPG_SEC_LEN_W-1:0] sec_len_in = (reg_wdata > MAX_SEC_LEN) ?
      MAX_SEC_LEN[`CPG_SEC_LEN_W-1:0] : reg_wdata[`CPG_SEC_LEN_W-1:0];

  // table, packed in the lookup format
  wire [NT*CW-1:0] table_flat;

  genvar t;
  generate
    for (t = 0; t < NT; t = t + 1) begin : g_target
      localparam IS_L5 = (t >= `CPG_NUM_L1_CH) && (t < NUM_CH);
      localparam [`CPG_CODE_LEN_W-1:0] LEN_RESET = IS_L5 ? `CPG_L5_CODE_LEN : `CPG_L1_CODE_LEN;
      localparam [`CPG_KAID_W-1:0] KAID_RESET = IS_L5 ? `CPG_L5_KAID : `CPG_L1_KAID;
      localparam [`CPG_CODE_RATE_W-1:0] NOM_RESET = IS_L5 ? `CPG_L5_CODE_NOM : `CPG_L1_CODE_NOM;
      localparam [TW-1:0] THIS_TARGET = t;

      reg  [ `CPG_CODE_LEN_W-1:0] code_len_reg;
      reg  [  `CPG_SEC_LEN_W-1:0] sec_len_reg;
      reg                         boc_reg;
      reg  [     `CPG_KAID_W-1:0] kaid_reg;
      reg  [`CPG_CODE_RATE_W-1:0] nom_reg;
      wire                        band;
      wire                        hit = write_now && (reg_target == THIS_TARGET);

      always @(posedge clk) begin
        if (!rst_n) begin
          code_len_reg <= LEN_RESET;
          sec_len_reg  <= {`CPG_SEC_LEN_W{1'b0}};
          boc_reg      <= 1'b0;
          kaid_reg     <= KAID_RESET;
          nom_reg      <= NOM_RESET;
        end else if (hit) begin
          case (reg_offset)
            `CPG_TREG_CODE_LEN: code_len_reg <= code_len_in;
            `CPG_TREG_SEC_LEN: sec_len_reg <= sec_len_in;
            `CPG_TREG_BOC: boc_reg <= reg_wdata[0];
            `CPG_TREG_KAID: kaid_reg <= reg_wdata[`CPG_KAID_W-1:0];
            `CPG_TREG_CODE_NOM_LO: nom_reg[31:0] <= reg_wdata;
            `CPG_TREG_CODE_NOM_HI:
            nom_reg[`CPG_CODE_RATE_W-1:32] <= reg_wdata[`CPG_CODE_RATE_W-33:0];
            default: ;
          endcase
        end
      end

      // Only slot 0 of the L1/L5 build has a band register
      if ((L5_EN != 0) && (t == NUM_CH)) begin : g_band_reg
        reg band_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            band_reg <= `CPG_BAND_L1;
          end else if (hit && (reg_offset == `CPG_TREG_BAND)) begin
            band_reg <= reg_wdata[0];
          end
        end

        assign band = band_reg;
      end else begin : g_band_fixed
        assign band = IS_L5 ? `CPG_BAND_L5 : `CPG_BAND_L1;
      end

      assign table_flat[t*CW+:CW] = {
        {(CW - 104) {1'b0}}, nom_reg, kaid_reg, 4'd0, band, boc_reg, sec_len_reg, code_len_reg
      };
    end
  endgenerate

  // arbitration between the clients and register reads
  reg                       reg_read_pending_reg;
  wire    [         NR-1:0] request = {reg_read_pending_reg, tcfg_req_valid};
  wire    [         NR-1:0] grant;
  reg     [      TW*NR-1:0] target_all;
  reg     [         NR-1:0] pipe_grant_reg;
  reg     [         TW-1:0] pipe_target_reg;
  reg     [         TW-1:0] grant_target;
  reg     [         CW-1:0] rsp_data_reg;
  reg                       reg_rsp_pending_reg;
  reg     [`CPG_TREG_W-1:0] read_offset_reg;
  integer                   i;

  cpg_gen_arbiter #(
      .N(NR)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .enable (1'b1),
      .grant  (grant)
  );

  assign tcfg_req_ready = grant[NC-1:0];

  always @(*) begin
    target_all   = {reg_target, tcfg_req_target};
    grant_target = {TW{1'b0}};
    for (i = 0; i < NR; i = i + 1) begin
      if (grant[i]) begin
        grant_target = target_all[i*TW+:TW];
      end
    end
  end

  // table read
  reg [CW-1:0] read_word;

  always @(*) begin
    read_word = {CW{1'b0}};
    for (i = 0; i < NT; i = i + 1) begin
      if (pipe_target_reg == i[TW-1:0]) begin
        read_word = table_flat[i*CW+:CW];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_grant_reg <= {NR{1'b0}};
      tcfg_rsp_valid <= {NC{1'b0}};
    end else begin
      pipe_grant_reg <= grant;
      tcfg_rsp_valid <= pipe_grant_reg[NC-1:0];
    end
  end

  always @(posedge clk) begin
    pipe_target_reg <= grant_target;
    rsp_data_reg    <= read_word;
  end

  assign tcfg_rsp_data = {NC{rsp_data_reg}};

  // register port: writes take one cycle, reads go through the arbiter
  always @(posedge clk) begin
    if (!rst_n) begin
      reg_read_pending_reg <= 1'b0;
      reg_rsp_pending_reg  <= 1'b0;
      reg_done             <= 1'b0;
      reg_error            <= 1'b0;
      reg_rdata            <= {`CPG_REG_DATA_W{1'b0}};
      read_offset_reg      <= {`CPG_TREG_W{1'b0}};
    end else begin
      reg_done  <= 1'b0;
      reg_error <= 1'b0;
      reg_rdata <= {`CPG_REG_DATA_W{1'b0}};

      if (reg_valid) begin
        if (reg_write || !target_ok || !offset_ok) begin
          reg_done  <= 1'b1;
          reg_error <= reg_write ? !write_ok : 1'b1;
        end else begin
          reg_read_pending_reg <= 1'b1;
          read_offset_reg      <= reg_offset;
        end
      end

      if (grant[NC]) begin
        reg_read_pending_reg <= 1'b0;
      end

      if (pipe_grant_reg[NC]) begin
        reg_rsp_pending_reg <= 1'b1;
      end

      if (reg_rsp_pending_reg) begin
        reg_rsp_pending_reg <= 1'b0;
        reg_done            <= 1'b1;
        case (read_offset_reg)
          `CPG_TREG_CODE_LEN:    reg_rdata <= {18'd0, rsp_data_reg[`CPG_TCFG_CODE_LEN]};
          `CPG_TREG_SEC_LEN:     reg_rdata <= {20'd0, rsp_data_reg[`CPG_TCFG_SEC_LEN]};
          `CPG_TREG_BOC:         reg_rdata <= {31'd0, rsp_data_reg[`CPG_TCFG_BOC]};
          `CPG_TREG_BAND:        reg_rdata <= {31'd0, rsp_data_reg[`CPG_TCFG_BAND]};
          `CPG_TREG_KAID:        reg_rdata <= rsp_data_reg[`CPG_TCFG_KAID];
          `CPG_TREG_CODE_NOM_LO: reg_rdata <= rsp_data_reg[95:64];
          default:               reg_rdata <= {24'd0, rsp_data_reg[103:96]};
        endcase
      end
    end
  end

endmodule
