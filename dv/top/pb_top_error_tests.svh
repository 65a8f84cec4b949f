  // Error log tests of the top-level testbench, part of pb_top_tests

  // Tests of this group
  function bit error_test(string test_name);
    return 0;
  endfunction

  // Dispatch within the group
  task run_error_test();
  endtask
