// sources that pace the beats of their packets: paced_source_start, paced_reference_start

localparam int unsigned PacedStream = 1;
localparam int unsigned PacedChannels = 8;
localparam int unsigned PacedFrames = 6;
localparam int unsigned PacedDepth = 256;
localparam int unsigned PacedTarget = 64;
localparam int unsigned PacedBase = 1024;
localparam int unsigned PacedLatencyNs = 250_000;
localparam int unsigned PacedBeatPace = 990;
localparam int unsigned PacedReferencePace = 3900;
localparam int unsigned PacedLockCount = 4;
localparam int unsigned PacedPhases = 8;
localparam int unsigned PacedFillPackets = 4;
localparam int unsigned PacedStepFrames = 3;
localparam int unsigned PacedModelFrames = 40;
localparam real PacedGroupUs = 1.0e3 / 48.0;
localparam real PacedStartGroups = 2.0;
localparam real PacedPollUs = 0.5;
localparam real PacedMarginUs = 1.0;
localparam real PacedStartWaitUs = 1_000.0;
localparam real PacedAlignWaitUs = 3_000.0;
localparam real PacedSentWaitUs = 400.0;
localparam real PacedReadGroups = 3.0;
localparam real PacedFillLimit = 2.0;
localparam real PacedFillMatch = 0.01;
localparam real PacedRatioLimitPpm = 250.0;
localparam real PacedWindowUs = 2_000.0;
localparam logic [31:0] PacedStreamEvents = 32'h0FF;

// the nth packet of stream s that the driver finished from axis_sent[from] on, or null
function automatic bmcr_packet paced_sent(int unsigned s, int unsigned from, int unsigned nth);
  int unsigned count;
  count = 0;
  for (int unsigned i = from; i < axis_sent.size(); i++) begin
    if (axis_sent[i].stream == s) begin
      if (count == nth) return axis_sent[i];
      count++;
    end
  end
  return null;
endfunction

task automatic paced_wait_sent(int unsigned s, int unsigned from, int unsigned nth, string what,
                               output bmcr_packet packet);
  realtime since;
  since  = $realtime;
  packet = paced_sent(s, from, nth);
  while (packet == null && timing_us_since(since) < PacedSentWaitUs) begin
    wait_us(1.0);
    packet = paced_sent(s, from, nth);
  end
  check(packet != null, $sformatf("%s: packet %0d of stream %0d not sent within %0.0f us", what, nth,
                                  s, PacedSentWaitUs));
endtask

// a wait shorter than the time precision would be a #0, which the Verilator model refuses
task automatic paced_wait_local(logic [LocalTimeW-1:0] moment);
  real ahead_ns;
  ahead_ns = local_diff_ns(moment, local_at_now());
  if (ahead_ns > 1.0) wait_us(ahead_ns / 1000.0);
endtask

function automatic real paced_us_between(logic [LocalTimeW-1:0] first, logic [LocalTimeW-1:0] last);
  return local_diff_ns(last, first) / 1000.0;
endfunction

