// AXI4-Lite register slave of cpg_bus.
//
// The slave serves one transaction at a time. In the idle state it picks a
// write (address and data both valid) ahead of a read, raises the matching
// ready signals for one cycle, and decodes the address. Global registers answer
// in one cycle, ring-table words go through the table, and the other regions
// are forwarded to their unit with a time-out.
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus_axil (
    input clk,
    input rst_n,

    // register slave
    input      [`CPG_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input                             s_axil_awvalid,
    output reg                        s_axil_awready,
    input      [                31:0] s_axil_wdata,
    input      [                 3:0] s_axil_wstrb,
    input                             s_axil_wvalid,
    output reg                        s_axil_wready,
    output reg [                 1:0] s_axil_bresp,
    output reg                        s_axil_bvalid,
    input                             s_axil_bready,
    input      [`CPG_AXIL_ADDR_W-1:0] s_axil_araddr,
    input                             s_axil_arvalid,
    output reg                        s_axil_arready,
    output reg [                31:0] s_axil_rdata,
    output reg [                 1:0] s_axil_rresp,
    output reg                        s_axil_rvalid,
    input                             s_axil_rready,

    // unit register ports
    output reg [                `CPG_NUM_REG_CLIENTS-1:0] reg_req_valid,
    output                                                reg_req_write,
    output     [                     `CPG_REG_ADDR_W-1:0] reg_req_addr,
    output     [                     `CPG_REG_DATA_W-1:0] reg_req_wdata,
    input      [                `CPG_NUM_REG_CLIENTS-1:0] reg_rsp_valid,
    input      [`CPG_NUM_REG_CLIENTS*`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    input      [                `CPG_NUM_REG_CLIENTS-1:0] reg_rsp_error,

    // global registers
    output                         glb_valid,
    output                         glb_write,
    output [`CPG_GLB_OFFSET_W-1:0] glb_offset,
    output [  `CPG_REG_DATA_W-1:0] glb_wdata,
    input  [  `CPG_REG_DATA_W-1:0] glb_rdata,
    input                          glb_error,

    // ring table
    output                       tbl_op_valid,
    input                        tbl_op_ready,
    output                       tbl_op_write,
    output [    `CPG_RING_W-1:0] tbl_op_ring,
    output [    `CPG_RREG_W-1:0] tbl_op_offset,
    output [`CPG_REG_DATA_W-1:0] tbl_op_wdata,
    input                        tbl_res_valid,
    input                        tbl_res_error,
    input  [`CPG_REG_DATA_W-1:0] tbl_res_rdata
);

  localparam NRC = `CPG_NUM_REG_CLIENTS;
  localparam DW = `CPG_REG_DATA_W;
  localparam ADDR_W = `CPG_AXIL_ADDR_W;
  localparam TIMEOUT = 9'd256;


  localparam ST_IDLE = 3'd0;
  localparam ST_ACCEPT = 3'd1;
  localparam ST_EXEC = 3'd2;
  localparam ST_TABLE = 3'd3;
  localparam ST_TABLE_WAIT = 3'd4;
  localparam ST_UNIT_WAIT = 3'd5;
  localparam ST_RESP = 3'd6;

  localparam TGT_NONE = 2'd0;
  localparam TGT_GLOBAL = 2'd1;
  localparam TGT_RING = 2'd2;
  localparam TGT_UNIT = 2'd3;

  reg  [       2:0] state_reg;
  reg               alive_reg;
  reg               write_reg;
  reg  [ADDR_W-1:0] addr_reg;
  reg  [    DW-1:0] wdata_reg;
  reg               strobe_ok_reg;
  reg  [       1:0] target_reg;
  reg  [   NRC-1:0] client_reg;
  reg  [       8:0] timer_reg;

  // Word accesses only, so the two low address bits are never used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W-1:0] accept_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       1:0] target;
  reg  [   NRC-1:0] client_select;
  reg  [    DW-1:0] unit_rdata;
  wire              take_write;
  wire              take_read;
  wire              resp_done;
  wire              unit_answer;
  wire              unit_error;
  wire              unit_timeout;

  assign take_write  = s_axil_awvalid & s_axil_wvalid;
  assign take_read   = s_axil_arvalid & ~take_write;
  assign accept_addr = write_reg ? s_axil_awaddr : s_axil_araddr;

  // region decode
  always @(*) begin
    target = TGT_NONE;
    client_select = {NRC{1'b0}};
    casez (accept_addr[15:8])
      8'h00: target = TGT_GLOBAL;
      8'h01: begin
        target = TGT_UNIT;
        client_select[`CPG_RC_TIME] = 1'b1;
      end
      8'h02, 8'b0000_101?, 8'b1000_000?: begin
        target = TGT_UNIT;
        client_select[`CPG_RC_FE] = 1'b1;
      end
      8'h03, 8'b0111_????: begin
        target = TGT_UNIT;
        client_select[`CPG_RC_CORR] = 1'b1;
      end
      8'h04, 8'b0110_????: begin
        target = TGT_UNIT;
        client_select[`CPG_RC_LOOP] = 1'b1;
      end
      8'h05: begin
        target = TGT_UNIT;
        client_select[`CPG_RC_MEAS] = 1'b1;
      end
      8'h06: begin
        target = TGT_UNIT;
        client_select[`CPG_RC_PRED] = 1'b1;
      end
      8'h07, 8'b0011_????: begin
        target = TGT_UNIT;
        client_select[`CPG_RC_GEN] = 1'b1;
      end
      8'h08: begin
        target = TGT_UNIT;
        client_select[`CPG_RC_ACQMF] = 1'b1;
      end
      8'h09: begin
        target = TGT_UNIT;
        client_select[`CPG_RC_ACQPOST] = 1'b1;
      end
      8'b0000_11??, 8'b010?_????: begin
        target = TGT_UNIT;
        client_select[`CPG_RC_CHAN] = 1'b1;
      end
      8'b0001_????, 8'b0010_????: target = TGT_RING;
      default: target = TGT_NONE;
    endcase
  end

  // response of the addressed unit
  integer k;

  always @(*) begin
    unit_rdata = {DW{1'b0}};
    for (k = 0; k < NRC; k = k + 1) begin
      if (client_reg[k]) begin
        unit_rdata = unit_rdata | reg_rsp_rdata[k*DW+:DW];
      end
    end
  end

  // transaction sequence
  assign resp_done    = (s_axil_bvalid & s_axil_bready) | (s_axil_rvalid & s_axil_rready);
  assign unit_answer  = |(reg_rsp_valid & client_reg);
  assign unit_error   = |(reg_rsp_error & reg_rsp_valid & client_reg);
  assign unit_timeout = (timer_reg == TIMEOUT);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      alive_reg      <= 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      s_axil_arready <= 1'b0;
      s_axil_bvalid  <= 1'b0;
      s_axil_rvalid  <= 1'b0;
      reg_req_valid  <= {NRC{1'b0}};
    end else begin
      alive_reg      <= 1'b1;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      s_axil_arready <= 1'b0;
      reg_req_valid  <= {NRC{1'b0}};

      case (state_reg)
        ST_IDLE: begin
          if (alive_reg && (take_write || take_read)) begin
            s_axil_awready <= take_write;
            s_axil_wready  <= take_write;
            s_axil_arready <= take_read;
            state_reg      <= ST_ACCEPT;
          end
        end

        ST_ACCEPT: begin
          state_reg <= ST_EXEC;
        end

        ST_EXEC: begin
          if (!strobe_ok_reg || (target_reg == TGT_NONE) || (target_reg == TGT_GLOBAL)) begin
            s_axil_bvalid <= write_reg;
            s_axil_rvalid <= ~write_reg;
            state_reg     <= ST_RESP;
          end else if (target_reg == TGT_RING) begin
            state_reg <= ST_TABLE;
          end else begin
            reg_req_valid <= client_reg;
            state_reg <= ST_UNIT_WAIT;
          end
        end

        ST_TABLE: begin
          if (tbl_op_ready) begin
            state_reg <= ST_TABLE_WAIT;
          end
        end

        ST_TABLE_WAIT: begin
          if (tbl_res_valid) begin
            s_axil_bvalid <= write_reg;
            s_axil_rvalid <= ~write_reg;
            state_reg     <= ST_RESP;
          end
        end

        ST_UNIT_WAIT: begin
          if (unit_answer || unit_timeout) begin
            s_axil_bvalid <= write_reg;
            s_axil_rvalid <= ~write_reg;
            state_reg     <= ST_RESP;
          end
        end

        default: begin
          if (resp_done) begin
            s_axil_bvalid <= 1'b0;
            s_axil_rvalid <= 1'b0;
            state_reg     <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // payload and response
  always @(posedge clk) begin
    if ((state_reg == ST_IDLE) && alive_reg) begin
      write_reg <= take_write;
    end

    if (state_reg == ST_ACCEPT) begin
      addr_reg      <= {accept_addr[ADDR_W-1:2], 2'b00};
      wdata_reg     <= s_axil_wdata;
      strobe_ok_reg <= ~write_reg | (s_axil_wstrb == 4'hf);
      target_reg    <= target;
      client_reg    <= client_select;
    end

    if (state_reg == ST_EXEC) begin
      timer_reg <= 9'd0;
    end else if (state_reg == ST_UNIT_WAIT) begin
      timer_reg <= timer_reg + 9'd1;
    end

    case (state_reg)
      ST_EXEC: begin
        if (!strobe_ok_reg || (target_reg == TGT_NONE)) begin
          s_axil_bresp <= `CPG_AXI_RESP_SLVERR;
          s_axil_rresp <= `CPG_AXI_RESP_SLVERR;
          s_axil_rdata <= {DW{1'b0}};
        end else begin
          s_axil_bresp <= glb_error ? `CPG_AXI_RESP_SLVERR : `CPG_AXI_RESP_OKAY;
          s_axil_rresp <= glb_error ? `CPG_AXI_RESP_SLVERR : `CPG_AXI_RESP_OKAY;
          s_axil_rdata <= glb_error ? {DW{1'b0}} : glb_rdata;
        end
      end
      ST_TABLE_WAIT: begin
        s_axil_bresp <= tbl_res_error ? `CPG_AXI_RESP_SLVERR : `CPG_AXI_RESP_OKAY;
        s_axil_rresp <= tbl_res_error ? `CPG_AXI_RESP_SLVERR : `CPG_AXI_RESP_OKAY;
        s_axil_rdata <= tbl_res_error ? {DW{1'b0}} : tbl_res_rdata;
      end
      ST_UNIT_WAIT: begin
        if (unit_answer) begin
          s_axil_bresp <= unit_error ? `CPG_AXI_RESP_SLVERR : `CPG_AXI_RESP_OKAY;
          s_axil_rresp <= unit_error ? `CPG_AXI_RESP_SLVERR : `CPG_AXI_RESP_OKAY;
          s_axil_rdata <= unit_error ? {DW{1'b0}} : unit_rdata;
        end else begin
          s_axil_bresp <= `CPG_AXI_RESP_SLVERR;
          s_axil_rresp <= `CPG_AXI_RESP_SLVERR;
          s_axil_rdata <= {DW{1'b0}};
        end
      end
      default: begin
      end
    endcase
  end

  // forwarded request
  assign reg_req_write = write_reg;
  assign reg_req_addr  = addr_reg;
  assign reg_req_wdata = wdata_reg;

  // global registers, one cycle
  assign glb_valid     = (state_reg == ST_EXEC) & strobe_ok_reg & (target_reg == TGT_GLOBAL);
  assign glb_write     = write_reg;
  assign glb_offset    = addr_reg[7:2];
  assign glb_wdata     = wdata_reg;

  // ring table
  assign tbl_op_valid  = (state_reg == ST_TABLE);
  assign tbl_op_write  = write_reg;
  assign tbl_op_ring   = {~addr_reg[12], addr_reg[11:5]};
  assign tbl_op_offset = addr_reg[4:2];
  assign tbl_op_wdata  = wdata_reg;

endmodule
