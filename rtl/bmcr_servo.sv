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
  localparam int unsigned WorkW = FreqW + 2;
  localparam int unsigned CountW = 8;
  localparam int unsigned MissW = 16;
  localparam int unsigned LatencyShift = FracW;
  localparam int unsigned IntervalW = 3;

  localparam logic [HalfW-1:0] LimitMax = {1'b0, {(HalfW - 1) {1'b1}}};

  typedef enum logic [3:0] {
    SeqIdle,
    SeqLatencyLow,
    SeqBorrowHigh,
    SeqLatencyHigh,
    SeqSaturate,
    SeqCommit,
    SeqTickProportional,
    SeqTickSum,
    SeqTickIntegral,
    SeqTickIntegrate,
    SeqTickClampIntegral,
    SeqTickOutput,
    SeqTickClampOutput,
    SeqTickWrite
  } seq_state_e;

  // one select per adder step
  typedef struct packed {
    logic latency_low;
    logic borrow_high;
    logic latency_high;
    logic integrate;
    logic add_output;
    logic clamp_output;
  } adder_sel_t;

  // one select per comparator bound
  typedef struct packed {
    logic half_frame;
    logic lock;
    logic unlock;
    logic limit;
  } bound_sel_t;

  logic enable;
  logic [HalfW-1:0] limit_q;
  logic [HalfW-1:0] limit_low;

  assign enable = global_ctl_i.enable;

  // limit registered, the clamps follow a register write one cycle later
  always_ff @(posedge clk_i) begin
    limit_q <= loop_ctl_i.freq_limit[FreqW-1] ? LimitMax : loop_ctl_i.freq_limit;
  end

  assign limit_low = -limit_q;

  // arrival: departure - due in two halves; the latency and the borrow follow
  // in the sequencer
  logic [HalfW:0] arrive_low;
  logic [HalfW-1:0] meas_low_q;
  logic [HalfW-1:0] meas_high_q;
  logic meas_borrow_q;

  assign arrive_low = {1'b0, ref_meas_i.departure[HalfW-1:0]} - {1'b0, ref_meas_i.due[HalfW-1:0]};

  // half a frame of the edge that the measurement belongs to
  logic [1:0] frame_shift;
  logic [PeriodW-1:0] half_frame_q;

  always_comb begin
    unique case (stream_ctl_i[global_ctl_i.ref_select].rate)
      Rate96k:  frame_shift = 2'd2;
      Rate192k: frame_shift = 2'd3;
      default:  frame_shift = 2'd1;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (ref_meas_valid_i) begin
      meas_low_q    <= arrive_low[HalfW-1:0];
      meas_borrow_q <= arrive_low[HalfW];
      meas_high_q   <= ref_meas_i.departure[TimeW-1:HalfW] - ref_meas_i.due[TimeW-1:HalfW];
      half_frame_q  <= ref_meas_i.period >> frame_shift;
    end
  end

  // loop state
  logic signed [FreqW-1:0] integral_q;
  logic signed [FreqW-1:0] output_q;
  logic saturated_high_q;
  logic saturated_low_q;
  logic fresh_q;
  logic signed [ErrorW-1:0] fresh_error_q;
  logic [CountW-1:0] count_q;
  logic count_bad_q;
  logic [MissW-1:0] miss_count_q;
  logic locked_q;
  logic holdover_q;
  logic signed [ErrorW-1:0] phase_error_q;
  logic signed [FreqW-1:0] freq_q;
  logic freq_valid_q;
  logic realign_q;
  logic lock_change_q;

  // events waiting for the sequencer
  logic meas_pending_q;
  logic tick_pending_q;
  logic tick_ahead_q;
  logic step_pending_q;
  logic change_pending_q;
  logic change_now;
  logic commit_stale_q;

  // sequence
  seq_state_e state_q;
  seq_state_e state_d;
  adder_sel_t adder_sel_q;
  logic subtract_q;
  logic idle;
  logic committing;
  logic ticking;
  logic start_commit;
  logic start_tick;

  assign idle = state_q == SeqIdle;
  assign committing = state_q inside {SeqLatencyLow, SeqBorrowHigh, SeqLatencyHigh, SeqSaturate,
                                      SeqCommit};
  assign ticking = state_q inside {SeqTickProportional, SeqTickSum, SeqTickIntegral,
                                   SeqTickIntegrate, SeqTickClampIntegral, SeqTickOutput,
                                   SeqTickClampOutput, SeqTickWrite};

  // a tick that came before the waiting measurement goes first
  assign start_tick = idle && tick_pending_q && (tick_ahead_q || !meas_pending_q);
  assign start_commit = idle && meas_pending_q && !start_tick;

  always_comb begin
    state_d = state_q;
    if (!enable) begin
      state_d = SeqIdle;
    end else begin
      unique case (state_q)
        SeqIdle: begin
          if (start_tick) begin
            state_d = SeqTickProportional;
          end else if (start_commit) begin
            state_d = SeqLatencyLow;
          end
        end
        SeqLatencyLow: state_d = SeqBorrowHigh;
        SeqBorrowHigh: state_d = SeqLatencyHigh;
        SeqLatencyHigh: state_d = SeqSaturate;
        SeqSaturate: state_d = SeqCommit;
        SeqCommit: state_d = SeqIdle;
        SeqTickProportional: state_d = SeqTickSum;
        SeqTickSum: state_d = SeqTickIntegral;
        SeqTickIntegral: state_d = SeqTickIntegrate;
        SeqTickIntegrate: state_d = SeqTickClampIntegral;
        SeqTickClampIntegral: state_d = SeqTickOutput;
        SeqTickOutput: state_d = SeqTickClampOutput;
        SeqTickClampOutput: state_d = SeqTickWrite;
        SeqTickWrite: state_d = SeqIdle;
        default: state_d = SeqIdle;
      endcase
    end
  end

  // the adder selects are decoded from the next state, so that no state decode
  // sits in front of the carry chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SeqIdle;
      adder_sel_q <= '0;
      subtract_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      adder_sel_q.latency_low <= state_d == SeqLatencyLow;
      adder_sel_q.borrow_high <= state_d == SeqBorrowHigh;
      adder_sel_q.latency_high <= state_d == SeqLatencyHigh;
      adder_sel_q.integrate <= state_d inside {SeqTickSum, SeqTickIntegrate};
      adder_sel_q.add_output <= state_d == SeqTickOutput;
      adder_sel_q.clamp_output <= state_d == SeqTickClampOutput;
      subtract_q <= state_d inside {SeqLatencyLow, SeqBorrowHigh, SeqLatencyHigh,
                                    SeqTickClampOutput};
    end
  end

  // a measurement that arrives while the one before it is being computed
  // replaces it. a change of reference drops the measurements that came before
  // it, since they belong to the old reference.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_pending_q <= 1'b0;
      commit_stale_q <= 1'b0;
    end else if (!enable) begin
      meas_pending_q <= 1'b0;
      commit_stale_q <= 1'b0;
    end else begin
      if (ref_meas_valid_i) begin
        meas_pending_q <= 1'b1;
      end else if (start_commit || change_now) begin
        meas_pending_q <= 1'b0;
      end
      if (start_commit) begin
        commit_stale_q <= change_now;
      end else if ((ref_meas_valid_i || change_now) && committing) begin
        commit_stale_q <= 1'b1;
      end
    end
  end

  // ticks take the steps that came up to their own cycle
  logic tick_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_pending_q <= 1'b0;
      tick_ahead_q   <= 1'b0;
      tick_step_q    <= 1'b0;
      step_pending_q <= 1'b0;
    end else if (!enable) begin
      tick_pending_q <= 1'b0;
      tick_ahead_q   <= 1'b0;
      tick_step_q    <= 1'b0;
      step_pending_q <= 1'b0;
    end else if (tick_i) begin
      tick_pending_q <= 1'b1;
      tick_ahead_q   <= !meas_pending_q && !ref_meas_valid_i;
      tick_step_q    <= step_pending_q || step_i;
      step_pending_q <= 1'b0;
    end else begin
      if (start_tick) begin
        tick_pending_q <= 1'b0;
      end
      step_pending_q <= step_pending_q || step_i;
    end
  end

  // shared datapath: one adder, one shifter of E and one comparator
  logic signed [WorkW-1:0] work_q;
  logic [HalfW-1:0] keep_q;
  logic chain_q;
  logic work_fresh_q;
  logic good_q;
  logic bad_q;

  // log2 of the ticks since the last update, rounded at 1.5 times each power
  logic [IntervalW-1:0] interval;

  always_comb begin
    if (miss_count_q >= MissW'(23)) begin
      interval = IntervalW'(5);
    end else if (miss_count_q >= MissW'(11)) begin
      interval = IntervalW'(4);
    end else if (miss_count_q >= MissW'(5)) begin
      interval = IntervalW'(3);
    end else if (miss_count_q >= MissW'(2)) begin
      interval = IntervalW'(2);
    end else begin
      interval = IntervalW'(miss_count_q[0]);
    end
  end

  // gains in force, scaled to the interval
  logic [ShiftW-1:0] kp_shift;
  logic [ShiftW-1:0] ki_shift;
  logic [ShiftW-1:0] kp_other_shift;
  logic [ShiftW-1:0] kp_floor;
  logic [ShiftW-1:0] ki_floor;
  logic [ShiftW-1:0] kp_shift_q;
  logic [ShiftW-1:0] ki_shift_q;
  logic [ShiftW-1:0] kp_other_shift_q;

  assign kp_shift = locked_q ? loop_ctl_i.trk_kp_shift : loop_ctl_i.acq_kp_shift;
  assign ki_shift = locked_q ? loop_ctl_i.trk_ki_shift : loop_ctl_i.acq_ki_shift;
  assign kp_other_shift = locked_q ? loop_ctl_i.acq_kp_shift : loop_ctl_i.trk_kp_shift;
  assign kp_floor = ShiftW'(interval) + ShiftW'(1);
  assign ki_floor = ShiftW'(interval) + ShiftW'(2);

  // The scaled shifts are registered every cycle. A tick shifts first one
  // cycle after it starts, so a lock dropped in its start cycle is seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kp_shift_q       <= '0;
      ki_shift_q       <= '0;
      kp_other_shift_q <= '0;
    end else begin
      kp_shift_q <= kp_shift >= kp_floor ? kp_shift : kp_floor;
      ki_shift_q       <= ki_shift >= ki_floor + ShiftW'(interval) ?
          ki_shift - ShiftW'(interval) : ki_floor;
      kp_other_shift_q <= kp_other_shift >= kp_floor ? kp_other_shift : kp_floor;
    end
  end

  // shifted errors are registered one step ahead of their use, which holds
  // because the error is only written in the commit step
  logic [ShiftW-1:0] shift;
  logic signed [ErrorW-1:0] shifted_q;

  always_comb begin
    unique case (state_q)
      SeqTickSum: shift = ki_shift_q;
      SeqTickClampIntegral: shift = kp_other_shift_q;
      default: shift = kp_shift_q;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state_q inside {SeqTickProportional, SeqTickSum, SeqTickIntegral, SeqTickClampIntegral})
    begin
      shifted_q <= fresh_error_q >>> shift;
    end
  end

  // value outside [-bound, bound]
  logic signed [WorkW-1:0] compared;
  logic [HalfW-1:0] bound;
  logic negative;
  logic exceeds;
  logic [HalfW-1:0] clamped;

  // the bound selects and the error select are decoded from the next state,
  // like the adder selects
  bound_sel_t bound_sel_q;
  logic compare_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_sel_q     <= '{limit: 1'b1, default: 1'b0};
      compare_error_q <= 1'b0;
    end else begin
      bound_sel_q.half_frame <= state_d == SeqCommit;
      bound_sel_q.lock <= state_d == SeqTickProportional;
      bound_sel_q.unlock <= state_d == SeqTickSum;
      bound_sel_q.limit <= !(state_d inside {SeqCommit, SeqTickProportional, SeqTickSum});
      compare_error_q <= state_d inside {SeqTickProportional, SeqTickSum};
    end
  end

  assign compared = compare_error_q ? WorkW'(fresh_error_q) : work_q;
  assign bound = ({HalfW{bound_sel_q.half_frame}} & half_frame_q) |
      ({HalfW{bound_sel_q.lock}} & loop_ctl_i.lock_threshold) |
      ({HalfW{bound_sel_q.unlock}} & loop_ctl_i.unlock_threshold) |
      ({HalfW{bound_sel_q.limit}} & limit_q);

  assign clamped = exceeds ? (negative ? limit_low : limit_q) : work_q[HalfW-1:0];

  // adder
  logic [WorkW-1:0] operand_x;
  logic [WorkW-1:0] operand_y;
  logic [WorkW-1:0] keep_wide;
  logic subtract;
  logic carry_in;
  logic [WorkW-1:0] sum;
  logic chain_carry;
  logic windup;
  logic [HalfW-1:0] latency_low;
  logic [HalfW-1:0] latency_high;

  assign latency_low  = {global_ctl_i.codec_latency_ns[LatencyShift-1:0], LatencyShift'(0)};
  assign latency_high = HalfW'($signed(global_ctl_i.codec_latency_ns[HalfW-1:LatencyShift]));

  // work enters operand y in the output step, and in the integrate step
  // unless the measurement is stale or D winds up; that gate is decided one
  // step ahead from the D that work takes and the I + P that work holds, and a
  // select of its own halves the load on the output select
  logic work_y_sel_q;
  logic shifted_y_sel_q;
  logic push_high;
  logic push_low;

  assign push_high = !shifted_q[ErrorW-1] && shifted_q != '0;
  assign push_low = shifted_q[ErrorW-1];
  assign windup = ((saturated_high_q || (exceeds && !negative)) && push_high) ||
      ((saturated_low_q || (exceeds && negative)) && push_low);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_y_sel_q    <= 1'b0;
      shifted_y_sel_q <= 1'b0;
    end else begin
      work_y_sel_q <= (state_q == SeqTickIntegral && enable && work_fresh_q && !windup) ||
          state_d == SeqTickOutput;
      shifted_y_sel_q <= state_d inside {SeqTickSum, SeqTickClampOutput};
    end
  end

  assign keep_wide = WorkW'($signed(keep_q));

  // the selects are one-hot, so the operands are an and-or of them
  assign operand_x = ({WorkW{adder_sel_q.latency_low}} & WorkW'(meas_low_q)) |
      ({WorkW{adder_sel_q.borrow_high}} & WorkW'(meas_high_q)) |
      ({WorkW{adder_sel_q.latency_high}} & WorkW'(work_q[HalfW-1:0])) |
      ({WorkW{adder_sel_q.integrate}} & WorkW'(integral_q)) |
      ({WorkW{adder_sel_q.add_output}} & keep_wide) |
      ({WorkW{adder_sel_q.clamp_output}} & work_q);
  assign operand_y = ({WorkW{adder_sel_q.latency_low}} & WorkW'(latency_low)) |
      ({WorkW{adder_sel_q.latency_high}} & WorkW'(latency_high)) |
      ({WorkW{work_y_sel_q}} & work_q) |
      ({WorkW{shifted_y_sel_q}} & WorkW'(shifted_q));
  assign carry_in = adder_sel_q.latency_low || (adder_sel_q.borrow_high && !meas_borrow_q) ||
      (adder_sel_q.latency_high && chain_q) || adder_sel_q.clamp_output;

  assign subtract = subtract_q;

  // adder, comparator and E saturation
  logic [HalfW-1:0] error_sat;

  bmcr_loop_alu #(
      .WorkW     (WorkW),
      .HalfW     (HalfW),
      .ErrorHighW(HalfW)
  ) u_alu (
      .operand_x_i  (operand_x),
      .operand_y_i  (operand_y),
      .subtract_i   (subtract),
      .carry_i      (carry_in),
      .sum_o        (sum),
      .chain_carry_o(chain_carry),
      .compare_i    (compared),
      .bound_i      (bound),
      .negative_o   (negative),
      .exceeds_o    (exceeds),
      .error_high_i (work_q[HalfW-1:0]),
      .error_low_i  (keep_q),
      .error_o      (error_sat)
  );

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      SeqLatencyLow: begin
        keep_q  <= sum[HalfW-1:0];
        chain_q <= chain_carry;
      end
      SeqBorrowHigh, SeqLatencyHigh, SeqTickIntegrate, SeqTickOutput, SeqTickClampOutput: begin
        work_q <= sum;
      end
      SeqSaturate: work_q <= WorkW'($signed(error_sat));
      SeqTickProportional: good_q <= !exceeds;
      SeqTickSum: begin
        work_q <= sum;
        bad_q  <= exceeds;
      end
      SeqTickIntegral: work_q <= WorkW'(shifted_q);
      SeqTickClampIntegral: begin
        keep_q <= clamped;
        work_q <= WorkW'(shifted_q);
      end
      default: ;
    endcase
    if (start_tick) begin
      work_fresh_q <= fresh_q && !tick_step_q;
    end
  end

  // lock counting over ticks; a tick without a measurement extends the
  // current run
  logic [CountW-1:0] count_next;
  logic lock_next;

  bmcr_lock_runs #(
      .CountW(CountW)
  ) u_lock_runs (
      .count_i     (count_q),
      .count_bad_i (count_bad_q),
      .locked_i    (locked_q),
      .good_i      (good_q),
      .bad_i       (bad_q),
      .lock_count_i(loop_ctl_i.lock_count),
      .count_o     (count_next),
      .locked_o    (lock_next)
  );

  // tick write
  logic tick_write;
  logic update;
  logic [MissW-1:0] miss_next;
  logic enter_holdover;
  logic meas_commit;
  logic meas_beyond;

  assign tick_write = state_q == SeqTickWrite && enable;
  assign update = work_fresh_q;
  assign miss_next = miss_count_q + MissW'(miss_count_q != '1);
  assign enter_holdover = !update && !holdover_q && miss_next >= loop_ctl_i.holdover_ticks;
  assign meas_commit = state_q == SeqCommit && !commit_stale_q && enable;
  assign meas_beyond = !locked_q && exceeds;

  // a measurement overdue against the interval of the last update leaves the
  // word to the integrator alone
  logic [IntervalW-1:0] update_interval_q;
  logic hold_integral;

  assign hold_integral = !update && (enter_holdover || interval > update_interval_q);

  // An unlock keeps I when the output saturated, since the stronger
  // acquisition term saturates it the same way, or when the hand-over sum
  // lies beyond the limit, where no integrator keeps the word continuous.
  logic handover_keep;

  assign handover_keep = locked_q && (saturated_high_q || saturated_low_q || exceeds);

  // reference changes that meet a tick wait for its end
  assign change_now = (ref_change_i || change_pending_q) && !tick_pending_q && !ticking;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_pending_q <= 1'b0;
    end else if (!enable) begin
      change_pending_q <= 1'b0;
    end else begin
      change_pending_q <= (ref_change_i || change_pending_q) && !change_now;
    end
  end

  // lock state and counts
  logic locked_d;

  always_comb begin
    locked_d = locked_q;
    if (tick_write) begin
      if (tick_step_q || enter_holdover) begin
        locked_d = 1'b0;
      end else if (update) begin
        locked_d = lock_next;
      end
    end else if (change_now) begin
      locked_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q      <= 1'b0;
      lock_change_q <= 1'b0;
      count_q       <= '0;
      count_bad_q   <= 1'b0;
    end else if (!enable) begin
      locked_q      <= 1'b0;
      lock_change_q <= locked_q;
      count_q       <= '0;
      count_bad_q   <= 1'b0;
    end else begin
      locked_q      <= locked_d;
      lock_change_q <= locked_d != locked_q;
      // a step, holdover, a change of reference and a realignment end both runs,
      // so the next lock is earned on the new timing
      if (tick_write) begin
        if (tick_step_q || enter_holdover) begin
          count_q     <= '0;
          count_bad_q <= 1'b0;
        end else if (update) begin
          count_q     <= count_next;
          count_bad_q <= !good_q;
        end else if (count_q != '0 && count_q != '1) begin
          count_q <= count_q + 1'b1;
        end
      end else if (change_now || (meas_commit && meas_beyond)) begin
        count_q     <= '0;
        count_bad_q <= 1'b0;
      end
    end
  end

  // integrator, output and holdover
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integral_q        <= '0;
      output_q          <= '0;
      saturated_high_q  <= 1'b0;
      saturated_low_q   <= 1'b0;
      miss_count_q      <= '0;
      update_interval_q <= '0;
      holdover_q        <= 1'b0;
    end else if (!enable) begin
      integral_q        <= '0;
      output_q          <= '0;
      saturated_high_q  <= 1'b0;
      saturated_low_q   <= 1'b0;
      miss_count_q      <= '0;
      update_interval_q <= '0;
      holdover_q        <= 1'b0;
    end else if (state_q == SeqTickClampOutput && update) begin
      output_q         <= clamped;
      saturated_high_q <= exceeds && !negative;
      saturated_low_q  <= exceeds && negative;
    end else if (tick_write) begin
      if (update) begin
        integral_q        <= lock_next != locked_q && !handover_keep ? clamped : keep_q;
        miss_count_q      <= '0;
        update_interval_q <= interval;
        holdover_q        <= 1'b0;
      end else begin
        miss_count_q <= miss_next;
        if (enter_holdover) begin
          holdover_q <= 1'b1;
        end
        if (hold_integral) begin
          output_q <= keep_q;
        end
      end
    end
  end

  // fresh measurement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else if (!enable || change_now) begin
      fresh_q <= 1'b0;
    end else if (meas_commit && !meas_beyond) begin
      fresh_q <= 1'b1;
    end else if (tick_write) begin
      fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas_commit && !meas_beyond) begin
      fresh_error_q <= work_q[ErrorW-1:0];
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
        phase_error_q <= work_q[ErrorW-1:0];
      end
      realign_q    <= meas_commit && meas_beyond;
      freq_valid_q <= tick_write;
      if (tick_write) begin
        freq_q <= hold_integral ? keep_q : output_q;
      end
    end
  end

  // fields that belong to the rate estimator, and the time base's period,
  // since each measurement brings its own
  logic unused_inputs;

  assign unused_inputs = ^{
    ref_meas_i.stream,
    ref_meas_i.overshoot,
    ref_meas_i.fill,
    period_i,
    loop_ctl_i.rate_kp_shift,
    loop_ctl_i.rate_ki_shift,
    loop_ctl_i.fill_kp_shift,
    loop_ctl_i.fill_ki_shift,
    loop_ctl_i.fill_limit,
    sum[WorkW-1:HalfW]
  };

  assign freq_o = freq_q;
  assign freq_valid_o = freq_valid_q;
  assign realign_o = realign_q;
  assign locked_o = locked_q;
  assign holdover_o = holdover_q;
  assign lock_change_o = lock_change_q;
  assign phase_error_o = phase_error_q;

`ifndef SYNTHESIS
  // A limit written while a tick runs is taken by the clamps that follow, so
  // each value is checked against the largest limit in force since its tick
  // began, and the word against the bound of the value it carries.
  logic [HalfW-1:0] tick_limit_q;
  logic [HalfW-1:0] tick_limit;
  logic [HalfW-1:0] output_limit_q;
  logic [HalfW-1:0] word_limit_q;

  assign tick_limit = idle || limit_q > tick_limit_q ? limit_q : tick_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_limit_q   <= '0;
      output_limit_q <= '0;
      word_limit_q   <= '0;
    end else begin
      tick_limit_q <= tick_limit;
      if (state_q == SeqTickClampOutput && update) begin
        output_limit_q <= limit_q;
      end else if (tick_write && hold_integral) begin
        output_limit_q <= tick_limit;
      end
      if (tick_write) begin
        word_limit_q <= hold_integral ? tick_limit : output_limit_q;
      end
    end
  end

  // verilog_format: off
  /* verilator lint_off SYNCASYNCNET */
  // integrator and output inside their clamps when written
  a_integral_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_write && update |->
      $signed(keep_q) <= $signed(tick_limit) && $signed(keep_q) >= -$signed(tick_limit) &&
      $signed(clamped) <= $signed(limit_q) && $signed(clamped) >= -$signed(limit_q));

  a_output_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SeqTickClampOutput && update |->
      $signed(clamped) <= $signed(limit_q) && $signed(clamped) >= -$signed(limit_q));

  a_hold_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_write && hold_integral |->
      $signed(keep_q) <= $signed(tick_limit) && $signed(keep_q) >= -$signed(tick_limit));

  a_word_limited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      freq_valid_o |-> freq_o <= $signed(word_limit_q) && freq_o >= -$signed(word_limit_q));

  // adder selects follow the state
  a_adder_sel_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adder_sel_q == adder_sel_t'{
          latency_low: state_q == SeqLatencyLow,
          borrow_high: state_q == SeqBorrowHigh,
          latency_high: state_q == SeqLatencyHigh,
          integrate: state_q inside {SeqTickSum, SeqTickIntegrate},
          add_output: state_q == SeqTickOutput,
          clamp_output: state_q == SeqTickClampOutput
      });

  a_bound_sel_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bound_sel_q == bound_sel_t'{
          half_frame: state_q == SeqCommit,
          lock: state_q == SeqTickProportional,
          unlock: state_q == SeqTickSum,
          limit: !(state_q inside {SeqCommit, SeqTickProportional, SeqTickSum})
      });

  a_compare_error_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compare_error_q == (state_q inside {SeqTickProportional, SeqTickSum}));

  a_shifted_y_sel_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      shifted_y_sel_q == (state_q inside {SeqTickSum, SeqTickClampOutput}));

  a_subtract_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      subtract_q == (state_q inside {SeqLatencyLow, SeqBorrowHigh, SeqLatencyHigh,
                                     SeqTickClampOutput}));

  // events are far enough apart for the sequence
  a_tick_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_i && enable |-> !tick_pending_q && !ticking);

  a_commit_outside_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meas_commit |-> !tick_write);

  // no measurement from before a change of reference reaches a later tick
  a_change_drops_measurements :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      change_now && enable && !ref_meas_valid_i
      |=> !fresh_q && !meas_pending_q && (!committing || commit_stale_q));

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
