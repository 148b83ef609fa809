// fill, measurement and lock tests

localparam real LoopsFrameNs = 1.0e9 / 48_000.0;
localparam real LoopsOffsetSamples = 10.0;
localparam real LoopsFillDriftPpm = 40.0;
localparam real LoopsRatioTolerancePpm = 8.0;
localparam int unsigned LoopsFillStream = 1;

// fill and ratio of a stream over APB
function automatic real loops_fill_of(logic [31:0] data);
  return real'($signed(data)) / 65536.0;
endfunction

realtime loops_fill_read_at[NumStreams][$];
real loops_ratio_peak;
logic [31:0] loops_fill_read_value[NumStreams][$];

task automatic loops_read_fill(int unsigned s, output real fill);
  logic [31:0] data;
  apb_read(stream_reg(s, RegFill), data);
  loops_fill_read_at[s].push_back($realtime);
  loops_fill_read_value[s].push_back(data);
  fill = loops_fill_of(data);
endtask

// The fill is sampled in the first frame prepared after the commit index moves and held (the
// unit specification, Scheduler, Fill). FILL shows the held sample, a record carries the sample
// held as its frame is prepared, about a period before its report, and every packet's commit is
// followed by a new sample within two frame periods, the next group's preparation.
localparam real LoopsFillReadUs = 1.0;
localparam real LoopsRecordFrameUs = 3.0 * LoopsFrameNs / 1000.0;
localparam real LoopsSampleAfterCommitUs = 2.0 * LoopsFrameNs / 1000.0;
localparam real LoopsCommitBurstUs = 5.0;

// The monitor logs a held sample only when its value changes, so a new sample equal to the one
// before it cannot be told from a missing one. Over a packet of n frames the sample moves by
// n * 2^16 - (floor(x' * 2^16) - floor(x * 2^16)), which is zero only when the read position
// advanced by n within 2^-16, that is when the ratio offsets of those n frames add up to less
// than 2^-16 (2.5 ppm each for six frames). Those packets are counted apart and not judged, since
// the ports show no sample event.
localparam longint LoopsEqualSampleLimit = 64'd65536;

// index of the last held sample taken at or before a time, or -1
function automatic int loops_held_at(int unsigned s, realtime at);
  int low;
  int high;
  int middle;
  low  = -1;
  high = bmcr_loops_mon_pkg::held_fills[s].size() - 1;
  while (low < high) begin
    middle = (low + high + 1) / 2;
    if (bmcr_loops_mon_pkg::held_fills[s][middle].at <= at) low = middle;
    else high = middle - 1;
  end
  return low;
endfunction

// whether a value was the held sample at some time from one time to another
function automatic bit loops_held_between(int unsigned s, realtime first_at, realtime last,
                                          logic [31:0] value);
  int first;
  first = loops_held_at(s, first_at);
  if (first < 0) first = 0;
  for (int i = first; i < bmcr_loops_mon_pkg::held_fills[s].size(); i++) begin
    if (bmcr_loops_mon_pkg::held_fills[s][i].at > last) break;
    if (bmcr_loops_mon_pkg::held_fills[s][i].value === value) return 1'b1;
  end
  return 1'b0;
endfunction

// lowest and highest ratio - 1 of a stream in 2^-32 over a time span, 0 when no ratio was logged
function automatic bit loops_ratio_offset_range(int unsigned s, realtime first_at, realtime last,
                                                output longint lowest, output longint highest);
  longint offset;
  int low;
  int high;
  int middle;
  bit found;

  // the ratio in force at the start
  low  = 0;
  high = bmcr_loops_mon_pkg::ratios[s].size() - 1;
  while (low < high) begin
    middle = (low + high + 1) / 2;
    if (bmcr_loops_mon_pkg::ratios[s][middle].at <= first_at) low = middle;
    else high = middle - 1;
  end

  found   = 1'b0;
  lowest  = 0;
  highest = 0;
  for (int i = low; i < bmcr_loops_mon_pkg::ratios[s].size(); i++) begin
    if (bmcr_loops_mon_pkg::ratios[s][i].at > last) break;
    offset = longint'(bmcr_loops_mon_pkg::ratios[s][i].value) - longint'(RatioOne);
    if (!found || offset < lowest) lowest = offset;
    if (!found || offset > highest) highest = offset;
    found = 1'b1;
  end
  return found;
endfunction

// ratio - 1 of a stream at a time, in ppm
function automatic real loops_ratio_offset_ppm(int unsigned s, realtime at);
  longint lowest;
  longint highest;
  void'(loops_ratio_offset_range(s, at, at, lowest, highest));
  return real'(lowest) / 4294.967296;
endfunction

// Whether the sample after the packet that ended with commit move i can equal the sample after
// the packet that ended with move previous. The n frames between them add up their ratio
// offsets, which lie between n times the lowest and n times the highest offset of the span.
function automatic bit loops_equal_sample_possible(int unsigned s, int previous, int i);
  longint frames;
  longint lowest;
  longint highest;
  if (previous < 0) return 1'b0;
  frames = longint'(bmcr_loops_mon_pkg::commit_values[s][i] -
                    bmcr_loops_mon_pkg::commit_values[s][previous]);
  if (!loops_ratio_offset_range(s, bmcr_loops_mon_pkg::commit_moves[s][previous],
                                bmcr_loops_mon_pkg::commit_moves[s][i] +
                                LoopsSampleAfterCommitUs * 1000.0 * SimPerLocalNs, lowest, highest))
    return 1'b1;
  return frames * lowest < LoopsEqualSampleLimit && frames * highest > -LoopsEqualSampleLimit;
endfunction

// whether commit move i is the last of its packet's writes
function automatic bit loops_commit_ends_packet(int unsigned s, int i);
  return i + 1 >= bmcr_loops_mon_pkg::commit_moves[s].size() ||
      bmcr_loops_mon_pkg::commit_moves[s][i+1] - bmcr_loops_mon_pkg::commit_moves[s][i] >=
      LoopsCommitBurstUs * 1000.0 * SimPerLocalNs;
endfunction

// whether commit move i is the first of its packet's writes
function automatic bit loops_commit_starts_packet(int unsigned s, int i);
  return i == 0 ||
      bmcr_loops_mon_pkg::commit_moves[s][i] - bmcr_loops_mon_pkg::commit_moves[s][i-1] >=
      LoopsCommitBurstUs * 1000.0 * SimPerLocalNs;
endfunction

function automatic void loops_check_fill_reads(int unsigned s, string what);
  realtime first_at;
  realtime last;
  realtime move;
  int unsigned wrong_reads;
  int unsigned wrong_records;
  int unsigned records;
  int unsigned commits;
  int unsigned unsampled;
  int unsigned undecided;
  int unsigned equal_window;
  bit possible;
  int following;
  int previous;
  if (loops_fill_read_at[s].size() == 0) begin
    fail($sformatf("%s: no FILL reads to compare", what));
    return;
  end
  first_at  = loops_fill_read_at[s][0];
  last = loops_fill_read_at[s][$];

  // FILL reads
  wrong_reads = 0;
  foreach (loops_fill_read_at[s][i]) begin
    if (loops_held_between(s, loops_fill_read_at[s][i] - LoopsFillReadUs * 1000.0 * SimPerLocalNs,
                           loops_fill_read_at[s][i], loops_fill_read_value[s][i]))
      continue;
    wrong_reads++;
    if (wrong_reads <= 3)
      fail($sformatf("%s: FILL 0x%08h at %0t was not the held sample", what,
                     loops_fill_read_value[s][i], loops_fill_read_at[s][i]));
  end

  // records of the stream over the reads
  wrong_records = 0;
  records = 0;
  foreach (bmcr_loops_mon_pkg::rate_records[i]) begin
    if (bmcr_loops_mon_pkg::rate_records[i].meas.stream != StreamW'(s) ||
        bmcr_loops_mon_pkg::rate_records[i].at < first_at ||
        bmcr_loops_mon_pkg::rate_records[i].at > last)
      continue;
    records++;
    if (loops_held_between(s, bmcr_loops_mon_pkg::rate_records[i].at -
                           LoopsRecordFrameUs * 1000.0 * SimPerLocalNs,
                           bmcr_loops_mon_pkg::rate_records[i].at,
                           bmcr_loops_mon_pkg::rate_records[i].meas.fill))
      continue;
    wrong_records++;
    if (wrong_records <= 3)
      fail($sformatf("%s: the record at %0t carries fill 0x%08h, not a sample held before it",
                     what, bmcr_loops_mon_pkg::rate_records[i].at,
                     bmcr_loops_mon_pkg::rate_records[i].meas.fill));
  end

  // A new sample after the last commit move of each packet. A sample logged in the same time
  // step as the move was taken from the commit index before it, so it counts as earlier.
  commits = 0;
  unsampled = 0;
  undecided = 0;
  equal_window = 0;
  previous = -1;
  foreach (bmcr_loops_mon_pkg::commit_moves[s][i]) begin
    if (!loops_commit_ends_packet(s, i)) continue;
    move = bmcr_loops_mon_pkg::commit_moves[s][i];
    if (move < first_at || move > last - LoopsSampleAfterCommitUs * 1000.0 * SimPerLocalNs) begin
      previous = i;
      continue;
    end
    commits++;
    possible = loops_equal_sample_possible(s, previous, i);
    if (possible) equal_window++;
    following = loops_held_at(s, move) + 1;
    if (following < bmcr_loops_mon_pkg::held_fills[s].size() &&
        bmcr_loops_mon_pkg::held_fills[s][following].at - move <=
        LoopsSampleAfterCommitUs * 1000.0 * SimPerLocalNs) begin
      previous = i;
      continue;
    end
    if (possible) begin
      undecided++;
      if (undecided <= 3)
        note($sformatf(
             "%s: no new fill value within %0.1f us of the commit at %0t, at a ratio %0.3f ppm from one, where the sample can equal the one before",
             what, LoopsSampleAfterCommitUs, move, loops_ratio_offset_ppm(s, move)));
    end else begin
      unsampled++;
      if (unsampled <= 3)
        fail($sformatf(
             "%s: no fill sample within %0.1f us of the commit at %0t, at a ratio %0.3f ppm from one",
             what, LoopsSampleAfterCommitUs, move, loops_ratio_offset_ppm(s, move)));
    end
    previous = i;
  end
  note($sformatf(
       "%s: %0d FILL reads, %0d not the held sample; %0d records, %0d without a held sample; %0d packets committed, %0d without a new sample; %0d packets at a ratio that allows an equal sample, %0d of them without a new value and not judged",
       what,
       loops_fill_read_at[s].size(),
       wrong_reads,
       records,
       wrong_records,
       commits,
       unsampled,
       equal_window,
       undecided
       ));
  check(loops_fill_read_at[s].size() >= 100 && records >= 20 && commits - undecided >= 20, $sformatf(
        "%s: only %0d FILL reads, %0d records and %0d commits compared", what,
        loops_fill_read_at[s].size(), records, commits - undecided));
  check(wrong_reads == 0 && wrong_records == 0 && unsampled == 0, $sformatf(
        "%s: the fill sampling differs from the held sample (%0d reads, %0d records, %0d commits)",
        what, wrong_reads, wrong_records, unsampled));
