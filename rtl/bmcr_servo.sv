module bmcr_servo
  import bmcr_pkg::*;
#(
    // every unit takes the configuration, though no size here depends on it
    /* verilator lint_off UNUSEDPARAM */
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  bmcr_global_ctl_t               global_ctl_i,
    input  bmcr_stream_ctl_t               stream_ctl_i    [NumStreams],
    input  bmcr_loop_ctl_t                 loop_ctl_i,
    input  logic                           tick_i,
    input  logic                           step_i,
    input  logic             [PeriodW-1:0] period_i,
    input  logic                           ref_meas_valid_i,
    input  bmcr_meas_t                     ref_meas_i,
    input  logic                           ref_change_i,
    output logic signed      [  FreqW-1:0] freq_o,
    output logic                           freq_valid_o,
    output logic                           realign_o,
    output logic                           locked_o,
    output logic                           holdover_o,
    output logic                           lock_change_o,
    output logic signed      [ ErrorW-1:0] phase_error_o
);

  localparam int unsigned HalfW = 32;
  localparam int unsigned SumW = FreqW + 2;
  localparam int unsigned CountW = 8;
  localparam int unsigned MissW = 16;
  localparam int unsigned LatencyShift = FracW;

  // a measurement is committed MeasDelay cycles after it arrives, and steps and
  // reference changes are delayed as much, so that all events are applied in
  // the order in which they arrived; the tick comes one cycle later still, so
  // that events of its own cycle are applied ahead of it
  localparam int unsigned MeasDelay = 5;
  localparam int unsigned TickDelay = MeasDelay + 1;

  localparam logic signed [FreqW-1:0] LimitMax = {1'b0, {(FreqW - 1) {1'b1}}};

  typedef enum logic [2:0] {
    TickIdle,
    TickShift,
    TickIntegrate,
    TickClampIntegral,
    TickOutput,
    TickClampOutput,
    TickWrite
  } tick_state_e;

  function automatic logic signed [FreqW-1:0] clamp_limit(logic signed [SumW-1:0] value,
                                                          logic signed [FreqW-1:0] limit);
    logic signed [SumW-1:0] high;
    logic signed [SumW-1:0] low;
    high = SumW'(limit);
    low  = -SumW'(limit);
    if (value > high) begin
      return limit;
    end else if (value < low) begin
      return -limit;
    end
    return FreqW'(value);
  endfunction

  logic enable;
  logic signed [FreqW-1:0] limit;

  assign enable = global_ctl_i.enable;

  // limit registered, the clamps follow a register write one cycle later
  always_ff @(posedge clk_i) begin
    limit <= loop_ctl_i.freq_limit[FreqW-1] ? LimitMax : loop_ctl_i.freq_limit;
  end

  // measurement stage 1: departure - due - latency as a carry-save pair, low half
  logic [TimeW-1:0] latency;
  logic [TimeW-1:0] csa_sum;
  logic [TimeW-1:0] csa_carry;
  logic [HalfW:0] low_sum;
  logic meas1_valid_q;
  logic [HalfW-1:0] meas1_low_q;
  logic meas1_carry_q;
  logic [HalfW-1:0] meas1_sum_high_q;
  logic [HalfW-1:0] meas1_carry_high_q;

  assign latency = TimeW'($signed(global_ctl_i.codec_latency_ns)) << LatencyShift;

  // the two inverted operands need +2: one as the free carry bit, one as carry-in
  assign csa_sum = ref_meas_i.departure ^ ~ref_meas_i.due ^ ~latency;
  assign csa_carry = {
    (ref_meas_i.departure[TimeW-2:0] & ~ref_meas_i.due[TimeW-2:0]) |
        (ref_meas_i.departure[TimeW-2:0] & ~latency[TimeW-2:0]) |
        (~ref_meas_i.due[TimeW-2:0] & ~latency[TimeW-2:0]),
    1'b1
  };
  assign low_sum = {1'b0, csa_sum[HalfW-1:0]} + {1'b0, csa_carry[HalfW-1:0]} + (HalfW + 1)'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas1_valid_q <= 1'b0;
    end else begin
      meas1_valid_q <= ref_meas_valid_i && enable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_meas_valid_i) begin
      meas1_low_q        <= low_sum[HalfW-1:0];
      meas1_carry_q      <= low_sum[HalfW];
      meas1_sum_high_q   <= csa_sum[TimeW-1:HalfW];
      meas1_carry_high_q <= csa_carry[TimeW-1:HalfW];
    end
  end

  // measurement stage 2: high half, saturated to 32 bits
  logic [HalfW-1:0] high_sum;
  logic signed [ErrorW-1:0] error_sat;
  logic meas2_valid_q;
  logic signed [ErrorW-1:0] meas2_error_q;

  assign high_sum = meas1_sum_high_q + meas1_carry_high_q + HalfW'(meas1_carry_q);

  always_comb begin
    error_sat = ErrorW'(meas1_low_q);
    if (!(&{high_sum, meas1_low_q[ErrorW-1]}) && |{high_sum, meas1_low_q[ErrorW-1]}) begin
      error_sat = high_sum[HalfW-1] ? ~LimitMax : LimitMax;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas2_valid_q <= 1'b0;
    end else begin
      meas2_valid_q <= meas1_valid_q && enable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas1_valid_q) begin
      meas2_error_q <= error_sat;
    end
  end

  // measurement stage 3: magnitude
  logic meas3_valid_q;
  logic signed [ErrorW-1:0] meas3_error_q;
  logic [ErrorW-1:0] meas3_magnitude_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas3_valid_q <= 1'b0;
    end else begin
      meas3_valid_q <= meas2_valid_q && enable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas2_valid_q) begin
      meas3_error_q <= meas2_error_q;
      meas3_magnitude_q <= meas2_error_q[ErrorW-1] ? ErrorW'(-meas2_error_q) : ErrorW'(meas2_error_q);
    end
  end

  // half a frame of the reference
  logic [PeriodW-1:0] half_frame_q;
  logic [1:0] frame_shift;

  always_comb begin
    unique case (stream_ctl_i[global_ctl_i.ref_select].rate)
      Rate96k:  frame_shift = 2'd2;
      Rate192k: frame_shift = 2'd3;
      default:  frame_shift = 2'd1;
    endcase
  end

  always_ff @(posedge clk_i) begin
    half_frame_q <= period_i >> frame_shift;
  end

  // measurement stage 4: test against half a frame
  logic meas4_valid_q;
  logic signed [ErrorW-1:0] meas4_error_q;
  logic [ErrorW-1:0] meas4_magnitude_q;
  logic meas4_beyond_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas4_valid_q <= 1'b0;
    end else begin
      meas4_valid_q <= meas3_valid_q && enable;
    end
  end

  always_ff @(posedge clk_i) begin
    meas4_error_q     <= meas3_error_q;
    meas4_magnitude_q <= meas3_magnitude_q;
    meas4_beyond_q    <= meas3_magnitude_q > half_frame_q;
  end

  // measurement stage 5: waits here while a tick is being applied, and a newer
  // measurement replaces it
  logic meas5_valid_q;
  logic signed [ErrorW-1:0] meas5_error_q;
  logic [ErrorW-1:0] meas5_magnitude_q;
  logic meas5_beyond_q;
  logic meas_commit;
  logic tick_window;

  assign meas_commit = meas5_valid_q && !tick_window && enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas5_valid_q <= 1'b0;
    end else if (!enable) begin
      meas5_valid_q <= 1'b0;
    end else if (meas4_valid_q) begin
      meas5_valid_q <= 1'b1;
    end else if (meas_commit) begin
      meas5_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas4_valid_q) begin
      meas5_error_q     <= meas4_error_q;
      meas5_magnitude_q <= meas4_magnitude_q;
      meas5_beyond_q    <= meas4_beyond_q;
    end
  end

  // event delay lines
  logic [TickDelay-1:0] tick_line_q;
  logic [MeasDelay-1:0] step_line_q;
  logic [MeasDelay-1:0] change_line_q;
  logic tick_event;
  logic step_event;
  logic change_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_line_q   <= '0;
      step_line_q   <= '0;
      change_line_q <= '0;
    end else begin
      tick_line_q   <= {tick_line_q[TickDelay-2:0], tick_i};
      step_line_q   <= {step_line_q[MeasDelay-2:0], step_i};
      change_line_q <= {change_line_q[MeasDelay-2:0], ref_change_i};
    end
  end

  assign tick_event   = tick_line_q[TickDelay-1];
  assign step_event   = step_line_q[MeasDelay-1];
  assign change_event = change_line_q[MeasDelay-1];

  // loop state
  logic signed [FreqW-1:0] integral_q;
  logic signed [FreqW-1:0] output_q;
  logic saturated_high_q;
  logic saturated_low_q;
  logic fresh_q;
  logic signed [ErrorW-1:0] fresh_error_q;
  logic [ErrorW-1:0] fresh_magnitude_q;
  logic [CountW-1:0] good_count_q;
  logic [CountW-1:0] bad_count_q;
  logic [MissW-1:0] miss_count_q;
  logic locked_q;
  logic holdover_q;
  logic step_pending_q;
  logic change_pending_q;
  logic signed [ErrorW-1:0] phase_error_q;
  logic signed [FreqW-1:0] freq_q;
  logic freq_valid_q;
  logic realign_q;
  logic lock_change_q;

  // tick sequence
  tick_state_e tick_state_q;
  logic tick_start;
  logic tick_write;
  logic work_step_q;
  logic work_fresh_q;
  logic signed [ErrorW-1:0] work_proportional_q;
  logic signed [ErrorW-1:0] work_derivative_q;
  logic signed [ErrorW-1:0] work_other_proportional_q;
  logic work_good_q;
  logic work_bad_q;
  logic signed [SumW-1:0] work_integral_sum_q;
  logic signed [FreqW-1:0] work_integral_q;
  logic signed [FreqW-1:0] work_hold_q;
  logic signed [SumW-1:0] work_output_sum_q;
  logic signed [SumW-1:0] work_gear_sum_q;
  logic signed [FreqW-1:0] work_output_q;
  logic signed [FreqW-1:0] work_gear_q;
  logic work_high_q;
  logic work_low_q;
  logic [CountW-1:0] work_good_count_q;
  logic [CountW-1:0] work_bad_count_q;
  logic work_locked_q;

  assign tick_start  = tick_event && enable && tick_state_q == TickIdle;
  assign tick_window = tick_start || tick_state_q != TickIdle;
  assign tick_write  = tick_state_q == TickWrite && enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_state_q <= TickIdle;
    end else if (!enable) begin
      tick_state_q <= TickIdle;
    end else begin
      unique case (tick_state_q)
        TickIdle: if (tick_start) tick_state_q <= TickShift;
        TickShift: tick_state_q <= TickIntegrate;
        TickIntegrate: tick_state_q <= TickClampIntegral;
        TickClampIntegral: tick_state_q <= TickOutput;
        TickOutput: tick_state_q <= TickClampOutput;
        TickClampOutput: tick_state_q <= TickWrite;
        TickWrite: tick_state_q <= TickIdle;
        default: tick_state_q <= TickIdle;
      endcase
    end
  end

  // gains in force and those of the other lock state
  logic [ShiftW-1:0] kp_shift;
  logic [ShiftW-1:0] ki_shift;
  logic [ShiftW-1:0] other_kp_shift;

  assign kp_shift = locked_q ? loop_ctl_i.trk_kp_shift : loop_ctl_i.acq_kp_shift;
  assign ki_shift = locked_q ? loop_ctl_i.trk_ki_shift : loop_ctl_i.acq_ki_shift;
  assign other_kp_shift = locked_q ? loop_ctl_i.acq_kp_shift : loop_ctl_i.trk_kp_shift;

  // tick 1: snapshot, shifts and thresholds
  always_ff @(posedge clk_i) begin
    if (tick_start) begin
      work_step_q <= step_pending_q;
      work_fresh_q <= fresh_q && !step_pending_q;
      work_proportional_q <= fresh_error_q >>> kp_shift;
      work_derivative_q <= fresh_error_q >>> ki_shift;
      work_other_proportional_q <= fresh_error_q >>> other_kp_shift;
      work_good_q <= fresh_magnitude_q <= loop_ctl_i.lock_threshold;
      work_bad_q <= fresh_magnitude_q > loop_ctl_i.unlock_threshold;
    end
  end

  // tick 2: anti-windup, integrator sum and lock counting
  logic signed [ErrorW-1:0] derivative;
  logic [CountW-1:0] good_next;
  logic [CountW-1:0] bad_next;
  logic lock_next;

  always_comb begin
    derivative = work_derivative_q;
    if ((saturated_high_q && work_derivative_q > 0) ||
        (saturated_low_q && work_derivative_q < 0)) begin
      derivative = '0;
    end
  end

  always_comb begin
    good_next = '0;
    bad_next  = '0;
    if (work_good_q) begin
      good_next = good_count_q + CountW'(good_count_q != '1);
    end else if (work_bad_q) begin
      bad_next = bad_count_q + CountW'(bad_count_q != '1);
    end
    lock_next = locked_q;
    if (!locked_q && work_good_q && good_next >= loop_ctl_i.lock_count) begin
      lock_next = 1'b1;
    end else if (locked_q && work_bad_q && bad_next >= loop_ctl_i.lock_count) begin
      lock_next = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick_state_q == TickShift) begin
      work_integral_sum_q <= SumW'(integral_q) + SumW'(derivative);
      work_good_count_q   <= good_next;
      work_bad_count_q    <= bad_next;
      work_locked_q       <= lock_next;
      work_hold_q         <= clamp_limit(SumW'(integral_q), limit);
    end
  end

  // tick 3: clamp the integrator
  always_ff @(posedge clk_i) begin
    if (tick_state_q == TickIntegrate) begin
      work_integral_q <= clamp_limit(work_integral_sum_q, limit);
    end
  end

  // tick 4: output and gear-change sums
  always_ff @(posedge clk_i) begin
    if (tick_state_q == TickClampIntegral) begin
      work_output_sum_q <= SumW'(work_integral_q) + SumW'(work_proportional_q);
      work_gear_sum_q <= SumW'(work_integral_q) + SumW'(work_proportional_q) -
          SumW'(work_other_proportional_q);
    end
  end

  // tick 5: clamp the output and the gear-changed integrator
  logic signed [SumW-1:0] high_bound;
  logic signed [SumW-1:0] low_bound;

  assign high_bound = SumW'(limit);
  assign low_bound  = -SumW'(limit);

  always_ff @(posedge clk_i) begin
    if (tick_state_q == TickOutput) begin
      work_output_q <= clamp_limit(work_output_sum_q, limit);
      work_gear_q   <= clamp_limit(work_gear_sum_q, limit);
      work_high_q   <= work_output_sum_q > high_bound;
      work_low_q    <= work_output_sum_q < low_bound;
    end
  end

  // tick 6: write the loop state
  logic update;
  logic [MissW-1:0] miss_next;
  logic enter_holdover;

  assign update = work_fresh_q;
  assign miss_next = miss_count_q + MissW'(miss_count_q != '1);
  assign enter_holdover = !update && !holdover_q && miss_next >= loop_ctl_i.holdover_ticks;

  // lock state and counts
  logic locked_d;

  always_comb begin
    locked_d = locked_q;
    if (tick_write) begin
      if (work_step_q || enter_holdover) begin
        locked_d = 1'b0;
      end else if (update) begin
        locked_d = work_locked_q;
      end
    end else if (!tick_window && (change_event || change_pending_q)) begin
      locked_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q      <= 1'b0;
      lock_change_q <= 1'b0;
      good_count_q  <= '0;
      bad_count_q   <= '0;
    end else if (!enable) begin
      locked_q      <= 1'b0;
      lock_change_q <= locked_q;
      good_count_q  <= '0;
      bad_count_q   <= '0;
    end else begin
      locked_q      <= locked_d;
      lock_change_q <= locked_d != locked_q;
      if (tick_write) begin
        if (work_step_q) begin
          good_count_q <= '0;
          bad_count_q  <= '0;
        end else if (update) begin
          good_count_q <= work_good_count_q;
          bad_count_q  <= work_bad_count_q;
        end
      end
    end
  end

  // reference changes that meet a tick wait for its end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_pending_q <= 1'b0;
    end else if (!enable) begin
      change_pending_q <= 1'b0;
    end else if (tick_window) begin
      change_pending_q <= change_pending_q || change_event;
    end else begin
      change_pending_q <= 1'b0;
    end
  end

  // steps are taken by the next tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_pending_q <= 1'b0;
    end else if (!enable) begin
      step_pending_q <= 1'b0;
    end else begin
      step_pending_q <= step_event || (step_pending_q && !tick_start);
    end
  end

  // integrator, output and holdover
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integral_q       <= '0;
      output_q         <= '0;
      saturated_high_q <= 1'b0;
      saturated_low_q  <= 1'b0;
      miss_count_q     <= '0;
      holdover_q       <= 1'b0;
    end else if (!enable) begin
      integral_q       <= '0;
      output_q         <= '0;
      saturated_high_q <= 1'b0;
      saturated_low_q  <= 1'b0;
      miss_count_q     <= '0;
      holdover_q       <= 1'b0;
    end else if (tick_write) begin
      if (update) begin
        integral_q       <= work_locked_q != locked_q ? work_gear_q : work_integral_q;
        output_q         <= work_output_q;
        saturated_high_q <= work_high_q;
        saturated_low_q  <= work_low_q;
        miss_count_q     <= '0;
        holdover_q       <= 1'b0;
      end else begin
        miss_count_q <= miss_next;
        if (enter_holdover) begin
          holdover_q <= 1'b1;
          output_q   <= work_hold_q;
        end
      end
    end
  end

  // fresh measurement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else if (!enable) begin
      fresh_q <= 1'b0;
    end else if (meas_commit && !(!locked_q && meas5_beyond_q)) begin
      fresh_q <= 1'b1;
    end else if (tick_write) begin
      fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas_commit) begin
      fresh_error_q     <= meas5_error_q;
      fresh_magnitude_q <= meas5_magnitude_q;
    end
  end

  // status and words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_error_q <= '0;
      realign_q     <= 1'b0;
      freq_q        <= '0;
      freq_valid_q  <= 1'b0;
    end else begin
      if (meas_commit) begin
        phase_error_q <= meas5_error_q;
      end
      realign_q    <= meas_commit && !locked_q && meas5_beyond_q;
      freq_valid_q <= tick_write;
      if (tick_write) begin
        if (update) begin
          freq_q <= work_output_q;
        end else if (enter_holdover) begin
          freq_q <= work_hold_q;
        end else begin
          freq_q <= output_q;
        end
      end
    end
  end

  // fields that belong to the rate estimator
  logic unused_inputs;

  assign unused_inputs = ^{
    ref_meas_i.stream,
    ref_meas_i.overshoot,
    loop_ctl_i.rate_kp_shift,
    loop_ctl_i.rate_ki_shift,
    loop_ctl_i.fill_kp_shift,
    loop_ctl_i.fill_ki_shift,
    loop_ctl_i.fill_limit
  };

  assign freq_o = freq_q;
  assign freq_valid_o = freq_valid_q;
  assign realign_o = realign_q;
  assign locked_o = locked_q;
  assign holdover_o = holdover_q;
  assign lock_change_o = lock_change_q;
  assign phase_error_o = phase_error_q;

`ifndef SYNTHESIS
  // verilog_format: off
  /* verilator lint_off SYNCASYNCNET */
  // integrator and output inside their clamps when written
  a_integral_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_write && update |->
      work_integral_q <= limit && work_integral_q >= -limit &&
      work_gear_q <= limit && work_gear_q >= -limit);

  a_output_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_write && update |-> work_output_q <= limit && work_output_q >= -limit);

  a_hold_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_write && enter_holdover |-> work_hold_q <= limit && work_hold_q >= -limit);

  a_word_limited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      freq_valid_o |-> freq_o <= $past(limit) && freq_o >= -$past(limit));

  // events are far enough apart for the sequence
  a_tick_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_event |-> tick_state_q == TickIdle);

  a_commit_outside_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meas_commit |-> !tick_write);

  a_quiet_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !global_ctl_i.enable |=> !freq_valid_o && !locked_o && !holdover_o);

  a_lock_change_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_change_o == (locked_o != $past(locked_o)));
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
