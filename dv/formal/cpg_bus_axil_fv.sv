// Formal harness of cpg_bus_axil against an AXI4-Lite master that keeps to
// the protocol, with units, global registers and ring table answering freely
`include "cpg_defs.vh"
`include "cpg_bus_defs.vh"

module cpg_bus_axil_fv (
    input                                            clk,
    input                                            rst_n,
    input [                    `CPG_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input                                            s_axil_awvalid,
    input [                                    31:0] s_axil_wdata,
    input [                                     3:0] s_axil_wstrb,
    input                                            s_axil_wvalid,
    input                                            s_axil_bready,
    input [                    `CPG_AXIL_ADDR_W-1:0] s_axil_araddr,
    input                                            s_axil_arvalid,
    input                                            s_axil_rready,
    input [                `CPG_NUM_REG_CLIENTS-1:0] reg_rsp_valid,
    input [`CPG_NUM_REG_CLIENTS*`CPG_REG_DATA_W-1:0] reg_rsp_rdata,
    input [                `CPG_NUM_REG_CLIENTS-1:0] reg_rsp_error,
    input [                     `CPG_REG_DATA_W-1:0] glb_rdata,
    input                                            glb_error,
    input                                            tbl_op_ready,
    input                                            tbl_res_valid,
    input                                            tbl_res_error,
    input [                     `CPG_REG_DATA_W-1:0] tbl_res_rdata
);

  localparam AW = `CPG_AXIL_ADDR_W;
  localparam NRC = `CPG_NUM_REG_CLIENTS;

  wire                         s_axil_awready;
  wire                         s_axil_wready;
  wire [                  1:0] s_axil_bresp;
  wire                         s_axil_bvalid;
  wire                         s_axil_arready;
  wire [                 31:0] s_axil_rdata;
  wire [                  1:0] s_axil_rresp;
  wire                         s_axil_rvalid;
  wire [              NRC-1:0] reg_req_valid;
  wire                         reg_req_write;
  wire [  `CPG_REG_ADDR_W-1:0] reg_req_addr;
  wire [  `CPG_REG_DATA_W-1:0] reg_req_wdata;
  wire                         glb_valid;
  wire                         glb_write;
  wire [`CPG_GLB_OFFSET_W-1:0] glb_offset;
  wire [  `CPG_REG_DATA_W-1:0] glb_wdata;
  wire                         tbl_op_valid;
  wire                         tbl_op_write;
  wire [      `CPG_RING_W-1:0] tbl_op_ring;
  wire [      `CPG_RREG_W-1:0] tbl_op_offset;
  wire [  `CPG_REG_DATA_W-1:0] tbl_op_wdata;

  cpg_bus_axil u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .reg_req_valid (reg_req_valid),
      .reg_req_write (reg_req_write),
      .reg_req_addr  (reg_req_addr),
      .reg_req_wdata (reg_req_wdata),
      .reg_rsp_valid (reg_rsp_valid),
      .reg_rsp_rdata (reg_rsp_rdata),
      .reg_rsp_error (reg_rsp_error),
      .glb_valid     (glb_valid),
      .glb_write     (glb_write),
      .glb_offset    (glb_offset),
      .glb_wdata     (glb_wdata),
      .glb_rdata     (glb_rdata),
      .glb_error     (glb_error),
      .tbl_op_valid  (tbl_op_valid),
      .tbl_op_ready  (tbl_op_ready),
      .tbl_op_write  (tbl_op_write),
      .tbl_op_ring   (tbl_op_ring),
      .tbl_op_offset (tbl_op_offset),
      .tbl_op_wdata  (tbl_op_wdata),
      .tbl_res_valid (tbl_res_valid),
      .tbl_res_error (tbl_res_error),
      .tbl_res_rdata (tbl_res_rdata)
  );

  // reset in the first cycle only
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) assume (rst_n == started_reg);

  // master side: a valid stays up with its payload until it is taken
  reg          aw_wait_reg;
  reg          w_wait_reg;
  reg          ar_wait_reg;
  reg [AW-1:0] awaddr_reg;
  reg [  31:0] wdata_reg;
  reg [   3:0] wstrb_reg;
  reg [AW-1:0] araddr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_reg <= 1'b0;
      w_wait_reg  <= 1'b0;
      ar_wait_reg <= 1'b0;
    end else begin
      aw_wait_reg <= s_axil_awvalid && !s_axil_awready;
      w_wait_reg  <= s_axil_wvalid && !s_axil_wready;
      ar_wait_reg <= s_axil_arvalid && !s_axil_arready;
    end
    awaddr_reg <= s_axil_awaddr;
    wdata_reg  <= s_axil_wdata;
    wstrb_reg  <= s_axil_wstrb;
    araddr_reg <= s_axil_araddr;
  end

  always @(*) begin
    if (aw_wait_reg) assume (s_axil_awvalid && s_axil_awaddr == awaddr_reg);
    if (w_wait_reg)
      assume (s_axil_wvalid && s_axil_wdata == wdata_reg && s_axil_wstrb == wstrb_reg);
    if (ar_wait_reg) assume (s_axil_arvalid && s_axil_araddr == araddr_reg);
  end

  // the open transaction as the master sees it
  wire        aw_take = s_axil_awvalid && s_axil_awready;
  wire        w_take = s_axil_wvalid && s_axil_wready;
  wire        ar_take = s_axil_arvalid && s_axil_arready;
  wire        b_take = s_axil_bvalid && s_axil_bready;
  wire        r_take = s_axil_rvalid && s_axil_rready;

  reg         open_reg;
  reg         open_write_reg;
  reg         open_bad_reg;
  reg         forwarded_reg;
  reg         both_valid_reg;
  reg         b_wait_reg;
  reg         r_wait_reg;
  reg  [ 1:0] bresp_reg;
  reg  [ 1:0] rresp_reg;
  reg  [31:0] rdata_reg;

  // unmapped regions of the register map, and partial write strobes
  function automatic unmapped(input [AW-1:0] addr);
    unmapped = addr[15] && addr[15:9] != 7'b100_0000;
  endfunction

  wire take_bad = aw_take ? (unmapped(
      s_axil_awaddr
  ) || s_axil_wstrb != 4'hf) : unmapped(
      s_axil_araddr
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= 1'b0;
      forwarded_reg  <= 1'b0;
      both_valid_reg <= 1'b0;
      b_wait_reg     <= 1'b0;
      r_wait_reg     <= 1'b0;
    end else begin
      both_valid_reg <= s_axil_awvalid && s_axil_wvalid;
      b_wait_reg     <= s_axil_bvalid && !s_axil_bready;
      r_wait_reg     <= s_axil_rvalid && !s_axil_rready;
      if (aw_take || ar_take) begin
        open_reg       <= 1'b1;
        open_write_reg <= aw_take;
        open_bad_reg   <= take_bad;
        forwarded_reg  <= 1'b0;
      end else if (b_take || r_take) begin
        open_reg <= 1'b0;
      end
      if (|reg_req_valid) forwarded_reg <= 1'b1;
    end
    bresp_reg <= s_axil_bresp;
    rresp_reg <= s_axil_rresp;
    rdata_reg <= s_axil_rdata;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // one transaction at a time, address and data of a write together
      assert (aw_take == w_take);
      assert (!(aw_take && ar_take));
      if (aw_take || ar_take) assert (!open_reg);

      // a write wins over a read that arrives with it
      if (s_axil_arready) assert (!both_valid_reg);

      // responses on the channel of the open transaction, held until taken
      assert (!(s_axil_bvalid && s_axil_rvalid));
      if (s_axil_bvalid) assert (open_reg && open_write_reg);
      if (s_axil_rvalid) assert (open_reg && !open_write_reg);
      if (b_wait_reg) assert (s_axil_bvalid && s_axil_bresp == bresp_reg);
      if (r_wait_reg) begin
        assert (s_axil_rvalid && s_axil_rresp == rresp_reg && s_axil_rdata == rdata_reg);
      end

      // a unit gets at most one request per transaction, and only while one is open
      assert ($countones(reg_req_valid) <= 1);
      if (|reg_req_valid) assert (open_reg && !forwarded_reg);

      // an unmapped address or partial strobe is never forwarded and answers SLVERR
      if (open_reg && open_bad_reg) begin
        assert (reg_req_valid == 0 && !glb_valid && !tbl_op_valid);
        if (s_axil_bvalid) assert (s_axil_bresp == `CPG_AXI_RESP_SLVERR);
        if (s_axil_rvalid) assert (s_axil_rresp == `CPG_AXI_RESP_SLVERR && s_axil_rdata == 0);
      end
    end
  end

endmodule
