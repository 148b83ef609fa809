`timescale 1ns / 1ps

package bmcr_loop_model_pkg;

  import bmcr_pkg::*;

  localparam longint Int32Max = 64'sh0000_0000_7fff_ffff;
  localparam longint Int32Min = -64'sh0000_0000_8000_0000;
  localparam longint RateLimit = 4_294_967;
  localparam int unsigned CountMax = 255;
  localparam int unsigned IdleMax = 65535;
  localparam int unsigned OvershootShift = 10;
  localparam int unsigned OvershootTop = 33;
  localparam int unsigned PeriodShift = 9;
  localparam int unsigned ProductShift = 13;
  localparam int unsigned OffsetW = 48;
  localparam int unsigned TrimShift = 8;

  typedef logic signed [ProdW-1:0] product_t;

  // fixed-point helpers
  function automatic longint sat32(longint value);
    if (value > Int32Max) return Int32Max;
    if (value < Int32Min) return Int32Min;
    return value;
  endfunction

  function automatic longint clamp(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // limit registers above the signed range act as the largest signed value
  function automatic longint limit_of(logic [31:0] field);
    longint value = longint'(field);
    return (value > Int32Max) ? Int32Max : value;
  endfunction

  // sh(v, k) of the fill loop, for k from -32 to 63
  function automatic longint signed_shift(longint value, int amount);
    if (amount >= 0) return value >>> amount;
    if (value == 0) return 0;
    if (-amount >= 32) return (value > 0) ? Int32Max : Int32Min;
    return sat32(sat32(value) <<< (-amount));
  endfunction

  function automatic int unsigned frames_log2(bmcr_rate_e rate);
    case (rate)
      Rate96k:  return 1;
      Rate192k: return 2;
      default:  return 0;
    endcase
  endfunction

  // departure - due - latency, modulo 2^64 and read as signed
  function automatic longint latency_units(bmcr_global_ctl_t global_ctl);
    return longint'($signed(global_ctl.codec_latency_ns)) <<< FracW;
  endfunction

  // a difference modulo 2^48, read as signed
  function automatic longint wrap48(longint value);
    return longint'($signed(value[OffsetW-1:0]));
  endfunction

  // one PI loop: integrator, output, saturation flags and lock counting
  class bmcr_pi_state;
    longint integ;
    longint out;
    bit sat_high;
    bit sat_low;
    int unsigned good_count;
    int unsigned bad_count;
    bit locked;
    int unsigned lock_changes;

    function new();
      clear();
      lock_changes = 0;
    endfunction

    function void set_lock(bit value);
      if (locked != value) begin
        locked = value;
        lock_changes++;
      end
    endfunction

    function void clear();
      integ = 0;
      out = 0;
      sat_high = 0;
      sat_low = 0;
      good_count = 0;
      bad_count = 0;
      set_lock(0);
    endfunction

    function void clear_counts();
      good_count = 0;
      bad_count  = 0;
    endfunction

    // anti-windup, clamps and flags; the servo also holds I while I + P lies beyond the limit
    function void update(longint error, int unsigned kp, int unsigned ki, longint limit,
                         bit hold_beyond = 0);
      longint proportional;
      longint step;
      longint sum;
      proportional = error >>> kp;
      step = error >>> ki;
      if ((sat_high && step > 0) || (sat_low && step < 0)) step = 0;
      if (hold_beyond && ((step > 0 && integ + proportional > limit) ||
                          (step < 0 && integ + proportional < -limit)))
        step = 0;
      integ = clamp(integ + step, limit);
      sum = integ + proportional;
      sat_high = sum > limit;
      sat_low = sum < -limit;
      out = clamp(sum, limit);
    endfunction

    // A good or bad error starts its run at one or extends the run in progress, and lock
    // changes only at an error of the run's own kind. Returns one when the lock changed.
    function bit count(longint error, bmcr_loop_ctl_t loop_ctl);
      longint size;
      bit good;
      bit bad;
      size = magnitude(error);
      good = size <= longint'(loop_ctl.lock_threshold);
      bad = !good && size > longint'(loop_ctl.unlock_threshold);
      if (good) begin
        if (good_count < CountMax) good_count++;
        bad_count = 0;
      end else if (bad) begin
        if (bad_count < CountMax) bad_count++;
        good_count = 0;
      end else begin
        clear_counts();
      end
      if (!locked && good && good_count >= loop_ctl.lock_count) begin
        set_lock(1);
        return 1;
      end
      if (locked && bad && bad_count >= loop_ctl.lock_count) begin
        set_lock(0);
        return 1;
      end
      return 0;
    endfunction

    // the servo's tick without a measurement extends the run in progress
    function void extend();
      if (good_count > 0 && good_count < CountMax) good_count++;
      if (bad_count > 0 && bad_count < CountMax) bad_count++;
    endfunction
  endclass

  // media clock servo
  class bmcr_servo_model;
    bmcr_global_ctl_t global_ctl;
    bmcr_loop_ctl_t loop_ctl;
    bmcr_rate_e ref_rate;
    logic [PeriodW-1:0] period;

    bmcr_pi_state loop;
    bit fresh;
    longint fresh_error;
    int unsigned idle_ticks;
    bit holdover;
    bit step_seen;
    longint phase_error;
    bit phase_error_known;
    int unsigned realigns;
    int unsigned words;
    int unsigned last_kp;
    int unsigned last_ki;
    int unsigned gear_kp;
    bit gear_applied;
    int unsigned last_n;
    bit proportional_dropped;

    function new();
      loop = new();
      global_ctl = '0;
      loop_ctl = '0;
      ref_rate = Rate48k;
      period = '0;
      realigns = 0;
      words = 0;
      phase_error = 0;
      phase_error_known = 0;
      clear();
    endfunction

    function void clear();
      loop.clear();
      fresh = 0;
      fresh_error = 0;
      idle_ticks = 0;
      holdover = 0;
      step_seen = 0;
      last_n = 0;
      proportional_dropped = 0;
    endfunction

    function longint limit();
      return limit_of(loop_ctl.freq_limit);
    endfunction

    function bit locked();
      return loop.locked;
    endfunction

    function longint integ();
      return loop.integ;
    endfunction

    // the enable low holds everything at zero
    function void set_global(bmcr_global_ctl_t value);
      global_ctl = value;
      if (!global_ctl.enable) clear();
    endfunction

    function longint error_of(bmcr_meas_t meas);
      return sat32(longint'(meas.departure) - longint'(meas.due) - latency_units(global_ctl));
    endfunction

    // half a frame of the period that the measurement carries, at the rate of its arrival
    function longint half_frame(bmcr_meas_t meas);
      return longint'(meas.period >> (1 + frames_log2(ref_rate)));
    endfunction

    // returns one when the measurement asks for realignment
    function bit measure(bmcr_meas_t meas);
      longint error;
      if (!global_ctl.enable) return 0;
      error = error_of(meas);
      phase_error = error;
      phase_error_known = 1;
      if (!loop.locked && magnitude(error) > half_frame(meas)) begin
        realigns++;
        loop.clear_counts();
        return 1;
      end
      fresh = 1;
      fresh_error = error;
      return 0;
    endfunction

    function void step();
      if (global_ctl.enable) step_seen = 1;
    endfunction

    function void ref_change();
      if (!global_ctl.enable) return;
      fresh = 0;
      loop.set_lock(0);
      loop.clear_counts();
    endfunction

    // returns one when a word is issued
    function bit tick(output longint word);
      word = 0;
      if (!global_ctl.enable) return 0;

      // step
      if (step_seen) begin
        step_seen = 0;
        fresh = 0;
        loop.clear_counts();
        loop.set_lock(0);
      end

      // update or count
      if (fresh) begin
        proportional_dropped = 0;
        update(fresh_error);
        fresh = 0;
        idle_ticks = 0;
        holdover = 0;
      end else begin
        // a measurement overdue by about half an interval drops the proportional term
        loop.extend();
        proportional_dropped = 0;
        if (interval_shift(idle_ticks + 1) > last_n) begin
          proportional_dropped = loop.out != clamp(loop.integ, limit());
          loop.out = clamp(loop.integ, limit());
        end
        if (idle_ticks < IdleMax) idle_ticks++;
        if (!holdover && idle_ticks >= loop_ctl.holdover_ticks) begin
          holdover = 1;
          loop.set_lock(0);
          loop.clear_counts();
          loop.out = clamp(loop.integ, limit());
        end
      end

      word = loop.out;
      words++;
      return 1;
    endfunction

    // n of an update that comes a number of ticks after the previous one
    function int unsigned interval_shift(int unsigned ticks);
      if (ticks <= 1) return 0;
      if (ticks == 2) return 1;
      if (ticks <= 5) return 2;
      if (ticks <= 11) return 3;
      if (ticks <= 23) return 4;
      return 5;
    endfunction

    function int unsigned proportional_shift(int unsigned register_shift, int unsigned n);
      return (register_shift > n + 1) ? register_shift : n + 1;
    endfunction

    function int unsigned integral_shift(int unsigned register_shift, int unsigned n);
      int reduced;
      reduced = int'(register_shift) - int'(n);
      return (reduced > int'(n) + 2) ? reduced : n + 2;
    endfunction

    // Gains in force scaled by the ticks since the previous update, then lock counting with the
    // bumpless gear change. An unlock takes the sum only when this update's output clamp did not
    // act and the sum lies within the limit, and otherwise keeps the integrator.
    function void update(longint error);
      int unsigned n;
      int unsigned kp_old;
      int unsigned ki;
      int unsigned kp_new;
      longint sum;
      n = interval_shift(idle_ticks + 1);
      last_n = n;
      kp_old = proportional_shift(loop.locked ? loop_ctl.trk_kp_shift : loop_ctl.acq_kp_shift, n);
      ki = integral_shift(loop.locked ? loop_ctl.trk_ki_shift : loop_ctl.acq_ki_shift, n);
      last_kp = kp_old;
      last_ki = ki;
      loop.update(error, kp_old, ki, limit(), 1'b1);
      gear_applied = 0;
      if (loop.count(error, loop_ctl)) begin
        kp_new = proportional_shift(loop.locked ? loop_ctl.trk_kp_shift : loop_ctl.acq_kp_shift, n);
        gear_kp = kp_new;
        sum = loop.integ + (error >>> kp_old) - (error >>> kp_new);
        if (loop.locked) begin
          loop.integ   = clamp(sum, limit());
          gear_applied = 1;
        end else if (!loop.sat_high && !loop.sat_low && sum >= -limit() && sum <= limit()) begin
          loop.integ   = sum;
          gear_applied = 1;
        end
      end
    endfunction
  endclass

  // rate estimator, four streams
  class bmcr_rate_model;
    bmcr_global_ctl_t global_ctl;
    bmcr_stream_ctl_t stream_ctl[NumStreams];
    bmcr_loop_ctl_t loop_ctl;
    bmcr_stream_status_t status[NumStreams];
    logic [PeriodW-1:0] period;

    bmcr_pi_state loop[NumStreams];
    longint offset[NumStreams];
    longint theta[NumStreams];
    longint trim_integ[NumStreams];
    bit first[NumStreams];
    longint phase_error[NumStreams];
    bit phase_error_known[NumStreams];
    int unsigned measurements[NumStreams];
    int unsigned trim_holds[NumStreams];

    function new();
      global_ctl = '0;
      loop_ctl = '0;
      period = '0;
      for (int s = 0; s < NumStreams; s++) begin
        loop[s] = new();
        stream_ctl[s] = '0;
        status[s] = '0;
        measurements[s] = 0;
        trim_holds[s] = 0;
        clear_stream(s);
      end
    endfunction

    function void clear_stream(int s);
      loop[s].clear();
      offset[s] = 0;
      theta[s] = 0;
      trim_integ[s] = 0;
      first[s] = 1;
      phase_error[s] = 0;
      phase_error_known[s] = 1;
    endfunction

    function bit resampled(int s);
      return status[s].state == StPlaying && s != int'(global_ctl.ref_select);
    endfunction

    // call after any change of the control or status inputs
    function void refresh();
      for (int s = 0; s < NumStreams; s++) begin
        if (!resampled(s)) clear_stream(s);
      end
    endfunction

    function void step();
      for (int s = 0; s < NumStreams; s++) first[s] = 1;
    endfunction

    function logic [RatioW-1:0] ratio(int s);
      return RatioOne + RatioW'(loop[s].out);
    endfunction

    function bit locked(int s);
      return loop[s].locked;
    endfunction

    // operands of the overshoot product, from the period that the measurement carries
    function bmcr_prod_req_t product_request(bmcr_meas_t meas);
      bmcr_prod_req_t request;
      logic [PeriodW-1:0] frame_period;
      logic [63:0] overshoot;
      frame_period = meas.period >> frames_log2(stream_ctl[meas.stream].rate);
      overshoot = 64'(meas.overshoot);
      request.a = {1'b0, overshoot[OvershootTop:OvershootShift]};
      request.b = ProdBW'(frame_period >> PeriodShift);
      return request;
    endfunction

    function product_t product(bmcr_prod_req_t request);
      return ProdW'(longint'(request.a) * longint'(request.b));
    endfunction

    // the overshoot in 2^-16 ns, with the operand a read as unsigned
    function longint overshoot_time(bmcr_meas_t meas);
      bmcr_prod_req_t request;
      longint whole;
      request = product_request(meas);
      whole = longint'({1'b0, request.a}) * longint'(request.b);
      return whole >>> ProductShift;
    endfunction

    // returns one when the measurement was used
    function bit measure(bmcr_meas_t meas);
      int s;
      longint overshoot_units;
      longint offset_time;
      longint error;
      longint fill_error;
      longint trim_limit;
      longint trim_step;
      bit held_high;
      bit held_low;
      s = int'(meas.stream);
      if (!resampled(s)) return 0;
      measurements[s]++;
      overshoot_units = overshoot_time(meas);
      offset_time = wrap48(longint'(meas.departure) - overshoot_units - longint'(meas.due) -
                           latency_units(global_ctl));

      // first measurement: equilibrium, the offset takes the natural fill
      if (first[s]) begin
        offset[s] = offset_time;
        theta[s] = 0;
        trim_integ[s] = 0;
        first[s] = 0;
        return 1;
      end

      // timestamp loop, with theta in 2^-8 ns
      error = sat32(wrap48(offset_time - offset[s] - (theta[s] <<< TrimShift)));
      phase_error[s] = error;
      phase_error_known[s] = 1;
      held_high = loop[s].sat_high;
      held_low = loop[s].sat_low;
      loop[s].update(error, loop_ctl.rate_kp_shift, loop_ctl.rate_ki_shift, RateLimit);
      void'(loop[s].count(error, loop_ctl));

      // fill loop: the integrator holds while the previous update clamped the ratio its way
      trim_limit = limit_of(loop_ctl.fill_limit);
      fill_error = longint'(meas.fill) - (longint'(stream_ctl[s].fill_target) <<< FracW);
      trim_step = signed_shift(fill_error, int'(loop_ctl.fill_ki_shift) + TrimShift);
      if ((trim_step > 0 && held_high) || (trim_step < 0 && held_low)) begin
        trim_step = 0;
        trim_holds[s]++;
      end
      trim_integ[s] = clamp(trim_integ[s] + trim_step, trim_limit);
      theta[s] = clamp(-(trim_integ[s] +
                         signed_shift(fill_error, int'(loop_ctl.fill_kp_shift) + TrimShift)),
                       trim_limit);
      return 1;
    endfunction
  endclass

  // linear loop theory: the loop E(k+1) = E(k) - gain x (Y(k) + offset) of a plant
  typedef struct {
    real natural;  // rad per tick
    real damping;
    real peak;
    int unsigned peak_tick;
    int unsigned settle_tick;
    real final_mean;
  } response_t;

  // continuous second-order loop integrated in updates of the plant (ticks)
  function automatic response_t continuous_response(
      real gain, real phase0, real freq_step, real ramp, int unsigned kp, int unsigned ki,
      int unsigned every, int unsigned ticks, real band);
    response_t result;
    real a;
    real kpr;
    real kir;
    real theta;
    real integ;
    real freq_now;
    real dt;
    real k1;
    real k2;
    real k3;
    real k4;
    real j1;
    real j2;
    real j3;
    real j4;
    int unsigned tail;
    real tail_sum;
    int steps;
    a = gain;
    kpr = 2.0 ** (-$itor(kp));
    kir = 2.0 ** (-$itor(ki)) / $itor(every);
    result.natural = $sqrt(a * kir);
    result.damping = a * kpr / (2.0 * result.natural);
    theta = phase0;
    integ = 0.0;
    freq_now = freq_step;
    dt = 0.05;
    steps = 20;
    result.peak = 0.0;
    result.peak_tick = 0;
    result.settle_tick = 0;
    tail = ticks - ticks / 4;
    tail_sum = 0.0;
    for (int unsigned t = 0; t < ticks; t++) begin
      if (theta > result.peak || -theta > result.peak) begin
        result.peak = (theta > 0.0) ? theta : -theta;
        result.peak_tick = t;
      end
      if (theta > band || -theta > band) result.settle_tick = t + 1;
      if (t >= tail) tail_sum += theta;
      for (int i = 0; i < steps; i++) begin
        k1 = -a * (integ + kpr * theta + freq_now);
        j1 = kir * theta;
        k2 = -a * (integ + dt / 2 * j1 + kpr * (theta + dt / 2 * k1) + freq_now + ramp * dt / 2);
        j2 = kir * (theta + dt / 2 * k1);
        k3 = -a * (integ + dt / 2 * j2 + kpr * (theta + dt / 2 * k2) + freq_now + ramp * dt / 2);
        j3 = kir * (theta + dt / 2 * k2);
        k4 = -a * (integ + dt * j3 + kpr * (theta + dt * k3) + freq_now + ramp * dt);
        j4 = kir * (theta + dt * k3);
        theta += dt / 6 * (k1 + 2 * k2 + 2 * k3 + k4);
        integ += dt / 6 * (j1 + 2 * j2 + 2 * j3 + j4);
        freq_now += ramp * dt;
      end
    end
    result.final_mean = tail_sum / $itor(ticks - tail);
    return result;
  endfunction

  // The timestamp loop and the fill loop of one stream together, continuous in updates and
  // without quantization. The read position lags by L samples, which moves by frames x (talker -
  // Y) x 2^-32 per update. The timestamp loop sees L x frame - theta, the fill loop sees
  // fill0 + L, and theta and T keep their clamp at the trim limit. A change of theta moves the
  // fill by theta / frame once the timestamp loop has followed it, so the fill loop alone is of
  // first order with a time constant of frame / 2^-FILL_KI_SHIFT updates, and a fill error
  // beyond limit / frame is left over.
  function automatic void fill_response(real frame, real frames, real talker, real fill0,
                                        int unsigned rate_kp, int unsigned rate_ki, int fill_kp,
                                        int fill_ki, real limit, int unsigned updates,
                                        ref real fill[$]);
    real kpr;
    real kir;
    real kpf;
    real kif;
    real lag;
    real integ;
    real trim;
    real dt;
    real state[3];
    real slope[4][3];
    real probe[3];
    kpr = 2.0 ** (-$itor(rate_kp));
    kir = 2.0 ** (-$itor(rate_ki));
    kpf = 2.0 ** (-$itor(fill_kp));
    kif = 2.0 ** (-$itor(fill_ki));
    lag = 0.0;
    integ = 0.0;
    trim = 0.0;
    dt = 0.05;
    fill.delete();
    for (int unsigned n = 0; n < updates; n++) begin
      fill.push_back(fill0 + lag);
      for (int i = 0; i < 20; i++) begin
        state = '{lag, integ, trim};
        for (int k = 0; k < 4; k++) begin
          real scale;
          scale = (k == 0) ? 0.0 : (k == 3) ? dt : dt / 2.0;
          for (int j = 0; j < 3; j++) probe[j] = state[j] + ((k == 0) ? 0.0 : scale * slope[k-1][j]);
          fill_slope(probe, frame, frames, talker, fill0, kpr, kir, kpf, kif, limit, slope[k]);
        end
        lag += dt / 6.0 * (slope[0][0] + 2.0 * slope[1][0] + 2.0 * slope[2][0] + slope[3][0]);
        integ += dt / 6.0 * (slope[0][1] + 2.0 * slope[1][1] + 2.0 * slope[2][1] + slope[3][1]);
        trim += dt / 6.0 * (slope[0][2] + 2.0 * slope[1][2] + 2.0 * slope[2][2] + slope[3][2]);
        if (trim > limit) trim = limit;
        if (trim < -limit) trim = -limit;
      end
    end
  endfunction

  function automatic void fill_slope(real probe[3], real frame, real frames, real talker,
                                     real fill0, real kpr, real kir, real kpf, real kif,
                                     real limit, output real slope[3]);
    real fill_units;
    real theta;
    real error;
    real out;
    fill_units = (fill0 + probe[0]) * 65536.0;
    theta = -(probe[2] + kpf * fill_units);
    if (theta > limit) theta = limit;
    if (theta < -limit) theta = -limit;
    error = probe[0] * frame - theta;
    out = probe[1] + kpr * error;
    if (out > $itor(RateLimit)) out = $itor(RateLimit);
    if (out < -$itor(RateLimit)) out = -$itor(RateLimit);
    slope[0] = frames * (talker - out) / 4294967296.0;
    slope[1] = kir * error;
    slope[2] = kif * fill_units;
    if ((probe[2] >= limit && slope[2] > 0.0) || (probe[2] <= -limit && slope[2] < 0.0))
      slope[2] = 0.0;
  endfunction

  // the recorded closed loop, measurement k at tick k x every
  function automatic response_t measured_response(real samples[$], int unsigned every, real band);
    response_t result;
    int unsigned tail;
    real tail_sum;
    result.peak = 0.0;
    result.peak_tick = 0;
    result.settle_tick = 0;
    tail = samples.size() - samples.size() / 4;
    tail_sum = 0.0;
    foreach (samples[k]) begin
      real value;
      value = samples[k];
      if (value > result.peak || -value > result.peak) begin
        result.peak = (value > 0.0) ? value : -value;
        result.peak_tick = k * every;
      end
      if (value > band || -value > band) result.settle_tick = (k + 1) * every;
      if (k >= tail) tail_sum += value;
    end
    result.final_mean = tail_sum / $itor(samples.size() - tail);
    return result;
  endfunction

endpackage
