module bmcr_sched_meas
  import bmcr_pkg::*;
#(
    localparam int unsigned FrameW = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [   StreamW-1:0] ref_select_i,
    input  logic signed [          31:0] codec_latency_i,
    input  logic                         edge_i,
    input  bmcr_time_t                   edge_time_i,
    input  logic        [   PeriodW-1:0] period_i,
    input  logic                         period_valid_i,
    input  logic        [NumStreams-1:0] report_valid_i,
    input  logic        [NumStreams-1:0] align_valid_i,
    input  logic        [    FrameW-1:0] align_frame_i    [NumStreams],
    input  logic        [    FrameW-1:0] align_shift_i    [NumStreams],
    input  logic        [      DueW-1:0] align_due_i      [NumStreams],
    input  logic        [  TsIndexW-1:0] align_head_i     [NumStreams],
    input  logic        [    IndexW-1:0] align_commit_i   [NumStreams],
    output logic        [NumStreams-1:0] align_ready_o,
    output logic        [NumStreams-1:0] align_done_o,
    output logic                         align_stale_o,
    output logic                         align_start_o,
    output logic        [    IndexW-1:0] align_index_o,
    input  logic        [NumStreams-1:0] meas_valid_i,
    input  logic        [    FrameW-1:0] meas_frame_i     [NumStreams],
    input  logic        [    FrameW-1:0] meas_shift_i     [NumStreams],
    input  logic        [      DueW-1:0] meas_due_i       [NumStreams],
    input  logic        [OvershootW-1:0] meas_overshoot_i [NumStreams],
    input  logic signed [    ErrorW-1:0] meas_fill_i      [NumStreams],
    input  logic        [NumStreams-1:0] meas_ref_i,
    output logic        [NumStreams-1:0] meas_ready_o,
    output logic                         ref_meas_valid_o,
    output bmcr_meas_t                   ref_meas_o,
    output logic                         rate_meas_valid_o,
    output bmcr_meas_t                   rate_meas_o
);

  localparam int unsigned HalfW = TimeW / 2;
  localparam int unsigned AgeW = 2;
  localparam logic [AgeW-1:0] AgeUnknown = 2'd2;
  localparam int unsigned EdgeCycleW = 9;
  localparam logic [EdgeCycleW-1:0] EdgeRecent = EdgeCycleW'(256);
  localparam logic [PeriodW-1:0] NominalPeriod = PeriodW'(64'd1_365_333_333);
  localparam logic [PeriodW-1:0] PeriodSlack = NominalPeriod >> 8;

  // one 32-bit adder steps through both halves of every sum
  typedef enum logic [4:0] {
    StepIdle,
    StepLoad,
    StepPreviousLow,
    StepPreviousHigh,
    StepPeriodLow,
    StepPeriodHigh,
    StepDoubleLow,
    StepDoubleHigh,
    StepSingleLow,
    StepSingleHigh,
    StepDueLow,
    StepDueHigh,
    StepLatencyLow,
    StepLatencyHigh,
    StepVerdict,
    StepOffset,
    StepIndex
  } step_e;

  // the time base holds the newest edge and the period back to the one before, so a port
  // only keeps how many edges its latest report lies back
  logic [AgeW-1:0] edge_age_q[NumStreams];
  logic [NumStreams-1:0] edge_seen_q;
  logic [NumStreams-1:0] report_fresh_q;
  logic [EdgeCycleW-1:0] edge_cycles_q;

  // core cycles since the newest edge, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_cycles_q <= '1;
    end else if (edge_i) begin
      edge_cycles_q <= '0;
    end else if (edge_cycles_q != '1) begin
      edge_cycles_q <= edge_cycles_q + 1'b1;
    end
  end

  // a period that the port starts on its own bit count has no edge of its own, and the
  // previous timestamp would be a period off, so such a report is marked stale. The report of
  // an edge follows it by about 45 cycles, so a report long after the newest edge is stale too,
  // which catches a cut edge followed by a start at the wrap of the count.
  for (genvar s = 0; s < NumStreams; s++) begin : g_report_edge
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        edge_age_q[s] <= AgeUnknown;
        edge_seen_q[s] <= 1'b0;
        report_fresh_q[s] <= 1'b0;
      end else begin
        if (report_valid_i[s]) begin
          edge_age_q[s] <= AgeW'(edge_i);
          report_fresh_q[s] <= edge_seen_q[s] && (edge_cycles_q < EdgeRecent);
        end else if (edge_i && (edge_age_q[s] != AgeUnknown)) begin
          edge_age_q[s] <= edge_age_q[s] + 1'b1;
        end
        if (edge_i) begin
          edge_seen_q[s] <= 1'b1;
        end else if (report_valid_i[s]) begin
          edge_seen_q[s] <= 1'b0;
        end
      end
    end
  end

  // request select, measurements first
  step_e step_q;
  logic align_q;
  logic finish_q;
  logic [StreamW-1:0] stream_q;
  logic [NumStreams-1:0] meas_grant;
  logic [StreamW-1:0] meas_sel;
  logic [StreamW-1:0] meas_next_q;
  logic [NumStreams-1:0] align_grant;
  logic [StreamW-1:0] align_sel;
  logic idle;
  logic start_meas;
  logic start_align;
  logic [StreamW-1:0] start_sel;

  // nothing starts in the cycle that hands a result back, so its stream can take it first
  assign idle = (step_q == StepIdle) && !finish_q;

  always_comb begin
    meas_grant = '0;
    meas_sel   = '0;
    for (int k = NumStreams - 1; k >= 0; k--) begin
      if (meas_valid_i[StreamW'(meas_next_q+StreamW'(k))]) begin
        meas_grant = '0;
        meas_grant[StreamW'(meas_next_q+StreamW'(k))] = 1'b1;
        meas_sel = StreamW'(meas_next_q + StreamW'(k));
      end
    end
  end

  always_comb begin
    align_grant = '0;
    align_sel   = '0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (align_valid_i[s]) begin
        align_grant = '0;
        align_grant[s] = 1'b1;
        align_sel = StreamW'(s);
      end
    end
  end

  assign start_meas = idle && (meas_valid_i != '0);
  assign start_align = idle && (meas_valid_i == '0) && (align_valid_i != '0);
  assign start_sel = start_meas ? meas_sel : align_sel;
  assign meas_ready_o = (finish_q && !align_q) ? NumStreams'(1) << stream_q : '0;
  assign align_ready_o = start_align ? align_grant : '0;

  // operands
  logic [FrameW-1:0] frame_q;
  logic [FrameW-1:0] shift_q;
  logic [PeriodW-1:0] period_q;
  logic valid_q;
  logic [DueW-1:0] due;
  logic ref_q;
  logic [HalfW-1:0] acc_low_q;
  logic [HalfW-1:0] acc_high_q;
  logic carry_q;
  logic [PeriodW-1:0] frame_period;
  logic [DueW-1:0] latency_ext;

  assign frame_period = period_q >> shift_q;
  assign latency_ext = DueW'(signed'(codec_latency_i));

  // the record and the timestamp head stay put until the result has been handed back
  assign due = align_q ? align_due_i[stream_q] : meas_due_i[stream_q];

  // sequence
  logic  previous_q;
  step_e step_next;

  always_comb begin
    step_next = step_q;
    unique case (step_q)
      StepIdle: begin
        if (start_meas || start_align) begin
          step_next = StepLoad;
        end
      end
      StepLoad: step_next = previous_q ? StepPreviousLow : align_q ? StepPeriodLow : StepDoubleLow;
      StepPreviousHigh: step_next = align_q ? StepPeriodLow : StepDoubleLow;
      StepSingleHigh: step_next = align_q ? StepDueLow : StepIdle;
      StepIndex: step_next = StepIdle;
      default: step_next = step_e'(step_q + 1'b1);
    endcase
  end

  // the addend of a step is registered in the step before, off the operand paths
  logic [HalfW-1:0] addend_next;
  logic [HalfW-1:0] addend_q;
  logic carry_in;
  logic [HalfW:0] sum;
  logic [HalfW-1:0] operand_q;

  always_comb begin
    addend_next = '0;
    unique case (step_next)
      // the edge before the newest one
      StepPreviousLow: addend_next = ~period_q;
      StepPreviousHigh: addend_next = '1;
      StepPeriodLow: addend_next = period_q;
      StepDoubleLow: addend_next = frame_q[1] ? {frame_period[PeriodW-2:0], 1'b0} : '0;
      StepDoubleHigh: addend_next = frame_q[1] ? HalfW'(frame_period[PeriodW-1]) : '0;
      StepSingleLow: addend_next = frame_q[0] ? frame_period : '0;
      // target minus departure
      StepDueLow: addend_next = {due[HalfW-FracW-1:0], FracW'(0)};
      StepDueHigh: addend_next = HalfW'(due[DueW-1:HalfW-FracW]);
      StepLatencyLow: addend_next = {latency_ext[HalfW-FracW-1:0], FracW'(0)};
      StepLatencyHigh: addend_next = HalfW'(latency_ext[DueW-1:HalfW-FracW]);
      // head index extended against the commit index
      StepOffset: addend_next = HalfW'(align_head_i[stream_q]);
      StepIndex: addend_next = HalfW'(signed'(sum[TsIndexW-1:0]));
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    addend_q <= addend_next;
  end

  // the controls of a step are registered in the step before as well
  logic high_next;
  logic invert_next;
  logic carry_one_next;
  logic carry_chain_next;
  logic add_q;
  logic carry_one_q;
  logic carry_chain_q;
  logic write_high_q;

  always_comb begin
    high_next = 1'b0;
    invert_next = 1'b0;
    carry_one_next = 1'b0;
    carry_chain_next = 1'b0;
    unique case (step_next)
      StepPreviousLow: carry_one_next = 1'b1;
      StepPreviousHigh, StepPeriodHigh, StepDoubleHigh, StepSingleHigh, StepLatencyHigh: begin
        high_next = 1'b1;
        carry_chain_next = 1'b1;
      end
      StepDueLow, StepOffset: begin
        invert_next = 1'b1;
        carry_one_next = 1'b1;
      end
      StepDueHigh: begin
        high_next = 1'b1;
        invert_next = 1'b1;
        carry_chain_next = 1'b1;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_one_q <= 1'b0;
      carry_chain_q <= 1'b0;
      add_q <= 1'b0;
      write_high_q <= 1'b0;
    end else begin
      carry_one_q <= carry_one_next;
      carry_chain_q <= carry_chain_next;
      add_q <= (step_next != StepIdle) && (step_next != StepLoad) && (step_next != StepVerdict);
      write_high_q <= high_next || (step_next == StepOffset);
    end
  end

  assign carry_in = carry_one_q || (carry_chain_q && carry_q);

  assign sum = {1'b0, operand_q} + {1'b0, addend_q} + (HalfW + 1)'(carry_in);

  // alignment verdict on target minus departure against half a frame period
  logic narrow;
  logic signed [HalfW:0] diff_narrow;
  logic signed [HalfW:0] half;
  logic stale;
  logic start;

  assign narrow = (acc_high_q == '0 && !acc_low_q[HalfW-1]) || (acc_high_q == '1 && acc_low_q[HalfW-1]);
  assign diff_narrow = {acc_low_q[HalfW-1], acc_low_q};
  assign half = {2'b0, frame_period[PeriodW-1:1]};

  always_comb begin
    stale = 1'b0;
    start = 1'b0;
    if (!valid_q) begin
      stale = 1'b0;
    end else if (!narrow) begin
      stale = acc_high_q[HalfW-1];
    end else begin
      stale = (diff_narrow + half) < 0;
      start = !stale && (diff_narrow < half);
    end
  end

  // sequencer
  logic verdict_stale_q;
  logic verdict_start_q;

  logic start_previous;

  // a period of the wrong length, such as one ended by a moved edge, gives no measurement, and
  // 1/256 of the period is far above the synthesizer's range and below the smallest cut period
  logic period_nominal;

  assign period_nominal = (period_i > NominalPeriod - PeriodSlack)
      && (period_i < NominalPeriod + PeriodSlack);

  assign start_previous = (edge_age_q[start_sel] != '0) || edge_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= StepIdle;
      align_q <= 1'b0;
      finish_q <= 1'b0;
      stream_q <= '0;
      previous_q <= 1'b0;
      valid_q <= 1'b0;
      ref_q <= 1'b0;
      meas_next_q <= '0;
      verdict_stale_q <= 1'b0;
      verdict_start_q <= 1'b0;
    end else begin
      finish_q <= ((step_q == StepSingleHigh) && !align_q) || (step_q == StepIndex);
      step_q   <= step_next;
      if (start_meas) begin
        align_q <= 1'b0;
        meas_next_q <= meas_sel + 1'b1;
      end else if (start_align) begin
        align_q <= 1'b1;
      end

      // an edge in the same cycle ages every report
      if (start_meas || start_align) begin
        stream_q <= start_sel;
        previous_q <= start_previous;
        valid_q <= period_valid_i && period_nominal && report_fresh_q[start_sel]
            && (edge_age_q[start_sel] == '0
            || (edge_age_q[start_sel] == AgeW'(1) && !edge_i));
        ref_q <= meas_ref_i[start_sel];
      end
      if (step_q == StepVerdict) begin
        verdict_stale_q <= stale;
        verdict_start_q <= start;
      end
    end
  end

  // operand capture, then the accumulator
  logic [HalfW-1:0] acc_low_next;
  logic [HalfW-1:0] acc_high_next;

  always_comb begin
    acc_low_next  = acc_low_q;
    acc_high_next = acc_high_q;
    if (start_meas || start_align) begin
      {acc_high_next, acc_low_next} = edge_time_i;
    end else if (step_q == StepVerdict) begin
      acc_low_next = align_commit_i[stream_q];
    end else if (add_q) begin
      if (write_high_q) begin
        acc_high_next = sum[HalfW-1:0];
      end else begin
        acc_low_next = sum[HalfW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_meas || start_align) begin
      frame_q  <= start_meas ? meas_frame_i[start_sel] : align_frame_i[start_sel];
      shift_q  <= start_meas ? meas_shift_i[start_sel] : align_shift_i[start_sel];
      period_q <= period_i;
    end
    acc_low_q  <= acc_low_next;
    acc_high_q <= acc_high_next;
    if (add_q) begin
      carry_q <= sum[HalfW];
    end
  end

  // the half that the next step adds to is selected and inverted a cycle ahead, because a
  // select that fans out to all 32 bits in front of the adder left too little of the cycle
  always_ff @(posedge clk_i) begin
    operand_q <= (high_next ? acc_high_next : acc_low_next) ^ {HalfW{invert_next}};
  end

  // results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_done_o <= '0;
      align_stale_o <= 1'b0;
      align_start_o <= 1'b0;
      ref_meas_valid_o <= 1'b0;
      rate_meas_valid_o <= 1'b0;
    end else begin
      align_done_o  <= '0;
      align_stale_o <= 1'b0;
      align_start_o <= 1'b0;
      if (step_q == StepIndex) begin
        align_done_o[stream_q] <= 1'b1;
        align_stale_o <= verdict_stale_q;
        align_start_o <= verdict_start_q;
      end

      // a record from before a change of reference goes nowhere
      ref_meas_valid_o <= (step_q == StepSingleHigh) && !align_q && valid_q && ref_q
          && (stream_q == ref_select_i);
      rate_meas_valid_o <= (step_q == StepSingleHigh) && !align_q && valid_q && !ref_q
          && (stream_q != ref_select_i);
    end
  end

  assign align_index_o = acc_low_q;

  // the result is read in the cycle of its valid, which is also the one that frees the record
  bmcr_meas_t meas;

  assign meas.stream = stream_q;
  assign meas.departure = {acc_high_q, acc_low_q};
  assign meas.due = {meas_due_i[stream_q], FracW'(0)};
  assign meas.overshoot = meas_overshoot_i[stream_q];
  assign meas.fill = meas_fill_i[stream_q];
  assign ref_meas_o = meas;
  assign rate_meas_o = meas;

`ifndef SYNTHESIS
  a_one_align_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(align_grant));

  a_one_meas_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(meas_grant));

  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({start_meas, start_align}));

  a_align_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(align_stale_o && align_start_o));

  a_meas_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ref_meas_valid_o && rate_meas_valid_o));

  a_meas_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (step_q != StepIdle) && !align_q |-> meas_valid_i[stream_q]);

  a_meas_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ref_meas_valid_o || rate_meas_valid_o) |-> meas_ready_o != '0);

  // the previous edge is taken as the newest one minus the period
  a_edge_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !edge_i |-> $stable(edge_time_i));
`endif

endmodule