endfunction

task automatic loops_read_ratio_ppm(int unsigned s, output real ppm);
  logic [31:0] data;
  apb_read(stream_reg(s, RegRatio), data);
  ppm = real'($signed(data)) / 4294.967296;
endtask

// mean, lowest and highest FILL and mean RATIO over a window of reads
task automatic loops_fill_window(int unsigned s, real duration_us, real every_us, output real mean,
                                 output real low, output real high, output real ratio_ppm);
  real fill;
  real ppm;
  real sum;
  real ratio_sum;
  int unsigned reads;
  realtime start;
  start = $realtime;
  sum = 0.0;
  ratio_sum = 0.0;
  reads = 0;
  loops_ratio_peak = 0.0;
  low = 1.0e9;
  high = -1.0e9;
  while (timing_us_since(start) < duration_us) begin
    loops_read_fill(s, fill);
    loops_read_ratio_ppm(s, ppm);
    sum += fill;
    ratio_sum += ppm;
    reads++;
    if (timing_abs(ppm) > loops_ratio_peak) loops_ratio_peak = timing_abs(ppm);
    if (fill < low) low = fill;
    if (fill > high) high = fill;
    wait_us(every_us);
  end
  mean = sum / real'(reads);
  ratio_ppm = ratio_sum / real'(reads);
endtask

// talker drift against the recovered word clock, in ppm
function automatic real loops_drift_ppm(int unsigned s);
  real ratio;
  ratio = (1.0 + talker_cfg[s].drift_ppm * 1.0e-6) / (1.0 + timing_synth_offset_ppm(96) * 1.0e-6);
  return (ratio - 1.0) * 1.0e6;
endfunction

// talker drift against the word clock once it follows the reference talker, in ppm
function automatic real loops_nominal_drift_ppm(int unsigned s);
  real ratio;
  ratio = (1.0 + talker_cfg[s].drift_ppm * 1.0e-6) /
      (1.0 + talker_cfg[reference_stream].drift_ppm * 1.0e-6);
  return (ratio - 1.0) * 1.0e6;
endfunction

// a locked reference on stream 0 and a resampled stream 1 that has not started yet
task automatic loops_fill_setup(real drift_ppm);
  timing_defaults();
  timing_reference(0, 4, 0, 192, 48, 250_000);
  stream_cfg[LoopsFillStream] = stream_on(4, Rate48k, 3072, 256, 64, 6, 250_000);
  talker_cfg[LoopsFillStream] = talker_default(PayloadRandom, 6, 32'(rng.next()));
  talker_cfg[LoopsFillStream].drift_ppm = drift_ppm;
  talker_cfg[LoopsFillStream].enable = 1'b0;
  port_mode[LoopsFillStream] = PortModel;
  timing_silent_rest();
  bmcr_loops_mon_pkg::clear();
endtask

// The network delay of the stream's packets changes by ten frames after its first measurement
// while their timestamps stay, so the ring holds ten samples more (sign 1) or fewer (sign -1)
// than the timestamp loop expects. The packets carry 600 us of transit so that the longer
// delay still leaves them ahead of their presentation times.
task automatic loops_fill_start_offset(real sign, string what, output realtime shifted,
                                       output real start_error);
  real took_us;
  real mean;
  real low;
  real high;
  real ratio_ppm;
  real target;
  target = real'(stream_cfg[LoopsFillStream].fill_target);
  talker_cfg[LoopsFillStream].transit_ns = 600_000.0;
  talker_delay_ns[LoopsFillStream] = sign > 0.0 ? LoopsOffsetSamples * LoopsFrameNs : 0.0;
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, what, took_us);
  timing_talker_start(LoopsFillStream);
  wait_us(4_000.0);
  check(model_aligned[LoopsFillStream], $sformatf(
        "%s: stream %0d does not play 4 ms after its talker started", what, LoopsFillStream));
  loops_fill_window(LoopsFillStream, 1_000.0, 23.0, mean, low, high, ratio_ppm);
  note($sformatf("%s: FILL %0.3f before the delay change (target %0.0f)", what, mean, target));
  talker_delay_ns[LoopsFillStream] = sign > 0.0 ? 0.0 : LoopsOffsetSamples * LoopsFrameNs;
  shifted = $realtime;
  wait_us(1_000.0);
  loops_fill_window(LoopsFillStream, 1_000.0, 23.0, mean, low, high, ratio_ppm);
  start_error = mean - target;
  note($sformatf(
       "%s: FILL %0.3f (%0.3f to %0.3f) after the delay change, %0.3f samples off the target",
       what,
       mean,
       low,
       high,
       start_error
       ));

  // the sampled fill may sit up to one packet below the top of the sawtooth
  check(sign * start_error >= LoopsOffsetSamples - 6.0 && sign * start_error <= LoopsOffsetSamples +
        6.0, $sformatf(
        "%s: the stimulus left FILL %0.3f samples off the target, expected about %0.0f",
        what,
        start_error,
        sign * LoopsOffsetSamples
        ));
endtask

// FILL within +/-2 samples of the target over the last 10 ms, the ratio at the talker's rate and
// no slip. The ratio may lie off the drift by the rate at which the fill integrator still moves
// the trim, 2^-FILL_KI_SHIFT ns per update and sample of fill error.
task automatic loops_fill_end(string what, output real low, output real high,
                              output real ratio_ppm);
  real mean;
  real target;
  real drift;
  real slope_ppm;
  int ki_shift;
  target = real'(stream_cfg[LoopsFillStream].fill_target);
  loops_fill_window(LoopsFillStream, 10_000.0, 23.0, mean, low, high, ratio_ppm);
  drift = loops_drift_ppm(LoopsFillStream);
  ki_shift = int'($signed(global_cfg.fill_shifts[13:8]));
  slope_ppm = timing_abs(mean - target) * (2.0 ** (-ki_shift)) * 8.0;
  note($sformatf(
       "%s: FILL mean %0.3f, %0.3f to %0.3f (target %0.0f), RATIO %0.3f ppm, talker %0.3f ppm against the word clock, fill trim slope up to %0.1f ppm",
       what,
       mean,
       low,
       high,
       target,
       ratio_ppm,
       drift,
       slope_ppm
       ));
  check(low >= target - TimingFillLimit && high <= target + TimingFillLimit, $sformatf(
        "%s: FILL %0.3f to %0.3f over the last 10 ms, target %0.0f +/- %0.0f",
        what,
        low,
        high,
        target,
        TimingFillLimit
        ));
  check(timing_abs(ratio_ppm - drift) <= LoopsRatioTolerancePpm + slope_ppm, $sformatf(
        "%s: RATIO %0.3f ppm, talker %0.3f ppm, tolerance %0.1f ppm",
        what,
        ratio_ppm,
        drift,
        LoopsRatioTolerancePpm + slope_ppm
        ));
  // A ratio at its clamp means that the correction is still under way, since the clamp bounds its
  // speed (the unit specification, Rate estimator), whatever the sampled FILL shows.
  check(loops_ratio_peak < 999.0, $sformatf(
        "%s: RATIO reaches %0.3f ppm in the last 10 ms, so the fill is still being corrected at the ratio clamp",
        what, loops_ratio_peak));
  loops_check_fill_reads(LoopsFillStream, what);
  check(model_aligned[LoopsFillStream] && model_failures[LoopsFillStream] == 0, $sformatf(
        "%s: port %0d slipped or repeated a sample (%0d mismatches)",
        what,
        LoopsFillStream,
        model_failures[LoopsFillStream]
        ));
endtask

// The ratio clamp bounds the speed of the fill correction (the unit specification, Rate
// estimator): ten samples need at least 10 / (1,000 ppm - d) frames, d being the talker's drift
// in the direction of the correction, which is 217 ms for the talker 40 ppm fast. The check
// therefore waits for RATIO to stay off its clamp for 2 ms, and fails if that has not happened by
// the bound plus the timestamp loop's settling of 32 ms at the default rate gains. The window of
// loops_fill_end then starts when the slower of the two loops has settled to 2 %: the timestamp
// loop in 32 ms, or the fill loop, of first order with a time constant of frame_ns x
// 2^FILL_KI_SHIFT updates, in ln(50) time constants.
localparam real LoopsClampPpm = 1000.0;
localparam real LoopsClampSeenPpm = 999.0;
localparam real LoopsTimestampSettleUs = 32_000.0;
localparam real LoopsClampQuietUs = 2_000.0;
localparam real LoopsClampPollUs = 100.0;

function automatic real loops_fill_time_constant_us();
  return LoopsFrameNs * (2.0 ** real'(int'($signed(global_cfg.fill_shifts[13:8])))) *
      real'(stream_cfg[LoopsFillStream].packet_frames) * LoopsFrameNs / 1000.0;
endfunction

function automatic real loops_settle_us();
  real settle_us;
  settle_us = $ln(50.0) * loops_fill_time_constant_us();
  return settle_us > LoopsTimestampSettleUs ? settle_us : LoopsTimestampSettleUs;
endfunction

task automatic loops_wait_unclamped(real sign, realtime shifted, string what, output real bound_us,
                                    output real left_us, output real clamped_us);
  real slew_ppm;
  real deadline_us;
  real ppm;
  real quiet_from;
  real last_read;
  bit quiet;
  slew_ppm = LoopsClampPpm - sign * loops_nominal_drift_ppm(LoopsFillStream);
  bound_us = LoopsOffsetSamples / (slew_ppm * 1.0e-6) * LoopsFrameNs / 1000.0;
  deadline_us = bound_us + LoopsTimestampSettleUs;
  clamped_us = 0.0;
  quiet = 1'b0;
  quiet_from = 0.0;
  last_read = timing_us_since(shifted);
  left_us = -1.0;
  while (left_us < 0.0 && timing_us_since(shifted) < deadline_us) begin
    loops_read_ratio_ppm(LoopsFillStream, ppm);
    if (timing_abs(ppm) >= LoopsClampSeenPpm) begin
      clamped_us += timing_us_since(shifted) - last_read;
      quiet = 1'b0;
    end else if (!quiet) begin
      quiet = 1'b1;
      quiet_from = timing_us_since(shifted);
    end else if (timing_us_since(shifted) - quiet_from >= LoopsClampQuietUs) begin
      left_us = quiet_from;
    end
    last_read = timing_us_since(shifted);
    wait_us(LoopsClampPollUs);
  end
  note($sformatf(
       "%s: RATIO at its clamp for %0.1f ms in all, off it from %0.1f ms after the change, bound %0.1f ms, deadline %0.1f ms",
       what,
       clamped_us / 1000.0,
       left_us / 1000.0,
       bound_us / 1000.0,
       deadline_us / 1000.0
       ));
  check(left_us >= 0.0, $sformatf(
        "%s: RATIO still at its clamp %0.1f ms after the change, %0.1f ms past the bound of %0.1f ms",
        what,
        deadline_us / 1000.0,
        LoopsTimestampSettleUs / 1000.0,
        bound_us / 1000.0
        ));
endtask

