// Carry-select add for the search slot's modules, included in their bodies

// The upper half is formed for both carries out of the lower one, so no carry
// runs through all 64 bits. Bit 64 of the result is the carry out.
function [64:0] add_split;
  input [63:0] a;
  input [63:0] b;
  input carry;
  reg [32:0] low;
  reg [32:0] high_0;
  reg [32:0] high_1;
  begin
    low       = {1'b0, a[31:0]} + {1'b0, b[31:0]} + {32'd0, carry};
    high_0    = {1'b0, a[63:32]} + {1'b0, b[63:32]};
    high_1    = {1'b0, a[63:32]} + {1'b0, b[63:32]} + 33'd1;
    add_split = {low[32] ? high_1 : high_0, low[31:0]};
  end
endfunction
