// timing tests: lock_time, lock_time_minus, departure, fill_settle, ts_wrap, ts_wrap48,
// time_step, ref_loss, ref_switch, ref_switch_ramp

localparam real TimingLockLimitUs = 20_000.0;
localparam real TimingDepartureLimitNs = 100.0;
localparam real TimingFillLimit = 2.0;
localparam real TimingPollUs = 5.0;
localparam real TimingFirstRecordUs = 3_000.0;
localparam real TimingTickUs = 125.0;
localparam real TimingFrameUs = 1.0e3 / 48.0;
localparam int TimingCodecLatencyNs = -1000;
localparam int unsigned TimingStatusLock = 1;
localparam int unsigned TimingStatusHoldover = 2;
localparam logic [31:0] TimingEventsClean = 32'h2FF;

// local microseconds since a simulator time
function automatic real timing_us_since(realtime since);
  return ($realtime - since) / SimPerLocalNs / 1000.0;
endfunction

function automatic real timing_us_between(realtime first, realtime last);
  return (last - first) / SimPerLocalNs / 1000.0;
endfunction

function automatic real timing_word_ppm(logic signed [FreqW-1:0] word);
  return real'(word) / 4294.967296;
endfunction

function automatic real timing_abs(real value);
  return value < 0.0 ? -value : value;
endfunction

// loop registers at their reset values, and a codec latency that is not zero
function automatic void timing_defaults();
  global_cfg.servo_acq = {19'd0, 5'd5, 3'd0, 5'd2};
  global_cfg.servo_trk = {19'd0, 5'd9, 3'd0, 5'd4};
  global_cfg.lock_threshold = 32'd3_276_800;
  global_cfg.unlock_threshold = 32'd32_768_000;
  global_cfg.lock_count = 32'd16;
  global_cfg.holdover_ticks = 32'd80;
  global_cfg.freq_limit = 32'd4_294_967;
  global_cfg.codec_latency_ns = 32'(TimingCodecLatencyNs);
  global_cfg.rate_shifts = {19'd0, 5'd13, 3'd0, 5'd6};
  global_cfg.fill_shifts = {18'd0, 6'h3E, 2'd0, 6'd0};
  global_cfg.fill_limit = 32'd655_360_000;
endfunction

// enable write on the bus
bit timing_enable_seen;
realtime timing_enable_at;

always @(posedge clk) begin
  if (rst_n === 1'b1 && apb_req.psel && apb_req.penable && apb_rsp.pready === 1'b1 &&
      apb_req.pwrite && apb_req.paddr == RegCtrl && apb_req.pwdata[0] && !timing_enable_seen) begin
    timing_enable_seen = 1'b1;
    timing_enable_at   = $realtime;
  end
end

// frequency words
realtime timing_word_time[$];
logic signed [FreqW-1:0] timing_word_value[$];

always @(posedge clk) begin
  if (rst_n === 1'b1 && synth_freq_valid === 1'b1) begin
    timing_word_time.push_back($realtime);
    timing_word_value.push_back(synth_freq);
  end
end

// mean offset of the synthesizer over the last words, in ppm
function automatic real timing_synth_offset_ppm(int unsigned words);
  real sum;
  int unsigned count;
  sum   = 0.0;
  count = 0;
  for (int i = timing_word_value.size() - 1; i >= 0 && count < words; i--) begin
    sum += timing_word_ppm(timing_word_value[i]);
    count++;
  end
  if (count == 0) return 1.0e9;
  return synth_ppm + sum / real'(count);
endfunction

// status watch: lock and holdover edges seen over APB
bit timing_watch_run;
bit timing_locked;
bit timing_holdover;
logic [1:0] timing_ref_active;
realtime timing_lock_rise[$];
realtime timing_lock_fall[$];
realtime timing_holdover_rise[$];
realtime timing_holdover_fall[$];
logic [63:0] timing_holdover_rise_ns[$];

task automatic timing_watch();
  logic [31:0] status;
  timing_watch_run = 1'b1;
  while (timing_watch_run) begin
    apb_read(RegStatus, status);
    if (status[TimingStatusLock] && !timing_locked) timing_lock_rise.push_back($realtime);
    if (!status[TimingStatusLock] && timing_locked) timing_lock_fall.push_back($realtime);
    if (status[TimingStatusHoldover] && !timing_holdover) begin
      timing_holdover_rise.push_back($realtime);
      timing_holdover_rise_ns.push_back(local_ns_now());
    end
    if (!status[TimingStatusHoldover] && timing_holdover) timing_holdover_fall.push_back($realtime);
    timing_locked = status[TimingStatusLock];
    timing_holdover = status[TimingStatusHoldover];
    timing_ref_active = status[5:4];
    wait_us(TimingPollUs);
  end
endtask

task automatic timing_watch_start();
  fork
    timing_watch();
  join_none
  wait_us(TimingPollUs);
endtask

// waits for lock, up to twice the limit so that a late lock is still measured
task automatic timing_wait_lock(realtime since, real limit_us, string what, output real took_us);
  while (!timing_locked && timing_us_since(since) < 2.0 * limit_us) wait_us(TimingPollUs);
  if (!timing_locked) begin
    took_us = -1.0;
    fail($sformatf("%s: no STATUS.SERVO_LOCK within %0.0f us", what, 2.0 * limit_us));
    return;
  end
  took_us = timing_us_between(since, timing_lock_rise[$]);
  note($sformatf("%s: STATUS.SERVO_LOCK after %0.1f us", what, took_us));
  check(took_us <= limit_us, $sformatf(
        "%s: lock after %0.1f us, limit %0.0f us", what, took_us, limit_us));
endtask

