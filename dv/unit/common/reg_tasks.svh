// Register port tasks of the unit testbenches that drive requests on the falling edge

task automatic fail(input string message);
  errors = errors + 1;
  $error("%s", message);
endtask

task automatic compare(input string what, input logic [63:0] got, input logic [63:0] want);
  checks = checks + 1;
  if (got !== want) fail($sformatf("%s: got 0x%0h, want 0x%0h", what, got, want));
endtask

task automatic reg_access(input bit write, input [15:0] addr, input [31:0] wdata,
                          output [31:0] rdata, output bit error);
  integer waited;
  @(negedge clk);
  reg_req_valid = 1'b1;
  reg_req_write = write;
  reg_req_addr  = addr;
  reg_req_wdata = wdata;
  @(negedge clk);
  reg_req_valid = 1'b0;
  waited = 0;
  do begin
    @(posedge clk);
    waited = waited + 1;
  end while (!reg_rsp_valid && waited < 100);
  if (!reg_rsp_valid) fail($sformatf("no response to 0x%04h", addr));
  rdata = reg_rsp_rdata;
  error = reg_rsp_error;
endtask

task automatic write_reg(input [15:0] addr, input [31:0] data);
  logic [31:0] rdata;
  bit error;
  reg_access(1'b1, addr, data, rdata, error);
  if (error) fail($sformatf("write 0x%04h answered SLVERR", addr));
endtask

task automatic read_reg(input [15:0] addr, output [31:0] data);
  bit error;
  reg_access(1'b0, addr, 32'd0, data, error);
  if (error) fail($sformatf("read 0x%04h answered SLVERR", addr));
endtask

task automatic expect_reg(input [15:0] addr, input [31:0] want);
  logic [31:0] data;
  read_reg(addr, data);
  compare($sformatf("register 0x%04h", addr), 64'(data), 64'(want));
endtask
