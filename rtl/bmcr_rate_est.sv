module bmcr_rate_est
  import bmcr_pkg::*;
#(
    // every unit takes the configuration, though no size here depends on it
    /* verilator lint_off UNUSEDPARAM */
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  bmcr_global_ctl_t                     global_ctl_i,
    input  bmcr_stream_ctl_t                     stream_ctl_i     [NumStreams],
    input  bmcr_loop_ctl_t                       loop_ctl_i,
    input  logic                                 step_i,
    input  logic                [   PeriodW-1:0] period_i,
    input  logic                                 rate_meas_valid_i,
    input  bmcr_meas_t                           rate_meas_i,
    input  bmcr_stream_status_t                  status_i         [NumStreams],
    output logic                                 prod_valid_o,
    output bmcr_prod_req_t                       prod_o,
    input  logic                                 prod_ready_i,
    input  logic                                 prod_rsp_valid_i,
    input  logic signed         [     ProdW-1:0] prod_rsp_i,
    output logic                [    RatioW-1:0] ratio_o          [NumStreams],
    output logic                [NumStreams-1:0] locked_o,
    output logic                [NumStreams-1:0] lock_change_o,
    output logic signed         [    ErrorW-1:0] phase_error_o    [NumStreams]
);

  localparam int unsigned HalfW = 32;
  localparam int unsigned WideW = TimeW + 1;
  localparam int unsigned SumW = ErrorW + 2;
  localparam int unsigned FillW = ErrorW + 1;
  localparam int unsigned OperandW = ProdBW;
  localparam int unsigned OperandShift = 9;
  localparam int unsigned ProductShift = 14;
  localparam int unsigned OvershootW = ProdW - ProductShift;
  localparam int unsigned CountW = 8;
  localparam int unsigned FillShiftW = 6;
  localparam int unsigned LatencyShift = FracW;

  localparam logic signed [ErrorW-1:0] ErrorMax = {1'b0, {(ErrorW - 1) {1'b1}}};
  localparam logic signed [ErrorW-1:0] RatioLimit = 32'sd4_294_967;

  typedef enum logic [3:0] {
    RateIdle,
    RateRequest,
    RateWait,
    RateUnderLow,
    RateUnderHigh,
    RateErrorLow,
    RateErrorHigh,
    RateErrorSat,
    RateGains,
    RateIntegrate,
    RateClampIntegral,
    RateOutput,
    RateClampOutput,
    RateWrite
  } rate_state_e;

  function automatic logic signed [ErrorW-1:0] clamp_limit(logic signed [SumW-1:0] value,
                                                           logic signed [ErrorW-1:0] limit);
    logic signed [SumW-1:0] high;
    logic signed [SumW-1:0] low;
    high = SumW'(limit);
    low  = -SumW'(limit);
    if (value > high) begin
      return limit;
    end else if (value < low) begin
      return -limit;
    end
    return ErrorW'(value);
  endfunction

  // right shift by k, or a left shift by -k saturated to 32 bits
  function automatic logic signed [FillW-1:0] fill_shift(logic signed [FillW-1:0] value,
                                                         logic signed [FillShiftW-1:0] shift);
    logic signed [FillW+ErrorW-1:0] wide;
    logic [FillShiftW-1:0] amount;
    logic signed [ErrorW-1:0] bound;
    if (!shift[FillShiftW-1]) begin
      return value >>> shift;
    end
    amount = -shift;
    wide   = (FillW + ErrorW)'(value) <<< amount;
    if (!(&wide[FillW+ErrorW-1:ErrorW-1]) && |wide[FillW+ErrorW-1:ErrorW-1]) begin
      bound = value[FillW-1] ? ~ErrorMax : ErrorMax;
      return FillW'(bound);
    end
    return FillW'(wide);
  endfunction

  function automatic logic [1:0] frame_shift(bmcr_rate_e rate);
    unique case (rate)
      Rate96k:  return 2'd1;
      Rate192k: return 2'd2;
      default:  return 2'd0;
    endcase
  endfunction

  // streams that play as resampled streams
  logic [NumStreams-1:0] resampled;

  for (genvar s = 0; s < NumStreams; s++) begin : g_resampled
    assign resampled[s] = status_i[s].state == StPlaying && global_ctl_i.ref_select != StreamW'(s);
  end

  // arrival stage 1: departure - due - latency as a carry-save pair, low half,
  // fill error and product operands
  logic [TimeW-1:0] latency;
  logic [PeriodW-1:0] frame_period;
  logic [TimeW-1:0] csa_sum;
  logic [TimeW-1:0] csa_carry;
  logic [HalfW:0] low_sum;
  logic arrive1_valid_q;
  logic [StreamW-1:0] arrive1_stream_q;
  logic [HalfW-1:0] arrive1_low_q;
  logic arrive1_carry_q;
  logic [HalfW-1:0] arrive1_sum_high_q;
  logic [HalfW-1:0] arrive1_carry_high_q;
  logic [OperandW-1:0] arrive1_overshoot_q;
  logic [OperandW-1:0] arrive1_frame_q;
  logic signed [FillW-1:0] arrive1_fill_error_q;

  assign latency = TimeW'($signed(global_ctl_i.codec_latency_ns)) << LatencyShift;
  assign frame_period = period_i >> frame_shift(stream_ctl_i[rate_meas_i.stream].rate);

  // the two inverted operands need +2: one as the free carry bit, one as carry-in
  assign csa_sum = rate_meas_i.departure ^ ~rate_meas_i.due ^ ~latency;
  assign csa_carry = {
    (rate_meas_i.departure[TimeW-2:0] & ~rate_meas_i.due[TimeW-2:0]) |
        (rate_meas_i.departure[TimeW-2:0] & ~latency[TimeW-2:0]) |
        (~rate_meas_i.due[TimeW-2:0] & ~latency[TimeW-2:0]),
    1'b1
  };
  assign low_sum = {1'b0, csa_sum[HalfW-1:0]} + {1'b0, csa_carry[HalfW-1:0]} + (HalfW + 1)'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive1_valid_q  <= 1'b0;
      arrive1_stream_q <= '0;
    end else begin
      arrive1_valid_q  <= rate_meas_valid_i;
      arrive1_stream_q <= rate_meas_i.stream;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rate_meas_valid_i) begin
      arrive1_low_q <= low_sum[HalfW-1:0];
      arrive1_carry_q <= low_sum[HalfW];
      arrive1_sum_high_q <= csa_sum[TimeW-1:HalfW];
      arrive1_carry_high_q <= csa_carry[TimeW-1:HalfW];
      arrive1_overshoot_q <= rate_meas_i.overshoot[PosFracW-1:OperandShift];
      arrive1_frame_q <= OperandW'(frame_period >> OperandShift);
      arrive1_fill_error_q <= FillW'(status_i[rate_meas_i.stream].fill) -
          FillW'({stream_ctl_i[rate_meas_i.stream].fill_target, {FracW{1'b0}}});
    end
  end

  // arrival stage 2: high half, then the measurement waits in its stream's slot
  logic [TimeW-1:0] arrive_difference;
  logic arrive_store;

  assign arrive_difference = {
    arrive1_sum_high_q + arrive1_carry_high_q + HalfW'(arrive1_carry_q), arrive1_low_q
  };
  assign arrive_store = arrive1_valid_q && resampled[arrive1_stream_q];

  logic [NumStreams-1:0] full_q;
  logic [TimeW-1:0] slot_difference_q[NumStreams];
  logic [OperandW-1:0] slot_overshoot_q[NumStreams];
  logic [OperandW-1:0] slot_frame_q[NumStreams];
  logic signed [FillW-1:0] slot_fill_error_q[NumStreams];

  // sequence
  rate_state_e state_q;
  logic [StreamW-1:0] current_q;
  logic abandon_q;
  logic busy;
  logic start;
  logic [StreamW-1:0] pick;
  logic [StreamW-1:0] last_q;
  logic [NumStreams-1:0] waiting;
  logic write;

  assign busy  = state_q != RateIdle;
  assign write = state_q == RateWrite && !abandon_q;

  // round robin among waiting streams
  always_comb begin
    waiting = full_q;
    if (busy) begin
      waiting[current_q] = 1'b0;
    end
    pick = last_q;
    for (int offset = NumStreams; offset >= 1; offset--) begin
      if (waiting[StreamW'(last_q+StreamW'(offset))]) begin
        pick = StreamW'(last_q + StreamW'(offset));
      end
    end
  end

  assign start = !busy && waiting != '0;

  // a slot stays full until its measurement is written, so that the sequence
  // reads it in place
  for (genvar s = 0; s < NumStreams; s++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        full_q[s] <= 1'b0;
      end else if (!resampled[s]) begin
        full_q[s] <= 1'b0;
      end else if (arrive_store && arrive1_stream_q == StreamW'(s)) begin
        full_q[s] <= 1'b1;
      end else if (write && current_q == StreamW'(s)) begin
        full_q[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (arrive_store && arrive1_stream_q == StreamW'(s)) begin
        slot_difference_q[s] <= arrive_difference;
        slot_overshoot_q[s]  <= arrive1_overshoot_q;
        slot_frame_q[s]      <= arrive1_frame_q;
        slot_fill_error_q[s] <= arrive1_fill_error_q;
      end
    end
  end

  // a stream that stops being resampled abandons its sequence, whose product
  // job still runs to its response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandon_q <= 1'b0;
    end else if (start) begin
      abandon_q <= 1'b0;
    end else if (busy && !resampled[current_q]) begin
      abandon_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= RateIdle;
      current_q <= '0;
      last_q    <= '0;
    end else begin
      unique case (state_q)
        RateIdle: begin
          if (start) begin
            state_q   <= RateRequest;
            current_q <= pick;
            last_q    <= pick;
          end
        end
        RateRequest: if (prod_ready_i) state_q <= RateWait;
        RateWait: if (prod_rsp_valid_i) state_q <= RateUnderLow;
        RateUnderLow: state_q <= RateUnderHigh;
        RateUnderHigh: state_q <= RateErrorLow;
        RateErrorLow: state_q <= RateErrorHigh;
        RateErrorHigh: state_q <= RateErrorSat;
        RateErrorSat: state_q <= RateGains;
        RateGains: state_q <= RateIntegrate;
        RateIntegrate: state_q <= RateClampIntegral;
        RateClampIntegral: state_q <= RateOutput;
        RateOutput: state_q <= RateClampOutput;
        RateClampOutput: state_q <= RateWrite;
        RateWrite: state_q <= RateIdle;
        default: state_q <= RateIdle;
      endcase
    end
  end

  // per-stream loop state
  logic signed [ErrorW-1:0] integral_q[NumStreams];
  logic signed [ErrorW-1:0] offset_q[NumStreams];
  logic signed [ErrorW-1:0] theta_q[NumStreams];
  logic signed [ErrorW-1:0] trim_q[NumStreams];
  logic [NumStreams-1:0] saturated_high_q;
  logic [NumStreams-1:0] saturated_low_q;
  logic [CountW-1:0] good_count_q[NumStreams];
  logic [CountW-1:0] bad_count_q[NumStreams];
  logic [NumStreams-1:0] locked_q;
  logic [NumStreams-1:0] first_q;
  logic [NumStreams-1:0] step_deferred_q;
  logic [NumStreams-1:0] lock_change_q;
  logic signed [ErrorW-1:0] phase_error_q[NumStreams];

  // working registers
  logic [TimeW-1:0] work_difference;
  logic signed [FillW-1:0] work_fill_error;
  logic [OperandW-1:0] work_overshoot_q;
  logic [OperandW-1:0] work_frame_q;
  logic signed [OvershootW-1:0] work_overshoot_time_q;
  logic [HalfW-1:0] work_under_low_q;
  logic work_under_borrow_q;
  logic signed [TimeW-1:0] work_under_q;
  logic [HalfW-1:0] work_error_low_q;
  logic work_error_borrow_q;
  logic signed [HalfW:0] work_error_high_q;
  logic signed [ErrorW-1:0] work_theta_init_q;
  logic signed [FillW-1:0] work_fill_ki_q;
  logic signed [FillW-1:0] work_fill_kp_q;
  logic signed [ErrorW-1:0] work_error_q;
  logic signed [ErrorW-1:0] work_trim_init_q;
  logic signed [SumW-1:0] work_trim_sum_q;
  logic signed [ErrorW-1:0] work_proportional_q;
  logic signed [ErrorW-1:0] work_derivative_q;
  logic [ErrorW-1:0] work_magnitude_q;
  logic signed [ErrorW-1:0] work_trim_q;
  logic signed [SumW-1:0] work_integral_sum_q;
  logic signed [SumW-1:0] work_theta_sum_q;
  logic work_good_q;
  logic work_bad_q;
  logic signed [ErrorW-1:0] work_integral_q;
  logic signed [ErrorW-1:0] work_theta_q;
  logic signed [SumW-1:0] work_output_sum_q;
  logic signed [ErrorW-1:0] work_output_q;
  logic work_high_q;
  logic work_low_q;
  logic [CountW-1:0] work_good_count_q;
  logic [CountW-1:0] work_bad_count_q;
  logic work_locked_q;
  logic signed [ErrorW-1:0] fill_limit;

  // limit registered, the clamps follow a register write one cycle later
  always_ff @(posedge clk_i) begin
    fill_limit <= loop_ctl_i.fill_limit[ErrorW-1] ? ErrorMax : loop_ctl_i.fill_limit;
  end

  // product job: overshoot times frame period
  assign prod_valid_o = state_q == RateRequest;
  assign prod_o.a = {1'b0, work_overshoot_q};
  assign prod_o.b = work_frame_q;

  assign work_difference = slot_difference_q[current_q];
  assign work_fill_error = slot_fill_error_q[current_q];

  always_ff @(posedge clk_i) begin
    if (start) begin
      work_overshoot_q <= slot_overshoot_q[pick];
      work_frame_q     <= slot_frame_q[pick];
    end
    if (state_q == RateWait && prod_rsp_valid_i) begin
      work_overshoot_time_q <= prod_rsp_i[ProdW-1:ProductShift];
    end
  end

  // U = departure - due - latency - ov, in halves
  logic [HalfW:0] under_low;
  logic signed [TimeW-1:0] overshoot_wide;

  assign overshoot_wide = TimeW'(work_overshoot_time_q);
  assign under_low = {1'b0, work_difference[HalfW-1:0]} - {1'b0, overshoot_wide[HalfW-1:0]};

  always_ff @(posedge clk_i) begin
    if (state_q == RateUnderLow) begin
      work_under_low_q    <= under_low[HalfW-1:0];
      work_under_borrow_q <= under_low[HalfW];
    end
    if (state_q == RateUnderHigh) begin
      work_under_q <= {
        work_difference[TimeW-1:HalfW] - overshoot_wide[TimeW-1:HalfW] -
            HalfW'(work_under_borrow_q),
        work_under_low_q
      };
    end
  end

  // U - theta in halves, the first trim and the fill shifts
  logic signed [ErrorW-1:0] theta_current;
  logic [HalfW:0] error_low;
  logic signed [ErrorW-1:0] under_sat;

  assign theta_current = theta_q[current_q];
  assign error_low = {1'b0, work_under_q[HalfW-1:0]} - {1'b0, theta_current};

  always_comb begin
    under_sat = ErrorW'(work_under_q);
    if (!(&work_under_q[TimeW-1:ErrorW-1]) && |work_under_q[TimeW-1:ErrorW-1]) begin
      under_sat = work_under_q[TimeW-1] ? ~ErrorMax : ErrorMax;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RateErrorLow) begin
      work_error_low_q    <= error_low[HalfW-1:0];
      work_error_borrow_q <= error_low[HalfW];
      work_theta_init_q   <= under_sat;
      work_fill_ki_q      <= fill_shift(work_fill_error, loop_ctl_i.fill_ki_shift);
      work_fill_kp_q      <= fill_shift(work_fill_error, loop_ctl_i.fill_kp_shift);
    end
    if (state_q == RateErrorHigh) begin
      work_error_high_q <= (HalfW + 1)'($signed(work_under_q[TimeW-1:HalfW])) - (HalfW + 1)
          '($signed({HalfW{theta_current[ErrorW-1]}})) - (HalfW + 1)'(work_error_borrow_q);
    end
  end

  // saturate E, first trim and the fill integrator sum
  logic signed [ WideW-1:0] error_wide;
  logic signed [ErrorW-1:0] error_sat;
  logic signed [ErrorW-1:0] trim_init;

  assign error_wide = {work_error_high_q, work_error_low_q};

  always_comb begin
    error_sat = ErrorW'(error_wide);
    if (!(&error_wide[WideW-1:ErrorW-1]) && |error_wide[WideW-1:ErrorW-1]) begin
      error_sat = error_wide[WideW-1] ? ~ErrorMax : ErrorMax;
    end
    trim_init = -work_theta_init_q;
    if (work_theta_init_q == ~ErrorMax) begin
      trim_init = ErrorMax;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RateErrorSat) begin
      work_error_q     <= error_sat;
      work_trim_init_q <= trim_init;
      work_trim_sum_q  <= SumW'(trim_q[current_q]) + SumW'(work_fill_ki_q);
    end
  end

  // gains, magnitude and the fill integrator
  always_ff @(posedge clk_i) begin
    if (state_q == RateGains) begin
      work_proportional_q <= work_error_q >>> loop_ctl_i.rate_kp_shift;
      work_derivative_q <= work_error_q >>> loop_ctl_i.rate_ki_shift;
      work_magnitude_q <= work_error_q[ErrorW-1] ? ErrorW'(-work_error_q) : ErrorW'(work_error_q);
      work_trim_q <= clamp_limit(work_trim_sum_q, fill_limit);
    end
  end

  // anti-windup, ratio integrator and trim sums
  logic signed [ErrorW-1:0] derivative;

  always_comb begin
    derivative = work_derivative_q;
    if ((saturated_high_q[current_q] && work_derivative_q > 0) ||
        (saturated_low_q[current_q] && work_derivative_q < 0)) begin
      derivative = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RateIntegrate) begin
      work_integral_sum_q <= SumW'(integral_q[current_q]) + SumW'(derivative);
      work_theta_sum_q    <= SumW'(work_trim_q) + SumW'(work_fill_kp_q);
      work_good_q         <= work_magnitude_q <= loop_ctl_i.lock_threshold;
      work_bad_q          <= work_magnitude_q > loop_ctl_i.unlock_threshold;
    end
  end

  // clamps and lock counting
  logic [CountW-1:0] good_next;
  logic [CountW-1:0] bad_next;
  logic lock_next;
  logic [CountW-1:0] good_current;
  logic [CountW-1:0] bad_current;
  logic locked_current;

  assign good_current   = good_count_q[current_q];
  assign bad_current    = bad_count_q[current_q];
  assign locked_current = locked_q[current_q];

  always_comb begin
    good_next = '0;
    bad_next  = '0;
    if (work_good_q) begin
      good_next = good_current + CountW'(good_current != '1);
    end else if (work_bad_q) begin
      bad_next = bad_current + CountW'(bad_current != '1);
    end
    lock_next = locked_current;
    if (!locked_current && work_good_q && good_next >= loop_ctl_i.lock_count) begin
      lock_next = 1'b1;
    end else if (locked_current && work_bad_q && bad_next >= loop_ctl_i.lock_count) begin
      lock_next = 1'b0;
    end
    if (lock_next != locked_current) begin
      good_next = '0;
      bad_next  = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RateClampIntegral) begin
      work_integral_q   <= clamp_limit(work_integral_sum_q, RatioLimit);
      work_theta_q      <= -clamp_limit(work_theta_sum_q, fill_limit);
      work_good_count_q <= good_next;
      work_bad_count_q  <= bad_next;
      work_locked_q     <= lock_next;
    end
  end

  // ratio offset
  logic signed [SumW-1:0] high_bound;
  logic signed [SumW-1:0] low_bound;

  assign high_bound = SumW'(RatioLimit);
  assign low_bound  = -SumW'(RatioLimit);

  always_ff @(posedge clk_i) begin
    if (state_q == RateOutput) begin
      work_output_sum_q <= SumW'(work_integral_q) + SumW'(work_proportional_q);
    end
    if (state_q == RateClampOutput) begin
      work_output_q <= clamp_limit(work_output_sum_q, RatioLimit);
      work_high_q   <= work_output_sum_q > high_bound;
      work_low_q    <= work_output_sum_q < low_bound;
    end
  end

  // write back
  logic [NumStreams-1:0] outstanding;

  for (genvar s = 0; s < NumStreams; s++) begin : g_state
    logic writing;
    logic first_write;

    assign outstanding[s] = full_q[s] || (arrive1_valid_q && arrive1_stream_q == StreamW'(s));
    assign writing = write && current_q == StreamW'(s);
    assign first_write = first_q[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        integral_q[s]       <= '0;
        offset_q[s]         <= '0;
        theta_q[s]          <= '0;
        trim_q[s]           <= '0;
        saturated_high_q[s] <= 1'b0;
        saturated_low_q[s]  <= 1'b0;
        good_count_q[s]     <= '0;
        bad_count_q[s]      <= '0;
        locked_q[s]         <= 1'b0;
        first_q[s]          <= 1'b1;
        step_deferred_q[s]  <= 1'b0;
        lock_change_q[s]    <= 1'b0;
        phase_error_q[s]    <= '0;
      end else if (!resampled[s]) begin
        integral_q[s]       <= '0;
        offset_q[s]         <= '0;
        theta_q[s]          <= '0;
        trim_q[s]           <= '0;
        saturated_high_q[s] <= 1'b0;
        saturated_low_q[s]  <= 1'b0;
        good_count_q[s]     <= '0;
        bad_count_q[s]      <= '0;
        locked_q[s]         <= 1'b0;
        first_q[s]          <= 1'b1;
        step_deferred_q[s]  <= 1'b0;
        lock_change_q[s]    <= locked_q[s];
      end else if (writing) begin
        first_q[s]         <= step_deferred_q[s] || step_i;
        step_deferred_q[s] <= 1'b0;
        if (first_write) begin
          theta_q[s]       <= work_theta_init_q;
          trim_q[s]        <= work_trim_init_q;
          lock_change_q[s] <= 1'b0;
        end else begin
          integral_q[s]       <= work_integral_q;
          offset_q[s]         <= work_output_q;
          theta_q[s]          <= work_theta_q;
          trim_q[s]           <= work_trim_q;
          saturated_high_q[s] <= work_high_q;
          saturated_low_q[s]  <= work_low_q;
          good_count_q[s]     <= work_good_count_q;
          bad_count_q[s]      <= work_bad_count_q;
          locked_q[s]         <= work_locked_q;
          lock_change_q[s]    <= work_locked_q != locked_q[s];
          phase_error_q[s]    <= work_error_q;
        end
      end else begin
        lock_change_q[s] <= 1'b0;
        if (step_i) begin
          if (outstanding[s]) begin
            step_deferred_q[s] <= 1'b1;
          end else begin
            first_q[s] <= 1'b1;
          end
        end
      end
    end

    assign ratio_o[s] = {1'b0, !offset_q[s][ErrorW-1], offset_q[s]};
  end

  assign locked_o      = locked_q;
  assign lock_change_o = lock_change_q;
  assign phase_error_o = phase_error_q;

  // fields that belong to the servo
  logic unused_inputs;

  assign unused_inputs = ^{
    loop_ctl_i.acq_kp_shift,
    loop_ctl_i.acq_ki_shift,
    loop_ctl_i.trk_kp_shift,
    loop_ctl_i.trk_ki_shift,
    loop_ctl_i.holdover_ticks,
    loop_ctl_i.freq_limit,
    global_ctl_i.enable,
    prod_rsp_i[ProductShift-1:0]
  };

`ifndef SYNTHESIS
  // verilog_format: off
  /* verilator lint_off SYNCASYNCNET */
  // product handshake
  a_prod_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prod_valid_o && !prod_ready_i |=> prod_valid_o && $stable(prod_o));

  a_prod_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prod_rsp_valid_i |-> state_q == RateWait);

  a_prod_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RateWait |-> !prod_valid_o);

  // a stream's measurement is taken before its next one arrives
  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrive_store |-> !full_q[arrive1_stream_q]);

  // integrators, trim and ratio inside their clamps
  for (genvar s = 0; s < NumStreams; s++) begin : g_check
    a_integral_clamped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        integral_q[s] <= RatioLimit && integral_q[s] >= -RatioLimit);

    a_ratio_limited :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ratio_o[s] <= RatioOne + RatioW'(RatioLimit) &&
        ratio_o[s] >= RatioOne - RatioW'(RatioLimit));

    a_ratio_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !$past(resampled[s]) |-> ratio_o[s] == RatioOne);
  end

  a_trim_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write && !first_q[current_q] |->
      work_trim_q <= fill_limit && work_trim_q >= -fill_limit &&
      work_theta_q <= fill_limit && work_theta_q >= -fill_limit);
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