// departure window of an integrity port
int unsigned timing_window_first[NumStreams];

function automatic void timing_window_open(int unsigned p);
  integ_departure_min[p] = 1.0e12;
  integ_departure_max[p] = -1.0e12;
  timing_window_first[p] = integ_frames[p];
endfunction

function automatic real timing_window_close(int unsigned p, string what);
  real worst;
  int unsigned frames;
  frames = integ_frames[p] - timing_window_first[p];
  check(frames > 0, $sformatf("%s: port %0d checked no frame", what, p));
  worst = timing_abs(integ_departure_min[p]);
  if (timing_abs(integ_departure_max[p]) > worst) worst = timing_abs(integ_departure_max[p]);
  note($sformatf(
       "%s: port %0d departure minus due %0.1f to %0.1f ns over %0d frames, worst %0.1f ns",
       what,
       p,
       integ_departure_min[p],
       integ_departure_max[p],
       frames,
       worst
       ));
  check(worst <= TimingDepartureLimitNs, $sformatf(
        "%s: port %0d departure %0.1f ns from due, limit %0.0f ns",
        what,
        p,
        worst,
        TimingDepartureLimitNs
        ));
  return worst;
endfunction

// lock must hold, checked at every poll
bit timing_hold_run;
int unsigned timing_hold_losses;

task automatic timing_hold_lock(string what);
  timing_hold_run = 1'b1;
  timing_hold_losses = 0;
  while (timing_hold_run) begin
    if (!timing_locked) begin
      timing_hold_losses++;
      if (timing_hold_losses == 1) fail($sformatf("%s: STATUS.SERVO_LOCK dropped", what));
    end
    checks++;
    wait_us(TimingPollUs);
  end
endtask

// global interrupt status bits
task automatic timing_expect_irq_status(logic [1:0] expected, string what);
  apb_expect(RegIrqStatus, 32'(expected), 32'h3, what);
endtask