// fill 10 samples off, corrected by faster fill gains written before the enable
task automatic test_loops_fill_offset(real sign);
  realtime shifted;
  real start_error;
  real low;
  real high;
  real ratio_ppm;
  real bound_us;
  real left_us;
  real clamped_us;
  string what;
  what = sign > 0.0 ? "fill_offset" : "fill_offset_minus";
  watchdog_cycles = 64'd150_000_000;
  loops_fill_setup(LoopsFillDriftPpm);

  // KP_SHIFT -4 and KI_SHIFT -7: a fill time constant of about 20 ms, against 32 ms of timestamp
  // loop settling, and the largest trim
  global_cfg.fill_shifts = {18'd0, 6'h39, 2'd0, 6'h3C};
  global_cfg.fill_limit = 32'h7FFF_FFFF;
  loops_fill_start_offset(sign, what, shifted, start_error);
  loops_wait_unclamped(sign, shifted, what, bound_us, left_us, clamped_us);
  note($sformatf("%s: the loops settle %0.1f ms after RATIO leaves its clamp", what,
                 loops_settle_us() / 1000.0));
  if (left_us >= 0.0) begin
    while (timing_us_since(shifted) < left_us + loops_settle_us()) wait_us(1_000.0);
  end
  loops_fill_end(what, low, high, ratio_ppm);
  timing_expect_clean("at the end");
  expect_played(3000);
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf(
       "figure %s start %0.3f, RATIO off its clamp %0.1f ms after the change (bound %0.1f ms), FILL %0.3f to %0.3f samples from the target %0.1f to %0.1f ms after the change, RATIO %0.3f ppm",
       what,
       start_error,
       left_us / 1000.0,
       bound_us / 1000.0,
       low - real'(stream_cfg[LoopsFillStream].fill_target),
       high - real'(stream_cfg[LoopsFillStream].fill_target),
       timing_us_since(shifted) / 1000.0 - 10.0,
       timing_us_since(shifted) / 1000.0,
       ratio_ppm
       ));
endtask

// The fill loop at the reset gains is of first order with a time constant tau of frame_ns x
// 2^FILL_KI_SHIFT updates, 651 ms at 48 kHz with 125 us packets. Ten samples of fill error move
// theta by 40 ns an update at first (320 ppm), so the ratio stays inside its clamp and the loop is
// linear. An error e0 decays as e0 exp(-t / tau) and enters +/-2 samples after tau ln(e0 / 2),
// 1.05 s for ten samples, and comes within 2 % of its final value after ln(50) tau (2.55 s). The
// requirement is checked over 10 ms from ln(50) tau and at every read after it, and the steady
// value over 10 ms from 5 tau.
localparam real LoopsResetSteadyTaus = 5.0;
localparam real LoopsResetTrackUs = 100.0;
localparam real LoopsResetWindowUs = 10_000.0;
localparam logic [31:0] LoopsFillShiftsReset = 32'h0000_3E00;
localparam logic [31:0] LoopsFillLimitReset = 32'd655_360_000;

localparam real LoopsResetNoteUs = 100_000.0;

// FILL every 100 us up to a time after the change, with the worst distance from the target and
// the last read outside +/-2 samples, and a note at each interval against the first-order decay
task automatic loops_fill_track(string what, realtime shifted, real until_us, real start_error,
                                real tau_us, real note_us, inout real worst,
                                inout real last_out_us);
  real fill;
  real ppm;
  real distance;
  real target;
  real since_us;
  real next_note_us;
  target = real'(stream_cfg[LoopsFillStream].fill_target);
  next_note_us = note_us * $ceil(timing_us_since(shifted) / note_us);
  while (timing_us_since(shifted) < until_us) begin
    loops_read_fill(LoopsFillStream, fill);
    since_us = timing_us_since(shifted);
    distance = timing_abs(fill - target);
    if (distance > worst) worst = distance;
    if (distance > TimingFillLimit) last_out_us = since_us;
    if (since_us >= next_note_us) begin
      loops_read_ratio_ppm(LoopsFillStream, ppm);
      note($sformatf(
           "%s: %0.1f ms after the change FILL %0.3f, first-order model %0.3f, RATIO %0.3f ppm",
           what,
           since_us / 1000.0,
           fill,
           target + start_error * $exp(-since_us / tau_us),
           ppm
           ));
      next_note_us += note_us;
    end
    wait_us(LoopsResetTrackUs);
  end
endtask

// FILL reads outside +/-2 samples from a time on, each with the held sample that replaced it
function automatic void loops_note_outside(string what, realtime from_time);
  int unsigned shown;
  int next;
  real target;
  real fill;
  target = real'(stream_cfg[LoopsFillStream].fill_target);
  shown = 0;
  foreach (loops_fill_read_at[LoopsFillStream][i]) begin
    if (loops_fill_read_at[LoopsFillStream][i] < from_time) continue;
    fill = loops_fill_of(loops_fill_read_value[LoopsFillStream][i]);
    if (timing_abs(fill - target) <= TimingFillLimit) continue;
    shown++;
    if (shown > 10) break;
    next = loops_held_at(LoopsFillStream, loops_fill_read_at[LoopsFillStream][i]) + 1;
    if (next < bmcr_loops_mon_pkg::held_fills[LoopsFillStream].size())
      note($sformatf("%s: FILL %0.3f read at %0t, held until %0t, then %0.3f", what, fill,
                     loops_fill_read_at[LoopsFillStream][i],
                     bmcr_loops_mon_pkg::held_fills[LoopsFillStream][next].at,
                     loops_fill_of(bmcr_loops_mon_pkg::held_fills[LoopsFillStream][next].value)));
    else
      note($sformatf("%s: FILL %0.3f read at %0t, the last held sample", what, fill,
                     loops_fill_read_at[LoopsFillStream][i]));
  end
endfunction

// fill 10 samples off at the reset fill gains and trim limit
task automatic test_loops_fill_offset_reset(real sign);
  realtime shifted;
  realtime check_at;
  logic [31:0] data;
  string what;
  real tau_us;
  real check_us;
  real steady_us;
  real start_error;
  real target;
  real mean;
  real low;
  real high;
  real ratio_ppm;
  real check_worst;
  real steady_worst;
  real early_worst;
  real late_worst;
  real last_out_us;
  real late_out_us;
  real entry_model_us;
  what = sign > 0.0 ? "fill_offset_reset" : "fill_offset_reset_minus";
  loops_fill_setup(LoopsFillDriftPpm);
  target = real'(stream_cfg[LoopsFillStream].fill_target);
  tau_us = loops_fill_time_constant_us();
  check_us = $ln(50.0) * tau_us;
  steady_us = LoopsResetSteadyTaus * tau_us;
  watchdog_cycles = longint'((steady_us + LoopsResetWindowUs + 200_000.0) * 1000.0 /
                             NominalIncrementNs);
  loops_fill_start_offset(sign, what, shifted, start_error);

  // gains and limit at reset
  apb_read(RegFillShifts, data);
  check(data == LoopsFillShiftsReset, $sformatf("%s: FILL_SHIFTS 0x%08h, reset value 0x%08h", what,
                                                data, LoopsFillShiftsReset));
  apb_read(RegFillLimit, data);
  check(data == LoopsFillLimitReset, $sformatf("%s: FILL_LIMIT %0d, reset value %0d", what, data,
                                               LoopsFillLimitReset));
  entry_model_us = tau_us * $ln(timing_abs(start_error) / TimingFillLimit);
  note($sformatf(
       "%s: fill time constant %0.1f ms, +/-%0.0f samples expected %0.1f ms after the change, check from %0.1f ms, steady window from %0.1f ms",
       what,
       tau_us / 1000.0,
       TimingFillLimit,
       entry_model_us / 1000.0,
       check_us / 1000.0,
       steady_us / 1000.0
       ));

  // settling
  early_worst = 0.0;
  last_out_us = -1.0;
  loops_fill_track(what, shifted, check_us, start_error, tau_us, LoopsResetNoteUs, early_worst,
                   last_out_us);
  check_at = $realtime;
  loops_fill_window(LoopsFillStream, LoopsResetWindowUs, 23.0, mean, low, high, ratio_ppm);
  check_worst = timing_abs(low - target) > timing_abs(high - target) ? timing_abs(low - target) :
      timing_abs(high - target);
  note($sformatf(
       "%s: %0.1f ms after the change FILL mean %0.3f, %0.3f to %0.3f, RATIO %0.3f ppm, last read outside +/-%0.0f samples %0.1f ms after the change",
       what,
       timing_us_since(shifted) / 1000.0,
       mean,
       low,
       high,
       ratio_ppm,
       TimingFillLimit,
       last_out_us / 1000.0
       ));
  loops_note_outside(what, check_at);
  check(check_worst <= TimingFillLimit, $sformatf(
        "%s: FILL %0.3f to %0.3f over 10 ms from ln(50) time constants after the change, target %0.0f +/- %0.0f",
        what,
        low,
        high,
        target,
        TimingFillLimit
        ));

  // steady value
  late_worst = 0.0;
  late_out_us = -1.0;
  loops_fill_track(what, shifted, steady_us, start_error, tau_us, LoopsResetNoteUs, late_worst,
                   late_out_us);
  check(late_out_us < 0.0, $sformatf(
        "%s: FILL up to %0.3f samples from the target after the check time, outside +/-2 samples %0.1f ms after the change",
        what, late_worst, late_out_us / 1000.0));
  loops_fill_end(what, low, high, ratio_ppm);
  steady_worst = timing_abs(low - target) > timing_abs(high - target) ? timing_abs(low - target) :
      timing_abs(high - target);
  if (late_out_us >= 0.0 || steady_worst > TimingFillLimit) loops_note_outside(what, check_at);
  timing_expect_clean("at the end");
  expect_played(100_000);
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf(
       "figure %s start %0.3f, last read outside +/-%0.0f samples %0.1f ms after the change (model %0.1f ms), worst %0.3f samples from the target over 10 ms from %0.1f ms and %0.3f over 10 ms from %0.1f ms, RATIO %0.3f ppm",
       what,
       start_error,
       TimingFillLimit,
       last_out_us / 1000.0,
       entry_model_us / 1000.0,
       check_worst,
       check_us / 1000.0,
       steady_worst,
       steady_us / 1000.0,
       ratio_ppm
       ));
endtask

