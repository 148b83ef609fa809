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

// packet_kinds: a gap, a late packet, a duplicate, a short packet, an overrun and a jump on each
// resampled stream in turn, every register against the model
task automatic test_packet_kinds();
  watchdog_cycles = 64'd8_000_000;
  for (int unsigned s = 0; s < NumStreams; s++) begin
    stream_cfg[s] = stream_on(2, Rate48k, 400 * s, 192, 48, 6, 1_000_000);
    talker_cfg[s] = talker_default(PayloadCode, 6, 32'(rng.next()));
    port_mode[s]  = PortUnchecked;
  end
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  start_talkers(1'b0);
  wait_us(1600.0);
  errors_expect_ingress("start-up");
  errors_clear_all();

  for (int unsigned s = 1; s < NumStreams; s++) begin
    errors_fault(s, FaultSkip, 0);
    errors_wait_packets(s, 4);
    errors_fault(s, FaultLate, 3_000_000);
    errors_wait_packets(s, 4);
    errors_fault(s, FaultRepeat, 0);
    errors_wait_packets(s, 4);
    errors_fault(s, FaultTruncate, 1);
    errors_wait_packets(s, 4);

    // a jump short of the ring depth that runs past the tail plus the depth
    talker_next[s] = talker_next[s] + 150;
    errors_wait_packets(s, 2);
    talker_next[s] = talker_next[s] + 1000;
    errors_wait_packets(s, 4);
    errors_expect_ingress($sformatf("after the faults on stream %0d", s));
  end

  wait_us(1500.0);
  errors_expect_ingress("at the end");
  for (int unsigned s = 1; s < NumStreams; s++) begin
    check(errors_model.events[s][bmcr_model_pkg::EventLate] &&
              errors_model.events[s][bmcr_model_pkg::EventMissing] &&
              errors_model.events[s][bmcr_model_pkg::EventDiscont] &&
              errors_model.events[s][bmcr_model_pkg::EventMalformed] &&
              errors_model.events[s][bmcr_model_pkg::EventOverrun], $sformatf(
          "model: stream %0d events 0x%02h, not every packet kind", s, errors_model.events[s]));
  end
  stop_talkers();
endtask

// fill_waits: gaps on the reference while three resampled streams at full channel count keep
// the jitter-buffer port busy with tap reads, so zero-fill writes wait for idle cycles
localparam int unsigned FillWaitsChannels = 16;
localparam int unsigned FillWaitsDepth = 192;

bit fill_waits_watch;
int unsigned fill_waits_cycles;
int unsigned fill_waits_writes;
bit fill_waits_words[int unsigned];

`ifndef BMCR_NETLIST
always @(posedge clk) begin
  if (fill_waits_watch && dut.jb_wr_valid === 1'b1 && dut.jb_wr.fill === 1'b1) begin
    if (dut.jb_wr_ready === 1'b1) begin
      fill_waits_writes++;
      fill_waits_words[int'(dut.jb_wr.addr)] = 1'b1;
      check(dut.jb_wr.data === '0, $sformatf(
            "zero-fill write to word %0d carries 0x%06h", dut.jb_wr.addr, dut.jb_wr.data));
      check(int'(dut.jb_wr.addr) < FillWaitsChannels * FillWaitsDepth, $sformatf(
            "zero-fill write to word %0d, outside the reference's rings", dut.jb_wr.addr));
    end else begin
      fill_waits_cycles++;
    end
  end
end
`endif

task automatic test_fill_waits();
  watchdog_cycles = 64'd2_500_000;
  for (int unsigned s = 0; s < NumStreams; s++) begin
    stream_cfg[s] = stream_on(
        FillWaitsChannels,
        Rate48k,
        FillWaitsChannels * FillWaitsDepth * s,
        FillWaitsDepth,
        48,
        6,
        1_000_000
    );
    talker_cfg[s] = talker_default(PayloadCode, 6, 32'(rng.next()));
    port_mode[s] = PortUnchecked;
  end
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  start_talkers(1'b0);
  wait_us(1200.0);
  errors_expect_ingress("start-up");
  errors_clear_all();
  fill_waits_cycles = 0;
  fill_waits_writes = 0;
  fill_waits_words.delete();
  fill_waits_watch = 1'b1;

  // a one-packet gap, then a two-packet gap far enough on to ramp on its own
  errors_fault(0, FaultSkip, 0);
  errors_wait_packets(0, 8);
  errors_fault(0, FaultSkip, 0);
  errors_fault(0, FaultSkip, 0);
  errors_wait_packets(0, 3);
  wait_us(1000.0);

  check(errors_model.missing_count[0] == 2, $sformatf(
        "model counted %0d gaps, expected 2", errors_model.missing_count[0]));
  errors_expect_ingress("after gaps under load");

  // every missing word is written once as zero, whether or not it waited
  fill_waits_watch = 1'b0;
  check(
      fill_waits_writes == 3 * 6 * FillWaitsChannels && fill_waits_words.num() == fill_waits_writes,
      $sformatf(
      "%0d zero-fill writes granted to %0d words, expected %0d",
      fill_waits_writes,
      fill_waits_words.num(),
      3 * 6 * FillWaitsChannels
      ));
  check(fill_waits_cycles > 0, "no zero-fill write waited for the jitter-buffer port");
  note($sformatf(
       "fill_waits: %0d zero-fill writes, %0d cycles waiting", fill_waits_writes, fill_waits_cycles
       ));

  check(errors_check_playout(0, 0, codec_log[0].size(), 1'b1, 1'b0, 1'b1, "fill_waits") == 1,
        "fill_waits: the reference does not play one unbroken run");
  stop_talkers();
endtask

task automatic tests_coverage_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "commit_rate3": test_commit_rate3();
    "packet_kinds": test_packet_kinds();
    "fill_waits": test_fill_waits();
    default: found = 1'b0;
  endcase
endtask
