`timescale 1ns / 1ps

module bmcr_servo_tb;

  import bmcr_pkg::*;
  import bmcr_loop_model_pkg::*;

  localparam real ClockPeriod = 2.604;
  localparam int unsigned MaxErrors = 40;

  // compressed time: a tick interval of TickCycles, responses within SettleCycles
  localparam int unsigned TickCycles = 96;
  localparam int unsigned SettleCycles = 24;
  localparam int unsigned MeasOffset = 40;
  localparam int unsigned MeasLimit = 8;

  // E moves by PhaseGain per unit of Y and tick: 125,000 ns x 2^16 / 2^32
  localparam real PhaseGain = 125000.0 * 65536.0 / 4294967296.0;
  localparam real PpmUnits = 4294.967296;
  localparam logic [PeriodW-1:0] NominalPeriod = 32'd1_365_333_333;
  localparam logic [PeriodW-1:0] LongPeriod = 32'd1_376_256_000;

  // clock, reset and dut ports
  logic clk;
  logic rst_n;

  bmcr_global_ctl_t global_ctl;
  bmcr_loop_ctl_t loop_ctl;
  bmcr_stream_ctl_t stream_ctl[NumStreams];
  logic tick;
  logic step;
  logic [PeriodW-1:0] period;
  // the period a measurement carries, when it differs from period_i
  logic [PeriodW-1:0] meas_period;
  bit meas_period_own;
  logic ref_meas_valid;
  bmcr_meas_t ref_meas;
  logic ref_change;
  logic signed [FreqW-1:0] freq;
  logic freq_valid;
  logic realign;
  logic locked;
  logic holdover;
  logic lock_change;
  logic signed [ErrorW-1:0] phase_error;

  bmcr_servo #(
      .Cfg(BmcrDefaultCfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .global_ctl_i(global_ctl),
      .stream_ctl_i(stream_ctl),
      .loop_ctl_i(loop_ctl),
      .tick_i(tick),
      .step_i(step),
      .period_i(period),
      .ref_meas_valid_i(ref_meas_valid),
      .ref_meas_i(ref_meas),
      .ref_change_i(ref_change),
      .freq_o(freq),
      .freq_valid_o(freq_valid),
      .realign_o(realign),
      .locked_o(locked),
      .holdover_o(holdover),
      .lock_change_o(lock_change),
      .phase_error_o(phase_error)
  );

  // test state
  string test_name;
  int unsigned seed;
  bit trace;
  int cycle;
  int max_cycles;
  int errors;
  bmcr_servo_model model;

  longint expected_words[$];
  int unsigned words_seen;
  int unsigned lock_pulses;
  int unsigned realign_pulses;
  longint observed_word;
  longint previous_word;
  bit word_arrived;
  longint due_time;

  // plant: phase error seen by the next measurement, offset to cancel, ramp per tick
  real plant_phase;
  real plant_freq;
  real plant_ramp;
  real noise_units;
  int unsigned meas_every;
  int unsigned tick_count;

  // linear loop of the same gains, without quantization
  real linear_phase;
  real linear_integ;
  real linear_out;
  real linear_kp;
  real linear_ki;
  int unsigned realign_seen;
  bit gear_pending;
  longint gear_error;
  longint gear_word;
  int unsigned gear_kp;
  int unsigned gear_checks;
  real record_phase[$];
  real record_linear[$];
  longint record_word[$];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2.0) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(string message);
    errors++;
    $error("%s: %s (cycle %0d)", test_name, message, cycle);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  // output monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (freq_valid) begin
        words_seen++;
        word_arrived  = 1;
        previous_word = observed_word;
        observed_word = longint'(freq);
        if (expected_words.size() == 0) begin
          fail($sformatf("frequency word %0d with none expected", freq));
        end else begin
          longint expected;
          expected = expected_words.pop_front();
          if (longint'(freq) != expected)
            fail($sformatf("frequency word %0d, expected %0d", freq, expected));
        end
        if (magnitude(longint'(freq)) > model.limit())
          fail($sformatf("frequency word %0d beyond the limit %0d", freq, model.limit()));
      end
      if (lock_change) lock_pulses++;
      if (realign) realign_pulses++;
    end
  end

  // levels after the previous event has settled
  task automatic check_levels();
    if (locked !== model.locked())
      fail($sformatf("locked_o %b, expected %b", locked, model.locked()));
    if (holdover !== model.holdover)
      fail($sformatf("holdover_o %b, expected %b", holdover, model.holdover));
    if (lock_pulses != model.loop.lock_changes)
      fail($sformatf("%0d lock_change_o pulses, expected %0d", lock_pulses, model.loop.lock_changes
           ));
    if (realign_pulses != model.realigns)
      fail($sformatf("%0d realign_o pulses, expected %0d", realign_pulses, model.realigns));
    if (global_ctl.enable && model.phase_error_known && longint'(phase_error) != model.phase_error)
      fail($sformatf("phase_error_o %0d, expected %0d", phase_error, model.phase_error));
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Bumpless gear change: Y moves only by the terms of the gains in force at the next update. The
  // change took its new P with the shift scaled to its own interval, and the next update may
  // scale the same gains for another interval.
  task automatic check_gear_change(longint error_before, longint word_before, longint error_after,
                                   longint word_after, int unsigned kp_before, int unsigned kp,
                                   int unsigned ki);
    longint allowed;
    longint moved;
    allowed = magnitude((error_after >>> kp) - (error_before >>> kp_before)) +
        magnitude(error_after >>> ki) + 2;
    moved = magnitude(word_after - word_before);
    gear_checks++;
    if (moved > allowed)
      fail($sformatf("output stepped by %0d at a gear change, at most %0d", moved, allowed));
  endtask

  // events
  task automatic send_tick();
    longint word;
    bit issued;
    bit fresh_before;
    bit holdover_before;
    bit lock_before;
    bit step_before;
    check_levels();
    fresh_before = model.fresh && !model.step_seen;
    holdover_before = model.holdover;
    lock_before = model.locked();
    step_before = model.step_seen;
    issued = model.tick(word);
    if (issued) expected_words.push_back(word);
    if (trace)
      $display(
          "%0d: tick, word %0d, locked %b, holdover %b", cycle, word, model.locked(), model.holdover
      );
    word_arrived = 0;
    tick = 1'b1;
    @(negedge clk);
    tick = 1'b0;
    idle(SettleCycles);
    if (expected_words.size() != 0) begin
      fail($sformatf("no frequency word within %0d cycles of a tick", SettleCycles));
      expected_words.delete();
    end
    if (!issued && word_arrived) fail("frequency word while the servo is disabled");

    // one update per fresh measurement, holding in between
    if (issued && word_arrived && !fresh_before && (holdover_before || !model.holdover)
        && !model.proportional_dropped && observed_word != previous_word && words_seen > 1)
      fail($sformatf(
           "output moved from %0d to %0d without a fresh measurement", previous_word, observed_word
           ));

    // the update after a change of lock by the counts continues without a step
    if (issued && word_arrived && fresh_before && !step_before) begin
      if (gear_pending && !model.loop.sat_high && !model.loop.sat_low)
        check_gear_change(gear_error, gear_word, model.phase_error, observed_word, gear_kp,
                          model.last_kp, model.last_ki);
      gear_pending = model.locked() != lock_before && model.gear_applied &&
          magnitude(model.integ()) < model.limit();
      gear_error = model.phase_error;
      gear_word = observed_word;
      gear_kp = model.gear_kp;
    end else if (model.holdover || step_before || !issued) begin
      gear_pending = 0;
    end
    tick_count++;
  endtask

  function automatic bmcr_meas_t make_meas(longint error_units);
    bmcr_meas_t meas;
    due_time += (64'd125_000 << FracW) + 64'($urandom_range(0, 65535));
    meas.stream = global_ctl.ref_select;
    meas.period = meas_period_own ? meas_period : period;
    meas.due = due_time;
    meas.departure = bmcr_time_t'(due_time + latency_units(global_ctl) + error_units);
    meas.overshoot = '0;
    return meas;
  endfunction

  task automatic send_meas(longint error_units);
    bmcr_meas_t meas;
    check_levels();
    meas = make_meas(error_units);
    void'(model.measure(meas));
    if (trace)
      $display("%0d: measurement E %0d, locked %b", cycle, model.phase_error, model.locked());
    ref_meas = meas;
    ref_meas_valid = 1'b1;
    @(negedge clk);
    ref_meas_valid = 1'b0;
    ref_meas = bmcr_meas_t'({$urandom, $urandom, $urandom, $urandom, $urandom});

    // taken within 8 cycles
    idle(MeasLimit);
    if (global_ctl.enable && (longint'(phase_error) != model.phase_error
                              || realign_pulses != model.realigns))
      fail($sformatf(
           "measurement not taken within %0d cycles: phase_error_o %0d, expected %0d, %0d realign_o pulses, expected %0d",
           MeasLimit,
           phase_error,
           model.phase_error,
           realign_pulses,
           model.realigns
           ));
    idle(SettleCycles - MeasLimit);
  endtask

  task automatic send_step();
    check_levels();
    model.step();
    if (trace) $display("%0d: step", cycle);
    step = 1'b1;
    @(negedge clk);
    step = 1'b0;
    idle(SettleCycles);
  endtask

  task automatic send_ref_change();
    check_levels();
    model.ref_change();
    if (trace) $display("%0d: reference change", cycle);
    ref_change = 1'b1;
    @(negedge clk);
    ref_change = 1'b0;
    idle(SettleCycles);
  endtask

  task automatic set_enable(bit value);
    check_levels();
    global_ctl.enable = value;
    model.set_global(global_ctl);
    if (trace) $display("%0d: enable %b", cycle, value);

    // the phase error of measurements while disabled is left open
    model.phase_error_known = 0;
    gear_pending = 0;
    words_seen = 0;
    observed_word = 0;
    previous_word = 0;
    idle(SettleCycles);
  endtask

  task automatic set_loop(bmcr_loop_ctl_t value);
    check_levels();
    loop_ctl = value;
    model.loop_ctl = value;
    idle(SettleCycles);
  endtask

  // one tick interval of the closed loop
  task automatic run_interval(bit measure_now);
    longint error_units;
    real noise;
    idle(MeasOffset);
    if (measure_now) begin
      noise = 0.0;
      if (noise_units > 0.0) noise = noise_units * ($itor($urandom_range(0, 2000)) / 1000.0 - 1.0);
      error_units = longint'(plant_phase + noise);
      send_meas(error_units);

      // the scheduler aligns the reference again
      if (realign_pulses > realign_seen) begin
        realign_seen = realign_pulses;
        plant_phase  = wrap_frame(plant_phase);
      end

      linear_integ += linear_ki * linear_phase;
      linear_out = linear_integ + linear_kp * linear_phase;
      record_phase.push_back(plant_phase);
      record_linear.push_back(linear_phase);
    end
    idle(TickCycles - MeasOffset - 2 * SettleCycles - 4);
    send_tick();
    if (measure_now) record_word.push_back(observed_word);
    plant_freq += plant_ramp;
    plant_phase -= PhaseGain * ($itor(observed_word) + plant_freq);
    linear_phase -= PhaseGain * (linear_out + plant_freq);
  endtask

  function automatic real wrap_frame(real value);
    real frame;
    frame = $itor(period >> frames_log2(stream_ctl[global_ctl.ref_select].rate));
    while (value > frame / 2.0) value -= frame;
    while (value < -frame / 2.0) value += frame;
    return value;
  endfunction

  task automatic run_ticks(int unsigned ticks);
    repeat (ticks) run_interval((tick_count % meas_every) == meas_every - 1);
  endtask

  // register reset values
  function automatic bmcr_loop_ctl_t default_loop();
    bmcr_loop_ctl_t value;
    value = '0;
    value.acq_kp_shift = 2;
    value.acq_ki_shift = 5;
    value.trk_kp_shift = 4;
    value.trk_ki_shift = 9;
    value.lock_threshold = 32'd3_276_800;
    value.unlock_threshold = 32'd32_768_000;
    value.lock_count = 8'd16;
    value.holdover_ticks = 16'd80;
    value.freq_limit = 32'd4_294_967;
    value.rate_kp_shift = 6;
    value.rate_ki_shift = 13;
    value.fill_kp_shift = 6'sd0;
    value.fill_ki_shift = -6'sd2;
    value.fill_limit = 32'd655_360_000;
    return value;
  endfunction

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    model = new();
    model.global_ctl = global_ctl;
    model.loop_ctl = loop_ctl;
    model.period = period;
    model.ref_rate = stream_ctl[global_ctl.ref_select].rate;
    expected_words.delete();
    lock_pulses = 0;
    realign_pulses = 0;
    realign_seen = 0;
    gear_pending = 0;
    words_seen = 0;
    observed_word = 0;
    previous_word = 0;
    idle(cycles);
    rst_n = 1'b1;
  endtask

  task automatic reset_plant(real phase, real freq_offset);
    plant_phase  = phase;
    plant_freq   = freq_offset;
    plant_ramp   = 0.0;
    linear_phase = phase;
    linear_integ = 0.0;
    linear_out   = 0.0;
    tick_count   = 0;
    record_phase.delete();
    record_linear.delete();
    record_word.delete();
  endtask

  task automatic start(int unsigned reset_cycles);
    global_ctl = '0;
    global_ctl.codec_latency_ns = 32'($urandom_range(0, 4000)) - 32'sd2000;
    global_ctl.ref_select = StreamW'($urandom_range(0, NumStreams - 1));
    for (int s = 0; s < NumStreams; s++) begin
      stream_ctl[s] = '0;
      stream_ctl[s].enable = 1'b1;
      stream_ctl[s].channels = 5'd2;
      stream_ctl[s].rate = Rate48k;
    end
    loop_ctl = default_loop();
    period = NominalPeriod;
    meas_period_own = 1'b0;
    tick = 1'b0;
    step = 1'b0;
    ref_change = 1'b0;
    ref_meas_valid = 1'b0;
    ref_meas = '0;
    due_time = {$urandom, $urandom};
    meas_every = 1;
    noise_units = 0.0;
    reset_plant(0.0, 0.0);
    apply_reset(reset_cycles);
    idle(4);
    set_enable(1'b1);
  endtask

  function automatic void check_within(string what, real seen, real expected, real tolerance);
    real low;
    real high;
    low  = expected - tolerance;
    high = expected + tolerance;
    $display("%s: %s %.4g, theory %.4g, tolerance %.3g", test_name, what, seen, expected,
             tolerance);
    if (seen < low || seen > high)
      fail($sformatf("%s %.4g outside %.4g +/- %.3g", what, seen, expected, tolerance));
  endfunction

  // closed loop from a phase step, a frequency step or a ramp, against theory
  task automatic loop_response(string kind, real phase0, real freq_step, real ramp,
                               int unsigned every, int unsigned kp, int unsigned ki,
                               int unsigned ticks);
    bmcr_loop_ctl_t value;
    response_t theory;
    response_t seen;
    real amplitude;
    real band;
    real deviation;
    real quantum;
    value = default_loop();
    value.acq_kp_shift = ShiftW'(kp);
    value.trk_kp_shift = ShiftW'(kp);
    value.acq_ki_shift = ShiftW'(ki);
    value.trk_ki_shift = ShiftW'(ki);
    set_loop(value);
    meas_every = every;

    // the servo scales the registers' shifts to the measurement interval
    kp = model.proportional_shift(kp, model.interval_shift(every));
    ki = model.integral_shift(ki, model.interval_shift(every));
    linear_kp  = 2.0 ** (-$itor(kp));
    linear_ki  = 2.0 ** (-$itor(ki));

    // equilibrium from a restarted servo, then the disturbance
    set_enable(1'b0);
    set_enable(1'b1);
    reset_plant(phase0, freq_step);
    plant_ramp = ramp;
    run_ticks(ticks);

    // amplitude of the disturbance in E units and the band of settling
    amplitude = (phase0 > 0.0) ? phase0 : -phase0;
    if (freq_step != 0.0 || ramp != 0.0) begin
      theory = continuous_response(PhaseGain, phase0, freq_step, ramp, kp, ki, every, ticks, 0.0);
      amplitude = theory.peak;
    end
    band = 0.05 * amplitude;
    quantum = 2.0 ** $itor(ki) * $itor(every) + 2.0 ** $itor(kp);
    theory = continuous_response(PhaseGain, phase0, freq_step, ramp, kp, ki, every, ticks, band);
    seen = measured_response(record_phase, every, band + quantum);
    $display("%s: %s, natural frequency %.4g rad/s, damping %.4g, measurement every %0d ticks",
             test_name, kind, theory.natural / 125e-6, theory.damping, every);

    // The continuous loop holds only while g x Kp per update is small. Beyond 0.25, as the reset
    // acquisition gains scaled to 1 ms packets give, the peak and settling are those of the
    // sampled linear loop.
    if (PhaseGain * $itor(every) * linear_kp > 0.25) begin
      theory = measured_response(record_linear, every, band);
      $display("%s: g x Kp %.3g per update, peak and settling taken from the sampled linear loop",
               test_name, PhaseGain * $itor(every) * linear_kp);
    end

    // sampled linear loop of the same gains
    deviation = 0.0;
    foreach (record_phase[k]) begin
      real gap;
      gap = record_phase[k] - record_linear[k];
      if (gap < 0.0) gap = -gap;
      if (gap > deviation) deviation = gap;
    end
    check_within("largest deviation from the sampled linear loop", deviation, 0.0,
                 0.005 * amplitude + 2.0 * quantum);

    // continuous loop: peak, settling and steady state
    check_within("peak error", seen.peak, theory.peak, 0.10 * theory.peak + quantum);
    if (ramp == 0.0)
      check_within("settling time to 5 percent (ticks)", $itor(seen.settle_tick), $itor(
                   theory.settle_tick), 0.15 * $itor(theory.settle_tick) + 2.0 * every);
    check_within("steady-state error", seen.final_mean, theory.final_mean,
                 0.05 * (theory.final_mean > 0 ? theory.final_mean : -theory.final_mean) + quantum);
  endtask

  // tests
  task automatic test_phase();
    start(5);
    loop_response("phase step of 2 us", 2000.0 * 65536.0, 0.0, 0.0, 1, 7, 15, 1500);
    loop_response("phase step of -1 us", -1000.0 * 65536.0, 0.0, 0.0, 1, 6, 13, 800);
  endtask

  task automatic test_freq();
    real peak;
    start(5);
    loop_response("frequency step of 100 ppm", 0.0, -100.0 * PpmUnits, 0.0, 1, 7, 15, 2000);
    loop_response("frequency step of -100 ppm", 0.0, 100.0 * PpmUnits, 0.0, 1, 8, 15, 2400);

    // after lock a 100 ppm step stays inside 100 ns at the reset tracking gains
    loop_response("frequency step of 100 ppm, tracking gains", 0.0, -100.0 * PpmUnits, 0.0, 1, 4, 9,
                  800);
    peak = 0.0;
    foreach (record_phase[k]) begin
      if (record_phase[k] > peak) peak = record_phase[k];
      if (-record_phase[k] > peak) peak = -record_phase[k];
    end
    $display("%s: peak phase error %.1f ns at the tracking gains, target 100 ns", test_name,
             peak / 65536.0);
    if (peak > 100.0 * 65536.0)
      fail($sformatf("peak phase error %.1f ns beyond 100 ns", peak / 65536.0));
  endtask

  task automatic test_ramp();
    start(5);
    loop_response("frequency ramp", 0.0, 0.0, 100.0, 1, 7, 15, 2400);
  endtask

  task automatic test_1ms();
    start(5);
    loop_response("frequency step of 100 ppm at 1 ms", 0.0, -100.0 * PpmUnits, 0.0, 8, 7, 12, 4000);
    loop_response("phase step of 1 us at 1 ms", 1000.0 * 65536.0, 0.0, 0.0, 8, 7, 12, 4000);
    loop_response("frequency step of 100 ppm at 1 ms, reset acquisition gains", 0.0,
                  -100.0 * PpmUnits, 0.0, 8, 2, 5, 2000);
  endtask

  // closed loop until the lock has held for 200 ticks
  task automatic run_until_locked(int unsigned ticks_limit);
    int unsigned held;
    held = 0;
    for (int unsigned k = 0; k < ticks_limit && held < 200; k++) begin
      run_ticks(1);
      held = model.locked() ? held + 1 : 0;
    end
    if (held < 200) fail($sformatf("no steady lock within %0d ticks", ticks_limit));
  endtask

  // one measurement of a given error, then a tick
  task automatic open_update(longint error_units);
    idle(MeasOffset);
    send_meas(error_units);
    idle(8);
    send_tick();
  endtask

  task automatic expect_lock(bit value, string where);
    if (model.locked() != value)
      fail($sformatf("model lock %b after %s, expected %b", model.locked(), where, value));
  endtask

  task automatic test_lock();
    bmcr_loop_ctl_t value;
    longint error_before;
    longint word_before;
    bit was_locked;
    start(5);

    // thresholds and run lengths, open loop
    value = default_loop();
    value.lock_threshold = 32'd1000;
    value.unlock_threshold = 32'd5000;
    value.lock_count = 8'd4;
    set_loop(value);
    open_update(1000);
    open_update(-1000);
    open_update(999);
    open_update(1001);
    expect_lock(0, "a run broken by an error between the thresholds");
    open_update(0);
    open_update(-1);
    open_update(1000);
    expect_lock(0, "three good errors");
    open_update(-1000);
    expect_lock(1, "four good errors");
    open_update(5001);
    open_update(-5001);
    open_update(5001);
    open_update(5000);
    open_update(5001);
    open_update(-5001);
    open_update(5001);
    expect_lock(1, "a bad run broken by an error at the unlock threshold");
    open_update(-70000);
    expect_lock(0, "four bad errors");
    open_update(2000);
    open_update(1000);
    open_update(1000);
    open_update(1000);
    open_update(1001);
    expect_lock(0, "a good run broken by an error above the lock threshold");

    // closed loop at the reset gains: lock, then unlock on a phase step
    set_enable(1'b0);
    set_enable(1'b1);
    set_loop(default_loop());
    reset_plant(0.0, -20.0 * PpmUnits);
    run_until_locked(8000);
    plant_phase += 5000.0 * 65536.0;
    for (int k = 0; k < 100 && model.locked(); k++) run_ticks(1);
    expect_lock(0, "a phase step of 5 us");

    // the output is at its clamp at the unlock, so the integrator keeps its value and the next
    // word stays at the clamp
    if (model.gear_applied) fail("the unlock at the clamped output took the gear-change sum");
    if (observed_word != model.limit())
      fail($sformatf("word %0d at the unlock, expected the limit %0d", observed_word,
                     model.limit()));
    if (model.integ() <= -model.limit())
      fail($sformatf("integrator %0d at the negative limit after the unlock", model.integ()));
    run_ticks(1);
    if (observed_word != model.limit())
      fail($sformatf("word %0d after the unlock, expected the limit %0d", observed_word,
                     model.limit()));
    run_until_locked(8000);
    if (gear_checks < 2) fail($sformatf("only %0d gear changes checked", gear_checks));
  endtask

  // lock from a synthesizer 100 ppm off at the reset acquisition gains within 20 ms, over
  // starting errors across the half frame of both signs
  task automatic test_lock_time(int unsigned every);
    localparam int unsigned Points = 20;
    localparam int unsigned TargetTicks = 160;
    longint half;
    int unsigned lock_tick;
    int unsigned lock_ticks[$];
    real start_phase;
    real offset;
    start(5);
    noise_units = 1.3 * 65536.0;
    half = longint'(period >> 1);
    for (int sign = 0; sign < 2; sign++) begin
      offset = (sign == 0) ? 100.0 * PpmUnits : -100.0 * PpmUnits;
      for (int point = 0; point <= Points; point++) begin
        start_phase = $itor(half) * (2.0 * $itor(point) / $itor(Points) - 1.0);
        set_enable(1'b0);
        set_enable(1'b1);
        reset_plant(start_phase, offset);
        meas_every = every;
        lock_tick = 0;
        for (int k = 0; k < 4 * TargetTicks && lock_tick == 0; k++) begin
          run_ticks(1);
          if (locked === 1'b1) lock_tick = tick_count;
        end
        if (lock_tick == 0 || lock_tick > TargetTicks)
          fail($sformatf(
               "lock from %.0f ns at %.0f ppm took %0d ticks (0 = none in %0d), beyond 20 ms",
               start_phase / 65536.0,
               offset / PpmUnits,
               lock_tick,
               4 * TargetTicks
               ));
        lock_ticks.push_back(lock_tick);

        // after lock every sample leaves within 100 ns
        for (int k = 0; k < 80 && lock_tick != 0; k++) begin
          run_ticks(1);
          if (magnitude(model.phase_error) > 100 * 65536 || locked !== 1'b1) begin
            fail($sformatf(
                 "phase error %.1f ns, locked_o %b, %0d ticks after lock",
                 $itor(
                     model.phase_error
                 ) / 65536.0,
                 locked,
                 k + 1
                 ));
            break;
          end
        end
      end
    end
    lock_ticks.sort();
    $display(
        "%s: measurement every %0d ticks, lock after %0d to %0d ticks, median %0d, from 100 ppm over %0d starts, %.2f ms worst, target %0d ticks (20 ms)",
        test_name, every, lock_ticks[0], lock_ticks[$], lock_ticks[lock_ticks.size()/2],
        lock_ticks.size(), $itor(lock_ticks[$]) * 0.125, TargetTicks);
  endtask

  // a tick without a measurement, open loop
  task automatic idle_tick();
    idle(MeasOffset + MeasLimit + 8);
    send_tick();
  endtask

  // one measurement, then ticks without one
  task automatic sparse_update(longint error_units, int unsigned gap);
    open_update(error_units);
    repeat (gap) idle_tick();
  endtask

  // lock qualified over ticks: runs grow at every tick, lock and unlock only at an error of the
  // run's own kind
  task automatic test_lock_ticks();
    bmcr_loop_ctl_t value;
    start(5);
    value = default_loop();
    value.lock_threshold = 32'd1000;
    value.unlock_threshold = 32'd5000;
    value.lock_count = 8'd16;
    value.holdover_ticks = 16'd200;
    set_loop(value);

    // 1 ms packets: good errors at ticks 0, 8 and 16, lock at the third
    sparse_update(100, 7);
    sparse_update(-100, 7);
    expect_lock(0, "two good errors eight ticks apart");
    sparse_update(0, 7);
    expect_lock(1, "a good run of 17 ticks at the third good error");

    // bad errors: the run grows between them, unlock at the third
    sparse_update(6000, 7);
    sparse_update(-6000, 7);
    expect_lock(1, "a bad run of 16 ticks ending without a bad error");
    sparse_update(6000, 7);
    expect_lock(0, "a bad run of 17 ticks at the third bad error");

    // an error between the thresholds ends the run, and idle ticks after it extend nothing
    sparse_update(500, 7);
    sparse_update(3000, 20);
    sparse_update(500, 7);
    sparse_update(500, 7);
    expect_lock(0, "a good run of 16 ticks after a break, at no good error yet");
    sparse_update(500, 0);
    expect_lock(1, "a good run of 17 ticks after a break");

    // a long gap extends the run, the first bad error after it unlocks
    sparse_update(9000, 20);
    expect_lock(1, "one bad error");
    sparse_update(9000, 0);
    expect_lock(0, "a bad run of 22 ticks");

    // a step clears the runs, and its tick discards the measurement
    sparse_update(200, 7);
    sparse_update(200, 5);
    send_step();
    sparse_update(200, 7);
    sparse_update(200, 7);
    sparse_update(200, 7);
    expect_lock(0, "a good run of 16 ticks after a step, at no good error yet");
    sparse_update(200, 0);
    expect_lock(1, "a good run of 17 ticks after a step");

    // holdover ends the runs, and the runs saturate at 255 ticks
    value.holdover_ticks = 16'd40;
    set_loop(value);
    sparse_update(9000, 300);
    expect_lock(0, "holdover after a bad error");
    sparse_update(200, 0);
    expect_lock(0, "one good error after holdover");
    sparse_update(200, 300);
    sparse_update(200, 0);
    expect_lock(0, "a good error after a good run ended by holdover");
    sparse_update(200, 13);
    sparse_update(200, 0);
    expect_lock(1, "a good run of 16 ticks after holdover");

    // a run of 256 ticks that wrapped instead of saturating would not reach 16
    value.holdover_ticks = 16'd400;
    set_loop(value);
    sparse_update(9000, 254);
    sparse_update(9000, 0);
    expect_lock(0, "a bad run saturated at 255 ticks");
    sparse_update(200, 254);
    sparse_update(200, 0);
    expect_lock(1, "a good run saturated at 255 ticks");

    // one tick and 255 ticks
    value.holdover_ticks = 16'd400;
    value.lock_count = 8'd1;
    set_loop(value);
    sparse_update(9000, 3);
    expect_lock(0, "a bad error at a run length of one");
    sparse_update(0, 3);
    expect_lock(1, "a good error at a run length of one");
    value.lock_count = 8'd255;
    set_loop(value);
    sparse_update(9000, 100);
    sparse_update(9000, 150);
    sparse_update(9000, 0);
    sparse_update(9000, 0);
    expect_lock(1, "a bad run of 254 ticks");
    sparse_update(9000, 0);
    expect_lock(0, "a bad run of 255 ticks");
  endtask

  task automatic holdover_run(int unsigned ticks_limit);
    bmcr_loop_ctl_t value;
    longint held;
    longint word_before;
    value = default_loop();
    value.holdover_ticks = 16'(ticks_limit);
    set_loop(value);
    plant_freq = -10.0 * PpmUnits;
    run_until_locked(8000);
    word_before = observed_word;

    // No measurements: the first tick holds I + P, the second, overdue by half an interval at
    // one measurement a tick, issues the integrator alone, and holdover comes at exactly the limit.
    for (int unsigned k = 1; k <= ticks_limit + 40; k++) begin
      run_interval(1'b0);
      if (k == 1 && ticks_limit > 1 && observed_word != word_before)
        fail($sformatf("word %0d at the first tick without a measurement, expected %0d held",
                       observed_word, word_before));
      if (k == 2 && ticks_limit > 2 && observed_word != model.integ())
        fail($sformatf("word %0d at the second tick without a measurement, integrator %0d",
                       observed_word, model.integ()));
      if (k == ticks_limit - 1 && model.holdover) fail("holdover one tick early");
      if (k == ticks_limit) begin
        if (!model.holdover) fail("no holdover at the limit");
        held = observed_word;
        if (held != model.integ())
          fail($sformatf("holdover word %0d, integrator %0d", held, model.integ()));
      end
      if (k > ticks_limit && observed_word != held)
        fail($sformatf("holdover word moved from %0d to %0d", held, observed_word));
    end
    check_levels();
    if (holdover !== 1'b1 || locked !== 1'b0) fail("holdover_o low or locked_o high in holdover");

    // measurements again
    run_ticks(1);
    if (model.holdover) fail("holdover kept after a fresh measurement");
    run_ticks(800);
  endtask

  task automatic test_holdover();
    start(5);
    holdover_run(20);
    holdover_run(80);
    holdover_run(1);
  endtask

  task automatic test_step();
    longint word_before;
    start(5);
    plant_freq = 30.0 * PpmUnits;
    run_until_locked(8000);
    for (int n = 0; n < 6; n++) begin
      word_before = observed_word;
      idle(MeasOffset);
      send_step();
      if (n % 2 == 1) send_meas(longint'(plant_phase));
      idle(8);
      send_tick();
      if (observed_word != word_before)
        fail($sformatf("word %0d after a step, expected the held %0d", observed_word, word_before));
      if (model.locked()) fail("lock kept over a step");
      plant_phase -= PhaseGain * ($itor(observed_word) + plant_freq);
      linear_phase = plant_phase;
      run_ticks(40 + $urandom_range(0, 200));
    end
    run_ticks(600);
  endtask

  // a measurement taken before a change of reference starts no run after it, so the lock needs
  // LOCK_COUNT good errors measured after the change
  task automatic test_ref_change();
    bmcr_loop_ctl_t value;
    start(5);
    value = default_loop();
    value.lock_threshold = 32'd1000;
    value.unlock_threshold = 32'd5000;
    value.lock_count = 8'd4;
    value.holdover_ticks = 16'd200;
    set_loop(value);
    repeat (4) open_update(100);
    expect_lock(1, "four good errors");

    // the fresh measurement is still waiting for its tick at the change
    idle(MeasOffset);
    send_meas(100);
    idle(8);
    send_ref_change();
    expect_lock(0, "a change of reference");
    repeat (3) idle_tick();
    open_update(100);
    expect_lock(0, "the first good error after the change, with a measurement before it");
    repeat (2) open_update(-100);
    expect_lock(0, "three good errors after the change");
    open_update(100);
    expect_lock(1, "four good errors after the change");

    // the same with the change during the tick interval before any measurement
    send_ref_change();
    repeat (3) open_update(100);
    expect_lock(0, "three good errors after the second change");
    open_update(100);
    expect_lock(1, "four good errors after the second change");
  endtask

  task automatic test_realign();
    longint half;
    bmcr_loop_ctl_t value;
    bmcr_rate_e rates[3];
    int unsigned realigns_before;
    rates[0] = Rate48k;
    rates[1] = Rate96k;
    rates[2] = Rate192k;
    start(5);
    value = default_loop();
    value.lock_threshold = 32'hffff_fff0;
    value.unlock_threshold = 32'hffff_fff8;
    value.lock_count = 8'd3;
    set_loop(value);
    foreach (rates[r]) begin
      set_enable(1'b0);
      for (int s = 0; s < NumStreams; s++) stream_ctl[s].rate = rates[r];
      model.ref_rate = rates[r];
      period = NominalPeriod + 32'($urandom_range(0, 20000)) - 32'd10000;
      model.period = period;
      set_enable(1'b1);
      half = longint'(period >> (1 + frames_log2(rates[r])));

      // unlocked: beyond half a frame realigns and is discarded
      realigns_before = model.realigns;
      open_update(half);
      open_update(-half);
      if (model.realigns != realigns_before) fail("realign at exactly half a frame");
      open_update(half + 1);
      open_update(-half - 1);
      open_update(64'sh7fff_ffff_ffff);
      if (model.realigns != realigns_before + 3) fail("no realign beyond half a frame");
      if (model.locked()) fail("discarded errors counted towards lock");

      // a realignment ends the run, so lock takes three good errors after it
      open_update(0);
      open_update(0);
      expect_lock(0, "two good errors after a realignment");
      open_update(0);
      expect_lock(1, "three good errors after a realignment");

      // locked: used and no realign
      open_update(half + 1000);
      open_update(-half * 3);
      if (model.realigns != realigns_before + 3) fail("realign while locked");
    end

    // The bound is half a frame of the period that the measurement carries (20,833 and 21,000 ns
    // here), whatever period_i shows. An error between the two bounds is kept when the
    // measurement carries the longer period and discarded when it carries the shorter one.
    foreach (rates[r]) begin
      longint short_half;
      longint long_half;
      longint between;
      for (int round = 0; round < 2; round++) begin
        set_enable(1'b0);
        for (int s = 0; s < NumStreams; s++) stream_ctl[s].rate = rates[r];
        model.ref_rate = rates[r];
        period = round == 0 ? NominalPeriod : LongPeriod;
        model.period = period;
        meas_period = round == 0 ? LongPeriod : NominalPeriod;
        meas_period_own = 1'b1;
        set_enable(1'b1);
        short_half = longint'(NominalPeriod >> (1 + frames_log2(rates[r])));
        long_half = longint'(LongPeriod >> (1 + frames_log2(rates[r])));
        between = (short_half + long_half) / 2;
        realigns_before = model.realigns;
        open_update(between);
        open_update(-between);
        if (round == 0 && model.realigns != realigns_before)
          fail($sformatf("an error of %0d realigned with a measurement of period %0d", between,
                         meas_period));
        if (round == 1 && model.realigns != realigns_before + 2)
          fail($sformatf("an error of %0d was kept with a measurement of period %0d", between,
                         meas_period));
      end
      meas_period_own = 1'b0;
      period = NominalPeriod;
      model.period = period;
    end
  endtask

  task automatic test_clamp();
    bmcr_loop_ctl_t value;
    longint limit;
    real plant_sign[2];
    longint largest_word;
    plant_sign[0] = -1.0;
    plant_sign[1] = 1.0;
    start(5);
    value = default_loop();
    value.freq_limit = 32'd214_748;
    value.holdover_ticks = 16'd10;
    set_loop(value);
    limit = 214_748;
    foreach (plant_sign[i]) begin
      // an offset the clamp cannot follow, then a holdover shows the integrator
      reset_plant(0.0, plant_sign[i] * 100.0 * PpmUnits);
      largest_word = 0;
      for (int k = 0; k < 3000; k++) begin
        run_ticks(1);
        if (magnitude(observed_word) > largest_word) largest_word = magnitude(observed_word);
      end
      if (largest_word != limit)
        fail($sformatf("largest word %0d, the limit is %0d", largest_word, limit));
      if (model.realigns == 0) fail("no realignment with the offset beyond the limit");
      for (int k = 0; k < 12; k++) run_interval(1'b0);
      if (!model.holdover) fail("no holdover after 10 idle ticks");
      if (magnitude(observed_word) > limit || magnitude(model.integ()) > limit)
        fail($sformatf("integrator %0d beyond the limit", observed_word));

      // back in range: anti-windup lets the loop recover
      plant_freq  = plant_sign[i] * 30.0 * PpmUnits;
      plant_phase = 0.0;
      run_until_locked(8000);
    end

    // saturated errors while locked and a lower limit at run time
    open_update(64'sh1_0000_0000);
    open_update(-64'sh1_0000_0000);
    value.freq_limit = 32'd100_000;
    set_loop(value);
    open_update(64'sh7fff_ffff);
    open_update(-64'sh7fff_ffff);
    open_update(-64'sh8000_0000);
    value.freq_limit = 32'h7fff_ffff;
    set_loop(value);
    for (int k = 0; k < 20; k++) open_update(-64'sh1_0000_0000);
  endtask

  task automatic test_enable();
    start(5);
    plant_freq = -40.0 * PpmUnits;
    run_until_locked(8000);
    set_enable(1'b0);
    if (locked !== 1'b0) fail("locked_o high with the enable low");
    for (int k = 0; k < 30; k++) run_interval(1'b1);
    send_step();
    send_ref_change();
    send_tick();
    check_levels();
    if (locked !== 1'b0 || holdover !== 1'b0) fail("lock or holdover with the enable low");

    // a measurement while disabled is not used after the enable, with or without a tick between
    idle(MeasOffset);
    send_meas(5_000_000);
    set_enable(1'b1);
    send_tick();
    if (observed_word != 0)
      fail($sformatf("first word %0d after the enable, expected 0", observed_word));
    set_enable(1'b0);
    send_meas(-7_000_000);
    send_tick();
    set_enable(1'b1);
    send_tick();
    if (observed_word != 0)
      fail($sformatf(
           "first word %0d after a measurement and a tick while disabled, expected 0", observed_word
           ));
    reset_plant(0.0, -40.0 * PpmUnits);
    run_until_locked(8000);
    send_ref_change();
    if (model.locked()) fail("lock kept over a change of reference");
    run_ticks(300);
  endtask

  task automatic test_reset();
    bmcr_meas_t meas;
    start(5);
    plant_freq = 25.0 * PpmUnits;
    run_ticks(500);

    // reset between a measurement and its tick
    idle(MeasOffset);
    send_meas(longint'(plant_phase));
    apply_reset(3 + $urandom_range(0, 5));
    model.set_global(global_ctl);

    // a measurement in the first cycle after the reset
    meas = make_meas(123_456);
    void'(model.measure(meas));
    ref_meas = meas;
    ref_meas_valid = 1'b1;
    @(negedge clk);
    ref_meas_valid = 1'b0;
    idle(SettleCycles);
    send_tick();
    if (observed_word == 0) fail("the measurement of the first cycle after reset was lost");
    reset_plant(0.0, 25.0 * PpmUnits);
    run_until_locked(8000);

    // a tick in the first cycle after a reset
    apply_reset(4);
    model.set_global(global_ctl);
    send_tick();
    if (words_seen != 1) fail("no word for a tick in the first cycle after reset");
  endtask

  task automatic test_random();
    bmcr_loop_ctl_t value;
    int unsigned dropout;
    start(5);
    noise_units = 2000.0 * $itor($urandom_range(1, 50));
    for (int round = 0; round < 6; round++) begin
      value = default_loop();
      value.acq_kp_shift = ShiftW'($urandom_range(5, 9));
      value.acq_ki_shift = ShiftW'(value.acq_kp_shift + $urandom_range(6, 9));
      value.trk_kp_shift = ShiftW'(value.acq_kp_shift + $urandom_range(0, 3));
      value.trk_ki_shift = ShiftW'(value.acq_ki_shift + $urandom_range(0, 6));
      value.lock_threshold = 32'($urandom_range(100_000, 5_000_000));
      value.unlock_threshold = value.lock_threshold + 32'($urandom_range(0, 30_000_000));
      value.lock_count = 8'($urandom_range(1, 24));
      value.holdover_ticks = 16'($urandom_range(3, 100));
      value.freq_limit = 32'($urandom_range(200_000, 8_000_000));
      set_enable(1'b0);
      global_ctl.codec_latency_ns = 32'($urandom_range(0, 4000)) - 32'sd2000;
      stream_ctl[global_ctl.ref_select].rate = bmcr_rate_e'($urandom_range(0, 2));
      model.ref_rate = stream_ctl[global_ctl.ref_select].rate;
      set_loop(value);
      set_enable(1'b1);
      meas_every = $urandom_range(1, 8);
      reset_plant($itor($urandom_range(0, 2000)) * 65536.0 - 1000.0 * 65536.0, $itor(
                  $urandom_range(0, 600)) * PpmUnits - 300.0 * PpmUnits);
      dropout = 0;
      for (int k = 0; k < 2500; k++) begin
        int unsigned dice;
        dice = $urandom_range(0, 2999);
        if (dropout > 0) begin
          dropout--;
          run_interval(1'b0);
        end else if (dice < 8) begin
          dropout = $urandom_range(1, 120);
          run_interval(1'b0);
        end else if (dice < 16) begin
          idle(8);
          send_step();
          run_ticks(1);
        end else if (dice < 22) begin
          idle(8);
          send_ref_change();
          run_ticks(1);
        end else if (dice < 25) begin
          plant_phase += $itor($urandom_range(0, 4000)) * 65536.0 - 2000.0 * 65536.0;
          run_ticks(1);
        end else if (dice < 28) begin
          set_enable(1'b0);
          repeat ($urandom_range(1, 5)) run_interval(1'b0);
          set_enable(1'b1);
          run_ticks(1);
        end else begin
          run_ticks(1);
        end
      end
    end
  endtask

  initial begin
    errors = 0;
    gear_checks = 0;
    cycle = 0;
    max_cycles = 4_000_000;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_servo_phase";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    // each test is a process of its own, so that Verilator compiles it as a function of its own
    case (test_name)
      "unit_servo_phase": fork test_phase(); join
      "unit_servo_freq": fork test_freq(); join
      "unit_servo_ramp": fork test_ramp(); join
      "unit_servo_1ms": fork test_1ms(); join
      "unit_servo_lock": fork test_lock(); join
      "unit_servo_lock_time": fork test_lock_time(1); join
      "unit_servo_lock_time_1ms": fork test_lock_time(8); join
      "unit_servo_lock_ticks": fork test_lock_ticks(); join
      "unit_servo_holdover": fork test_holdover(); join
      "unit_servo_step": fork test_step(); join
      "unit_servo_realign": fork test_realign(); join
      "unit_servo_ref_change": fork test_ref_change(); join
      "unit_servo_clamp": fork test_clamp(); join
      "unit_servo_enable": fork test_enable(); join
      "unit_servo_reset": fork test_reset(); join
      "unit_servo_random": fork test_random(); join
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    idle(SettleCycles);
    check_levels();
    $display("%s: %0d words, %0d lock changes, %0d gear changes checked, %0d realignments",
             test_name, model.words, model.loop.lock_changes, gear_checks, model.realigns);
    if (errors > 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
