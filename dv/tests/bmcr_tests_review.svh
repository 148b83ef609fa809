// commit, gap, word-clock and port budget tests

localparam logic [31:0] ReviewRefusalMask = 32'h0000_0700;
localparam int unsigned ReviewRefusalLsb = 8;
localparam int unsigned ReviewRampSteps = 24;

// port checks: review_port_restart(p, mode) starts the check of a port again
function automatic void review_port_restart(int unsigned p, port_mode_e mode);
  integ_aligned[p] = 1'b0;
  integ_frames[p] = 0;
  integ_failures[p] = 0;
  integ_before[p].delete();
  model_aligned[p] = 1'b0;
  model_candidates[p].delete();
  model_confirmed[p] = 0;
  model_search[p] = 0;
  model_failures[p] = 0;
  model_frames[p] = 0;
  model_before[p].delete();
  if (talkers_run && talker_cfg[p].enable && talker_started[p])
    talker_cfg[p].first_index = talker_newest[p] - 200;
  port_mode[p] = mode;
endfunction

// the testbench view of a stream follows its active configuration
function automatic stream_cfg_t review_active(int unsigned s);
  stream_cfg_t cfg;
  bmcr_model_pkg::stream_config_t active;
  active = errors_model.active_cfg[s];
  cfg.enable = active.enable && errors_model.ctrl_enable;
  cfg.channels = active.channels;
  cfg.rate = bmcr_rate_e'(active.rate[1:0]);
  cfg.base = active.base;
  cfg.depth = active.depth;
  cfg.fill_target = active.fill_target;
  cfg.packet_frames = active.packet_frames;
  cfg.latency_ns = active.latency_ns;

  // the talker of a stopped stream goes on with the channels and rate it had
  if (!cfg.enable) begin
    cfg.channels = stream_cfg[s].channels;
    cfg.rate = stream_cfg[s].rate;
  end
  return cfg;
endfunction

// After a commit: STATE.REFUSAL, COMMIT_ERROR and, once the playout has passed a group
// boundary, whether the stream runs, against the model. COMMIT_ERROR is cleared afterwards.
localparam real ReviewStateSettleUs = 70.0;

task automatic review_expect_commit(string what);
  logic [31:0] data;
  bit running;
  wait_commit_idle();
  check(errors_model.partitions_disjoint(), $sformatf(
        "%s: the model leaves two enabled partitions sharing a word", what));
  for (int unsigned s = 0; s < NumStreams; s++) begin
    apb_read(stream_reg(s, RegState), data);
    check(data[10:8] == 3'(errors_model.refusal[s]), $sformatf(
          "%s: stream %0d STATE.REFUSAL %0d, expected %0d", what, s, data[10:8],
          errors_model.refusal[s]));
    apb_read(stream_reg(s, RegEvents), data);
    check(data[EvCommitError] == errors_model.events[s][bmcr_model_pkg::EventCommitError],
          $sformatf("%s: stream %0d COMMIT_ERROR %0b, expected %0b", what, s, data[EvCommitError],
                    errors_model.events[s][bmcr_model_pkg::EventCommitError]));
    errors_write(stream_reg(s, RegEvents), 32'(1) << EvCommitError);
  end
  wait_us(ReviewStateSettleUs);
  for (int unsigned s = 0; s < NumStreams; s++) begin
    running = errors_model.ctrl_enable && errors_model.active_cfg[s].enable;
    apb_read(stream_reg(s, RegState), data);
    check((data[2:0] != 3'(StDisabled)) == running, $sformatf(
          "%s: stream %0d STATE %0d %0.0f us after the commit, expected %s", what, s, data[2:0],
          ReviewStateSettleUs, running ? "enabled" : "disabled"));
    check(data[10:8] == 3'(errors_model.refusal[s]), $sformatf(
          "%s: stream %0d STATE.REFUSAL %0d later, expected %0d", what, s, data[10:8],
          errors_model.refusal[s]));
  end
endtask

task automatic review_expect_playing(int unsigned s, string what);
  apb_expect(stream_reg(s, RegState), 32'(StPlaying), 32'h7, $sformatf(
             "%s: stream %0d STATE", what, s));
endtask

// a configuration that the commit check refuses for the given reason
function automatic stream_cfg_t review_refused(stream_cfg_t cfg, int unsigned reason);
  case (reason)
    bmcr_model_pkg::RefusalChannels: begin
      cfg.rate = Rate192k;
      cfg.channels = 5;
    end
    bmcr_model_pkg::RefusalDepth: cfg.depth = cfg.fill_target + 64 + cfg.packet_frames - 1;
    bmcr_model_pkg::RefusalFit: cfg.base = 12_288 - cfg.channels * cfg.depth + 1;
    default: ;
  endcase
  return cfg;
endfunction

// shadow of a stream, with RATE 3 written as a raw field
task automatic review_shadow(int unsigned s, stream_cfg_t cfg, bit rate_three);
  logic [31:0] word;
  errors_shadow(s, cfg);
  if (rate_three) begin
    word = cfg_word(cfg);
    word[17:16] = 2'd3;
    errors_write(stream_reg(s, RegCfg), word);
  end
endtask

// local time after which a packet's first beat follows the restarts of the last commit write
logic [LocalTimeW-1:0] review_restart_time;

task automatic review_mark_commit();
  review_restart_time = local_at_now() +
      LocalTimeW'(bmcr_model_pkg::CommitCheckCycles) * time_increment;
endtask

