// Runs the short figures check of the mitigation chain on the reference model
module tb_mitloss;

  string  root;
  integer status;

  initial begin
    root   = `__FILE__;
    root   = root.substr(0, root.len() - 31);
    status = $system({"PYTHONPATH=", root, "/dv/model python3 -m cpg_model.mitloss check"});
    if (status == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "mitigation figures check failed (%0d)", status);
    end
  end

endmodule
