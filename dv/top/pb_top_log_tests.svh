  // Log resizing tests of the top-level testbench, part of pb_top_tests

  // Tests of this group
  function bit log_test(string test_name);
    return 0;
  endfunction

  // Dispatch within the group
  task run_log_test();
  endtask
