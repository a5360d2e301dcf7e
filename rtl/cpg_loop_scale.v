// Block scaling of a few signed values so the largest magnitude lands near 2^20
module cpg_loop_scale #(
    parameter COUNT = 2,
    parameter IN_W  = 41
) (
    input                   clk,
    input  [COUNT*IN_W-1:0] values,
    output [  COUNT*24-1:0] scaled
);

  localparam TARGET = 20;

  // Stage 1: magnitudes and leading one
  reg     [IN_W-1:0] magnitude_or;
  reg     [     6:0] top;
  integer            k;

  always @(*) begin
    magnitude_or = {IN_W{1'b0}};
    for (k = 0; k < COUNT; k = k + 1) begin
      magnitude_or = magnitude_or | (values[k*IN_W+IN_W-1] ? (~values[k*IN_W+:IN_W] + 1'b1) :
          values[k*IN_W+:IN_W]);
    end
    top = 7'd0;
    for (k = 0; k < IN_W; k = k + 1) begin
      if (magnitude_or[k]) begin
        top = k[6:0] + 7'd1;
      end
    end
  end

  reg [COUNT*IN_W-1:0] values_reg;
  reg [           6:0] top_reg;

  always @(posedge clk) begin
    values_reg <= values;
    top_reg    <= top;
  end

  // Stage 2: shift, right when the top bit lies above TARGET, left otherwise
  reg        [ COUNT*24-1:0] scaled_next;
  reg        [ COUNT*24-1:0] scaled_reg;
  reg signed [IN_W+TARGET:0] wide;

  always @(*) begin
    scaled_next = {COUNT * 24{1'b0}};
    for (k = 0; k < COUNT; k = k + 1) begin
      wide = {{(TARGET + 1) {values_reg[k*IN_W+IN_W-1]}}, values_reg[k*IN_W+:IN_W]};
      if (top_reg > TARGET + 1) begin
        wide = wide >>> (top_reg - (TARGET + 1));
      end else begin
        wide = wide <<< ((TARGET + 1) - top_reg);
      end
      scaled_next[k*24+:24] = wide[23:0];
    end
  end

  always @(posedge clk) begin
    scaled_reg <= scaled_next;
  end

  assign scaled = scaled_reg;

endmodule
