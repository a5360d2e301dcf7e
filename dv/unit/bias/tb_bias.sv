// Runs the DLL settling check at zero and small Doppler on the model's correlator
module tb_bias;

  string  root;
  integer status;

  initial begin
    root   = `__FILE__;
    root   = root.substr(0, root.len() - 25);
    status = $system({"python3 ", root, "/dv/unit/bias/bias_zero_doppler.py"});
    if (status == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "code-bias check near zero Doppler failed (%0d)", status);
    end
  end

endmodule