// frames from the capture of a packet's first frame to its first beat, which the talker's own
// wait for the packet's frames is part of
function automatic int paced_delay_frames(bmcr_packet packet, real transit_ns, real frame_ns);
  real delay_ns;
  delay_ns = local_diff_ns(packet.first_beat_time, ns_to_local(longint'(packet.pres_ns)) -
                           ns_to_local(longint'(transit_ns)));
  return $rtoi($floor(delay_ns / frame_ns + 0.5));
endfunction

function automatic void paced_model_reset(int unsigned p);
  model_aligned[p] = 1'b0;
  model_search[p] = 0;
  model_candidates[p].delete();
  model_confirmed[p] = 0;
  model_before[p].delete();
  model_failures[p] = 0;
  model_frames[p] = 0;
  model_kept_start[p].delete();
  model_kept_position[p].delete();
endfunction

// One start of the paced stream with its first beats at offset_us after a word-clock edge. The
// stream is committed again first, so it waits for data. STATE must read playing within two
// groups of the last beat of its first packet, and the port must follow the resampler model.
//
// FILL is read three groups after the last beat of each packet. It must equal the commit index
// after that packet minus the read position of one of the frames prepared in the two groups after
// the last beat, within 0.01 samples. A frame is prepared at the report of the period before its
// own, so these are the frames that start one to three periods after the last beat, and the read
// position of each is taken from the model's tracking of the port output. After the first reads
// the packets are delayed by three frames while their timestamps stay, which lowers the ring's
// level after each packet by three samples, so a held sample from before the delay no longer
// matches any candidate. FILL must also lie within 2 samples of the target, less the delay, and
// RATIO within 250 ppm of one, a quarter of its clamp.
task automatic paced_start_phase(int unsigned phase, real offset_us, output bit started);
  string what;
  logic [31:0] data;
  logic [LocalTimeW-1:0] first_done;
  logic [LocalTimeW-1:0] playing_at;
  logic [LocalTimeW-1:0] read_at;
  logic [LocalTimeW-1:0] edge_at;
  bmcr_packet packet;
  bmcr_packet packets[$];
  logic [31:0] fill_reads[$];
  real ratio_reads[$];
  realtime start;
  real frame_ns;
  real period_ns;
  real waited_us;
  real level;
  real expected;
  real closest;
  real phase_us;
  real fill_low[2];
  real fill_high[2];
  real ratio_low;
  real ratio_high;
  int unsigned sent_from;
  int unsigned pushed_from;
  int unsigned nth;
  int unsigned delayed;
  int unsigned matched_candidate[3];
  int unsigned candidates;
  int delay;
  int base_delay;
  real bound_us;
  logic [2:0] bound_state;
  bit playing;
  bit matched;
  logic [IndexW-1:0] commit;
  logic [PosW-1:0] position;

  what = $sformatf("paced_source_start phase %0d", phase);
  frame_ns = 1.0e9 / 48_000.0;
  period_ns = PacedGroupUs * 1000.0;
  started = 1'b0;

  // restart without data
  port_mode[PacedStream] = PortUnchecked;
  talker_delay_ns[PacedStream] = 0.0;
  apb_write(RegCommit, 32'd1 << PacedStream);
  repeat (3) @(posedge wclk);
  errors_expect_state(PacedStream, StWaiting, $sformatf("%s: after the commit", what));
  apb_read(RegStatus, data);
  check(data[TimingStatusLock], $sformatf("%s: STATUS.SERVO_LOCK 0 before the stream starts", what));
  paced_model_reset(PacedStream);
  talker_cfg[PacedStream].first_index = 32'(rng.next());
  talker_newest[PacedStream] = talker_cfg[PacedStream].first_index - 1;
  apb_write(stream_reg(PacedStream, RegEvents), EventsAll);

  // first beats at the phase
  @(posedge wclk);
  if (offset_us > 0.0) wait_us(offset_us);
  start = $realtime;
  sent_from = axis_sent.size();
  pushed_from = talker_packets[PacedStream];
  port_mode[PacedStream] = PortModel;
  talker_cfg[PacedStream].enable = 1'b1;
  fork
    talker_run(PacedStream, start);
    begin
      paced_wait_sent(PacedStream, sent_from, 0, what, packet);
      if (packet != null) begin
        first_done = packet.last_beat_time;
        edge_at = wclk_rise_times[$];
        foreach (wclk_rise_times[i])
          if (local_diff_ns(wclk_rise_times[i], packet.first_beat_time) <= 0.0)
            edge_at = wclk_rise_times[i];
        base_delay = paced_delay_frames(packet, talker_cfg[PacedStream].transit_ns, frame_ns);
        phase_us = paced_us_between(edge_at, packet.first_beat_time);
        if (phase_us > PacedGroupUs - PacedMarginUs) phase_us = phase_us - PacedGroupUs;
        note($sformatf("%s: first beat %0.3f us after a word-clock edge, last beat %0.1f us later",
                       what, phase_us, paced_us_between(packet.first_beat_time, first_done)));

        // playing within two groups of the first whole packet
        bound_us = PacedStartGroups * PacedGroupUs + PacedMarginUs;
        bound_state = 0;
        playing = 1'b0;
        do begin
          apb_read(stream_reg(PacedStream, RegState), data);
          read_at = local_at_now();
          waited_us = paced_us_between(first_done, read_at);
          playing = data[2:0] == 3'(StPlaying);
          if (waited_us <= bound_us) bound_state = data[2:0];
          if (playing) playing_at = read_at;
          else wait_us(PacedPollUs);
        end while (!playing && waited_us < PacedStartWaitUs);
        if (playing) waited_us = paced_us_between(first_done, playing_at);
        check(playing && waited_us <= bound_us, $sformatf(
              "%s: STATE of stream %0d reads %0d %0.1f us after the last beat of its first packet, and %s, expected 3 (playing) within %0.1f us",
              what, PacedStream, bound_state, bound_us,
              playing ? $sformatf("3 first at %0.1f us", waited_us) :
                        $sformatf("still %0d at %0.0f us", data[2:0], waited_us), bound_us));
        if (playing)
          note($sformatf("%s: STATE reads playing %0.1f us after the first whole packet", what,
                         waited_us));
        started = playing;
      end

      // the model follows the port
      if (started) begin
        apb_write(stream_reg(PacedStream, RegEvents), EventsAll);
        while (!model_aligned[PacedStream] && paced_us_between(first_done, local_at_now()) <
               PacedAlignWaitUs)
          wait_us(5.0);
        check(model_aligned[PacedStream], $sformatf(
              "%s: port %0d output never followed the resampler model within %0.0f us", what,
              PacedStream, PacedAlignWaitUs));
        started = model_aligned[PacedStream];
      end

      // FILL and RATIO after each packet, then after the delay
      if (started) begin
        nth = 0;
        while (paced_sent(PacedStream, sent_from, nth) != null) nth++;
        delayed = 0;
        while (delayed < PacedFillPackets) begin
          paced_wait_sent(PacedStream, sent_from, nth, what, packet);
          if (packet == null) break;
          paced_wait_local(local_add_ns(packet.last_beat_time, PacedReadGroups * period_ns));
          apb_read(stream_reg(PacedStream, RegFill), data);
          fill_reads.push_back(data);
          apb_read(stream_reg(PacedStream, RegRatio), data);
          ratio_reads.push_back(real'($signed(data)) / 4294.967296);
          packets.push_back(packet);
          if (paced_delay_frames(packet, talker_cfg[PacedStream].transit_ns, frame_ns) > base_delay)
            delayed++;
          if (packets.size() == PacedFillPackets)
            talker_delay_ns[PacedStream] = real'(PacedStepFrames) * frame_ns;
          nth++;
        end
        repeat (2) @(posedge wclk);
        expect_events(PacedStream, '0, PacedStreamEvents, $sformatf("%s: while playing", what));
        check(model_frames[PacedStream] >= PacedModelFrames && model_failures[PacedStream] == 0,
              $sformatf("%s: port %0d %0d frames follow the model with %0d failures, expected %0d and none",
                        what, PacedStream, model_frames[PacedStream], model_failures[PacedStream],
                        PacedModelFrames));
      end
      port_mode[PacedStream] = PortUnchecked;
      talker_cfg[PacedStream].enable = 1'b0;
    end
  join

  // the last packet leaves the driver
  while (paced_sent(PacedStream, sent_from, talker_packets[PacedStream] - pushed_from - 1) == null)
    wait_us(1.0);
  repeat (2) @(posedge wclk);
  if (!started) return;

  // each read against the frames prepared after its packet
  foreach (matched_candidate[i]) matched_candidate[i] = 0;
  foreach (fill_low[i]) begin
    fill_low[i]  = 1.0e9;
    fill_high[i] = -1.0e9;
  end
  ratio_low  = 1.0e9;
  ratio_high = -1.0e9;
  foreach (packets[k]) begin
    delay = paced_delay_frames(packets[k], talker_cfg[PacedStream].transit_ns, frame_ns) -
        base_delay;
    level = real'($signed(fill_reads[k])) / 65536.0;
    commit = packets[k].first_index + IndexW'(packets[k].frames);
    if (level < fill_low[delay>0]) fill_low[delay>0] = level;
    if (level > fill_high[delay>0]) fill_high[delay>0] = level;
    if (ratio_reads[k] < ratio_low) ratio_low = ratio_reads[k];
    if (ratio_reads[k] > ratio_high) ratio_high = ratio_reads[k];
    check(delay == 0 || delay == int'(PacedStepFrames), $sformatf(
          "%s: stimulus, packet at index %0d delayed by %0d frames", what, packets[k].first_index,
          delay));
    check(fill_reads[k] != '0 && timing_abs(
          level - real'(PacedTarget) + real'(delay)) <= PacedFillLimit, $sformatf(
          "%s: FILL %0.4f after the packet at index %0d (delayed %0d frames), expected within %0.1f of %0d",
          what, level, packets[k].first_index, delay, PacedFillLimit, int'(PacedTarget) - delay));
    check(timing_abs(ratio_reads[k]) <= PacedRatioLimitPpm, $sformatf(
          "%s: RATIO %0.3f ppm after the packet at index %0d, expected within %0.0f ppm", what,
          ratio_reads[k], packets[k].first_index, PacedRatioLimitPpm));
    matched = 1'b0;
    closest = 1.0e9;
    candidates = 0;
    foreach (model_kept_start[PacedStream][j]) begin
      waited_us = paced_us_between(packets[k].last_beat_time, model_kept_start[PacedStream][j]);
      if (waited_us < PacedGroupUs - PacedMarginUs ||
          waited_us > (PacedStartGroups + 1.0) * PacedGroupUs + PacedMarginUs)
        continue;
      position = model_kept_position[PacedStream][j];
      expected = real'($signed(commit - position[PosW-1:PosFracW])) -
          real'(position[PosFracW-1:0]) / 4294967296.0;
      if (timing_abs(level - expected) < timing_abs(closest)) closest = level - expected;
      if (!matched && timing_abs(level - expected) <= PacedFillMatch) begin
        matched = 1'b1;
        if (candidates < 3) matched_candidate[candidates]++;
      end
      candidates++;
    end
    check(candidates > 0, $sformatf("%s: no tracked frame of port %0d after the packet at index %0d", what,
                             PacedStream, packets[k].first_index));
    check(matched || candidates == 0, $sformatf(
          "%s: FILL %0.4f after the packet at index %0d (delayed %0d frames) is %0.4f from the nearest ring level of the %0d frames prepared after it",
          what, level, packets[k].first_index, delay, closest, candidates));
  end
  note($sformatf("%s: %0d FILL reads matched the first, second and third frame after their packet %0d, %0d and %0d times",
                 what, packets.size(), matched_candidate[0], matched_candidate[1],
                 matched_candidate[2]));
  note($sformatf("%s: FILL %0.4f to %0.4f before the delay and %0.4f to %0.4f after it, RATIO %0.3f to %0.3f ppm, %0d frames follow the model",
                 what, fill_low[0], fill_high[0], fill_low[1], fill_high[1], ratio_low, ratio_high,
                 model_frames[PacedStream]));
endtask

// paced_source_start: a resampled stream whose source presents the first beat of each 6-frame
// packet when it is due and every later beat 990 core cycles after the one before, so that its
// writes take 46,530 of the 48,000 cycles of a packet interval. The reference on stream 0 is
// locked and its packets go at full speed between those of the paced stream. The stream is
// started at eight phases of its packets spread over one word-clock period.
task automatic test_paced_source_start();
  bit started;
  int unsigned plays;
  real lock_us;
  logic [31:0] data;
  watchdog_cycles = 64'd40_000_000;
  timing_defaults();
  global_cfg.lock_count = 32'(PacedLockCount);
  timing_reference(0, 2, 0, 192, 48, PacedLatencyNs);
  stream_cfg[PacedStream] = stream_on(PacedChannels, Rate48k, PacedBase, PacedDepth, PacedTarget,
                                      PacedFrames, PacedLatencyNs);
  talker_cfg[PacedStream] = talker_default(PayloadRandom, PacedFrames, 32'(rng.next()));
  talker_cfg[PacedStream].enable = 1'b0;
  talker_cfg[PacedStream].jitter_ns = 0.0;
  talker_cfg[PacedStream].beat_pace = PacedBeatPace;
  port_mode[PacedStream] = PortUnchecked;
  model_keep[PacedStream] = 1'b1;
  timing_silent_rest();
  bringup(0);
  talkers_run = 1'b1;
  fork
    talker_run(0, $realtime);
    begin
      // reference locked first
      do begin
        apb_read(RegStatus, data);
        if (!data[TimingStatusLock]) wait_us(TimingPollUs);
      end while (!data[TimingStatusLock] && timing_us_since(timing_enable_at) < TimingLockLimitUs);
      lock_us = timing_us_since(timing_enable_at);
      check(data[TimingStatusLock], $sformatf(
            "paced_source_start: no STATUS.SERVO_LOCK within %0.0f us of the enable",
            TimingLockLimitUs));
      if (data[TimingStatusLock]) begin
        note($sformatf("paced_source_start: STATUS.SERVO_LOCK %0.1f us after the enable", lock_us));
        plays = 0;
        for (int unsigned phase = 0; phase < PacedPhases; phase++) begin
          paced_start_phase(phase, real'(phase) * PacedGroupUs / real'(PacedPhases), started);
          if (started) plays++;
        end
        note($sformatf("paced_source_start: stream %0d played at %0d of %0d phases", PacedStream,
                       plays, PacedPhases));
        expect_events(0, '0, TimingEventsClean, "paced_source_start: reference at the end");
        errors_expect_state(0, StPlaying, "paced_source_start: reference at the end");
        expect_played(100);
      end
      stop_talkers();
    end
  join
endtask

// One alignment of the paced reference. After the first, the reference's packets are moved by a
// network delay below one period so that their first beats come offset_us after a word-clock
// edge, and the stream is committed again between two packets, so that the next packet starts
// it. STATE must read playing within one group after the due time plus CODEC_LATENCY of that
// packet, the port must reach full level on the index due at its departure within half a frame,
// and over window_us the lock must hold and every sample must leave within 100 ns of its due
// time plus CODEC_LATENCY.
task automatic paced_reference_phase(int unsigned phase, bit restart, real offset_us, real base_us,
                                     real window_us);
  string what;
  logic [31:0] data;
  logic [LocalTimeW-1:0] due_at;
  logic [LocalTimeW-1:0] playing_at;
  logic [LocalTimeW-1:0] edge_at;
  bmcr_packet packet;
  realtime since;
  real late_us;
  real lock_us;
  real delay_us;
  real phase_us;
  int unsigned sent_from;
  int unsigned losses;
  bit playing;
  bit locked;

  what = restart ? $sformatf("paced_reference_start phase %0d", phase) :
      "paced_reference_start from the enable";
  sent_from = 0;

  // packets moved to the phase, then a restart between two of them
  if (restart) begin
    delay_us = offset_us - base_us;
    delay_us = delay_us - PacedGroupUs * $floor(delay_us / PacedGroupUs);
    talker_delay_ns[0] = delay_us * 1000.0;
    sent_from = axis_sent.size();
    paced_wait_sent(0, sent_from, 2, what, packet);
    port_mode[0] = PortUnchecked;
    sent_from = axis_sent.size();
    paced_wait_sent(0, sent_from, 0, what, packet);
    apb_write(RegCommit, 32'h1);
    sent_from = axis_sent.size();
    @(posedge wclk);
    apb_read(stream_reg(0, RegState), data);
    check(data[2:0] != 3'(StPlaying), $sformatf(
          "%s: STATE of the reference reads 3 (playing) one period after its restart", what));

    // the groups produced before the restart have left
    repeat (2) @(posedge wclk);
    integ_aligned[0] = 1'b0;
    integ_before[0].delete();
    integ_frames[0] = 0;
    port_mode[0] = PortIntegrity;
  end

  // playing by the due time of the first packet
  paced_wait_sent(0, sent_from, 0, what, packet);
  if (packet == null) return;
  edge_at = wclk_rise_times[$];
  foreach (wclk_rise_times[i])
    if (local_diff_ns(wclk_rise_times[i], packet.first_beat_time) <= 0.0) edge_at = wclk_rise_times[i];
  phase_us = paced_us_between(edge_at, packet.first_beat_time);
  due_at = ns_to_local(longint'(packet.pres_ns) + longint'(stream_cfg[0].latency_ns) +
                       longint'($signed(global_cfg.codec_latency_ns)));
  note($sformatf("%s: first beat %0.3f us after a word-clock edge, beats over %0.1f us, due %0.1f us after the last beat",
                 what, phase_us, paced_us_between(packet.first_beat_time, packet.last_beat_time),
                 paced_us_between(packet.last_beat_time, due_at)));
  playing = 1'b0;
  do begin
    apb_read(stream_reg(0, RegState), data);
    playing = data[2:0] == 3'(StPlaying);
    playing_at = local_at_now();
    if (!playing) wait_us(PacedPollUs);
  end while (!playing && paced_us_between(due_at, playing_at) < PacedStartWaitUs);
  late_us = paced_us_between(due_at, playing_at);
  check(playing && late_us <= PacedGroupUs + PacedMarginUs, $sformatf(
        "%s: STATE of the reference reads %0d %0.1f us after the due time of its first packet, expected 3 (playing) within %0.1f us",
        what, data[2:0], late_us, PacedGroupUs + PacedMarginUs));
  if (!playing) return;

  // full level on the due index
  since = $realtime;
  while (!integ_aligned[0] && timing_us_since(since) < PacedAlignWaitUs) wait_us(5.0);
  check(integ_aligned[0], $sformatf("%s: the reference did not reach full level within %0.0f us",
                                    what, PacedAlignWaitUs));

  // lock within the bound of the lock tests, or held through a restart
  locked = 1'b0;
  do begin
    apb_read(RegStatus, data);
    locked = data[TimingStatusLock];
    if (!locked && !restart) wait_us(TimingPollUs);
  end while (!locked && !restart && timing_us_since(timing_enable_at) < TimingLockLimitUs);
  lock_us = timing_us_since(timing_enable_at);
  if (restart) check(locked, $sformatf("%s: STATUS.SERVO_LOCK 0 after the realignment", what));
  else begin
    check(locked, $sformatf("%s: no STATUS.SERVO_LOCK within %0.0f us of the enable", what,
                            TimingLockLimitUs));
    if (locked) note($sformatf("%s: STATUS.SERVO_LOCK %0.1f us after the enable", what, lock_us));
  end
  if (!locked || !integ_aligned[0]) return;

  // departures with the lock held
  timing_window_open(0);
  since  = $realtime;
  losses = 0;
  while (timing_us_since(since) < window_us) begin
    apb_read(RegStatus, data);
    if (!data[TimingStatusLock]) losses++;
    wait_us(TimingPollUs);
  end
  check(losses == 0, $sformatf("%s: STATUS.SERVO_LOCK read 0 %0d times in %0.0f us", what, losses,
                               window_us));
  void'(timing_window_close(0, what));
endtask

// paced_reference_start: the reference stream's source presents the first beat of each
// 2-channel 6-frame packet when it is due and every later beat 3,900 core cycles after the one
// before, so its writes cover 42,900 of the 48,000 cycles of a packet interval. From the enable
// at the reset loop registers it must align and lock within the 20 ms of the lock tests and play
// every sample within 100 ns of its due time for 2 ms. It is then committed again with its first
// beats at eight phases spread over one word-clock period, and must align again each time with
// the lock held.
task automatic test_paced_reference_start();
  bmcr_packet packet;
  logic [LocalTimeW-1:0] edge_at;
  real base_us;
  watchdog_cycles = 64'd40_000_000;
  timing_defaults();
  timing_reference(0, 2, 0, 192, 48, PacedLatencyNs);
  talker_cfg[0].beat_pace = PacedReferencePace;
  talker_cfg[0].jitter_ns = 0.0;
  timing_silent_rest();
  bringup(0);
  talkers_run = 1'b1;
  fork
    talker_run(0, $realtime + rng.uniform() * 125_000.0 * SimPerLocalNs);
    begin
      paced_reference_phase(0, 1'b0, 0.0, 0.0, PacedWindowUs);

      // phase of the undelayed packets
      packet = axis_sent[$];
      edge_at = wclk_rise_times[$];
      foreach (wclk_rise_times[i])
        if (local_diff_ns(wclk_rise_times[i], packet.first_beat_time) <= 0.0)
          edge_at = wclk_rise_times[i];
      base_us = paced_us_between(edge_at, packet.first_beat_time);
      for (int unsigned phase = 0; phase < PacedPhases; phase++)
        paced_reference_phase(phase, 1'b1, real'(phase) * PacedGroupUs / real'(PacedPhases), base_us,
                              PacedWindowUs / 2.0);
      timing_expect_clean("paced_reference_start: at the end");
      expect_played(20);
      stop_talkers();
    end
  join
endtask

task automatic tests_paced_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "paced_source_start": test_paced_source_start();
    "paced_reference_start": test_paced_reference_start();
    default: found = 1'b0;
  endcase
endtask
