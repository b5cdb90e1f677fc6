// Report EVM against the equalized points

  function automatic bit evm_report_setup();
    return 1'b0;
  endfunction

  function automatic bit evm_report_owns();
    return 1'b0;
  endfunction

  task automatic run_evm_report_test();
  endtask
