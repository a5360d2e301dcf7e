// Random accesses and a reference array for one RAM wrapper
module lib_ram_agent #(
    parameter WIDTH     = 8,
    parameter DEPTH     = 16,
    parameter ADDR_W    = 4,
    parameter TWO_PORTS = 0
) (
    input          clk,
    input  integer busy_pct,
    output integer errors,
    output integer reads,
    output integer collisions
);

  reg                en;
  reg                we;
  reg   [ADDR_W-1:0] addr;
  reg   [ WIDTH-1:0] wdata;
  wire  [ WIDTH-1:0] rdata;
  reg                wr_en;
  reg   [ADDR_W-1:0] wr_addr;
  reg   [ WIDTH-1:0] wr_data;
  reg                rd_en;
  reg   [ADDR_W-1:0] rd_addr;
  wire  [ WIDTH-1:0] rd_data;

  // Reference array. Words never written are marked in written rather than by
  // X, because a two-state simulator turns the X into a random value.
  logic [ WIDTH-1:0] model                                   [DEPTH];
  bit                written                                 [DEPTH];
  logic [ WIDTH-1:0] expected_read;
  bit                expected_known;
  wire  [ WIDTH-1:0] read_word = TWO_PORTS ? rd_data : rdata;

  generate
    if (TWO_PORTS) begin : g_two_ports
      cpg_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_dut (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_one_port
      cpg_ram_sp #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_dut (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate

  task automatic fail(input string message);
    errors = errors + 1;
    $error("%s depth %0d: %s", TWO_PORTS ? "1r1w" : "sp", DEPTH, message);
  endtask

  function automatic [ADDR_W-1:0] pick_address();
    pick_address = ADDR_W'($urandom_range(0, DEPTH - 1));
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    collisions = 0;
    expected_read = 'x;
    expected_known = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      model[i]   = 'x;
      written[i] = 1'b0;
    end
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    rd_en = 1'b0;
    rd_addr = '0;
  end

  always @(posedge clk) begin
    // The read register holds between reads, so it is checked every cycle
    if (expected_known && read_word !== expected_read) begin
      fail($sformatf("read %h, expected %h", read_word, expected_read));
    end

    if (TWO_PORTS) begin
      if (rd_en) begin
        expected_read = model[rd_addr];
        expected_known = written[rd_addr];
        reads = reads + 1;
        if (wr_en && wr_addr == rd_addr) collisions = collisions + 1;
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end else if (en) begin
      if (we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else begin
        expected_read = model[addr];
        expected_known = written[addr];
        reads = reads + 1;
      end
    end

    en      <= ($urandom_range(1, 100) <= busy_pct);
    we      <= 1'($urandom_range(0, 1));
    addr    <= pick_address();
    wdata   <= WIDTH'($urandom);
    wr_en   <= ($urandom_range(1, 100) <= busy_pct);
    wr_addr <= pick_address();
    wr_data <= WIDTH'($urandom);
    rd_en   <= ($urandom_range(1, 100) <= busy_pct);
    rd_addr <= ($urandom_range(0, 3) == 0) ? pick_address() : wr_addr;
  end

endmodule
