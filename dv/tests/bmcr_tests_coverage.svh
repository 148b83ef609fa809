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

// ref_switch_old_ramps: the old reference has too little look-ahead to go on in place, so it
// ramps down, restarts behind its commit index and ramps up
localparam int unsigned RampLookAheadLimit = 32 + 6;
localparam int unsigned RampStartFrames = 20;
localparam int RestartWindow = 96;

// a ramp frame is the sample at index, muted, either as played or as resampled at a zero fraction
function automatic bit ramp_frame_matches(int unsigned p, bmcr_codec_frame frame,
                                          logic [IndexW-1:0] index, int unsigned shift);
  bit resampled;
  if (timing_hist_matches(p, frame, index, shift)) return 1'b1;
  resampled = 1'b1;
  for (int unsigned c = 0; c < stream_cfg[p].channels; c++) begin
    if (frame.sample(c) != mute(model_output(p, c, index), shift)) resampled = 1'b0;
  end
  return resampled;
endfunction

// The ratio can move during the ramp up, so x carries a fraction. As in the position tracker,
// the position nearest to the prediction whose muted outputs match on every channel is taken.
function automatic bit ramp_track(int unsigned p, bmcr_codec_frame frame, int unsigned shift,
                                  inout logic [PosW-1:0] position, inout longint step);
  logic [PosW-1:0] predicted;
  logic [PosW-1:0] candidate;
  bit good;
  predicted = position + (PosW'(1) << PosFracW) + PosW'(step);
  for (int d = 0; d <= TrackWindow; d++) begin
    for (int sign = 0; sign < 2; sign++) begin
      if (d == 0 && sign == 1) continue;
      candidate = sign == 0 ? predicted + PosW'(d * TrackUnit) : predicted - PosW'(d * TrackUnit);
      good = 1'b1;
      for (int unsigned c = 0; c < stream_cfg[p].channels && good; c++) begin
        good = frame.sample(c) == mute(
            model_output(p, c, candidate[PosW-1:PosFracW], candidate[PosFracW-1:0]), shift);
      end
      if (good) begin
        step = longint'(candidate - position) - (longint'(1) << PosFracW);
        position = candidate;
        return 1'b1;
      end
    end
  end
  position = predicted;
  return 1'b0;
endfunction

