// Traffic and scoreboard for one cpg_fifo_sync
module lib_fifo_sync_agent #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input          clk,
    input          rst_n,
    input  integer transfers,
    input  integer valid_pct,
    input  integer ready_pct,
    output integer errors,
    output integer sent,
    output integer received,
    output integer received_since_reset,
    output integer first_cycle_pushes,
    output logic   idle
);

  localparam SEQ_W = WIDTH - 4;

  reg                   s_valid;
  wire                  s_ready;
  reg     [  WIDTH-1:0] s_data;
  wire                  m_valid;
  reg                   m_ready;
  wire    [  WIDTH-1:0] m_data;
  wire    [COUNT_W-1:0] count;

  logic   [  WIDTH-1:0] expected    [$];
  integer               model_count;
  reg     [  SEQ_W-1:0] seq;
  reg                   reset_seen;

  cpg_fifo_sync #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  task automatic fail(input string message);
    errors = errors + 1;
    $error("depth %0d: %s", DEPTH, message);
  endtask

  initial begin
    errors = 0;
    sent = 0;
    received = 0;
    received_since_reset = 0;
    first_cycle_pushes = 0;
    model_count = 0;
    seq = '0;
    reset_seen = 1'b0;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      model_count = 0;
      received_since_reset = 0;
      s_valid <= 1'b1;
      s_data  <= {seq, 4'($urandom)};
      seq     <= seq + 1'b1;
      m_ready <= 1'b1;
    end else begin
      if (count !== COUNT_W'(model_count)) begin
        fail($sformatf("count %0d, expected %0d", count, model_count));
      end

      // First cycle after reset: empty, ready, and the offered entry goes in
      if (reset_seen) begin
        if (!s_ready || m_valid) fail("FIFO not empty and ready after reset");
        if (s_valid && s_ready) first_cycle_pushes = first_cycle_pushes + 1;
      end

      if (s_valid && s_ready) begin
        expected.push_back(s_data);
        sent = sent + 1;
        model_count = model_count + 1;
      end
      if (m_valid && m_ready) begin
        received = received + 1;
        received_since_reset = received_since_reset + 1;
        model_count = model_count - 1;
        if (expected.size() == 0) begin
          fail($sformatf("unexpected entry %h", m_data));
        end else begin
          if (m_data !== expected[0]) begin
            fail($sformatf("entry %h, expected %h", m_data, expected[0]));
          end
          void'(expected.pop_front());
        end
      end

      if (s_valid && !s_ready) begin
        s_valid <= 1'b1;
      end else if (sent < transfers && $urandom_range(1, 100) <= valid_pct) begin
        s_valid <= 1'b1;
        s_data  <= {seq, 4'($urandom)};
        seq     <= seq + 1'b1;
      end else begin
        s_valid <= 1'b0;
        s_data  <= WIDTH'($urandom);
      end
      m_ready <= ($urandom_range(1, 100) <= ready_pct);
    end
    reset_seen <= !rst_n;
  end

  assign idle = (sent >= transfers) && (expected.size() == 0) && !s_valid;

endmodule