// A restarted stream starts from the first packet whose first beat follows its restart. Its
// ring holds nothing below that index, so the talker history below it is forgotten and the
// resampler model reads zero there as the playout does.
task automatic review_forget_before_start(int unsigned s);
  logic [IndexW-1:0] first;
  bmcr_packet packet;
  realtime deadline;
  bit found;
  found = 1'b0;
  deadline = $realtime + 2000.0 * 1000.0 * SimPerLocalNs;
  while (!found && $realtime < deadline) begin
    for (int i = axis_sent.size() - 1; i >= 0; i--) begin
      packet = axis_sent[i];
      if (local_diff_ns(packet.first_beat_time, review_restart_time) < 0.0) break;
      if (packet.stream == s && packet.tuser_stream == StreamW'(s) && packet.beats.size() > 0) begin
        first = packet.first_index;
        found = 1'b1;
      end
    end
    if (!found) wait_us(20.0);
  end
  check(found, $sformatf("stream %0d: no packet after its restart", s));
  if (!found) return;
  for (int unsigned k = 1; k <= HistoryDepth / 2; k++) begin
    history_valid[s][(first-IndexW'(k))%HistoryDepth] = 1'b0;
  end
endtask

// ports of stopped streams must be silent once their ports are disabled
task automatic review_ports_follow(logic [NumStreams-1:0] restarted, int unsigned reference);
  wait_us(50.0);
  for (int unsigned p = 0; p < NumStreams; p++) begin
    stream_cfg[p] = review_active(p);
    if (!stream_cfg[p].enable) begin
      if (port_mode[p] != PortSilent)
        note($sformatf("port %0d silent from frame %0d", p, codec_count[p]));
      port_mode[p] = PortSilent;
    end else if (restarted[p]) begin
      if (p != reference) review_forget_before_start(p);
      review_port_restart(p, p == reference ? PortIntegrity : PortModel);
      port_ramp_check[p] = 1'b0;
    end
  end
endtask

// One ordered pair: stream a plays on words 0 to 3,071, stream b elsewhere as the reference.
// The host moves b onto a's words and gives a a refused configuration in one COMMIT.
task automatic review_overlap_pair(int unsigned a, int unsigned b, int unsigned reason,
                                   string what);
  stream_cfg_t moved;
  stream_cfg_t refused;
  int unsigned frames_before;
  int unsigned enabled_at[NumStreams];
  for (int unsigned s = 0; s < NumStreams; s++) begin
    stream_cfg[s] = stream_off();
    talker_cfg[s].enable = 1'b0;
    port_mode[s] = PortUnchecked;
  end
  stream_cfg[a] = stream_on(16, Rate48k, 0, 192, 48, 6, 400_000);
  stream_cfg[b] = stream_on(16, Rate48k, 6144, 192, 48, 6, 400_000);
  talker_cfg[a] = talker_default(PayloadRandom, 6, 32'(rng.next()));
  talker_cfg[b] = talker_default(PayloadCode, 6, 32'(rng.next()));
  for (int unsigned s = 0; s < NumStreams; s++) errors_shadow(s, stream_cfg[s]);
  foreach (enabled_at[p]) enabled_at[p] = codec_count[p];
  errors_write(RegCtrl, {26'd0, 2'(b), 4'd1});
  note($sformatf("%s: enabled, port %0d at frame %0d, port %0d at frame %0d", what, a,
                 codec_count[a], b, codec_count[b]));
  review_expect_commit($sformatf("%s: enable", what));

  // no talker runs yet, so the enabled ports carry zero groups while their streams wait
  for (int unsigned p = 0; p < NumStreams; p++) begin
    for (int unsigned j = enabled_at[p]; j < codec_log[p].size(); j++) begin
      check(errors_frame_silent(codec_log[p][j]), $sformatf(
            "%s: port %0d frame %0d after the enable plays 0x%06h with no talker running", what, p,
            codec_log[p][j].number, codec_log[p][j].sample(0)));
    end
    if (p != a && p != b) port_mode[p] = PortSilent;
  end
  review_port_restart(a, PortModel);
  review_port_restart(b, PortIntegrity);
  port_ramp_check[a] = 1'b1;
  port_ramp_check[b] = 1'b1;
  start_talkers(1'b0);
  wait_checked(RampFrames + 20);
  review_expect_playing(a, what);
  review_expect_playing(b, what);

  // the move
  port_mode[a] = PortUnchecked;
  port_mode[b] = PortUnchecked;
  moved = stream_cfg[b];
  moved.base = 0;
  refused = review_refused(stream_cfg[a], reason);
  errors_shadow(b, moved);
  review_shadow(a, refused, reason == bmcr_model_pkg::RefusalRate);
  errors_write(RegCommit, (32'(1) << a) | (32'(1) << b));
  review_mark_commit();
  note($sformatf("%s: COMMIT written, port %0d at frame %0d", what, a, codec_count[a]));
  review_expect_commit($sformatf("%s: move", what));
  check(errors_model.refusal[a] == reason, $sformatf(
        "%s: the model gives stream %0d refusal %0d, expected %0d", what, a,
        errors_model.refusal[a], reason));
  check(errors_model.refusal[b] == (a < b ? bmcr_model_pkg::RefusalNone :
        bmcr_model_pkg::RefusalOverlap), $sformatf(
        "%s: the model gives stream %0d refusal %0d", what, b, errors_model.refusal[b]));
  review_ports_follow((4'(1) << a) | (4'(1) << b), b);

  // the moved stream plays from its new words while the stopped one's talker goes on
  if (stream_cfg[b].enable) begin
    frames_before = codec_count[b];
    wait_checked(RampFrames + 40);
    review_expect_playing(b, $sformatf("%s: after the move", what));
    check(integ_failures[b] == 0 && integ_frames[b] >= RampFrames + 40, $sformatf(
          "%s: port %0d checked %0d frames with %0d failures after the move", what, b,
          integ_frames[b], integ_failures[b]));
  end else begin
    wait_us(600.0);
  end
  review_expect_commit($sformatf("%s: end", what));
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = PortUnchecked;
  stop_talkers();
  wait_us(300.0);
  errors_write(RegCtrl, {26'd0, 2'(b), 4'd0});
  wait_us(100.0);
endtask

// commit_overlap: stream 1 on words 0 to 3,071 is refused while stream 2 moves onto them
task automatic test_commit_overlap();
  watchdog_cycles = 64'd8_000_000;
  errors_model.reset();
  bringup(0);
  errors_model_bringup(0);
  review_expect_commit("bring-up");
  errors_write(RegCtrl, 32'h0);
  review_overlap_pair(1, 2, bmcr_model_pkg::RefusalDepth, "commit_overlap");
endtask

// commit_overlap_orders: every ordered pair, each refused for one of the four field reasons
task automatic test_commit_overlap_orders();
  int unsigned round;
  watchdog_cycles = 64'd60_000_000;
  errors_model.reset();
  bringup(0);
  errors_model_bringup(0);
  review_expect_commit("bring-up");
  errors_write(RegCtrl, 32'h0);
  round = 0;
  for (int unsigned a = 0; a < NumStreams; a++) begin
    for (int unsigned b = 0; b < NumStreams; b++) begin
      if (a == b) continue;
      review_overlap_pair(a, b, 1 + round % 4, $sformatf("pair %0d then %0d", a, b));
      round++;
    end
  end
endtask

// random shadow of stream s: its own channel count, rate 48 kHz, or a field that is refused
localparam int unsigned ReviewChannels[NumStreams] = '{4, 8, 2, 6};

function automatic stream_cfg_t review_random_cfg(int unsigned s, output bit rate_three);
  stream_cfg_t cfg;
  int unsigned pick;
  cfg = stream_on(ReviewChannels[s], Rate48k, rng.below(12) * 1024, 192, 48, 6, 400_000);
  rate_three = 1'b0;
  if (rng.chance(15)) cfg.enable = 1'b0;
  if (rng.chance(30)) cfg.base = cfg.base + rng.below(1024);
  pick = rng.below(3);
  cfg.depth = pick == 0 ? 120 : pick == 1 ? 192 : 256;
  pick = rng.below(100);
  if (pick < 8) rate_three = 1'b1;
  else if (pick < 14) cfg.channels = rng.chance(50) ? 0 : 17 + rng.below(15);
  else if (pick < 20) begin
    cfg.rate = Rate96k;
    cfg.channels = 9 + rng.below(8);
  end else if (pick < 30) cfg.depth = 100 + rng.below(18);
  return cfg;
endfunction

// The reference plays sample codes for the integrity check, and a resampled stream plays random
// samples. The outputs of a code ramp fit many read positions near the true one, so the model's
// position tracking can follow a wrong one once the ratio moves, and random samples fit only the
// true position. The payloads change while the block is disabled, before any packet that the next
// enable lets in is sent.
function automatic void review_payloads(int unsigned reference);
  for (int unsigned s = 0; s < NumStreams; s++)
    talker_cfg[s].payload = s == reference ? PayloadCode : PayloadRandom;
endfunction

// commit_random: random enable commits and COMMITs of several streams against the model
task automatic test_commit_random();
  stream_cfg_t cfg;
  bit rate_three;
  logic [NumStreams-1:0] named;
  logic [NumStreams-1:0] restarted;
  int unsigned reference;
  int unsigned steps;
  int unsigned refusals[8];
  int unsigned playing;
  watchdog_cycles = 64'd80_000_000;
  steps = 16;
  foreach (refusals[r]) refusals[r] = 0;
  for (int unsigned s = 0; s < NumStreams; s++) begin
    stream_cfg[s] = stream_on(ReviewChannels[s], Rate48k, 3072 * s, 192, 48, 6, 400_000);
    talker_cfg[s] = talker_default(s == 0 ? PayloadCode : PayloadRandom, 6, 32'(rng.next()));
  end
  errors_model.reset();
  review_mark_commit();
  bringup(0);
  errors_model_bringup(0);
  reference = 0;
  review_expect_commit("bring-up");
  start_talkers(1'b0);
  review_ports_follow(4'hF, reference);
  for (int unsigned step = 0; step < steps; step++) begin
    named = '0;
    if (step % 4 == 3) begin
      // enable commit of all four with a new reference
      for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = PortUnchecked;
      errors_write(RegCtrl, {26'd0, 2'(reference), 4'd0});
      reference = rng.below(NumStreams);
      review_payloads(reference);
      wait_us(150.0);
      for (int unsigned s = 0; s < NumStreams; s++) begin
        cfg = review_random_cfg(s, rate_three);
        review_shadow(s, cfg, rate_three);
      end
      errors_write(RegCtrl, {26'd0, 2'(reference), 4'd1});
      review_mark_commit();
      named = 4'hF;
      note($sformatf("commit_random step %0d: enable commit, reference %0d", step, reference));
    end else begin
      while (named == 0) named = 4'(rng.next());
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (!named[s]) continue;
        port_mode[s] = PortUnchecked;
        cfg = review_random_cfg(s, rate_three);
        review_shadow(s, cfg, rate_three);
      end
      errors_write(RegCommit, 32'(named));
      review_mark_commit();
      note($sformatf("commit_random step %0d: COMMIT 0x%01h", step, named));
    end
    review_expect_commit($sformatf("step %0d", step));
    restarted = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (named[s]) refusals[errors_model.refusal[s]]++;
      if (named[s] && errors_model.refusal[s] == 0) restarted[s] = 1'b1;
      note($sformatf(
           "  stream %0d: refusal %0d, active %0b base %0d depth %0d channels %0d",
           s,
           errors_model.refusal[s],
           errors_model.active_cfg[s].enable,
           errors_model.active_cfg[s].base,
           errors_model.active_cfg[s].depth,
           errors_model.active_cfg[s].channels
           ));
    end
    review_ports_follow(restarted, reference);

    // every running stream plays what its talker sent, so no two share a word
    wait_checked(RampFrames + 30);
    playing = 0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (!stream_cfg[s].enable) continue;
      playing++;
      review_expect_playing(s, $sformatf("step %0d", step));
      check(checked_frames(s) >= RampFrames + 30 && integ_failures[s] == 0 &&
                model_failures[s] == 0, $sformatf(
            "step %0d: port %0d checked %0d frames, %0d failures", step, s, checked_frames(s),
            integ_failures[s] + model_failures[s]));
    end
    note($sformatf("commit_random step %0d: %0d streams play", step, playing));
  end
  for (int unsigned r = 0; r < 6; r++) note($sformatf("refusal %0d: %0d commits", r, refusals[r]));
  for (int unsigned r = 1; r < 6; r++) begin
    check(refusals[r] > 0, $sformatf("commit_random: no commit was refused for reason %0d", r));
  end
  stop_talkers();
endtask

// mute shift that turns sample code n of port p into the frame, -1 when none does
function automatic int review_shift(int unsigned p, bmcr_codec_frame frame,
                                    logic [IndexW-1:0] index);
  bit fits;
  for (int k = 0; k <= int'(MuteShift); k++) begin
    fits = 1'b1;
    for (int unsigned c = 0; c < stream_cfg[p].channels && fits; c++) begin
      fits = frame.sample(c) == mute(sample_code(p, c, index), k);
    end
    if (fits) return k;
  end
  return -1;
endfunction

// One pair of gaps on the reference port: indices [first_start, first_end) and
// [second_start, second_end) were never sent. Every missing sample plays as zero, the mute shift
// moves by at most one step a frame, merged gaps play as one, and full level comes back after
// the second gap.
function automatic void review_check_gaps(int unsigned p, logic [IndexW-1:0] first_start,
                                          logic [IndexW-1:0] first_end,
                                          logic [IndexW-1:0] second_start,
                                          logic [IndexW-1:0] second_end, bit expect_merged,
                                          string what);
  bmcr_codec_frame frame;
  logic [IndexW-1:0] index;
  logic [IndexW-1:0] offset;
  int shift[$];
  logic [IndexW-1:0] frame_index[$];
  int first_frame;
  int last_frame;
  int last_j;
  int last_k;
  int lowest;
  bit found;
  bit in_gap;
  bit merged;
  real error_ns;
  int unsigned errors_before;
  string trace;
  errors_before = bmcr_tb_log::errors;

  // a full-level frame well before the first gap fixes the index of every frame
  found = 1'b0;
  for (int j = codec_log[p].size() - 1; j >= 0 && !found; j--) begin
    frame = codec_log[p][j];
    if (frame.bits != frame_bits(stream_cfg[p].rate) || !code_matches(frame.sample(0), p, 0))
      continue;
    index = integ_full_index(p, frame.sample(0) [15:0]);
    if ($signed(index - first_start) < -40 && $signed(index - first_start) > -80 &&
        review_shift(p, frame, index) == 0) begin
      offset = index - IndexW'(frame.number);
      found  = 1'b1;
    end
  end
  check(found, $sformatf("%s: no full-level frame 40 to 80 frames before the first gap", what));
  if (!found) return;
  first_frame = int'(first_start - 40 - offset);
  last_frame = int'(second_end + 60 - offset);
  check(last_frame < int'(codec_log[p].size()), $sformatf(
        "%s: the port has not played 60 frames past the second gap", what));
  if (last_frame >= int'(codec_log[p].size())) return;

  // shift of every frame, zero inside the gaps
  for (int j = first_frame; j <= last_frame; j++) begin
    frame = codec_log[p][j];
    index = offset + IndexW'(frame.number);
    frame_index.push_back(index);
    in_gap = $signed(index - first_start) >= 0 && $signed(index - first_end) < 0 ||
        $signed(index - second_start) >= 0 && $signed(index - second_end) < 0;
    check(frame.bits == frame_bits(stream_cfg[p].rate), $sformatf(
          "%s: port %0d frame %0d has %0d bits", what, p, frame.number, frame.bits));
    check(frame_zero_above(frame, stream_cfg[p].channels) && frame_pads_zero(frame), $sformatf(
          "%s: port %0d frame %0d has data outside its samples", what, p, frame.number));
    if (in_gap) begin
      check(errors_frame_silent(frame), $sformatf(
            "%s: port %0d frame %0d plays 0x%06h for missing index %0d", what, p, frame.number,
            frame.sample(0), index));
      shift.push_back(-1);
      continue;
    end
    shift.push_back(errors_frame_silent(frame) ? int'(MuteShift) : review_shift(p, frame, index));
    check(shift[$] >= 0, $sformatf(
          "%s: port %0d frame %0d slot 0 0x%06h is no mute step of index %0d (0x%06h)", what, p,
          frame.number, frame.sample(0), index, sample_code(p, 0, index)));
    if (shift[$] == 0) begin
      error_ns = departure_error_ns(p, frame, index);
      check(error_ns <= ErrorsFrameNs / 2.0 + 300.0 && error_ns >= -ErrorsFrameNs / 2.0 - 300.0,
            $sformatf("%s: port %0d index %0d leaves %0.1f ns from its due time", what, p, index,
                      error_ns));
    end
  end

  // one ramp step a frame at most, over the gaps as well
  last_j = -1;
  last_k = -1;
  // a silent frame is at shift 23 or 24, whichever is nearer the frame before
  foreach (shift[j]) begin
    if (shift[j] < 0) continue;
    if (shift[j] == int'(MuteShift) && last_k >= 0 && last_k < int'(MuteShift)) shift[j] = MuteShift - 1;
    if (last_j >= 0) begin
      check(shift[j] - last_k <= j - last_j && last_k - shift[j] <= j - last_j, $sformatf(
            "%s: port %0d index %0d at mute shift %0d, %0d frames after shift %0d", what, p,
            frame_index[j], shift[j], j - last_j, last_k));
    end
    last_j = j;
    last_k = shift[j];
  end

  // The look-ahead allows the whole ramp before the first gap. Gaps that the model merges play
  // as one: silent from the first to the end of the second, with no rise of the level between.
  merged = 1'b0;
  foreach (errors_model.streams[p].gap_history_start[g]) begin
    if (errors_model.streams[p].gap_history_start[g] == first_start &&
        errors_model.streams[p].gap_history_end[g] == second_end)
      merged = 1'b1;
  end
  check(merged == expect_merged, $sformatf(
        "%s: the model %s the gaps, expected %s", what, merged ? "merges" : "keeps apart",
        expect_merged ? "merged" : "apart"));
  lowest = int'(MuteShift);
  last_k = -1;
  foreach (shift[j]) begin
    if (shift[j] < 0) continue;
    if (frame_index[j] == first_start - 1) begin
      check(shift[j] >= ErrorsLongRamp, $sformatf(
            "%s: port %0d index %0d before the first gap at mute shift %0d", what, p,
            frame_index[j], shift[j]));
    end
    if ($signed(frame_index[j] - first_end) >= 0 && $signed(frame_index[j] - second_start) < 0) begin
      if (shift[j] < lowest) lowest = shift[j];
      if (merged)
        check(errors_frame_silent(codec_log[p][first_frame+j]), $sformatf(
              "%s: port %0d index %0d between merged gaps plays 0x%06h, mute shift %0d", what, p,
              frame_index[j], codec_log[p][first_frame+j].sample(0), shift[j]));
    end
    if (merged && $signed(frame_index[j] - first_start) >= -int'(ReviewRampSteps) &&
        $signed(frame_index[j] - second_start) < 0) begin
      check(last_k < 0 || shift[j] >= last_k, $sformatf(
            "%s: port %0d index %0d at mute shift %0d after %0d, the level rises before the second gap",
            what, p, frame_index[j], shift[j], last_k));
      last_k = shift[j];
    end
  end

  // full level comes back after the second gap, starting from silence
  foreach (shift[j]) begin
    if (frame_index[j] == second_end) begin
      check(shift[j] >= ErrorsLongRamp, $sformatf(
            "%s: port %0d index %0d after the second gap at mute shift %0d", what, p,
            frame_index[j], shift[j]));
    end
    if ($signed(frame_index[j] - second_end) >= int'(ReviewRampSteps) + 2) begin
      check(shift[j] == 0, $sformatf(
            "%s: port %0d index %0d, %0d frames after the second gap, at mute shift %0d", what,
            p, frame_index[j], int'(frame_index[j] - second_end), shift[j]));
    end
  end
  // the shifts around the gaps, for the log of a failing pair
  if (bmcr_tb_log::errors != errors_before) begin
    trace = "";
    foreach (shift[j]) begin
      if ($signed(frame_index[j] - first_start) >= -30 &&
          $signed(frame_index[j] - second_end) < int'(ReviewRampSteps) + 2)
        trace = {trace, $sformatf(" %0d:%0d", int'(frame_index[j] - first_start), shift[j])};
    end
    note($sformatf("%s: index from the first gap : shift (-1 in a gap)%s", what, trace));
  end
  note($sformatf(
       "%s: gaps %0d..%0d and %0d..%0d, lowest shift between them %0d", what, first_start,
       first_end - 1, second_start, second_end - 1, lowest));
endfunction

// talker skips frames of the reference, one-frame packets; the gap is read from its history
task automatic review_skip_frames(int unsigned s, int unsigned frames,
                                  output logic [IndexW-1:0] start, output logic [IndexW-1:0] stop);
  logic [IndexW-1:0] from;
  bit found;
  from = talker_next[s] - IndexW'(2 * talker_cfg[s].frames);
  for (int unsigned k = 0; k < frames; k++) errors_fault(s, FaultSkip, 0);
  errors_wait_packets(s, 1);
  found = 1'b0;
  for (logic [IndexW-1:0] index = from; $signed(index - talker_next[s]) < 0 && !found; index++) begin
    if (!history_has(s, index)) begin
      start = index;
      found = 1'b1;
    end
  end
  stop = start + IndexW'(frames);
  check(found && history_has(s, start - 1) && history_has(s, stop) && !history_has(s, stop - 1),
        $sformatf("the talker's skip of %0d frames from index %0d is not one gap", frames, start));
endtask

localparam int unsigned ReviewGapFrames = 6;
localparam int unsigned ReviewGapDistances[5] = '{1, 6, 12, 23, 47};

// double_gap: a second gap at several distances inside the first gap's ramp. With 1 ms of
// latency each second gap arrives long before the playout has passed the first one's ramp, so
// every pair merges.
task automatic test_double_gap();
  logic [IndexW-1:0] first_start[5];
  logic [IndexW-1:0] first_end[5];
  logic [IndexW-1:0] second_start[5];
  logic [IndexW-1:0] second_end[5];
  logic [IndexW-1:0] skipped;
  watchdog_cycles = 64'd12_000_000;
  stream_cfg[0] = stream_on(4, Rate48k, 0, 192, 48, 6, 1_000_000);
  talker_cfg[0] = talker_default(PayloadCode, 1, 32'(rng.next()));
  port_mode[0]  = PortUnchecked;
  for (int unsigned s = 1; s < NumStreams; s++) port_mode[s] = PortSilent;
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  start_talkers(1'b0);
  wait_us(2500.0);
  errors_expect_ingress("start-up");
  errors_clear_all();
  foreach (ReviewGapDistances[g]) begin
    review_skip_frames(0, ReviewGapFrames, first_start[g], first_end[g]);
    errors_wait_packets(0, ReviewGapDistances[g] - 1);
    review_skip_frames(0, ReviewGapFrames, second_start[g], second_end[g]);
    check(second_start[g] - first_end[g] == ReviewGapDistances[g], $sformatf(
          "double_gap: the second gap starts %0d frames after the first, expected %0d",
          second_start[g] - first_end[g], ReviewGapDistances[g]));
    errors_wait_packets(0, 150);
  end
  wait_us(2000.0);
  check(errors_model.missing_count[0] == 2 * $size(ReviewGapDistances), $sformatf(
        "model counted %0d gaps, expected %0d", errors_model.missing_count[0],
        2 * $size(ReviewGapDistances)));
  errors_expect_ingress("after the gaps");
  foreach (ReviewGapDistances[g]) begin
    review_check_gaps(0, first_start[g], first_end[g], second_start[g], second_end[g], 1'b1,
                      $sformatf("double_gap %0d frames apart", ReviewGapDistances[g]));
  end
  stop_talkers();
endtask

bmcr_codec_frame review_last_checked[NumStreams];

// The word-clock edge after a regular rise moves by shift bit clocks, earlier or later. With
// keep_grid the edges after it stay on the synthesizer's old grid, otherwise the synthesizer
// goes on from the moved edge, so that one period has the wrong length. The codec checks of the
// given ports stop at the regular rise, after the frame before it has been checked.
task automatic review_move_edge(int shift, bit keep_grid, logic [NumStreams-1:0] ports,
                                output logic [LocalTimeW-1:0] regular_edge,
                                output logic [LocalTimeW-1:0] moved_edge);
  longint unsigned rise;
  longint unsigned target;
  @(posedge wclk);
  regular_edge = wclk_rise_times[$];
  rise = bclk_falls;
  target = rise + longint'(BitsPerPeriod) + longint'(shift);
  repeat (4) @(negedge bclk);
  for (int unsigned p = 0; p < NumStreams; p++) begin
    if (!ports[p]) continue;
    port_mode[p] = PortUnchecked;
    review_last_checked[p] = codec_log[p][$];
  end
  if (!keep_grid) begin
    // the grid moves once the rise it would now give has passed
    if (shift > 0) while (bclk_falls < rise + BitsPerPeriod / 2 + 44) @(negedge bclk);
    wclk_phase = (wclk_phase + longint'(BitsPerPeriod) - longint'(shift)) % BitsPerPeriod;
    while (bclk_falls < target) @(negedge bclk);
    moved_edge = wclk_rise_times[$];
  end else if (shift < 0) begin
    while (bclk_falls < target) @(negedge bclk);
    force wclk = 1'b1;
    moved_edge = local_at_now();
    wclk_rise_times.push_back(moved_edge);

    // the synthesizer's own rise finds the pin already high
    while (bclk_falls < rise + BitsPerPeriod) @(negedge bclk);
    void'(wclk_rise_times.pop_back());
    release wclk;
  end else begin
    while (bclk_falls < rise + BitsPerPeriod - 100) @(negedge bclk);
    force wclk = 1'b0;
    while (bclk_falls < rise + BitsPerPeriod) @(negedge bclk);
    void'(wclk_rise_times.pop_back());
    while (bclk_falls < target) @(negedge bclk);
    force wclk = 1'b1;
    moved_edge = local_at_now();
    wclk_rise_times.push_back(moved_edge);
    @(negedge bclk);
    release wclk;
  end
endtask

// The port's period rule of the interface (Codec ports, Frame timing and Groups and silence)
// for edges at the given bit clocks after the start of a period whose group plays, with the
// group's samples in its first used_bits. Returns the events that the port must report.
function automatic void review_period_rule(int edges[$], int unsigned used_bits, int limit,
                                           output bit underrun, output bit missed);
  int start;
  int origin;
  int edge_time;
  int since;
  int next;
  bit cut;
  bit wrapped;
  start = 0;
  origin = 0;
  cut = 1'b0;
  wrapped = 1'b0;
  underrun = 1'b0;
  missed = 1'b0;
  next = 0;
  forever begin
    if (next < edges.size() && edges[next] <= origin + int'(BitsPerPeriod)) begin
      edge_time = edges[next];
      next++;
      since = edge_time - start;
      if (since >= int'(BitsPerPeriod) / 2 + int'(wrapped)) begin
        // a group still sending is cut short, and the next group is lost
        if (!cut && int'(used_bits) > since) begin
          underrun = 1'b1;
          missed = 1'b1;
        end
        start = edge_time;
        cut = 1'b0;
      end else if (since >= 24) begin
        if (!cut && int'(used_bits) > since) underrun = 1'b1;
        cut = 1'b1;
      end else begin
        start = edge_time;
        cut = 1'b0;
      end
      origin = edge_time;
      wrapped = 1'b0;
    end else begin
      if (origin + int'(BitsPerPeriod) > limit) break;
      origin = origin + int'(BitsPerPeriod);
      start = origin;
      cut = 1'b0;
      wrapped = 1'b1;
    end
  end
endfunction

// Reference port p after a moved edge: frames up to the next edge after it may be silent or
// play the next indices early. From that edge on, one group may be silent, and every other frame
// plays the next index within tolerance_ns of its due time. Restarts the integrity check.
function automatic void review_after_edge_reference(int unsigned p, logic [IndexW-1:0] next_index,
                                                    logic [LocalTimeW-1:0] regular_edge,
                                                    logic [LocalTimeW-1:0] next_edge,
                                                    real tolerance_ns, string what);
  bmcr_codec_frame frame;
  logic [IndexW-1:0] index;
  logic [IndexW-1:0] expected;
  real error_ns;
  real worst;
  int unsigned after;
  bit silent_seen;
  bit full;
  silent_seen = 1'b0;
  after = 0;
  worst = 0.0;
  expected = next_index + 2;
  for (int unsigned j = 0; j < codec_log[p].size(); j++) begin
    frame = codec_log[p][j];
    if (local_diff_ns(frame.start, regular_edge) < 0.0) continue;
    if (local_diff_ns(frame.start, next_edge) < 0.0) begin
      if (frame.bits < SlotBits * stream_cfg[p].channels) continue;
      if (errors_frame_silent(frame)) begin
        note($sformatf("%s: port %0d frame %0d of %0d bits is silent", what, p, frame.number,
                       frame.bits));
        continue;
      end
      index = integ_full_index(p, frame.sample(0) [15:0]);
      full  = 1'b1;
      for (int unsigned c = 0; c < stream_cfg[p].channels; c++)
        full &= frame.sample(c) == sample_code(p, c, index);
      check(full && (index == next_index || index == next_index + 1), $sformatf(
            "%s: port %0d frame %0d before the next edge plays 0x%06h, expected index %0d or %0d",
            what, p, frame.number, frame.sample(0), next_index, next_index + 1));
      note($sformatf("%s: port %0d frame %0d of %0d bits plays index %0d", what, p, frame.number,
                     frame.bits, index));
      continue;
    end
    check(frame.bits == frame_bits(stream_cfg[p].rate), $sformatf(
          "%s: port %0d frame %0d after the next edge has %0d bits", what, p, frame.number,
          frame.bits));
    if (errors_frame_silent(frame) && !silent_seen &&
        after < frames_per_group(stream_cfg[p].rate)) begin
      note($sformatf("%s: port %0d frame %0d at the next edge is silent", what, p, frame.number));
      silent_seen = 1'b1;
      expected++;
      after++;
      continue;
    end
    for (int unsigned c = 0; c < stream_cfg[p].channels; c++) begin
      check(frame.sample(c) == sample_code(p, c, expected), $sformatf(
            "%s: port %0d frame %0d slot %0d plays 0x%06h, expected index %0d (0x%06h)", what, p,
            frame.number, c, frame.sample(c), expected, sample_code(p, c, expected)));
    end
    error_ns = departure_error_ns(p, frame, expected);
    if (timing_abs(error_ns) > worst) worst = timing_abs(error_ns);
    check(timing_abs(error_ns) <= tolerance_ns, $sformatf(
          "%s: port %0d index %0d leaves %0.1f ns from its due time, limit %0.0f ns", what, p,
          expected, error_ns, tolerance_ns));
    expected++;
    after++;
  end
  check(after >= 20, $sformatf("%s: port %0d has %0d frames after the next edge", what, p, after));
  note($sformatf("%s: port %0d, %0d frames after the next edge, worst departure %0.1f ns", what,
                 p, after, worst));
  integ_next[p] = expected;
  port_mode[p] = PortIntegrity;
endfunction

// Resampled port p: from the next edge on, after one group that may be silent, the read
// position follows on from the last checked frame by one ratio per frame period.
function automatic void review_after_edge_resampled(int unsigned p, bmcr_codec_frame last_checked,
                                                    logic [LocalTimeW-1:0] regular_edge,
                                                    logic [LocalTimeW-1:0] next_edge,
                                                    string what);
  bmcr_codec_frame frame;
  real frame_ns;
  int unsigned periods;
  int unsigned after;
  bit silent_seen;
  bit tracking;
  silent_seen = 1'b0;
  after = 0;
  tracking = 1'b0;
  frame_ns = 1.0e9 / real'(rate_hz(stream_cfg[p].rate));
  for (int unsigned j = 0; j < codec_log[p].size(); j++) begin
    frame = codec_log[p][j];
    if (local_diff_ns(frame.start, next_edge) < 0.0) continue;
    if (!tracking && !silent_seen && errors_frame_silent(frame)) begin
      silent_seen = 1'b1;
      continue;
    end
    if (!tracking) begin
      periods = $rtoi(local_diff_ns(frame.start, last_checked.start) / frame_ns + 0.5);
      model_position[p] = model_position[p] +
          PosW'(longint'(periods - 1) * ((longint'(1) << PosFracW) + model_step[p]));
      tracking = 1'b1;
      note($sformatf("%s: port %0d frame %0d, %0d frame periods after the last checked one",
                     what, p, frame.number, periods));
    end
    check(model_track(p, frame), $sformatf(
          "%s: port %0d frame %0d: no read position near x = %0d + 0x%08h matches", what, p,
          frame.number, model_position[p][PosW-1:PosFracW], model_position[p][PosFracW-1:0]));
    after++;
  end
  check(after >= 20, $sformatf("%s: port %0d has %0d frames after the next edge", what, p, after));
  port_mode[p] = PortModel;
endfunction

// wclk_short, wclk_long: on a locked reference and a resampled stream, two rounds of one edge
// moved with the grid kept, then one period of the wrong length. After each, every reference
// sample plays the index due at its departure within half a frame, as the lost group test after
// lock requires, with no realignment, and the events follow the period rule. The loops see the
// moved edge as a phase error, so the departure error itself is only reported. The early edge
// of wclk_short finds a 16-channel reference group still sending, so the next group is lost.
localparam int unsigned ReviewEdgeRounds = 3;

task automatic review_wclk_test(int shift, int unsigned channels, string what);
  logic [LocalTimeW-1:0] regular_edge;
  logic [LocalTimeW-1:0] moved_edge;
  logic [LocalTimeW-1:0] next_edge;
  logic [IndexW-1:0] next_index;
  bmcr_codec_frame last_checked;
  logic [31:0] data;
  int edges[$];
  bit underrun;
  bit missed;
  bit keep_grid;
  real tolerance_ns;
  real took_us;
  string name;
  watchdog_cycles = 64'd28_000_000;
  timing_defaults();
  timing_reference(0, channels, 0, 192, 48, 400_000);
  timing_resampled(1, 8, 3072, PayloadRandom, -30.0);
  timing_silent_rest();
  bringup(0);
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, what, took_us);
  wait_us(1000.0);
  for (int unsigned round = 0; round < ReviewEdgeRounds; round++) begin
    keep_grid = round + 1 < ReviewEdgeRounds;
    name = $sformatf("%s round %0d, %s", what, round, keep_grid ? "grid kept" : "grid moved");
    tolerance_ns = ErrorsFrameNs / 2.0 + MutantsSlackNs;
    timing_window_open(0);
    wait_us(1000.0);
    note($sformatf("%s: before the edge port 0 departs %0.1f to %0.1f ns from due", name,
                   integ_departure_min[0], integ_departure_max[0]));
    check(integ_aligned[0] && model_aligned[1] && integ_failures[0] == 0 &&
              model_failures[1] == 0, $sformatf("%s: the ports are not checked before the edge",
                                                name));
    for (int unsigned s = 0; s < 2; s++) apb_write(stream_reg(s, RegEvents), EventsAll);
    review_move_edge(shift, keep_grid, 4'b0011, regular_edge, moved_edge);
    next_index = integ_next[0];
    last_checked = review_last_checked[1];
    note($sformatf("%s: edge moved by %0d bit clocks, %0.1f ns after the regular one", name, shift,
                   local_diff_ns(moved_edge, regular_edge)));
    wait_us(1000.0);
    next_edge = errors_wclk_after(moved_edge, 1);
    review_after_edge_reference(0, next_index, regular_edge, next_edge, tolerance_ns, name);
    review_after_edge_resampled(1, last_checked, regular_edge, next_edge, name);

    // events of the interface's period rule for the edges seen
    edges.delete();
    foreach (wclk_rise_times[i]) begin
      if (local_diff_ns(wclk_rise_times[i], regular_edge) > 0.0 &&
          local_diff_ns(wclk_rise_times[i], regular_edge) < 2000.0 * bclk_period_ns())
        edges.push_back($rtoi(local_diff_ns(wclk_rise_times[i], regular_edge) / bclk_period_ns() + 0.5));
    end
    for (int unsigned s = 0; s < 2; s++) begin
      review_period_rule(edges, SlotBits * stream_cfg[s].channels, 1600, underrun, missed);
      apb_read(stream_reg(s, RegEvents), data);
      note($sformatf("%s: stream %0d EVENTS 0x%03h, expected PORT_UNDERRUN %0b GROUP_MISSED %0b",
                     name, s, data, underrun, missed));
      check(data[EvGroupMissed] == missed && data[EvPortUnderrun] == underrun, $sformatf(
            "%s: stream %0d EVENTS 0x%03h, expected PORT_UNDERRUN %0b and GROUP_MISSED %0b", name,
            s, data, underrun, missed));
      check(data[2:0] == 3'b000 && !data[EvUnderrun], $sformatf(
            "%s: stream %0d EVENTS 0x%03h, an ingress or playout event", name, s, data));
    end
    check(timing_locked && timing_lock_fall.size() == 0, $sformatf(
          "%s: STATUS.SERVO_LOCK dropped after the edge", name));
    if (keep_grid) wait_us(3000.0);
  end
  expect_played(100);
  timing_watch_run = 1'b0;
  stop_talkers();
endtask

// cycle in which each APB access phase ends
longint unsigned review_access_cycle[$];
logic [ApbAddrW-1:0] review_access_addr[$];

always @(posedge clk) begin
  if (rst_n === 1'b1 && apb_req.psel && apb_req.penable && apb_rsp.pready === 1'b1) begin
    review_access_cycle.push_back(cycle);
    review_access_addr.push_back(apb_req.paddr);
  end
end

function automatic longint unsigned review_last_access(logic [ApbAddrW-1:0] addr);
  for (int i = review_access_addr.size() - 1; i >= 0; i--)
    if (review_access_addr[i] == addr) return review_access_cycle[i];
  return 0;
endfunction

localparam int unsigned ReviewTurnCycles = 12;
localparam int unsigned ReviewShortDepth = 100;

// commit_turns: shadow writes that follow a COMMIT of all four streams count for a stream only
// if their access phase ends by the cycle in which its turn starts, 12 cycles a turn. The last
// two rounds end the writes in the cycle of the turn and in the cycle after it.
task automatic test_commit_turns();
  logic [31:0] data;
  longint unsigned committed;
  longint unsigned written[NumStreams];
  int unsigned old_depth[NumStreams];
  int unsigned new_depth[NumStreams];
  int unsigned used_depth;
  longint unsigned started;
  longint unsigned lead;
  int unsigned boundaries;
  watchdog_cycles = 64'd3_000_000;
  for (int unsigned s = 0; s < NumStreams; s++) begin
    stream_cfg[s] = stream_on(2, Rate48k, 1000 * s, 192, 48, 6, 400_000);
    port_mode[s] = PortUnchecked;
  end
  bringup(0);
  boundaries = 0;
  for (int unsigned round = 0; round < 4; round++) begin
    // old shadows: streams 0 and 2 fit, 1 and 3 are one too short; the writes swap that
    for (int unsigned s = 0; s < NumStreams; s++) begin
      old_depth[s] = s % 2 == 0 ? 192 : ReviewShortDepth;
      new_depth[s] = s % 2 == 0 ? ReviewShortDepth : 192;
      apb_write(stream_reg(s, RegDepth), 32'(old_depth[s]));
    end
    for (int unsigned s = 0; s < NumStreams; s++) apb_write(stream_reg(s, RegEvents), EventsAll);
    apb_write(RegCommit, 32'hF);
    @(negedge clk);
    committed = review_last_access(RegCommit);
    if (round < 2) begin
      apb_write(stream_reg(0, RegDepth), 32'(new_depth[0]));
      apb_write(stream_reg(1, RegDepth), 32'(new_depth[1]));
      apb_write(stream_reg(3, RegDepth), 32'(new_depth[3]));
      while (cycle < committed + 2 * ReviewTurnCycles + 4 + round * 20) @(posedge clk);
      apb_write(stream_reg(2, RegDepth), 32'(new_depth[2]));
    end else begin
      // each write ends in the cycle its turn starts (round 2) or one cycle later (round 3)
      started = cycle;
      apb_write(stream_reg(0, RegDepth), 32'(new_depth[0]));
      @(negedge clk);
      lead = review_last_access(stream_reg(0, RegDepth)) - started;
      for (int unsigned s = 1; s < NumStreams; s++) begin
        while (cycle + lead + 1 < committed + ReviewTurnCycles * s + (round - 2)) @(posedge clk);
        apb_write(stream_reg(s, RegDepth), 32'(new_depth[s]));
      end
    end
    @(negedge clk);
    for (int unsigned s = 0; s < NumStreams; s++) begin
      written[s] = review_last_access(stream_reg(s, RegDepth)) - committed;
      if (s > 0 && written[s] == ReviewTurnCycles * s + (round == 3 ? 1 : 0)) boundaries++;
    end
    wait_commit_idle();
    for (int unsigned s = 0; s < NumStreams; s++) begin
      used_depth = written[s] <= ReviewTurnCycles * s ? new_depth[s] : old_depth[s];
      apb_read(stream_reg(s, RegState), data);
      note($sformatf(
           "commit_turns round %0d: stream %0d DEPTH written %0d cycles after the COMMIT, turn at %0d, REFUSAL %0d",
           round, s, written[s], ReviewTurnCycles * s, data[10:8]));
      check(data[10:8] == (used_depth == ReviewShortDepth ? 3'd3 : 3'd0), $sformatf(
            "commit_turns round %0d: stream %0d REFUSAL %0d, expected the check of DEPTH %0d",
            round, s, data[10:8], used_depth));
      apb_expect(stream_reg(s, RegEvents), used_depth == ReviewShortDepth ?
                 32'(1) << EvCommitError : 32'h0, 32'(1) << EvCommitError, $sformatf(
                 "commit_turns round %0d: stream %0d COMMIT_ERROR", round, s));
    end

    // the next commit takes every write
    apb_write(RegCommit, 32'hF);
    wait_commit_idle();
    for (int unsigned s = 0; s < NumStreams; s++) begin
      apb_read(stream_reg(s, RegState), data);
      check(data[10:8] == (new_depth[s] == ReviewShortDepth ? 3'd3 : 3'd0), $sformatf(
            "commit_turns round %0d: stream %0d REFUSAL %0d after a second COMMIT, DEPTH %0d",
            round, s, data[10:8], new_depth[s]));
    end
  end
  check(boundaries >= 4, $sformatf(
        "commit_turns: only %0d writes ended in the cycle of a turn or the one after", boundaries));
endtask

// jitter-buffer port budget over the periods counted since bmcr_budget_pkg::start()
function automatic void review_budget_report();
  real periods;
  real mean_busy;
  check(bmcr_budget_pkg::jb_probes == 1 && bmcr_budget_pkg::tap_probes == 1 &&
            bmcr_budget_pkg::job_probes == 1 && bmcr_budget_pkg::edge_probes == 1 &&
            bmcr_budget_pkg::counters == 1, $sformatf(
        "port budget: %0d jitter-buffer RAMs, %0d and %0d resampler probes, %0d time bases, %0d counters bound",
        bmcr_budget_pkg::jb_probes, bmcr_budget_pkg::tap_probes, bmcr_budget_pkg::job_probes,
        bmcr_budget_pkg::edge_probes, bmcr_budget_pkg::counters));
  check(bmcr_budget_pkg::periods >= 100 && bmcr_budget_pkg::jobs >= 100, $sformatf(
        "port budget: %0d word-clock periods and %0d jobs counted", bmcr_budget_pkg::periods,
        bmcr_budget_pkg::jobs));
  check(bmcr_budget_pkg::orphan_taps == 0, $sformatf(
        "port budget: %0d tap reads outside any accepted job", bmcr_budget_pkg::orphan_taps));
  periods = bmcr_budget_pkg::periods > 0 ? real'(bmcr_budget_pkg::periods) : 1.0;
  mean_busy = real'(bmcr_budget_pkg::total_busy) / periods;
  note($sformatf(
       "figure jb_port_busy mean %0.1f worst %0d cycles a period (mean at most %0d) over %0d periods",
       mean_busy, bmcr_budget_pkg::worst_busy, bmcr_budget_pkg::MeanBusyBudget,
       bmcr_budget_pkg::periods));
  note($sformatf(
       "figure resampler_issue mean %0.1f worst %0d cycles a period (at most %0d), taps mean %0.1f worst %0d, lost taps worst %0d a period",
       real'(bmcr_budget_pkg::total_issues) / periods, bmcr_budget_pkg::worst_issues,
       bmcr_budget_pkg::IssueBudget, real'(bmcr_budget_pkg::total_taps) / periods,
       bmcr_budget_pkg::worst_taps, bmcr_budget_pkg::worst_lost));
  note($sformatf(
       "figure job_issue worst %0d cycles (%0d taps and %0d lost) over %0d jobs (at most %0d)",
       bmcr_budget_pkg::JobTaps + bmcr_budget_pkg::worst_job_lost, bmcr_budget_pkg::JobTaps,
       bmcr_budget_pkg::worst_job_lost, bmcr_budget_pkg::jobs, bmcr_budget_pkg::JobIssueBudget));
  check(mean_busy <= real'(bmcr_budget_pkg::MeanBusyBudget), $sformatf(
        "port budget: the port is busy %0.1f cycles a period on average, more than %0d", mean_busy,
        bmcr_budget_pkg::MeanBusyBudget));
  check(bmcr_budget_pkg::over_budget == 0, $sformatf(
        "port budget: %0d periods with the port busy over %0d cycles or over %0d issue cycles",
        bmcr_budget_pkg::over_budget, bmcr_budget_pkg::PeriodCycles, bmcr_budget_pkg::IssueBudget));
  check(bmcr_budget_pkg::JobTaps + bmcr_budget_pkg::worst_job_lost <=
            bmcr_budget_pkg::JobIssueBudget, $sformatf(
        "port budget: a job takes %0d issue cycles, more than %0d",
        bmcr_budget_pkg::JobTaps + bmcr_budget_pkg::worst_job_lost,
        bmcr_budget_pkg::JobIssueBudget));
endfunction

task automatic tests_review_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "commit_overlap": test_commit_overlap();
    "commit_overlap_orders": test_commit_overlap_orders();
    "commit_random": test_commit_random();
    "commit_turns": test_commit_turns();
    "double_gap": test_double_gap();
    "wclk_short": review_wclk_test(-112, 16, "wclk_short");
    "wclk_long": review_wclk_test(88, 8, "wclk_long");
    default: found = 1'b0;
  endcase

  // a name ending in _random runs its base test, the list line giving the random start state
  if (!found && name.len() > 7 && name.substr(name.len() - 7, name.len() - 1) == "_random") begin
    run_test(name.substr(0, name.len() - 8));
    found = 1'b1;
  end
endtask