// A sample that caught a packet part way is followed by another once the rest of the packet is
// written, before the next packet's writes begin, while a sample of the whole packet holds until
// the next packet. A FILL read is a whole-packet sample when one of the held samples that it can
// match is not followed in that way.
function automatic void loops_check_whole_reads(int unsigned s, string what, realtime from_time);
  realtime starts[$];
  realtime sampled_at;
  realtime next_at;
  int unsigned reads;
  int unsigned short_reads;
  int unsigned unclassified;
  int held;
  int replaced;
  int low;
  int high;
  int middle;
  bit matched;
  bit whole;
  bit known;
  foreach (bmcr_loops_mon_pkg::commit_moves[s][i])
    if (loops_commit_starts_packet(s, i)) starts.push_back(bmcr_loops_mon_pkg::commit_moves[s][i]);
  reads = 0;
  short_reads = 0;
  unclassified = 0;
  foreach (loops_fill_read_at[s][r]) begin
    if (loops_fill_read_at[s][r] < from_time) continue;
    reads++;
    matched = 1'b0;
    whole = 1'b0;
    known = 1'b1;
    held = loops_held_at(s, loops_fill_read_at[s][r]);
    while (held >= 0 && !whole) begin
      sampled_at = bmcr_loops_mon_pkg::held_fills[s][held].at;
      if (bmcr_loops_mon_pkg::held_fills[s][held].value === loops_fill_read_value[s][r]) begin
        matched = 1'b1;
        replaced = held + 1;
        if (held + 1 >= bmcr_loops_mon_pkg::held_fills[s].size()) begin
          known = 1'b0;
        end else begin
          next_at = bmcr_loops_mon_pkg::held_fills[s][held+1].at;
          // first packet start after the sample
          low  = 0;
          high = starts.size();
          while (low < high) begin
            middle = (low + high) / 2;
            if (starts[middle] <= sampled_at) low = middle + 1;
            else high = middle;
          end
          if (low < starts.size() && starts[low] <= next_at) whole = 1'b1;
        end
      end
      if (sampled_at < loops_fill_read_at[s][r] - LoopsFillReadUs * 1000.0 * SimPerLocalNs) break;
      held--;
    end
    if (whole) continue;
    if (!matched || !known) begin
      unclassified++;
      if (unclassified <= 3)
        fail($sformatf("%s: FILL 0x%08h read at %0t cannot be matched to a held sample and its successor",
                       what, loops_fill_read_value[s][r], loops_fill_read_at[s][r]));
      continue;
    end
    short_reads++;
    if (short_reads <= 5)
      fail($sformatf(
           "%s: FILL %0.3f read at %0t is a sample that caught a packet part way, replaced at %0t by %0.3f",
           what, loops_fill_of(loops_fill_read_value[s][r]), loops_fill_read_at[s][r],
           bmcr_loops_mon_pkg::held_fills[s][replaced].at,
           loops_fill_of(bmcr_loops_mon_pkg::held_fills[s][replaced].value)));
  end
  note($sformatf("%s: %0d FILL reads from %0t, %0d of a packet caught part way, %0d not classified",
                 what, reads, from_time, short_reads, unclassified));
  check(reads >= 100 && short_reads == 0 && unclassified == 0, $sformatf(
        "%s: %0d of %0d FILL reads are not whole-packet samples (%0d not classified)", what,
        short_reads + unclassified, reads, unclassified));
endfunction

// The setup and reset fill gains of fill_offset_reset_minus with the talker 250 ppm fast, so that
// within 250 ms of the delay change its packets cross a frame boundary every 83 ms and the ratio
// passes one, about tau ln(320 / 250) (161 ms) after the change, where the fill correction of
// 320 ppm at first has decayed to the talker's offset. The fill cannot settle in that time, so
// every FILL read from the change on must be a whole-packet sample and the sampling checks of
// fill_offset must pass.
localparam real LoopsCrossDriftPpm = 250.0;
localparam real LoopsCrossRunUs = 250_000.0;
localparam real LoopsCrossNoteUs = 10_000.0;

task automatic test_loops_fill_offset_cross();
  realtime shifted;
  logic [31:0] data;
  string what;
  real tau_us;
  real start_error;
  real worst;
  real last_out_us;
  what = "fill_offset_cross";
  loops_fill_setup(LoopsCrossDriftPpm);
  tau_us = loops_fill_time_constant_us();
  watchdog_cycles = longint'((LoopsCrossRunUs + 200_000.0) * 1000.0 / NominalIncrementNs);
  loops_fill_start_offset(-1.0, what, shifted, start_error);
  apb_read(RegFillShifts, data);
  check(data == LoopsFillShiftsReset, $sformatf("%s: FILL_SHIFTS 0x%08h, reset value 0x%08h", what,
                                                data, LoopsFillShiftsReset));
  apb_read(RegFillLimit, data);
  check(data == LoopsFillLimitReset, $sformatf("%s: FILL_LIMIT %0d, reset value %0d", what, data,
                                               LoopsFillLimitReset));
  note($sformatf(
       "%s: talker %0.3f ppm against the reference talker, a frame crossing every %0.1f ms, fill time constant %0.1f ms",
       what, loops_nominal_drift_ppm(LoopsFillStream),
       LoopsFrameNs / timing_abs(loops_nominal_drift_ppm(LoopsFillStream)), tau_us / 1000.0));

  worst = 0.0;
  last_out_us = -1.0;
  loops_fill_track(what, shifted, LoopsCrossRunUs, start_error, tau_us, LoopsCrossNoteUs, worst,
                   last_out_us);
  loops_check_fill_reads(LoopsFillStream, what);
  loops_check_whole_reads(LoopsFillStream, what, shifted);
  check(model_aligned[LoopsFillStream] && model_failures[LoopsFillStream] == 0, $sformatf(
        "%s: port %0d slipped or repeated a sample (%0d mismatches)",
        what,
        LoopsFillStream,
        model_failures[LoopsFillStream]
        ));
  timing_expect_clean("at the end");
  expect_played(10_000);
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf(
       "figure %s start %0.3f, worst %0.3f samples from the target over %0.1f ms after the change",
       what, start_error, worst, LoopsCrossRunUs / 1000.0));
endtask

// measurements of one stream matched to the talker's packets by their due times, while the
// talker's history still holds them
int unsigned loops_match_cursor;
int unsigned loops_match_counted;
int unsigned loops_match_unmatched;
int unsigned loops_match_repeats;
int unsigned loops_match_missing;
int unsigned loops_match_high;
int unsigned loops_match_outside;
logic [IndexW-1:0] loops_match_first;
logic [IndexW-1:0] loops_match_last;

function automatic void loops_match_clear();
  loops_match_cursor = 0;
  loops_match_counted = 0;
  loops_match_unmatched = 0;
  loops_match_repeats = 0;
  loops_match_missing = 0;
  loops_match_high = 0;
  loops_match_outside = 0;
endfunction

