// AGC tests across frame gaps

  function automatic bit agc_setup();
    return 1'b0;
  endfunction

  function automatic bit agc_owns();
    return 1'b0;
  endfunction

  task automatic run_agc_test();
  endtask
