localparam real BclkRefStartUs = 30.0;
localparam real BclkRefWatchUs = 300.0;
localparam real BclkRefFirstFrameUs = 200.0;
localparam real BclkRefRestartUs = 1_500.0;
localparam real BclkRefPlayUs = 2_000.0;
localparam real BclkRefFillLimit = 8.0;
localparam int unsigned BclkRefPlayFrames = 50;
localparam int unsigned BclkRefFirstShift = 20;
localparam int unsigned BclkRefLastShift = 22;
localparam int unsigned BclkRefConfirmFrames = 3;

// ref_change pulses at the servo since a time
function automatic int unsigned bclk_ref_changes_since(realtime since);
  int unsigned count;
  count = 0;
  foreach (bmcr_loops_mon_pkg::servo_ref_changes[i])
    if (bmcr_loops_mon_pkg::servo_ref_changes[i] >= since) count++;
  return count;
endfunction

// Delay from a word-clock edge to the talker start that puts the reference's due times plus
// CODEC_LATENCY on the edges, so that each alignment needs little pull-in. Stream 1's latency is
// a whole number of frames, so it lies on the same grid.
function automatic real bclk_ref_grid_delay_us();
  real frame_ns;
  real offset_ns;
  frame_ns = 1.0e9 / 48_000.0;
  offset_ns = talker_cfg[0].transit_ns + real'(stream_cfg[0].latency_ns) +
      real'($signed(global_cfg.codec_latency_ns));
  return (frame_ns - (offset_ns - frame_ns * $floor(offset_ns / frame_ns))) / 1000.0;
endfunction

