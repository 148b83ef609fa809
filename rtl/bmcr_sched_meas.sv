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
    output logic        [NumStreams-1:0] align_ready_o,
    output logic        [NumStreams-1:0] align_done_o,
    output logic                         align_stale_o,
    output logic                         align_start_o,
    input  logic        [NumStreams-1:0] meas_valid_i,
    input  logic        [    FrameW-1:0] meas_frame_i     [NumStreams],
    input  logic        [    FrameW-1:0] meas_shift_i     [NumStreams],
    input  logic        [      DueW-1:0] meas_due_i       [NumStreams],
    input  logic        [  PosFracW-1:0] meas_overshoot_i [NumStreams],
    input  logic        [NumStreams-1:0] meas_ref_i,
    output logic        [NumStreams-1:0] meas_ready_o,
    output logic                         ref_meas_valid_o,
    output bmcr_meas_t                   ref_meas_o,
    output logic                         rate_meas_valid_o,
    output bmcr_meas_t                   rate_meas_o
);

  localparam int unsigned HalfW = TimeW / 2;
  localparam int unsigned OffsetW = PeriodW + 3;
  localparam int unsigned DueHalfW = DueW / 2;

  // edge of each port's latest report
  bmcr_time_t last_edge_q;
  bmcr_time_t report_edge_q[NumStreams];
  logic [NumStreams-1:0] edge_seen_q;
  logic [NumStreams-1:0] report_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_edge_q <= '0;
    end else if (edge_i) begin
      last_edge_q <= edge_time_i;
    end
  end

  // a period that the port starts on its own bit count has no edge of its own, and the
  // previous timestamp would be a period off, so such a report is marked stale
  for (genvar s = 0; s < NumStreams; s++) begin : g_report_edge
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        report_edge_q[s] <= '0;
        edge_seen_q[s] <= 1'b0;
        report_fresh_q[s] <= 1'b0;
      end else begin
        if (report_valid_i[s]) begin
          report_edge_q[s]  <= last_edge_q;
          report_fresh_q[s] <= edge_seen_q[s];
        end
        if (edge_i) begin
          edge_seen_q[s] <= 1'b1;
        end else if (report_valid_i[s]) begin
          edge_seen_q[s] <= 1'b0;
        end
      end
    end
  end

  // alignment request select
  logic [NumStreams-1:0] align_grant;
  logic [StreamW-1:0] align_sel;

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

  assign align_ready_o = align_grant;

  // alignment stage one: request
  logic a1_valid_q;
  logic [StreamW-1:0] a1_stream_q;
  logic [FrameW-1:0] a1_frame_q;
  logic [FrameW-1:0] a1_shift_q;
  logic [DueW-1:0] a1_due_q;
  bmcr_time_t a1_edge_q;
  logic [PeriodW-1:0] a1_period_q;
  logic a1_period_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q  <= 1'b0;
      a1_stream_q <= '0;
    end else begin
      a1_valid_q  <= |align_grant;
      a1_stream_q <= align_sel;
    end
  end

  always_ff @(posedge clk_i) begin
    a1_frame_q <= align_frame_i[align_sel];
    a1_shift_q <= align_shift_i[align_sel];
    a1_due_q <= align_due_i[align_sel];
    a1_edge_q <= report_edge_q[align_sel];
    a1_period_q <= period_i;
    a1_period_valid_q <= period_valid_i && report_fresh_q[align_sel];
  end

  // alignment stage two: frame offset and target low half
  logic [PeriodW-1:0] a1_frame_period;
  logic [OffsetW-1:0] a1_offset;
  logic [DueW-1:0] latency_ext;
  logic [DueHalfW:0] a1_target_low;

  assign a1_frame_period = a1_period_q >> a1_shift_q;
  assign latency_ext = DueW'(signed'(codec_latency_i));
  assign a1_offset = OffsetW'(a1_period_q)
      + (a1_frame_q[1] ? {2'b0, a1_frame_period, 1'b0} : '0)
      + (a1_frame_q[0] ? OffsetW'(a1_frame_period) : '0);
  assign a1_target_low = {1'b0, a1_due_q[DueHalfW-1:0]} + {1'b0, latency_ext[DueHalfW-1:0]};

  logic a2_valid_q;
  logic [StreamW-1:0] a2_stream_q;
  logic a2_period_valid_q;
  logic [OffsetW-1:0] a2_offset_q;
  logic [PeriodW-1:0] a2_half_q;
  logic [DueHalfW:0] a2_target_low_q;
  logic [DueHalfW-1:0] a2_due_high_q;
  logic [DueHalfW-1:0] a2_latency_high_q;
  bmcr_time_t a2_edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2_valid_q <= 1'b0;
    end else begin
      a2_valid_q <= a1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a2_stream_q <= a1_stream_q;
    a2_period_valid_q <= a1_period_valid_q;
    a2_offset_q <= a1_offset;
    a2_half_q <= a1_frame_period >> 1;
    a2_target_low_q <= a1_target_low;
    a2_due_high_q <= a1_due_q[DueW-1:DueHalfW];
    a2_latency_high_q <= latency_ext[DueW-1:DueHalfW];
    a2_edge_q <= a1_edge_q;
  end

  // alignment stage three: departure low half and target high half
  logic [HalfW:0] a2_departure_low;
  logic [DueHalfW-1:0] a2_target_high;

  assign a2_departure_low = {1'b0, a2_edge_q[HalfW-1:0]} + {1'b0, a2_offset_q[HalfW-1:0]};
  assign a2_target_high = a2_due_high_q + a2_latency_high_q + DueHalfW'(a2_target_low_q[DueHalfW]);

  logic a3_valid_q;
  logic [StreamW-1:0] a3_stream_q;
  logic a3_period_valid_q;
  logic [PeriodW-1:0] a3_half_q;
  logic [HalfW:0] a3_departure_low_q;
  logic [OffsetW-HalfW-1:0] a3_offset_high_q;
  logic [HalfW-1:0] a3_edge_high_q;
  bmcr_time_t a3_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a3_valid_q <= 1'b0;
    end else begin
      a3_valid_q <= a2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a3_stream_q <= a2_stream_q;
    a3_period_valid_q <= a2_period_valid_q;
    a3_half_q <= a2_half_q;
    a3_departure_low_q <= a2_departure_low;
    a3_offset_high_q <= a2_offset_q[OffsetW-1:HalfW];
    a3_edge_high_q <= a2_edge_q[TimeW-1:HalfW];
    a3_target_q <= {a2_target_high, a2_target_low_q[DueHalfW-1:0], FracW'(0)};
  end

  // alignment stage four: departure high half
  logic [HalfW-1:0] a3_departure_high;

  assign a3_departure_high = a3_edge_high_q + HalfW'(a3_offset_high_q)
      + HalfW'(a3_departure_low_q[HalfW]);

  logic a4_valid_q;
  logic [StreamW-1:0] a4_stream_q;
  logic a4_period_valid_q;
  logic [PeriodW-1:0] a4_half_q;
  bmcr_time_t a4_departure_q;
  bmcr_time_t a4_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a4_valid_q <= 1'b0;
    end else begin
      a4_valid_q <= a3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a4_stream_q <= a3_stream_q;
    a4_period_valid_q <= a3_period_valid_q;
    a4_half_q <= a3_half_q;
    a4_departure_q <= {a3_departure_high, a3_departure_low_q[HalfW-1:0]};
    a4_target_q <= a3_target_q;
  end

  // alignment stage five: target minus departure, low half
  logic [HalfW:0] a4_diff_low;

  assign a4_diff_low = {1'b0, a4_target_q[HalfW-1:0]} - {1'b0, a4_departure_q[HalfW-1:0]};

  logic a5_valid_q;
  logic [StreamW-1:0] a5_stream_q;
  logic a5_period_valid_q;
  logic [PeriodW-1:0] a5_half_q;
  logic [HalfW:0] a5_diff_low_q;
  logic [HalfW-1:0] a5_target_high_q;
  logic [HalfW-1:0] a5_departure_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a5_valid_q <= 1'b0;
    end else begin
      a5_valid_q <= a4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a5_stream_q <= a4_stream_q;
    a5_period_valid_q <= a4_period_valid_q;
    a5_half_q <= a4_half_q;
    a5_diff_low_q <= a4_diff_low;
    a5_target_high_q <= a4_target_q[TimeW-1:HalfW];
    a5_departure_high_q <= a4_departure_q[TimeW-1:HalfW];
  end

  // alignment stage six: high half
  logic [HalfW-1:0] a5_diff_high;

  assign a5_diff_high = a5_target_high_q - a5_departure_high_q - HalfW'(a5_diff_low_q[HalfW]);

  logic a6_valid_q;
  logic [StreamW-1:0] a6_stream_q;
  logic a6_period_valid_q;
  logic [PeriodW-1:0] a6_half_q;
  logic [TimeW-1:0] a6_diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a6_valid_q <= 1'b0;
    end else begin
      a6_valid_q <= a5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a6_stream_q <= a5_stream_q;
    a6_period_valid_q <= a5_period_valid_q;
    a6_half_q <= a5_half_q;
    a6_diff_q <= {a5_diff_high, a5_diff_low_q[HalfW-1:0]};
  end

  // classify against half a frame period
  logic a6_narrow;
  logic signed [HalfW:0] a6_diff_narrow;
  logic signed [HalfW:0] a6_half;
  logic a6_stale;
  logic a6_start;

  assign a6_narrow = (a6_diff_q[TimeW-1:HalfW-1] == '0) || (a6_diff_q[TimeW-1:HalfW-1] == '1);
  assign a6_diff_narrow = {a6_diff_q[HalfW-1], a6_diff_q[HalfW-1:0]};
  assign a6_half = {1'b0, a6_half_q};

  always_comb begin
    a6_stale = 1'b0;
    a6_start = 1'b0;
    if (!a6_period_valid_q) begin
      a6_stale = 1'b0;
    end else if (!a6_narrow) begin
      a6_stale = a6_diff_q[TimeW-1];
    end else begin
      a6_stale = (a6_diff_narrow + a6_half) < 0;
      a6_start = !a6_stale && (a6_diff_narrow < a6_half);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_done_o  <= '0;
      align_stale_o <= 1'b0;
      align_start_o <= 1'b0;
    end else begin
      align_done_o <= '0;
      if (a6_valid_q) begin
        align_done_o[a6_stream_q] <= 1'b1;
      end
      align_stale_o <= a6_valid_q && a6_stale;
      align_start_o <= a6_valid_q && a6_start;
    end
  end

  // measurement request select
  logic [NumStreams-1:0] meas_grant;
  logic [StreamW-1:0] meas_sel;
  logic [StreamW-1:0] meas_next_q;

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

  assign meas_ready_o = meas_grant;

  logic m1_valid_q;
  logic [StreamW-1:0] m1_stream_q;
  logic [FrameW-1:0] m1_frame_q;
  logic [FrameW-1:0] m1_shift_q;
  logic [DueW-1:0] m1_due_q;
  logic [PosFracW-1:0] m1_overshoot_q;
  logic m1_ref_q;
  bmcr_time_t m1_edge_q;
  logic [PeriodW-1:0] m1_period_q;
  logic m1_period_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q  <= 1'b0;
      m1_stream_q <= '0;
      meas_next_q <= '0;
    end else begin
      m1_valid_q  <= |meas_grant;
      m1_stream_q <= meas_sel;
      if (|meas_grant) begin
        meas_next_q <= meas_sel + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    m1_frame_q <= meas_frame_i[meas_sel];
    m1_shift_q <= meas_shift_i[meas_sel];
    m1_due_q <= meas_due_i[meas_sel];
    m1_overshoot_q <= meas_overshoot_i[meas_sel];
    m1_ref_q <= meas_ref_i[meas_sel];
    m1_edge_q <= report_edge_q[meas_sel];
    m1_period_q <= period_i;
    m1_period_valid_q <= period_valid_i && report_fresh_q[meas_sel];
  end

  // frame position times the frame period
  logic [PeriodW-1:0] m1_frame_period;
  logic [PeriodW+1:0] m1_offset;

  assign m1_frame_period = m1_period_q >> m1_shift_q;
  assign m1_offset = (m1_frame_q[1] ? {1'b0, m1_frame_period, 1'b0} : '0)
      + (m1_frame_q[0] ? (PeriodW + 2)'(m1_frame_period) : '0);

  logic m2_valid_q;
  logic m2_ref_q;
  bmcr_meas_t m2_meas_q;
  logic [PeriodW+1:0] m2_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_valid_q <= 1'b0;
    end else begin
      m2_valid_q <= m1_valid_q && m1_period_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    m2_ref_q <= m1_ref_q;
    m2_meas_q.stream <= m1_stream_q;
    m2_meas_q.departure <= m1_edge_q;
    m2_meas_q.due <= {m1_due_q, FracW'(0)};
    m2_meas_q.overshoot <= m1_overshoot_q;
    m2_offset_q <= m1_offset;
  end

  // departure low half
  logic [HalfW:0] m2_departure_low;

  assign m2_departure_low = {1'b0, m2_meas_q.departure[HalfW-1:0]} + {1'b0, m2_offset_q[HalfW-1:0]};

  logic m3_valid_q;
  logic m3_ref_q;
  bmcr_meas_t m3_meas_q;
  logic [PeriodW+1-HalfW:0] m3_offset_high_q;
  logic m3_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m3_valid_q <= 1'b0;
    end else begin
      m3_valid_q <= m2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    m3_ref_q <= m2_ref_q;
    m3_meas_q <= m2_meas_q;
    m3_meas_q.departure[HalfW-1:0] <= m2_departure_low[HalfW-1:0];
    m3_offset_high_q <= m2_offset_q[PeriodW+1:HalfW];
    m3_carry_q <= m2_departure_low[HalfW];
  end

  // departure high half and output
  bmcr_meas_t m3_meas;

  always_comb begin
    m3_meas = m3_meas_q;
    m3_meas.departure[TimeW-1:HalfW] = m3_meas_q.departure[TimeW-1:HalfW]
        + HalfW'(m3_offset_high_q) + HalfW'(m3_carry_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_meas_valid_o  <= 1'b0;
      rate_meas_valid_o <= 1'b0;
    end else begin
      // a record from before a change of reference goes nowhere
      ref_meas_valid_o  <= m3_valid_q && m3_ref_q && (m3_meas_q.stream == ref_select_i);
      rate_meas_valid_o <= m3_valid_q && !m3_ref_q && (m3_meas_q.stream != ref_select_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (m3_valid_q) begin
      ref_meas_o  <= m3_meas;
      rate_meas_o <= m3_meas;
    end
  end

`ifndef SYNTHESIS
  a_one_align_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(align_grant));

  a_one_meas_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(meas_grant));

  a_align_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(align_stale_o && align_start_o));

  a_meas_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ref_meas_valid_o && rate_meas_valid_o));
`endif

endmodule