function automatic void loops_match_records(int unsigned s, int unsigned frames,
                                            realtime window_start, realtime window_end);
  bmcr_loops_mon_pkg::record_t record;
  logic [IndexW-1:0] index;
  logic [IndexW-1:0] expected;
  logic [47:0] due_ns;
  logic [63:0] overshoot;
  bit matched;
  int unsigned gap;
  while (loops_match_cursor < bmcr_loops_mon_pkg::rate_records.size()) begin
    record = bmcr_loops_mon_pkg::rate_records[loops_match_cursor];
    loops_match_cursor++;
    if (record.meas.stream != StreamW'(s)) continue;
    if (record.at < window_start || record.at > window_end) continue;

    // the overshoot in [0, 2) samples
    overshoot = 64'(record.meas.overshoot);
    if (overshoot >= 64'h1_0000_0000) loops_match_high++;
    if (overshoot >= 64'h2_0000_0000) begin
      loops_match_outside++;
      if (loops_match_outside <= 3)
        fail($sformatf("meas_count_plus1000: overshoot 0x%0h at %0t, beyond two samples",
                       overshoot, record.at));
    end

    // the packet of that due time, looked for next to the one expected
    due_ns = record.meas.due[TimeW-1:FracW];
    expected = loops_match_counted == 0 ? talker_newest[s] :
        loops_match_last + IndexW'(frames);
    matched = 1'b0;
    for (int d = 0; d < HistoryDepth && !matched; d++) begin
      if (loops_match_counted == 0) index = expected - IndexW'(d);
      else index = expected + IndexW'((d % 2 == 0) ? d / 2 : -(d + 1) / 2);
      matched = history_has(s, index) && history_due[s][index%HistoryDepth][47:0] == due_ns &&
          (index - talker_cfg[s].first_index) % frames == 0;
    end
    if (!matched) begin
      loops_match_unmatched++;
      if (loops_match_unmatched <= 3)
        fail($sformatf("meas_count_plus1000: a measurement at %0t with due %0d ns matches no packet",
                       record.at, due_ns));
      continue;
    end
    if (loops_match_counted == 0) begin
      loops_match_first = index;
    end else if (index == loops_match_last) begin
      loops_match_repeats++;
      if (loops_match_repeats <= 3)
        fail($sformatf("meas_count_plus1000: index %0d measured twice", index));
    end else if (index != loops_match_last + IndexW'(frames)) begin
      gap = int'(index - loops_match_last) / frames - 1;
      loops_match_missing += gap;
      note($sformatf(
           "meas_count_plus1000: index %0d measured at %0t with overshoot 0x%0h after index %0d, %0d timestamps between without a measurement",
           index,
           record.at,
           overshoot,
           loops_match_last,
           gap
           ));
    end
    loops_match_last = index;
    loops_match_counted++;
  end
endfunction

// Every timestamp of a resampled stream at +1,000 ppm gives one measurement while the
// timestamps lie more than one group apart. The measurements are taken at the rate estimator's
// rate_meas_valid_i and rate_meas_i and matched to the talker's packets by their due times. At
// +1,000 ppm floor(x) steps over an index once in 1,000 frames, and with two-frame packets
// every other step falls on a timestamped index, once in 41.7 ms, and once in 46.3 ms at the
// 900 ppm that the test still accepts, so a window of 48 ms holds at least one such step whatever
// its phase, and some 1,150 timestamps. To keep the run short the
// talkers start together, FREQ_LIMIT at its largest value lets the servo slew 3.7 times faster,
// and RATE_SHIFTS of 4 and 9 settle the timestamp loop within about 5 ms, so the window starts
// 6 ms after lock. None of these changes what is counted. The fill loop may hold the ratio some
// tens of ppm under the talker's.
task automatic test_loops_meas_count();
  localparam int unsigned Stream = 1;
  localparam int unsigned Frames = 2;
  localparam real SettleUs = 6_000.0;
  localparam real WindowUs = 48_000.0;
  localparam real EndUs = 2_000.0;
  real took_us;
  realtime window_start;
  realtime window_end;
  int unsigned sent;
  real ratio_ppm;
  real hits;
  watchdog_cycles = 64'd30_000_000;
  timing_defaults();
  global_cfg.freq_limit = 32'h00F0_0000;
  global_cfg.rate_shifts = {19'd0, 5'd9, 3'd0, 5'd4};
  timing_reference(0, 4, 0, 192, 48, 250_000);
  stream_cfg[Stream] = stream_on(2, Rate48k, 3072, 256, 48, Frames, 250_000);
  talker_cfg[Stream] = talker_default(PayloadRandom, Frames, 32'(rng.next()));
  talker_cfg[Stream].drift_ppm = 1000.0;
  port_mode[Stream] = PortModel;
  timing_silent_rest();
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, "meas_count_plus1000", took_us);
  bmcr_loops_mon_pkg::clear();
  loops_match_clear();
  wait_us(SettleUs);
  window_start = $realtime;
  window_end = window_start + WindowUs * 1000.0 * SimPerLocalNs;
  while ($realtime < window_end) begin
    wait_us(2_000.0);
    loops_match_records(Stream, Frames, window_start, window_end);
  end
  loops_read_ratio_ppm(Stream, ratio_ppm);
  wait_us(EndUs);
  loops_match_records(Stream, Frames, window_start, window_end);

  sent = loops_match_counted > 0 ? int'(loops_match_last - loops_match_first) / Frames + 1 : 0;
  hits = WindowUs * 1.0e-6 * 48_000.0 * ratio_ppm * 1.0e-6 / real'(Frames);
  note($sformatf(
       "meas_count_plus1000: %0d timestamps sent from index %0d to %0d, %0d measurements, %0d unmatched, %0d repeated, %0d missing, %0d with an overshoot of one sample or more, RATIO %0.3f ppm, %0.1f steps over a timestamped index expected",
       sent,
       loops_match_first,
       loops_match_last,
       loops_match_counted,
       loops_match_unmatched,
       loops_match_repeats,
       loops_match_missing,
       loops_match_high,
       ratio_ppm,
       hits
       ));
  check(loops_match_counted >= 1000, $sformatf(
        "meas_count_plus1000: only %0d measurements in the window", loops_match_counted));
  check(loops_match_counted == sent && loops_match_unmatched == 0 && loops_match_repeats == 0,
        $sformatf(
        "meas_count_plus1000: %0d measurements for %0d timestamps (%0d unmatched, %0d repeated)",
        loops_match_counted,
        sent,
        loops_match_unmatched,
        loops_match_repeats
        ));
  check(loops_match_outside == 0, $sformatf(
        "meas_count_plus1000: %0d overshoots of two samples or more", loops_match_outside));
  check(ratio_ppm >= 900.0, $sformatf(
        "meas_count_plus1000: RATIO %0.3f ppm, the window does not run near 1,000 ppm", ratio_ppm));
  check(loops_match_high >= 1, $sformatf(
        "meas_count_plus1000: %0d measurements with an overshoot of one sample or more, expected the steps over timestamped indices",
        loops_match_high));
  check(model_aligned[Stream] && model_failures[Stream] == 0, $sformatf(
        "meas_count_plus1000: port %0d slipped (%0d mismatches)", Stream, model_failures[Stream]));
  timing_expect_clean("at the end");
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf("figure meas_count_plus1000 %0d measurements for %0d timestamps",
                 loops_match_counted, sent));
endtask

// phase errors of the first reference measurements, departure - due - CODEC_LATENCY in ns
function automatic void loops_note_errors(string what, int unsigned count);
  string line;
  longint error;
  line = "";
  foreach (bmcr_loops_mon_pkg::ref_records[i]) begin
    if (i >= count) break;
    error = longint'(bmcr_loops_mon_pkg::ref_records[i].meas.departure -
                     bmcr_loops_mon_pkg::ref_records[i].meas.due) -
        (longint'($signed(global_cfg.codec_latency_ns)) <<< FracW);
    line = {line, $sformatf(" %0.0f", real'(error) / 65536.0)};
  end
  note($sformatf("%s: reference phase errors (ns):%s", what, line));
endfunction

// lock within 20 ms with 1 ms packets at the reset acquisition gains
task automatic test_loops_lock_1ms(real ppm);
  real took_us;
  real worst;
  real offset_ppm;
  int unsigned before_lock;
  string what;
  what = $sformatf("lock_time_1ms at %0.0f ppm", ppm);
  watchdog_cycles = 64'd26_000_000;
  timing_defaults();
  stream_cfg[0] = stream_on(8, Rate48k, 0, 256, 48, 48, 1_500_000);
  talker_cfg[0] = talker_default(PayloadCode, 48, 32'(rng.next()));
  port_mode[0] = PortIntegrity;
  timing_silent_rest();
  synth_set_ppm(ppm);
  bmcr_loops_mon_pkg::clear();
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, what, took_us);
  before_lock = bmcr_loops_mon_pkg::ref_records.size();
  note($sformatf("%s: %0d reference measurements up to the lock or the end of the wait", what,
                 before_lock));
  loops_note_errors(what, 40);
  if (took_us >= 0.0) begin
    wait_us(3_000.0);
    offset_ppm = timing_synth_offset_ppm(8);
    note($sformatf("%s: synthesizer offset after lock %0.3f ppm", what, offset_ppm));
    check(timing_abs(offset_ppm) <= 10.0, $sformatf(
          "%s: synthesizer still %0.3f ppm off 3 ms after lock", what, offset_ppm));
    timing_window_open(0);
    fork
      timing_hold_lock(what);
    join_none
    wait_us(10_000.0);
    timing_hold_run = 1'b0;
    worst = timing_window_close(0, $sformatf("%s, after lock", what));
    check(timing_lock_fall.size() == 0, $sformatf("%s: lock dropped after it was declared", what));
    timing_expect_clean("after lock");
    expect_played(400);
  end
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf("figure %s lock %0.1f us", what, took_us));
endtask

// change of reference between talkers 200 ppm apart
localparam real LoopsSwitchDriftPpm = 100.0;
localparam real LoopsSwitchLeadUs = 580.0;
localparam real LoopsSwitchFirstErrorNs = 15.0;
localparam real LoopsSwitchPlayUs = 10_000.0;
localparam real LoopsSwitchHoldUs = 10_000.0;
localparam int unsigned LoopsRunMax = 255;

// E of a reference record in 2^-16 ns, saturated to 32 bits
function automatic longint loops_record_error(bmcr_meas_t meas);
  longint error;
  error = longint'(meas.departure - meas.due) -
      (longint'($signed(global_cfg.codec_latency_ns)) <<< FracW);
  if (error > 64'sh7fff_ffff) return 64'sh7fff_ffff;
  if (error < -64'sh8000_0000) return -64'sh8000_0000;
  return error;
endfunction

function automatic longint loops_magnitude(longint value);
  return value < 0 ? -value : value;
endfunction

// Error that a bypass alignment of stream s would give now: the newest word-clock edge minus the
// due time and CODEC_LATENCY of the index whose due time lies within half a period of it, in ns.
function automatic real loops_grid_phase_ns(int unsigned s, output real period_ns);
  logic [LocalTimeW-1:0] edge_time;
  logic [IndexW-1:0] index;
  real phase;
  edge_time = wclk_rise_times[$];
  period_ns = local_diff_ns(edge_time, wclk_rise_times[wclk_rise_times.size()-2]);
  index = talker_newest[s];
  phase = local_diff_ns(edge_time, ns_to_local(longint'(history_due[s][index%HistoryDepth]))) -
      real'($signed(global_cfg.codec_latency_ns));
  while (phase < -period_ns / 2.0 && history_has(s, index - IndexW'(1))) begin
    index--;
    phase = local_diff_ns(edge_time, ns_to_local(longint'(history_due[s][index%HistoryDepth]))) -
        real'($signed(global_cfg.codec_latency_ns));
  end
  return phase;
endfunction

function automatic real loops_wrap(real value, real period);
  return value - period * $floor(value / period + 0.5);
endfunction

// The servo's runs replayed from the ticks and records at its ports by the rules of the
// Beatrice-MCR unit specification, section Media clock servo, with both runs ended and the
// measurement held from before it dropped at the change of reference, and the servo unlocked
// after it. Returns the time of the tick at which the good
// run reaches LOCK_COUNT at a good error, or zero when none does.
function automatic realtime loops_expected_lock(realtime changed, output int unsigned ticks_after,
                                                output int unsigned records_after,
                                                output int unsigned realigns_after);
  longint error;
  longint half;
  int unsigned good;
  int unsigned bad;
  int unsigned idle;
  int unsigned cursor;
  bit fresh;
  bit after;
  bit good_error;
  bit bad_error;
  bmcr_loops_mon_pkg::record_t record;
  half = longint'(32'd1_365_333_333 >> 1);
  good = 0;
  bad = 0;
  idle = 0;
  cursor = 0;
  fresh = 1'b0;
  after = 1'b0;
  ticks_after = 0;
  records_after = 0;
  realigns_after = 0;
  foreach (bmcr_loops_mon_pkg::servo_ticks[i]) begin
    realtime tick_at;
    tick_at = bmcr_loops_mon_pkg::servo_ticks[i];

    // measurements up to the tick, a measurement in the tick's own cycle included
    while (cursor < bmcr_loops_mon_pkg::ref_records.size() &&
           bmcr_loops_mon_pkg::ref_records[cursor].at <= tick_at) begin
      record = bmcr_loops_mon_pkg::ref_records[cursor];
      cursor++;
      if (!after && record.at > changed) begin
        after = 1'b1;
        fresh = 1'b0;
        good = 0;
        bad = 0;
      end
      error = loops_record_error(record.meas);
      if (after) records_after++;
      if (after && loops_magnitude(error) > half) begin
        realigns_after++;
        good = 0;
        bad = 0;
      end else begin
        fresh = 1'b1;
        good_error = loops_magnitude(error) <= longint'(global_cfg.lock_threshold);
        bad_error = !good_error && loops_magnitude(error) > longint'(global_cfg.unlock_threshold);
      end
    end
    if (!after && changed < tick_at) begin
      after = 1'b1;
      fresh = 1'b0;
      good = 0;
      bad = 0;
    end
    if (after) ticks_after++;

    // the tick
    if (fresh) begin
      fresh = 1'b0;
      idle  = 0;
      if (good_error) begin
        if (good < LoopsRunMax) good++;
        bad = 0;
      end else if (bad_error) begin
        if (bad < LoopsRunMax) bad++;
        good = 0;
      end else begin
        good = 0;
        bad  = 0;
      end
      if (after && good_error && good >= global_cfg.lock_count) return tick_at;
    end else begin
      if (good > 0 && good < LoopsRunMax) good++;
      if (bad > 0 && bad < LoopsRunMax) bad++;
      if (idle < 65535) idle++;
      if (idle == global_cfg.holdover_ticks) begin
        good = 0;
        bad  = 0;
      end
    end
  end
  return 0;
endfunction

// Stream 0 is the reference with its talker at -100 ppm and stream 1 is resampled with its
// talker at +100 ppm. The talker of stream 1 is started at a moment chosen so that its first
// measurement as the new reference falls within LOCK_THRESHOLD, which is where a lock run kept
// through the change would lock at once and then track the 200 ppm step at the slow gains.
task automatic test_loops_ref_switch_200ppm();
  localparam string What = "ref_switch_200ppm";
  real took_us;
  real relock_us;
  real worst_after;
  real period_ns;
  real frame_ns;
  real slope;
  real first_error;
  real commit_phase;
  real phase;
  real phase_before;
  real delay_ns;
  real lead_ns;
  realtime started;
  realtime switched;
  realtime changed;
  realtime expected;
  realtime seen;
  realtime deadline;
  int unsigned ticks_after;
  int unsigned records_after;
  int unsigned realigns_after;
  int unsigned falls;
  logic [LocalTimeW-1:0] edge_time;
  logic [LocalTimeW-1:0] now;
  bmcr_loops_mon_pkg::record_t first_record;
  bit first_found;
  bit committed;
  watchdog_cycles = 64'd80_000_000;
  timing_defaults();
  timing_reference(0, 8, 0, 96, 24, 850_000);
  talker_cfg[0].payload = PayloadRandom;
  talker_cfg[0].drift_ppm = -LoopsSwitchDriftPpm;
  port_mode[0] = PortUnchecked;
  timing_resampled(1, 8, 1024, PayloadRandom, LoopsSwitchDriftPpm);
  stream_cfg[1].depth = 112;
  stream_cfg[1].fill_target = 40;
  talker_cfg[1].enable = 1'b0;
  timing_silent_rest();
  bmcr_loops_mon_pkg::clear();
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, What, took_us);

  // the alignment error of stream 1 moves by the period minus its frame in every period
  frame_ns = 1.0e9 / (48_000.0 * (1.0 + LoopsSwitchDriftPpm * 1.0e-6));
  wait_us(1_000.0);
  edge_time = wclk_rise_times[$];
  period_ns = local_diff_ns(edge_time, wclk_rise_times[wclk_rise_times.size()-2]);
  slope = (period_ns - frame_ns) / period_ns;
  first_error = slope > 0.0 ? -LoopsSwitchFirstErrorNs : LoopsSwitchFirstErrorNs;
  lead_ns = LoopsSwitchLeadUs * 1000.0;
  commit_phase = first_error - slope * lead_ns;

  // Start the talker so that its phase reaches commit_phase LoopsSwitchPlayUs after its start.
  // Its due time of frame k is its start plus k frames, the transit and LATENCY.
  now = local_at_now();
  phase = local_diff_ns(edge_time, now) - talker_cfg[1].transit_ns -
      real'(stream_cfg[1].latency_ns) - real'($signed(global_cfg.codec_latency_ns));
  phase = phase - frame_ns * $floor(phase / frame_ns + 0.5);
  phase = phase + slope * (local_diff_ns(now, edge_time) + LoopsSwitchPlayUs * 1000.0);
  delay_ns = loops_wrap(phase - commit_phase, period_ns);
  if (delay_ns < 0.0) delay_ns += period_ns;
  talker_cfg[1].enable = 1'b1;
  started = $realtime + delay_ns * SimPerLocalNs;
  fork
    talker_run(1, started);
  join_none
  wait_us(LoopsSwitchPlayUs - 1_000.0);
  check(model_aligned[1] && model_failures[1] == 0, $sformatf(
        "%s: stream 1 is not resampled before the change", What));

  // commit the change as the phase passes commit_phase, within one turn of the phase
  committed = 1'b0;
  phase_before = loops_grid_phase_ns(1, period_ns);
  phase_before = loops_wrap(phase_before - commit_phase, period_ns);
  deadline = $realtime + (period_ns / timing_abs(slope) + 4_000.0) * SimPerLocalNs;
  while (!committed && $realtime < deadline) begin
    wait_us(TimingPollUs);
    phase = loops_grid_phase_ns(1, period_ns);
    phase = loops_wrap(phase - commit_phase, period_ns);
    if ((slope > 0.0 && phase_before < 0.0 && phase >= 0.0 && phase < 100.0) ||
        (slope < 0.0 && phase_before > 0.0 && phase <= 0.0 && phase > -100.0))
      committed = 1'b1;
    phase_before = phase;
  end
  check(committed, $sformatf("%s: the phase of stream 1 never passed %0.1f ns", What, commit_phase
        ));
  note($sformatf(
       "%s: commit %0.1f ms after the talker started, alignment phase %0.1f ns, moving %0.3f ns per us",
       What,
       timing_us_since(
           started
       ) / 1000.0,
       phase + commit_phase,
       slope * 1000.0
       ));

  // the change
  falls = timing_lock_fall.size();
  port_mode[0] = PortUnchecked;
  port_mode[1] = PortUnchecked;
  timing_hist_start(1);
  apb_write(RegCtrl, {26'd0, 2'd1, 4'd1});
  apb_write(RegCommit, 32'h10);
  switched = $realtime;
  deadline = switched + 2_000.0 * 1000.0 * SimPerLocalNs;
  while (timing_lock_fall.size() == falls && $realtime < deadline) wait_us(TimingPollUs);
  check(timing_lock_fall.size() > falls, $sformatf("%s: lock kept through the change", What));
  timing_wait_lock(switched, TimingLockLimitUs, $sformatf("%s relock", What), relock_us);
  check(timing_ref_active == 2'd1, $sformatf("%s: STATUS.REF_ACTIVE %0d", What, timing_ref_active
        ));

  // lock only where a good run that started after the change reaches LOCK_COUNT
  changed = 0;
  foreach (bmcr_loops_mon_pkg::servo_ref_changes[i])
    if (changed == 0 && bmcr_loops_mon_pkg::servo_ref_changes[i] > switched)
      changed = bmcr_loops_mon_pkg::servo_ref_changes[i];
  check(changed > 0, $sformatf("%s: no ref_change_i at the servo after the commit", What));
  first_found = 1'b0;
  foreach (bmcr_loops_mon_pkg::ref_records[i]) begin
    if (!first_found && bmcr_loops_mon_pkg::ref_records[i].at > changed &&
        bmcr_loops_mon_pkg::ref_records[i].meas.stream == StreamW'(1)) begin
      first_record = bmcr_loops_mon_pkg::ref_records[i];
      first_found  = 1'b1;
    end
  end
  check(first_found, $sformatf("%s: no measurement of stream 1 after the change", What));
  if (first_found) begin
    note($sformatf(
         "%s: first measurement of the new reference %0.1f us after the commit, E %0.1f ns",
         What,
         timing_us_between(
             switched, first_record.at
         ),
         real'(loops_record_error(
             first_record.meas
         )) / 65536.0
         ));
    check(loops_magnitude(loops_record_error(first_record.meas)) <=
          longint'(global_cfg.lock_threshold), $sformatf(
          "%s: the first measurement of the new reference is outside LOCK_THRESHOLD, so the stimulus missed its case",
          What));
  end
  expected = loops_expected_lock(changed, ticks_after, records_after, realigns_after);
  seen = 0;
  foreach (bmcr_loops_mon_pkg::servo_lock_rises[i])
    if (seen == 0 && bmcr_loops_mon_pkg::servo_lock_rises[i] > changed)
      seen = bmcr_loops_mon_pkg::servo_lock_rises[i];
  note($sformatf(
       "%s: locked_o rises %0.1f us after ref_change_i, the good run reaches LOCK_COUNT %0.1f us after it, at tick %0d with %0d measurements and %0d realignments",
       What,
       timing_us_between(
           changed, seen
       ),
       timing_us_between(
           changed, expected
       ),
       ticks_after,
       records_after,
       realigns_after
       ));
  check(expected > 0, $sformatf("%s: no good run of LOCK_COUNT ticks after the change", What));
  check(seen > 0, $sformatf("%s: locked_o did not rise after the change", What));
  if (expected > 0 && seen > 0) begin
    check(seen >= expected, $sformatf(
        "%s: locked_o rose %0.1f us before the good run that started after the change reached LOCK_COUNT",
        What,
        timing_us_between(
            seen, expected
        )));
    check(seen < expected + 20.0 * CorePeriodNs, $sformatf(
          "%s: locked_o rose %0.1f us after the tick at which the good run reached LOCK_COUNT",
          What,
          timing_us_between(
              expected, seen
          )));
  end
  check(ticks_after >= global_cfg.lock_count, $sformatf(
        "%s: lock %0d ticks after the change, LOCK_COUNT is %0d", What, ticks_after,
        global_cfg.lock_count));

  // every reference sample after lock leaves within 100 ns
  timing_hist_open(1);
  fork
    timing_hold_lock(What);
  join_none
  wait_us(LoopsSwitchHoldUs);
  timing_hold_run = 1'b0;
  check(timing_hist_aligned[1], $sformatf("%s: stream 1 does not play as the reference", What));
  worst_after = timing_hist_close(1, $sformatf("%s, after relock", What));
  check(timing_hist_failures[1] == 0, $sformatf(
        "%s: the new reference skipped or repeated a sample", What));
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf(
       "figure %s relock %0.1f us, lock %0d ticks after the change, departure %0.1f ns after lock",
       What,
       relock_us,
       ticks_after,
       worst_after
       ));
endtask

// A glitch on the word clock a few bit clocks after an edge gives the time base a period of a
// few bit clocks while the measurements of that edge wait in the rate estimator. Had the product
// job taken that period, an overshoot o would be converted to almost nothing instead of o frames,
// so E would carry o x 20.8 us. At the test's RATE_KP_SHIFT of 4 that is 850 ppm of P for an
// overshoot of only 0.01 samples, and RATE_KI_SHIFT 9 leaves 5 ppm of it in R. Without the fault
// an update moves the ratio by the P term of the timestamp noise, 1.3 ns x 2^16 / 2^4 or about
// 1.2 ppm, and the ratios follow the servo's tracking noise. The glitch's own period and the one
// after it are outside the scheduler's window, so they give no measurement. RATIO may therefore
// move during the glitches by no more than its spread before them plus 5 ppm. The fill loop is
// shifted out, because with an update every frame its trim moves the ratio by about 190 ppm per
// sample of fill error and would hide the timestamp loop.
localparam real LoopsGlitchBoundPpm = 5.0;
localparam int unsigned LoopsGlitches = 24;

// Product jobs from a time on that carry no operands of a measurement which arrived before them,
// with the period that the measurement carries. Jobs are served by slot, so any pending arrival
// may match.
function automatic int unsigned loops_unmatched_products(realtime from, output int unsigned jobs);
  bmcr_loops_mon_pkg::product_t pending[$];
  int unsigned unmatched;
  int unsigned cursor;
  int found;
  unmatched = 0;
  cursor = 0;
  jobs = 0;
  foreach (bmcr_loops_mon_pkg::issued_products[i]) begin
    if (bmcr_loops_mon_pkg::issued_products[i].at < from) continue;
    while (cursor < bmcr_loops_mon_pkg::expected_products.size() &&
           bmcr_loops_mon_pkg::expected_products[cursor].at <=
           bmcr_loops_mon_pkg::issued_products[i].at) begin
      if (bmcr_loops_mon_pkg::expected_products[cursor].at >= from - 20_000.0 * SimPerLocalNs)
        pending.push_back(bmcr_loops_mon_pkg::expected_products[cursor]);
      cursor++;
    end
    jobs++;
    found = -1;
    foreach (pending[j])
      if (found < 0 && pending[j].request == bmcr_loops_mon_pkg::issued_products[i].request)
        found = j;
    if (found >= 0) begin
      pending.delete(found);
    end else begin
      unmatched++;
      if (unmatched <= 3)
        fail($sformatf(
             "glitch_period: product job a=%0d b=%0d at %0t matches the period of no waiting measurement",
             bmcr_loops_mon_pkg::issued_products[i].request.a,
             bmcr_loops_mon_pkg::issued_products[i].request.b,
             bmcr_loops_mon_pkg::issued_products[i].at
             ));
    end
  end
  return unmatched;
endfunction

bit loops_ratio_run;
real loops_ratio_low[NumStreams];
real loops_ratio_high[NumStreams];
real loops_ratio_sum[NumStreams];
int unsigned loops_ratio_reads[NumStreams];

function automatic void loops_ratio_clear();
  for (int unsigned s = 0; s < NumStreams; s++) begin
    loops_ratio_low[s] = 1.0e9;
    loops_ratio_high[s] = -1.0e9;
    loops_ratio_sum[s] = 0.0;
    loops_ratio_reads[s] = 0;
  end
endfunction

task automatic loops_ratio_watch(int unsigned first, int unsigned last);
  real ppm;
  loops_ratio_run = 1'b1;
  while (loops_ratio_run) begin
    for (int unsigned s = first; s <= last; s++) begin
      loops_read_ratio_ppm(s, ppm);
      if (ppm < loops_ratio_low[s]) loops_ratio_low[s] = ppm;
      if (ppm > loops_ratio_high[s]) loops_ratio_high[s] = ppm;
      loops_ratio_sum[s] += ppm;
      loops_ratio_reads[s]++;
    end
    wait_us(2.0);
  end
endtask

// a second rising edge of the word clock at the given bit clock after the next regular one
task automatic loops_wclk_glitch(int unsigned bits, output realtime regular, output realtime glitch);
  @(posedge wclk);
  regular = $realtime;
  @(negedge bclk);
  force wclk = 1'b0;
  repeat (bits - 1) @(negedge bclk);
  force wclk = 1'b1;
  glitch = $realtime;
  wclk_rise_times.push_back(local_at_now());
  repeat (2) @(negedge bclk);
  release wclk;
endtask

// U of each measurement of stream s from a time on, departure minus the overshoot at the frame
// period of its arrival, minus due and CODEC_LATENCY, in ns. Returns the largest distance from the
// first one, and lists the records around the largest step between two of them.
function automatic real loops_offset_spread(int unsigned s, realtime from, string what);
  longint units[$];
  int index[$];
  longint overshoot_units;
  real worst;
  real distance;
  real step;
  real worst_step;
  int step_at;
  bmcr_loops_mon_pkg::product_t expected;
  foreach (bmcr_loops_mon_pkg::rate_records[i]) begin
    if (bmcr_loops_mon_pkg::rate_records[i].at < from ||
        bmcr_loops_mon_pkg::rate_records[i].meas.stream != StreamW'(s))
      continue;
    expected = bmcr_loops_mon_pkg::expected_products[i];
    overshoot_units =
        (longint'(expected.request.a) & 64'hff_ffff) * longint'(expected.request.b) >>> 13;
    units.push_back(longint'(bmcr_loops_mon_pkg::rate_records[i].meas.departure -
                             bmcr_loops_mon_pkg::rate_records[i].meas.due) - overshoot_units -
                    (longint'($signed(global_cfg.codec_latency_ns)) <<< FracW));
    index.push_back(i);
  end
  worst = 0.0;
  worst_step = 0.0;
  step_at = -1;
  foreach (units[k]) begin
    distance = real'(units[k] - units[0]) / 65536.0;
    if (distance < 0.0) distance = -distance;
    if (distance > worst) worst = distance;
    if (k == 0) continue;
    step = real'(units[k] - units[k-1]) / 65536.0;
    if (step < 0.0) step = -step;
    if (step > worst_step) begin
      worst_step = step;
      step_at = k;
    end
  end
  note($sformatf("%s: stream %0d U moves by up to %0.1f ns from its first value over the glitches",
                 what, s, worst));
  if (worst <= 100.0) return worst;

  // the records of the stream around the largest step
  for (int k = step_at - 4; k <= step_at + 3; k++) begin
    if (k < 0 || k >= units.size()) continue;
    note($sformatf(
         "%s: stream %0d measurement at %0t, due %0d ns, departure - due %0.1f ns, overshoot 0x%09h, U - first %0.1f ns",
         what,
         s,
         bmcr_loops_mon_pkg::rate_records[index[k]].at,
         bmcr_loops_mon_pkg::rate_records[index[k]].meas.due[TimeW-1:FracW],
         real'(longint'(bmcr_loops_mon_pkg::rate_records[index[k]].meas.departure -
                        bmcr_loops_mon_pkg::rate_records[index[k]].meas.due)) / 65536.0,
         bmcr_loops_mon_pkg::rate_records[index[k]].meas.overshoot,
         real'(units[k] - units[0]) / 65536.0
         ));
  end
  return worst;
endfunction

// Three resampled streams of 16 channels with one-frame packets, so that every edge reports three
// measurements while the resampler's jobs keep the multiplier busy and the product jobs wait.
task automatic test_loops_glitch_period();
  localparam string What = "glitch_period";
  real took_us;
  real mean[NumStreams];
  real spread[NumStreams];
  real moved;
  realtime regular;
  realtime glitch;
  int unsigned waiting;
  int unsigned jobs;
  int unsigned unmatched;
  realtime glitches_from;
  bit hit;
  watchdog_cycles = 64'd30_000_000;
  timing_defaults();
  global_cfg.rate_shifts = {19'd0, 5'd9, 3'd0, 5'd4};
  global_cfg.fill_shifts = {18'd0, 6'd31, 2'd0, 6'd31};
  timing_reference(0, 2, 0, 192, 48, 250_000);
  port_mode[0] = PortUnchecked;
  for (int unsigned s = 1; s < NumStreams; s++) begin
    stream_cfg[s] = stream_on(16, Rate48k, 2048 * s - 1536, 128, 48, 1, 250_000);
    talker_cfg[s] = talker_default(PayloadRandom, 1, 32'(rng.next()));
    talker_cfg[s].drift_ppm = -150.0 - 50.0 * real'(s);
    port_mode[s] = PortUnchecked;
  end
  bmcr_loops_mon_pkg::clear();
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, What, took_us);
  wait_us(12_000.0);

  // spread of the settled ratios
  loops_ratio_clear();
  fork
    loops_ratio_watch(1, NumStreams - 1);
  join_none
  wait_us(3_000.0);
  loops_ratio_run = 1'b0;
  wait_us(10.0);
  for (int unsigned s = 1; s < NumStreams; s++) begin
    mean[s] = loops_ratio_sum[s] / real'(loops_ratio_reads[s]);
    spread[s] = loops_ratio_high[s] - mean[s];
    if (mean[s] - loops_ratio_low[s] > spread[s]) spread[s] = mean[s] - loops_ratio_low[s];
    note($sformatf("%s: stream %0d RATIO %0.3f ppm, %0.3f to %0.3f over %0d reads", What, s,
                   mean[s], loops_ratio_low[s], loops_ratio_high[s], loops_ratio_reads[s]));
  end

  // glitches from 3 to 26 bit clocks after an edge, each followed by a quiet half millisecond
  glitches_from = $realtime;
  loops_ratio_clear();
  fork
    loops_ratio_watch(1, NumStreams - 1);
  join_none
  waiting = 0;
  for (int unsigned g = 0; g < LoopsGlitches; g++) begin
    loops_wclk_glitch(3 + g, regular, glitch);
    note($sformatf("%s: glitch %0d bit clocks after the edge at %0t", What, 3 + g, regular));

    // glitches that found a measurement of their edge already at the estimator
    hit = 1'b0;
    foreach (bmcr_loops_mon_pkg::rate_records[i])
      if (bmcr_loops_mon_pkg::rate_records[i].at > regular &&
          bmcr_loops_mon_pkg::rate_records[i].at < glitch)
        hit = 1'b1;
    if (hit) waiting++;
    wait_us(500.0);
  end
  wait_us(2_000.0);
  loops_ratio_run = 1'b0;
  wait_us(10.0);
  note($sformatf("%s: %0d glitches, %0d of them after a measurement of their edge", What,
                 LoopsGlitches, waiting));
  check(waiting >= LoopsGlitches / 2, $sformatf(
        "%s: only %0d glitches came after a measurement of their edge", What, waiting));
  unmatched = loops_unmatched_products(glitches_from, jobs);
  note($sformatf("%s: %0d product jobs over the glitches, %0d without their measurement's period",
                 What, jobs, unmatched));
  check(jobs >= 1000, $sformatf("%s: only %0d product jobs over the glitches", What, jobs));
  check(unmatched == 0, $sformatf(
        "%s: %0d product jobs without the period of their measurement", What,
        unmatched));
  for (int unsigned s = 1; s < NumStreams; s++) begin
    if (loops_offset_spread(s, glitches_from, What) > 100.0)
      fail($sformatf("%s: stream %0d has a measurement whose U lies more than 100 ns off", What, s));
    moved = loops_ratio_high[s] - mean[s];
    if (mean[s] - loops_ratio_low[s] > moved) moved = mean[s] - loops_ratio_low[s];
    note($sformatf(
         "%s: stream %0d RATIO %0.3f to %0.3f ppm over the glitches, %0.3f ppm from its mean before, bound %0.3f ppm",
         What,
         s,
         loops_ratio_low[s],
         loops_ratio_high[s],
         moved,
         spread[s] + LoopsGlitchBoundPpm
         ));
    check(moved <= spread[s] + LoopsGlitchBoundPpm, $sformatf(
          "%s: stream %0d RATIO moved %0.3f ppm over the glitches, bound %0.3f ppm",
          What,
          s,
          moved,
          spread[s] + LoopsGlitchBoundPpm
          ));
    note($sformatf("figure %s stream %0d RATIO moved %0.3f ppm, bound %0.3f ppm", What, s, moved,
                   spread[s] + LoopsGlitchBoundPpm));
  end
  timing_watch_run = 1'b0;
  stop_talkers();
endtask

// A record keeps the role that its stream had when it was made, and one made before a change of
// REF_SELECT and finished after it is dropped (the Beatrice-MCR unit specification, section
// Scheduler, Measurement records). With one-frame packets both streams hold a record at every
// moment, so the write always finds one of each.
task automatic test_loops_ref_switch_records();
  localparam string What = "ref_switch_records";
  localparam real WindowUs = 5_000.0;
  real took_us;
  realtime written;
  int unsigned ref_before;
  int unsigned rate_before;
  int unsigned ref_old_after;
  int unsigned rate_new_after;
  int unsigned ref_new_after;
  int unsigned rate_old_after;
  int unsigned ref_overshoot;
  realtime first_ref;
  realtime first_rate;
  bmcr_loops_mon_pkg::record_t record;
  watchdog_cycles = 64'd20_000_000;
  timing_defaults();
  stream_cfg[0] = stream_on(2, Rate48k, 0, 192, 48, 1, 250_000);
  talker_cfg[0] = talker_default(PayloadRandom, 1, 32'(rng.next()));
  talker_cfg[0].drift_ppm = -30.0;
  port_mode[0] = PortUnchecked;
  stream_cfg[1] = stream_on(2, Rate48k, 1024, 192, 48, 1, 250_000);
  talker_cfg[1] = talker_default(PayloadRandom, 1, 32'(rng.next()));
  talker_cfg[1].drift_ppm = 30.0;
  port_mode[1] = PortUnchecked;
  timing_silent_rest();
  bmcr_loops_mon_pkg::clear();
  bringup(0);
  timing_clear_irq_status();
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, What, took_us);
  wait_us(2_000.0 + rng.uniform() * 100.0);

  // the write that commits REF_SELECT
  apb_write(RegCtrl, {26'd0, 2'd1, 4'd1});
  apb_write(RegCommit, 32'h10);
  written = $realtime;
  wait_us(WindowUs);

  ref_before = 0;
  rate_before = 0;
  ref_old_after = 0;
  rate_new_after = 0;
  ref_new_after = 0;
  rate_old_after = 0;
  ref_overshoot = 0;
  first_ref = 0;
  first_rate = 0;
  foreach (bmcr_loops_mon_pkg::ref_records[i]) begin
    record = bmcr_loops_mon_pkg::ref_records[i];
    if (record.at <= written) begin
      if (record.at > written - 200.0 * 1000.0 * SimPerLocalNs && record.meas.stream == 2'd0)
        ref_before++;
    end else if (record.meas.stream == 2'd0) begin
      ref_old_after++;
    end else if (record.meas.stream == 2'd1) begin
      ref_new_after++;
      if (first_ref == 0) first_ref = record.at;
      if (record.meas.overshoot != '0) ref_overshoot++;
    end
  end
  foreach (bmcr_loops_mon_pkg::rate_records[i]) begin
    record = bmcr_loops_mon_pkg::rate_records[i];
    if (record.at <= written) begin
      if (record.at > written - 200.0 * 1000.0 * SimPerLocalNs && record.meas.stream == 2'd1)
        rate_before++;
    end else if (record.meas.stream == 2'd1) begin
      rate_new_after++;
    end else if (record.meas.stream == 2'd0) begin
      rate_old_after++;
      if (first_rate == 0) first_rate = record.at;
    end
  end
  note($sformatf(
       "%s: in the 200 us before the write %0d reference measurements of stream 0 and %0d rate measurements of stream 1",
       What, ref_before, rate_before));
  note($sformatf(
       "%s: after it %0d reference measurements of stream 0, %0d rate measurements of stream 1, %0d reference measurements of stream 1 from %0.1f us and %0d rate measurements of stream 0 from %0.1f us",
       What,
       ref_old_after,
       rate_new_after,
       ref_new_after,
       first_ref > 0 ? timing_us_between(written, first_ref) : -1.0,
       rate_old_after,
       first_rate > 0 ? timing_us_between(written, first_rate) : -1.0
       ));
  check(ref_before >= 5 && rate_before >= 5, $sformatf(
        "%s: measurements of both streams were not flowing before the write", What));
  check(ref_old_after == 0, $sformatf(
        "%s: %0d measurements of the old reference reached the servo after the write", What,
        ref_old_after));
  check(rate_new_after == 0, $sformatf(
        "%s: %0d measurements of the new reference reached the rate estimator after the write",
        What, rate_new_after));
  check(ref_new_after >= 100 && rate_old_after >= 100, $sformatf(
        "%s: the streams' measurements did not resume in their new roles", What));
  check(ref_overshoot == 0, $sformatf(
        "%s: %0d reference measurements of stream 1 carry an overshoot, so they were made while it was resampled",
        What, ref_overshoot));
  timing_watch_run = 1'b0;
  stop_talkers();
endtask

// Word-clock edges at 0, 256 and 512 bit clocks, after a wrap (the edge at 0 missing, so the
// count wraps there) and after an edge. The interface's period rule (Codec ports, Groups and
// silence) gives for a 2-channel reference, whose group is sent by bit 64:
//   after a wrap, 256 cuts (P 256 after a wrap) and 512 starts: the grid is kept,
//   after an edge, 256 and 512 both start (P 256 after an edge): the groups move a period early.
// Each frame of port 0 is checked for its position from the edge at 0, its length and its index.
localparam int unsigned LoopsHalfGlitchBits = BitsPerPeriod / 2;
localparam int LoopsSilentFrame = -100;
// The synthesizer follows the servo, whose answer to a group played a frame early moves the bit
// clock by up to 1,000 ppm within the frames checked, so a frame's bit from local time may be off
// by two. The rule's alternatives lie 256 bits apart.
localparam int LoopsHalfGlitchSlackBits = 3;
localparam int LoopsHalfGlitchAt[6] = '{-512, 0, 256, 512, 1024, 1536};
localparam int LoopsHalfGlitchLength[6] = '{512, 256, 256, 512, 512, 512};
localparam int LoopsHalfGlitchAfterWrap[6] = '{-1, 0, LoopsSilentFrame, 1, 2, 3};
localparam int LoopsHalfGlitchAfterEdge[6] = '{-1, 0, 1, 2, 3, 4};

// a rise 256 bit clocks after the edge at 0, released low so that the rise at 512 still comes
task automatic loops_wclk_half_glitch(bit after_wrap, output logic [LocalTimeW-1:0] edge_zero);
  longint unsigned rise;
  @(posedge wclk);
  rise = bclk_falls;
  if (after_wrap) begin
    while (bclk_falls < rise + BitsPerPeriod - 100) @(negedge bclk);
    force wclk = 1'b0;
    while (bclk_falls < rise + BitsPerPeriod) @(negedge bclk);
    edge_zero = wclk_rise_times[$];
    void'(wclk_rise_times.pop_back());
    rise = bclk_falls;
  end else begin
    edge_zero = wclk_rise_times[$];
    @(negedge bclk);
    force wclk = 1'b0;
  end
  while (bclk_falls < rise + LoopsHalfGlitchBits) @(negedge bclk);
  force wclk = 1'b1;
  wclk_rise_times.push_back(local_at_now());
  repeat (2) @(negedge bclk);

  // a released variable keeps its forced value, and the synthesizer's next write is the rise
  force wclk = 1'b0;
  @(negedge bclk);
  release wclk;
endtask

function automatic void loops_half_glitch_frames(logic [LocalTimeW-1:0] edge_zero,
                                                 bit after_wrap, string what,
                                                 output real departure_ns);
  bmcr_codec_frame frame;
  int unsigned found;
  int position;
  int offset;
  logic [IndexW-1:0] first;
  logic [IndexW-1:0] index;
  bit first_seen;
  bit full;
  first_seen = 1'b0;
  found = 0;
  departure_ns = 0.0;
  first = '0;
  foreach (codec_log[0][j]) begin
    frame = codec_log[0][j];
    position = $rtoi($floor(local_diff_ns(frame.start, edge_zero) / bclk_period_ns() - 2.5 + 0.5));
    if (position < LoopsHalfGlitchAt[0] - 8 || position > LoopsHalfGlitchAt[5] + 8) continue;
    if (found >= $size(LoopsHalfGlitchAt)) begin
      fail($sformatf("%s: port 0 frame %0d at bit %0d, more frames than the rule gives", what,
                     frame.number, position));
      continue;
    end
    offset = after_wrap ? LoopsHalfGlitchAfterWrap[found] : LoopsHalfGlitchAfterEdge[found];
    if (!first_seen) begin
      first = integ_full_index(0, frame.sample(0) [15:0]) - IndexW'(offset);
      first_seen = 1'b1;
    end
    if (offset == LoopsSilentFrame) begin
      full = errors_frame_silent(frame);
      index = '0;
    end else begin
      index = first + IndexW'(offset);
      full  = 1'b1;
      for (int unsigned c = 0; c < stream_cfg[0].channels; c++)
        full &= frame.sample(c) == sample_code(0, c, index);
      departure_ns = departure_error_ns(0, frame, index);
    end
    note($sformatf(
         "%s: port 0 frame %0d at bit %0d, %0d bits, slot 0 0x%06h, %s", what, frame.number,
         position, frame.bits, frame.sample(0),
         offset == LoopsSilentFrame ? "expected silent" : $sformatf(
         "expected index %0d", index)));
    check(position >= LoopsHalfGlitchAt[found] - LoopsHalfGlitchSlackBits &&
              position <= LoopsHalfGlitchAt[found] + LoopsHalfGlitchSlackBits &&
              frame.bits == LoopsHalfGlitchLength[found] && full, $sformatf(
          "%s: port 0 frame %0d at bit %0d with %0d bits plays 0x%06h, expected bit %0d, %0d bits and %s",
          what,
          frame.number,
          position,
          frame.bits,
          frame.sample(0),
          LoopsHalfGlitchAt[found],
          LoopsHalfGlitchLength[found],
          offset == LoopsSilentFrame ? "silence" : $sformatf("index %0d", index)
          ));
    found++;
  end
  check(found == $size(LoopsHalfGlitchAt), $sformatf(
        "%s: %0d frames of port 0 around the edges, the rule gives %0d", what, found,
        $size(LoopsHalfGlitchAt)));
endfunction

task automatic test_loops_wclk_half_glitch();
  localparam string What = "wclk_half_glitch";
  logic [LocalTimeW-1:0] edge_zero;
  logic [31:0] data;
  real took_us;
  real departure_ns;
  string name;
  watchdog_cycles = 64'd12_000_000;
  timing_defaults();
  timing_reference(0, 2, 0, 192, 48, 250_000);
  timing_silent_rest();
  bringup(0);
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, What, took_us);
  wait_us(1000.0);
  check(integ_aligned[0] && integ_failures[0] == 0, $sformatf(
        "%s: port 0 does not play its indices before the edges", What));
  port_mode[0] = PortUnchecked;
  for (int round = 0; round < 2; round++) begin
    name = $sformatf("%s after %s", What, round == 0 ? "a wrap" : "an edge");
    apb_write(stream_reg(0, RegEvents), EventsAll);
    loops_wclk_half_glitch(round == 0, edge_zero);
    wait_us(100.0);
    loops_half_glitch_frames(edge_zero, round == 0, name, departure_ns);
    apb_read(stream_reg(0, RegEvents), data);
    check(!data[EvGroupMissed] && !data[EvPortUnderrun] && !data[EvUnderrun] && data[2:0] == 3'b000,
          $sformatf("%s: stream 0 EVENTS 0x%03h, the rule gives none for a group sent by bit 64",
                    name, data));
    note($sformatf("figure %s: index of the frame at bit 1536 leaves %0.1f ns from its due time",
                   name, departure_ns));
    wait_us(1000.0);
  end
  timing_watch_run = 1'b0;
  stop_talkers();
endtask

task automatic tests_loops_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "fill_offset": test_loops_fill_offset(1.0);
    "fill_offset_minus": test_loops_fill_offset(-1.0);
    "fill_offset_reset": test_loops_fill_offset_reset(1.0);
    "fill_offset_reset_minus": test_loops_fill_offset_reset(-1.0);
    "fill_offset_cross": test_loops_fill_offset_cross();
    "wclk_half_glitch": test_loops_wclk_half_glitch();
    "meas_count_plus1000": test_loops_meas_count();
    "lock_time_1ms": test_loops_lock_1ms(100.0);
    "lock_time_1ms_minus": test_loops_lock_1ms(-100.0);
    "ref_switch_200ppm": test_loops_ref_switch_200ppm();
    "glitch_period": test_loops_glitch_period();
    "ref_switch_records": test_loops_ref_switch_records();
    default: found = 1'b0;
  endcase
endtask
