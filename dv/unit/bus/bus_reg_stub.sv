// Register client stub: a small register file behind one unit's register port
module bus_reg_stub #(
    parameter INDEX = 0
) (
    input                      clk,
    input                      rst_n,
    input                      mute,
    input               [ 7:0] max_latency,
    input                      req_valid,
    input                      req_write,
    input               [15:0] req_addr,
    input               [31:0] req_wdata,
    output logic               rsp_valid,
    output logic        [31:0] rsp_rdata,
    output logic               rsp_error,
    output int unsigned        requests,
    output int unsigned        faults,
    output logic        [15:0] last_addr,
    output logic               last_write,
    output logic        [31:0] last_wdata
);

  // Word 0x7C of every 128-byte block is unmapped, and word 0x78 is read-only
  localparam [6:0] UNMAPPED_OFFSET = 7'h7c;
  localparam [6:0] READ_ONLY_OFFSET = 7'h78;

  logic        [31:0] regs        [logic [15:0]];
  logic               busy;
  int unsigned        wait_cycles;

  function automatic logic [31:0] default_value(logic [15:0] addr);
    return {8'(INDEX), 8'h5a, addr};
  endfunction

  initial begin
    requests = 0;
    faults   = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      rsp_valid <= 1'b0;
      rsp_error <= 1'b0;
      rsp_rdata <= '0;
    end else begin
      rsp_valid <= 1'b0;
      if (req_valid) begin
        if (busy) begin
          $error("stub %0d: request while one is pending", INDEX);
          faults++;
        end
        requests++;
        last_addr   <= req_addr;
        last_write  <= req_write;
        last_wdata  <= req_wdata;
        busy        <= !mute;
        wait_cycles <= $urandom_range(max_latency - 1, 0);
      end else if (busy) begin
        if (req_addr != last_addr || req_write != last_write || req_wdata != last_wdata) begin
          $error("stub %0d: request changed before the response", INDEX);
          faults++;
        end
        if (wait_cycles == 0) begin
          busy      <= 1'b0;
          rsp_valid <= 1'b1;
          rsp_error <= 1'b0;
          rsp_rdata <= '0;
          if (last_addr[6:0] == UNMAPPED_OFFSET) begin
            rsp_error <= 1'b1;
          end else if (last_write) begin
            if (last_addr[6:0] == READ_ONLY_OFFSET) rsp_error <= 1'b1;
            else regs[last_addr] = last_wdata;
          end else begin
            rsp_rdata <= regs.exists(last_addr) ? regs[last_addr] : default_value(last_addr);
          end
        end else begin
          wait_cycles <= wait_cycles - 1;
        end
      end
    end
  end

endmodule