// Samples lie between 2^20 and 2^22, so a ramp from silence is first heard at a mute shift of
// 20 to 22.
task automatic bclk_ref_setup();
  timing_defaults();
  global_cfg.lock_count = 32'(RepairsLockCount);
  timing_reference(0, 2, 0, 112, 40, 500_000);
  talker_cfg[0].payload = PayloadPositive;
  port_mode[0] = PortUnchecked;
  timing_resampled(1, 2, 1024, PayloadPositive, 20.0);
  timing_silent_rest();
  bmcr_loops_mon_pkg::clear();
  bringup(0);
  @(posedge wclk);
  wait_us(bclk_ref_grid_delay_us());
  start_talkers(1'b1);
endtask

// locked on stream 0 with stream 1 resampled, then the bit-clock reset falls and holds
task automatic bclk_ref_enter_reset(string what);
  logic [31:0] status;
  bit locked;
  realtime rose;
  realtime asserted;
  repairs_wait_lock($realtime, TimingLockLimitUs, $sformatf("%s: before the reset", what), locked,
                    rose);
  check(model_aligned[1] && model_failures[1] == 0, $sformatf(
        "%s: stream 1 does not follow the resampler model before the reset", what));
  port_mode[1] = PortUnchecked;

  // a seeded point of the word-clock period
  @(posedge wclk);
  wait_us(rng.uniform() * RepairsWordClockUs);
  @(negedge bclk);
  bclk_rst_n = 1'b0;
  asserted = $realtime;
  note($sformatf("%s: bit-clock reset asserted %0.2f us after a word-clock edge", what,
                 local_diff_ns(local_at_now(), wclk_rise_times[$]) / 1000.0));
  wait_us(BclkRefStartUs);
  apb_read(RegStatus, status);
  check(status[RepairsStatusLock], $sformatf(
        "stimulus: %s: STATUS.SERVO_LOCK already 0 %0.1f us into the bit-clock reset", what,
        timing_us_since(asserted)));
  for (int unsigned s = 0; s < 2; s++) begin
    apb_read(stream_reg(s, RegState), status);
    note($sformatf("%s: stream %0d STATE %0d during the bit-clock reset", what, s, status[2:0]));
  end
endtask

// REF_SELECT written, then committed in the next transfer
task automatic bclk_ref_commit(int unsigned reference, string what, output realtime issued,
                               output realtime written);
  logic [31:0] status;
  apb_write(RegCtrl, {26'd0, 2'(reference), 4'd1});
  issued = $realtime;
  apb_write(RegCommit, 32'h10);
  written = $realtime;
  note($sformatf("%s: REF_SELECT %0d committed", what, reference));
  apb_read(RegStatus, status);
  check(status[5:4] == 2'(reference), $sformatf(
        "%s: STATUS.REF_ACTIVE %0d after the commit, expected %0d", what, status[5:4], reference));
endtask

// Polls STATUS and IRQ_STATUS for BclkRefWatchUs after a COMMIT write while the bit-clock reset
// holds. From the first poll past the drop limit on, SERVO_LOCK must read 0 and
// SERVO_LOCK_CHANGE must read as flagged, and the servo must have taken exactly one ref_change.
task automatic bclk_ref_watch(realtime issued, realtime written, bit flagged, string what);
  logic [31:0] status;
  logic [31:0] irq_status;
  realtime dropped_at;
  realtime flag_at;
  bit dropped;
  bit flag_seen;
  bit past_limit;
  int unsigned late_locks;
  int unsigned late_flags;
  int unsigned changes;
  dropped = 1'b0;
  flag_seen = 1'b0;
  past_limit = 1'b0;
  late_locks = 0;
  late_flags = 0;
  dropped_at = 0;
  flag_at = 0;
  do begin
    wait_us(RepairsPollUs);
    apb_read(RegStatus, status);
    apb_read(RegIrqStatus, irq_status);
    if (!dropped && !status[RepairsStatusLock]) begin
      dropped = 1'b1;
      dropped_at = $realtime;
    end
    if (!flag_seen && irq_status[RepairsIrqLockChange]) begin
      flag_seen = 1'b1;
      flag_at = $realtime;
    end
    if (timing_us_since(written) >= RepairsDropLimitUs) begin
      if (!past_limit) begin
        past_limit = 1'b1;
        check(!status[RepairsStatusLock], $sformatf(
              "%s: STATUS.SERVO_LOCK still 1 %0.1f us after the COMMIT write, expected 0 within %0.1f us",
              what, timing_us_since(written), RepairsDropLimitUs));
        check(irq_status[RepairsIrqLockChange] == flagged, $sformatf(
              "%s: IRQ_STATUS.SERVO_LOCK_CHANGE %0d %0.1f us after the COMMIT write, expected %0d",
              what, irq_status[RepairsIrqLockChange], timing_us_since(written), flagged));
        changes = bclk_ref_changes_since(issued);
        check(changes == 1, $sformatf(
              "%s: %0d ref_change pulses at the servo %0.1f us after the COMMIT write, expected 1",
              what, changes, timing_us_since(written)));
      end else begin
        if (status[RepairsStatusLock]) late_locks++;
        if (irq_status[RepairsIrqLockChange] != flagged) late_flags++;
      end
    end
  end while (timing_us_since(written) < BclkRefWatchUs);

  note($sformatf(
       "%s: ref_change pulses at the servo %0d, SERVO_LOCK read 0 at %0.1f us, SERVO_LOCK_CHANGE read 1 at %0.1f us after the COMMIT write (-1: not by %0.0f us)",
       what, bclk_ref_changes_since(issued), dropped ? timing_us_between(written, dropped_at) : -1.0,
       flag_seen ? timing_us_between(written, flag_at) : -1.0, BclkRefWatchUs));
  check(late_locks == 0, $sformatf(
        "%s: STATUS.SERVO_LOCK read 1 %0d times after the drop limit, during the bit-clock reset",
        what, late_locks));
  check(late_flags == 0, $sformatf(
        "%s: IRQ_STATUS.SERVO_LOCK_CHANGE read other than %0d %0d times after the drop limit",
        what, flagged, late_flags));
endtask

// The release, then the reference's checker once its port has closed the frame that the reset
// cut. The resampled stream is read back from the log later.
task automatic bclk_ref_release(int unsigned reference, int unsigned resampled, string what,
                                output realtime released, output logic [LocalTimeW-1:0] local_release,
                                output logic [IndexW-1:0] newest);
  int unsigned logged;
  realtime deadline;
  logged = codec_log[reference].size();
  @(negedge bclk);
  bclk_rst_n = 1'b1;
  released = $realtime;
  local_release = local_at_now();
  newest = talker_newest[resampled];
  note($sformatf("%s: bit-clock reset released", what));

  deadline = $realtime + BclkRefFirstFrameUs * 1000.0 * SimPerLocalNs;
  while (codec_log[reference].size() == logged && $realtime < deadline) wait_us(1.0);
  check(codec_log[reference].size() > logged, $sformatf(
        "%s: no frame on port %0d within %0.0f us of the release", what, reference,
        BclkRefFirstFrameUs));
  timing_hist_start(reference);
  timing_hist_open(reference);
endtask

// Tracks a restart ramp from frame k at a whole x to full level, in the position tracker's
// window because the ratio can move during the ramp. Returns the frame after the ramp, or zero.
function automatic int unsigned bclk_ref_ramp(int unsigned p, int unsigned k,
                                              logic [IndexW-1:0] x, int shift,
                                              output logic [PosW-1:0] position,
                                              output longint step);
  position = {x, 32'd0};
  step = 0;
  k++;
  for (int next_shift = shift - 1; next_shift >= 1; next_shift--) begin
    if (k >= codec_log[p].size()) return 0;
    if (!ramp_track(p, codec_log[p][k], next_shift, position, step)) return 0;
    k++;
  end
  return k;
endfunction

// The first audible frame after the release must be a ramp step of the resampler at a whole x
// and each later frame one step louder near x + 1. With two channels the first steps fit
// several x, so each x that fits the first frames is tracked, and exactly one must reach full
// level.
task automatic bclk_ref_restart(int unsigned p, logic [LocalTimeW-1:0] local_release,
                                logic [IndexW-1:0] newest, string what, output bit found);
  logic [IndexW-1:0] guess;
  logic [IndexW-1:0] x;
  logic [IndexW-1:0] restart_x;
  logic [IndexW-1:0] candidate_x[$];
  int candidate_shift[$];
  logic [PosW-1:0] position;
  logic [PosW-1:0] end_position;
  longint step;
  longint end_step;
  int unsigned k;
  int unsigned end_frame;
  int unsigned full_frame;
  int unsigned silent_frames;
  int unsigned tracked;
  int restart_shift;
  bit fits;
  found = 1'b0;
  k = errors_frame_after(p, local_release);
  silent_frames = 0;
  while (k < codec_log[p].size() && timing_frame_silent(codec_log[p][k])) begin
    silent_frames++;
    k++;
  end
  guess = newest - IndexW'(stream_cfg[p].fill_target);

  // whole x whose first steps fit
  if (k + BclkRefConfirmFrames <= codec_log[p].size()) begin
    for (int shift = MuteShift - 1; shift >= BclkRefConfirmFrames; shift--) begin
      for (int d = -RestartWindow; d <= RestartWindow; d++) begin
        x = guess + IndexW'(d);
        fits = 1'b1;
        for (int unsigned i = 0; i < BclkRefConfirmFrames && fits; i++)
          fits = ramp_frame_matches(p, codec_log[p][k+i], x + IndexW'(i), shift - int'(i));
        if (fits) begin
          candidate_x.push_back(x);
          candidate_shift.push_back(shift);
        end
      end
    end
  end

  // exactly one of them reaches full level
  tracked = 0;
  restart_x = '0;
  restart_shift = 0;
  full_frame = 0;
  foreach (candidate_x[i]) begin
    end_frame = bclk_ref_ramp(p, k, candidate_x[i], candidate_shift[i], position, step);
    if (end_frame != 0) begin
      tracked++;
      restart_x = candidate_x[i];
      restart_shift = candidate_shift[i];
      full_frame = end_frame;
      end_position = position;
      end_step = step;
    end
  end
  note($sformatf(
       "%s: port %0d silent for %0d frames after the release, %0d whole x fit the first %0d audible frames, %0d of them track to full level",
       what, p, silent_frames, candidate_x.size(), BclkRefConfirmFrames, tracked));
  check(tracked == 1, $sformatf(
        "%s: port %0d frame %0d, the first audible frame after the release, starts %0d resampler ramps near x = %0d, expected one",
        what, p, k < codec_log[p].size() ? codec_log[p][k].number : 0, tracked, guess));
  if (tracked != 1) return;
  found = 1'b1;
  note($sformatf(
       "%s: port %0d restarts with a ramp step at shift %0d and x = %0d, %0d from the newest index at the release less the fill target",
       what, p, restart_shift, restart_x, $signed(restart_x - guess)));
  check(restart_shift >= BclkRefFirstShift && restart_shift <= BclkRefLastShift, $sformatf(
        "%s: port %0d is first heard at mute shift %0d, not in a ramp from %0d", what, p,
        restart_shift, MuteShift));

  // full level, then the tracker
  model_position[p] = end_position;
  model_step[p] = end_step;
  model_step_min[p] = 0;
  model_step_max[p] = 0;
  model_failures[p] = 0;
  model_aligned[p] = 1'b1;
  for (k = full_frame; k < codec_log[p].size(); k++) begin
    if (!model_track(p, codec_log[p][k])) model_failures[p]++;
    model_frames[p]++;
  end
  check(model_failures[p] == 0, $sformatf(
        "%s: port %0d, %0d frames after the ramp up are off the resampler model", what, p,
        model_failures[p]));
  port_mode[p] = PortModel;
endtask

// Lock again on the new reference, no sooner than a good run of LOCK_COUNT ticks after its
// first measurement, with no reference measurement of the other stream since the first change.
// The resampled stream restarts, and its FILL after its first measurement lies near the fill
// target. Then both play with no event, the reference within the departure limit.
task automatic bclk_ref_resume(int unsigned reference, int unsigned resampled, realtime issued,
                               realtime released, logic [LocalTimeW-1:0] local_release,
                               logic [IndexW-1:0] newest, int unsigned changes, string what);
  logic [31:0] status;
  logic [31:0] data;
  realtime rose;
  realtime first_record;
  realtime deadline;
  real run_us;
  real fill;
  bit locked;
  bit found;
  bit restarted;
  int unsigned other_records;
  int unsigned model_start;
  int unsigned seen;

  repairs_wait_lock(released, TimingLockLimitUs, $sformatf("%s: relock", what), locked, rose);
  found = 1'b0;
  first_record = 0;
  other_records = 0;
  foreach (bmcr_loops_mon_pkg::ref_records[i]) begin
    if (bmcr_loops_mon_pkg::ref_records[i].at > issued) begin
      if (bmcr_loops_mon_pkg::ref_records[i].meas.stream != StreamW'(reference)) other_records++;
      else if (!found) begin
        found = 1'b1;
        first_record = bmcr_loops_mon_pkg::ref_records[i].at;
      end
    end
  end
  check(other_records == 0, $sformatf(
        "%s: %0d reference measurements of a stream other than %0d after the change", what,
        other_records, reference));
  if (locked) begin
    check(found && first_record < rose, $sformatf(
          "%s: lock again with no measurement of the new reference stream %0d before it", what,
          reference));
    run_us = real'(RepairsLockCount - 1) * RepairsTickUs;
    if (found) begin
      note($sformatf(
           "%s: first measurement of stream %0d %0.1f us and lock again %0.1f us after the release",
           what, reference, timing_us_between(released, first_record),
           timing_us_between(released, rose)));
      check(timing_us_between(first_record, rose) >= run_us, $sformatf(
            "%s: lock again %0.1f us after the first measurement of the new reference, a good run of %0d ticks takes at least %0.0f us",
            what, timing_us_between(first_record, rose), RepairsLockCount, run_us));
    end
  end

  // restart of the resampled stream, read back from the log
  while (timing_us_since(released) < BclkRefRestartUs) wait_us(10.0);
  bclk_ref_restart(resampled, local_release, newest, what, restarted);
  deadline = $realtime + TimingFirstRecordUs * 1000.0 * SimPerLocalNs;
  do begin
    apb_read(stream_reg(resampled, RegFill), data);
    if (data == '0) wait_us(TimingPollUs);
  end while (data == '0 && $realtime < deadline);
  fill = real'($signed(data)) / 65536.0;
  note($sformatf("%s: stream %0d FILL %0.3f after the restart, target %0d", what, resampled, fill,
                 stream_cfg[resampled].fill_target));
  check(data != '0 && timing_abs(fill - real'(stream_cfg[resampled].fill_target)) <=
        BclkRefFillLimit, $sformatf(
        "%s: stream %0d FILL %0.3f after the restart, expected the target %0d within %0.0f samples",
        what, resampled, fill, stream_cfg[resampled].fill_target, BclkRefFillLimit));

  // both play from here on
  clear_events();
  timing_hist_catch_up();
  timing_hist_open(reference);
  seen = timing_hist_frames[reference];
  model_start = model_frames[resampled];
  wait_us(BclkRefPlayUs);
  timing_hist_catch_up();
  check(timing_hist_aligned[reference], $sformatf(
        "%s: stream %0d does not play at full level as the reference", what, reference));
  void'(timing_hist_close(reference, $sformatf("%s after the relock", what)));
  check(timing_hist_failures[reference] == 0, $sformatf(
        "%s: stream %0d skipped or repeated %0d samples as the reference", what, reference,
        timing_hist_failures[reference]));
  check(timing_hist_frames[reference] - seen >= BclkRefPlayFrames, $sformatf(
        "%s: port %0d checked %0d frames in %0.0f us after the relock", what, reference,
        timing_hist_frames[reference] - seen, BclkRefPlayUs));
  if (restarted)
    check(model_failures[resampled] == 0 && model_frames[resampled] - model_start >=
          BclkRefPlayFrames, $sformatf(
          "%s: port %0d matched the resampler model in %0d frames with %0d failures in %0.0f us",
          what, resampled, model_frames[resampled] - model_start, model_failures[resampled],
          BclkRefPlayUs));
  for (int unsigned s = 0; s < 2; s++) begin
    expect_events(s, '0, 32'hFF, $sformatf("%s: after the restart", what));
  end
  errors_expect_state(reference, StPlaying, $sformatf("%s: reference", what));
  errors_expect_state(resampled, StPlaying, $sformatf("%s: resampled", what));
  apb_read(RegStatus, status);
  check(status[5:4] == 2'(reference) && status[RepairsStatusLock], $sformatf(
        "%s: STATUS 0x%02h at the end, expected REF_ACTIVE %0d and SERVO_LOCK", what, status[7:0],
        reference));
  foreach (bmcr_loops_mon_pkg::servo_ref_changes[i]) begin
    if (bmcr_loops_mon_pkg::servo_ref_changes[i] >= issued)
      note($sformatf("%s: ref_change at the servo %0.1f us after the first COMMIT write", what,
                     timing_us_between(issued, bmcr_loops_mon_pkg::servo_ref_changes[i])));
  end
  check(bclk_ref_changes_since(issued) == changes, $sformatf(
        "%s: %0d ref_change pulses at the servo from the first COMMIT write to the end, expected %0d",
        what, bclk_ref_changes_since(issued), changes));
endtask

// ref_change_bclk_reset: a change of reference to a stream that waits in a bit-clock reset
task automatic test_ref_change_bclk_reset();
  localparam string What = "ref_change_bclk_reset";
  realtime issued;
  realtime written;
  realtime released;
  logic [LocalTimeW-1:0] local_release;
  logic [IndexW-1:0] newest;
  watchdog_cycles = 64'd12_000_000;
  bclk_ref_setup();
  bclk_ref_enter_reset(What);

  apb_write(RegIrqStatus, 32'h3);
  bclk_ref_commit(1, What, issued, written);
  bclk_ref_watch(issued, written, 1'b1, What);

  bclk_ref_release(1, 0, What, released, local_release, newest);
  bclk_ref_resume(1, 0, issued, released, local_release, newest, 1, What);
  stop_talkers();
endtask

// ref_change_bclk_back: a change of reference and a change back in one bit-clock reset, each
// announced once
task automatic test_ref_change_bclk_back();
  localparam string What = "ref_change_bclk_back";
  realtime issued;
  realtime written;
  realtime issued_back;
  realtime written_back;
  realtime released;
  logic [LocalTimeW-1:0] local_release;
  logic [IndexW-1:0] newest;
  watchdog_cycles = 64'd12_000_000;
  bclk_ref_setup();
  bclk_ref_enter_reset(What);

  apb_write(RegIrqStatus, 32'h3);
  bclk_ref_commit(1, $sformatf("%s to stream 1", What), issued, written);
  bclk_ref_watch(issued, written, 1'b1, $sformatf("%s to stream 1", What));

  // the lock is already low, so the second change sets no lock change
  apb_write(RegIrqStatus, 32'h3);
  bclk_ref_commit(0, $sformatf("%s back to stream 0", What), issued_back, written_back);
  bclk_ref_watch(issued_back, written_back, 1'b0, $sformatf("%s back to stream 0", What));

  bclk_ref_release(0, 1, What, released, local_release, newest);
  bclk_ref_resume(0, 1, issued, released, local_release, newest, 2, What);
  stop_talkers();
endtask

task automatic tests_bclk_ref_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ref_change_bclk_reset": test_ref_change_bclk_reset();
    "ref_change_bclk_back": test_ref_change_bclk_back();
    default: found = 1'b0;
  endcase
endtask
