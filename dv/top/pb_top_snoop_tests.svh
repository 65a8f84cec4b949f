  // Snoop rule tests of the top-level testbench, part of pb_top_tests

  // Tests of this group
  function bit snoop_test(string test_name);
    return 0;
  endfunction

  // Dispatch within the group
  task run_snoop_test();
  endtask
