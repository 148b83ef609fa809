// path tests: bringup, ref_bypass, resample_ratio1, full_load, mixed_rates

// fill levels seen over APB while a test runs
bit fill_watch_run;
real fill_min[NumStreams];
real fill_max[NumStreams];
real ratio_min[NumStreams];
real ratio_max[NumStreams];

task automatic fill_watch(real period_us);
  logic [31:0] data;
  real level;
  foreach (fill_min[s]) begin
    fill_min[s]  = 1.0e9;
    fill_max[s]  = -1.0e9;
    ratio_min[s] = 1.0e9;
    ratio_max[s] = -1.0e9;
  end
  fill_watch_run = 1'b1;
  while (fill_watch_run) begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (stream_cfg[s].enable && (integ_aligned[s] || model_aligned[s])) begin
        apb_read(stream_reg(s, RegFill), data);
        level = real'($signed(data)) / 65536.0;
        if (level < fill_min[s]) fill_min[s] = level;
        if (level > fill_max[s]) fill_max[s] = level;
        apb_read(stream_reg(s, RegRatio), data);
        level = real'($signed(data)) / 4294.967296;
        if (level < ratio_min[s]) ratio_min[s] = level;
        if (level > ratio_max[s]) ratio_max[s] = level;
      end
    end
    wait_us(period_us);
  end
endtask

task automatic fill_report();
  fill_watch_run = 1'b0;
  for (int unsigned s = 0; s < NumStreams; s++) begin
    if (stream_cfg[s].enable) begin
      note($sformatf(
           "stream %0d: FILL %0.2f to %0.2f samples (target %0d), RATIO %0.3f to %0.3f ppm",
           s,
           fill_min[s],
           fill_max[s],
           stream_cfg[s].fill_target,
           ratio_min[s],
           ratio_max[s]
           ));
    end
  end
endtask

