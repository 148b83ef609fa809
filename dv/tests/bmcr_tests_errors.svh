// error and reset tests

localparam int unsigned ErrorsFullLevelFrames = 26;
localparam int unsigned ErrorsLongRamp = 22;
localparam real ErrorsFrameNs = 1.0e9 / 48_000.0;

bmcr_model_pkg::bmcr_model errors_model = new();
int unsigned errors_fed;
bit errors_feed_on;
logic [IndexW-1:0] errors_lookup[NumStreams][logic [SampleW-1:0]];

function automatic bit errors_frame_silent(bmcr_codec_frame frame);
  foreach (frame.word[j]) if (frame.word[j] != 0) return 0;
  return 1;
endfunction

// an index from before the stream's current start
function automatic bit errors_before_anchor(int unsigned s, logic [IndexW-1:0] index);
  int distance;
  if (!errors_model.streams[s].active) return 1;
  distance = bmcr_model_pkg::index_diff(index, errors_model.streams[s].first_valid);
  return distance < 0;
endfunction

// playout position that the ingress sees, estimated from the codec output: while frame F
// plays, group F + 1 has been produced and the read index has moved on to F + 2
function automatic bmcr_model_pkg::play_view_t errors_play_view(int unsigned s);
  bmcr_model_pkg::play_view_t view;
  bmcr_codec_frame frame;
  int unsigned count;
  bit audible;
  logic [63:0] now;
  logic [IndexW-1:0] index;
  view = '{valid: 0, tail: '0, horizon: '0};
  count = codec_log[s].size();
  audible = 0;

  // newest full-level frame of the last 64, counted on to the frame being produced
  for (int unsigned back = 1; back <= 64 && back <= count; back++) begin
    frame = codec_log[s][count-back];
    audible |= !errors_frame_silent(frame);
    if (errors_lookup[s].exists(frame.sample(0))) begin
      index = errors_lookup[s][frame.sample(0)];
      if (errors_before_anchor(s, index)) return view;
      view.valid = 1;
      view.horizon = index + IndexW'(back) + 2;
      view.tail = view.horizon - IndexW'(HistoryTaps);
      return view;
    end
  end
  if (!audible) return view;

  // otherwise the index due now, from the talker's history
  now   = local_ns_now();
  index = talker_newest[s];
  for (int unsigned i = 0; i < 400; i++) begin
    if (history_has(s, index) && history_due[s][index%HistoryDepth] <= now + 64'd21_000) begin
      if (errors_before_anchor(s, index)) return view;
      view.valid = 1;
      view.horizon = index + 1;
      view.tail = view.horizon - IndexW'(HistoryTaps);
      return view;
    end
    index--;
  end
  return view;
endfunction

// cycles with play valid low up to the first beat of the stream's latest start
longint unsigned errors_anchor_low_cycles[NumStreams];

// The published view of the packet's first beat (the Beatrice-MCR unit specification, Ingress,
// Behaviour). After a start or resynchronization the tail still belongs to the old anchor and
// is ignored until play valid has been low.
function automatic bmcr_model_pkg::play_view_t errors_packet_view(bmcr_packet packet);
  bmcr_model_pkg::play_view_t view;
  int unsigned s;
  s = packet.tuser_stream;
  view = '{valid: 0, tail: '0, horizon: '0};
  if (packet.play.valid !== 1'b1) return view;
  if (packet.play_low_cycles <= errors_anchor_low_cycles[s]) return view;
  view.valid = 1;
  view.tail = packet.play.tail;
  view.horizon = packet.play.horizon;
  return view;
endfunction

// model feed: every packet the driver sent, in order, with the local time of its first beat
function automatic void errors_apply(bmcr_packet packet);
  bmcr_model_pkg::packet_result_t result;
  bmcr_model_pkg::play_view_t view;
  logic [SampleW-1:0] beats[];
  int unsigned s;
  int unsigned channels;
  string outcome;
  s = packet.tuser_stream;
  beats = new[packet.beats.size()];
  foreach (packet.beats[b]) beats[b] = packet.beats[b];

  // heads are popped at the read position, the tail plus 31
  if (packet.play_seen) begin
    view = errors_packet_view(packet);
    if (view.valid) begin
      errors_model.streams[s].retire_timestamps(view.tail + IndexW'(HistoryTaps));
    end
  end else begin
    view = errors_play_view(s);
    if (view.valid) errors_model.streams[s].retire_timestamps(view.horizon);
  end
  result = errors_model.packet(
      s,
      packet.first_index,
      packet.pres_ns[31:0],
      beats,
      packet.first_beat_time[LocalTimeW-1:FracW],
      view
  );
  if (result.action inside {bmcr_model_pkg::PktStart, bmcr_model_pkg::PktResync}) begin
    errors_anchor_low_cycles[s] = packet.play_low_cycles;
  end
  channels = errors_model.active_cfg[s].channels;
  for (int unsigned k = 0; k < result.frames_written; k++) begin
    if (beats[k*channels] != 0) errors_lookup[s][beats[k*channels]] = packet.first_index + k;
  end
  outcome = bmcr_model_pkg::bmcr_model::describe(result);
  note($sformatf(
       "model: stream %0d index %0d beats %0d: %s", s, packet.first_index, beats.size(), outcome));
endfunction

initial begin : errors_feeder
  forever begin
    @(posedge clk);
    while (errors_fed < axis_sent.size()) begin
      if (errors_feed_on) errors_apply(axis_sent[errors_fed]);
      errors_fed++;
    end
  end
end

// start feeding from the next packet the driver completes
task automatic errors_feed_start();
  errors_fed = axis_sent.size();
  errors_feed_on = 1'b1;
endtask

// mirror of the bring-up writes
function automatic void errors_model_bringup(int unsigned reference);
  for (int unsigned s = 0; s < NumStreams; s++) begin
    void'(errors_model.write(stream_reg(s, RegCfg), cfg_word(stream_cfg[s])));
    void'(errors_model.write(stream_reg(s, RegBase), 32'(stream_cfg[s].base)));
    void'(errors_model.write(stream_reg(s, RegDepth), 32'(stream_cfg[s].depth)));
    void'(errors_model.write(stream_reg(s, RegFillTarget), 32'(stream_cfg[s].fill_target)));
    void'(errors_model.write(stream_reg(s, RegPacketFrames), 32'(stream_cfg[s].packet_frames)));
    void'(errors_model.write(stream_reg(s, RegLatency), 32'(stream_cfg[s].latency_ns)));
  end
  void'(errors_model.write(RegCtrl, {26'd0, 2'(reference), 4'd0}));
  void'(errors_model.write(RegServoAcq, global_cfg.servo_acq));
  void'(errors_model.write(RegServoTrk, global_cfg.servo_trk));
  void'(errors_model.write(RegLockThreshold, global_cfg.lock_threshold));
  void'(errors_model.write(RegUnlockThreshold, global_cfg.unlock_threshold));
  void'(errors_model.write(RegLockCount, global_cfg.lock_count));
  void'(errors_model.write(RegHoldoverTicks, global_cfg.holdover_ticks));
  void'(errors_model.write(RegFreqLimit, global_cfg.freq_limit));
  void'(errors_model.write(RegCodecLatency, global_cfg.codec_latency_ns));
  void'(errors_model.write(RegRateShifts, global_cfg.rate_shifts));
  void'(errors_model.write(RegFillShifts, global_cfg.fill_shifts));
  void'(errors_model.write(RegFillLimit, global_cfg.fill_limit));
  void'(errors_model.write(RegCtrl, {26'd0, 2'(reference), 4'd1}));
endfunction

task automatic errors_bringup(int unsigned reference);
  bringup(reference);
  errors_model_bringup(reference);
endtask

