// Random accesses and a reference array for one RAM wrapper on the macro path
module ram_tiles_agent #(
    parameter WIDTH     = 8,
    parameter DEPTH     = 16,
    parameter ADDR_W    = 4,
    parameter TWO_PORTS = 0,
    parameter RD_COPIES = 1
) (
    input          clk,
    input  integer busy_pct,
    input  integer window_base,
    output integer errors,
    output integer reads,
    output integer checked
);

  localparam WINDOW = 48;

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

  // Reference array; X marks a word never written
  logic [ WIDTH-1:0] model                                   [DEPTH];
  logic [ WIDTH-1:0] expected_read;
  wire  [ WIDTH-1:0] read_word = TWO_PORTS ? rd_data : rdata;

  generate
    if (TWO_PORTS) begin : g_two_ports
      cpg_ram_1r1w #(
          .WIDTH    (WIDTH),
          .DEPTH    (DEPTH),
          .ADDR_W   (ADDR_W),
          .RD_COPIES(RD_COPIES)
      ) u_dut (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr({RD_COPIES{rd_addr}}),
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
    $error("%s %0dx%0d: %s", TWO_PORTS ? "1r1w" : "sp", WIDTH, DEPTH, message);
  endtask

  // Addresses stay in a window that moves, so words are read back and row
  // boundaries of the tiles are crossed
  function automatic [ADDR_W-1:0] pick_address();
    integer base;
    base = (DEPTH > WINDOW) ? window_base % (DEPTH - WINDOW + 1) : 0;
    pick_address = ADDR_W'(base + $urandom_range(0, (DEPTH > WINDOW ? WINDOW : DEPTH) - 1));
  endfunction

  function automatic [WIDTH-1:0] pick_data();
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      pick_data = {pick_data, 32'($urandom)};
    end
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    checked = 0;
    expected_read = 'x;
    for (int i = 0; i < DEPTH; i++) model[i] = 'x;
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
    // The read data holds between reads, so it is checked every cycle
    if (!$isunknown(expected_read)) begin
      checked = checked + 1;
      if (read_word !== expected_read) begin
        fail($sformatf("read %h, expected %h", read_word, expected_read));
      end
    end

    if (TWO_PORTS) begin
      if (rd_en) begin
        expected_read = model[rd_addr];
        reads = reads + 1;
      end
      if (wr_en) model[wr_addr] = wr_data;
    end else if (en) begin
      if (we) begin
        model[addr] = wdata;
      end else begin
        expected_read = model[addr];
        reads = reads + 1;
      end
    end

    en      <= ($urandom_range(1, 100) <= busy_pct);
    we      <= 1'($urandom_range(0, 1));
    addr    <= pick_address();
    wdata   <= pick_data();
    wr_en   <= ($urandom_range(1, 100) <= busy_pct);
    wr_addr <= pick_address();
    wr_data <= pick_data();
    rd_en   <= ($urandom_range(1, 100) <= busy_pct);
    rd_addr <= ($urandom_range(0, 3) == 0) ? wr_addr : pick_address();
  end

endmodule
