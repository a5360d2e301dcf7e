// Carry-select add and carry-save step, included in module bodies

// The upper half is formed for both carries out of the lower one, so no carry
// runs through all 64 bits.
function [63:0] add_split;
  input [63:0] a;
  input [63:0] b;
  input carry;
  reg [32:0] low;
  reg [31:0] high_0;
  reg [31:0] high_1;
  begin
    low       = {1'b0, a[31:0]} + {1'b0, b[31:0]} + {32'd0, carry};
    high_0    = a[63:32] + b[63:32];
    high_1    = a[63:32] + b[63:32] + 32'd1;
    add_split = {low[32] ? high_1 : high_0, low[31:0]};
  end
endfunction

// Three words reduced to a carry word and a save word of the same sum, the
// carry word in the upper half of the result
function [127:0] save_carry;
  input [63:0] a;
  input [63:0] b;
  input [63:0] c;
  reg [62:0] majority;
  begin
    majority   = (a[62:0] & b[62:0]) | (a[62:0] & c[62:0]) | (b[62:0] & c[62:0]);
    save_carry = {majority, 1'b0, a ^ b ^ c};
  end
endfunction
