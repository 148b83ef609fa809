  task automatic tests_timing_run(input string name, output bit found);
    found = 1'b0;
  endtask
