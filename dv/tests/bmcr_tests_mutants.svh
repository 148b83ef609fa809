// directed tests: stale_at_ring_depth, overrun_first_frame, gap_at_ring_depth, fill_register,
// runtime_commit, lost_group_skip, reset_edges, negative_gap_silence, fill_at_tap_window

localparam real MutantsFrameNs = 1.0e9 / 48_000.0;
localparam real MutantsSlackNs = 300.0;

// counters of one stream against expected values
task automatic mutants_expect_counts(int unsigned s, logic [31:0] late, logic [31:0] missing,
                                     logic [31:0] discont, string what);
  apb_expect(stream_reg(s, RegLateCount), late, '1, $sformatf("%s: LATE_COUNT", what));
  apb_expect(stream_reg(s, RegMissingCount), missing, '1, $sformatf("%s: MISSING_COUNT", what));
  apb_expect(stream_reg(s, RegDiscontCount), discont, '1, $sformatf("%s: DISCONT_COUNT", what));
endtask

// stream state seen over APB, from a forked poller
bit mutants_state_run;
int unsigned mutants_state_polls[NumStreams];
int unsigned mutants_state_seen[NumStreams][8];
bit mutants_state_playing[NumStreams];
int unsigned mutants_state_left[NumStreams];

task automatic mutants_state_watch(logic [NumStreams-1:0] streams, real period_us);
  logic [31:0] data;
  bmcr_stream_state_e state;
  foreach (mutants_state_polls[s]) begin
    mutants_state_polls[s] = 0;
    mutants_state_playing[s] = 1'b0;
    mutants_state_left[s] = 0;
    for (int unsigned k = 0; k < 8; k++) mutants_state_seen[s][k] = 0;
  end
  mutants_state_run = 1'b1;
  while (mutants_state_run) begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (!streams[s]) continue;
      apb_read(stream_reg(s, RegState), data);
      state = bmcr_stream_state_e'(data[2:0]);
      mutants_state_polls[s]++;
      mutants_state_seen[s][data[2:0]]++;
      if (state == StPlaying) mutants_state_playing[s] = 1'b1;
      else if (mutants_state_playing[s]) begin
        mutants_state_left[s]++;
        if (mutants_state_left[s] == 1)
          note($sformatf("stream %0d: STATE %0d after it played", s, data[2:0]));
      end
    end
    wait_us(period_us);
  end
endtask

// stale_at_ring_depth: d = -D is stale and d = -(D + 1) resynchronizes, both while the stream
// aligns (DISCONT either way) and while it plays (LATE against a resynchronization)
task automatic test_stale_at_ring_depth();
  logic [IndexW-1:0] next;
  logic [IndexW-1:0] start;
  logic [63:0] ahead;
  logic [63:0] base_ns;
  int unsigned depth;
  int unsigned sent;
  watchdog_cycles = 64'd3_000_000;
  depth = 100;
  stream_cfg[0] = stream_on(2, Rate48k, 0, depth, 0, 30, 250_000);
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = s == 0 ? PortUnchecked : PortSilent;
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();

  // timestamps far ahead keep the stream aligning, so no packet is late by index
  ahead = local_ns_now() + 64'd20_000_000;
  next  = 32'(rng.next());
  errors_send(errors_packet(0, next, 6, 2, ahead));
  next = next + 6;
  errors_send(errors_packet(0, next, 6, 2, ahead));
  next = next + 6;
  errors_expect_ingress("aligning start");
  wait_us(100.0);
  errors_expect_state(0, StAligning, "with timestamps far ahead");
  mutants_expect_counts(0, 0, 0, 0, "aligning start");

  // exactly D behind: dropped, the commit index stays, so the next packet in sequence is accepted
  errors_send(errors_packet(0, next - IndexW'(depth), 6, 2, ahead));
  check(errors_model.streams[0].commit_index == next, "model: d = -D moved the commit index");
  errors_expect_ingress("d = -D while aligning");
  mutants_expect_counts(0, 0, 0, 1, "d = -D while aligning");
  errors_send(errors_packet(0, next, 6, 2, ahead));
  next = next + 6;
  errors_expect_ingress("in sequence after d = -D");
  mutants_expect_counts(0, 0, 0, 1, "in sequence after d = -D");

  // D + 1 behind: the stream restarts there, so the packet after it in sequence needs no gap
  next = next - IndexW'(depth + 1);
  errors_send(errors_packet(0, next, 6, 2, ahead));
  next = next + 6;
  check(errors_model.streams[0].commit_index == next, "model: d = -(D + 1) did not restart");
  errors_expect_ingress("d = -(D + 1) while aligning");
  mutants_expect_counts(0, 0, 0, 2, "d = -(D + 1) while aligning");
  errors_send(errors_packet(0, next, 6, 2, ahead));
  next = next + 6;
  errors_expect_ingress("in sequence after d = -(D + 1)");
  mutants_expect_counts(0, 0, 0, 2, "in sequence after d = -(D + 1)");

  errors_clear_all();

  // a resynchronization to a stream in time, which then plays
  start   = next + 5000;
  base_ns = local_ns_now() + 64'd100_000;
  sent    = 0;
  errors_send_in_time(start, base_ns, sent, 90, 25);
  errors_expect_state(0, StPlaying, "in time");
  errors_clear_all();

  // exactly D behind the commit index while playing lies behind the horizon: late, not a restart
  @(posedge wclk);
  wait_us(4.0);
  check(errors_model.streams[0].commit_index == start + sent,
        "model: the commit index is not the end of the packets sent");
  errors_send(errors_packet(0, start + sent - IndexW'(depth), 6, 2, local_ns_now() + 64'd400_000));
  check(errors_model.streams[0].commit_index == start + sent,
        "model: d = -D while playing moved the commit index");
  errors_expect_ingress("d = -D while playing");
  mutants_expect_counts(0, 1, 0, 0, "d = -D while playing");
  errors_send_in_time(start, base_ns, sent, sent + 30, 25);
  errors_expect_ingress("in sequence after d = -D while playing");
  mutants_expect_counts(0, 1, 0, 0, "in sequence after d = -D while playing");
  errors_expect_state(0, StPlaying, "after d = -D while playing");
endtask

// overrun_first_frame: a packet whose own first frame is never committed queues no timestamp.
// Its presentation time lies frames off the stream's timeline, so a stored entry would reach the
// playout as a measurement far beyond half a frame and make the reference align again.
task automatic test_overrun_first_frame();
  logic [IndexW-1:0] start;
  logic [63:0] base_ns;
  logic [31:0] data;
  bmcr_packet packet;
  int unsigned sent;
  int unsigned gap;
  int unsigned first;
  int runs;
  watchdog_cycles = 64'd4_000_000;
  stream_cfg[0]   = stream_on(2, Rate48k, 0, 192, 0, 30, 250_000);
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = s == 0 ? PortUnchecked : PortSilent;
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  start   = 32'(rng.next());
  base_ns = local_ns_now() + 64'd60_000;
  sent    = 0;
  fork
    mutants_state_watch(4'b0001, 10.0);
  join_none
  errors_send_in_time(start, base_ns, sent, 12, 25);
  gap = 6;

  // gap, then a first frame cut short: every gap frame commits, the packet's own frame does not
  for (int unsigned round = 0; round < 3; round++) begin
    packet = errors_packet(0, start + sent + gap, 1, 2,
                           base_ns + 64'($rtoi(real'(sent + gap + 7) * MutantsFrameNs)));
    void'(packet.beats.pop_back());
    errors_send(packet);
    check(errors_model.streams[0].commit_index == start + sent + gap,
          "model: the gap before the cut frame is not committed");
    foreach (errors_model.streams[0].ts_queue[e]) begin
      check(errors_model.streams[0].ts_queue[e][TsIndexW+DueW-1:DueW] != packet.first_index[15:0],
            "model: the cut packet left a timestamp in the queue");
    end
    sent += gap;
    errors_send_in_time(start, base_ns, sent, sent + 60, 25);
  end
  errors_send_in_time(start, base_ns, sent, sent + 24, 25);
  wait_us(400.0);
  mutants_state_run = 1'b0;
  check(mutants_state_playing[0] && mutants_state_left[0] == 0, $sformatf(
        "overrun_first_frame: the reference left playing in %0d of %0d polls",
        mutants_state_left[0],
        mutants_state_polls[0]
        ));
  errors_expect_ingress("after the cut packets", 32'h01F);
  errors_expect_state(0, StPlaying, "after the cut packets");
  first = 0;
  runs  = errors_check_playout(0, 0, codec_log[0].size(), 1'b1, 1'b0, 1'b0, "overrun_first_frame");
  check(runs == 1, $sformatf("overrun_first_frame: %0d runs of the reference, expected 1", runs));
  apb_read(stream_reg(0, RegEvents), data);
  note($sformatf("overrun_first_frame: EVENTS 0x%03h", data));
endtask

// gap_at_ring_depth: while the stream aligns, d = D - 1 is a gap and d = D restarts; the packet
// after a long gap overwrites the oldest audio with no overrun
task automatic test_gap_at_ring_depth();
  logic [IndexW-1:0] next;
  logic [63:0] ahead;
  int unsigned depth;
  int unsigned gaps[5];
  watchdog_cycles = 64'd3_000_000;
  depth = 100;
  gaps = '{depth / 2, depth - 7, depth - 6, depth - 1, depth};
  stream_cfg[0] = stream_on(2, Rate48k, 0, depth, 0, 30, 250_000);
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = s == 0 ? PortUnchecked : PortSilent;
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  ahead = local_ns_now() + 64'd20_000_000;
  next  = 32'(rng.next());
  errors_send(errors_packet(0, next, 6, 2, ahead));
  next = next + 6;
  wait_us(100.0);
  errors_expect_state(0, StAligning, "with timestamps far ahead");
  foreach (gaps[g]) begin

    // a restart far ahead first, so that every case starts from one packet in the ring
    next = next + 5000;
    errors_send(errors_packet(0, next, 6, 2, ahead));
    next = next + 6;
    errors_clear_all();
    next = next + IndexW'(gaps[g]);
    errors_send(errors_packet(0, next, 6, 2, ahead));
    next = next + 6;
    errors_expect_ingress($sformatf("d = %0d with D = %0d while aligning", gaps[g], depth));
    errors_clear_all();
    errors_send(errors_packet(0, next, 6, 2, ahead));
    next = next + 6;
    errors_expect_ingress($sformatf("in sequence after d = %0d", gaps[g]));
  end
endtask

// end of the newest complete packet of a stream on the bus, in frames
function automatic logic [IndexW-1:0] mutants_sent_end(int unsigned s, output bit found);
  bmcr_packet packet;
  found = 1'b0;
  for (int i = axis_sent.size() - 1; i >= 0; i--) begin
    packet = axis_sent[i];
    if (packet.tuser_stream == StreamW'(s) && packet.stream == s && packet.channels > 0) begin
      found = 1'b1;
      return packet.first_index + IndexW'(packet.beats.size() / packet.channels);
    end
  end
  return '0;
endfunction

// read position of a port's playout as samples with 32 fraction bits: the frame on the wire
// (reference) or the last tracked one (resampled)
function automatic logic [PosW-1:0] mutants_played(int unsigned p, output bit valid);
  valid = 1'b0;
  if (port_mode[p] == PortIntegrity && integ_aligned[p] && integ_failures[p] == 0) begin
    valid = 1'b1;
    return {integ_next[p], 32'd0};
  end
  if (port_mode[p] == PortModel && model_aligned[p] && model_failures[p] == 0) begin
    valid = 1'b1;
    return model_position[p];
  end
  return '0;
endfunction

// One FILL read against the talker and the port: the commit index lies within a packet of the
// newest complete packet, and the read position within the group on the wire and the next
// group, which the scheduler may have produced already.
int unsigned mutants_fill_reads[NumStreams];
real mutants_fill_low[NumStreams];
real mutants_fill_high[NumStreams];

task automatic mutants_fill_sample(int unsigned s);
  logic [31:0] data;
  logic [IndexW-1:0] end_before;
  logic [IndexW-1:0] end_after;
  logic [PosW-1:0] played_before;
  logic [PosW-1:0] played_after;
  bit found_before;
  bit found_after;
  bit valid_before;
  bit valid_after;
  real fill;
  real low;
  real high;
  real lead;
  real packet;
  end_before = mutants_sent_end(s, found_before);
  played_before = mutants_played(s, valid_before);
  apb_read(stream_reg(s, RegFill), data);
  end_after = mutants_sent_end(s, found_after);
  played_after = mutants_played(s, valid_after);
  if (!(found_before && found_after && valid_before && valid_after)) return;
  fill = real'($signed(data)) / 65536.0;
  packet = real'(talker_cfg[s].frames);
  lead = real'(2 * frames_per_group(stream_cfg[s].rate) + 2);
  low = real'(int'(end_before - played_after[PosW-1:PosFracW])) -
      real'(played_after[PosFracW-1:0]) / 4294967296.0 - packet - lead;
  high = real'(int'(end_after - played_before[PosW-1:PosFracW])) -
      real'(played_before[PosFracW-1:0]) / 4294967296.0 + packet + 1.0;
  mutants_fill_reads[s]++;
  if (fill < mutants_fill_low[s]) mutants_fill_low[s] = fill;
  if (fill > mutants_fill_high[s]) mutants_fill_high[s] = fill;
  check(fill >= low && fill <= high, $sformatf(
        "stream %0d: FILL 0x%08h (%0.4f samples), expected %0.4f to %0.4f", s, data, fill, low, high
        ));
  if (port_mode[s] == PortIntegrity)
    check(data[15:0] == 0, $sformatf(
          "stream %0d: FILL 0x%08h of the reference has a fraction", s, data));
endtask

// fill_register: FILL of a reference and of resampled streams at three rates
task automatic test_fill_register();
  realtime stop;
  watchdog_cycles = 64'd5_000_000;
  stream_cfg[0] = stream_on(8, Rate96k, 0, 256, 48, 12, 250_000);
  stream_cfg[1] = stream_on(4, Rate192k, 2048, 256, 72, 24, 250_000);
  stream_cfg[2] = stream_on(8, Rate96k, 3072, 256, 56, 12, 250_000);
  stream_cfg[3] = stream_on(16, Rate48k, 5120, 192, 48, 6, 250_000);
  talker_cfg[0] = talker_default(PayloadCode, 12, 32'(rng.next()));
  talker_cfg[1] = talker_default(PayloadRandom, 24, 32'(rng.next()));
  talker_cfg[2] = talker_default(PayloadTone, 12, 32'(rng.next()));
  talker_cfg[2].tone_hz = 5_000.0;
  talker_cfg[3] = talker_default(PayloadRandom, 6, 32'(rng.next()));
  talker_cfg[1].drift_ppm = 40.0;
  talker_cfg[3].drift_ppm = -40.0;
  port_mode[0] = PortIntegrity;
  for (int unsigned s = 1; s < NumStreams; s++) port_mode[s] = PortModel;
  foreach (mutants_fill_reads[s]) begin
    mutants_fill_reads[s] = 0;
    mutants_fill_low[s]   = 1.0e9;
    mutants_fill_high[s]  = -1.0e9;
  end
  bringup(0);
  start_talkers(1'b0);
  wait_checked(RampFrames + 8);
  stop = $realtime + 3000.0 * 1000.0 * SimPerLocalNs;
  while ($realtime < stop) begin
    for (int unsigned s = 0; s < NumStreams; s++) mutants_fill_sample(s);
    wait_us(real'(rng.range(5, 40)));
  end
  for (int unsigned s = 0; s < NumStreams; s++) begin
    note($sformatf(
         "stream %0d: %0d FILL reads from %0.3f to %0.3f samples, target %0d",
         s,
         mutants_fill_reads[s],
         mutants_fill_low[s],
         mutants_fill_high[s],
         stream_cfg[s].fill_target
         ));
    check(mutants_fill_reads[s] >= 50, $sformatf(
          "stream %0d: only %0d FILL reads were checked", s, mutants_fill_reads[s]));
  end
  expect_played(100);
  stop_talkers();
endtask

// restart of the model check of one port, for a stream that starts again
function automatic void mutants_model_restart(int unsigned p);
  model_aligned[p] = 1'b0;
  model_candidates[p].delete();
  model_confirmed[p] = 0;
  model_search[p] = 0;
  model_failures[p] = 0;
  model_frames[p] = 0;
  model_before[p].delete();
endfunction

// runtime_commit: a COMMIT of a playing resampled stream with a new channel count and fill
// target sends that stream back to waiting at its next group boundary; it then plays the new
// configuration from its first packet, while the other streams play on undisturbed
task automatic test_runtime_commit();
  logic [31:0] data;
  realtime committed;
  realtime deadline;
  int unsigned frames_before[NumStreams];
  int unsigned waiting_polls;
  int unsigned playing_polls;
  real waited_us;
  real fill;
  bit waiting_seen;
  watchdog_cycles = 64'd6_000_000;
  stream_cfg[0] = stream_on(4, Rate48k, 0, 192, 48, 6, 250_000);
  stream_cfg[1] = stream_on(8, Rate48k, 1024, 192, 48, 6, 250_000);
  stream_cfg[2] = stream_on(8, Rate48k, 3072, 192, 48, 6, 250_000);
  talker_cfg[0] = talker_default(PayloadCode, 6, 32'(rng.next()));
  talker_cfg[1] = talker_default(PayloadRandom, 6, 32'(rng.next()));
  talker_cfg[2] = talker_default(PayloadRandom, 6, 32'(rng.next()));
  port_mode[0] = PortIntegrity;
  port_mode[1] = PortModel;
  port_mode[2] = PortModel;
  port_mode[3] = PortSilent;
  bringup(0);
  start_talkers(1'b0);
  wait_checked(RampFrames + 40);
  for (int unsigned s = 0; s < 3; s++) errors_expect_quiet(s, "before the commit");
  foreach (frames_before[p]) frames_before[p] = checked_frames(p);

  // the talker of stream 2 stops; the ring still holds its latency of audio at the commit
  port_mode[2] = PortUnchecked;
  talker_cfg[2].enable = 1'b0;
  wait_us(135.0);
  while (talker_queue[2].size() > 0) @(posedge clk);
  errors_expect_state(2, StPlaying, "when the commit is written");
  stream_cfg[2].channels = 4;
  stream_cfg[2].fill_target = 80;
  write_stream(2);
  apb_write(RegCommit, 32'h4);
  committed = $realtime;
  wait_commit_idle();
  apb_expect(stream_reg(2, RegEvents), 32'h0, 32'(1 << EvCommitError), "COMMIT_ERROR");
  apb_expect(stream_reg(2, RegCfg), cfg_word(stream_cfg[2]), '1, "CFG shadow after the commit");

  // back to waiting within a group and two word-clock periods, and no data means no play
  waiting_seen = 1'b0;
  waiting_polls = 0;
  playing_polls = 0;
  deadline = committed + 300.0 * 1000.0 * SimPerLocalNs;
  while ($realtime < deadline) begin
    apb_read(stream_reg(2, RegState), data);
    waited_us = ($realtime - committed) / SimPerLocalNs / 1000.0;
    if (data[2:0] == 3'(StWaiting)) begin
      if (!waiting_seen) note($sformatf("stream 2: waiting %0.1f us after the commit", waited_us));
      waiting_seen = 1'b1;
      waiting_polls++;
    end else begin
      check(!waiting_seen, $sformatf(
            "stream 2: STATE %0d after waiting, with no packet since the commit", data[2:0]));
      check(waited_us < 3.0 * MutantsFrameNs / 1000.0 + 5.0, $sformatf(
            "stream 2: STATE %0d %0.1f us after the commit, expected waiting", data[2:0], waited_us
            ));
      if (data[2:0] == 3'(StPlaying)) playing_polls++;
    end
    for (int unsigned s = 0; s < 2; s++) begin
      apb_read(stream_reg(s, RegState), data);
      check(data[2:0] == 3'(StPlaying), $sformatf(
            "stream %0d: STATE %0d while stream 2 restarts", s, data[2:0]));
    end
    wait_us(3.0);
  end
  check(waiting_seen, $sformatf(
        "stream 2: never waiting after its commit, playing in %0d polls", playing_polls));
  note($sformatf("stream 2: waiting in %0d polls, playing in %0d", waiting_polls, playing_polls));

  // port 2 carries silence while the stream waits
  for (int unsigned j = codec_log[2].size() - 8; j < codec_log[2].size(); j++) begin
    check(errors_frame_silent(codec_log[2][j]), $sformatf(
          "port 2 frame %0d: data while the stream waits", codec_log[2][j].number));
  end

  // the new configuration from a new talker
  mutants_model_restart(2);
  talker_cfg[2] = talker_default(PayloadRandom, 6, 32'(rng.next()));
  port_mode[2]  = PortModel;
  fork
    talker_run(2, $realtime);
  join_none
  wait_checked(100);
  check(model_aligned[2], "port 2: the restarted stream never follows the model");
  errors_expect_state(2, StPlaying, "after its restart");
  for (int unsigned k = 0; k < 8; k++) begin
    apb_read(stream_reg(2, RegFill), data);
    fill = real'($signed(data)) / 65536.0;
    check(
        fill >= real'(stream_cfg[2].fill_target) - 10.0 &&
              fill <= real'(stream_cfg[2].fill_target) + 10.0,
        $sformatf(
        "stream 2: FILL %0.3f after the restart, new fill target %0d",
        fill,
        stream_cfg[2].fill_target
        ));
    wait_us(real'(rng.range(10, 40)));
  end
  apb_expect(stream_reg(2, RegLateCount), '0, '1, "stream 2 LATE_COUNT after the restart");
  apb_expect(stream_reg(2, RegMissingCount), '0, '1, "stream 2 MISSING_COUNT after the restart");
  apb_expect(stream_reg(2, RegDiscontCount), '0, '1, "stream 2 DISCONT_COUNT after the restart");

  // the other streams played on
  for (int unsigned s = 0; s < 2; s++) begin
    errors_expect_quiet(s, "after the commit of stream 2");
    check(checked_frames(s) > frames_before[s] + 100, $sformatf(
          "port %0d: %0d checked frames during the restart of stream 2",
          s,
          checked_frames(
              s
          ) - frames_before[s]
          ));
  end
  check(integ_failures[0] == 0 && model_failures[1] == 0,
        "ports 0 and 1 lost their check during the restart of stream 2");
  stop_talkers();
endtask

// a second word-clock rise three bit clocks after a real one, so that the group produced for it
// cannot be ready
task automatic mutants_early_edge(output logic [LocalTimeW-1:0] real_edge);
  @(posedge wclk);
  real_edge = wclk_rise_times[$];
  @(negedge bclk);
  force wclk = 1'b0;
  repeat (2) @(negedge bclk);
  force wclk = 1'b1;
  wclk_rise_times.push_back(local_at_now());
  repeat (2) @(negedge bclk);
  release wclk;
endtask

// Frames of an integrity port from a log entry on: every full-level frame plays the index due
// at its departure, and silent frames are counted. Returns the number of audible frames.
function automatic int unsigned mutants_on_schedule(int unsigned p, int unsigned first, string what,
                                                    output int unsigned silent,
                                                    output int unsigned last_silent);
  bmcr_codec_frame frame;
  logic [IndexW-1:0] index;
  real error_ns;
  real limit_ns;
  int unsigned audible;
  int unsigned channels;
  bit full;
  channels = stream_cfg[p].channels;
  limit_ns = 5.0e8 / real'(rate_hz(stream_cfg[p].rate)) + MutantsSlackNs;
  audible = 0;
  silent = 0;
  last_silent = first;
  for (int unsigned j = first; j < codec_log[p].size(); j++) begin
    frame = codec_log[p][j];
    if (frame.bits != frame_bits(stream_cfg[p].rate)) continue;
    if (errors_frame_silent(frame)) begin
      silent++;
      last_silent = j;
      continue;
    end
    full = code_matches(frame.sample(0), p, 0);
    for (int unsigned c = 1; c < channels && full; c++) begin
      full = frame.sample(c) == sample_code(p, c, {16'd0, frame.sample(0) [15:0]}) ||
          frame.sample(c) [15:0] == frame.sample(0) [15:0] && code_matches(frame.sample(c), p, c);
    end
    check(full, $sformatf(
          "%s: port %0d frame %0d plays 0x%06h, not a full-level sample",
          what,
          p,
          frame.number,
          frame.sample(
              0
          )
          ));
    if (!full) continue;
    audible++;
    index = integ_full_index(p, frame.sample(0) [15:0]);
    error_ns = departure_error_ns(p, frame, index);
    check(error_ns <= limit_ns && error_ns >= -limit_ns, $sformatf(
          "%s: port %0d frame %0d plays index %0d %0.1f ns from its due time",
          what,
          p,
          frame.number,
          index,
          error_ns
          ));
  end
  return audible;
endfunction

// Frames of port p around an early edge three bit clocks after real_edge: the group in play
// restarts on the new alignment and plays all its frames, and the group at the next real edge
// plays the index after them, so the frames from the edge on play consecutive indices.
task automatic mutants_check_skip(int unsigned p, logic [LocalTimeW-1:0] real_edge, string what);
  logic [IndexW-1:0] last_index;
  logic [IndexW-1:0] expected;
  bmcr_codec_frame frame;
  int unsigned frames;
  int unsigned previous;
  int unsigned silent;
  int unsigned played;
  bit found;
  frames = frames_per_group(stream_cfg[p].rate);

  // the last full frame before the edge, which ends the group before the restarted one
  found = 1'b0;
  for (int j = codec_log[p].size() - 1; j >= 0; j--) begin
    frame = codec_log[p][j];
    if (local_diff_ns(
            frame.start, real_edge
        ) < 0.0 && frame.bits == frame_bits(
            stream_cfg[p].rate
        )) begin
      previous = j;
      found = 1'b1;
      break;
    end
  end
  check(found && code_matches(codec_log[p][previous].sample(0), p, 0), $sformatf(
        "%s: no full-level frame before the edge", what));
  if (!found) return;
  last_index = integ_full_index(p, codec_log[p][previous].sample(0) [15:0]);

  // the restarted group, then the group at the next real edge
  silent = 0;
  played = 0;
  expected = last_index + 1;
  // a frame cut short by the next edge still counts with the slots it sent whole
  for (int unsigned j = previous + 1; j < codec_log[p].size() && played < 2 * frames; j++) begin
    frame = codec_log[p][j];
    if (frame.bits < SlotBits) continue;
    if (errors_frame_silent(frame)) silent++;
    for (int unsigned c = 0; c < stream_cfg[p].channels && SlotBits * (c + 1) <= frame.bits; c++) begin
      check(frame.sample(c) == sample_code(p, c, expected), $sformatf(
            "%s: port %0d frame %0d slot %0d plays 0x%06h, expected index %0d (0x%06h)",
            what,
            p,
            frame.number,
            c,
            frame.sample(
                c
            ),
            expected,
            sample_code(
                p, c, expected
            )
            ));
    end
    played++;
    expected++;
  end
  check(played == 2 * frames && silent == 0, $sformatf(
        "%s: %0d full frames after the edge, %0d silent, expected %0d and none", what, played,
        silent, 2 * frames));
  note($sformatf("%s: index %0d before the edge, then %0d consecutive frames", what, last_index,
                 played));
endtask

// waits for STATUS.SERVO_LOCK, returning whether it came
task automatic mutants_wait_lock(real limit_us, output bit locked);
  logic [31:0] data;
  realtime deadline;
  deadline = $realtime + limit_us * 1000.0 * SimPerLocalNs;
  locked   = 1'b0;
  while (!locked && $realtime < deadline) begin
    apb_read(RegStatus, data);
    locked = data[1];
    if (!locked) wait_us(50.0);
  end
endtask

// lost_group_skip: at 192 kHz a second word-clock rise three bit clocks after a real one
// restarts the group in play, which plays all its frames, and the group at the next real edge
// plays the index after them, with no event. The edge is made while the servo is locked, since
// the extra period also gives one short period measure.
task automatic test_lost_group_skip();
  logic [LocalTimeW-1:0] real_edge;
  logic [31:0] data;
  int unsigned first;
  int unsigned silent;
  int unsigned last_silent;
  int unsigned audible;
  bit locked;
  watchdog_cycles = 64'd16_000_000;
  stream_cfg[0]   = stream_on(4, Rate192k, 0, 256, 48, 24, 250_000);
  talker_cfg[0]   = talker_default(PayloadCode, 24, 32'(rng.next()));
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = s == 0 ? PortUnchecked : PortSilent;
  bringup(0);
  start_talkers(1'b0);
  for (int unsigned round = 0; round < 1; round++) begin
    mutants_wait_lock(20_000.0, locked);
    check(locked, $sformatf("lost_group_skip: the servo does not lock before round %0d", round));
    if (!locked) break;
    first = errors_frame_after(0, ns_to_local(longint'(local_ns_now() - 64'd300_000)));
    audible = mutants_on_schedule(0, first, $sformatf("before lost group %0d", round), silent,
                                  last_silent);
    check(audible > 40 && silent == 0, $sformatf(
          "before lost group %0d: %0d audible and %0d silent frames", round, audible, silent));
    apb_write(stream_reg(0, RegEvents), EventsAll);
    mutants_early_edge(real_edge);
    wait_us(100.0);
    mutants_check_skip(0, real_edge, $sformatf("lost group %0d", round));
    apb_read(stream_reg(0, RegEvents), data);
    check(!data[EvGroupMissed] && !data[EvPortUnderrun], $sformatf(
          "lost group %0d: EVENTS 0x%03h after an edge that restarts the period in play", round,
          data));
  end
  stop_talkers();
endtask

// reset_edges: core resets released at several phases before a word-clock rise, each followed
// at once by the driver's bring-up of one reference and one-frame packets with a timestamp for
// every frame from the first rise on. The first edges after the reset must give no early
// period, so the reference aligns on the head due at its first departure, ramps up without a
// realignment and leaves every index on schedule.
task automatic test_reset_edges();
  logic [LocalTimeW-1:0] release_time;
  logic [IndexW-1:0] first_index;
  logic [63:0] first_due;
  bmcr_packet packet;
  bmcr_codec_frame frame;
  real lead_us[3];
  real error_ns;
  real limit_ns;
  int unsigned first;
  int unsigned audible;
  int unsigned full;
  int unsigned silent;
  int unsigned last_silent;
  int index_offset;
  int aligned;
  int k;
  bit fits;
  watchdog_cycles = 64'd8_000_000;
  lead_us = '{1.5, 6.0, 14.0};
  stream_cfg[0] = stream_on(2, Rate48k, 0, 192, 0, 1, 0);
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = s == 0 ? PortUnchecked : PortSilent;
  bringup(0);
  limit_ns = MutantsFrameNs / 2.0 + MutantsSlackNs;
  foreach (lead_us[r]) begin

    // reset released lead_us before a rise of the word clock
    @(posedge wclk);
    wait_us(MutantsFrameNs / 1000.0 - lead_us[r] - 1.0);
    core_reset(20);
    @(posedge clk);
    @(posedge clk);
    release_time = time_value;
    first = codec_log[0].size();

    // bring-up with the registers' reset values for the loops
    write_stream(0);
    apb_write(RegCtrl, 32'h1);

    // one-frame packets due from the first word-clock rise on, one per frame, so that a head
    // waits for whichever departure the first prediction gives
    first_index = 32'(rng.next());
    first_due   = local_ns_now() + 64'd3_000;
    for (int unsigned n = 0; n < 60; n++) begin
      packet = errors_packet(0, first_index + n, 1, 2,
                             first_due + 64'($rtoi(real'(n) * MutantsFrameNs)));
      talker_record(0, packet, 1, MutantsFrameNs);
      talker_queue[0].push_back(packet);
      if (n >= 20) wait_us(MutantsFrameNs / 1000.0);
    end
    wait_us(400.0);

    // every audible frame is a mute step of the index due at its departure
    audible = 0;
    full = 0;
    aligned = -1;
    for (int unsigned j = first; j < codec_log[0].size(); j++) begin
      frame = codec_log[0][j];
      if (frame.bits != BitsPerPeriod || errors_frame_silent(frame)) continue;
      if (local_diff_ns(frame.start, release_time) < 0.0) continue;
      error_ns = local_diff_ns(frame.start, ns_to_local(longint'(first_due))) -
          2.5 * bclk_period_ns();
      index_offset = $rtoi(error_ns / MutantsFrameNs + (error_ns < 0.0 ? -0.5 : 0.5));
      fits = 1'b0;
      for (k = 0; k < MuteShift && !fits; k++) begin
        fits = frame.sample(0) == mute(sample_code(0, 0, first_index + index_offset), k) &&
            frame.sample(1) == mute(sample_code(0, 1, first_index + index_offset), k);
      end
      check(fits, $sformatf(
            "reset %0d: port 0 frame %0d plays 0x%06h, no mute step of index %0d due at its departure",
            r,
            frame.number,
            frame.sample(
                0
            ),
            first_index + index_offset
            ));
      if (audible == 0) begin
        aligned = index_offset - (int'(MuteShift) - (k - 1));
        note($sformatf(
             "reset %0d: first audible frame %0.1f us after the release, index %0d at shift %0d",
             r,
             local_diff_ns(
                 frame.start, release_time
             ) / 1000.0,
             index_offset,
             k - 1
             ));
      end
      audible++;
      if (fits && k == 1) begin
        full++;
        error_ns = departure_error_ns(0, frame, first_index + index_offset);
        check(error_ns <= limit_ns && error_ns >= -limit_ns, $sformatf(
              "reset %0d: index %0d leaves %0.1f ns from its due time", r, index_offset, error_ns));
      end
    end
    check(audible > 0 && aligned >= 0, $sformatf(
          "reset %0d: the reference enters playing at index %0d", r, aligned));
    check(full >= 10, $sformatf("reset %0d: only %0d frames at full level", r, full));
    apb_read(stream_reg(0, RegState), packet.first_index);
    check(packet.first_index[2:0] == 3'(StPlaying), $sformatf(
          "reset %0d: STATE %0d at the end", r, packet.first_index[2:0]));
    stop_talkers();
  end
endtask

// the integrity code inverted, so that every sample is negative
function automatic logic [SampleW-1:0] mutants_negative(int unsigned s, int unsigned channel,
                                                        logic [IndexW-1:0] index);
  return ~sample_code(s, channel, index);
endfunction

// six-frame packets of the negative code for the first streams at the same indices, each sent
// lead_frames before its due time
task automatic mutants_send_negative(logic [IndexW-1:0] start, logic [63:0] base_ns,
                                     inout int unsigned sent, input int unsigned stop_at,
                                     input int unsigned lead_frames, input int unsigned streams = 2);
  bmcr_packet packet;
  logic [63:0] pres_ns;
  real frame_ns;
  frame_ns = 1.0e9 / real'(rate_hz(stream_cfg[0].rate));
  while (sent < stop_at) begin
    pres_ns = base_ns + 64'($rtoi(real'(sent) * frame_ns));
    if (local_ns_now() + 64'($rtoi(real'(lead_frames) * frame_ns)) >=
        pres_ns + 64'(stream_cfg[0].latency_ns)) begin
      for (int unsigned s = 0; s < streams; s++) begin
        packet = errors_packet(s, start + sent, 6, 2, pres_ns);
        foreach (packet.beats[b]) packet.beats[b] = ~packet.beats[b];
        errors_send(packet);
      end
      sent += 6;
    end else begin
      wait_us(frame_ns / 1000.0);
    end
  end
endtask

// mute shift at which a frame plays the negative code of an index, -1 when none fits
function automatic int mutants_negative_shift(bmcr_codec_frame frame, logic [IndexW-1:0] index);
  bit fits;
  for (int unsigned k = 0; k <= MuteShift; k++) begin
    fits = 1'b1;
    for (int unsigned c = 0; c < stream_cfg[0].channels; c++)
    fits &= frame.sample(c) == mute(mutants_negative(0, c, index), k);
    if (fits) return k;
  end
  return -1;
endfunction

// negative_gap_silence: a reference and a resampled stream of negative samples, each with two
// gaps of six frames, six frames apart, which merge. On the reference every frame plays its own
// index at one mute step, the last step being zero, the frames from the first gap to the end of
// the second are silent with the audio received between them, and full level comes back after
// the ramp. The resampled stream reads the 18 positions from the first gap to the end of the
// second at the last step, so it plays at least 17 silent frames in a row.
task automatic test_negative_gap_silence();
  logic [IndexW-1:0] start;
  logic [IndexW-1:0] gap_start;
  logic [IndexW-1:0] gap_end;
  logic [IndexW-1:0] index;
  logic [IndexW-1:0] offset;
  logic [SampleW-1:0] code;
  logic [63:0] base_ns;
  bmcr_codec_frame frame;
  int unsigned sent;
  int unsigned first;
  int unsigned checked;
  int unsigned silent;
  int unsigned resampled_first;
  int unsigned run;
  int unsigned longest;
  int shift;
  bit found;
  watchdog_cycles = 64'd4_000_000;
  stream_cfg[0]   = stream_on(2, Rate48k, 0, 192, 0, 6, 1_000_000);
  stream_cfg[1]   = stream_on(2, Rate48k, 1024, 192, 48, 6, 1_000_000);
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = s < 2 ? PortUnchecked : PortSilent;
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  start   = 32'(rng.next());
  base_ns = local_ns_now() + 64'd100_000;
  sent    = 0;
  mutants_send_negative(start, base_ns, sent, 120, 40);
  errors_expect_state(0, StPlaying, "before the gaps");
  errors_expect_state(1, StPlaying, "before the gaps");
  errors_clear_all();
  resampled_first = codec_log[1].size();

  // gap, six frames of audio, gap
  gap_start = start + sent;
  sent += 6;
  mutants_send_negative(start, base_ns, sent, sent + 6, 40);
  sent += 6;
  gap_end = start + sent;
  mutants_send_negative(start, base_ns, sent, sent + 90, 40);
  wait_us(1200.0);
  errors_expect_ingress("after the gaps");
  mutants_expect_counts(0, 0, 2, 0, "after the gaps");
  mutants_expect_counts(1, 0, 2, 0, "after the gaps");

  // the longest run of silent frames of the resampled stream
  run = 0;
  longest = 0;
  for (int unsigned j = resampled_first; j < codec_log[1].size(); j++) begin
    run = errors_frame_silent(codec_log[1][j]) ? run + 1 : 0;
    if (run > longest) longest = run;
  end
  note($sformatf("negative_gap_silence: port 1 plays %0d silent frames in a row", longest));
  check(longest >= 17, $sformatf(
        "negative_gap_silence: port 1 plays at most %0d silent frames in a row around the gaps",
        longest));

  // the index of every frame, from the last full-level frame 30 to 60 frames before the gaps
  found = 1'b0;
  foreach (codec_log[0][j]) begin
    frame = codec_log[0][j];
    code  = ~frame.sample(0);
    if (frame.bits != BitsPerPeriod || !code_matches(code, 0, 0)) continue;
    index = start + IndexW'(16'(code[15:0] - start[15:0]));
    if ($signed(index - gap_start) < -30 && $signed(index - gap_start) >= -60 &&
        mutants_negative_shift(frame, index) == 0) begin
      offset = index - IndexW'(frame.number);
      first  = j;
      found  = 1'b1;
    end
  end
  check(found, "negative_gap_silence: no full-level frame 30 to 60 frames before the gaps");
  if (!found) return;

  checked = 0;
  silent  = 0;
  for (int unsigned j = first; j < codec_log[0].size(); j++) begin
    frame = codec_log[0][j];
    index = offset + IndexW'(frame.number);
    if ($signed(index - gap_end) >= 60) break;
    checked++;
    check(frame.bits == BitsPerPeriod, $sformatf(
          "negative_gap_silence: port 0 frame %0d has %0d bits", frame.number, frame.bits));
    if ($signed(index - gap_start) >= 0 && $signed(index - gap_end) < 0) begin
      check(errors_frame_silent(frame), $sformatf(
            "negative_gap_silence: port 0 frame %0d plays 0x%06h at index %0d, inside the merged gaps",
            frame.number, frame.sample(0), int'(index - gap_start)));
      silent++;
      continue;
    end
    shift = mutants_negative_shift(frame, index);
    check(shift >= 0, $sformatf(
          "negative_gap_silence: port 0 frame %0d plays 0x%06h, no mute step of index %0d (0x%06h)",
          frame.number, frame.sample(0), int'(index - gap_start), mutants_negative(0, 0, index)));
    if ($signed(index - gap_end) >= int'(MuteShift) + 2) begin
      check(shift == 0, $sformatf(
            "negative_gap_silence: port 0 index %0d after the gaps at mute shift %0d",
            int'(index - gap_end), shift));
    end
  end
  check(checked >= 108 && silent == 18, $sformatf(
        "negative_gap_silence: %0d frames checked, %0d silent inside the gaps, expected 18",
        checked, silent));
endtask

// fill_at_tap_window: a resampled stream whose fill target of 33 samples puts its newest tap,
// floor(x) + 32, exactly one index below the commit index. One-frame packets are sent in the
// middle of every word-clock period, so every frame is prepared with the commit index one
// packet on and the same fill, and no tap reaches the commit index: no UNDERRUN.
task automatic test_fill_at_tap_window();
  logic [IndexW-1:0] start;
  logic [63:0] base_ns;
  logic [31:0] data;
  bmcr_codec_frame frame;
  int unsigned window;
  int unsigned audible;
  real fill;
  watchdog_cycles = 64'd4_000_000;
  stream_cfg[1] = stream_on(2, Rate48k, 0, 192, 33, 1, 250_000);
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = s == 1 ? PortUnchecked : PortSilent;
  // the synthesizer keeps its rate, so every packet lands at the same point of its period
  synth_follow = 1'b0;
  bringup(0);
  clear_events();
  start   = 32'(rng.next());
  base_ns = local_ns_now();
  window  = 0;
  for (int unsigned n = 0; n < 160; n++) begin
    @(posedge wclk);
    wait_us(MutantsFrameNs / 2000.0);
    errors_send(errors_packet(1, start + n, 1, 2, base_ns + 64'($rtoi(real'(n) * MutantsFrameNs))));
    if (n < 40) continue;
    apb_read(stream_reg(1, RegFill), data);
    fill = real'($signed(data)) / 65536.0;
    check(fill > 32.0 && fill < 34.0, $sformatf(
          "fill_at_tap_window: FILL %0.4f samples at packet %0d, fill target 33", fill, n));
    if (fill <= 33.0) window++;
  end
  errors_expect_state(1, StPlaying, "with its newest tap below the commit index");
  expect_events(1, '0, 32'd1 << EvUnderrun, "newest tap one index below the commit index");
  check(window > 0, "fill_at_tap_window: FILL never showed the newest tap at the commit index - 1");
  audible = 0;
  for (int unsigned j = codec_log[1].size() - 20; j < codec_log[1].size(); j++) begin
    if (!errors_frame_silent(codec_log[1][j])) audible++;
  end
  check(audible == 20, $sformatf("fill_at_tap_window: %0d of the last 20 frames audible", audible));
  note($sformatf("fill_at_tap_window: FILL at 33 samples or just below in %0d of 120 reads",
                 window));
endtask

// missed_group_record: a 16-channel reference with a timestamp in every frame, so that every
// group it produces records a measurement. An edge 400 bit clocks after a regular one, with the
// synthesizer going on from it, cuts the group in play short, so the group of the new period is
// lost and gives no record. Every later measurement is the departure error of a sample that
// played, which the moved edge has made 112 bit clocks early, so SERVO_PHASE_ERROR stays
// between that shift and zero, with a margin of 1 us either way.
task automatic test_missed_group_record();
  logic [LocalTimeW-1:0] regular_edge;
  logic [LocalTimeW-1:0] moved_edge;
  logic [31:0] data;
  real error_ns;
  real low_ns;
  real high_ns;
  real limit_ns;
  real took_us;
  watchdog_cycles = 64'd12_000_000;
  timing_defaults();
  timing_reference(0, 16, 0, 192, 48, 400_000);
  talker_cfg[0] = talker_default(PayloadCode, 1, 32'(rng.next()));
  timing_silent_rest();
  bringup(0);
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, "missed_group_record", took_us);
  wait_us(1000.0);
  clear_events();
  review_move_edge(-112, 1'b0, 4'b0001, regular_edge, moved_edge);
  limit_ns = 112.0 * bclk_period_ns() + 1000.0;
  low_ns = 0.0;
  high_ns = 0.0;
  for (int unsigned k = 0; k < 200; k++) begin
    apb_read(RegServoPhaseError, data);
    error_ns = real'($signed(data)) / 65536.0;
    if (error_ns < low_ns) low_ns = error_ns;
    if (error_ns > high_ns) high_ns = error_ns;
    check(error_ns > -limit_ns && error_ns < 1000.0, $sformatf(
          "missed_group_record: SERVO_PHASE_ERROR %0.1f ns %0.1f us after the moved edge", error_ns,
          local_diff_ns(local_at_now(), moved_edge) / 1000.0));
    wait_us(5.0);
  end
  apb_read(stream_reg(0, RegEvents), data);
  check(data[EvGroupMissed] && data[EvPortUnderrun], $sformatf(
        "missed_group_record: EVENTS 0x%03h, expected GROUP_MISSED and PORT_UNDERRUN", data));
  note($sformatf("missed_group_record: SERVO_PHASE_ERROR from %0.1f to %0.1f ns after the edge",
                 low_ns, high_ns));
  timing_watch_run = 1'b0;
  stop_talkers();
endtask

// negative_realign: a 192 kHz reference of negative samples whose timestamps move 30 us later
// while it plays, so that the servo realigns it. Its mute shift moves by one step a frame and
// never rests below 24, and the negative code plays as -1 at shift 23 only, so no two frames in
// a row play -1.
task automatic test_negative_realign();
  logic [IndexW-1:0] start;
  logic [63:0] base_ns;
  bmcr_codec_frame frame;
  int unsigned sent;
  int unsigned first;
  int unsigned repeats;
  int unsigned silent;
  int unsigned audible;
  bit previous;
  bit current;
  watchdog_cycles = 64'd6_000_000;
  stream_cfg[0]   = stream_on(2, Rate192k, 0, 384, 0, 6, 500_000);
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = s == 0 ? PortUnchecked : PortSilent;
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  start   = 32'(rng.next());
  base_ns = local_ns_now() + 64'd100_000;
  sent    = 0;
  mutants_send_negative(start, base_ns, sent, 480, 40, 1);
  errors_expect_state(0, StPlaying, "before the timestamps move");
  first = codec_log[0].size();
  base_ns = base_ns + 64'd30_000;
  mutants_send_negative(start, base_ns, sent, sent + 960, 40, 1);
  wait_us(800.0);
  errors_expect_state(0, StPlaying, "after the timestamps moved");

  repeats = 0;
  silent = 0;
  audible = 0;
  previous = 1'b0;
  for (int unsigned j = first; j < codec_log[0].size(); j++) begin
    frame = codec_log[0][j];
    current = frame.sample(0) == '1 && frame.sample(1) == '1;
    if (current && previous) begin
      repeats++;
      if (repeats == 1)
        check(0, $sformatf("negative_realign: port 0 frames %0d and %0d both play -1",
                           frame.number - 1, frame.number));
    end
    previous = current;
    if (errors_frame_silent(frame)) silent++;
    else if (silent > 0) audible++;
  end
  check(silent > 0 && audible > 0, $sformatf(
        "negative_realign: %0d silent frames and %0d audible frames after them, no realignment",
        silent, audible));
  note($sformatf("negative_realign: %0d silent frames, %0d frames pairs at -1", silent, repeats));
endtask

// negative_start_in_gap: a reference of negative samples whose second packet is missing, so
// that the gap is recorded while the stream aligns. The stream starts playing at the first
// packet's index, inside the 24 frames before the gap, so it stays silent up to the gap's end
// and ramps up from there: the first audible frame plays -1 (the negative code at shift 23),
// and no two frames in a row play -1.
task automatic test_negative_start_in_gap();
  logic [IndexW-1:0] start;
  logic [63:0] base_ns;
  logic [63:0] due_ns;
  bmcr_codec_frame frame;
  int unsigned sent;
  int unsigned first;
  int unsigned audible;
  int unsigned repeats;
  bit previous;
  bit current;
  watchdog_cycles = 64'd4_000_000;
  stream_cfg[0]   = stream_on(2, Rate48k, 0, 192, 0, 6, 1_000_000);
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = s == 0 ? PortUnchecked : PortSilent;
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  start   = 32'(rng.next());
  base_ns = local_ns_now() + 64'd100_000;
  due_ns  = base_ns + 64'(stream_cfg[0].latency_ns);
  first   = codec_log[0].size();

  // the first packet, a gap of six frames, then the stream in sequence
  sent    = 0;
  mutants_send_negative(start, base_ns, sent, 6, 40, 1);
  sent = 12;
  mutants_send_negative(start, base_ns, sent, 42, 40, 1);
  while (local_ns_now() < due_ns + 64'($rtoi(3.0 * MutantsFrameNs))) wait_us(2.0);
  errors_expect_state(0, StPlaying, "three frames after the first index is due");
  mutants_send_negative(start, base_ns, sent, 120, 40, 1);
  wait_us(1200.0);
  errors_expect_ingress("after the gap");
  mutants_expect_counts(0, 0, 1, 0, "after the gap");

  audible  = 0;
  repeats  = 0;
  previous = 1'b0;
  for (int unsigned j = first; j < codec_log[0].size(); j++) begin
    frame   = codec_log[0][j];
    current = frame.sample(0) == '1 && frame.sample(1) == '1;
    if (audible == 0 && !errors_frame_silent(frame)) begin
      check(current, $sformatf(
            "negative_start_in_gap: the first audible frame %0d plays 0x%06h, not -1 of a ramp",
            frame.number, frame.sample(0)));
    end
    if (!errors_frame_silent(frame)) audible++;
    if (current && previous) begin
      repeats++;
      if (repeats == 1)
        check(0, $sformatf("negative_start_in_gap: port 0 frames %0d and %0d both play -1",
                           frame.number - 1, frame.number));
    end
    previous = current;
  end
  check(audible >= 60, $sformatf("negative_start_in_gap: %0d audible frames", audible));
  note($sformatf("negative_start_in_gap: %0d audible frames, %0d pairs at -1", audible, repeats));
endtask

// missed_group_frames: the scheduler's ports of a codec port, with each missed report of a group
// whose start entry is in and of which at least two frames are still to come. From the cycle
// after the report, at most one frame of that group's entries may still be pushed, since only
// the frame in production can finish, and the next group start pushed must carry the tag after
// it (the unit specification, Scheduler, Groups).
bit mutants_missed_watch;
bit mutants_group_open[NumStreams];
logic [TagW-1:0] mutants_group_tag[NumStreams];
int unsigned mutants_group_pushed[NumStreams];
bit mutants_missed_open[NumStreams];
logic [TagW-1:0] mutants_missed_tag[NumStreams];
int unsigned mutants_missed_left[NumStreams];
int unsigned mutants_missed_after[NumStreams];
int unsigned mutants_missed_cases[NumStreams];
int unsigned mutants_missed_worst[NumStreams];
int unsigned mutants_missed_fewest_left[NumStreams];

function automatic void mutants_missed_close(int unsigned p, bit started, logic [TagW-1:0] tag);
  int unsigned channels;
  channels = stream_cfg[p].channels;
  mutants_missed_open[p] = 1'b0;
  if (mutants_missed_after[p] > mutants_missed_worst[p])
    mutants_missed_worst[p] = mutants_missed_after[p];
  check(mutants_missed_after[p] <= channels, $sformatf(
        "missed_group_frames: port %0d pushed %0d entries of group %0d after its missed report, %0d of them still to come then, more than the %0d of one frame",
        p,
        mutants_missed_after[p],
        mutants_missed_tag[p],
        mutants_missed_left[p],
        channels
        ));
  check(started, $sformatf("missed_group_frames: port %0d started no group after missing group %0d",
                           p, mutants_missed_tag[p]));
  if (started)
    check(tag == TagW'(mutants_missed_tag[p] + 1'b1), $sformatf(
          "missed_group_frames: port %0d started group %0d after missing group %0d",
          p,
          tag,
          mutants_missed_tag[p]
          ));
endfunction

// Every report of a port carries its expected tag, which is zero after reset and moves on by
// one at each period start that the port reports (the unit specification, Codec port and framer).
bit mutants_report_watch;
bit mutants_report_seen[NumStreams];
logic [TagW-1:0] mutants_report_tag[NumStreams];
int unsigned mutants_report_count[NumStreams];

`ifndef BMCR_NETLIST
always @(posedge clk) begin
  bmcr_group_report_t report;
  if (rst_n === 1'b1 && mutants_report_watch) begin
    for (int unsigned p = 0; p < NumStreams; p++) begin
      if (dut.u_sched.report_valid_i[p] !== 1'b1) continue;
      report = dut.u_sched.report_i[p];
      if (!mutants_report_seen[p])
        check(report.tag == '0, $sformatf(
              "missed_group_frames: the first report of port %0d after reset carries tag %0d, not 0",
              p, report.tag));
      else
        check(report.tag == TagW'(mutants_report_tag[p] + 1'b1), $sformatf(
              "missed_group_frames: port %0d reports tag %0d after tag %0d", p, report.tag,
              mutants_report_tag[p]));
      mutants_report_seen[p] = 1'b1;
      mutants_report_tag[p] = report.tag;
      mutants_report_count[p]++;
    end
  end
end
`endif

`ifndef BMCR_NETLIST
always @(posedge clk) begin
  bmcr_fifo_entry_t entry;
  bmcr_group_report_t report;
  int unsigned channels;
  int unsigned entries;
  if (rst_n === 1'b1 && mutants_missed_watch) begin
    for (int unsigned p = 0; p < NumStreams; p++) begin
      channels = stream_cfg[p].channels;
      entries  = frames_per_group(stream_cfg[p].rate) * channels;

      // entries pushed in this cycle
      if (dut.u_sched.push_o[p] === 1'b1) begin
        entry = dut.u_sched.entry_o[p];
        if (entry.group_start) begin
          if (mutants_missed_open[p]) mutants_missed_close(p, 1'b1, entry.tag);
          mutants_group_open[p] = 1'b1;
          mutants_group_tag[p] = entry.tag;
          mutants_group_pushed[p] = 1;
        end else begin
          if (mutants_missed_open[p] && entry.tag == mutants_missed_tag[p])
            mutants_missed_after[p]++;
          if (mutants_group_open[p] && entry.tag == mutants_group_tag[p])
            mutants_group_pushed[p]++;
        end
        if (mutants_group_pushed[p] >= entries) mutants_group_open[p] = 1'b0;
      end

      // a missed report of the group in production, with two frames or more to come
      report = dut.u_sched.report_i[p];
      if (dut.u_sched.report_valid_i[p] === 1'b1 && report.missed === 1'b1 &&
          !mutants_missed_open[p] && mutants_group_open[p] && report.tag == mutants_group_tag[p] &&
          mutants_group_pushed[p] + 2 * channels <= entries) begin
        mutants_missed_open[p] = 1'b1;
        mutants_missed_tag[p] = report.tag;
        mutants_missed_after[p] = 0;
        mutants_missed_left[p] = entries - mutants_group_pushed[p];
        if (mutants_missed_cases[p] == 0 || mutants_missed_left[p] < mutants_missed_fewest_left[p])
          mutants_missed_fewest_left[p] = mutants_missed_left[p];
        mutants_missed_cases[p]++;
      end
    end
  end
end
`endif

task automatic test_missed_group_frames();
  logic [LocalTimeW-1:0] regular_edge;
  logic [LocalTimeW-1:0] moved_edge;
  logic [31:0] data;
  realtime deadline;
  bit playing;
  int shifts[3] = '{-252, -244, -236};
`ifdef BMCR_NETLIST
  check(1'b0, "missed_group_frames: the scheduler's ports are not in a netlist");
  return;
`endif
  watchdog_cycles = 64'd8_000_000;
  stream_cfg[0]   = stream_on(4, Rate192k, 0, 256, 48, 24, 250_000);
  talker_cfg[0]   = talker_default(PayloadCode, 24, 32'(rng.next()));
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = s == 0 ? PortUnchecked : PortSilent;
  foreach (mutants_report_seen[p]) begin
    mutants_report_seen[p]  = 1'b0;
    mutants_report_count[p] = 0;
  end
  mutants_report_watch = 1'b1;
  bringup(0);
  start_talkers(1'b0);

  // the reference plays before its periods are cut
  playing  = 1'b0;
  deadline = $realtime + 10_000.0 * 1000.0 * SimPerLocalNs;
  while (!playing && $realtime < deadline) begin
    apb_read(stream_reg(0, RegState), data);
    playing = data[2:0] == 3'(StPlaying);
    if (!playing) wait_us(50.0);
  end
  check(playing, "missed_group_frames: stream 0 does not play within 10 ms");
  wait_us(200.0);

  // each edge comes a little over half a period after the one before, so the group of the
  // new period has two or three of its four frames still to come
  foreach (mutants_missed_cases[p]) begin
    mutants_missed_cases[p] = 0;
    mutants_missed_worst[p] = 0;
    mutants_missed_open[p]  = 1'b0;
    mutants_group_open[p]   = 1'b0;
  end
  clear_events();
  mutants_missed_watch = 1'b1;
  foreach (shifts[k]) begin
    review_move_edge(shifts[k], 1'b0, 4'b1111, regular_edge, moved_edge);
    wait_us(300.0);
  end
  mutants_missed_watch = 1'b0;
  for (int unsigned p = 0; p < NumStreams; p++)
    if (mutants_missed_open[p]) mutants_missed_close(p, 1'b0, '0);

  mutants_report_watch = 1'b0;
  check(mutants_report_count[0] > 50, $sformatf(
        "missed_group_frames: %0d reports of port 0 seen", mutants_report_count[0]));
  for (int unsigned p = 1; p < NumStreams; p++)
    check(mutants_report_count[p] == 0, $sformatf(
          "missed_group_frames: port %0d, which is disabled, sent %0d reports", p,
          mutants_report_count[p]));

  apb_read(stream_reg(0, RegEvents), data);
  check(data[EvGroupMissed], $sformatf(
        "missed_group_frames: EVENTS 0x%03h after the cut periods, expected GROUP_MISSED", data));
  check(mutants_missed_cases[0] >= $size(shifts), $sformatf(
        "missed_group_frames: %0d missed reports of a group with two frames to come, %0d expected",
        mutants_missed_cases[0], $size(shifts)));
  for (int unsigned p = 1; p < NumStreams; p++)
    check(mutants_missed_cases[p] == 0, $sformatf(
          "missed_group_frames: port %0d, which is disabled, missed %0d groups", p,
          mutants_missed_cases[p]));
  note($sformatf(
       "missed_group_frames: %0d missed reports with %0d or more entries of the group to come, at most %0d pushed after a report, %0d reports of port 0 in tag order from 0",
       mutants_missed_cases[0], mutants_missed_fewest_left[0], mutants_missed_worst[0],
       mutants_report_count[0]));
  stop_talkers();
endtask

task automatic tests_mutants_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "stale_at_ring_depth": test_stale_at_ring_depth();
    "overrun_first_frame": test_overrun_first_frame();
    "gap_at_ring_depth": test_gap_at_ring_depth();
    "fill_register": test_fill_register();
    "runtime_commit": test_runtime_commit();
    "lost_group_skip": test_lost_group_skip();
    "reset_edges": test_reset_edges();
    "negative_gap_silence": test_negative_gap_silence();
    "fill_at_tap_window": test_fill_at_tap_window();
    "missed_group_record": test_missed_group_record();
    "negative_realign": test_negative_realign();
    "negative_start_in_gap": test_negative_start_in_gap();
    "missed_group_frames": test_missed_group_frames();
    default: found = 1'b0;
  endcase
endtask
