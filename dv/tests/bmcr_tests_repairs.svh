// change of reference and loop registers: ref_change_lock_drop, phase_error_zero

localparam real RepairsWordClockUs = 1.0e3 / 48.0;
localparam real RepairsTickUs = 125.0;
localparam real RepairsDropLimitUs = 2.0 * RepairsWordClockUs + RepairsTickUs;
localparam real RepairsPollUs = 1.0;
localparam real RepairsLateDropUs = 2_000.0;
localparam real RepairsQuietUs = 1_000.0;
localparam real RepairsRegisterPollUs = 50.0;
localparam real RepairsRoleUs = 60.0;
localparam real RepairsNewReferenceUs = 700.0;
localparam real RepairsErrorWaitUs = 5_000.0;
localparam real RepairsTalkerStopUs = 300.0;
localparam int unsigned RepairsLockCount = 4;
localparam int unsigned RepairsStatusLock = 1;
localparam int unsigned RepairsIrqLockChange = 0;
localparam int unsigned RepairsStateLock = 4;

// lock seen over APB, polled every RepairsPollUs
task automatic repairs_wait_lock(realtime since, real limit_us, string what, output bit locked,
                                 output realtime at);
  logic [31:0] status;
  locked = 1'b0;
  do begin
    apb_read(RegStatus, status);
    locked = status[RepairsStatusLock];
    if (!locked) wait_us(RepairsPollUs);
  end while (!locked && timing_us_since(since) < limit_us);
  at = $realtime;
  check(locked, $sformatf("%s: no STATUS.SERVO_LOCK within %0.0f us", what, limit_us));
endtask

