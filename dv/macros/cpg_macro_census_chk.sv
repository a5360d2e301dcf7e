// Checks that the RAM wrappers took the macro path
// Bound into the testbench top. The plusarg macro_models gives the number of
// macro instances the build must hold.
module cpg_macro_census_chk;

  initial begin
    int expected;
    #1;
    foreach (cpg_macro_census::by_name[name]) begin
      $display("macro models: %0d x %s", cpg_macro_census::by_name[name], name);
    end
    $display("macro models: %0d instances", cpg_macro_census::instances);
    if (!$value$plusargs("macro_models=%d", expected)) begin
      $error("macro models: no +macro_models given");
    end else if (cpg_macro_census::instances != expected) begin
      $error("macro models: %0d instances, expected %0d", cpg_macro_census::instances, expected);
    end
  end

endmodule
