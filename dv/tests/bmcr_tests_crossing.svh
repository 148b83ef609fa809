// clock-crossing tests: enable_pulse, reset_bclk_phase

localparam int unsigned CrossingStreams = 3;
localparam int unsigned CrossingPulseCycles = 100;
localparam int unsigned CrossingFallOffset = 6;
localparam int unsigned CrossingOffsetMax = 64;
localparam int unsigned CrossingCtrlPulses = 10;
localparam int unsigned CrossingCtrlSteps = 5;
localparam int unsigned CrossingStreamPulses = 2;
localparam int unsigned CrossingSettlePeriods = 4;
localparam int unsigned CrossingPlayFrames = 100;
localparam int unsigned CrossingResets = 6;
localparam int unsigned CrossingHoldMin = 3;
localparam int unsigned CrossingHoldMax = 12;
localparam int unsigned CrossingReportBits = 100;
localparam int unsigned CrossingRunPeriods = 40;
localparam int unsigned CrossingSteadyFrames = 10;
localparam logic [31:0] CrossingPortEvents = 32'd1 << EvPortUnderrun | 32'd1 << EvGroupMissed;

realtime crossing_wclk_rise;

always @(posedge wclk) crossing_wclk_rise = $realtime;

function automatic bit crossing_frame_silent(bmcr_codec_frame frame, int unsigned channels);
  for (int unsigned c = 0; c < channels; c++) if (frame.sample(c) != 0) return 1'b0;
  return 1'b1;
endfunction

task automatic crossing_settle();
  repeat (CrossingSettlePeriods) @(posedge wclk);
endtask

