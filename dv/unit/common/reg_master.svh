// Register port tasks of the unit testbenches that drive requests on the rising edge

task automatic fail(input string message);
  errors = errors + 1;
  $error("%s", message);
endtask

task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit error, input bit at_edge = 0);
  int waited;
  if (!at_edge) @(posedge clk);
  reg_req_valid <= 1'b1;
  reg_req_write <= write;
  reg_req_addr  <= addr;
  reg_req_wdata <= wdata;
  @(posedge clk);
  reg_req_valid <= 1'b0;
  waited = 0;
  while (!reg_rsp_valid) begin
    @(posedge clk);
    waited++;
    if (waited > 64) begin
      fail($sformatf("register 0x%04h not answered in 64 cycles", addr));
      break;
    end
  end
  rdata = reg_rsp_rdata;
  error = reg_rsp_error;
endtask
