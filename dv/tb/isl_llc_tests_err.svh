// Error injection, log and counter tests

  task automatic run_err_test(string name, output bit known_test);
    known_test = 1'b0;
  endtask
