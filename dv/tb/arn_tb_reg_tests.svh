  // Tests of this group, included in the test class

  task run_reg_test(string test_name, output bit found);
    found = 1'b0;
  endtask