task automatic test_ref_switch_old_ramps();
  localparam string What = "ref_switch_old_ramps";
  real took_us;
  real relock_us;
  real worst_before;
  real worst_after;
  real lag_ns;
  real fill;
  realtime switched;
  realtime deadline;
  int unsigned falls;
  int unsigned log_from;
  int unsigned look_ahead;
  int unsigned full_frames;
  int unsigned ramp_frames;
  int unsigned silent_frames;
  int unsigned k;
  int unsigned up_frames;
  int restart_shift;
  bit restart_found;
  logic [IndexW-1:0] next;
  logic [IndexW-1:0] index;
  logic [IndexW-1:0] restart_x;
  logic [IndexW-1:0] x;
  logic [PosW-1:0] position;
  longint step;
  logic [31:0] data;
  bmcr_codec_frame frame;
  watchdog_cycles = 64'd20_000_000;
  timing_defaults();

  // Old reference: 24 frames of latency, so under 32 + PACKET_FRAMES samples lie ahead of its
  // read index. Its samples lie between 2^20 and 2^22, so a frame at a mute shift of 23 or more
  // is zero whatever the draw, and the frame that restarts it is silent.
  timing_reference(0, 8, 0, 112, 40, 500_000);
  talker_cfg[0].payload = PayloadPositive;
  port_mode[0] = PortUnchecked;

  // new reference: resampled behind its timestamps, since its fill target exceeds its delay
  timing_resampled(1, 8, 1024, PayloadRandom, 40.0);
  stream_cfg[1].depth = 112;
  stream_cfg[1].fill_target = 40;
  timing_silent_rest();
  synth_set_ppm(-50.0);
  timing_hist_start(0);
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, What, took_us);
  timing_hist_open(0);
  wait_us(1_000.0);
  worst_before = timing_hist_close(0, "before the change");
  check(timing_hist_failures[0] == 0, "stream 0 skipped or repeated a sample before the change");
  check(model_aligned[1] && model_failures[1] == 0, "stream 1 not resampled before the change");
  lag_ns = departure_error_ns(1, codec_log[1][$], model_position[1][PosW-1:PosFracW]);
  check(lag_ns > 5.0e8 / 48_000.0, "stream 1 does not play behind its timestamps");
  clear_events();
  timing_clear_irq_status();

  // checkers follow the change
  falls = timing_lock_fall.size();
  timing_hist_catch_up();
  timing_hist_on[0] = 1'b0;
  log_from = timing_hist_seen[0];
  next = timing_hist_next[0];
  look_ahead = 32'(talker_newest[0] + IndexW'(1) - next);
  note($sformatf("%s: at most %0d samples ahead of the old reference's read index", What, look_ahead
       ));
  check(look_ahead < RampLookAheadLimit, $sformatf(
        "stimulus: %0d samples ahead of the old reference, not under %0d",
        look_ahead,
        RampLookAheadLimit
        ));
  port_mode[0] = PortUnchecked;
  port_mode[1] = PortUnchecked;
  timing_hist_start(1);
  apb_write(RegCtrl, {26'd0, 2'd1, 4'd1});
  apb_write(RegCommit, 32'h10);
  switched = $realtime;
  note($sformatf("%s: reference select 1 committed", What));
  fork
    timing_event_watch(1, 4000.0, "new reference");
    timing_event_watch(0, 4000.0, "old reference");
  join_none

  // old reference ramps down and restarts, read back from the log once the restart is over
  wait_us(3_000.0);

  // full level up to the group boundary, then one mute step per frame down to silence
  k = log_from;
  index = next;
  full_frames = 0;
  while (k < codec_log[0].size() && timing_hist_matches(
      0, codec_log[0][k], index, 0
  )) begin
    full_frames++;
    index++;
    k++;
  end
  ramp_frames = 0;
  for (int unsigned shift = 1; shift <= MuteShift && k < codec_log[0].size(); shift++) begin
    frame = codec_log[0][k];
    if (!ramp_frame_matches(0, frame, index, shift)) begin
      fail($sformatf(
           "port 0 frame %0d: slot 0 0x%06h, expected index %0d at mute shift %0d (0x%06h)",
           frame.number,
           frame.sample(
               0
           ),
           index,
           shift,
           mute(
               history_get(0, 0, index), shift
           )
           ));
      break;
    end
    ramp_frames++;
    index++;
    k++;
  end
  silent_frames = 0;
  while (k < codec_log[0].size() && timing_frame_silent(
      codec_log[0][k]
  )) begin
    silent_frames++;
    k++;
  end
  note($sformatf(
       "port 0: %0d full-level frames after the commit, %0d ramp frames, then %0d silent",
       full_frames,
       ramp_frames,
       silent_frames
       ));
  check(full_frames <= RampStartFrames, $sformatf(
        "port 0: %0d full-level frames after the commit, the ramp starts late", full_frames));
  check(ramp_frames == MuteShift, $sformatf(
        "port 0: ramp down over %0d frames, expected %0d", ramp_frames, MuteShift));

  // The first frame heard again is a ramp step of the resampler at a whole x. Its shift and x
  // are searched for, and each later frame must be one step louder at x + 1.
  restart_found = 1'b0;
  restart_shift = 0;
  if (k + 1 < codec_log[0].size()) begin
    for (int shift = MuteShift - 1; shift >= 1 && !restart_found; shift--) begin
      for (int d = -RestartWindow; d <= RestartWindow && !restart_found; d++) begin
        restart_x = index + IndexW'(d);
        if (ramp_frame_matches(
                0, codec_log[0][k], restart_x, shift
            ) && ramp_frame_matches(
                0, codec_log[0][k+1], restart_x + 1, shift - 1
            )) begin
          restart_found = 1'b1;
          restart_shift = shift;
        end
      end
    end
  end
  check(restart_found, $sformatf(
        "port 0 frame %0d: the restart is no mute step of the resampler at a whole x near %0d",
        k < codec_log[0].size() ? codec_log[0][k].number : 0,
        index
        ));
  if (!restart_found) begin
    stop_talkers();
    return;
  end
  position = {restart_x, 32'd0};
  step = 0;
  up_frames = 1;
  k++;
  for (int shift = restart_shift - 1; shift >= 1 && k < codec_log[0].size(); shift--) begin
    frame = codec_log[0][k];
    if (!ramp_track(0, frame, shift, position, step)) begin
      fail($sformatf(
           "port 0 frame %0d: slot 0 0x%06h, no read position near x = %0d matches at mute shift %0d (0x%06h there)",
           frame.number,
           frame.sample(
               0
           ),
           position[PosW-1:PosFracW],
           shift,
           mute(
               model_output(0, 0, position[PosW-1:PosFracW], position[PosFracW-1:0]), shift
           )
           ));
      break;
    end
    up_frames++;
    k++;
  end
  x = position[PosW-1:PosFracW] + IndexW'(1);
  check(up_frames == restart_shift, $sformatf(
        "port 0: %0d of %0d ramp-up frames follow the resampler", up_frames, restart_shift));

  // silence and audible steps together span the ramp up from a shift of 24
  check(
      restart_shift + silent_frames >= MuteShift - 1 && restart_shift + silent_frames <= MuteShift,
      $sformatf(
      "port 0: %0d silent frames before the ramp step at shift %0d, not a ramp from %0d",
      silent_frames,
      restart_shift,
      MuteShift
      ));
  note($sformatf(
       "port 0: restarted %0d samples from where the ramp down ended, at x = %0d for the shift 24 frame",
       $signed(
           x - IndexW'(MuteShift) - index
       ),
       x - IndexW'(MuteShift)
       ));

  // full level from here on, handed to the tracker, which follows the ratio as it moves
  model_position[0] = position;
  model_step[0] = step;
  model_step_min[0] = 0;
  model_step_max[0] = 0;
  model_failures[0] = 0;
  model_aligned[0] = 1'b1;
  while (k < codec_log[0].size()) begin
    if (!model_track(0, codec_log[0][k])) model_failures[0]++;
    model_frames[0]++;
    k++;
  end
  check(model_failures[0] == 0, $sformatf(
        "port 0: %0d frames after the ramp up are off the resampler model", model_failures[0]));
  port_mode[0] = PortModel;

  // FILL reads zero until the restarted stream records its first measurement
  deadline = $realtime + TimingFirstRecordUs * 1000.0 * SimPerLocalNs;
  data = '0;
  while (data == '0 && $realtime < deadline) begin
    apb_read(stream_reg(0, RegFill), data);
    if (data == '0) wait_us(TimingPollUs);
  end
  check(data != '0, "port 0: FILL still zero after the restart");
  fill = real'($signed(data)) / 65536.0;
  note($sformatf("port 0: FILL %0.3f after the restart, target %0d", fill, stream_cfg[0].fill_target
       ));
  check(timing_abs(fill - real'(stream_cfg[0].fill_target)) <= 8.0, $sformatf(
        "port 0: FILL %0.3f after the restart, expected the target %0d within a packet",
        fill,
        stream_cfg[0].fill_target
        ));

  // new reference relocks and plays every sample
  deadline = switched + 2000.0 * 1000.0 * SimPerLocalNs;
  while (timing_lock_fall.size() == falls && $realtime < deadline) wait_us(TimingPollUs);
  check(timing_lock_fall.size() > falls, "lock kept through the change of reference");
  timing_wait_lock(switched, TimingLockLimitUs, $sformatf("%s relock", What), relock_us);
  check(timing_ref_active == 2'd1, $sformatf("STATUS.REF_ACTIVE %0d", timing_ref_active));
  check(timing_hist_aligned[1], "stream 1 does not play as the reference");
  timing_hist_open(1);
  wait_us(1_000.0);
  worst_after = timing_hist_close(1, "new reference after relock");
  check(timing_hist_failures[1] == 0, "new reference skipped or repeated a sample");
  check(model_failures[0] == 0, "port 0 slipped after the restart");
  for (int unsigned s = 0; s < 2; s++) expect_events(s, '0, 32'hFF, "after the change");
  expect_played(100);
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf(
       "figure %s relock %0.1f us, departure %0.1f ns before and %0.1f ns after",
       What,
       relock_us,
       worst_before,
       worst_after
       ));
endtask

task automatic tests_coverage_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "commit_rate3": test_commit_rate3();
    "packet_kinds": test_packet_kinds();
    "fill_waits": test_fill_waits();
    "ref_switch_old_ramps": test_ref_switch_old_ramps();
    default: found = 1'b0;
  endcase
endtask