// One pulse of two legal writes 100 cycles apart. The setup phase of the write that ends the
// pulse starts at the offset-th rising edge of clk_i after a rising edge of wclk_i. A write called
// at a clock edge starts its setup phase at the next edge and is taken two edges after that. For a
// stream the pulse is the pair of COMMIT writes, each after the shadow write of CFG.ENABLE.
task automatic crossing_pulse(bit stream_pulse, int unsigned s, int unsigned offset, string what);
  realtime next_rise;
  realtime taken_on;
  realtime taken_off;
  real spacing;
  int unsigned ahead;
  int unsigned lead;
  int unsigned edges;
  stream_cfg_t cfg;
  cfg  = stream_cfg[s];
  lead = stream_pulse ? 6 : 3;

  // the next edge of wclk_i is predicted from the last one, the synthesizer keeping its rate
  @(posedge wclk);
  next_rise = $realtime + real'(BitsPerPeriod) * SimPerLocalNs * bclk_period_ns();
  do begin
    @(posedge clk);
    ahead = $rtoi($floor((next_rise - $realtime) / CorePeriodNs)) + offset + 2;
  end while (ahead > CrossingPulseCycles + lead);
  check(ahead == CrossingPulseCycles + lead, $sformatf(
        "%s: placement stepped past its edge (%0d cycles ahead)", what, ahead));

  // on
  if (stream_pulse) begin
    cfg.enable = 1'b1;
    apb_write(stream_reg(s, RegCfg), cfg_word(cfg));
    apb_write(RegCommit, 32'd1 << s);
    cfg.enable = 1'b0;
    apb_write(stream_reg(s, RegCfg), cfg_word(cfg));
  end else begin
    apb_write(RegCtrl, {26'd0, 2'(reference_stream), 4'd1});
  end
  taken_on = $realtime;
  if (stream_pulse) taken_on = taken_on - 3.0 * CorePeriodNs;

  // off
  repeat (CrossingPulseCycles - (stream_pulse ? 6 : 3)) @(posedge clk);
  if (stream_pulse) apb_write(RegCommit, 32'd1 << s);
  else apb_write(RegCtrl, {26'd0, 2'(reference_stream), 4'd0});
  taken_off = $realtime;

  // the placement as it happened
  edges = $rtoi($floor((taken_off - crossing_wclk_rise) / CorePeriodNs)) - 1;
  spacing = (taken_off - taken_on) / CorePeriodNs;
  note($sformatf(
       "%s: on at %0t, off at %0t, setup phase %0d cycles after the rising edge of wclk_i at %0t",
       what,
       taken_on,
       taken_off,
       edges,
       crossing_wclk_rise
       ));
  check(edges == offset, $sformatf(
        "%s: the off write starts %0d cycles after the word-clock edge, placed for %0d",
        what,
        edges,
        offset
        ));
  check(spacing > real'(CrossingPulseCycles) - 0.5 && spacing < real'(CrossingPulseCycles) + 0.5,
        $sformatf("%s: the pulse lasts %0.2f cycles", what, spacing));
endtask

// CTRL.ENABLE written high with every configured stream but one, so that stream's own commit
// can pulse it
task automatic crossing_enable_without(int unsigned off_stream);
  stream_cfg_t cfg;
  for (int unsigned s = 0; s < CrossingStreams; s++) begin
    cfg = stream_cfg[s];
    cfg.enable = s != off_stream;
    apb_write(stream_reg(s, RegCfg), cfg_word(cfg));
  end
  apb_write(RegCtrl, {26'd0, 2'(reference_stream), 4'd1});
  wait_commit_idle();
  apb_expect(RegStatus, 32'h1, 32'h1, "after the enable");
  apb_expect(stream_reg(off_stream, RegState), 32'(StDisabled), 32'h7, $sformatf(
             "stream %0d STATE before its pulse", off_stream));
endtask

// enable_pulse: enable pulses of 100 cycles whose closing write is placed a given number of cycles
// after a word-clock edge, first of CTRL.ENABLE with every stream off, then of one stream's
// CFG.ENABLE with CTRL.ENABLE high. The first pulse of each kind is closed 6 cycles after the edge,
// and the others at further offsets up to 64 cycles, past the period start of the ports. No
// assertion may fail, no port may play data, and the streams play normally after a later enable.
task automatic test_enable_pulse();
  int unsigned offset;
  string what;
  watchdog_cycles = 64'd8_000_000;
  for (int unsigned s = 0; s < CrossingStreams; s++) begin
    stream_cfg[s] = stream_on(2, Rate48k, 3072 * s, 192, 48, 6, 250_000);
    talker_cfg[s] = talker_default(s == 0 ? PayloadCode : PayloadRandom, 6, 32'(rng.next()));
  end
  for (int unsigned s = 0; s < NumStreams; s++) port_mode[s] = PortSilent;

  // the placement predicts the word clock, so the synthesizer keeps its rate
  synth_follow = 1'b0;
  model_ratio_bound_ppm = 100.0;

  // configuration with CTRL.ENABLE low
  reference_stream = 0;
  load_coefficients();
  for (int unsigned s = 0; s < NumStreams; s++) write_stream(s);
  apb_write(RegCtrl, {26'd0, 2'(reference_stream), 4'd0});
  write_globals();
  crossing_settle();
  apb_expect(RegStatus, 32'h0, 32'h1, "before the pulses");

  // CTRL.ENABLE pulses, closed in steps of one cycle from 6 cycles after the edge and then at
  // seeded offsets, because the phase of the word clock to the core clock moves the cycles at
  // which a change of the enable reaches a period start
  for (int unsigned i = 0; i < CrossingCtrlPulses; i++) begin
    offset = i < CrossingCtrlSteps ? CrossingFallOffset + i : 1 + rng.below(CrossingOffsetMax);
    what = $sformatf("CTRL.ENABLE pulse %0d", i);
    crossing_pulse(1'b0, 0, offset, what);
    crossing_settle();
    apb_expect(RegStatus, 32'h0, 32'h1, $sformatf("after %s", what));
  end

  // CFG.ENABLE pulses of each stream with CTRL.ENABLE high
  for (int unsigned s = 0; s < CrossingStreams; s++) begin
    for (int unsigned i = 0; i < CrossingStreamPulses; i++) begin
      offset = i == 0 ? CrossingFallOffset : 1 + rng.below(CrossingOffsetMax);
      what = $sformatf("stream %0d CFG.ENABLE pulse %0d", s, i);
      crossing_enable_without(s);
      crossing_settle();
      crossing_pulse(1'b1, s, offset, what);
      crossing_settle();
      wait_commit_idle();
      apb_expect(stream_reg(s, RegState), 32'(StDisabled), 32'h7, $sformatf("after %s", what));
      for (int unsigned t = 0; t < CrossingStreams; t++) begin
        apb_expect(stream_reg(t, RegEvents), '0, 32'd1 << EvCommitError, $sformatf(
                   "stream %0d EVENTS after %s", t, what));
      end
      apb_write(RegCtrl, {26'd0, 2'(reference_stream), 4'd0});
      crossing_settle();
      apb_expect(RegStatus, 32'h0, 32'h1, $sformatf("after the disable that follows %s", what));
    end
  end

  // a later enable plays every configured stream
  port_mode[0] = PortIntegrity;
  for (int unsigned s = 1; s < CrossingStreams; s++) port_mode[s] = PortModel;
  for (int unsigned s = 0; s < CrossingStreams; s++) write_stream(s);
  clear_events();
  apb_write(RegCtrl, {26'd0, 2'(reference_stream), 4'd1});
  wait_commit_idle();
  apb_expect(RegStatus, 32'h1 | (32'(reference_stream) << 4), 32'h31, "after the later enable");
  run_path(1'b0, CrossingPlayFrames);
endtask

// After a bit-clock reset every port has a group in play at the third word-clock edge, and no
// group is lost or runs short from there to the end of the window. A resampled stream keeps its
// place and plays audio in every frame from that edge on. The reference may be realigned by the
// servo because its samples left late while the port was held, so it must be back at full level
// in one unbroken run by the end of the window.
task automatic crossing_check_window(int unsigned r, logic [LocalTimeW-1:0] release_time,
                                     logic [LocalTimeW-1:0] third_edge);
  logic [31:0] data;
  int unsigned first;
  int unsigned channels;
  int unsigned audible;
  int unsigned silent;
  int unsigned count;
  string what;
  what = $sformatf("bit-clock reset %0d", r);
  for (int unsigned p = 0; p < NumStreams; p++) begin
    channels = stream_cfg[p].channels;
    count = codec_log[p].size();
    apb_read(stream_reg(p, RegEvents), data);
    check((data & CrossingPortEvents) == 0, $sformatf(
          "%s: stream %0d EVENTS 0x%03h, PORT_UNDERRUN or GROUP_MISSED from the third word-clock edge on",
          what,
          p,
          data
          ));

    first = errors_frame_after(p, third_edge);
    check(first < count && local_diff_ns(codec_log[p][first].start, third_edge
          ) <= 3.0 * bclk_period_ns(), $sformatf(
          "%s: port %0d has no frame at the third word-clock edge", what, p));
    if (first >= count) continue;
    audible = first;
    while (audible < count && crossing_frame_silent(codec_log[p][audible], channels)) audible++;
    note($sformatf(
         "%s: port %0d silent for %0d frames from frame %0d at the third word-clock edge",
         what,
         p,
         audible - first,
         codec_log[p][first].number
         ));
    silent = 0;
    for (int unsigned j = first; j < count; j++) begin
      check(codec_log[p][j].bits == frame_bits(stream_cfg[p].rate), $sformatf(
            "%s: port %0d frame %0d has %0d bits", what, p, codec_log[p][j].number,
            codec_log[p][j].bits));
      check(frame_pads_zero(codec_log[p][j]), $sformatf(
            "%s: port %0d frame %0d pad bits not zero", what, p, codec_log[p][j].number));
      if (crossing_frame_silent(codec_log[p][j], channels)) silent++;
    end
    if (p == reference_stream) begin
      check(count >= first + CrossingSteadyFrames && errors_check_playout(
            p, count - CrossingSteadyFrames, count, 1'b0, 1'b0, 1'b0, what) == 1, $sformatf(
            "%s: the reference plays no unbroken run at the end of the window", what));
    end else begin
      check(silent == 0, $sformatf(
            "%s: port %0d plays %0d silent frames of %0d from the third word-clock edge on",
            what,
            p,
            silent,
            count - first
            ));
    end
  end
endtask

// reset_bclk_phase: four ports at full level, and bit-clock resets asserted at seeded points
// of the word-clock period and of the core cycle, each held for a few bit clocks. The codec
// ports' live_o and space_o must change only at rising edges of clk_i, and after each reset
// every port plays again by the third word-clock edge with no group lost or short after it.
task automatic test_reset_bclk_phase();
  logic [LocalTimeW-1:0] release_time;
  logic [LocalTimeW-1:0] third_edge;
  realtime phase;
  int unsigned hold;
  int unsigned last;
  watchdog_cycles = 64'd6_000_000;
  for (int unsigned s = 0; s < NumStreams; s++) begin
    stream_cfg[s] = stream_on(16, Rate48k, 3072 * s, 192, 56, 6, 400_000);
    talker_cfg[s] = talker_default(s == 0 ? PayloadCode : PayloadRandom, 6, 32'(rng.next()));
    talker_cfg[s].jitter_ns = 0.0;
    talker_cfg[s].transit_ns = 300_000.0;
    port_mode[s] = PortUnchecked;
  end
  errors_model.reset();
  errors_bringup(0);
  errors_feed_start();
  start_talkers(1'b1);
  wait_us(1500.0);

  // every port plays at full level before the first reset
  for (int unsigned p = 0; p < NumStreams; p++) begin
    last = codec_log[p].size();
    check(last > 10, $sformatf("port %0d: only %0d frames before the resets", p, last));
    for (int unsigned j = last > 10 ? last - 10 : 0; j < last; j++) begin
      check(!crossing_frame_silent(codec_log[p][j], stream_cfg[p].channels), $sformatf(
            "port %0d frame %0d is silent before the resets", p, codec_log[p][j].number));
    end
  end
  errors_clear_all();

  bmcr_crossing_mon_pkg::start();
  for (int unsigned r = 0; r < CrossingResets; r++) begin
    // a seeded point of the word-clock period, then of the core cycle
    repeat (rng.below(8000)) @(posedge clk);
    phase = rng.uniform() * CorePeriodNs;
    hold  = rng.range(CrossingHoldMin, CrossingHoldMax);
    #(phase);
    bclk_rst_n = 1'b0;
    note($sformatf(
         "bit-clock reset %0d: asserted %0.3f ns after a rising edge of clk_i, held %0d bit clocks",
         r,
         phase,
         hold
         ));
    repeat (hold) @(posedge bclk);
    bclk_rst_n   = 1'b1;
    release_time = local_at_now();

    // groups may be lost at the first two edges, so their events are cleared before the third
    repeat (2) @(posedge wclk);
    repeat (CrossingReportBits) @(posedge bclk);
    for (int unsigned s = 0; s < NumStreams; s++) begin
      errors_write(stream_reg(s, RegEvents), CrossingPortEvents);
    end
    @(posedge wclk);
    third_edge = errors_wclk_after(release_time, 3);
    check(local_diff_ns(third_edge, wclk_rise_times[$]) == 0.0, $sformatf(
          "bit-clock reset %0d: word-clock edges counted out of step", r));
    repeat (CrossingRunPeriods) @(posedge wclk);
    repeat (CrossingReportBits) @(posedge bclk);
    crossing_check_window(r, release_time, third_edge);
  end
  bmcr_crossing_mon_pkg::stop();

  note($sformatf(
       "codec port outputs: %0d changes, %0d falls of live_o, %0d away from a clock edge",
       bmcr_crossing_mon_pkg::changes,
       bmcr_crossing_mon_pkg::live_falls,
       bmcr_crossing_mon_pkg::off_edge
       ));
  check(bmcr_crossing_mon_pkg::live_falls >= CrossingResets * NumStreams, $sformatf(
        "live_o fell %0d times in %0d bit-clock resets of %0d ports",
        bmcr_crossing_mon_pkg::live_falls,
        CrossingResets,
        NumStreams
        ));
  stop_talkers();
endtask

task automatic tests_crossing_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "enable_pulse": test_enable_pulse();
    "reset_bclk_phase": test_reset_bclk_phase();
    default: found = 1'b0;
  endcase
endtask
