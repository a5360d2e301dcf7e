// Runs the reference model's self-test and writes the lane and search cases
module tb_model;

  string  root;
  integer status;

  initial begin
    root   = `__FILE__;
    root   = root.substr(0, root.len() - 19);
    status = $system({"PYTHONPATH=", root, "/dv/model python3 -m cpg_model selftest"});
    if (status == 0)
      status = $system(
          {"PYTHONPATH=", root, "/dv/model python3 -m cpg_model lane-cases --out lane"}
      );
    if (status == 0)
      status = $system({"PYTHONPATH=", root, "/dv/model python3 -m cpg_model acq-cases --out acq"});
    if (status == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "model self-test failed (%0d)", status);
    end
  end

endmodule