task automatic coefficient_readback(int unsigned count);
  logic [31:0] low;
  logic [31:0] high;
  logic [CoefWordW-1:0] expected;
  int unsigned addr;
  for (int unsigned i = 0; i < count; i++) begin
    addr = i == 0 ? 0 : i == 1 ? 4095 : rng.below(4096);
    expected = bmcr_resampler_model_pkg::get_word(addr);
    apb_write(RegCoefIndex, 32'(addr));
    apb_read(RegCoefDataLo, low);
    apb_read(RegCoefDataHi, high);
    check({high[7:0], low} === expected, $sformatf(
          "coefficient %0d reads 0x%010h, loaded 0x%010h", addr, {high[7:0], low}, expected));
    apb_expect(RegCoefIndex, 32'((addr + 1) % 4096), 32'hFFF, "after a read-back");
  end
endtask

// common run: talkers, start-up without events, steady run, clean end
task automatic run_path(bit cluster, int unsigned frames);
  start_talkers(cluster);
  wait_checked(RampFrames + 8);
  expect_clean("after start-up");
  clear_events();
  wait_checked(frames);
  expect_clean("at the end");
  expect_played(frames);
  stop_talkers();
endtask

task automatic test_bringup();
  watchdog_cycles = 64'd3_000_000;
  stream_cfg[0] = stream_on(4, Rate48k, 0, 192, 48, 6, 250_000);
  talker_cfg[0] = talker_default(PayloadCode, 6, 32'(rng.next()));
  port_mode[0] = PortIntegrity;
  for (int unsigned s = 1; s < NumStreams; s++) port_mode[s] = PortSilent;
  apb_expect(RegId, IdValue, '1, "ID");
  bringup(0);
  coefficient_readback(10);
  for (int unsigned s = 0; s < NumStreams; s++) begin
    apb_expect(stream_reg(s, RegCfg), cfg_word(stream_cfg[s]), '1, "CFG shadow");
    apb_expect(stream_reg(s, RegDepth), 32'(stream_cfg[s].depth), '1, "DEPTH shadow");
  end
  run_path(1'b0, 60);
endtask

task automatic test_ref_bypass();
  watchdog_cycles = 64'd5_000_000;
  stream_cfg[0] = stream_on(16, Rate48k, 0, 192, 48, 6, 250_000);
  talker_cfg[0] = talker_default(PayloadCode, 6, 32'(rng.next()));
  talker_cfg[0].jitter_ns = 20_000.0;
  talker_cfg[0].drift_ppm = -20.0;
  synth_set_ppm(100.0);
  port_mode[0] = PortIntegrity;
  for (int unsigned s = 1; s < NumStreams; s++) port_mode[s] = PortSilent;
  bringup(0);
  run_path(1'b0, 300);
endtask

task automatic test_resample_ratio1();
  watchdog_cycles = 64'd4_000_000;
  stream_cfg[0] = stream_on(16, Rate48k, 0, 192, 48, 6, 250_000);
  stream_cfg[1] = stream_on(16, Rate48k, 3072, 192, 48, 6, 250_000);
  stream_cfg[2] = stream_on(8, Rate48k, 6144, 192, 48, 6, 250_000);
  stream_cfg[3] = stream_on(2, Rate48k, 9216, 192, 48, 6, 250_000);
  talker_cfg[0] = talker_default(PayloadCode, 6, 32'(rng.next()));
  talker_cfg[1] = talker_default(PayloadRandom, 6, 32'(rng.next()));
  talker_cfg[2] = talker_default(PayloadTone, 6, 32'(rng.next()));
  talker_cfg[3] = talker_default(PayloadRandom, 6, 32'(rng.next()));
  port_mode[0] = PortIntegrity;
  for (int unsigned s = 1; s < NumStreams; s++) port_mode[s] = PortModel;
  // the servo loop stays open, so talkers and synthesizer keep exactly one rate
  synth_follow = 1'b0;
  model_ratio_bound_ppm = 100.0;
  bringup(0);
  fork
    fill_watch(100.0);
  join_none
  run_path(1'b0, 150);
  fill_report();
endtask

task automatic test_full_load();
  watchdog_cycles = 64'd5_000_000;
  for (int unsigned s = 0; s < NumStreams; s++) begin
    stream_cfg[s] = stream_on(16, Rate48k, 3072 * s, 192, 56, 6, 400_000);
    talker_cfg[s] = talker_default(s == 0 ? PayloadCode : PayloadRandom, 6, 32'(rng.next()));
    talker_cfg[s].jitter_ns = 0.0;
    talker_cfg[s].transit_ns = 300_000.0;
    port_mode[s] = s == 0 ? PortIntegrity : PortModel;
  end
  talker_cfg[0].drift_ppm = 30.0;
  talker_cfg[1].drift_ppm = -50.0;
  talker_cfg[2].drift_ppm = 50.0;
  talker_cfg[1].burst = 2;
  talker_cfg[3].burst = 2;
  axis_gap_percent = 25;
  bringup(0);
  fork
    fill_watch(50.0);
  join_none
  start_talkers(1'b1);
  wait_checked(RampFrames + 8);
  expect_clean("after start-up");
  clear_events();
  bmcr_budget_pkg::start();
  wait_checked(250);
  bmcr_budget_pkg::stop();
  expect_clean("at the end");
  expect_played(250);
  stop_talkers();
  fill_report();
  review_budget_report();
endtask

task automatic test_mixed_rates();
  watchdog_cycles = 64'd4_000_000;
  stream_cfg[0] = stream_on(8, Rate96k, 0, 256, 48, 12, 250_000);
  stream_cfg[1] = stream_on(4, Rate192k, 2048, 256, 72, 24, 250_000);
  stream_cfg[2] = stream_on(8, Rate96k, 3072, 256, 56, 12, 250_000);
  stream_cfg[3] = stream_on(16, Rate48k, 5120, 192, 48, 6, 250_000);
  talker_cfg[0] = talker_default(PayloadCode, 12, 32'(rng.next()));
  talker_cfg[1] = talker_default(PayloadRandom, 24, 32'(rng.next()));
  talker_cfg[2] = talker_default(PayloadTone, 12, 32'(rng.next()));
  talker_cfg[2].tone_hz = 5_000.0;
  talker_cfg[3] = talker_default(PayloadRandom, 6, 32'(rng.next()));
  port_mode[0] = PortIntegrity;
  for (int unsigned s = 1; s < NumStreams; s++) port_mode[s] = PortModel;
  bringup(0);
  fork
    fill_watch(100.0);
  join_none
  run_path(1'b0, 150);
  fill_report();
endtask
