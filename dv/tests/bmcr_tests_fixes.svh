// word-clock period bounds, late edges, an APB transfer across a core reset and the largest
// FREQ_LIMIT

// frame-sync monitor of port 0: every high run must be one bit long, and the rising edges of a
// running port come at least one frame apart. A codec that frames on the rising edge of the frame
// sync then reads the same frames as the testbench's codec, which frames on every high bit.
bit fixes_fsync_watch;
bit fixes_fsync_last;
longint unsigned fixes_fsync_bits;
longint unsigned fixes_fsync_last_rise;
int unsigned fixes_fsync_rises;
int unsigned fixes_fsync_long_runs;
int unsigned fixes_fsync_close_rises;

always @(posedge bclk) begin
  fixes_fsync_bits++;
  if (fixes_fsync_watch) begin
    if (tdm_fsync[0] === 1'b1 && fixes_fsync_last) begin
      fixes_fsync_long_runs++;
      note($sformatf("port 0: frame sync high on two adjacent bits at bit %0d", fixes_fsync_bits));
    end
    if (tdm_fsync[0] === 1'b1 && !fixes_fsync_last) begin
      if (fixes_fsync_rises > 0 &&
          fixes_fsync_bits - fixes_fsync_last_rise < longint'(frame_bits(stream_cfg[0].rate))) begin
        fixes_fsync_close_rises++;
        note($sformatf("port 0: frame sync rises %0d bit clocks after the last one",
                       fixes_fsync_bits - fixes_fsync_last_rise));
      end
      fixes_fsync_last_rise = fixes_fsync_bits;
      fixes_fsync_rises++;
    end
  end
  fixes_fsync_last = tdm_fsync[0] === 1'b1;
end

task automatic fixes_fsync_start();
  fixes_fsync_rises = 0;
  fixes_fsync_long_runs = 0;
  fixes_fsync_close_rises = 0;
  fixes_fsync_watch = 1'b1;
endtask

// The period rule of the interface (Codec ports, Frame timing and Groups and silence). Edges are
// in bit clocks after the start of a period that an edge started at 0. P is counted from the last
// edge or from the point of a wrap, and after a wrap a period starts only from P = 257. used_bits
// is the bit after the last sample bit of a group.
function automatic void fixes_period_rule(int edges[$], int unsigned used_bits, int limit,
                                          output bit underrun, output bit missed);
  int start;
  int origin;
  int period;
  int sent;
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
      period = edges[next] - origin;
      sent = edges[next] - start;
      if (period >= int'(BitsPerPeriod) / 2 + int'(wrapped)) begin
        if (!cut && int'(used_bits) > sent) begin
          underrun = 1'b1;
          missed = 1'b1;
        end
        start = edges[next];
        cut = 1'b0;
      end else if (period >= 24) begin
        if (!cut && int'(used_bits) > sent) underrun = 1'b1;
        cut = 1'b1;
      end else if (!(wrapped && period <= 2)) begin
        start = edges[next];
        cut = 1'b0;
      end
      origin = edges[next];
      wrapped = 1'b0;
      next++;
    end else begin
      if (origin + int'(BitsPerPeriod) > limit) break;
      origin = origin + int'(BitsPerPeriod);
      start = origin;
      cut = 1'b0;
      wrapped = 1'b1;
    end
  end
endfunction

// one locked 16-channel reference on port 0, the other ports silent
task automatic fixes_reference_locked(string what);
  real took_us;
  timing_defaults();
  timing_reference(0, 16, 0, 192, 48, 400_000);
  timing_silent_rest();
  bringup(0);
  start_talkers(1'b0);
  timing_watch_start();
  timing_wait_lock(timing_enable_at, TimingLockLimitUs, what, took_us);
  wait_us(1000.0);
endtask

// Port 0 from the regular edge on: a frame shorter than the group's samples was restarted or cut,
// a silent frame is a lost group, and every other frame plays one index in all its slots, after
// the index before it and skipping at most one index for each short or silent frame between.
// The last 20 frames must follow on with no gap. Restarts the integrity check after them.
function automatic void fixes_check_order(logic [LocalTimeW-1:0] regular_edge,
                                          int unsigned used_bits, string what);
  bmcr_codec_frame frame;
  logic [IndexW-1:0] index;
  logic [IndexW-1:0] last;
  int unsigned played;
  int unsigned silent;
  int unsigned run;
  int step;
  bit full;
  played = 0;
  silent = 0;
  run = 0;
  for (int unsigned j = 0; j < codec_log[0].size(); j++) begin
    frame = codec_log[0][j];
    if (local_diff_ns(frame.start, regular_edge) < 0.0) continue;
    if (frame.bits < used_bits || errors_frame_silent(frame)) begin
      if (played > 0) silent++;
      run = 0;
      continue;
    end
    index = integ_full_index(0, frame.sample(0) [15:0]);
    full  = 1'b1;
    for (int unsigned c = 0; c < stream_cfg[0].channels; c++)
      full &= frame.sample(c) == sample_code(0, c, index);
    check(full, $sformatf("%s: port 0 frame %0d mixes samples of several indices", what,
                          frame.number));
    if (played > 0) begin
      step = int'(index - last);
      check(step >= 1 && step <= 1 + int'(silent), $sformatf(
            "%s: port 0 frame %0d plays index %0d after %0d with %0d short or silent frames between",
            what, frame.number, index, last, silent));
      if (step == 1) run++;
      else run = 0;
    end
    last = index;
    played++;
    silent = 0;
  end
  check(run >= 20, $sformatf("%s: port 0 ends with %0d frames in a row, %0d played", what, run,
                             played));
  integ_next[0] = last + 1;
  port_mode[0] = PortIntegrity;
endfunction

// One edge P bit clocks after a regular edge. Below 512 the pin is pulled low for four bit
// clocks before it and then held high through the regular edge that follows, which is suppressed,
// so that the edge exists for every P. From 512 on the edge is moved late with the grid kept.
task automatic fixes_move_edge(int period, output logic [LocalTimeW-1:0] regular_edge,
                               output logic [LocalTimeW-1:0] moved_edge);
  longint unsigned rise;
  if (period >= int'(BitsPerPeriod)) begin
    review_move_edge(period - int'(BitsPerPeriod), 1'b1, 4'b1111, regular_edge, moved_edge);
    return;
  end
  @(posedge wclk);
  regular_edge = wclk_rise_times[$];
  rise = bclk_falls;
  repeat (2) @(negedge bclk);
  for (int unsigned p = 0; p < NumStreams; p++) port_mode[p] = PortUnchecked;
  while (bclk_falls < rise + longint'(period) - 4) @(negedge bclk);
  force wclk = 1'b0;
  while (bclk_falls < rise + longint'(period)) @(negedge bclk);
  force wclk = 1'b1;
  moved_edge = local_at_now();
  wclk_rise_times.push_back(moved_edge);
  while (bclk_falls < rise + BitsPerPeriod) @(negedge bclk);
  void'(wclk_rise_times.pop_back());
  release wclk;
endtask

// Moves one edge by shift bit clocks and checks port 0 against the period rule: its events, its
// frames in order and every frame sync one bit long. A late edge that moves the grid is checked
// against the departure times as well, and must give no frame sync closer than a frame to the
// last one.
task automatic fixes_edge_round(int shift, bit keep_grid, string name);
  logic [LocalTimeW-1:0] regular_edge;
  logic [LocalTimeW-1:0] moved_edge;
  logic [LocalTimeW-1:0] next_edge;
  logic [IndexW-1:0] next_index;
  logic [31:0] data;
  int edges[$];
  bit underrun;
  bit missed;
  timing_window_open(0);
  wait_us(600.0);
  check(integ_aligned[0] && integ_failures[0] == 0, $sformatf(
        "%s: port 0 is not checked before the edge", name));
  apb_write(stream_reg(0, RegEvents), EventsAll);
  fixes_fsync_start();
  if (keep_grid) fixes_move_edge(int'(BitsPerPeriod) + shift, regular_edge, moved_edge);
  else review_move_edge(shift, keep_grid, 4'b1111, regular_edge, moved_edge);
  next_index = integ_next[0];
  note($sformatf("%s: edge %0.1f ns after the regular one", name, local_diff_ns(
                 moved_edge, regular_edge)));
  wait_us(1000.0);
  next_edge = errors_wclk_after(moved_edge, 1);
  if (keep_grid) begin
    fixes_check_order(regular_edge, SlotBits * (stream_cfg[0].channels - 1) + SampleW, name);
  end else begin
    review_after_edge_reference(0, next_index, regular_edge, next_edge,
                                ErrorsFrameNs / 2.0 + MutantsSlackNs, name);
  end

  edges.delete();
  foreach (wclk_rise_times[i]) begin
    if (local_diff_ns(wclk_rise_times[i], regular_edge) > 0.0 &&
        local_diff_ns(wclk_rise_times[i], regular_edge) < 2000.0 * bclk_period_ns())
      edges.push_back($rtoi(local_diff_ns(wclk_rise_times[i], regular_edge) / bclk_period_ns() + 0.5));
  end
  fixes_period_rule(edges, SlotBits * (stream_cfg[0].channels - 1) + SampleW, 1600, underrun,
                    missed);
  apb_read(stream_reg(0, RegEvents), data);
  note($sformatf("%s: EVENTS 0x%03h, expected PORT_UNDERRUN %0b GROUP_MISSED %0b", name, data,
                 underrun, missed));
  check(data[EvGroupMissed] == missed && data[EvPortUnderrun] == underrun, $sformatf(
        "%s: EVENTS 0x%03h, expected PORT_UNDERRUN %0b and GROUP_MISSED %0b", name, data,
        underrun, missed));
  check(fixes_fsync_long_runs == 0, $sformatf("%s: %0d frame syncs longer than one bit", name,
                                               fixes_fsync_long_runs));
  if (!keep_grid)
    check(fixes_fsync_close_rises == 0, $sformatf(
          "%s: %0d frame sync rises closer than a frame", name, fixes_fsync_close_rises));
  check(fixes_fsync_rises >= 20, $sformatf("%s: only %0d frame syncs seen", name,
                                           fixes_fsync_rises));
  fixes_fsync_watch = 1'b0;
  for (int unsigned p = 1; p < NumStreams; p++) port_mode[p] = PortSilent;
endtask

// period_bounds: one period of each length at the bounds of the period rule
localparam int FixesBounds[10] = '{23, 24, 25, 255, 256, 257, 511, 512, 513, 514};

task automatic test_period_bounds();
  watchdog_cycles = 64'd60_000_000;
  fixes_reference_locked("period_bounds");
  foreach (FixesBounds[i]) begin
    fixes_edge_round(FixesBounds[i] - int'(BitsPerPeriod), 1'b1, $sformatf(
                     "period_bounds P = %0d", FixesBounds[i]));
    wait_us(2000.0);
  end
  expect_played(100);
  timing_watch_run = 1'b0;
  stop_talkers();
endtask

// wclk_late_one: the word clock moves late by one bit clock, then by two
task automatic test_wclk_late_one();
  watchdog_cycles = 64'd30_000_000;
  fixes_reference_locked("wclk_late_one");
  fixes_edge_round(1, 1'b0, "wclk_late_one P = 513");
  wait_us(1000.0);
  fixes_edge_round(2, 1'b0, "wclk_late_one P = 514");
  check(timing_locked && timing_lock_fall.size() == 0,
        "wclk_late_one: STATUS.SERVO_LOCK dropped after a late edge");
  expect_played(100);
  timing_watch_run = 1'b0;
  stop_talkers();
endtask

// apb_reset_access: a core reset between the setup and the access phase of a transfer
int unsigned fixes_write_cycles;
bit fixes_write_watch;

always @(posedge clk) begin
  if (fixes_write_watch && dut.u_regs.write === 1'b1) fixes_write_cycles++;
end

task automatic fixes_reset_access(logic [ApbAddrW-1:0] addr, bit write, logic [31:0] wdata,
                                  output logic [31:0] rdata, output int unsigned ready_after);
  @(posedge clk);
  while (apb.busy) @(posedge clk);
  apb.busy = 1'b1;
  apb_bus.req.paddr <= addr;
  apb_bus.req.psel <= 1'b1;
  apb_bus.req.penable <= 1'b0;
  apb_bus.req.pwrite <= write;
  apb_bus.req.pwdata <= wdata;
  apb_bus.req.pstrb <= write ? 4'hF : 4'h0;
  apb_bus.req.pprot <= '0;
  @(posedge clk);
  apb_bus.req.penable <= 1'b1;

  // the reset falls inside the first cycle of the access phase and lasts 40 cycles
  @(negedge clk);
  rst_n = 1'b0;
  repeat (40) begin
    @(posedge clk);
    check(apb_rsp.pready !== 1'b1, "apb_reset_access: pready high during the core reset");
  end
  @(negedge clk);
  rst_n = 1'b1;
  ready_after = 0;
  forever begin
    @(posedge clk);
    ready_after++;
    if (apb_rsp.pready === 1'b1 || ready_after > apb.timeout) break;
  end
  rdata = apb_rsp.prdata;
  check(apb_rsp.pslverr !== 1'b1, $sformatf("apb_reset_access: pslverr on 0x%03h", addr));
  apb_bus.req.psel <= 1'b0;
  apb_bus.req.penable <= 1'b0;
  apb.busy = 1'b0;
endtask

task automatic test_apb_reset_access();
  logic [31:0] data;
  logic [31:0] original;
  logic [31:0] value;
  int unsigned ready_after;
  watchdog_cycles = 64'd200_000;
  wait_us(5.0);
  apb_read(RegServoAcq, original);
  value = original ^ 32'h0000_0101;

  // write: pready within two cycles of the end of the internal reset, one register write
  fixes_write_cycles = 0;
  fixes_write_watch = 1'b1;
  fixes_reset_access(RegServoAcq, 1'b1, value, data, ready_after);
  repeat (4) @(posedge clk);
  fixes_write_watch = 1'b0;
  note($sformatf("apb_reset_access: write ready %0d cycles after the reset pin rose, %0d writes",
                 ready_after, fixes_write_cycles));
  check(ready_after <= 5, $sformatf(
        "apb_reset_access: write ready %0d cycles after the reset pin rose", ready_after));
  check(fixes_write_cycles == 1, $sformatf(
        "apb_reset_access: the write was taken in %0d cycles", fixes_write_cycles));
  apb_read(RegServoAcq, data);
  check(data == value, $sformatf("apb_reset_access: SERVO_ACQ reads 0x%08h, written 0x%08h",
                                 data, value));

  // read of ID
  fixes_write_cycles = 0;
  fixes_write_watch = 1'b1;
  fixes_reset_access(RegId, 1'b0, '0, data, ready_after);
  fixes_write_watch = 1'b0;
  note($sformatf("apb_reset_access: read ready %0d cycles after the reset pin rose", ready_after));
  check(ready_after <= 5, $sformatf(
        "apb_reset_access: read ready %0d cycles after the reset pin rose", ready_after));
  check(data == IdValue, $sformatf("apb_reset_access: ID reads 0x%08h", data));
  check(fixes_write_cycles == 0, "apb_reset_access: a read wrote a register");
  apb_read(RegServoAcq, data);
  check(data == original, $sformatf(
        "apb_reset_access: SERVO_ACQ 0x%08h after the second reset, default 0x%08h", data, original));
endtask

// freq_limit_max: FREQ_LIMIT written far above its largest value, with a reference talker whose
// clock runs further off than that value. FREQ_LIMIT must act and read as 0x00F0_0000 (the
// Beatrice-MCR interface, section Registers), the servo saturates there, and the word clock it
// drives must keep passing the scheduler's period check, so the reference measurements go on and
// the servo never enters holdover. Without the saturation the servo follows the talker past about
// 3,900 ppm, the measurements stop and holdover follows within HOLDOVER_TICKS.
localparam logic [31:0] FixesFreqLimitMax = 32'h00F0_0000;
localparam real FixesTalkerPpm = 4500.0;
localparam real FixesSaturateUs = 15_000.0;
localparam real FixesWindowUs = 20_000.0;
localparam int unsigned FixesWindowMeasurements = 100;

task automatic fixes_expect_freq_limit(logic [31:0] value, logic [3:0] strb, logic [31:0] expected);
  apb_write(RegFreqLimit, value, strb);
  apb_expect(RegFreqLimit, expected, '1, $sformatf("FREQ_LIMIT after 0x%08h with strobes %b",
                                                   value, strb));
endtask

task automatic test_freq_limit_max(real sign);
  string what;
  realtime waited;
  int unsigned first_word;
  int unsigned first_record;
  int unsigned records;
  int unsigned saturated;
  logic signed [FreqW-1:0] largest;
  logic signed [FreqW-1:0] limit_word;
  logic signed [FreqW-1:0] word;
  what = $sformatf("freq_limit_max at %0.0f ppm", sign * FixesTalkerPpm);
  watchdog_cycles = 64'd40_000_000;
  timing_defaults();
  global_cfg.freq_limit = 32'hFFFF_FFFF;
  timing_reference(0, 16, 0, 192, 48, 400_000);
  talker_cfg[0].drift_ppm = sign * FixesTalkerPpm;
  port_mode[0] = PortUnchecked;
  timing_silent_rest();
  bmcr_loops_mon_pkg::clear();
  bringup(0);

  // reads: a value above the largest acts as the largest, whole words and single lanes
  apb_expect(RegFreqLimit, FixesFreqLimitMax, '1, "FREQ_LIMIT after 0xFFFFFFFF");
  fixes_expect_freq_limit(FixesFreqLimitMax + 1, 4'hF, FixesFreqLimitMax);
  fixes_expect_freq_limit(FixesFreqLimitMax, 4'hF, FixesFreqLimitMax);
  fixes_expect_freq_limit(FixesFreqLimitMax - 1, 4'hF, FixesFreqLimitMax - 1);
  fixes_expect_freq_limit(32'h8000_0000, 4'h8, FixesFreqLimitMax);
  fixes_expect_freq_limit(32'h0000_0000, 4'h8, FixesFreqLimitMax - 1);
  fixes_expect_freq_limit(32'h0001_0000, 4'h4, 32'h0001_FFFF);
  fixes_expect_freq_limit(32'h7FFF_FFFF, 4'hF, FixesFreqLimitMax);

  // the servo saturates at the largest value
  largest = FixesFreqLimitMax;
  limit_word = sign > 0.0 ? largest : -largest;
  start_talkers(1'b0);
  timing_watch_start();
  waited = $realtime;
  while (timing_us_since(waited) < FixesSaturateUs &&
         (timing_word_value.size() == 0 || timing_word_value[$] != limit_word))
    wait_us(100.0);
  check(timing_word_value.size() > 0 && timing_word_value[$] == limit_word, $sformatf(
        "%s: no frequency word at %0d within %0.0f us", what, limit_word, FixesSaturateUs));
  note($sformatf("%s: word at the limit %0.1f us after the talkers started", what,
                 timing_us_since(waited)));

  // measurements go on with the servo held at the limit
  first_word = timing_word_value.size();
  first_record = bmcr_loops_mon_pkg::ref_records.size();
  wait_us(FixesWindowUs);
  records = bmcr_loops_mon_pkg::ref_records.size() - first_record;
  saturated = 0;
  for (int unsigned i = first_word; i < timing_word_value.size(); i++) begin
    word = timing_word_value[i];
    if (word == limit_word) saturated++;
    check(word <= largest && word >= -largest, $sformatf(
          "%s: frequency word %0d beyond the largest FREQ_LIMIT", what, word));
  end
  note($sformatf(
       "%s: %0d reference measurements and %0d of %0d words at the limit in %0.0f us", what,
       records, saturated, timing_word_value.size() - first_word, FixesWindowUs));
  check(records >= FixesWindowMeasurements, $sformatf(
        "%s: %0d reference measurements in %0.0f us with the servo at the limit, expected %0d or more",
        what, records, FixesWindowUs, FixesWindowMeasurements));
  check(timing_holdover_rise.size() == 0, $sformatf("%s: the servo entered holdover", what));
  check(saturated > 0, $sformatf("%s: no word at the limit in the window", what));
  timing_watch_run = 1'b0;
  stop_talkers();
  note($sformatf("figure %s %0d measurements in %0.0f us", what, records, FixesWindowUs));
endtask

task automatic tests_fixes_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "period_bounds": test_period_bounds();
    "wclk_late_one": test_wclk_late_one();
    "apb_reset_access": test_apb_reset_access();
    "freq_limit_max": test_freq_limit_max(1.0);
    "freq_limit_max_minus": test_freq_limit_max(-1.0);
    default: found = 1'b0;
  endcase
endtask
