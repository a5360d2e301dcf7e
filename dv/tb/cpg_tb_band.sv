// Band port driver: one sample per fe_clk edge, from a file or random
module cpg_tb_band (
    input            fe_clk,
    input            fe_rst_n,
    output reg       valid,
    output reg [3:0] sample_i,
    output reg [3:0] sample_q
);

  // Sample N of the file is the one the front end gives count N: it is
  // driven after edge N + 2 of the release, so it is stable at edge N + 3.
  // first_edge moves that edge for a reset synchronizer in front of the unit.
  integer first_edge = 3;

  integer file = 0;
  string  file_name = "";
  bit     random_samples = 1'b1;
  bit     running = 1'b0;
  longint count = -3;
  longint missing = 0;
  longint driven = 0;
  integer errors = 0;

  // Counts whose valid is forced low, on top of the file's own valid bits
  longint drop_first = -1;
  longint drop_last = -2;
  // Drive valid low before capture and for count 0 only, so the front end's
  // missing-sample counter tells on which edge capture started
  bit     capture_check = 1'b0;
  // Every sample driven while set goes out with valid low
  bit     force_missing = 1'b0;
  // Counts that take random valid samples and no file line, so that a file
  // can leave out a long stretch that no check needs
  longint gap_first = -1;
  longint gap_last = -1;

  initial begin
    valid    = 1'b0;
    sample_i = 4'h0;
    sample_q = 4'h0;
  end

  task automatic fail(input string message);
    errors = errors + 1;
    $error("band: %s", message);
  endtask

  task automatic open_file(input string name);
    if (file != 0) $fclose(file);
    file_name = name;
    file = $fopen(name, "r");
    if (file == 0) fail($sformatf("cannot open %s", name));
    random_samples = 1'b0;
  endtask

  task automatic drop(input longint first, input longint samples);
    drop_first = first;
    drop_last  = first + samples - 1;
  endtask

  function automatic logic [8:0] next_word();
    logic [8:0] word;
    integer got;
    if (random_samples || (count >= gap_first && count < gap_last)) return {1'b1, 8'($urandom)};
    got = $fscanf(file, "%h\n", word);
    if (got != 1) return 9'h000;
    return word;
  endfunction

  always @(posedge fe_clk) begin
    logic [8:0] word;
    if (!fe_rst_n) begin
      running <= 1'b1;
      count = -longint'(first_edge);
      if (file != 0) void'($fseek(file, 0, 0));
      valid    <= 1'b0;
      sample_i <= 4'h0;
      sample_q <= 4'h0;
    end else if (running) begin
      // count is the count of the sample driven now
      count = count + 1;
      if (count >= 0) begin
        word = next_word();
        if (count >= drop_first && count <= drop_last) word[8] = 1'b0;
        if (capture_check && count == 0) word[8] = 1'b0;
        if (force_missing) word[8] = 1'b0;
        if (!word[8]) missing++;
        driven++;
        valid    <= word[8];
        sample_i <= word[7:4];
        sample_q <= word[3:0];
      end else begin
        // before capture the port is ignored
        valid    <= !capture_check;
        sample_i <= 4'($urandom);
        sample_q <= 4'($urandom);
      end
    end
  end

endmodule
