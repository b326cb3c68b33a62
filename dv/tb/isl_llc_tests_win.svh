// Window and maintenance tests

  task automatic run_win_test(string name, output bit known_test);
    known_test = 1'b0;
  endtask
