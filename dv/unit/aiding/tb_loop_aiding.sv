// Testbench for cpg_loop_aiding
`timescale 1ns / 1ps
`include "cpg_defs.vh"

module tb_loop_aiding #(
    parameter NUM_CH = 24
);

  localparam AW = `CPG_AID_W;
  localparam BW = `CPG_BLOCK_W;
  localparam CW = `CPG_CH_W;

  string test_name;
  integer max_cycles;
  integer cycles;
  integer errors;
  integer use_checks;
  integer status_checks;
  integer applied_count;
  integer edge_count;
  reg clk;
  reg rst_n;

  // DUT ports
  reg cmd_valid;
  reg [CW-1:0] cmd_channel;
  reg [1:0] cmd_kind;
  reg [AW-1:0] cmd_aiding;
  reg aid_valid;
  reg [CW-1:0] aid_channel;
  reg [AW-1:0] aid_word;
  reg [BW-1:0] aid_block;
  reg time_break;
  reg use_valid;
  reg [CW-1:0] use_channel;
  reg [BW-1:0] use_block;
  wire [AW-1:0] use_word;
  reg [CW-1:0] status_channel;
  wire [8:0] status_data;

  cpg_loop_aiding #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (cmd_valid),
      .cmd_channel   (cmd_channel),
      .cmd_kind      (cmd_kind),
      .cmd_aiding    (cmd_aiding),
      .aid_valid     (aid_valid),
      .aid_channel   (aid_channel),
      .aid_word      (aid_word),
      .aid_block     (aid_block),
      .time_break    (time_break),
      .use_valid     (use_valid),
      .use_channel   (use_channel),
      .use_block     (use_block),
      .use_word      (use_word),
      .status_channel(status_channel),
      .status_data   (status_data)
  );

  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  // Reference model
  logic [AW-1:0] model_force[64];
  logic model_pend[64];
  logic [AW-1:0] model_pend_word[64];
  logic [BW-1:0] model_pend_block[64];
  logic expect_valid;
  logic [AW-1:0] expect_word;

  task automatic model_clear();
    for (int c = 0; c < 64; c++) begin
      model_force[c] = '0;
      model_pend[c] = 1'b0;
      model_pend_word[c] = '0;
      model_pend_block[c] = '0;
    end
    expect_valid = 1'b0;
  endtask

  function automatic logic [8:0] model_status(int c);
    if (c >= NUM_CH) return 9'd0;
    return {model_pend[c], model_pend[c] ? model_pend_word[c] : 4'd0, model_force[c]};
  endfunction

  function automatic logic due(logic [BW-1:0] block, logic [BW-1:0] pend_block);
    logic [BW-1:0] distance = block - pend_block;
    return !distance[BW-1];
  endfunction

  int   c;
  int   cc;
  int   ac;
  logic command_hit;

  // The model reads the inputs of the edge before they change, checks the
  // answers of the edge before and then takes the requests in the order
  // use, command, aid, time break.
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("RESULT: FAIL");
      $fatal(1, "watchdog after %0d cycles", cycles);
    end
    if (!rst_n) begin
      model_clear();
    end else begin
      if (expect_valid) begin
        use_checks++;
        if (use_word !== expect_word) begin
          errors++;
          $error("use_word %h, expected %h", use_word, expect_word);
        end
      end
      status_checks++;
      if (status_data !== model_status(int'(status_channel))) begin
        errors++;
        $error("status of channel %0d is %h, expected %h", status_channel, status_data,
               model_status(int'(status_channel)));
      end

      expect_valid = use_valid;
      if (use_valid) begin
        c = int'(use_channel);
        if (c >= NUM_CH) begin
          expect_word = '0;
        end else if (model_pend[c] && due(use_block, model_pend_block[c])) begin
          expect_word = model_pend_word[c];
          model_force[c] = model_pend_word[c];
          model_pend[c] = 1'b0;
          applied_count++;
        end else begin
          expect_word = model_force[c];
        end
      end
      if (time_break) begin
        for (int k = 0; k < 64; k++) begin
          model_force[k] = '0;
          model_pend[k]  = 1'b0;
        end
      end else begin
        cc = int'(cmd_channel);
        ac = int'(aid_channel);
        command_hit = cmd_valid && cc < NUM_CH &&
            (cmd_kind == `CPG_CMD_START || cmd_kind == `CPG_CMD_STOP);
        if (command_hit) begin
          model_force[cc] = (cmd_kind == `CPG_CMD_START) ? cmd_aiding : '0;
          model_pend[cc]  = 1'b0;
        end
        if (aid_valid && ac < NUM_CH && !(command_hit && cc == ac)) begin
          model_pend[ac] = 1'b1;
          model_pend_word[ac] = aid_word;
          model_pend_block[ac] = aid_block;
        end
      end
    end
  end

  task automatic idle_inputs();
    cmd_valid  <= 1'b0;
    aid_valid  <= 1'b0;
    use_valid  <= 1'b0;
    time_break <= 1'b0;
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic send_cmd(int ch, logic [1:0] kind, logic [AW-1:0] word);
    cmd_valid   <= 1'b1;
    cmd_channel <= CW'(ch);
    cmd_kind    <= kind;
    cmd_aiding  <= word;
    @(posedge clk);
    cmd_valid <= 1'b0;
  endtask

  task automatic send_aid(int ch, logic [AW-1:0] word, logic [BW-1:0] block);
    aid_valid   <= 1'b1;
    aid_channel <= CW'(ch);
    aid_word    <= word;
    aid_block   <= block;
    @(posedge clk);
    aid_valid <= 1'b0;
  endtask

  task automatic send_use(int ch, logic [BW-1:0] block);
    use_valid <= 1'b1;
    use_channel <= CW'(ch);
    use_block <= block;
    status_channel <= CW'(ch);
    @(posedge clk);
    use_valid <= 1'b0;
  endtask

  // The pending word applies from distance 0 up to 2^31 - 1 after its block
  task automatic test_edge();
    logic [BW-1:0] bases[4] = '{32'd9000, 32'h0000_0000, 32'h7FFF_FFFF, 32'hFFFF_FFF0};
    for (int i = 0; i < 4; i++) begin
      int ch = (5 * i + 1) % NUM_CH;
      logic [BW-1:0] b = bases[i];
      send_cmd(ch, `CPG_CMD_START, 4'h1);
      send_aid(ch, 4'hC, b);
      send_use(ch, b - 32'd1);
      send_use(ch, b + 32'h8000_0000);
      send_use(ch, b + 32'h8000_0001);
      send_use(ch, b - 32'h8000_0000);
      send_use(ch, b + 32'h7FFF_FFFF);
      send_use(ch, b);
      edge_count++;
      send_aid(ch, 4'h2, b);
      send_use(ch, b);
      edge_count++;
      send_aid(ch, 4'h4, b + 32'd7);
      send_use(ch, b + 32'd6);
      send_use(ch, b + 32'd7);
      edge_count++;
    end
  endtask

  // A second aid replaces the first before it takes effect, and START or STOP
  // clear a pending word
  task automatic test_replace();
    int ch = NUM_CH - 1;
    send_cmd(ch, `CPG_CMD_START, 4'h0);
    send_aid(ch, 4'h8, 32'd100);
    send_aid(ch, 4'h9, 32'd120);
    send_use(ch, 32'd100);
    send_use(ch, 32'd119);
    send_use(ch, 32'd120);
    send_use(ch, 32'd121);
    send_aid(ch, 4'hA, 32'd200);
    send_cmd(ch, `CPG_CMD_START, 4'h3);
    send_use(ch, 32'd250);
    send_aid(ch, 4'hB, 32'd300);
    send_cmd(ch, `CPG_CMD_MODE, 4'h5);
    send_cmd(ch, `CPG_CMD_NONE, 4'h5);
    send_use(ch, 32'd300);
    send_aid(ch, 4'hD, 32'd400);
    send_cmd(ch, `CPG_CMD_STOP, 4'h5);
    send_use(ch, 32'd400);
    send_aid(ch, 4'hE, 32'd500);
    time_break <= 1'b1;
    @(posedge clk);
    time_break <= 1'b0;
    send_use(ch, 32'd500);

    // a use and an aid, a use and a START in one cycle
    send_cmd(0, `CPG_CMD_START, 4'h1);
    send_aid(0, 4'h2, 32'd10);
    use_valid   <= 1'b1;
    use_channel <= 0;
    use_block   <= 32'd10;
    aid_valid   <= 1'b1;
    aid_channel <= 0;
    aid_word    <= 4'h4;
    aid_block   <= 32'd20;
    @(posedge clk);
    aid_valid <= 1'b0;
    use_block <= 32'd20;
    cmd_valid   <= 1'b1;
    cmd_channel <= 0;
    cmd_kind    <= `CPG_CMD_START;
    cmd_aiding  <= 4'h7;
    @(posedge clk);
    idle_inputs();
    send_use(0, 32'd20);
    repeat (2) @(posedge clk);
  endtask

  // Random traffic on a few channels so that requests meet often
  task automatic test_random(int cycles_to_run);
    logic [BW-1:0] base = $urandom;
    int span = NUM_CH + 4;
    for (int i = 0; i < cycles_to_run; i++) begin
      int hot = $urandom_range(0, 2);
      logic [BW-1:0] near = base + $urandom_range(0, 40) - 20;
      cmd_valid <= ($urandom_range(0, 99) < 8);
      cmd_channel <= CW'((hot == 0) ? $urandom_range(0, span) : $urandom_range(0, 2));
      cmd_kind <= 2'($urandom_range(0, 3));
      cmd_aiding <= AW'($urandom);
      aid_valid <= ($urandom_range(0, 99) < 20);
      aid_channel <= CW'((hot == 1) ? $urandom_range(0, span) : $urandom_range(0, 2));
      aid_word <= AW'($urandom);
      aid_block <= ($urandom_range(0, 9) == 0) ? near + 32'h8000_0000 : near;
      use_valid <= ($urandom_range(0, 99) < 50);
      use_channel <= CW'((hot == 2) ? $urandom_range(0, span) : $urandom_range(0, 2));
      use_block <= ($urandom_range(
          0, 19
      ) == 0) ? base + 32'h7FFF_FFF0 + $urandom_range(
          0, 31
      ) : near;
      time_break <= ($urandom_range(0, 999) == 0);
      status_channel <= CW'($urandom_range(0, 63));
      if ($urandom_range(0, 3) == 0) base = base + 1;
      @(posedge clk);
      if ($urandom_range(0, 4999) == 0) do_reset();
    end
    idle_inputs();
    repeat (2) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    cycles = 0;
    errors = 0;
    use_checks = 0;
    status_checks = 0;
    applied_count = 0;
    edge_count = 0;
    status_channel = '0;
    cmd_channel = '0;
    cmd_kind = '0;
    cmd_aiding = '0;
    aid_channel = '0;
    aid_word = '0;
    aid_block = '0;
    use_channel = '0;
    use_block = '0;
    do_reset();

    if (test_name == "directed") begin
      test_edge();
      test_replace();
      if (applied_count < 14) begin
        errors++;
        $error("only %0d pending words applied", applied_count);
      end
    end else if (test_name == "random") begin
      test_random(60000);
      if (applied_count < 1000) begin
        errors++;
        $error("only %0d pending words applied", applied_count);
      end
    end else begin
      errors++;
      $error("unknown test %s", test_name);
    end

    $display("uses checked %0d, status reads %0d, pending words applied %0d", use_checks,
             status_checks, applied_count);
    if (errors == 0 && use_checks > 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule

module tb_loop_aiding_l1l5;
  tb_loop_aiding #(.NUM_CH(36)) u_tb ();
endmodule