// One change of reference while locked. STATUS.SERVO_LOCK must read 0 and
// IRQ_STATUS.SERVO_LOCK_CHANGE 1 at the first poll after two word-clock periods and one tick
// from the COMMIT write. Polling then goes on up to late_us to log when they came. With relock
// set, the new reference must lock again, and no earlier than a full good run of LOCK_COUNT
// ticks after its first measurement. Without it no reference measurement comes, and the lock
// must stay low.
task automatic repairs_ref_change(int unsigned new_ref, bit relock, real late_us, string what);
  logic [31:0] status;
  logic [31:0] irq_status;
  realtime written;
  realtime dropped_at;
  realtime flagged_at;
  realtime rose;
  realtime first_record;
  realtime change_at;
  real run_us;
  bit dropped;
  bit flagged;
  bit limit_checked;
  bit locked;
  bit found;
  int unsigned changes;
  int unsigned relocks;

  // locked on the old reference, lock change flag clear
  repairs_wait_lock($realtime, TimingLockLimitUs, $sformatf("%s: before the change", what), locked,
                    rose);
  apb_write(RegIrqStatus, 32'd1 << RepairsIrqLockChange);
  apb_expect(RegIrqStatus, '0, 32'd1 << RepairsIrqLockChange, $sformatf(
             "%s: IRQ_STATUS.SERVO_LOCK_CHANGE after its clear", what));
  changes = bmcr_loops_mon_pkg::servo_ref_changes.size();

  apb_write(RegCtrl, {26'd0, 2'(new_ref), 4'd1});
  apb_write(RegCommit, 32'h10);
  written = $realtime;
  note($sformatf("%s: REF_SELECT %0d committed", what, new_ref));
  apb_read(RegStatus, status);
  check(status[5:4] == 2'(new_ref), $sformatf(
        "%s: STATUS.REF_ACTIVE %0d after the commit, expected %0d", what, status[5:4], new_ref));

  // poll as a driver would, and check at the limit
  dropped = !status[RepairsStatusLock];
  dropped_at = $realtime;
  flagged = 1'b0;
  flagged_at = $realtime;
  limit_checked = 1'b0;
  while (!limit_checked || ((!dropped || !flagged) && timing_us_since(written) < late_us)) begin
    wait_us(RepairsPollUs);
    if (!limit_checked && timing_us_since(written) >= RepairsDropLimitUs) begin
      limit_checked = 1'b1;
      apb_read(RegStatus, status);
      apb_read(RegIrqStatus, irq_status);
      check(!status[RepairsStatusLock], $sformatf(
            "%s: STATUS.SERVO_LOCK still 1 %0.1f us after the COMMIT write, expected 0 within %0.1f us",
            what, timing_us_since(written), RepairsDropLimitUs));
      check(irq_status[RepairsIrqLockChange], $sformatf(
            "%s: IRQ_STATUS.SERVO_LOCK_CHANGE still clear %0.1f us after the COMMIT write, expected set within %0.1f us",
            what, timing_us_since(written), RepairsDropLimitUs));
    end else begin
      apb_read(RegStatus, status);
      apb_read(RegIrqStatus, irq_status);
    end
    if (!dropped && !status[RepairsStatusLock]) begin
      dropped = 1'b1;
      dropped_at = $realtime;
    end
    if (!flagged && irq_status[RepairsIrqLockChange]) begin
      flagged = 1'b1;
      flagged_at = $realtime;
    end
  end

  // when the scheduler told the servo, for the log
  change_at = 0;
  if (bmcr_loops_mon_pkg::servo_ref_changes.size() > changes)
    change_at = bmcr_loops_mon_pkg::servo_ref_changes[changes];
  note($sformatf(
       "%s: ref_change at the servo %0.1f us, SERVO_LOCK read 0 at %0.1f us, SERVO_LOCK_CHANGE read 1 at %0.1f us after the COMMIT write (-1: not by %0.0f us)",
       what,
       change_at > 0 ? timing_us_between(written, change_at) : -1.0,
       dropped ? timing_us_between(written, dropped_at) : -1.0,
       flagged ? timing_us_between(written, flagged_at) : -1.0,
       late_us
       ));

  if (!dropped) begin
    fail($sformatf("%s: no lock drop seen within %0.0f us, so the lock after it cannot be checked",
                   what, late_us));
    return;
  end

  // no lock without measurements of a reference
  if (!relock) begin
    relocks = 0;
    while (timing_us_since(dropped_at) < RepairsQuietUs) begin
      apb_read(RegStatus, status);
      if (status[RepairsStatusLock]) relocks++;
      wait_us(RepairsPollUs);
    end
    check(relocks == 0, $sformatf(
          "%s: STATUS.SERVO_LOCK read 1 %0d times in the %0.0f us after the drop, with no reference measurement",
          what, relocks, RepairsQuietUs));
    return;
  end

  // lock again only after a full good run on the new reference
  repairs_wait_lock(written, TimingLockLimitUs, $sformatf("%s: relock", what), locked, rose);
  if (!locked) return;
  found = 1'b0;
  first_record = 0;
  foreach (bmcr_loops_mon_pkg::ref_records[i]) begin
    if (!found && bmcr_loops_mon_pkg::ref_records[i].at > written &&
        bmcr_loops_mon_pkg::ref_records[i].meas.stream == StreamW'(new_ref)) begin
      found = 1'b1;
      first_record = bmcr_loops_mon_pkg::ref_records[i].at;
    end
  end
  check(found && first_record < rose, $sformatf(
        "%s: lock again with no measurement of the new reference stream %0d before it", what,
        new_ref));
  if (found) begin
    run_us = real'(RepairsLockCount - 1) * RepairsTickUs;
    note($sformatf(
         "%s: first measurement of stream %0d %0.1f us and lock again %0.1f us after the COMMIT write",
         what, new_ref, timing_us_between(written, first_record), timing_us_between(written, rose)));
    check(timing_us_between(first_record, rose) >= run_us, $sformatf(
          "%s: lock again %0.1f us after the first measurement of the new reference, a good run of %0d ticks takes at least %0.0f us",
          what, timing_us_between(first_record, rose), RepairsLockCount, run_us));
  end
  apb_read(RegStatus, status);
  check(status[5:4] == 2'(new_ref), $sformatf(
        "%s: STATUS.REF_ACTIVE %0d after the relock, expected %0d", what, status[5:4], new_ref));
  errors_expect_state(new_ref, StPlaying, $sformatf("%s: new reference after the relock", what));
endtask

// ref_change_lock_drop: a change of reference drops the lock within two word-clock periods and
// one tick (the unit specification, Realignment and change of reference, and Media clock servo).
// Stream 0 is the reference and streams 1 (48 kHz) and 2 (96 kHz) play resampled. The reference
// moves to stream 1, then to stream 2, then to the disabled stream 3.
task automatic test_ref_change_lock_drop();
  localparam string What = "ref_change_lock_drop";
  watchdog_cycles = 64'd40_000_000;
  timing_defaults();
  global_cfg.lock_count = 32'(RepairsLockCount);

  // reference with a fill of about 16 frames
  timing_reference(0, 2, 0, 112, 40, 500_000);
  talker_cfg[0].payload = PayloadRandom;
  port_mode[0] = PortUnchecked;
  timing_resampled(1, 2, 1024, PayloadRandom, 20.0);
  port_mode[1] = PortUnchecked;
  timing_resampled(2, 2, 2048, PayloadRandom, -20.0);
  stream_cfg[2].rate = Rate96k;
  port_mode[2] = PortUnchecked;
  timing_silent_rest();
  bmcr_loops_mon_pkg::clear();
  bringup(0);
  start_talkers(1'b0);

  repairs_ref_change(1, 1'b1, RepairsLateDropUs, $sformatf("%s 48 kHz", What));
  repairs_ref_change(2, 1'b1, RepairsLateDropUs, $sformatf("%s 96 kHz", What));
  repairs_ref_change(3, 1'b0, real'(global_cfg.holdover_ticks) * RepairsTickUs + RepairsLateDropUs,
                     $sformatf("%s disabled", What));
  stop_talkers();
endtask

// RATIO, PHASE_ERROR and STATE.LOCK of a stream that is not resampled, read every
// RepairsRegisterPollUs over a window, with its STATE
task automatic repairs_watch_unresampled(int unsigned s, bmcr_stream_state_e state, bit any_state,
                                         real duration_us, string what);
  logic [31:0] ratio;
  logic [31:0] phase;
  logic [31:0] data;
  logic [31:0] first_ratio;
  logic [31:0] first_phase;
  realtime start;
  int unsigned reads;
  int unsigned bad_ratio;
  int unsigned bad_phase;
  int unsigned bad_lock;
  int unsigned bad_state;
  start = $realtime;
  reads = 0;
  bad_ratio = 0;
  bad_phase = 0;
  bad_lock = 0;
  bad_state = 0;
  first_ratio = '0;
  first_phase = '0;
  do begin
    apb_read(stream_reg(s, RegRatio), ratio);
    apb_read(stream_reg(s, RegPhaseError), phase);
    apb_read(stream_reg(s, RegState), data);
    reads++;
    if (ratio != '0) begin
      if (bad_ratio == 0) first_ratio = ratio;
      bad_ratio++;
    end
    if (phase != '0) begin
      if (bad_phase == 0) first_phase = phase;
      bad_phase++;
    end
    if (data[RepairsStateLock]) bad_lock++;
    if (!any_state && data[2:0] != 3'(state)) bad_state++;
    wait_us(RepairsRegisterPollUs);
  end while (timing_us_since(start) < duration_us);
  note($sformatf("%s: stream %0d, %0d reads, last STATE 0x%08h", what, s, reads, data));
  check(bad_ratio == 0, $sformatf(
        "%s: stream %0d RATIO read %0d of %0d times not zero (first %0d), expected zero while it is not resampled",
        what, s, bad_ratio, reads, $signed(first_ratio)));
  check(bad_phase == 0, $sformatf(
        "%s: stream %0d PHASE_ERROR read %0d of %0d times not zero (first %0d), expected zero while it is not resampled",
        what, s, bad_phase, reads, $signed(first_phase)));
  check(bad_lock == 0, $sformatf(
        "%s: stream %0d STATE.LOCK read %0d of %0d times as 1, expected zero while it is not resampled",
        what, s, bad_lock, reads));
  if (!any_state)
    check(bad_state == 0, $sformatf(
          "%s: stream %0d STATE read %0d of %0d times other than %s", what, s, bad_state, reads,
          state.name()));
endtask

// a resampled stream's PHASE_ERROR must move off zero, so that a later zero is the rule at work
task automatic repairs_wait_phase_error(int unsigned s, string what, output logic [31:0] phase);
  realtime start;
  start = $realtime;
  do begin
    apb_read(stream_reg(s, RegPhaseError), phase);
    if (phase == '0) wait_us(RepairsRegisterPollUs);
  end while (phase == '0 && timing_us_since(start) < RepairsErrorWaitUs);
  check(phase != '0, $sformatf("%s: stream %0d PHASE_ERROR still zero after %0.0f us resampled",
                               what, s, RepairsErrorWaitUs));
  note($sformatf("%s: stream %0d PHASE_ERROR %0d while resampled", what, s, $signed(phase)));
endtask

// phase_error_zero: RATIO, PHASE_ERROR and LOCK read zero while a stream is not resampled (the
// interface, Stream registers): the reference and a disabled stream from the start, a
// resampled stream restarted without data while it waits, a resampled stream that becomes the
// reference, and the old reference, resampled in place, once it is disabled.
task automatic test_phase_error_zero();
  localparam string What = "phase_error_zero";
  logic [31:0] phase;
  logic [31:0] status;
  watchdog_cycles = 64'd20_000_000;
  timing_defaults();

  // the reference has the look-ahead to go on in place when it becomes resampled
  timing_reference(0, 2, 0, 96, 24, 850_000);
  talker_cfg[0].payload = PayloadRandom;
  port_mode[0] = PortUnchecked;
  timing_resampled(1, 2, 1024, PayloadRandom, 30.0);
  port_mode[1] = PortUnchecked;
  timing_resampled(2, 2, 2048, PayloadRandom, -30.0);
  port_mode[2] = PortUnchecked;
  timing_silent_rest();
  bringup(0);
  start_talkers(1'b0);

  // both resampled streams have rate-loop errors
  repairs_wait_phase_error(1, What, phase);
  repairs_wait_phase_error(2, What, phase);
  errors_expect_state(1, StPlaying, "while resampled");
  errors_expect_state(2, StPlaying, "while resampled");
  repairs_watch_unresampled(0, StPlaying, 1'b0, 200.0, $sformatf("%s reference", What));
  repairs_watch_unresampled(3, StDisabled, 1'b0, 200.0, $sformatf("%s disabled", What));

  // stream 1 restarted without data waits
  talker_cfg[1].enable = 1'b0;
  wait_us(RepairsTalkerStopUs);
  check(talker_queue[1].size() == 0, "stimulus: stream 1 packets still queued after its talker stopped");
  repairs_wait_phase_error(1, $sformatf("%s before the restart", What), phase);
  apb_write(RegCommit, 32'h2);
  wait_us(RepairsRoleUs);
  repairs_watch_unresampled(1, StWaiting, 1'b0, 1_000.0, $sformatf("%s waiting", What));

  // stream 2 becomes the reference
  repairs_wait_phase_error(2, $sformatf("%s before the change of reference", What), phase);
  apb_write(RegCtrl, {26'd0, 2'd2, 4'd1});
  apb_write(RegCommit, 32'h10);
  wait_us(RepairsNewReferenceUs);
  apb_read(RegStatus, status);
  check(status[5:4] == 2'd2, $sformatf("%s: STATUS.REF_ACTIVE %0d, expected 2", What, status[5:4]));
  repairs_watch_unresampled(2, StPlaying, 1'b1, 500.0, $sformatf("%s new reference", What));

  // the old reference, now resampled, is disabled
  repairs_wait_phase_error(0, $sformatf("%s old reference resampled", What), phase);
  stream_cfg[0].enable = 1'b0;
  apb_write(stream_reg(0, RegCfg), cfg_word(stream_cfg[0]));
  apb_write(RegCommit, 32'h1);
  wait_us(RepairsRoleUs);
  repairs_watch_unresampled(0, StDisabled, 1'b0, 500.0, $sformatf("%s disabled", What));
  repairs_watch_unresampled(1, StWaiting, 1'b0, 200.0, $sformatf("%s still waiting", What));
  stop_talkers();
endtask

task automatic tests_repairs_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ref_change_lock_drop": test_ref_change_lock_drop();
    "phase_error_zero": test_phase_error_zero();
    default: found = 1'b0;
  endcase
endtask
