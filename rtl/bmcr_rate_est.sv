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
  localparam int unsigned HighW = 16;
  localparam int unsigned WorkW = HalfW + 2;
  localparam int unsigned Slots = NumStreams - 1;
  localparam int unsigned SlotIdW = 2;
  localparam int unsigned AdjustW = 24;
  localparam int unsigned FillW = 32;
  localparam int unsigned OperandW = ProdBW;
  localparam int unsigned OvershootShift = 10;
  localparam int unsigned FrameShift = 9;
  localparam int unsigned ProductShift = 13;
  localparam int unsigned ProductHighShift = ProdAW - ProductShift;
  localparam int unsigned CountW = 8;
  localparam int unsigned FillShiftW = 7;
  localparam int unsigned TrimShift = 8;
  localparam int unsigned MaxShift = 39;
  localparam int unsigned ShiftCountW = 6;
  localparam int unsigned LongShift = 8;
  localparam int unsigned ChainSteps = 4;
  localparam int unsigned LatencyShift = FracW;

  localparam logic [HalfW-1:0] ErrorMax = {1'b0, {(HalfW - 1) {1'b1}}};
  localparam logic [HalfW-1:0] ErrorMin = {1'b1, {(HalfW - 1) {1'b0}}};
  localparam logic [HalfW-1:0] RatioLimit = 32'd4_294_967;
  localparam logic signed [AdjustW-1:0] AdjustMax = AdjustW'(RatioLimit);

  typedef enum logic [5:0] {
    SeqIdle,
    SeqRequest,
    SeqWait,
    SeqOvershootHigh,
    SeqUnderLow,
    SeqLatencyLow,
    SeqOffsetLow,
    SeqThetaLow,
    SeqUnderHigh,
    SeqBorrowHigh,
    SeqLatencyHigh,
    SeqOffsetHigh,
    SeqThetaHigh,
    SeqSaturate,
    SeqGood,
    SeqBad,
    SeqFillIntegral,
    SeqShiftFillIntegral,
    SeqTrim,
    SeqCheckTrim,
    SeqClampTrim,
    SeqFillProportional,
    SeqShiftFillProportional,
    SeqTheta,
    SeqCheckTheta,
    SeqClampTheta,
    SeqNegateTheta,
    SeqShiftIntegral,
    SeqIntegrate,
    SeqClampIntegral,
    SeqShiftProportional,
    SeqOutput,
    SeqWrite,
    SeqFirst
  } seq_state_e;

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

  logic [HalfW-1:0] fill_limit;

  assign fill_limit = loop_ctl_i.fill_limit[HalfW-1] ? ErrorMax : loop_ctl_i.fill_limit;

  // sequence
  seq_state_e state_q;
  logic [StreamW-1:0] current_q;
  logic [SlotIdW-1:0] current_slot_q;
  logic abandon_q;
  logic busy;
  logic live;
  logic start;
  logic [SlotIdW-1:0] pick;
  logic [Slots-1:0] waiting;

  assign busy = state_q != SeqIdle;
  assign live = busy && !abandon_q && resampled[current_q];

  // slots: at most three streams are resampled and each sends at most one
  // measurement per word-clock period, so three slots take every measurement
  logic [Slots-1:0] slot_full_q;
  logic [StreamW-1:0] slot_stream_q[Slots];
  logic [HalfW-1:0] slot_low_q[Slots];
  logic [HighW-1:0] slot_high_q[Slots];
  logic [Slots-1:0] slot_borrow_q;
  logic [ProdAW-1:0] slot_overshoot_q[Slots];
  logic signed [FillW-1:0] slot_fill_q[Slots];
  logic [OperandW-1:0] slot_frame_q[Slots];

  // arrival: departure - due in two halves straight into a free slot
  logic [HalfW:0] arrive_low;
  logic [HighW-1:0] arrive_high;
  logic arrive;
  logic [Slots-1:0] slot_free;
  logic [Slots-1:0] arrive_write;
  logic [NumStreams-1:0] pending;

  assign arrive_low = {1'b0, rate_meas_i.departure[HalfW-1:0]} - {1'b0, rate_meas_i.due[HalfW-1:0]};
  assign arrive_high = rate_meas_i.departure[HalfW+HighW-1:HalfW] -
      rate_meas_i.due[HalfW+HighW-1:HalfW];
  assign arrive = rate_meas_valid_i && resampled[rate_meas_i.stream];

  // frame period operand from the period of the report's own edge
  logic [OperandW-1:0] arrive_frame;

  assign arrive_frame = OperandW'((rate_meas_i.period >> frame_shift(
      stream_ctl_i[rate_meas_i.stream].rate
  )) >> FrameShift);

  // the slot in the sequencer is read in place and stays taken until the end
  always_comb begin
    slot_free = ~slot_full_q;
    if (busy) begin
      slot_free[current_slot_q] = 1'b0;
    end
    arrive_write = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (slot_free[k]) begin
        arrive_write = '0;
        arrive_write[k] = arrive;
      end
    end
  end

  for (genvar k = 0; k < Slots; k++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (arrive_write[k]) begin
        slot_stream_q[k]    <= rate_meas_i.stream;
        slot_low_q[k]       <= arrive_low[HalfW-1:0];
        slot_high_q[k]      <= arrive_high;
        slot_borrow_q[k]    <= arrive_low[HalfW];
        slot_overshoot_q[k] <= rate_meas_i.overshoot[OvershootW-1:OvershootShift];
        slot_fill_q[k]      <= rate_meas_i.fill;
        slot_frame_q[k]     <= arrive_frame;
      end
    end
  end

  always_comb begin
    pending = '0;
    for (int k = 0; k < Slots; k++) begin
      if (slot_full_q[k]) begin
        pending[slot_stream_q[k]] = 1'b1;
      end
    end
  end

  // lowest waiting slot first
  always_comb begin
    waiting = slot_full_q;
    if (busy) begin
      waiting[current_slot_q] = 1'b0;
    end
    pick = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (waiting[k]) begin
        pick = SlotIdW'(k);
      end
    end
  end

  assign start = !busy && waiting != '0;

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

  // per-stream loop state
  logic [HalfW-1:0] offset_low_q[NumStreams];
  logic [HighW-1:0] offset_high_q[NumStreams];
  logic signed [HalfW-1:0] theta_q[NumStreams];
  logic signed [HalfW-1:0] trim_q[NumStreams];
  logic signed [AdjustW-1:0] integral_q[NumStreams];
  logic signed [AdjustW-1:0] adjust_q[NumStreams];
  logic [NumStreams-1:0] saturated_high_q;
  logic [NumStreams-1:0] saturated_low_q;
  logic [CountW-1:0] count_q[NumStreams];
  logic [NumStreams-1:0] count_bad_q;
  logic [NumStreams-1:0] locked_q;
  logic [NumStreams-1:0] first_q;
  logic [NumStreams-1:0] step_deferred_q;
  logic [NumStreams-1:0] lock_change_q;
  logic signed [ErrorW-1:0] phase_error_q[NumStreams];

  // working registers
  logic signed [WorkW-1:0] work_q;
  logic [HalfW-1:0] keep_q;
  logic [ChainSteps-1:0] chain_q;
  logic [WorkW-HalfW-1:0] overshoot_high_q;
  logic good_q;
  logic bad_q;
  logic [ShiftCountW-1:0] shift_count_q;
  logic shift_left_q;

  logic first;
  logic [HalfW-1:0] theta_current;

  assign first = first_q[current_q];
  assign theta_current = theta_q[current_q];

  // theta counts 2^-8 ns, and E takes it scaled to 2^-16 ns
  logic [HalfW-1:0] theta_low;
  logic [HalfW-1:0] theta_high;

  assign theta_low  = {theta_current[HalfW-TrimShift-1:0], TrimShift'(0)};
  assign theta_high = HalfW'($signed(theta_current[HalfW-1:HalfW-TrimShift]));

  // next state
  seq_state_e state_next;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      SeqIdle: if (start) state_next = SeqRequest;
      SeqRequest: if (prod_ready_i) state_next = SeqWait;
      SeqWait: begin
        if (prod_rsp_valid_i) begin
          state_next = slot_overshoot_q[current_slot_q][ProdAW-1] ? SeqOvershootHigh : SeqUnderLow;
        end
      end
      SeqOvershootHigh: state_next = SeqUnderLow;
      SeqUnderLow: state_next = SeqLatencyLow;
      SeqLatencyLow: state_next = first ? SeqUnderHigh : SeqOffsetLow;
      SeqOffsetLow: state_next = SeqThetaLow;
      SeqThetaLow: state_next = SeqUnderHigh;
      SeqUnderHigh: state_next = SeqBorrowHigh;
      SeqBorrowHigh: state_next = SeqLatencyHigh;
      SeqLatencyHigh: state_next = first ? SeqFirst : SeqOffsetHigh;
      SeqOffsetHigh: state_next = SeqThetaHigh;
      SeqThetaHigh: state_next = SeqSaturate;
      SeqSaturate: state_next = SeqGood;
      SeqGood: state_next = SeqBad;
      SeqBad: state_next = SeqFillIntegral;
      SeqFillIntegral: state_next = SeqShiftFillIntegral;
      SeqShiftFillIntegral: if (shift_count_q == '0) state_next = SeqTrim;
      SeqTrim: state_next = SeqCheckTrim;
      SeqCheckTrim: state_next = SeqClampTrim;
      SeqClampTrim: state_next = SeqFillProportional;
      SeqFillProportional: state_next = SeqShiftFillProportional;
      SeqShiftFillProportional: if (shift_count_q == '0) state_next = SeqTheta;
      SeqTheta: state_next = SeqCheckTheta;
      SeqCheckTheta: state_next = SeqClampTheta;
      SeqClampTheta: state_next = SeqNegateTheta;
      SeqNegateTheta: state_next = SeqShiftIntegral;
      SeqShiftIntegral: if (shift_count_q == '0) state_next = SeqIntegrate;
      SeqIntegrate: state_next = SeqClampIntegral;
      SeqClampIntegral: state_next = SeqShiftProportional;
      SeqShiftProportional: if (shift_count_q == '0) state_next = SeqOutput;
      SeqOutput: state_next = SeqWrite;
      SeqWrite: state_next = SeqIdle;
      SeqFirst: state_next = SeqIdle;
      default: state_next = SeqIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SeqIdle;
      current_q      <= '0;
      current_slot_q <= '0;
    end else begin
      state_q <= state_next;
      if (start) begin
        current_q      <= slot_stream_q[pick];
        current_slot_q <= pick;
      end
    end
  end

  // The adder's operand selects are decoded from the next state into one-hot
  // flops, because the state decode ahead of the carry chain missed the cycle.
  typedef enum int unsigned {
    AddOvershootHigh,
    AddUnderLow,
    AddLatencyLow,
    AddOffsetLow,
    AddThetaLow,
    AddUnderHigh,
    AddBorrowHigh,
    AddLatencyHigh,
    AddOffsetHigh,
    AddThetaHigh,
    AddFill,
    AddTrim,
    AddTheta,
    AddClamp,
    AddNegate,
    AddIntegrate,
    AddOutput,
    AddFirst,
    AddSteps
  } add_step_e;

  function automatic logic [AddSteps-1:0] add_decode(seq_state_e state);
    logic [AddSteps-1:0] step;
    step = '0;
    unique case (state)
      SeqOvershootHigh: step[AddOvershootHigh] = 1'b1;
      SeqUnderLow: step[AddUnderLow] = 1'b1;
      SeqLatencyLow: step[AddLatencyLow] = 1'b1;
      SeqOffsetLow: step[AddOffsetLow] = 1'b1;
      SeqThetaLow: step[AddThetaLow] = 1'b1;
      SeqUnderHigh: step[AddUnderHigh] = 1'b1;
      SeqBorrowHigh: step[AddBorrowHigh] = 1'b1;
      SeqLatencyHigh: step[AddLatencyHigh] = 1'b1;
      SeqOffsetHigh: step[AddOffsetHigh] = 1'b1;
      SeqThetaHigh: step[AddThetaHigh] = 1'b1;
      SeqFillIntegral, SeqFillProportional: step[AddFill] = 1'b1;
      SeqTrim: step[AddTrim] = 1'b1;
      SeqTheta: step[AddTheta] = 1'b1;
      SeqClampTrim, SeqClampTheta: step[AddClamp] = 1'b1;
      SeqNegateTheta: step[AddNegate] = 1'b1;
      SeqIntegrate: step[AddIntegrate] = 1'b1;
      SeqOutput: step[AddOutput] = 1'b1;
      SeqFirst: step[AddFirst] = 1'b1;
      default: ;
    endcase
    return step;
  endfunction

  logic [AddSteps-1:0] add_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_q <= '0;
    end else begin
      add_q <= add_decode(state_next);
    end
  end

  // product job: overshoot times frame period
  logic [OperandW-1:0] frame;

  assign frame = slot_frame_q[current_slot_q];

  assign prod_valid_o = state_q == SeqRequest;
  assign prod_o.a = slot_overshoot_q[current_slot_q];
  assign prod_o.b = frame;

  // bound of the shared comparator
  logic [HalfW-1:0] bound;
  logic negative;
  logic exceeds;

  always_comb begin
    unique case (state_q)
      SeqGood: bound = loop_ctl_i.lock_threshold;
      SeqBad: bound = loop_ctl_i.unlock_threshold;
      SeqCheckTrim, SeqCheckTheta, SeqClampTrim, SeqClampTheta: bound = fill_limit;
      default: bound = RatioLimit;
    endcase
  end

  // the trim clamps take the comparison of the cycle before, to keep the
  // comparator out of the adder path
  logic over_q;
  logic under_q;

  always_ff @(posedge clk_i) begin
    over_q  <= exceeds && !negative;
    under_q <= exceeds && negative;
  end

  logic signed [AdjustW-1:0] adjust_clamped;

  assign adjust_clamped = exceeds ? (negative ? -AdjustMax : AdjustMax) : work_q[AdjustW-1:0];

  // shared adder; 64-bit differences run as a low pass and a high pass, every
  // step keeping its own carry between the two
  logic [WorkW-1:0] operand_x;
  logic [WorkW-1:0] operand_y;
  logic subtract;
  logic carry_in;
  logic [WorkW-1:0] sum;
  logic chain_carry;
  logic windup;
  logic [HalfW-1:0] latency_low;
  logic [HalfW-1:0] latency_high;
  logic signed [WorkW-1:0] integral_wide;

  assign latency_low = {global_ctl_i.codec_latency_ns[LatencyShift-1:0], LatencyShift'(0)};
  assign latency_high = HalfW'($signed(global_ctl_i.codec_latency_ns[HalfW-1:LatencyShift]));
  assign integral_wide = WorkW'(integral_q[current_q]);

  assign windup = (saturated_high_q[current_q] && !negative && work_q != '0) ||
      (saturated_low_q[current_q] && negative);

  always_comb begin
    operand_x = work_q;
    operand_y = '0;
    subtract  = 1'b0;
    carry_in  = 1'b0;
    unique case (1'b1)
      // the multiplier read a as signed, so an overshoot of two samples or
      // more takes b * 2^24 back, shifted like the product
      add_q[AddOvershootHigh]: begin
        operand_y = {frame, ProductHighShift'(0)};
      end
      add_q[AddUnderLow]: begin
        operand_x = WorkW'(slot_low_q[current_slot_q]);
        operand_y = WorkW'(work_q[HalfW-1:0]);
        subtract  = 1'b1;
        carry_in  = 1'b1;
      end
      add_q[AddLatencyLow]: begin
        operand_x = WorkW'(work_q[HalfW-1:0]);
        operand_y = WorkW'(latency_low);
        subtract  = 1'b1;
        carry_in  = 1'b1;
      end
      add_q[AddOffsetLow]: begin
        operand_x = WorkW'(work_q[HalfW-1:0]);
        operand_y = WorkW'(offset_low_q[current_q]);
        subtract  = 1'b1;
        carry_in  = 1'b1;
      end
      add_q[AddThetaLow]: begin
        operand_x = WorkW'(work_q[HalfW-1:0]);
        operand_y = WorkW'(theta_low);
        subtract  = 1'b1;
        carry_in  = 1'b1;
      end
      add_q[AddUnderHigh]: begin
        operand_x = WorkW'(slot_high_q[current_slot_q]);
        operand_y = WorkW'(overshoot_high_q);
        subtract  = 1'b1;
        carry_in  = chain_q[0];
      end
      add_q[AddBorrowHigh]: begin
        operand_x = WorkW'(work_q[HalfW-1:0]);
        subtract  = 1'b1;
        carry_in  = !slot_borrow_q[current_slot_q];
      end
      add_q[AddLatencyHigh]: begin
        operand_x = WorkW'(work_q[HalfW-1:0]);
        operand_y = WorkW'(latency_high);
        subtract  = 1'b1;
        carry_in  = chain_q[1];
      end
      add_q[AddOffsetHigh]: begin
        operand_x = WorkW'(work_q[HalfW-1:0]);
        operand_y = WorkW'(offset_high_q[current_q]);
        subtract  = 1'b1;
        carry_in  = chain_q[2];
      end
      add_q[AddThetaHigh]: begin
        operand_x = WorkW'(work_q[HalfW-1:0]);
        operand_y = WorkW'(theta_high);
        subtract  = 1'b1;
        carry_in  = chain_q[3];
      end
      add_q[AddFill]: begin
        operand_x = WorkW'(slot_fill_q[current_slot_q]);
        operand_y = WorkW'({stream_ctl_i[current_q].fill_target, FracW'(0)});
        subtract  = 1'b1;
        carry_in  = 1'b1;
      end
      // the fill integrator holds while it would push the ratio further into its clamp
      add_q[AddTrim]: begin
        operand_x = WorkW'(trim_q[current_q]);
        operand_y = windup ? '0 : work_q;
      end
      add_q[AddTheta]: begin
        operand_x = WorkW'(trim_q[current_q]);
        operand_y = work_q;
      end
      add_q[AddClamp]: begin
        if (over_q) begin
          operand_x = WorkW'(fill_limit);
        end else if (under_q) begin
          operand_x = '0;
          operand_y = WorkW'(fill_limit);
          subtract  = 1'b1;
          carry_in  = 1'b1;
        end
      end
      add_q[AddNegate]: begin
        operand_x = '0;
        operand_y = work_q;
        subtract  = 1'b1;
        carry_in  = 1'b1;
      end
      add_q[AddIntegrate]: begin
        operand_x = integral_wide;
        operand_y = windup ? '0 : work_q;
      end
      add_q[AddOutput]: begin
        operand_x = integral_wide;
        operand_y = work_q;
      end
      add_q[AddFirst]: begin
        operand_x = '0;
      end
      default: ;
    endcase
  end

  // adder, comparator of work and E saturation; the differences are kept
  // modulo 2^48, so only the low bits of work count in the saturation
  logic [HalfW-1:0] error_sat;

  bmcr_loop_alu #(
      .WorkW     (WorkW),
      .HalfW     (HalfW),
      .ErrorHighW(HighW)
  ) u_alu (
      .operand_x_i  (operand_x),
      .operand_y_i  (operand_y),
      .subtract_i   (subtract),
      .carry_i      (carry_in),
      .sum_o        (sum),
      .chain_carry_o(chain_carry),
      .compare_i    (work_q),
      .bound_i      (bound),
      .negative_o   (negative),
      .exceeds_o    (exceeds),
      .error_high_i (work_q[HighW-1:0]),
      .error_low_i  (keep_q),
      .error_o      (error_sat)
  );

  // shifts of 8 or 1 per cycle; a left shift saturates to 32 bits
  logic shift_long;
  logic shift_overflow;
  logic signed [WorkW-1:0] shifted;

  assign shift_long = shift_count_q >= ShiftCountW'(LongShift);

  always_comb begin
    if (shift_long) begin
      shift_overflow = !(&work_q[WorkW-1:HalfW-LongShift-1]) && |work_q[WorkW-1:HalfW-LongShift-1];
    end else begin
      shift_overflow = !(&work_q[WorkW-1:HalfW-2]) && |work_q[WorkW-1:HalfW-2];
    end
    if (!shift_left_q) begin
      shifted = shift_long ? work_q >>> LongShift : work_q >>> 1;
    end else if (shift_overflow) begin
      shifted = negative ? WorkW'($signed(ErrorMin)) : WorkW'(ErrorMax);
    end else begin
      shifted = shift_long ? work_q <<< LongShift : work_q <<< 1;
    end
  end

  logic shift_state;

  assign shift_state = state_q inside {SeqShiftFillIntegral, SeqShiftFillProportional,
                                       SeqShiftIntegral, SeqShiftProportional};

  // right shift by k + 8, or a left shift by -(k + 8), since the trims count 2^-8 ns
  function automatic logic [ShiftCountW:0] fill_shift(logic signed [FillShiftW-2:0] gain_shift);
    logic signed [FillShiftW-1:0] shift;
    shift = $signed({gain_shift[FillShiftW-2], gain_shift}) + $signed(FillShiftW'(TrimShift));
    if (shift[FillShiftW-1]) begin
      return {1'b1, ShiftCountW'(-shift)};
    end
    return {1'b0, ShiftCountW'(shift)};
  endfunction

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      SeqFillIntegral: {shift_left_q, shift_count_q} <= fill_shift(loop_ctl_i.fill_ki_shift);
      SeqFillProportional: {shift_left_q, shift_count_q} <= fill_shift(loop_ctl_i.fill_kp_shift);
      SeqNegateTheta:
      {shift_left_q, shift_count_q} <= {1'b0, ShiftCountW'(loop_ctl_i.rate_ki_shift)};
      SeqClampIntegral:
      {shift_left_q, shift_count_q} <= {1'b0, ShiftCountW'(loop_ctl_i.rate_kp_shift)};
      default: begin
        if (shift_state && shift_count_q != '0) begin
          shift_count_q <= shift_count_q - (shift_long ? ShiftCountW'(LongShift) : ShiftCountW'(1));
        end
      end
    endcase
  end

  // work and keep
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      SeqIdle, SeqRequest, SeqGood, SeqBad, SeqCheckTrim, SeqCheckTheta, SeqWrite, SeqFirst: ;
      SeqWait: work_q <= WorkW'($signed(prod_rsp_i[ProdW-1:ProductShift]));
      SeqSaturate: work_q <= WorkW'($signed(error_sat));
      SeqNegateTheta, SeqClampIntegral: work_q <= WorkW'($signed(keep_q));
      SeqShiftFillIntegral, SeqShiftFillProportional, SeqShiftIntegral, SeqShiftProportional: begin
        if (shift_count_q != '0) begin
          work_q <= shifted;
        end
      end
      default: work_q <= sum;
    endcase
    if (state_q == SeqUnderLow) begin
      overshoot_high_q <= work_q[WorkW-1:HalfW];
    end
    if (state_q == SeqThetaLow) begin
      keep_q <= sum[HalfW-1:0];
    end else if (state_q == SeqSaturate) begin
      keep_q <= error_sat;
    end
    unique case (state_q)
      SeqUnderLow: chain_q[0] <= chain_carry;
      SeqLatencyLow: chain_q[1] <= chain_carry;
      SeqOffsetLow: chain_q[2] <= chain_carry;
      SeqThetaLow: chain_q[3] <= chain_carry;
      default: ;
    endcase
    if (state_q == SeqGood) begin
      good_q <= !exceeds;
    end
    if (state_q == SeqBad) begin
      bad_q <= exceeds;
    end
  end

  // lock counting
  logic [CountW-1:0] count_next;
  logic lock_next;

  bmcr_lock_runs #(
      .CountW(CountW)
  ) u_lock_runs (
      .count_i     (count_q[current_q]),
      .count_bad_i (count_bad_q[current_q]),
      .locked_i    (locked_q[current_q]),
      .good_i      (good_q),
      .bad_i       (bad_q),
      .lock_count_i(loop_ctl_i.lock_count),
      .count_o     (count_next),
      .locked_o    (lock_next)
  );

  // write strobes
  logic write_offset_low;
  logic write_offset_high;
  logic write_trim;
  logic write_theta;
  logic write_integral;
  logic commit;
  logic done;

  assign write_offset_low = live && state_q == SeqLatencyLow && first;
  assign write_offset_high = live && state_q == SeqLatencyHigh && first;
  assign write_trim = live && (state_q == SeqClampTrim || state_q == SeqFirst);
  assign write_theta = live && (state_q == SeqNegateTheta || state_q == SeqFirst);
  assign write_integral = live && state_q == SeqClampIntegral;
  assign commit = live && state_q == SeqWrite;
  assign done = live && (state_q == SeqWrite || state_q == SeqFirst);

  // a slot empties when its measurement is written or its stream stops
  for (genvar k = 0; k < Slots; k++) begin : g_slot_full
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_full_q[k] <= 1'b0;
      end else if (arrive_write[k]) begin
        slot_full_q[k] <= 1'b1;
      end else if (!resampled[slot_stream_q[k]]) begin
        slot_full_q[k] <= 1'b0;
      end else if (done && current_slot_q == SlotIdW'(k)) begin
        slot_full_q[k] <= 1'b0;
      end
    end
  end

  logic [NumStreams-1:0] outstanding;

  for (genvar s = 0; s < NumStreams; s++) begin : g_state
    logic selected;

    assign selected = current_q == StreamW'(s);
    assign outstanding[s] = pending[s] || (arrive && rate_meas_i.stream == StreamW'(s));

    // loop state of the stream
    logic [HalfW-1:0] stream_offset_low_q;
    logic [HighW-1:0] stream_offset_high_q;
    logic signed [HalfW-1:0] stream_trim_q;
    logic signed [HalfW-1:0] stream_theta_q;
    logic signed [AdjustW-1:0] stream_integral_q;
    logic signed [AdjustW-1:0] stream_adjust_q;
    logic stream_saturated_high_q;
    logic stream_saturated_low_q;
    logic [CountW-1:0] stream_count_q;
    logic stream_count_bad_q;
    logic stream_locked_q;
    logic signed [ErrorW-1:0] stream_phase_error_q;

    assign offset_low_q[s]     = stream_offset_low_q;
    assign offset_high_q[s]    = stream_offset_high_q;
    assign trim_q[s]           = stream_trim_q;
    assign theta_q[s]          = stream_theta_q;
    assign integral_q[s]       = stream_integral_q;
    assign adjust_q[s]         = stream_adjust_q;
    assign saturated_high_q[s] = stream_saturated_high_q;
    assign saturated_low_q[s]  = stream_saturated_low_q;
    assign count_q[s]          = stream_count_q;
    assign count_bad_q[s]      = stream_count_bad_q;
    assign locked_q[s]         = stream_locked_q;
    assign phase_error_q[s]    = stream_phase_error_q;

    // Each group of loop state is written through its own clock gate instead of
    // a hold multiplexer per bit. The enables come from flops through a few
    // gates and settle within half a cycle.
    logic offset_low_clk;
    logic offset_high_clk;
    logic trim_clk;
    logic theta_clk;
    logic integral_clk;
    logic commit_clk;

    bmcr_clock_gate u_offset_low_gate (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(write_offset_low && selected),
        .clk_o   (offset_low_clk)
    );

    bmcr_clock_gate u_offset_high_gate (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(write_offset_high && selected),
        .clk_o   (offset_high_clk)
    );

    bmcr_clock_gate u_trim_gate (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(write_trim && selected),
        .clk_o   (trim_clk)
    );

    bmcr_clock_gate u_theta_gate (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(write_theta && selected),
        .clk_o   (theta_clk)
    );

    bmcr_clock_gate u_integral_gate (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(!resampled[s] || (write_integral && selected)),
        .clk_o   (integral_clk)
    );

    bmcr_clock_gate u_commit_gate (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(!resampled[s] || (commit && selected)),
        .clk_o   (commit_clk)
    );

    // offset, trim and fill integrator are loaded by the first measurement
    always_ff @(posedge offset_low_clk) begin
      stream_offset_low_q <= sum[HalfW-1:0];
    end

    always_ff @(posedge offset_high_clk) begin
      stream_offset_high_q <= sum[HighW-1:0];
    end

    always_ff @(posedge trim_clk) begin
      stream_trim_q <= sum[HalfW-1:0];
    end

    always_ff @(posedge theta_clk) begin
      stream_theta_q <= sum[HalfW-1:0];
    end

    // ratio state, cleared while the stream is not resampled
    always_ff @(posedge integral_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        stream_integral_q <= '0;
      end else if (!resampled[s]) begin
        stream_integral_q <= '0;
      end else begin
        stream_integral_q <= adjust_clamped;
      end
    end

    always_ff @(posedge commit_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        stream_adjust_q         <= '0;
        stream_saturated_high_q <= 1'b0;
        stream_saturated_low_q  <= 1'b0;
        stream_count_q          <= '0;
        stream_count_bad_q      <= 1'b0;
        stream_locked_q         <= 1'b0;
        stream_phase_error_q    <= '0;
      end else if (!resampled[s]) begin
        stream_adjust_q         <= '0;
        stream_saturated_high_q <= 1'b0;
        stream_saturated_low_q  <= 1'b0;
        stream_count_q          <= '0;
        stream_count_bad_q      <= 1'b0;
        stream_locked_q         <= 1'b0;
        stream_phase_error_q    <= '0;
      end else begin
        stream_adjust_q         <= adjust_clamped;
        stream_saturated_high_q <= exceeds && !negative;
        stream_saturated_low_q  <= exceeds && negative;
        stream_count_q          <= count_next;
        stream_count_bad_q      <= !good_q;
        stream_locked_q         <= lock_next;
        stream_phase_error_q    <= keep_q;
      end
    end

    // first flag, deferred step and lock change
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_q[s]         <= 1'b1;
        step_deferred_q[s] <= 1'b0;
        lock_change_q[s]   <= 1'b0;
      end else if (!resampled[s]) begin
        first_q[s]         <= 1'b1;
        step_deferred_q[s] <= 1'b0;
        lock_change_q[s]   <= locked_q[s];
      end else begin
        lock_change_q[s] <= commit && selected && lock_next != locked_q[s];
        if (done && selected) begin
          first_q[s]         <= step_deferred_q[s] || step_i;
          step_deferred_q[s] <= 1'b0;
        end else if (step_i) begin
          if (outstanding[s]) begin
            step_deferred_q[s] <= 1'b1;
          end else begin
            first_q[s] <= 1'b1;
          end
        end
      end
    end

    assign ratio_o[s] = {1'b0, !adjust_q[s][AdjustW-1], HalfW'(adjust_q[s])};
  end

  assign locked_o      = locked_q;
  assign lock_change_o = lock_change_q;
  assign phase_error_o = phase_error_q;

  // fields that belong to the servo, and bits below the operands
  logic unused_inputs;

  assign unused_inputs = ^{
    loop_ctl_i.acq_kp_shift,
    loop_ctl_i.acq_ki_shift,
    loop_ctl_i.trk_kp_shift,
    loop_ctl_i.trk_ki_shift,
    loop_ctl_i.holdover_ticks,
    loop_ctl_i.freq_limit,
    global_ctl_i.enable,
    prod_rsp_i[ProductShift-1:0],
    rate_meas_i.overshoot[OvershootShift-1:0]
  };

`ifndef SYNTHESIS
  // The trim clamps compare one cycle and clamp the next, and theta is negated
  // a cycle later still, so a FILL_LIMIT written in between bounds a trim by
  // the largest limit of its last three cycles.
  logic [HalfW-1:0] fill_limit_q[2];
  logic [HalfW-1:0] trim_limit;

  always_ff @(posedge clk_i) begin
    fill_limit_q[0] <= fill_limit;
    fill_limit_q[1] <= fill_limit_q[0];
  end

  always_comb begin
    trim_limit = fill_limit;
    for (int k = 0; k < 2; k++) begin
      if (fill_limit_q[k] > trim_limit) begin
        trim_limit = fill_limit_q[k];
      end
    end
  end

  // verilog_format: off
  /* verilator lint_off SYNCASYNCNET */
  // product handshake
  a_prod_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prod_valid_o && !prod_ready_i |=> prod_valid_o && $stable(prod_o));

  a_prod_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prod_rsp_valid_i |-> state_q == SeqWait);

  a_prod_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SeqWait |-> !prod_valid_o);

  // every measurement of a resampled stream finds a slot, and a stream's
  // measurement is written before its next one arrives
  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrive |-> arrive_write != '0 && !pending[rate_meas_i.stream]);

  a_slot_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) current_slot_q < SlotIdW'(Slots));

  a_slot_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(arrive_write));

  // the registered operand selects follow the state
  a_add_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) add_q == add_decode(state_q));

  // shifts end within their range
  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      shift_state |-> shift_count_q <= ShiftCountW'(MaxShift));

  // integrators, trim and ratio inside their clamps
  for (genvar s = 0; s < NumStreams; s++) begin : g_check
    a_integral_clamped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        integral_q[s] <= AdjustMax && integral_q[s] >= -AdjustMax);

    a_ratio_limited :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ratio_o[s] <= RatioOne + RatioW'(RatioLimit) &&
        ratio_o[s] >= RatioOne - RatioW'(RatioLimit));

    a_ratio_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !$past(resampled[s]) |-> ratio_o[s] == RatioOne);

    // no error shown while not resampled
    a_error_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !$past(resampled[s]) |-> phase_error_o[s] == '0);
  end

  a_trim_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_trim || write_theta |->
      $signed(sum) <= $signed(WorkW'(trim_limit)) &&
      $signed(sum) >= -$signed(WorkW'(trim_limit)));
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
