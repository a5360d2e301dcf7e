// Runs the open-loop NCO precision check of the prediction integration
module tb_nco_precision;

  string  root;
  integer status;

  initial begin
    root   = `__FILE__;
    root   = root.substr(0, root.len() - 33);
    status = $system({"python3 ", root, "/dv/unit/nco/precision.py --seconds 1"});
    if (status == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "NCO precision check failed (%0d)", status);
    end
  end

endmodule
