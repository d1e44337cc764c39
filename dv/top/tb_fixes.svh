  // tests of the fixes made after the release review
  task automatic run_fix_test(string name, output bit handled);
    handled = 0;
  endtask
