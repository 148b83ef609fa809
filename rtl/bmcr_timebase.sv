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
  localparam int unsigned UpperW = LocalTimeW - HalfW;
  localparam int unsigned AdvW = 32;
  localparam int unsigned BoundW = AdvW + 1;
  localparam int unsigned ToleranceShift = 4;
  localparam logic [TimeW-1:0] TickUnits = TimeW'(TickNs) << FracW;
  // the tick grid lies within about a tick (2^33 units) of local time, so it is
  // kept modulo 2^36 units
  localparam int unsigned GridW = HalfW + 4;
  localparam int unsigned GridUpperW = GridW - HalfW;
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW = 2;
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

  // advance, split at bit 32; the upper halves are compared as the time comes in
  logic [GridW-1:0] sample_a_q;
  logic             last_valid_q;
  logic [  HalfW:0] low_diff;
  logic             upper_same_q;
  logic             upper_next_q;

  assign low_diff = {1'b0, now_q[HalfW-1:0]} - {1'b0, sample_a_q[HalfW-1:0]};

  always_ff @(posedge clk_i) begin
    upper_same_q <= time_i[LocalTimeW-1:HalfW] == now_q[LocalTimeW-1:HalfW];
    upper_next_q <= time_i[LocalTimeW-1:HalfW] == UpperW'(now_q[LocalTimeW-1:HalfW] + 1'b1);
  end

  logic [AdvW-1:0] adv_a_q;
  logic            adv_a_short_q;
  logic            adv_a_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q  <= 1'b0;
      adv_a_valid_q <= 1'b0;
    end else begin
      last_valid_q  <= now_valid_q;
      adv_a_valid_q <= now_valid_q && last_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    adv_a_q       <= low_diff[AdvW-1:0];
    adv_a_short_q <= low_diff[HalfW] ? upper_next_q : upper_same_q;
    sample_a_q    <= now_q[GridW-1:0];
  end

  // advance judged against the window of the increment
  logic [ AdvW-1:0] adv_b_q;
  logic             adv_b_short_q;
  logic             adv_b_valid_q;
  logic [GridW-1:0] sample_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adv_b_valid_q <= 1'b0;
    end else begin
      adv_b_valid_q <= adv_a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    adv_b_q       <= adv_a_q;
    adv_b_short_q <= adv_a_short_q;
    sample_b_q    <= sample_a_q;
  end

  // step decision
  logic [  AdvW-1:0] increment_q;
  logic [BoundW-1:0] low_bound_q;
  logic [BoundW-1:0] high_bound_q;
  logic              increment_valid_q;
  logic              in_window;
  logic              step;
  logic              step_q;

  assign in_window = adv_b_short_q
                  && ({1'b0, adv_b_q} >= low_bound_q)
                  && ({1'b0, adv_b_q} <= high_bound_q);
  assign step = adv_b_valid_q && increment_valid_q && !in_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_valid_q <= 1'b0;
      increment_q       <= '0;
      low_bound_q       <= '0;
      high_bound_q      <= '0;
      step_q            <= 1'b0;
    end else begin
      step_q <= step;
      if (adv_b_valid_q && !step) begin
        increment_valid_q <= 1'b1;
        increment_q       <= adv_b_q;
        low_bound_q       <= {1'b0, adv_b_q} - {1'b0, adv_b_q >> ToleranceShift};
        high_bound_q      <= {1'b0, adv_b_q} + {1'b0, adv_b_q >> ToleranceShift};
      end
    end
  end

  assign step_o = step_q;

  // word-clock edge
  // now_q in the cycle that first shows the edge holds time_i from the
  // clock edge at which the first synchronizer flop captured it, and the
  // pin edge lies on average half a cycle before that, so half an increment
  // is the whole latency correction
  logic            wclk_sync;
  logic            wclk_last_q;
  logic            wclk_rise;
  logic [AdvW-1:0] latency;

  bmcr_sync u_wclk_sync (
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
  logic             stamp_valid_q;
  logic [  HalfW:0] stamp_low_diff;

  assign stamp_low_diff = {1'b0, now_q[HalfW-1:0]} - {1'b0, latency};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_low_valid_q <= 1'b0;
      stamp_valid_q     <= 1'b0;
    end else begin
      stamp_low_valid_q <= wclk_rise;
      stamp_valid_q     <= stamp_low_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stamp_low_q        <= stamp_low_diff[HalfW-1:0];
    stamp_borrow_q     <= stamp_low_diff[HalfW];
    stamp_upper_base_q <= now_q[TimeW-1:HalfW];
  end

  // the timestamp and the period are taken straight from the two halves, and
  // the edge count waits one more cycle for the step of the same sample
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
      // an edge stamped in the cycle of a step already carries the new time
      if (step) begin
        edges_since_q <= EdgeCountW'(stamp_valid_q);
      end else if (stamp_valid_q && edges_since_q != '1) begin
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
    TickSettle,
    TickRun
  } tick_state_e;

  tick_state_e                  tick_state_q;
  logic        [   SettleW-1:0] settle_q;
  logic                         anchor;
  logic                         anchor_q;
  logic        [     GridW-1:0] anchor_time_q;
  logic                         tick_reached;
  logic                         tick;
  logic                         tick_q;
  logic        [     HalfW-1:0] next_low_q;
  logic        [GridUpperW-1:0] next_upper_q;
  logic        [GridUpperW-1:0] next_upper_base_q;
  logic                         next_carry_q;
  logic        [       HalfW:0] next_low_sum;
  logic        [     GridW-1:0] next_base;

  // anchor at the first registered time and at the first time after a step,
  // registered once so that the step compare and the grid sum do not share
  // a cycle
  assign anchor = (now_valid_q && tick_state_q == TickIdle && !anchor_q) || step;
  assign tick = tick_state_q == TickRun && tick_reached && !step && !anchor_q;
  assign next_base = anchor_q ? anchor_time_q : {next_upper_q, next_low_q};
  assign next_low_sum = {1'b0, next_base[HalfW-1:0]} + {1'b0, TickUnits[HalfW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_state_q <= TickIdle;
      settle_q     <= '0;
      tick_q       <= 1'b0;
      anchor_q     <= 1'b0;
    end else begin
      tick_q   <= tick;
      anchor_q <= anchor;
      if (anchor_q || tick) begin
        tick_state_q <= TickUpper;
      end else begin
        unique case (tick_state_q)
          TickUpper: begin
            tick_state_q <= TickSettle;
            settle_q     <= SettleW'(SettleCycles);
          end
          TickSettle: begin
            settle_q <= settle_q - 1'b1;
            if (settle_q == '0) begin
              tick_state_q <= TickRun;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (anchor) begin
      anchor_time_q <= step ? sample_b_q : now_q[GridW-1:0];
    end
    if (anchor_q || tick) begin
      next_low_q        <= next_low_sum[HalfW-1:0];
      next_carry_q      <= next_low_sum[HalfW];
      next_upper_base_q <= next_base[GridW-1:HalfW];
    end
    if (tick_state_q == TickUpper) begin
      next_upper_q <= next_upper_base_q + TickUnits[GridW-1:HalfW] + GridUpperW'(next_carry_q);
    end
  end

  // grid point reached: low half, then the sign of the high half
  // the test runs on the sample whose advance is judged in the same cycle,
  // so that a step never lets the old grid tick on the new time
  logic [       HalfW:0] reach_low_diff;
  logic                  reach_borrow_q;
  logic [GridUpperW-1:0] reach_now_upper_q;
  logic [GridUpperW-1:0] reach_next_upper_q;
  logic [GridUpperW-1:0] reach_upper_diff;

  assign reach_low_diff   = {1'b0, sample_a_q[HalfW-1:0]} - {1'b0, next_low_q};
  assign reach_upper_diff = reach_now_upper_q - reach_next_upper_q - GridUpperW'(reach_borrow_q);

  always_ff @(posedge clk_i) begin
    reach_borrow_q     <= reach_low_diff[HalfW];
    reach_now_upper_q  <= sample_a_q[GridW-1:HalfW];
    reach_next_upper_q <= next_upper_q;
  end

  assign tick_reached = !reach_upper_diff[GridUpperW-1];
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

  a_edge_pulse :
  assert property (@(posedge clk_i) edge_o |=> !edge_o);

  a_tick_pulse :
  assert property (@(posedge clk_i) tick_o |=> !tick_o);

  a_period_needs_edges :
  assert property (@(posedge clk_i) period_valid_o |-> edges_since_q >= EdgeCountW'(2));
`endif

endmodule
