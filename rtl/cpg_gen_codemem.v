// Code memory: primary and secondary code slots of every target.
//
// All slots sit in one single-port RAM of 64-bit words, target t at word
// t * 192 (160 primary words, then 32 secondary words). A round-robin arbiter
// gives the port to one of the six code clients, the register port or the fill
// engine each cycle, so a request is accepted within eight cycles and a read is
// answered three cycles after it is accepted.
`include "cpg_defs.vh"
`include "cpg_gen_defs.vh"

module cpg_gen_codemem #(
    parameter L5_EN = 0
) (
    input clk,
    input rst_n,

    // lane and slot reads
    input      [                      `CPG_NUM_CODE_CLIENTS-1:0] code_req_valid,
    output     [                      `CPG_NUM_CODE_CLIENTS-1:0] code_req_ready,
    input      [        `CPG_NUM_CODE_CLIENTS*`CPG_TARGET_W-1:0] code_req_target,
    input      [                      `CPG_NUM_CODE_CLIENTS-1:0] code_req_secondary,
    input      [`CPG_NUM_CODE_CLIENTS*`CPG_CODE_WORD_ADDR_W-1:0] code_req_word,
    output reg [                      `CPG_NUM_CODE_CLIENTS-1:0] code_rsp_valid,
    output     [     `CPG_NUM_CODE_CLIENTS*`CPG_CODE_WORD_W-1:0] code_rsp_data,

    // register port, reads and writes of whole words
    input                                  reg_mem_valid,
    output                                 reg_mem_ready,
    input                                  reg_mem_write,
    input      [        `CPG_TARGET_W-1:0] reg_mem_target,
    input                                  reg_mem_secondary,
    input      [`CPG_CODE_WORD_ADDR_W-1:0] reg_mem_word,
    input      [     `CPG_CODE_WORD_W-1:0] reg_mem_wdata,
    output reg                             reg_mem_rsp_valid,
    output     [     `CPG_CODE_WORD_W-1:0] reg_mem_rsp_data,

    // fill engine, primary words only
    input                              fill_mem_valid,
    output                             fill_mem_ready,
    input                              fill_mem_hold,
    input  [        `CPG_TARGET_W-1:0] fill_mem_target,
    input  [`CPG_CODE_WORD_ADDR_W-1:0] fill_mem_word,
    input  [     `CPG_CODE_WORD_W-1:0] fill_mem_wdata
);

  localparam NUM_CH = L5_EN ? (`CPG_NUM_L1_CH + `CPG_NUM_L5_CH) : `CPG_NUM_L1_CH;
  localparam NT = NUM_CH + `CPG_NUM_SLOTS;
  localparam NC = `CPG_NUM_CODE_CLIENTS;
  localparam NR = NC + 2;
  localparam REG_ID = NC;
  localparam FILL_ID = NC + 1;
  localparam TW = `CPG_TARGET_W;
  localparam WW = `CPG_CODE_WORD_ADDR_W;
  localparam DW = `CPG_CODE_WORD_W;
  localparam AW = `CPG_CODE_RAM_ADDR_W;
  localparam DEPTH = NT * `CPG_CODE_WORDS_TARGET;
  localparam [TW-1:0] LAST_TARGET = NT - 1;
  localparam [WW-1:0] PRIMARY_WORDS = `CPG_CODE_WORDS_PRIMARY;
  localparam [WW-1:0] SECONDARY_WORDS = `CPG_CODE_WORDS_SECONDARY;

  // requests of all sources
  wire [   NR-1:0] request;
  wire [   NR-1:0] grant;
  wire [NR*TW-1:0] req_target;
  wire [   NR-1:0] req_secondary;
  wire [NR*WW-1:0] req_word;

  assign request = {fill_mem_valid && !fill_mem_hold, reg_mem_valid, code_req_valid};
  assign req_target = {fill_mem_target, reg_mem_target, code_req_target};
  assign req_secondary = {1'b0, reg_mem_secondary, code_req_secondary};
  assign req_word = {fill_mem_word, reg_mem_word, code_req_word};

  cpg_gen_arbiter #(
      .N(NR)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .enable (1'b1),
      .grant  (grant)
  );

  assign code_req_ready = grant[NC-1:0];
  assign reg_mem_ready  = grant[REG_ID];
  assign fill_mem_ready = grant[FILL_ID];

  // granted request
  reg     [TW-1:0] sel_target;
  reg              sel_secondary;
  reg     [WW-1:0] sel_word;
  integer          i;

  always @(*) begin
    sel_target    = {TW{1'b0}};
    sel_secondary = 1'b0;
    sel_word      = {WW{1'b0}};
    for (i = 0; i < NR; i = i + 1) begin
      if (grant[i]) begin
        sel_target    = req_target[i*TW+:TW];
        sel_secondary = req_secondary[i];
        sel_word      = req_word[i*WW+:WW];
      end
    end
  end

  wire sel_write = grant[FILL_ID] || (grant[REG_ID] && reg_mem_write);
  wire [DW-1:0] sel_wdata = grant[FILL_ID] ? fill_mem_wdata : reg_mem_wdata;
  wire          sel_ok = (sel_target <= LAST_TARGET) &&
      (sel_secondary ? (sel_word < SECONDARY_WORDS) : (sel_word < PRIMARY_WORDS));

  // Word t * 192 + w is row 3t + w[7:6], column w[5:0]. The secondary slot
  // starts at word 160, which is row 2, column 32.
  wire [1:0] row_offset = sel_secondary ? 2'd2 : sel_word[7:6];
  wire [5:0] column = sel_secondary ? {1'b1, sel_word[4:0]} : sel_word[5:0];
  wire [AW-7:0] row = {sel_target, 1'b0} + {1'b0, sel_target} + {{(AW - 8) {1'b0}}, row_offset};

  // RAM stage
  reg ram_en_reg;
  reg ram_we_reg;
  reg [AW-1:0] ram_addr_reg;
  reg [DW-1:0] ram_wdata_reg;
  reg [NR-1:0] read_id_reg;
  reg read_zero_reg;
  reg [NR-1:0] data_id_reg;
  reg data_zero_reg;
  reg [DW-1:0] rsp_data_reg;
  wire [DW-1:0] ram_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_en_reg  <= 1'b0;
      read_id_reg <= {NR{1'b0}};
      data_id_reg <= {NR{1'b0}};
    end else begin
      ram_en_reg  <= (|grant) && sel_ok;
      read_id_reg <= sel_write ? {NR{1'b0}} : grant;
      data_id_reg <= read_id_reg;
    end
  end

  always @(posedge clk) begin
    ram_we_reg    <= sel_write;
    ram_addr_reg  <= {row, column};
    ram_wdata_reg <= sel_wdata;
    read_zero_reg <= !sel_ok;
    data_zero_reg <= read_zero_reg;
  end

  cpg_ram_sp #(
      .WIDTH (DW),
      .DEPTH (DEPTH),
      .ADDR_W(AW)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en_reg),
      .we   (ram_we_reg),
      .addr (ram_addr_reg),
      .wdata(ram_wdata_reg),
      .rdata(ram_rdata)
  );

  // responses
  always @(posedge clk) begin
    if (!rst_n) begin
      code_rsp_valid    <= {NC{1'b0}};
      reg_mem_rsp_valid <= 1'b0;
    end else begin
      code_rsp_valid    <= data_id_reg[NC-1:0];
      reg_mem_rsp_valid <= data_id_reg[REG_ID];
    end
  end

  always @(posedge clk) begin
    rsp_data_reg <= data_zero_reg ? {DW{1'b0}} : ram_rdata;
  end

  assign code_rsp_data    = {NC{rsp_data_reg}};
  assign reg_mem_rsp_data = rsp_data_reg;

endmodule
