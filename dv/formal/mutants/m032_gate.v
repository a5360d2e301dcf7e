// Secondary-code word index of the search slot NCO, with the wider zero pad of mutant M032
module sec_word_expr (
    input  [10:0] state_sec,
    output [ 7:0] sec_word
);
  localparam XW = 11;
  localparam WA = 8;

  assign sec_word = {{(WA + XW + 6) {1'b0}}, state_sec[XW-1:6]};
endmodule