// register access against the model
task automatic errors_write(logic [ApbAddrW-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  bit slverr;
  slverr = errors_model.write(addr, data, strb);
  apb_write(addr, data, strb, slverr);
endtask

task automatic errors_read(logic [ApbAddrW-1:0] addr, string what);
  logic [31:0] expected;
  logic [31:0] known;
  logic [31:0] data;
  bit slverr;
  errors_model.read(addr, expected, known, slverr);
  apb_read(addr, data, slverr);
  if (slverr) begin
    check(data == 0, $sformatf("read 0x%03h %s: pslverr with data 0x%08h", addr, what, data));
  end else begin
    check(
        (data & known) == (expected & known), $sformatf(
        "read 0x%03h %s: 0x%08h, model 0x%08h under mask 0x%08h", addr, what, data, expected, known
        ));
  end
  errors_model.read_effect(addr);
  if (errors_model.irq_known()) begin
    check(irq === errors_model.irq(), $sformatf(
          "irq_o %b after reading 0x%03h %s, model %b", irq, addr, what, errors_model.irq()));
  end
endtask

// counters and the EVENTS bits that the model predicts for one stream, returning the mismatches
task automatic errors_compare_stream(int unsigned s, string what, logic [31:0] mask,
                                     output int unsigned mismatches);
  logic [31:0] data;
  logic [31:0] expected;
  mismatches = 0;
  mask = mask & 32'(errors_model.events_known(s));
  apb_read(stream_reg(s, RegEvents), data);
  if ((data & mask) != (32'(errors_model.events[s]) & mask)) mismatches++;
  check((data & mask) == (32'(errors_model.events[s]) & mask), $sformatf(
        "%s: stream %0d EVENTS 0x%03h, model 0x%03h under mask 0x%03h",
        what,
        s,
        data,
        errors_model.events[s],
        mask
        ));

  // a counter is compared where its EVENTS bit is
  for (int unsigned e = EvLate; e <= EvDiscont; e++) begin
    if (!mask[e]) continue;
    case (e)
      EvLate: expected = errors_model.late_count[s];
      EvMissing: expected = errors_model.missing_count[s];
      default: expected = errors_model.discont_count[s];
    endcase
    apb_read(stream_reg(s, RegLateCount + ApbAddrW'(4 * e)), data);
    if (data != expected) mismatches++;
    check(data == expected, $sformatf(
          "%s: stream %0d %s %0d, model %0d",
          what,
          s,
          e == EvLate ? "LATE_COUNT" : e == EvMissing ? "MISSING_COUNT" : "DISCONT_COUNT",
          data,
          expected
          ));
  end
endtask

task automatic errors_expect_ingress(string what, logic [31:0] mask = EventsAll);
  int unsigned mismatches;
  for (int unsigned s = 0; s < NumStreams; s++) errors_compare_stream(s, what, mask, mismatches);
endtask

task automatic errors_clear_all();
  for (int unsigned s = 0; s < NumStreams; s++) begin
    errors_write(stream_reg(s, RegEvents), EventsAll);
    errors_write(stream_reg(s, RegLateCount), 32'd0);
    errors_write(stream_reg(s, RegMissingCount), 32'd0);
    errors_write(stream_reg(s, RegDiscontCount), 32'd0);
  end
endtask

task automatic errors_expect_state(int unsigned s, bmcr_stream_state_e state, string what);
  apb_expect(stream_reg(s, RegState), 32'(state), 32'h7, $sformatf("stream %0d STATE %s", s, what));
endtask

// shift that turns the written frame n into the seen frame, -1 when unknown, -2 when none does
function automatic int errors_frame_shift(int unsigned p, bmcr_codec_frame frame,
                                          logic [IndexW-1:0] index);
  int unsigned channels;
  bit any_source;
  bit fits;
  channels   = errors_model.active_cfg[p].channels;
  any_source = 0;
  for (int unsigned c = 0; c < channels; c++) begin
    any_source |= errors_model.streams[p].written(c, index) != 0;
  end
  if (!any_source) begin
    for (int unsigned c = 0; c < channels; c++) if (frame.sample(c) != 0) return -2;
    return -1;
  end
  for (int k = 0; k <= MuteShift; k++) begin
    fits = 1;
    for (int unsigned c = 0; c < channels && fits; c++) begin
      fits = bmcr_model_pkg::mute_sample(errors_model.streams[p].written(c, index), k) ==
          frame.sample(c);
    end
    if (fits) return k;
  end
  return -2;
endfunction

// the reference output against the written rings: runs of consecutive indices, the mute ramp
// one step a frame, full level away from gaps, zero in gaps, departure on schedule
function automatic int errors_check_playout(int unsigned p, int unsigned first, int unsigned last,
                                            bit ramp_start, bit abrupt_end, bit full_gap_ramp,
                                            string what, bit on_schedule = 1'b1, bit steady = 1'b1);
  int unsigned channels;
  int decoded[$];
  logic [IndexW-1:0] frame_index[$];
  int shift[$];
  int owner[$];
  int run_first[$];
  int run_last[$];
  logic [IndexW-1:0] run_offset[$];
  bmcr_codec_frame frame;
  logic [IndexW-1:0] index;
  int run;
  int k;
  int count;
  int last_j;
  int last_k;
  int audible;
  int limit;
  real error_ns;
  channels = errors_model.active_cfg[p].channels;
  if (last > codec_log[p].size()) last = codec_log[p].size();
  count = last > first ? int'(last - first) : 0;
  check(count > 0, $sformatf("%s: port %0d has no frames to check", what, p));
  if (count == 0) return 0;

  // full-level frames and runs
  for (int j = 0; j < count; j++) begin
    frame = codec_log[p][first+j];
    decoded.push_back(0);
    frame_index.push_back('0);
    shift.push_back(-1);
    owner.push_back(-1);
    if (frame.bits != frame_bits(bmcr_rate_e'(errors_model.active_cfg[p].rate))) continue;
    check(frame_zero_above(frame, channels), $sformatf(
          "%s: port %0d frame %0d has data at or above slot %0d", what, p, frame.number, channels));
    check(frame_pads_zero(frame), $sformatf(
          "%s: port %0d frame %0d pad bits not zero", what, p, frame.number));
    if (errors_lookup[p].exists(frame.sample(0))) begin
      index = errors_lookup[p][frame.sample(0)];
      if (errors_frame_shift(p, frame, index) == 0) begin
        decoded[j] = 1;
        frame_index[j] = index;
        if (run_first.size() == 0 || index - IndexW'(j) != run_offset[run_offset.size()-1]) begin
          run_first.push_back(j);
          run_last.push_back(j);
          run_offset.push_back(index - IndexW'(j));
        end else begin
          run_last[run_last.size()-1] = j;
        end
      end
    end
  end
  check(run_first.size() > 0, $sformatf("%s: port %0d never plays at full level", what, p));
  if (run_first.size() == 0) return 0;

  // every frame belongs to the run before it, else to the run after it
  run = 0;
  for (int j = 0; j < count; j++) begin
    while (run + 1 < run_first.size() && j >= run_first[run+1]) run++;
    frame = codec_log[p][first+j];
    k = -2;
    if (frame.bits != frame_bits(bmcr_rate_e'(errors_model.active_cfg[p].rate))) begin
      owner[j] = run;
      frame_index[j] = run_offset[run] + IndexW'(j);
      continue;
    end
    if (j >= run_first[run] || run == 0) begin
      k = errors_frame_shift(p, frame, run_offset[run] + IndexW'(j));
      owner[j] = run;
    end
    if (k == -2 && j > run_last[run] && run + 1 < run_first.size()) begin
      k = errors_frame_shift(p, frame, run_offset[run+1] + IndexW'(j));
      owner[j] = run + 1;
    end
    if (k == -2 && j < run_first[run] && run == 0) owner[j] = 0;
    check(k != -2, $sformatf(
          "%s: port %0d frame %0d slot 0 0x%06h is no mute step of the expected index %0d",
          what,
          p,
          frame.number,
          frame.sample(
              0
          ),
          run_offset[owner[j]] + IndexW'(j)
          ));
    shift[j] = k;
    frame_index[j] = run_offset[owner[j]] + IndexW'(j);
  end

  // ramp and level per run
  for (int r = 0; r < run_first.size(); r++) begin
    audible = -1;
    for (int j = 0; j < count; j++) begin
      if (owner[j] == r && !errors_frame_silent(codec_log[p][first+j])) begin
        audible = j;
        break;
      end
    end
    last_j = -1;
    last_k = -1;
    for (int j = 0; j < count; j++) begin
      if (owner[j] != r || shift[j] < 0) continue;
      if (j < audible && !ramp_start) continue;
      if (j > run_last[r] && abrupt_end) continue;
      if (last_j >= 0) begin
        limit = j - last_j;
        check(shift[j] - last_k <= limit && last_k - shift[j] <= limit, $sformatf(
              "%s: port %0d frame %0d index %0d: mute shift %0d after %0d, more than a step a frame",
              what,
              p,
              codec_log[p][first+j].number,
              frame_index[j],
              shift[j],
              last_k
              ));
      end
      last_j = j;
      last_k = shift[j];
    end
    if (ramp_start && audible >= 0 && shift[audible] >= 0) begin
      check(shift[audible] >= ErrorsLongRamp, $sformatf(
            "%s: port %0d starts index %0d at mute shift %0d, not from silence",
            what,
            p,
            frame_index[audible],
            shift[audible]
            ));
    end
    for (
        int j = audible + ErrorsFullLevelFrames; steady && j <= run_last[r] && audible >= 0; j++
    ) begin
      if (owner[j] != r || decoded[j]) continue;
      if (errors_model.streams[p].gap_distance(frame_index[j]) <= int'(ErrorsFullLevelFrames))
        continue;
      fail($sformatf(
           "%s: port %0d frame %0d index %0d: mute shift %0d away from any gap",
           what,
           p,
           codec_log[p][first+j].number,
           frame_index[j],
           shift[j]
           ));
    end
  end

  // gaps ramp fully where the look-ahead allows it
  if (full_gap_ramp) begin
    foreach (errors_model.streams[p].gap_history_start[g]) begin
      if (g + 1 < errors_model.streams[p].gap_history_start.size() && bmcr_model_pkg::index_diff(
              errors_model.streams[p].gap_history_start[g+1],
              errors_model.streams[p].gap_history_end[g]
          ) < 100)
        continue;
      for (int j = 0; j < count; j++) begin
        if (shift[j] < 0) continue;
        if (frame_index[j] == errors_model.streams[p].gap_history_start[g] - 1 ||
            frame_index[j] == errors_model.streams[p].gap_history_end[g]) begin
          check(shift[j] >= ErrorsLongRamp, $sformatf(
                "%s: port %0d index %0d next to gap %0d..%0d plays at mute shift %0d",
                what,
                p,
                frame_index[j],
                errors_model.streams[p].gap_history_start[g],
                errors_model.streams[p].gap_history_end[g] - 1,
                shift[j]
                ));
        end
      end
    end
  end

  // departure of full-level frames, against the packet's own due time where one starts there
  for (int j = 0; j < count; j++) begin
    if (!on_schedule || !decoded[j]) continue;
    if (errors_model.streams[p].first_due.exists(frame_index[j])) begin
      error_ns = local_diff_ns(
          codec_log[p][first+j].start,
          ns_to_local(
              longint'(errors_model.streams[p].first_due[frame_index[j]]))
      ) - 2.5 * bclk_period_ns() - real'($signed(
          global_cfg.codec_latency_ns
      ));
    end else if (history_has(p, frame_index[j])) begin
      error_ns = departure_error_ns(p, codec_log[p][first+j], frame_index[j]);
    end else begin
      continue;
    end
    check(error_ns <= ErrorsFrameNs / 2.0 + 300.0 && error_ns >= -ErrorsFrameNs / 2.0 - 300.0,
          $sformatf(
          "%s: port %0d index %0d leaves %0.1f ns from its due time",
          what,
          p,
          frame_index[j],
          error_ns
          ));
  end
  note($sformatf(
       "%s: port %0d frames %0d to %0d, %0d runs, first full-level index %0d",
       what,
       p,
       first,
       last - 1,
       run_first.size(),
       run_offset[0] + IndexW'(run_first[0])
       ));
  return run_first.size();
endfunction

function automatic logic [LocalTimeW-1:0] errors_later(logic [LocalTimeW-1:0] when, real ns);
  return when + LocalTimeW'(longint'(ns * 65536.0));
endfunction

// frames fully inside a local-time window
function automatic int unsigned errors_frame_after(int unsigned p, logic [LocalTimeW-1:0] when);
  for (int unsigned j = 0; j < codec_log[p].size(); j++) begin
    if (local_diff_ns(codec_log[p][j].start, when) >= 0.0) return j;
  end
  return codec_log[p].size();
endfunction

// common set-up: reference stream 0 with four channels, other ports silent
task automatic errors_reference_setup(int unsigned latency_ns, int unsigned depth = 192);
  stream_cfg[0] = stream_on(4, Rate48k, 0, depth, 48, 6, latency_ns);
  talker_cfg[0] = talker_default(PayloadCode, 6, 32'(rng.next()));
  port_mode[0]  = PortUnchecked;
  for (int unsigned s = 1; s < NumStreams; s++) port_mode[s] = PortSilent;
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
endtask

// a one-shot talker fault, returning once the talker has used it
task automatic errors_fault(int unsigned s, fault_e kind, int argument);
  talker_fault_next(s, kind, argument);
  while (talker_fault[s] != FaultNone) @(posedge clk);
endtask

task automatic errors_wait_packets(int unsigned s, int unsigned count);
  int unsigned target;
  target = talker_packets[s] + count;
  while (talker_packets[s] < target) @(posedge clk);
endtask

// packet injected into a stream's queue, sent between talker packets
function automatic bmcr_packet errors_packet(int unsigned s, logic [IndexW-1:0] first,
                                             int unsigned frames, int unsigned channels,
                                             logic [63:0] pres_ns);
  bmcr_packet packet;
  packet = new();
  packet.stream = s;
  packet.tuser_stream = StreamW'(s);
  packet.first_index = first;
  packet.frames = frames;
  packet.channels = channels;
  packet.pres_ns = pres_ns;
  for (int unsigned k = 0; k < frames; k++) begin
    for (int unsigned c = 0; c < channels; c++)
    packet.beats.push_back(sample_code(s, c, first + k));
  end
  return packet;
endfunction

task automatic errors_send(bmcr_packet packet);
  talker_queue[packet.stream].push_back(packet);
  while (!axis_sent.size() || axis_sent[axis_sent.size()-1] != packet) @(posedge clk);
  repeat (4) @(posedge clk);
endtask

// late_packet: late by time in and out of sequence, late by index
task automatic test_late_packet();
  logic [IndexW-1:0] index;
  watchdog_cycles = 64'd2_500_000;
  errors_reference_setup(250_000);
  start_talkers(1'b0);
  wait_us(900.0);
  errors_expect_ingress("start-up");
  errors_clear_all();

  // stale packet whose due time has passed, out of sequence
  index = talker_newest[0] - 40;
  errors_send(errors_packet(0, index, 6, 4, local_ns_now() - 64'd600_000));

  // in-sequence packet whose due time has passed, so a gap follows
  errors_fault(0, FaultLate, 1_000_000);
  errors_wait_packets(0, 3);

  // due time ahead but index behind the playout
  index = talker_newest[0] - 30;
  errors_send(errors_packet(0, index, 6, 4, local_ns_now() + 64'd100_000));
  wait_us(800.0);
  check(errors_model.late_count[0] == 3, $sformatf(
        "model counted %0d late packets, expected 3", errors_model.late_count[0]));
  errors_expect_ingress("after late packets");
  check(errors_check_playout(0, 0, codec_log[0].size(), 1'b1, 1'b0, 1'b0, "late_packet") == 1,
        "late_packet: the reference does not play one unbroken run");
  stop_talkers();
endtask

// missing_packet: one-packet and two-packet gaps with a latency that allows the full ramp
task automatic test_missing_packet();
  watchdog_cycles = 64'd3_000_000;
  errors_reference_setup(1_000_000);
  start_talkers(1'b0);
  wait_us(1600.0);
  errors_expect_ingress("start-up");
  errors_clear_all();
  errors_fault(0, FaultSkip, 0);
  errors_wait_packets(0, 8);
  errors_fault(0, FaultSkip, 0);
  errors_fault(0, FaultSkip, 0);
  errors_wait_packets(0, 3);
  wait_us(1500.0);
  check(errors_model.missing_count[0] == 2, $sformatf(
        "model counted %0d gaps, expected 2", errors_model.missing_count[0]));
  errors_expect_ingress("after gaps");
  check(errors_check_playout(0, 0, codec_log[0].size(), 1'b1, 1'b0, 1'b1, "missing_packet") == 1,
        "missing_packet: the reference does not play one unbroken run");
  stop_talkers();
endtask

// discontinuity: stale duplicate, forward jump of a ring, backward restart
task automatic test_discontinuity();
  int runs;
  watchdog_cycles = 64'd4_000_000;
  errors_reference_setup(250_000);
  start_talkers(1'b0);
  wait_us(900.0);
  errors_expect_ingress("start-up");
  errors_clear_all();

  errors_fault(0, FaultRepeat, 0);
  errors_wait_packets(0, 4);
  wait_us(300.0);
  errors_expect_ingress("after a duplicate");
  check(errors_model.discont_count[0] == 1, "model: the duplicate is no discontinuity");

  talker_next[0] = talker_next[0] + 1000;
  wait_us(1200.0);
  errors_expect_ingress("after a forward jump");

  talker_next[0] = talker_next[0] - 5000;
  wait_us(1200.0);
  errors_expect_ingress("after a backward restart");
  check(errors_model.discont_count[0] == 3, $sformatf(
        "model counted %0d discontinuities, expected 3", errors_model.discont_count[0]));
  runs = errors_check_playout(0, 0, codec_log[0].size(), 1'b1, 1'b1, 1'b0, "discontinuity");
  check(runs == 3, $sformatf("discontinuity: %0d runs of the reference, expected 3", runs));
  errors_expect_state(0, StPlaying, "after both resynchronizations");
  stop_talkers();
endtask

// malformed: truncated packets, a packet too short for one frame, wrong and disabled streams
task automatic test_malformed();
  watchdog_cycles = 64'd4_500_000;
  errors_reference_setup(1_000_000);
  start_talkers(1'b0);
  wait_us(1600.0);
  errors_expect_ingress("start-up");
  errors_clear_all();
  errors_fault(0, FaultTruncate, 1);
  errors_wait_packets(0, 18);
  errors_fault(0, FaultTruncate, 22);
  errors_wait_packets(0, 18);
  errors_fault(0, FaultWrongStream, 1);
  errors_wait_packets(0, 6);
  errors_send(errors_packet(2, 32'd77, 6, 2, local_ns_now() + 64'd500_000));
  wait_us(1500.0);
  errors_expect_ingress("after malformed packets");
  check(
      errors_model.events[1][bmcr_model_pkg::EventMalformed] &&
            errors_model.events[2][bmcr_model_pkg::EventMalformed],
      "model: no MALFORMED on the disabled streams");
  check(errors_check_playout(0, 0, codec_log[0].size(), 1'b1, 1'b0, 1'b1, "malformed") == 1,
        "malformed: the reference does not play one unbroken run");
  stop_talkers();
endtask

// the reference index whose due time lies frames ahead of local time, sent from then on
task automatic errors_send_in_time(logic [IndexW-1:0] start, logic [63:0] base_ns,
                                   inout int unsigned sent, input int unsigned stop_at,
                                   input int unsigned lead_frames);
  logic [63:0] now;
  while (sent < stop_at) begin
    now = local_ns_now();
    if (now + 64'($rtoi(
            real'(lead_frames) * ErrorsFrameNs
        )) >= base_ns + 64'(stream_cfg[0].latency_ns) + 64'($rtoi(
            real'(sent) * ErrorsFrameNs
        ))) begin
      errors_send(errors_packet(
                  0, start + sent, 6, 2, base_ns + 64'($rtoi(real'(sent) * ErrorsFrameNs))));
      sent += 6;
    end else begin
      wait_us(20.0);
    end
  end
endtask

// the codec frame that played an index at full level, or the log size when none did
function automatic int unsigned errors_frame_of(int unsigned p, logic [IndexW-1:0] index);
  for (int unsigned j = 0; j < codec_log[p].size(); j++) begin
    if (errors_lookup[p].exists(
            codec_log[p][j].sample(0)
        ) && errors_lookup[p][codec_log[p][j].sample(
            0
        )] == index)
      return j;
  end
  return codec_log[p].size();
endfunction

// overrun: while the stream aligns the newest audio overwrites the oldest with no event, and
// the overwritten indices play as zero; while it plays, a packet crossing the tail is cut at
// the first offending frame and one starting there is dropped whole
task automatic test_overrun();
  logic [IndexW-1:0] start;
  logic [IndexW-1:0] cut;
  logic [63:0] base_ns;
  bmcr_model_pkg::play_view_t view;
  int unsigned sent;
  int unsigned frames;
  int unsigned first;
  int unsigned last;
  logic [31:0] fill;
  watchdog_cycles = 64'd4_000_000;
  stream_cfg[0] = stream_on(2, Rate48k, 0, 100, 0, 30, 250_000);
  port_mode[0] = PortUnchecked;
  for (int unsigned s = 1; s < NumStreams; s++) port_mode[s] = PortSilent;
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  start   = 32'(rng.next());
  base_ns = local_ns_now() + 64'd100_000;

  // five packets at once: 150 frames in a ring of 100, the first 50 overwritten
  for (int unsigned p = 0; p < 5; p++) begin
    errors_send(errors_packet(
                0, start + 30 * p, 30, 2, base_ns + 64'($rtoi(real'(30 * p) * ErrorsFrameNs))));
  end
  check(
      errors_model.streams[0].commit_index == start + 150 &&
            errors_model.streams[0].first_valid == start + 50,
      "model: the aligning stream does not keep the newest 100 frames");
  errors_expect_ingress("after overwriting while aligning");
  wait_us(150.0);
  errors_expect_state(0, StAligning, "while the timestamps lie ahead");

  // the overwritten indices play as zero and the rest at full level
  wait_us(200.0 + 150.0 * ErrorsFrameNs / 1000.0);
  first = 0;
  for (int unsigned j = 0; j < codec_log[0].size(); j++) begin
    if (!errors_frame_silent(codec_log[0][j])) begin
      first = j;
      break;
    end
  end
  check(errors_lookup[0].exists(codec_log[0][first].sample(0)
        ) && errors_lookup[0][codec_log[0][first].sample(0)] == start + 50, $sformatf(
        "overrun: the first audible frame plays 0x%06h, not index %0d at full level",
        codec_log[0][first].sample(
            0
        ),
        start + 50
        ));
  last = errors_frame_of(0, start + 149);
  check(last < codec_log[0].size(), "overrun: index 149 of the aligned packets never played");
  if (last < codec_log[0].size()) begin
    check(errors_check_playout(0, 0, last + 1, 1'b0, 1'b0, 1'b0, "overrun while aligning") == 1,
          "overrun: the reference does not play the kept frames as one run");
  end

  // a resynchronization far ahead, then in time until it plays
  start   = start + 5000;
  base_ns = local_ns_now() + 64'd100_000;
  first   = codec_log[0].size();
  errors_clear_all();
  sent = 0;
  errors_send_in_time(start, base_ns, sent, 6, 25);
  check(errors_model.discont_count[0] == 1, "model: the jump ahead is no resynchronization");
  errors_expect_ingress("after the resynchronization");
  errors_clear_all();
  errors_send_in_time(start, base_ns, sent, 90, 25);
  errors_expect_state(0, StPlaying, "before the overrun");
  errors_expect_ingress("before the overrun");

  // in the middle of a word-clock period the tail stands still, so the cut frame is known
  @(posedge wclk);
  wait_us(8.0);
  view = errors_play_view(0);
  check(view.valid, "overrun: the estimate of the playout is not valid while it plays");
  apb_read(stream_reg(0, RegFill), fill);
  note($sformatf(
       "overrun: FILL %0.2f puts the read position at %0d",
       real'($signed(
           fill
       )) / 65536.0,
       sent - 32'(fill >>> 16)
       ));
  cut = view.tail + IndexW'(stream_cfg[0].depth);
  frames = 20 + 32'(bmcr_model_pkg::index_diff(cut, start + sent));
  note($sformatf(
       "overrun: tail %0d, packet %0d of %0d frames is cut at %0d",
       view.tail - start,
       sent,
       frames,
       cut - start
       ));
  errors_send(errors_packet(
              0, start + sent, frames, 2, base_ns + 64'($rtoi(real'(sent) * ErrorsFrameNs))));
  errors_send(errors_packet(0, cut, 6, 2, base_ns + 64'($rtoi(real'(cut - start) * ErrorsFrameNs))
              ));
  check(errors_model.streams[0].commit_index == cut,
        "model: the packet crossing the tail is not cut at the tail plus D");
  check(errors_model.events[0][bmcr_model_pkg::EventOverrun],
        "model: no OVERRUN for the packet crossing the tail");
  // a cut one frame late shows as DISCONT for the packet at the cut, one frame early as MISSING
  errors_expect_ingress("after the overrun while playing");
  errors_clear_all();

  // the talker goes on after its cut packet, so the ring takes a gap up to it
  sent += frames;
  errors_send_in_time(start, base_ns, sent, sent + 60, 25);
  check(errors_model.missing_count[0] == 1, "model: no gap after the cut packet");
  wait_us(200.0);
  errors_expect_ingress("at the end");
  errors_expect_state(0, StPlaying, "at the end");
  check(errors_check_playout(
        0, first, codec_log[0].size() - 30, 1'b1, 1'b0, 1'b0, "overrun while playing") == 1,
        "overrun: the reference does not play one unbroken run after the cut");
endtask

// timestamp_full: one-frame packets with more than 32 in flight; every sample still plays
task automatic test_timestamp_full();
  watchdog_cycles = 64'd3_000_000;
  stream_cfg[0] = stream_on(2, Rate48k, 0, 192, 0, 1, 1_200_000);
  talker_cfg[0] = talker_default(PayloadCode, 1, 32'(rng.next()));
  talker_cfg[0].jitter_ns = 500.0;
  port_mode[0] = PortUnchecked;
  for (int unsigned s = 1; s < NumStreams; s++) port_mode[s] = PortSilent;
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  start_talkers(1'b0);
  wait_us(3000.0);
  check(errors_model.streams[0].ts_queue.size() == bmcr_model_pkg::TsQueueDepth,
        "timestamp_full: the model queue never filled");
  errors_expect_ingress("with a full timestamp queue");
  check(errors_check_playout(0, 0, codec_log[0].size(), 1'b1, 1'b0, 1'b0, "timestamp_full") == 1,
        "timestamp_full: the reference does not play one unbroken run");
  stop_talkers();
endtask

// random_init: a resampled stream of zeros must play zeros, from random memory and after a
// resynchronization over old audio
task automatic test_random_init();
  logic [63:0] resync_ns;
  int unsigned first;
  int unsigned frames;
  watchdog_cycles = 64'd4_000_000;
  stream_cfg[1] = stream_on(2, Rate48k, 1000, 192, 100, 6, 250_000);
  talker_cfg[1] = talker_default(PayloadTone, 6, 32'(rng.next()));
  talker_cfg[1].tone_amplitude = 0.0;
  port_mode[0] = PortSilent;
  port_mode[1] = PortUnchecked;
  port_mode[2] = PortSilent;
  port_mode[3] = PortSilent;
  errors_model.reset();
  errors_bringup(0);

  // flat coefficients, so that every tap of the window counts
  apb_write(RegCoefIndex, 32'd0);
  for (int unsigned a = 0; a < 4096; a++) begin
    apb_write(RegCoefDataLo, 32'h1000_0000);
    apb_write(RegCoefDataHi, 32'd0);
  end
  errors_feed_start();
  start_talkers(1'b0);
  wait_us(500.0);
  errors_expect_state(1, StPlaying, "after the first packets");
  wait_us(2000.0);
  frames = 0;
  for (int unsigned j = 0; j < codec_log[1].size(); j++) begin
    check(errors_frame_silent(codec_log[1][j]), $sformatf(
          "random_init: port 1 frame %0d plays 0x%06h from a stream of zeros",
          j,
          codec_log[1][j].sample(
              0
          )
          ));
    frames++;
  end
  check(frames > 100, $sformatf("random_init: only %0d frames of port 1", frames));
  errors_expect_ingress("zeros");

  // old audio in the ring, then a resynchronization to zeros
  talker_cfg[1].payload = PayloadRandom;
  wait_us(1500.0);
  talker_cfg[1].payload = PayloadTone;
  errors_wait_packets(1, 2);
  talker_next[1] = talker_next[1] + 4000;
  errors_wait_packets(1, 2);
  resync_ns = local_ns_now();
  wait_us(2500.0);
  check(errors_model.discont_count[1] == 1, "random_init: model saw no resynchronization");
  first  = errors_frame_after(1, ns_to_local(longint'(resync_ns + 64'd150_000)));
  frames = 0;
  for (int unsigned j = first; j < codec_log[1].size(); j++) begin
    check(errors_frame_silent(codec_log[1][j]), $sformatf(
          "random_init: port 1 frame %0d after the resynchronization plays 0x%06h",
          j,
          codec_log[1][j].sample(
              0
          )
          ));
    frames++;
  end
  check(frames > 80, $sformatf("random_init: only %0d frames after the resynchronization", frames));
  errors_expect_state(1, StPlaying, "after the resynchronization");
  stop_talkers();
endtask

// watch of the reset rules while a reset is applied
bit errors_core_watch;
bit errors_bclk_watch;
longint unsigned errors_core_watch_cycles;
longint unsigned errors_bclk_watch_edges;

always @(posedge clk) begin
  if (errors_core_watch) begin
    errors_core_watch_cycles++;
    check(axis_rsp.tready === 1'b0, "tready is not low during a core reset");
    check(apb_rsp.pready === 1'b0, "pready is not low during a core reset");
    check(synth_freq_valid === 1'b0, "synth_freq_valid_o is not low during a core reset");
  end
end

always @(posedge bclk) begin
  if (errors_bclk_watch && bclk_rst_n === 1'b0) begin
    errors_bclk_watch_edges++;
    check(tdm_fsync === '0 && tdm_sdata === '0, $sformatf(
          "frame sync %b or data %b not low during a bit-clock reset", tdm_fsync, tdm_sdata));
  end
end

// the local time of the n-th word-clock edge after a given time
function automatic logic [LocalTimeW-1:0] errors_wclk_after(logic [LocalTimeW-1:0] when,
                                                            int unsigned nth);
  int unsigned seen;
  seen = 0;
  foreach (wclk_rise_times[i]) begin
    if (local_diff_ns(wclk_rise_times[i], when) > 0.0) begin
      seen++;
      if (seen == nth) return wclk_rise_times[i];
    end
  end
  return '1;
endfunction

// reset_core: core reset in mid-traffic, first-cycle accesses, then bring-up and playout again
task automatic test_reset_core();
  logic [LocalTimeW-1:0] assert_time;
  logic [LocalTimeW-1:0] release_time;
  logic [31:0] data;
  int unsigned first;
  int unsigned zero_frames;
  bit accepted;
  bit any_malformed;
  watchdog_cycles = 64'd4_000_000;
  errors_reference_setup(250_000);
  start_talkers(1'b0);
  wait_us(1400.0);
  check(errors_check_playout(0, 0, codec_log[0].size(), 1'b1, 1'b0, 1'b0, "before core reset") == 1,
        "reset_core: no unbroken run before the reset");

  // reset while a packet is on the bus, with nothing queued behind it
  while (!(axis_req.tvalid === 1'b1 && axis_req.tlast === 1'b0)) @(posedge clk);
  stop_talkers();
  talker_queue[0].delete();
  errors_feed_on = 1'b0;
  assert_time = time_value;
  @(posedge clk);
  rst_n <= 1'b0;
  @(posedge clk);
  errors_core_watch = 1'b1;
  repeat (40_000) @(posedge clk);
  rst_n <= 1'b1;

  // internal reset ends at the second rising edge, and both accesses are presented there
  @(posedge clk);
  errors_model.reset();
  fork
    apb_read(RegId, data);
    begin
      @(posedge clk);
      errors_core_watch = 1'b0;
      release_time = time_value;
      if (axis_req.tvalid !== 1'b1) fail("reset_core: the packet on the bus was not held");
      @(posedge clk);
      accepted = axis_req.tvalid === 1'b1 && axis_rsp.tready === 1'b1;
    end
  join
  check(data == IdValue, $sformatf("reset_core: ID 0x%08h in the first access after reset", data));
  check(accepted, "reset_core: the AXI beat of the first cycle after reset is not accepted");
  check(errors_core_watch_cycles >= 40_000, "reset_core: the reset watch did not run");

  // defaults after reset, and the split packet lands on a disabled stream
  wait_us(20.0);
  for (int unsigned a = 0; a < 'h80; a += 4) errors_read(ApbAddrW'(a), "after core reset");
  any_malformed = 0;
  for (int unsigned s = 0; s < NumStreams; s++) begin
    apb_read(stream_reg(s, RegEvents), data);
    check((data & ~32'h008) == 0, $sformatf(
          "reset_core: stream %0d EVENTS 0x%03h after reset", s, data));
    check(!(any_malformed && data[EvMalformed]), "reset_core: more than one packet after reset");
    any_malformed |= data[EvMalformed];
    errors_write(stream_reg(s, RegEvents), EventsAll);
    for (int unsigned o = 0; o < 'h40; o += 4) begin
      if (o != RegEvents) errors_read(stream_reg(s, ApbAddrW'(o)), "after core reset");
    end
  end
  check(any_malformed, "reset_core: the packet after reset was not reported on a disabled stream");

  // ports keep frame syncs with zero data while the core is in reset
  first = errors_frame_after(0, errors_wclk_after(assert_time, 2));
  zero_frames = 0;
  for (int unsigned p = 0; p < NumStreams; p++) begin
    for (
        int unsigned j = errors_frame_after(p, errors_wclk_after(assert_time, 2));
        j < codec_log[p].size();
        j++
    ) begin
      if (local_diff_ns(codec_log[p][j].start, release_time) > 0.0) break;
      check(errors_frame_silent(codec_log[p][j]), $sformatf(
            "reset_core: port %0d frame %0d plays data during the core reset", p, j));
      zero_frames++;
    end
  end
  check(zero_frames >= 8, $sformatf("reset_core: %0d frames seen during the core reset", zero_frames
        ));
  check(first < codec_log[0].size(), "reset_core: no frame sync during the core reset");

  // bring-up again and play
  errors_bringup(0);
  errors_feed_start();
  start_talkers(1'b0);
  wait_us(1200.0);
  first = errors_frame_after(0, release_time);
  check(errors_check_playout(0, first, codec_log[0].size(), 1'b1, 1'b0, 1'b0, "after core reset"
        ) == 1, "reset_core: no unbroken run after the reset");
  errors_expect_ingress("after core reset");
  stop_talkers();
endtask

// reset_bclk: bit-clock reset in mid-traffic, core stays up, ports come back within two edges
task automatic test_reset_bclk();
  logic [LocalTimeW-1:0] assert_time;
  logic [LocalTimeW-1:0] release_time;
  logic [LocalTimeW-1:0] second_edge;
  logic [31:0] data;
  int unsigned first;
  int unsigned sent_before;
  bit audible;
  watchdog_cycles = 64'd4_000_000;
  errors_reference_setup(250_000);
  start_talkers(1'b0);
  wait_us(900.0);
  errors_clear_all();
  assert_time = time_value;
  sent_before = axis_sent.size();
  errors_bclk_watch = 1'b1;
  fork
    bclk_reset(6000);
    begin
      wait_us(30.0);
      apb_read(RegId, data);
      check(data == IdValue, "reset_bclk: ID read fails during the bit-clock reset");
      errors_read(stream_reg(0, RegLatency), "during bit-clock reset");
    end
  join
  errors_bclk_watch = 1'b0;
  release_time = local_at_now();
  apb_read(RegId, data);
  check(data == IdValue, "reset_bclk: ID read fails right after the bit-clock reset");
  check(errors_bclk_watch_edges > 5000, "reset_bclk: the reset watch did not run");
  check(axis_sent.size() > sent_before, "reset_bclk: no packet accepted during the reset");

  // frames and data return by the second word-clock edge after the release
  wait_us(800.0);
  second_edge = errors_wclk_after(release_time, 2);
  for (int unsigned p = 0; p < NumStreams; p++) begin
    first = errors_frame_after(p, release_time);
    check(first < codec_log[p].size() && local_diff_ns(codec_log[p][first].start, second_edge
          ) <= 3.0 * bclk_period_ns(), $sformatf(
          "reset_bclk: port %0d has no frame by the second word-clock edge", p));
  end
  first   = errors_frame_after(0, release_time);
  audible = 0;
  for (int unsigned j = first; j < codec_log[0].size(); j++) begin
    if (!errors_frame_silent(codec_log[0][j])) begin
      audible = local_diff_ns(codec_log[0][j].start, second_edge) <=
          3.0 * bclk_period_ns() + 26.0 * ErrorsFrameNs;
      break;
    end
  end
  check(audible, "reset_bclk: the reference is not audible within the ramp after two edges");
  check(errors_check_playout(0, first, codec_log[0].size(), 1'b0, 1'b0, 1'b0, "after bclk reset"
        ) == 1, "reset_bclk: no unbroken run after the reset");
  errors_expect_ingress("after bit-clock reset");
  stop_talkers();
endtask

// a lost group sets PORT_UNDERRUN as well as GROUP_MISSED; the bits are cleared after the note
task automatic errors_port_events(string what, output logic [31:0] data);
  apb_read(stream_reg(0, RegEvents), data);
  note($sformatf("missed_group: EVENTS 0x%03h %s", data, what));
  check(!data[EvGroupMissed] || data[EvPortUnderrun], $sformatf(
        "missed_group: EVENTS 0x%03h %s, GROUP_MISSED without PORT_UNDERRUN", data, what));
  errors_write(stream_reg(0, RegEvents), 32'(1 << EvPortUnderrun | 1 << EvGroupMissed));
endtask

// missed_group: a word-clock edge left out, a short bit-clock reset pulse and an early edge
task automatic test_missed_group();
  logic [LocalTimeW-1:0] event_time;
  logic [31:0] data;
  int unsigned first;
  int unsigned start;
  int runs;
  watchdog_cycles = 64'd5_000_000;
  errors_reference_setup(250_000);
  start_talkers(1'b0);
  wait_us(900.0);
  errors_clear_all();

  synth_stall_wclk(1);
  event_time = local_at_now();
  start = codec_log[0].size();
  wait_us(1000.0);
  runs = errors_check_playout(0, start, codec_log[0].size(), 1'b0, 1'b1, 1'b0,
                              "around a stalled word clock", 1'b1, 1'b0);
  check(runs <= 2, $sformatf("missed_group: %0d runs around the stalled word clock", runs));
  first = errors_frame_after(0, errors_later(event_time, 30.0 * ErrorsFrameNs));
  check(errors_check_playout(
        0, first, codec_log[0].size(), 1'b0, 1'b0, 1'b0, "after a stalled word clock") == 1,
        "missed_group: no unbroken run after the stalled word clock");
  errors_port_events("after the stalled word clock", data);

  start = codec_log[0].size();
  bclk_reset(2);
  event_time = local_at_now();

  // frames restart on the reset's own count until the next word-clock edge realigns them
  wait_us(1000.0);
  runs = errors_check_playout(0, start, codec_log[0].size(), 1'b0, 1'b1, 1'b0,
                              "around a bit-clock reset pulse", 1'b1, 1'b0);
  check(runs <= 2, $sformatf("missed_group: %0d runs around the bit-clock reset pulse", runs));
  first = errors_frame_after(0, errors_later(event_time, 30.0 * ErrorsFrameNs));
  check(errors_check_playout(
        0, first, codec_log[0].size(), 1'b0, 1'b0, 1'b0, "after a bit-clock reset pulse") == 1,
        "missed_group: no unbroken run after the bit-clock reset pulse");
  errors_port_events("after the bit-clock reset pulse", data);

  // a second word-clock edge three bit clocks after the first restarts the period in play, so
  // nothing is lost and no event is reported
  @(posedge wclk);
  repeat (1) @(negedge bclk);
  force wclk = 1'b0;
  repeat (2) @(negedge bclk);
  force wclk = 1'b1;
  start = codec_log[0].size();
  event_time = local_at_now();
  wclk_rise_times.push_back(event_time);
  repeat (2) @(negedge bclk);
  release wclk;
  wait_us(1000.0);
  runs = errors_check_playout(0, start, codec_log[0].size(), 1'b0, 1'b1, 1'b0,
                              "around an early word-clock edge", 1'b0, 1'b0);
  check(runs == 1, $sformatf("missed_group: %0d runs around the early word-clock edge", runs));

  // the reference goes on unbroken after the edge
  wait_us(2000.0);
  first = codec_log[0].size() - 40;
  check(errors_check_playout(
        0, first, codec_log[0].size(), 1'b0, 1'b0, 1'b0, "after an early word-clock edge", 1'b0
        ) == 1, "missed_group: no unbroken run after the early word-clock edge");
  if (errors_lookup[0].exists(codec_log[0][first].sample(0))) begin
    note($sformatf(
         "missed_group: after the early edge index %0d leaves %0.1f ns from its due time",
         errors_lookup[0][codec_log[0][first].sample(
             0
         )],
         departure_error_ns(
             0, codec_log[0][first], errors_lookup[0][codec_log[0][first].sample(0)]
         )
         ));
  end
  errors_port_events("after the early word-clock edge", data);
  check(!data[EvPortUnderrun] && !data[EvGroupMissed], $sformatf(
        "missed_group: EVENTS 0x%03h after an edge that restarts the period in play", data));

  // while the reference aligns again its newest audio overwrites the oldest with no event
  errors_expect_ingress("after missed groups");
  stop_talkers();
endtask

// commit of one stream, with the busy time and the COMMIT_ERROR outcome
task automatic errors_commit(int unsigned s, string what);
  logic [31:0] status;
  longint unsigned start;
  bit refused;
  errors_write(RegCommit, 32'(1 << s));
  start = cycle;
  do apb_read(RegStatus, status); while (status[StatusCommitBusy] && cycle - start < 1000);
  check(cycle - start <= bmcr_model_pkg::CommitCheckCycles + 8, $sformatf(
        "%s: COMMIT_BUSY for %0d cycles", what, cycle - start));
  refused = errors_model.commit_refused[s];
  apb_expect(stream_reg(s, RegEvents), refused ? 32'h200 : 32'h000, 32'h200, $sformatf(
             "%s: COMMIT_ERROR", what));
  errors_write(stream_reg(s, RegEvents), 32'h200);
endtask

task automatic errors_shadow(int unsigned s, stream_cfg_t cfg);
  errors_write(stream_reg(s, RegCfg), cfg_word(cfg));
  errors_write(stream_reg(s, RegBase), 32'(cfg.base));
  errors_write(stream_reg(s, RegDepth), 32'(cfg.depth));
  errors_write(stream_reg(s, RegFillTarget), 32'(cfg.fill_target));
  errors_write(stream_reg(s, RegPacketFrames), 32'(cfg.packet_frames));
  errors_write(stream_reg(s, RegLatency), 32'(cfg.latency_ns));
endtask

// registers: reset values, access types, pslverr, strobes, W1C, counters, commit checks,
// coefficient window
task automatic test_registers();
  logic [ApbAddrW-1:0] addr;
  logic [31:0] value;
  logic [3:0] strb;
  logic [CoefWordW-1:0] words[10];
  logic [63:0] now;
  logic [IndexW-1:0] index;
  bmcr_model_pkg::reg_access_e access;
  logic [31:0] mask;
  int stream;
  logic [ApbAddrW-1:0] offset;
  int unsigned seen;
  watchdog_cycles = 64'd3_000_000;
  irq_allowed = 1'b1;
  errors_model.reset();
  errors_model.forget_coefficients();

  // reset values and the map
  for (int unsigned a = 0; a < 'h200; a += 4) errors_read(ApbAddrW'(a), "reset value");
  errors_read(12'h200, "unmapped");
  errors_read(12'h7F0, "unmapped");
  errors_read(12'hFFC, "unmapped");
  check(irq === 1'b0, "irq_o high after reset");

  // every writable field and the read-only ones
  for (int unsigned a = 0; a < 'h200; a += 4) begin
    addr = ApbAddrW'(a);
    bmcr_model_pkg::bmcr_model::decode(addr, access, mask, stream, offset);
    if (addr == RegCtrl || addr == RegCommit || addr == RegCoefDataHi) continue;
    if (stream >= 0 && (offset == RegEvents || offset == RegLateCount ||
                        offset == RegMissingCount || offset == RegDiscontCount))
      continue;
    errors_write(addr, 32'hFFFF_FFFF);
    errors_read(addr, "after writing ones");
    value = 32'(rng.next());
    strb  = 4'(rng.next());
    errors_write(addr, value, strb);
    errors_read(addr, $sformatf("after a write with pstrb %b", strb));
    errors_write(addr, 32'h0);
    errors_read(addr, "after writing zero");
  end
  errors_write(RegCtrl, 32'h0000_0030);
  errors_read(RegCtrl, "REF_SELECT with ENABLE low");
  errors_read(RegStatus, "REF_SELECT is a shadow");
  errors_write(RegCtrl, 32'h0000_0000);
  errors_write(12'h200, 32'hFFFF_FFFF);
  errors_write(12'hFFC, 32'hFFFF_FFFF);

  // coefficient window, with the index wrap
  errors_write(RegCoefIndex, 32'd4094);
  for (int unsigned i = 0; i < 10; i++) begin
    words[i] = {8'(rng.next()), 32'(rng.next())};
    errors_write(RegCoefDataLo, words[i][31:0]);
    errors_write(RegCoefDataHi, {24'(rng.next()), words[i][39:32]});
  end
  errors_read(RegCoefIndex, "after ten words from 4094");
  errors_write(RegCoefIndex, 32'd4094);
  for (int unsigned i = 0; i < 10; i++) begin
    errors_read(RegCoefDataLo, "coefficient read-back");
    errors_read(RegCoefDataHi, "coefficient read-back");
  end
  errors_read(RegCoefIndex, "after ten read-backs");

  // events, counters, W1C and interrupts from real packets
  stream_cfg[0] = stream_on(2, Rate48k, 0, 100, 0, 30, 250_000);
  errors_shadow(0, stream_cfg[0]);
  errors_write(RegCtrl, 32'h1);
  wait_commit_idle();
  errors_read(RegStatus, "after enable");
  errors_expect_state(0, StWaiting, "after enable");
  errors_feed_start();
  errors_send(errors_packet(0, 32'd1000, 6, 2, local_ns_now() - 64'd400_000));
  errors_expect_ingress("late before any data");
  errors_send(errors_packet(0, 32'd1000, 6, 2, local_ns_now() + 64'd400_000));
  errors_expect_ingress("start");
  errors_send(errors_packet(0, 32'd1012, 6, 2, local_ns_now() + 64'd400_000));
  errors_expect_ingress("gap");
  errors_send(errors_packet(0, 32'd1006, 6, 2, local_ns_now() + 64'd400_000));
  errors_expect_ingress("stale");
  errors_send(errors_packet(1, 32'd1006, 6, 2, local_ns_now() + 64'd400_000));
  errors_expect_ingress("disabled stream");
  errors_send(errors_packet(0, 32'd900, 6, 2, local_ns_now() - 64'd400_000));
  errors_expect_ingress("late and far behind");
  check(
      errors_model.late_count[0] == 2 && errors_model.missing_count[0] == 1 &&
            errors_model.discont_count[0] == 1,
      "model: unexpected counts");

  errors_expect_ingress("after event packets");
  errors_read(RegIrqStatus, "with no event enabled");
  check(irq === 1'b0, "irq_o high with no event enabled");
  errors_write(stream_reg(0, RegEventEnable), 32'h001);
  errors_read(RegIrqStatus, "with LATE enabled");
  check(irq === 1'b1, "irq_o low with LATE set and enabled");
  errors_write(stream_reg(0, RegEvents), 32'h001, 4'b0010);
  errors_read(stream_reg(0, RegEvents), "after a W1C with lane 0 off");
  errors_write(stream_reg(0, RegEvents), 32'h001);
  errors_read(stream_reg(0, RegEvents), "after a W1C of LATE");
  errors_read(RegIrqStatus, "after LATE cleared");
  check(irq === 1'b0, "irq_o high after LATE cleared");
  errors_write(stream_reg(0, RegLateCount), 32'h1234_5678);
  errors_read(stream_reg(0, RegLateCount), "after clearing");
  errors_read(stream_reg(0, RegMissingCount), "not cleared");
  errors_write(stream_reg(0, RegMissingCount), 32'h0);
  errors_write(stream_reg(0, RegDiscontCount), 32'hFFFF_FFFF);
  errors_expect_ingress("after clearing");
  errors_write(stream_reg(0, RegEventEnable), 32'h0);

  // time step flag
  errors_write(RegIrqEnable, 32'h2);
  time_step(64'd5_000_000);
  errors_model.time_step();
  repeat (20) @(posedge clk);
  errors_read(RegIrqStatus, "TIME_STEP after a step");
  check(irq === 1'b1, "irq_o low with TIME_STEP set and enabled");
  errors_write(RegIrqStatus, 32'h2);
  errors_read(RegIrqStatus, "after TIME_STEP cleared");
  check(irq === 1'b0, "irq_o high after TIME_STEP cleared");
  errors_write(RegIrqEnable, 32'h0);

  // presentation times across the 2^32 ns wrap of their low bits
  now = local_ns_now();
  time_set({now[63:32] + 32'd1, 32'hFFFF_0000});
  repeat (20) @(posedge clk);
  errors_model.time_step();
  index = errors_model.streams[0].commit_index;
  errors_send(errors_packet(0, index, 6, 2, local_ns_now() + 64'd200_000));
  errors_send(errors_packet(0, index + 6, 6, 2, local_ns_now() - 64'd300_000));
  errors_send(errors_packet(0, index + 6, 6, 2, local_ns_now() + 64'd150_000));
  check(errors_model.late_count[0] == 1 && errors_model.streams[0].commit_index == index + 12,
        "model: the wrap packets are not accepted, late, accepted");
  errors_expect_ingress("across the time wrap");
  errors_write(RegIrqStatus, 32'h3);
  errors_read(RegIrqStatus, "after the wrap");

  // commit checks one stream at a time; stream 0 holds words 0 to 199
  errors_shadow(1, stream_on(2, Rate48k, 150, 100, 0, 30, 250_000));
  errors_commit(1, "overlap");
  errors_expect_state(1, StDisabled, "after a refused commit");
  errors_shadow(1, stream_on(2, Rate48k, 200, 100, 0, 30, 250_000));
  errors_commit(1, "adjacent");
  errors_expect_state(1, StWaiting, "after an accepted commit");
  errors_shadow(2, stream_on(2, Rate48k, 12089, 100, 0, 30, 250_000));
  errors_commit(2, "one word beyond the buffer");
  errors_expect_state(2, StDisabled, "after a refused fit");
  errors_shadow(2, stream_on(2, Rate48k, 12088, 100, 0, 30, 250_000));
  errors_commit(2, "exact fit");
  errors_shadow(3, stream_on(1, Rate48k, 8000, 93, 10, 20, 250_000));
  errors_commit(3, "depth one short");
  errors_expect_state(3, StDisabled, "after a refused depth");
  errors_shadow(3, stream_on(1, Rate48k, 8000, 94, 10, 20, 250_000));
  errors_commit(3, "depth exact");
  errors_shadow(3, stream_on(9, Rate96k, 8000, 94, 10, 20, 250_000));
  errors_commit(3, "nine channels at 96 kHz");
  errors_shadow(3, stream_on(8, Rate96k, 8000, 94, 10, 20, 250_000));
  errors_commit(3, "eight channels at 96 kHz");
  errors_shadow(3, stream_on(5, Rate192k, 8000, 94, 10, 20, 250_000));
  errors_commit(3, "five channels at 192 kHz");
  errors_shadow(3, stream_on(4, Rate192k, 8000, 94, 10, 20, 250_000));
  errors_commit(3, "four channels at 192 kHz");
  errors_shadow(3, stream_on(0, Rate48k, 8000, 94, 10, 20, 250_000));
  errors_commit(3, "no channels");
  errors_shadow(3, stream_on(16, Rate48k, 8000, 94, 10, 20, 250_000));
  errors_commit(3, "sixteen channels at 48 kHz");
  errors_shadow(3, stream_off());
  errors_commit(3, "disabled");
  errors_expect_state(3, StDisabled, "after a disabled commit");

  // a shadow write during the check does not change it
  errors_shadow(3, stream_on(2, Rate48k, 8000, 100, 0, 30, 250_000));
  errors_write(RegCommit, 32'h8);
  errors_write(stream_reg(3, RegDepth), 32'd10);
  wait_commit_idle();
  apb_expect(stream_reg(3, RegEvents), 32'h000, 32'h200,
             "COMMIT_ERROR from a write during the check");
  errors_expect_state(3, StWaiting, "committed with the shadow of the commit write");
  errors_read(stream_reg(3, RegDepth), "written during the check");
  errors_shadow(3, stream_off());
  errors_commit(3, "disabled again");

  // the global enable commits all, refusing the bad one alone
  errors_write(RegCtrl, 32'h0);
  errors_shadow(3, stream_on(4, Rate48k, 100, 100, 0, 30, 250_000));
  errors_write(RegCtrl, 32'h1);
  wait_commit_idle();
  for (int unsigned s = 0; s < NumStreams; s++)
    errors_read(stream_reg(s, RegEvents), "global commit");
  errors_expect_state(3, StDisabled, "refused at the global commit");
  errors_expect_state(1, StWaiting, "accepted at the global commit");

  // the same events back to back
  errors_send(errors_packet(0, 32'd1018, 6, 2, local_ns_now() - 64'd400_000));
  errors_send(errors_packet(0, 32'd1030, 6, 2, local_ns_now() + 64'd400_000));
  errors_send(errors_packet(0, 32'd1024, 6, 2, local_ns_now() + 64'd400_000));
  errors_send(errors_packet(2, 32'd1006, 6, 2, local_ns_now() + 64'd400_000));
  errors_send(errors_packet(0, 32'd700, 6, 2, local_ns_now() - 64'd400_000));
  errors_send(errors_packet(0, 32'd1036, 6, 2, local_ns_now() - 64'd400_000));
  errors_expect_ingress("after a burst of events");

  // pairs whose second packet meets the zero fill of the first
  errors_clear_all();
  index = errors_model.streams[0].commit_index;
  errors_send(errors_packet(0, index + 6, 6, 2, local_ns_now() + 64'd400_000));
  errors_send(errors_packet(0, 32'd700, 6, 2, local_ns_now() - 64'd400_000));
  errors_expect_ingress("a late packet right after a gap");
  errors_clear_all();
  index = errors_model.streams[0].commit_index;
  errors_send(errors_packet(0, index + 6, 6, 2, local_ns_now() + 64'd400_000));
  errors_send(errors_packet(0, index + 6, 6, 2, local_ns_now() + 64'd400_000));
  errors_expect_ingress("a duplicate right after a gap");

  // the same pairs with no idle cycle between the packets
  errors_clear_all();
  index = errors_model.streams[0].commit_index;
  errors_send_pair(errors_packet(0, index + 6, 6, 2, local_ns_now() + 64'd400_000), errors_packet(
                   0, 32'd700, 6, 2, local_ns_now() - 64'd400_000), 0, seen);
  errors_expect_ingress("a late packet back to back after a gap");
  errors_clear_all();
  index = errors_model.streams[0].commit_index;
  errors_send_pair(errors_packet(0, index + 6, 6, 2, local_ns_now() + 64'd400_000), errors_packet(
                   0, index + 6, 6, 2, local_ns_now() + 64'd400_000), 0, seen);
  errors_expect_ingress("a duplicate back to back after a gap");
endtask

// bus gap between the last beat of one packet and the first beat of the next
longint unsigned errors_bus_cycle;
longint unsigned errors_bus_last_end;
int unsigned errors_bus_gap;
bit errors_bus_in_packet;

always @(posedge clk) begin
  errors_bus_cycle++;
  if (rst_n === 1'b1 && axis_req.tvalid === 1'b1 && axis_rsp.tready === 1'b1) begin
    if (!errors_bus_in_packet) errors_bus_gap = int'(errors_bus_cycle - errors_bus_last_end - 1);
    errors_bus_in_packet = axis_req.tlast !== 1'b1;
    if (axis_req.tlast === 1'b1) errors_bus_last_end = errors_bus_cycle;
  end
end

// two packets of stream queue 0 with about the given number of idle cycles between them,
// returning the gap seen on the bus
task automatic errors_send_pair(bmcr_packet first, bmcr_packet second, int unsigned spacing,
                                output int unsigned seen);
  first.stream  = 0;
  second.stream = 0;
  talker_queue[0].push_back(first);
  if (spacing == 0) begin
    talker_queue[0].push_back(second);
  end else begin
    while (!axis_sent.size() || axis_sent[axis_sent.size()-1] != first) @(posedge clk);
    repeat (spacing - 1) @(posedge clk);
    talker_queue[0].push_back(second);
  end
  while (!axis_sent.size() || axis_sent[axis_sent.size()-1] != second) @(posedge clk);
  seen = errors_bus_gap;
  repeat (8) @(posedge clk);
endtask

// back_to_back_events: every pair of gap, duplicate, late, malformed, disabled-stream and
// in-sequence packets, 0 to 40 idle cycles apart, with every EVENTS bit and counter checked
localparam int unsigned ErrorsPairKinds = 6;

typedef enum int {
  PairGap,
  PairDuplicate,
  PairLate,
  PairMalformed,
  PairDisabled,
  PairAccept
} errors_pair_e;

function automatic bmcr_packet errors_pair_packet(errors_pair_e kind,
                                                  inout logic [IndexW-1:0] next);
  bmcr_packet packet;
  logic [63:0] ahead;
  ahead = local_ns_now() + 64'd10_000_000;
  case (kind)
    PairGap: begin
      packet = errors_packet(0, next + 6, 6, 2, ahead);
      next   = next + 12;
    end
    PairDuplicate: packet = errors_packet(0, next - 6, 6, 2, ahead);
    PairLate: packet = errors_packet(0, next, 6, 2, local_ns_now() - 64'd400_000);
    PairMalformed: begin
      packet = errors_packet(0, next, 6, 2, ahead);
      void'(packet.beats.pop_back());
      next = next + 5;
    end
    PairDisabled: begin
      packet = errors_packet(1, next, 6, 2, ahead);
      packet.stream = 0;
    end
    default: begin
      packet = errors_packet(0, next, 6, 2, ahead);
      next   = next + 6;
    end
  endcase
  return packet;
endfunction

task automatic test_back_to_back_events();
  logic [IndexW-1:0] next;
  int unsigned seen;
  int unsigned mismatches;
  int unsigned bad;
  int unsigned pairs;
  int unsigned gap_seen[41];
  string failed[ErrorsPairKinds][ErrorsPairKinds];
  errors_pair_e first;
  errors_pair_e second;
  bmcr_packet packet_a;
  bmcr_packet packet_b;
  watchdog_cycles = 64'd3_000_000;

  // a reference whose timestamps lie far ahead, so it stays aligning and every packet is
  // decided by the ingress alone
  stream_cfg[0] = stream_on(2, Rate48k, 0, 100, 0, 30, 250_000);
  port_mode[0] = PortSilent;
  for (int unsigned s = 1; s < NumStreams; s++) port_mode[s] = PortSilent;
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  next = 32'(rng.next());
  errors_send(errors_packet(0, next, 6, 2, local_ns_now() + 64'd10_000_000));
  next = next + 6;
  errors_expect_ingress("start");
  wait_us(200.0);
  errors_expect_state(0, StAligning, "with timestamps far ahead");

  pairs = 0;
  for (int a = 0; a < ErrorsPairKinds; a++) begin
    for (int b = 0; b < ErrorsPairKinds; b++) begin
      failed[a][b] = "";
      for (int unsigned spacing = 0; spacing <= 40; spacing++) begin
        first  = errors_pair_e'(a);
        second = errors_pair_e'(b);

        // a resynchronization first, so that no pair comes near the ring depth
        next   = next + 1000;
        errors_send(errors_packet(0, next, 6, 2, local_ns_now() + 64'd10_000_000));
        next = next + 6;
        errors_clear_all();
        packet_a = errors_pair_packet(first, next);
        packet_b = errors_pair_packet(second, next);
        errors_send_pair(packet_a, packet_b, spacing, seen);
        if (seen <= 40) gap_seen[seen]++;
        check(errors_model.streams[0].commit_index == next, $sformatf(
              "model: %s then %s leaves commit index %0d, expected %0d",
              first.name(),
              second.name(),
              errors_model.streams[0].commit_index,
              next
              ));
        bad = 0;
        for (int unsigned s = 0; s < 2; s++) begin
          errors_compare_stream(s, $sformatf(
                                "%s then %s, %0d idle cycles", first.name(), second.name(), seen),
                                EventsAll, mismatches);
          bad += mismatches;
        end
        if (bad > 0) failed[a][b] = {failed[a][b], $sformatf(" %0d", seen)};
        pairs++;
      end
    end
  end
  wait_us(200.0);
  errors_expect_state(0, StAligning, "at the end");
  apb_expect(stream_reg(0, RegEvents), '0, 32'h0E0,
             "back_to_back_events: playout events of a stream that never played");

  // which pairs lost an event or a count, by the idle cycles seen on the bus
  for (int a = 0; a < ErrorsPairKinds; a++) begin
    for (int b = 0; b < ErrorsPairKinds; b++) begin
      first  = errors_pair_e'(a);
      second = errors_pair_e'(b);
      if (failed[a][b] != "") begin
        note($sformatf(
             "back_to_back_events: %s then %s differs from the model at gaps%s",
             first.name(),
             second.name(),
             failed[a][b]
             ));
      end
    end
  end
  for (int unsigned g = 0; g <= 40; g++) begin
    check(gap_seen[g] > 0, $sformatf("back_to_back_events: no pair with %0d idle cycles", g));
  end
  note($sformatf("back_to_back_events: %0d pairs", pairs));
endtask

// play_view_bounds: packets exactly on the overrun and late-by-index bounds of the reference
// and of a resampled stream, placed against the tail and horizon that the scheduler publishes
localparam int unsigned BoundsDepth = 192;

typedef enum int {
  BoundHorizon,
  BoundPastHorizon,
  BoundOverrun,
  BoundLastRoom
} errors_bound_e;

// presentation time of index n on the talker's timeline
function automatic logic [63:0] errors_timeline_pres(int unsigned s, logic [IndexW-1:0] index);
  logic [IndexW-1:0] newest;
  real offset_ns;
  newest = talker_newest[s];
  offset_ns = real'(int'(index - newest)) * ErrorsFrameNs;
  return history_due[s][newest%HistoryDepth] - 64'(stream_cfg[s].latency_ns) +
      64'(longint'(offset_ns));
endfunction

// One packet on a bound, sent just after the tail has moved, so that the view of its first
// beat is the one it was placed against. Returns the first index.
task automatic errors_send_bound(int unsigned s, errors_bound_e bound,
                                 output logic [IndexW-1:0] index);
  bmcr_packet packet;
  bmcr_play_pub_t view;
  logic [63:0] pres_ns;
  view = play_mid[s];
  while (play_mid[s].tail == view.tail) @(negedge clk);
  view = play_mid[s];
  case (bound)
    BoundHorizon: index = view.horizon;
    BoundPastHorizon: index = view.horizon + 1;
    BoundOverrun: index = view.tail + IndexW'(BoundsDepth);
    default: index = view.tail + IndexW'(BoundsDepth - 1);
  endcase

  // the duplicates carry a due time well ahead, so that no rule before the index rules applies
  if (bound inside {BoundHorizon, BoundPastHorizon}) pres_ns = local_ns_now() + 64'd200_000;
  else pres_ns = errors_timeline_pres(s, index);
  packet = errors_packet(s, index, 6, 2, pres_ns);
  errors_send(packet);
  check(
      packet.play_seen && packet.play.valid === 1'b1 && packet.play.tail == view.tail &&
            packet.play.horizon == view.horizon,
      $sformatf(
      "stream %0d %s: the first beat saw tail %0d horizon %0d, placed against %0d and %0d",
      s,
      bound.name(),
      packet.play.tail,
      packet.play.horizon,
      view.tail,
      view.horizon
      ));
endtask

task automatic test_play_view_bounds();
  logic [IndexW-1:0] index;
  logic [IndexW-1:0] commit;
  logic [31:0] late;
  logic [31:0] discont;
  watchdog_cycles = 64'd5_000_000;
  for (int unsigned s = 0; s < 2; s++) begin
    stream_cfg[s] = stream_on(2, Rate48k, 400 * s, BoundsDepth, 48, 6, 1_000_000);
    talker_cfg[s] = talker_default(PayloadCode, 6, 32'(rng.next()));
    port_mode[s]  = PortUnchecked;
  end
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  start_talkers(1'b0);
  wait_us(1600.0);
  errors_expect_ingress("start-up");
  errors_expect_state(0, StPlaying, "start-up");
  errors_expect_state(1, StPlaying, "start-up");
  errors_clear_all();

  // the resampled stream first, because a jump of the reference disturbs its loops
  for (int s = 1; s >= 0; s--) begin

    // first index at the horizon: late; one past it: a discontinuity
    late = errors_model.late_count[s];
    discont = errors_model.discont_count[s];
    errors_send_bound(s, BoundHorizon, index);
    check(errors_model.late_count[s] == late + 1 && errors_model.discont_count[s] == discont,
          $sformatf("model: stream %0d index %0d at the horizon is not late", s, index));
    errors_expect_ingress($sformatf("stream %0d at the horizon", s));
    errors_send_bound(s, BoundPastHorizon, index);
    check(errors_model.late_count[s] == late + 1 && errors_model.discont_count[s] == discont + 1,
          $sformatf("model: stream %0d index %0d past the horizon is not a discontinuity", s, index
          ));
    errors_expect_ingress($sformatf("stream %0d one past the horizon", s));
    errors_clear_all();

    // first frame at the tail plus D: dropped whole, the commit index stays
    commit = errors_model.streams[s].commit_index;
    errors_send_bound(s, BoundOverrun, index);
    check(
        errors_model.events[s][bmcr_model_pkg::EventOverrun] &&
              !errors_model.events[s][bmcr_model_pkg::EventMissing],
        $sformatf(
        "model: stream %0d index %0d at the tail plus D is not dropped by overrun", s, index));
    check(
        int'(errors_model.streams[s].commit_index - commit) >= 0 &&
              int'(errors_model.streams[s].commit_index - commit) <= 12,
        "model: the packet at the tail plus D moved the commit index");
    errors_expect_ingress($sformatf("stream %0d at the tail plus D", s));
    errors_clear_all();

    // first frame one short of it: the gap and that frame commit, the next frame is cut
    errors_send_bound(s, BoundLastRoom, index);
    check(
        errors_model.events[s][bmcr_model_pkg::EventOverrun] &&
              errors_model.events[s][bmcr_model_pkg::EventMissing] &&
              errors_model.streams[s].commit_index == index + 1,
        $sformatf(
        "model: stream %0d index %0d one short of the tail plus D is not a gap cut after one frame",
        s,
        index
        ));
    errors_expect_ingress($sformatf("stream %0d one short of the tail plus D", s));
  end

  // the talkers fall behind the commit index until they catch up
  wait_us(3000.0);
  errors_expect_ingress("at the end");
  stop_talkers();
endtask

// a playing stream with no event other than a lock change of its rate loop
task automatic errors_expect_quiet(int unsigned s, string what);
  logic [31:0] data;
  apb_read(stream_reg(s, RegEvents), data);
  check((data & ~32'(bmcr_model_pkg::LockEventMask)) == 0, $sformatf(
        "%s: stream %0d EVENTS 0x%03h", what, s, data));
  if (data[EvLockChange]) note($sformatf("%s: stream %0d LOCK_CHANGE", what, s));
  for (int unsigned e = EvLate; e <= EvDiscont; e++) begin
    apb_expect(stream_reg(s, RegLateCount + ApbAddrW'(4 * e)), '0, '1, $sformatf(
               "%s: stream %0d counter 0x%02h", what, s, RegLateCount + ApbAddrW'(4 * e)));
  end
  errors_expect_state(s, StPlaying, what);
endtask

// one reference and one resampled stream from the same first index, played across its wrap
task automatic errors_wrap_pair(int unsigned reference, bmcr_rate_e rate,
                                logic [IndexW-1:0] first_index, logic [IndexW-1:0] wrap);
  int unsigned resampled;
  int unsigned frames;
  int unsigned channels;
  int unsigned depth;
  int unsigned base;
  resampled = reference + 1;
  frames = 6 * frames_per_group(rate);
  channels = 16 / frames_per_group(rate);
  depth = rate == Rate48k ? 192 : 256;
  base = 3072 * reference;
  for (int unsigned s = 0; s < NumStreams; s++) begin
    stream_cfg[s] = stream_off();
    talker_cfg[s].enable = 1'b0;
    port_mode[s] = PortSilent;
  end
  stream_cfg[reference] = stream_on(channels, rate, base, depth, 48, frames, 250_000);
  stream_cfg[resampled] = stream_on(channels, rate, base + 3072, depth, 48, frames, 250_000);
  talker_cfg[reference] = talker_default(PayloadCode, frames, first_index);
  talker_cfg[resampled] = talker_default(PayloadRandom, frames, first_index);
  port_mode[reference]  = PortIntegrity;
  port_mode[resampled]  = PortModel;
  errors_bringup(reference);
  errors_feed_start();
  start_talkers(1'b0);
  wait_checked(RampFrames + 8);
  for (int unsigned s = reference; s <= resampled; s++) errors_expect_quiet(s, "after start-up");

  // on until both outputs are well past the wrap
  wait_checked(32'(bmcr_model_pkg::index_diff(wrap, first_index)) + 64);
  check(
      $signed(integ_next[reference] - wrap) > 32, $sformatf(
      "index_wrap: reference %0d checked only up to index 0x%08h", reference, integ_next[reference]
      ));
  check($signed(model_position[resampled][PosW-1:PosFracW] - wrap) > 32, $sformatf(
        "index_wrap: resampled stream %0d checked only up to index 0x%08h",
        resampled,
        model_position[resampled][PosW-1:PosFracW]
        ));
  for (int unsigned s = reference; s <= resampled; s++) errors_expect_quiet(s, "past the wrap");
  errors_expect_ingress("past the wrap");
  expect_played(32'(bmcr_model_pkg::index_diff(wrap, first_index)) + 64);
  note($sformatf(
       "index_wrap: streams %0d and %0d played from 0x%08h across 0x%08h",
       reference,
       resampled,
       first_index,
       wrap
       ));

  // stop before the ports go quiet
  stop_talkers();
  port_mode[reference] = PortUnchecked;
  port_mode[resampled] = PortUnchecked;
  wait_us(400.0);
endtask

// index_wrap: indices across 2^31 and across zero keep playing, reference and resampled
task automatic test_index_wrap();
  watchdog_cycles = 64'd12_000_000;

  // Talkers and bit clock keep one rate with the servo loop open. The frame-sync check converts
  // time to bit clocks at the present rate, so a step of the frequency word inside a period,
  // as at the first measurement after an enable, would move it by up to a quarter bit clock.
  synth_follow = 1'b0;
  errors_model.reset();
  errors_wrap_pair(0, Rate48k, 32'h7FFF_FF00, 32'h8000_0000);

  // the second pair after a disable and a new global enable with another reference; the
  // ports may play out what they hold for two word-clock periods
  errors_write(RegCtrl, 32'h0);
  wait_us(100.0);
  errors_clear_all();
  errors_wrap_pair(2, Rate96k, 32'hFFFF_FF00, 32'h0000_0000);
endtask

task automatic tests_errors_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "late_packet": test_late_packet();
    "missing_packet": test_missing_packet();
    "discontinuity": test_discontinuity();
    "malformed": test_malformed();
    "overrun": test_overrun();
    "random_init": test_random_init();
    "timestamp_full": test_timestamp_full();
    "reset_core": test_reset_core();
    "reset_bclk": test_reset_bclk();
    "missed_group": test_missed_group();
    "registers": test_registers();
    "back_to_back_events": test_back_to_back_events();
    "play_view_bounds": test_play_view_bounds();
    "index_wrap": test_index_wrap();
    default: found = 1'b0;
  endcase
endtask
