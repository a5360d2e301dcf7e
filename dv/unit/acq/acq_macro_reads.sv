// Fails the run if a macro of the acquisition unit was never read
module acq_macro_reads (
    input clk,
    input read
);

  longint reads = 0;

  always @(posedge clk) begin
    if (read === 1'b1) reads <= reads + 1;
  end

  final begin
    if (reads == 0) $error("%m: macro never read");
  end

endmodule
