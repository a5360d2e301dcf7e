// Clock, random load windows and the end-of-run check of every agent
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  initial begin
    integer total_cycles;
    integer total_errors;
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = 40000;
    total_errors = 0;
    window_base = 0;
    for (cycles = 0; cycles < total_cycles; cycles++) begin
      if (cycles % 500 == 0) begin
        busy_pct = $urandom_range(10, 100);
        window_base = $urandom_range(0, 32767);
      end
      @(posedge clk);
    end
    for (int i = 0; i < AGENTS; i++) begin
      $display("agent %0d: reads %0d, checked %0d", i, reads[i], checked[i]);
      total_errors += errors[i];
      if (checked[i] < total_cycles / 4) begin
        $error("agent %0d: only %0d checked cycles", i, checked[i]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL");
    end
    $finish;
  end
