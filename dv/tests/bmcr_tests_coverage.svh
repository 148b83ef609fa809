// directed tests for cover points that no other test reaches

// commit_rate3: the commit check refuses a RATE of 3, and the stream keeps its configuration
task automatic test_commit_rate3();
  stream_cfg_t cfg;
  watchdog_cycles = 64'd2_000_000;
  stream_cfg[0] = stream_on(2, Rate48k, 0, 200, 0, 30, 250_000);
  errors_model.reset();
  errors_bringup(0);

  cfg = stream_on(2, Rate48k, 1000, 100, 0, 30, 250_000);
  cfg.rate = bmcr_rate_e'(2'd3);
  errors_shadow(1, cfg);
  errors_commit(1, "rate 3");
  check(errors_model.commit_refused[1], "model: a RATE of 3 passes the commit check");
  errors_expect_state(1, StDisabled, "after a refused rate");
  errors_read(stream_reg(1, RegCfg), "shadow with a RATE of 3");

  cfg.rate = Rate48k;
  errors_shadow(1, cfg);
  errors_commit(1, "the same stream at 48 kHz");
  errors_expect_state(1, StWaiting, "after an accepted commit");
endtask

task automatic tests_coverage_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "commit_rate3": test_commit_rate3();
    default: found = 1'b0;
  endcase
endtask