task automatic timing_clear_irq_status();
  apb_write(RegIrqStatus, 32'h3);
endtask

// no error event, counter or state change; a rate loop may lock
task automatic timing_expect_clean(string what);
  for (int unsigned s = 0; s < NumStreams; s++) begin
    expect_events(s, '0, TimingEventsClean, what);
    apb_expect(stream_reg(s, RegLateCount), '0, '1, $sformatf("stream %0d LATE_COUNT %s", s, what));
    apb_expect(stream_reg(s, RegMissingCount), '0, '1, $sformatf(
               "stream %0d MISSING_COUNT %s", s, what));
    apb_expect(stream_reg(s, RegDiscontCount), '0, '1, $sformatf(
               "stream %0d DISCONT_COUNT %s", s, what));
    apb_expect(stream_reg(s, RegState), stream_cfg[s].enable ? 32'(StPlaying) : 32'(StDisabled),
               32'h7, $sformatf("stream %0d STATE %s", s, what));
  end
endtask

// first appearance of each event bit of a stream, for the log
task automatic timing_event_watch(int unsigned s, real duration_us, string what);
  logic [31:0] data;
  logic [31:0] seen;
  realtime start;
  start = $realtime;
  seen  = '0;
  while (timing_us_since(
      start
  ) < duration_us) begin
    apb_read(stream_reg(s, RegEvents), data);
    for (int unsigned b = 0; b < 10; b++) begin
      if (data[b] && !seen[b])
        note($sformatf(
             "%s: stream %0d EVENTS bit %0d set %0.1f us after the start",
             what,
             s,
             b,
             timing_us_since(
                 start
             )
             ));
    end
    seen |= data;
    wait_us(5.0);
  end
endtask

// one reference stream at 48 kHz with 125 us packets
task automatic timing_reference(int unsigned s, int unsigned channels, int unsigned base,
                                int unsigned depth, int unsigned fill_target,
                                int unsigned latency_ns);
  stream_cfg[s] = stream_on(channels, Rate48k, base, depth, fill_target, 6, latency_ns);
  talker_cfg[s] = talker_default(PayloadCode, 6, 32'(rng.next()));
  port_mode[s]  = PortIntegrity;
endtask

task automatic timing_resampled(int unsigned s, int unsigned channels, int unsigned base,
                                payload_e payload, real drift_ppm);
  stream_cfg[s] = stream_on(channels, Rate48k, base, 192, 48, 6, 250_000);
  talker_cfg[s] = talker_default(payload, 6, 32'(rng.next()));
  talker_cfg[s].drift_ppm = drift_ppm;
  port_mode[s] = PortModel;
endtask

task automatic timing_silent_rest();
  for (int unsigned s = 0; s < NumStreams; s++)
    if (!stream_cfg[s].enable) port_mode[s] = PortSilent;
endtask

// start one talker on its own, after the others
task automatic timing_talker_start(int unsigned s);
  talker_cfg[s].enable = 1'b1;
  talkers_run = 1'b1;
  fork
    talker_run(s, $realtime);
  join_none
endtask

// lock time from the enable, synthesizer started off by ppm
task automatic test_timing_lock(real ppm);
  real took_us;
  real offset_ppm;
  watchdog_cycles = 64'd11_000_000;
  timing_defaults();
  timing_reference(0, 8, 0, 192, 48, 250_000);
  timing_silent_rest();
  synth_set_ppm(ppm);
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, $sformatf("synthesizer %0.0f ppm", ppm),
                   took_us);

  // the integrator has taken up the synthesizer's offset
  wait_us(3000.0);
  offset_ppm = timing_synth_offset_ppm(8);
  note($sformatf("synthesizer offset after lock %0.3f ppm (started at %0.0f ppm)", offset_ppm, ppm
       ));
  check(timing_abs(offset_ppm) <= 10.0, $sformatf(
        "synthesizer still %0.3f ppm off 3 ms after lock", offset_ppm));
  timing_expect_irq_status(2'b01, "after lock");
  check(timing_lock_fall.size() == 0, "lock dropped after it was declared");
  timing_expect_clean("after lock");
  expect_played(100);
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf("figure lock_time %0.1f us", took_us));
endtask

// every reference sample after lock, with a loaded datapath
task automatic test_timing_departure();
  real took_us;
  real worst;
  watchdog_cycles = 64'd16_000_000;
  timing_defaults();
  timing_reference(0, 16, 0, 192, 48, 400_000);
  talker_cfg[0].jitter_ns = 20_000.0;
  timing_resampled(1, 8, 3072, PayloadRandom, -30.0);
  timing_silent_rest();
  synth_set_ppm(seed % 2 == 0 ? 80.0 : -80.0);
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, "departure", took_us);
  timing_window_open(0);
  fork
    timing_hold_lock("departure");
  join_none
  wait_us(20_000.0);
  timing_hold_run = 1'b0;
  worst = timing_window_close(0, "after lock");
  timing_expect_clean("at the end");
  expect_played(500);
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf("figure departure %0.1f ns", worst));
endtask


// fill levels and ratios of resampled streams, polled over APB
bit timing_fill_run;
realtime timing_fill_time[NumStreams][$];
real timing_fill_level[NumStreams][$];
bit timing_fill_sampled[NumStreams][$];
real timing_ratio_ppm[NumStreams][$];

// FILL holds the sample taken in the frame that records a measurement, so a change of FILL or
// of PHASE_ERROR marks a new sample
task automatic timing_fill_watch(int unsigned first, int unsigned last, real period_us);
  logic [31:0] data;
  logic [31:0] error;
  logic [31:0] previous_fill[NumStreams];
  logic [31:0] previous_error[NumStreams];
  bit seen[NumStreams];
  timing_fill_run = 1'b1;
  foreach (seen[s]) seen[s] = 1'b0;
  while (timing_fill_run) begin
    for (int unsigned s = first; s <= last; s++) begin
      apb_read(stream_reg(s, RegFill), data);
      apb_read(stream_reg(s, RegPhaseError), error);
      timing_fill_time[s].push_back($realtime);
      timing_fill_level[s].push_back(real'($signed(data)) / 65536.0);
      timing_fill_sampled[s].push_back(seen[s] && (data != previous_fill[s] ||
                                                   error != previous_error[s]));
      previous_fill[s] = data;
      previous_error[s] = error;
      seen[s] = 1'b1;
      apb_read(stream_reg(s, RegRatio), data);
      timing_ratio_ppm[s].push_back(real'($signed(data)) / 4294.967296);
    end
    wait_us(period_us);
  end
endtask

// FILL samples and ratio of stream s between two times. The fill loop's integrator moves the trim
// by 2^-FILL_KI_SHIFT times the fill error per measurement, and the timestamp loop turns that
// slope into a ratio offset, so the ratio is expected at the talker's drift plus that slope.
task automatic timing_fill_report(int unsigned s, realtime window_start, realtime window_end,
                                  real drift_ppm, string what, output real low, output real high,
                                  output real ratio_ppm);
  real level;
  real ratio_sum;
  real error_sum;
  real slope_ppm;
  real expected_ppm;
  real updates_per_ms;
  int unsigned ratio_count;
  int unsigned samples;
  int unsigned zeros;
  int ki_shift;
  real target;
  target = real'(stream_cfg[s].fill_target);
  low = 1.0e9;
  high = -1.0e9;
  ratio_sum = 0.0;
  error_sum = 0.0;
  ratio_count = 0;
  samples = 0;
  zeros = 0;
  for (int i = 1; i < timing_fill_time[s].size(); i++) begin
    if (timing_fill_time[s][i] < window_start || timing_fill_time[s][i] > window_end) continue;
    level = timing_fill_level[s][i];
    ratio_sum += timing_ratio_ppm[s][i];
    ratio_count++;

    // a playing stream never reads zero, and every read is the latest sample
    if (level == 0.0) zeros++;
    if (level < low) low = level;
    if (level > high) high = level;
    if (timing_fill_sampled[s][i]) begin
      samples++;
      error_sum += level - target;
    end
  end
  ratio_ppm = ratio_count > 0 ? ratio_sum / real'(ratio_count) : 1.0e9;
  ki_shift = int'($signed(global_cfg.fill_shifts[13:8]));
  updates_per_ms = 1000.0 / (real'(talker_cfg[s].frames) * TimingFrameUs);
  slope_ppm = samples > 0 ? error_sum / real'(samples) * (2.0 ** (-ki_shift)) * updates_per_ms :
      0.0;
  expected_ppm = drift_ppm + slope_ppm;
  note($sformatf(
       "%s: stream %0d FILL %0.3f to %0.3f (target %0.0f) over %0d reads and %0d new samples",
       what,
       s,
       low,
       high,
       target,
       ratio_count,
       samples
       ));
  note($sformatf(
       "%s: stream %0d RATIO mean %0.3f ppm, talker %0.3f ppm, fill trim slope %0.3f ppm",
       what,
       s,
       ratio_ppm,
       drift_ppm,
       slope_ppm
       ));
  check(samples >= 10, $sformatf("%s: stream %0d, only %0d FILL samples seen", what, s, samples));
  check(zeros == 0, $sformatf("%s: stream %0d, FILL read zero %0d times", what, s, zeros));
  check(low >= target - TimingFillLimit && high <= target + TimingFillLimit, $sformatf(
        "%s: stream %0d FILL %0.3f to %0.3f, target %0.0f +/- %0.0f",
        what,
        s,
        low,
        high,
        target,
        TimingFillLimit
        ));
  check(timing_abs(ratio_ppm - expected_ppm) <= 8.0, $sformatf(
        "%s: stream %0d RATIO mean %0.3f ppm, expected %0.3f ppm", what, s, ratio_ppm, expected_ppm
        ));
endtask

// read position advance of a model port over a window, from the tracked outputs
logic [PosW-1:0] timing_position_from[NumStreams];
int unsigned timing_position_frames[NumStreams];

function automatic void timing_position_open(int unsigned p);
  timing_position_from[p]   = model_position[p];
  timing_position_frames[p] = codec_count[p];
endfunction

function automatic real timing_position_ppm(int unsigned p);
  longint advance;
  int unsigned frames;
  frames  = codec_count[p] - timing_position_frames[p];
  advance = longint'(model_position[p] - timing_position_from[p]);
  if (frames == 0) return 1.0e9;
  return (real'(advance) / real'(frames) - 4294967296.0) / 4294.967296;
endfunction

// fill of resampled streams with drifting talkers
task automatic test_timing_fill_settle();
  real took_us;
  real low;
  real high;
  real ratio_ppm;
  real advance_ppm;
  logic [31:0] data;
  realtime started;
  realtime window_from;
  realtime window_until;
  real drift[NumStreams];
  watchdog_cycles = 64'd26_000_000;
  timing_defaults();
  timing_reference(0, 4, 0, 192, 48, 250_000);
  timing_resampled(1, 8, 3072, PayloadRandom, 100.0);
  timing_resampled(2, 8, 6144, PayloadTone, -100.0);
  talker_cfg[1].enable = 1'b0;
  talker_cfg[2].enable = 1'b0;
  timing_silent_rest();
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, "fill_settle", took_us);

  // the drifting talkers start on a locked clock
  timing_talker_start(1);
  started = $realtime;
  wait_us(40.0);
  timing_talker_start(2);
  fork
    timing_fill_watch(1, 2, 2.0);
  join_none

  // the timestamp loop settles in about 32 ms
  wait_us(35_000.0);
  window_from = $realtime;
  timing_position_open(1);
  timing_position_open(2);
  wait_us(12_000.0);
  window_until = $realtime;
  timing_fill_run = 1'b0;
  for (int unsigned s = 1; s <= 2; s++) begin
    drift[s] = (1.0 + talker_cfg[s].drift_ppm * 1.0e-6) /
        (1.0 + timing_synth_offset_ppm(96) * 1.0e-6);
    drift[s] = (drift[s] - 1.0) * 1.0e6;
    timing_fill_report(s, window_from, window_until, drift[s], "settled", low, high, ratio_ppm);
    advance_ppm = timing_position_ppm(s);
    note($sformatf("settled: port %0d read position advances by %0.3f ppm", s, advance_ppm));
    check(timing_abs(advance_ppm - ratio_ppm) <= 1.0, $sformatf(
          "port %0d: read position advances by %0.3f ppm, RATIO reads %0.3f ppm",
          s,
          advance_ppm,
          ratio_ppm
          ));
    check(model_failures[s] == 0, $sformatf(
          "port %0d: %0d slips or mismatches", s, model_failures[s]));
    apb_read(stream_reg(s, RegState), data);
    note($sformatf("settled: stream %0d rate loop lock %0b", s, data[4]));
    check(data[4], $sformatf(
          "stream %0d: rate loop not locked %0.0f ms after its start",
          s,
          timing_us_since(
              started
          ) / 1000.0
          ));
    note($sformatf(
         "figure fill_settle stream %0d drift %0.0f ppm FILL %0.3f to %0.3f",
         s,
         talker_cfg[s].drift_ppm,
         low,
         high
         ));
  end
  timing_expect_clean("at the end");
  expect_played(1500);
  timing_watch_run = 1'b0;
  stop_talkers();
endtask

// the 32-bit presentation time wraps about 26 ms into the test, while locked
task automatic test_timing_ts_wrap(bit wrap48);
  logic [63:0] now_ns;
  logic [63:0] wrap_ns;
  real took_us;
  real worst;
  realtime wrap_at;
  watchdog_cycles = 64'd15_000_000;
  now_ns = local_ns_now();
  if (wrap48) wrap_ns = ((now_ns >> 48) + 64'd1) << 48;
  else begin
    wrap_ns = ((now_ns >> 32) + 64'd2) << 32;
    if (wrap_ns[47:0] == '0) wrap_ns = wrap_ns + (64'd1 << 32);
  end
  time_set(wrap_ns - 64'd26_000_000);
  core_reset(16);
  repeat (8) @(posedge clk);
  note($sformatf("local time %0d ns, wrap at %0d ns", local_ns_now(), wrap_ns));
  timing_defaults();
  timing_reference(0, 8, 0, 192, 48, 300_000);
  timing_resampled(1, 4, 3072, PayloadRandom, 40.0);
  timing_silent_rest();
  synth_set_ppm(-70.0);
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, "ts_wrap", took_us);
  check(local_ns_now() < wrap_ns - 64'd2_000_000, "lock came too late to see the wrap locked");
  clear_events();
  timing_clear_irq_status();
  timing_window_open(0);
  fork
    timing_hold_lock("ts_wrap");
  join_none
  while (local_ns_now() < wrap_ns) wait_us(10.0);
  wrap_at = $realtime;
  note("local time passes the wrap");
  wait_us(8_000.0);
  timing_hold_run = 1'b0;
  worst = timing_window_close(0, "across the wrap");
  check(timing_lock_fall.size() == 0, "lock dropped across the wrap");
  timing_expect_irq_status(2'b00, "across the wrap");
  timing_expect_clean("across the wrap");
  expect_played(400);
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf("figure ts_wrap departure %0.1f ns", worst));
endtask

// grandmaster change: local time and the talkers' time step together
task automatic timing_step_once(longint delta_ns, string what, output real relock_us,
                                output real worst);
  realtime stepped;
  int unsigned falls;
  falls = timing_lock_fall.size();
  timing_clear_irq_status();
  clear_events();
  @(posedge clk);
  check(irq === 1'b0, $sformatf("%s: irq_o %b after IRQ_STATUS was cleared", what, irq));
  note($sformatf("%s: local time steps by %0d ns", what, delta_ns));
  time_step(delta_ns);
  stepped = $realtime;

  // lock drops at the next tick and the step is reported
  wait_us(300.0);
  check(timing_lock_fall.size() > falls, $sformatf("%s: lock kept after the step", what));
  timing_expect_irq_status(2'b11, $sformatf("%s: IRQ_STATUS", what));
  check(irq === 1'b1, $sformatf("%s: irq_o %b with TIME_STEP enabled and set", what, irq));
  while (timing_locked && timing_us_since(stepped) < 1000.0) wait_us(TimingPollUs);
  timing_wait_lock(stepped, TimingLockLimitUs, $sformatf("%s relock", what), relock_us);

  // samples captured after the step carry the new time
  wait_us(500.0);
  timing_window_open(0);
  wait_us(4_000.0);
  worst = timing_window_close(0, $sformatf("%s, after relock", what));
endtask

task automatic test_timing_time_step();
  real took_us;
  real relock_us[2];
  real worst[2];
  longint delta;
  watchdog_cycles = 64'd16_000_000;
  timing_defaults();
  timing_reference(0, 8, 0, 192, 48, 300_000);
  timing_resampled(1, 4, 3072, PayloadRandom, -20.0);
  timing_silent_rest();
  synth_set_ppm(40.0);
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, "time_step", took_us);
  wait_us(2_000.0);
  irq_allowed = 1'b1;
  apb_write(RegIrqEnable, 32'h2);
  delta = 64'd2_500_000 + 64'(rng.below(100_000));
  timing_step_once(delta, "forward step", relock_us[0], worst[0]);
  delta = -(64'd1_700_000 + 64'(rng.below(100_000)));
  timing_step_once(delta, "backward step", relock_us[1], worst[1]);
  timing_expect_clean("after the steps");
  expect_played(500);
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf(
       "figure time_step relock %0.1f us and %0.1f us, departure %0.1f ns and %0.1f ns",
       relock_us[0],
       relock_us[1],
       worst[0],
       worst[1]
       ));
endtask

// the reference talker stops and comes back
task automatic test_timing_ref_loss();
  real took_us;
  real relock_us;
  real worst;
  real held_ppm;
  real before_ppm;
  real late_us;
  logic [IndexW-1:0] last;
  logic [63:0] measured_ns;
  logic [63:0] entered_ns;
  realtime stopped;
  realtime returned;
  realtime deadline;
  realtime holdover_at;
  int unsigned held_words;
  int unsigned word_first;
  logic signed [FreqW-1:0] held_word;
  logic signed [FreqW-1:0] last_word;
  logic signed [FreqW-1:0] expected_word;
  logic signed [FreqW-1:0] update_word;
  logic signed [ErrorW-1:0] last_error;
  logic [31:0] data;
  watchdog_cycles = 64'd20_000_000;
  timing_defaults();
  timing_reference(0, 8, 0, 192, 48, 250_000);
  timing_resampled(1, 4, 3072, PayloadRandom, 30.0);
  timing_silent_rest();
  synth_set_ppm(60.0);
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, "ref_loss", took_us);
  wait_us(2_000.0);
  before_ppm = timing_synth_offset_ppm(16) - synth_ppm;
  timing_clear_irq_status();
  clear_events();

  // talker stops after its current packet
  talker_cfg[0].enable = 1'b0;
  stopped = $realtime;
  wait_us(200.0);
  last = talker_newest[0];
  measured_ns = history_due[0][(last-5)%HistoryDepth] + 64'(longint'(TimingCodecLatencyNs));
  note($sformatf(
       "reference talker stopped after index %0d, last measured due %0d ns", last, measured_ns));

  // ring runs dry, then the port plays silence
  deadline = $realtime + 2000.0 * 1000.0 * SimPerLocalNs;
  while (integ_next[0] != last + 1 && $realtime < deadline) wait_us(2.0);
  check(integ_next[0] == last + 1, "reference port did not play its last sample");
  port_mode[0] = PortSilent;

  // Holdover must output the integrator, Y - (E >>> KP_SHIFT) of the last update. With one
  // measurement per tick the second tick after that update is overdue and already issues the
  // integrator (the unit specification, Media clock servo), so 400 us after the last sample the
  // word has dropped from Y, the last word that differs from it, to the integrator.
  wait_us(400.0);
  apb_read(RegServoFreq, data);
  last_word = $signed(data);
  apb_read(RegServoPhaseError, data);
  last_error = $signed(data);
  update_word = last_word;
  for (int i = timing_word_value.size() - 1; i > 0; i--) begin
    if (timing_word_value[i-1] != timing_word_value[i]) begin
      update_word = timing_word_value[i-1];
      break;
    end
  end
  expected_word = update_word - (last_error >>> global_cfg.servo_trk[4:0]);
  check(last_word == expected_word, $sformatf(
        "word 0x%08h 400 us after the last sample, expected the integrator 0x%08h", last_word,
        expected_word));
  note($sformatf(
       "last word 0x%08h after error %0d, holdover expected at 0x%08h",
       last_word,
       last_error,
       expected_word
       ));

  // holdover after HOLDOVER_TICKS ticks without a measurement
  deadline = $realtime + 15_000.0 * 1000.0 * SimPerLocalNs;
  while (!timing_holdover && $realtime < deadline) wait_us(TimingPollUs);
  check(timing_holdover, "no STATUS.HOLDOVER after the reference stopped");
  if (timing_holdover) begin
    holdover_at = timing_holdover_rise[$];
    entered_ns = timing_holdover_rise_ns[$];
    late_us = real'(longint'(entered_ns - measured_ns)) / 1000.0;
    note($sformatf(
         "holdover %0.1f us after the last measured departure (%0.1f ticks)",
         late_us,
         late_us / TimingTickUs
         ));
    check(late_us >= 80.0 * TimingTickUs - 10.0 && late_us <= 81.0 * TimingTickUs + 30.0, $sformatf(
          "holdover %0.1f us after the last measurement, expected 80 ticks", late_us));
    check(!timing_locked, "SERVO_LOCK high in holdover");
    timing_expect_irq_status(2'b01, "in holdover");
  end

  // frequency word held
  word_first = timing_word_value.size();
  wait_us(3_000.0);
  held_words = 0;
  held_word  = timing_word_value[word_first];
  for (int unsigned i = word_first; i < timing_word_value.size(); i++) begin
    held_words++;
    check(timing_word_value[i] == held_word, $sformatf(
          "frequency word 0x%08h in holdover, held 0x%08h", timing_word_value[i], held_word));
  end
  held_ppm = timing_word_ppm(held_word);
  note($sformatf(
       "held word %0.3f ppm over %0d words, %0.3f ppm before the loss",
       held_ppm,
       held_words,
       before_ppm
       ));
  check(held_words >= 22, $sformatf("%0d frequency words in 3 ms of holdover", held_words));
  check(held_word == expected_word, $sformatf(
        "held word 0x%08h, expected the integrator 0x%08h", held_word, expected_word));
  check(timing_holdover, "holdover left without a reference");

  // the talker returns with its media clock run on
  integ_aligned[0] = 1'b0;
  integ_before[0].delete();
  port_mode[0] = PortIntegrity;
  talker_cfg[0].first_index = talker_next[0] +
      IndexW'($rtoi(timing_us_since(stopped) / TimingFrameUs));
  timing_talker_start(0);
  returned = $realtime;
  timing_wait_lock(returned, TimingLockLimitUs, "ref_loss relock", relock_us);
  check(!timing_holdover, "STATUS.HOLDOVER still high after relock");
  timing_window_open(0);
  wait_us(3_000.0);
  worst = timing_window_close(0, "after the return");

  // other streams played on
  check(integ_aligned[0], "reference did not play again");
  apb_read(stream_reg(0, RegDiscontCount), data);
  check(data == 1, $sformatf("stream 0 DISCONT_COUNT %0d after the return, expected 1", data));
  for (int unsigned s = 1; s < NumStreams; s++) begin
    expect_events(s, '0, 32'hFF, "through the loss");
    apb_expect(stream_reg(s, RegState), stream_cfg[s].enable ? 32'(StPlaying) : 32'(StDisabled),
               32'h7, $sformatf("stream %0d STATE through the loss", s));
  end
  check(model_failures[1] == 0, "port 1 slipped through the loss");
  expect_played(500);
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf(
       "figure ref_loss holdover %0.1f us after last measurement, held %0.3f ppm (before %0.3f), relock %0.1f us, departure %0.1f ns",
       late_us,
       held_ppm,
       before_ppm,
       relock_us,
       worst
       ));
endtask

// reference check for random payloads: every frame is looked up in the talker's history
bit timing_hist_on[NumStreams];
bit timing_hist_aligned[NumStreams];
logic [IndexW-1:0] timing_hist_next[NumStreams];
int unsigned timing_hist_seen[NumStreams];
int unsigned timing_hist_frames[NumStreams];
int unsigned timing_hist_failures[NumStreams];
int unsigned timing_hist_first[NumStreams];
real timing_hist_min[NumStreams];
real timing_hist_max[NumStreams];

function automatic bit timing_hist_matches(int unsigned p, bmcr_codec_frame frame,
                                           logic [IndexW-1:0] index, int unsigned shift);
  if (!history_has(p, index)) return 1'b0;
  for (int unsigned c = 0; c < stream_cfg[p].channels; c++) begin
    if (frame.sample(c) != mute(history_get(p, c, index), shift)) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic bit timing_frame_silent(bmcr_codec_frame frame);
  foreach (frame.word[j]) if (frame.word[j] != 0) return 1'b0;
  return 1'b1;
endfunction

function automatic void timing_hist_start(int unsigned p);
  timing_hist_seen[p] = codec_log[p].size();
  timing_hist_aligned[p] = 1'b0;
  timing_hist_failures[p] = 0;
  timing_hist_on[p] = 1'b1;
endfunction

function automatic void timing_hist_open(int unsigned p);
  timing_hist_min[p]   = 1.0e12;
  timing_hist_max[p]   = -1.0e12;
  timing_hist_first[p] = timing_hist_frames[p];
endfunction

function automatic real timing_hist_close(int unsigned p, string what);
  real worst;
  int unsigned frames;
  frames = timing_hist_frames[p] - timing_hist_first[p];
  check(frames > 0, $sformatf("%s: port %0d checked no frame", what, p));
  worst = timing_abs(timing_hist_min[p]);
  if (timing_abs(timing_hist_max[p]) > worst) worst = timing_abs(timing_hist_max[p]);
  note($sformatf(
       "%s: port %0d departure minus due %0.1f to %0.1f ns over %0d frames, worst %0.1f ns",
       what,
       p,
       timing_hist_min[p],
       timing_hist_max[p],
       frames,
       worst
       ));
  check(worst <= TimingDepartureLimitNs, $sformatf(
        "%s: port %0d departure %0.1f ns from due, limit %0.0f ns",
        what,
        p,
        worst,
        TimingDepartureLimitNs
        ));
  return worst;
endfunction

// aligns on the first full-level frame, whose ramp must precede it, then expects index + 1
function automatic void timing_hist_frame(int unsigned p, int unsigned k);
  bmcr_codec_frame frame;
  bmcr_codec_frame earlier;
  logic [IndexW-1:0] index;
  real error_ns;
  real half_ns;
  frame = codec_log[p][k];
  if (!timing_hist_aligned[p]) begin
    if (timing_frame_silent(frame)) return;
    index = talker_newest[p];
    for (int i = 0; i < 400 && !timing_hist_aligned[p]; i++) begin
      if (timing_hist_matches(p, frame, index, 0)) timing_hist_aligned[p] = 1'b1;
      else index--;
    end
    if (!timing_hist_aligned[p]) return;
    timing_hist_next[p] = index;
    error_ns = departure_error_ns(p, frame, index);
    half_ns = 5.0e8 / real'(rate_hz(stream_cfg[p].rate)) + 200.0;
    note($sformatf(
         "port %0d: reference at full level from index %0d, departure %0.1f ns from due",
         p,
         index,
         error_ns
         ));
    check(error_ns <= half_ns && error_ns >= -half_ns, $sformatf(
          "port %0d: index %0d leaves %0.1f ns from its due time, beyond half a frame",
          p,
          index,
          error_ns
          ));
    for (int unsigned j = 1; j <= RampFrames && j <= k; j++) begin
      earlier = codec_log[p][k-j];
      check(timing_hist_matches(p, earlier, index - IndexW'(j), j), $sformatf(
            "port %0d frame %0d: not index %0d at mute shift %0d before full level",
            p,
            earlier.number,
            index - IndexW'(j),
            j
            ));
    end
  end
  error_ns = departure_error_ns(p, frame, timing_hist_next[p]);
  if (error_ns < timing_hist_min[p]) timing_hist_min[p] = error_ns;
  if (error_ns > timing_hist_max[p]) timing_hist_max[p] = error_ns;
  if (timing_hist_matches(p, frame, timing_hist_next[p], 0)) begin
    timing_hist_frames[p]++;
    checks++;
  end else begin
    timing_hist_failures[p]++;
    if (timing_hist_failures[p] <= 3)
      fail($sformatf(
           "port %0d frame %0d: slot 0 0x%06h, expected index %0d (0x%06h)",
           p,
           frame.number,
           frame.sample(
               0
           ),
           timing_hist_next[p],
           history_get(
               p, 0, timing_hist_next[p]
           )
           ));
  end
  timing_hist_next[p]++;
endfunction

function automatic void timing_hist_catch_up();
  for (int unsigned p = 0; p < NumStreams; p++) begin
    while (timing_hist_on[p] && timing_hist_seen[p] < codec_log[p].size()) begin
      timing_hist_frame(p, timing_hist_seen[p]);
      timing_hist_seen[p]++;
    end
  end
endfunction

initial begin : timing_hist_checker
  forever begin
    wait_us(5.0);
    timing_hist_catch_up();
  end
end

// frames of port p from log entry first on: bypass from index next, then resampled outputs at
// x = next, next + 1, ... with a zero fraction, handed to the tracker after four of them
task automatic timing_convert_in_place(int unsigned p, int unsigned first, logic [IndexW-1:0] next,
                                       output int unsigned bypass_frames,
                                       output int unsigned resampled_frames);
  bmcr_codec_frame frame;
  int unsigned k;
  realtime deadline;
  k = first;
  bypass_frames = 0;
  resampled_frames = 0;
  deadline = $realtime + 3000.0 * 1000.0 * SimPerLocalNs;
  while ((resampled_frames < 4 || k < codec_log[p].size()) && $realtime < deadline) begin
    if (k >= codec_log[p].size()) begin
      wait_us(2.0);
      continue;
    end
    frame = codec_log[p][k];
    k++;
    if (resampled_frames == 0 && timing_hist_matches(p, frame, next, 0)) begin
      bypass_frames++;
      next++;
      continue;
    end
    if (model_frame_matches(p, frame, next)) begin
      resampled_frames++;
      next++;
      continue;
    end
    fail($sformatf(
         "port %0d frame %0d: neither sample %0d nor the resampler at x = %0d (slot 0 0x%06h, sample 0x%06h, model 0x%06h)",
         p,
         frame.number,
         next,
         next,
         frame.sample(
             0
         ),
         history_get(
             p, 0, next
         ),
         model_output(
             p, 0, next
         )
         ));
    return;
  end
  check(resampled_frames >= 4, $sformatf("port %0d: no resampled output after the change", p));
  if (resampled_frames < 4) return;
  model_position[p] = {next - IndexW'(1), 32'd0};
  model_step[p] = 0;
  model_step_min[p] = 0;
  model_step_max[p] = 0;
  model_failures[p] = 0;
  model_frames[p] += resampled_frames;
  model_aligned[p] = 1'b1;
  port_mode[p] = PortModel;
endtask

// run-time change of reference from stream 0 to stream 1, both with random samples
task automatic test_timing_ref_switch(bit in_place);
  real took_us;
  real relock_us;
  real worst_before;
  real worst_after;
  realtime switched;
  realtime deadline;
  int unsigned falls;
  int unsigned log_from;
  int unsigned bypass_frames;
  int unsigned resampled_frames;
  logic [IndexW-1:0] next;
  logic [31:0] data;
  real fill;
  real lag_ns;
  string what;
  what = in_place ? "ref_switch" : "ref_switch_ramp";
  watchdog_cycles = 64'd20_000_000;
  timing_defaults();

  // old reference: enough look-ahead to go on in place, or too little
  if (in_place) timing_reference(0, 8, 0, 96, 24, 850_000);
  else timing_reference(0, 8, 0, 118, 48, 250_000);
  talker_cfg[0].payload = PayloadRandom;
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
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, what, took_us);
  timing_hist_open(0);
  wait_us(3_000.0);
  worst_before = timing_hist_close(0, "before the change");
  check(model_aligned[1] && model_failures[1] == 0, "stream 1 not resampled before the change");

  // the new reference must play behind its timestamps, so that alignment drops stale heads
  lag_ns = departure_error_ns(1, codec_log[1][$], model_position[1][PosW-1:PosFracW]);
  note($sformatf("stream 1 plays %0.1f ns after its due time before the change", lag_ns));
  check(lag_ns > 5.0e8 / 48_000.0, "stream 1 does not play behind its timestamps");
  clear_events();
  timing_clear_irq_status();

  // checkers follow the change
  falls = timing_lock_fall.size();
  timing_hist_catch_up();
  timing_hist_on[0] = 1'b0;
  log_from = timing_hist_seen[0];
  next = timing_hist_next[0];
  if (!in_place) begin
    model_aligned[0] = 1'b0;
    model_before[0].delete();
    model_candidates[0].delete();
    model_search[0] = 0;
    model_confirmed[0] = 0;
    port_ramp_check[0] = 1'b1;
    port_mode[0] = PortModel;
  end
  port_mode[1] = PortUnchecked;
  timing_hist_start(1);
  apb_write(RegCtrl, {26'd0, 2'd1, 4'd1});
  apb_write(RegCommit, 32'h10);
  switched = $realtime;
  note($sformatf("%s: reference select 1 committed", what));
  fork
    timing_event_watch(1, 4000.0, "new reference");
    timing_event_watch(0, 4000.0, "old reference");
  join_none

  // old reference
  if (in_place) begin
    timing_convert_in_place(0, log_from, next, bypass_frames, resampled_frames);
    note($sformatf(
         "port 0: %0d bypass frames after the commit, then resampled in place", bypass_frames));
    check(bypass_frames <= 4, $sformatf("port 0: %0d bypass frames after the commit", bypass_frames
          ));
  end else begin
    deadline = $realtime + 5000.0 * 1000.0 * SimPerLocalNs;
    while (!model_aligned[0] && $realtime < deadline) wait_us(10.0);
    check(model_aligned[0], "port 0 did not resume as a resampled stream");

    // FILL reads zero until the restarted stream records its first measurement
    deadline = $realtime + TimingFirstRecordUs * 1000.0 * SimPerLocalNs;
    data = '0;
    while (data == '0 && $realtime < deadline) begin
      apb_read(stream_reg(0, RegFill), data);
      if (data == '0) wait_us(TimingPollUs);
    end
    check(data != '0, $sformatf(
          "port 0: FILL still zero %0.0f us after the restarted stream played", TimingFirstRecordUs
          ));
    fill = real'($signed(data)) / 65536.0;
    note($sformatf(
         "port 0: FILL %0.3f after the restart, target %0d", fill, stream_cfg[0].fill_target));
    check(timing_abs(fill - real'(stream_cfg[0].fill_target)) <= 8.0, $sformatf(
          "port 0: FILL %0.3f after the restart, expected the target %0d within a packet",
          fill,
          stream_cfg[0].fill_target
          ));
  end

  // new reference relocks
  deadline = switched + 2000.0 * 1000.0 * SimPerLocalNs;
  while (timing_lock_fall.size() == falls && $realtime < deadline) wait_us(TimingPollUs);
  check(timing_lock_fall.size() > falls, "lock kept through the change of reference");
  timing_wait_lock(switched, TimingLockLimitUs, $sformatf("%s relock", what), relock_us);
  check(timing_ref_active == 2'd1, $sformatf("STATUS.REF_ACTIVE %0d", timing_ref_active));
  check(timing_hist_aligned[1], "stream 1 does not play as the reference");
  timing_hist_open(1);
  wait_us(3_000.0);
  worst_after = timing_hist_close(1, "new reference after relock");
  check(timing_hist_failures[1] == 0, "new reference skipped or repeated a sample");
  check(model_failures[0] == 0, "port 0 slipped after the change");
  for (int unsigned s = 0; s < 2; s++) expect_events(s, '0, 32'hFF, "after the change");
  expect_played(100);
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf(
       "figure %s relock %0.1f us, departure %0.1f ns before and %0.1f ns after",
       what,
       relock_us,
       worst_before,
       worst_after
       ));
endtask

task automatic tests_timing_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lock_time": test_timing_lock(100.0);
    "lock_time_minus": test_timing_lock(-100.0);
    "departure": test_timing_departure();
    "fill_settle": test_timing_fill_settle();
    "ts_wrap": test_timing_ts_wrap(1'b0);
    "ts_wrap48": test_timing_ts_wrap(1'b1);
    "time_step": test_timing_time_step();
    "ref_loss": test_timing_ref_loss();
    "ref_switch": test_timing_ref_switch(1'b1);
    "ref_switch_ramp": test_timing_ref_switch(1'b0);
    default: found = 1'b0;
  endcase
endtask
