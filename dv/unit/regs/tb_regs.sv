// Compiles the register header check with the host C compiler
module tb_regs;

  string  root;
  integer status;

  initial begin
    root   = `__FILE__;
    root   = root.substr(0, root.len() - 25);
    status = $system({"cc -std=c99 -Wall -Werror -fsyntax-only -I", root, "/include ",
                      root, "/dv/unit/regs/check_regs.c"});
    if (status == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL");
      $fatal(1, "register header check failed (%0d)", status);
    end
  end

endmodule
