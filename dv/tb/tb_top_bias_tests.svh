// Code-bias tests of tb_top, included inside the module

  // Zero Doppler, channels started 0.1 chip ahead of the truth with a 40 Hz DLL.
  // The model's check fails the run if a channel has not pulled in by the end of
  // the scenario's settling records, and reports the mean error after them.
  task automatic test_bias_pull;
    check_options = " --bias-limit 0.01";
    test_track("bias_pull");
  endtask
