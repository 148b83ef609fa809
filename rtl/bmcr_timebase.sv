module bmcr_timebase
  import bmcr_pkg::*;
#(
    // every unit takes the configuration, though no size here depends on it
    /* verilator lint_off UNUSEDPARAM */
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic       [LocalTimeW-1:0] time_i,
    input  logic                        wclk_i,
    output logic       [LocalTimeW-1:0] now_o,
    output logic                        step_o,
    output logic                        edge_o,
    output bmcr_time_t                  edge_time_o,
    output logic       [   PeriodW-1:0] period_o,
    output logic                        period_valid_o,
    output logic                        tick_o
);

  // 64-bit sums are split into 32-bit halves with the carry registered
  // between them, because one 32-bit add takes close to half the cycle
  localparam int unsigned HalfW = 32;
  // the advance is subtracted over its low 24 bits only, because time_i
  // arrives late in the cycle; an advance of 256 ns or more is a step
  localparam int unsigned AdvW = 24;
  localparam int unsigned UpperW = LocalTimeW - AdvW;
  localparam int unsigned BoundW = AdvW + 1;
  localparam int unsigned ToleranceShift = 4;
  localparam logic [TimeW-1:0] TickUnits = TimeW'(TickNs) << FracW;
  // the tick grid lies within about a tick (2^33 units) of local time, so it is
  // kept modulo 2^36 units
  localparam int unsigned GridW = HalfW + 4;
  localparam int unsigned GridUpperW = GridW - HalfW;
  localparam int unsigned EdgeCountW = 2;

  // registered local time
  logic [LocalTimeW-1:0] now_q;
  logic                  now_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_valid_q <= 1'b0;
    end else begin
      now_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    now_q <= time_i;
  end

  assign now_o = now_q;

  // advance, taken as the time comes in: the low bits are subtracted and the
  // upper bits compared in the cycle before now_q holds the new time
  logic [  AdvW:0] low_diff;
  logic [AdvW-1:0] advance_q;
  logic            advance_borrow_q;
  logic            advance_valid_q;
  logic            upper_same_q;
  logic            upper_next_q;
  logic            advance_short;

  assign low_diff = {1'b0, time_i[AdvW-1:0]} - {1'b0, now_q[AdvW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_valid_q <= 1'b0;
    end else begin
      advance_valid_q <= now_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    advance_q        <= low_diff[AdvW-1:0];
    advance_borrow_q <= low_diff[AdvW];
    upper_same_q     <= time_i[LocalTimeW-1:AdvW] == now_q[LocalTimeW-1:AdvW];
    upper_next_q     <= time_i[LocalTimeW-1:AdvW] == UpperW'(now_q[LocalTimeW-1:AdvW] + 1'b1);
  end

  assign advance_short = advance_borrow_q ? upper_next_q : upper_same_q;

  // step decision on the advance into now_q
  logic [  AdvW-1:0] increment_q;
  logic [BoundW-1:0] low_bound_q;
  logic [BoundW-1:0] high_bound_q;
  logic              increment_valid_q;
  logic              in_window;
  logic              step;
  logic              step_q;

  assign in_window = advance_short
                  && ({1'b0, advance_q} >= low_bound_q)
                  && ({1'b0, advance_q} <= high_bound_q);
  assign step = advance_valid_q && increment_valid_q && !in_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_valid_q <= 1'b0;
      increment_q       <= '0;
      low_bound_q       <= '0;
      high_bound_q      <= '0;
      step_q            <= 1'b0;
    end else begin
      step_q <= step;
      if (advance_valid_q && !step) begin
        increment_valid_q <= 1'b1;
        increment_q       <= advance_q;
        low_bound_q       <= {1'b0, advance_q} - {1'b0, advance_q >> ToleranceShift};
        high_bound_q      <= {1'b0, advance_q} + {1'b0, advance_q >> ToleranceShift};
      end
    end
  end

  assign step_o = step_q;

  // word-clock edge
  // now_q in the cycle that first shows the edge holds time_i from the
  // clock edge at which the first synchronizer flop captured it, and the
  // pin edge lies on average half a cycle before that, so half an increment
  // is the whole latency correction
  // the synchronizer and the last sample reset high, so a word clock that is
  // high over the release gives no edge until it has been seen low
  logic            wclk_sync;
  logic            wclk_last_q;
  logic            wclk_rise;
  logic [AdvW-1:0] latency;

  bmcr_sync #(
      .ResetValue(1'b1)
  ) u_wclk_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (wclk_i),
      .q_o   (wclk_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wclk_last_q <= 1'b1;
    end else begin
      wclk_last_q <= wclk_sync;
    end
  end

  assign wclk_rise = wclk_sync && !wclk_last_q;

  assign latency   = increment_q >> 1;

  // edge timestamp: low half, then high half and period
  logic             stamp_low_valid_q;
  logic [HalfW-1:0] stamp_low_q;
  logic [HalfW-1:0] stamp_upper_base_q;
  logic             stamp_borrow_q;
  logic [  HalfW:0] stamp_low_diff;

  assign stamp_low_diff = {1'b0, now_q[HalfW-1:0]} - {1'b0, HalfW'(latency)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_low_valid_q <= 1'b0;
    end else begin
      stamp_low_valid_q <= wclk_rise;
    end
  end

  always_ff @(posedge clk_i) begin
    stamp_low_q        <= stamp_low_diff[HalfW-1:0];
    stamp_borrow_q     <= stamp_low_diff[HalfW];
    stamp_upper_base_q <= now_q[TimeW-1:HalfW];
  end

  // edge pulse, timestamp and period
  logic                        edge_q;
  bmcr_time_t                  edge_time_q;
  logic       [   PeriodW-1:0] period_q;
  logic       [EdgeCountW-1:0] edges_since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_q        <= 1'b0;
      edge_time_q   <= '0;
      period_q      <= '0;
      edges_since_q <= '0;
    end else begin
      edge_q <= stamp_low_valid_q;
      if (stamp_low_valid_q) begin
        edge_time_q <= {stamp_upper_base_q - HalfW'(stamp_borrow_q), stamp_low_q};
        period_q    <= stamp_low_q - edge_time_q[PeriodW-1:0];
      end
      // the stamp in flight during a step was taken on the time before it,
      // and the one after it on the stepped time, which counts
      if (step) begin
        edges_since_q <= '0;
      end else if (stamp_low_valid_q && edges_since_q != '1) begin
        edges_since_q <= edges_since_q + 1'b1;
      end
    end
  end

  assign edge_o = edge_q;
  assign edge_time_o = edge_time_q;
  assign period_o = period_q;
  assign period_valid_o = edges_since_q >= EdgeCountW'(2);

  // tick grid
  typedef enum logic [1:0] {
    TickIdle,
    TickUpper,
    TickRun
  } tick_state_e;

  tick_state_e                  tick_state_q;
  logic                         anchor;
  logic                         anchor_q;
  logic        [     GridW-1:0] anchor_time_q;
  logic        [     GridW-1:0] reach_diff;
  logic                         tick_reached;
  logic                         tick;
  logic                         tick_q;
  logic        [     HalfW-1:0] next_low_q;
  logic        [GridUpperW-1:0] next_upper_q;
  logic        [GridUpperW-1:0] next_upper_base_q;
  logic                         next_carry_q;
  logic        [       HalfW:0] next_low_sum;
  logic        [     GridW-1:0] next_base;

  // anchor at the first registered time and at every stepped time; the grid
  // sum starts from the registered anchor in the next cycle so that it does
  // not follow the step compare
  assign anchor = (now_valid_q && tick_state_q == TickIdle && !anchor_q) || step;
  assign tick = tick_state_q == TickRun && tick_reached && !step && !anchor_q;
  assign next_base = anchor_q ? anchor_time_q : {next_upper_q, next_low_q};
  assign next_low_sum = {1'b0, next_base[HalfW-1:0]} + {1'b0, TickUnits[HalfW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_state_q <= TickIdle;
      tick_q       <= 1'b0;
      anchor_q     <= 1'b0;
    end else begin
      tick_q   <= tick;
      anchor_q <= anchor;
      if (anchor_q || tick) begin
        tick_state_q <= TickUpper;
      end else if (tick_state_q == TickUpper) begin
        tick_state_q <= TickRun;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    anchor_time_q <= now_q[GridW-1:0];
    if (anchor_q || tick) begin
      next_low_q        <= next_low_sum[HalfW-1:0];
      next_carry_q      <= next_low_sum[HalfW];
      next_upper_base_q <= next_base[GridW-1:HalfW];
    end
    if (tick_state_q == TickUpper) begin
      next_upper_q <= next_upper_base_q + TickUnits[GridW-1:HalfW] + GridUpperW'(next_carry_q);
    end
  end

  // grid point reached, judged on the same sample as the step so that a step
  // never lets the old grid tick on the new time
  assign reach_diff = now_q[GridW-1:0] - {next_upper_q, next_low_q};
  assign tick_reached = !reach_diff[GridW-1];
  assign tick_o = tick_q;

`ifndef SYNTHESIS
  // local time of each tick, for the spacing check
  bmcr_time_t tick_time_q;
  logic       tick_seen_q;
  logic       step_since_q;
  bmcr_time_t tick_spacing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_seen_q  <= 1'b0;
      step_since_q <= 1'b0;
      tick_time_q  <= '0;
    end else begin
      if (tick_o) begin
        tick_seen_q  <= 1'b1;
        step_since_q <= 1'b0;
        tick_time_q  <= now_q[TimeW-1:0];
      end else if (step_o) begin
        step_since_q <= 1'b1;
      end
    end
  end

  assign tick_spacing = now_q[TimeW-1:0] - tick_time_q;

  a_tick_spacing :
  assert property (@(posedge clk_i) tick_o && tick_seen_q && !step_since_q && !step_o
                   && increment_valid_q |->
                   tick_spacing >= TickUnits - TimeW'(increment_q)
                   && tick_spacing <= TickUnits + TimeW'({increment_q, 1'b0}));

  a_tick_not_on_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_o |-> !step_o);

  a_edge_pulse :
  assert property (@(posedge clk_i) edge_o |=> !edge_o);

  a_tick_pulse :
  assert property (@(posedge clk_i) tick_o |=> !tick_o);

  a_period_needs_edges :
  assert property (@(posedge clk_i) period_valid_o |-> edges_since_q >= EdgeCountW'(2));
`endif

endmodule
