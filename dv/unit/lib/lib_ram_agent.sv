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
    output integer collisions,
    output integer past_end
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
  bit                write_next;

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

  // Where the address field reaches past the last word, one read in eight
  // goes there and must give zeros
  function automatic [ADDR_W-1:0] pick_read_address();
    if (DEPTH < (1 << ADDR_W) && $urandom_range(0, 7) == 0) begin
      pick_read_address = ADDR_W'($urandom_range(DEPTH, (1 << ADDR_W) - 1));
    end else begin
      pick_read_address = pick_address();
    end
  endfunction

  task automatic expect_read(input [ADDR_W-1:0] address);
    reads = reads + 1;
    if (int'(address) < DEPTH) begin
      expected_read  = model[address];
      expected_known = written[address];
    end else begin
      expected_read  = '0;
      expected_known = 1'b1;
      past_end       = past_end + 1;
    end
  endtask

  initial begin
    errors = 0;
    reads = 0;
    collisions = 0;
    past_end = 0;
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
        expect_read(rd_addr);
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
        expect_read(addr);
      end
    end

    write_next = 1'($urandom_range(0, 1));

    en      <= ($urandom_range(1, 100) <= busy_pct);
    we      <= write_next;
    addr    <= write_next ? pick_address() : pick_read_address();
    wdata   <= WIDTH'($urandom);
    wr_en   <= ($urandom_range(1, 100) <= busy_pct);
    wr_addr <= pick_address();
    wr_data <= WIDTH'($urandom);
    rd_en   <= ($urandom_range(1, 100) <= busy_pct);
    rd_addr <= ($urandom_range(0, 3) == 0) ? pick_read_address() : wr_addr;
  end

endmodule
