`timescale 1ns / 1ps

module bmcr_timebase_tb;

  import bmcr_pkg::*;

  localparam real ClockPeriod = 2.604;
  localparam longint ClockPs = 2604;
  localparam longint FirstEdgePs = 1302;
  localparam int unsigned MaxErrors = 40;
  localparam int unsigned History = 256;

  // the specification gives no cycle for the edge and step pulses. The edge pulse must come
  // before the port's report of the same edge, which reaches the core at the earliest about ten
  // cycles after the pin (half a bit clock at 24.576 MHz and a two-flop synchronizer), so the
  // testbench takes it from the detection cycle up to EdgeLatency cycles later, and a step pulse
  // up to StepLatency cycles after the cycle that registers the stepped time.
  localparam int unsigned EdgeLatency = 6;
  localparam int unsigned StepLatency = 6;

  // unit_timebase_tick holds tick_o to the cycle that the specification gives, the cycle after
  // the first cycle whose registered local time has reached the grid point. The other tests take
  // the latency of the first tick of the run, at most TickLatency, and hold every later tick to it.
  localparam int unsigned TickLatency = 6;
  localparam int unsigned TickStrictLatency = 1;

  // period_valid_o turns high in the cycle of the second edge pulse or in the next one
  localparam int unsigned ValidLatency = 1;

  // rates and steps change only while the word clock is high and GuardCycles after its rise,
  // and every half period lasts MinHalfCycles or more, so the advance is steady from well
  // before the first flop samples a rise until its pulse has left.
  localparam int unsigned GuardCycles = 20;
  localparam int unsigned MinHalfCycles = 24;

  // the source keeps 16 more fraction bits than time_i, so the advance dithers by one unit
  localparam int unsigned SourceFracW = 16;
  localparam int unsigned SourceW = LocalTimeW + SourceFracW;
  localparam real RateUnitsPerNs = 4294967296.0;
  localparam logic [LocalTimeW-1:0] TickSpan = LocalTimeW'(TickNs) << FracW;

  // timestamps, in 2^-16 ns. The local time source is a register on the core clock, so the
  // value it presents after rising edge n - 1 is the local time at that edge, and the time base
  // registers it at edge n as T[n]. A rise that the synchronizer's first flop sees first at edge
  // k happened within the cycle before, at a local time from T[k] to T[k] + inc, T[k] + inc/2 on
  // average. L is read as the whole cycles strictly between the first flop's cycle k and the
  // detection cycle d, L = d - k - 1, so the stamp T[d] - (L + 1/2) inc equals T[k] + inc/2 for
  // any depth of the detection pipeline while the advance is steady. Two units cover the
  // truncation of the half increment and the one-unit dither of the advance. Against the pin
  // itself the stamp may be off by up to half an increment either way, the sampling uncertainty
  // of the first flop, which sees a rise anywhere within the cycle before edge k as one sample.
  localparam longint StampSlack = 2;

  typedef enum int {
    AdvanceJump,
    AdvanceExact,
    AdvanceRelative
  } advance_kind_e;

  // one planned advance of the time source, applied at the drive after cycle at_cycle
  typedef struct {
    advance_kind_e kind;
    logic [LocalTimeW-1:0] value;
    int sixteenths;
    longint extra;
    int at_cycle;
  } advance_plan_t;

  typedef struct {
    int k;
    logic [TimeW-1:0] stamp;
    logic [TimeW-1:0] sample_time;
    real pin_lead;
    real advance;
  } expected_edge_t;

  // clock, reset and dut ports
  logic clk;
  logic rst_n;
  logic [LocalTimeW-1:0] time_in;
  logic wclk;
  logic [LocalTimeW-1:0] now;
  logic step;
  logic edge_pulse;
  bmcr_time_t edge_time;
  logic [PeriodW-1:0] period;
  logic period_valid;
  logic tick;

  bmcr_timebase #(
      .Cfg(BmcrDefaultCfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .time_i(time_in),
      .wclk_i(wclk),
      .now_o(now),
      .step_o(step),
      .edge_o(edge_pulse),
      .edge_time_o(edge_time),
      .period_o(period),
      .period_valid_o(period_valid),
      .tick_o(tick)
  );

  // test state
  string test_name;
  int unsigned seed;
  bit trace;
  int cycle;
  int max_cycles;
  int errors;

  // time source
  logic [SourceW-1:0] source;
  longint rate;
  real rate_scale;
  advance_plan_t planned[$];

  // word clock source
  bit wclk_free;
  int wclk_epoch;
  int half_min;
  int half_max;
  longint last_rise_ps;

  // samples taken at every rising clock edge
  logic [LocalTimeW-1:0] time_at[History];
  logic wclk_at[History];
  logic reset_at[History];
  longint edge_ps[History];
  bit reset_seen;

  // model
  bit running;
  logic [LocalTimeW-1:0] time_prev;
  bit inc_set;
  logic [LocalTimeW-1:0] inc;
  logic [LocalTimeW-1:0] next_grid;
  bit sample_prev;
  int pending_steps[$];
  int pending_ticks[$];
  bit tick_strict;
  bit release_low;
  int tick_delay;
  int valid_due;
  bit valid_wrong;
  expected_edge_t pending_edges[$];
  int edges_since;
  int stamps_since_reset;
  logic [TimeW-1:0] last_stamp;
  logic [PeriodW-1:0] last_period;

  // totals
  int edges_checked;
  int steps_checked;
  int ticks_checked;
  int resets_done;
  int valid_cycles;
  real pin_error_sum;
  real pin_error_min;
  real pin_error_max;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2.0) clk = ~clk;
  end

  function automatic longint now_ps();
    return longint'($realtime * 1000.0 + 0.5);
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s: %s (cycle %0d)", test_name, message, cycle);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  always @(posedge clk) begin
    cycle++;
    time_at[cycle%History] = time_in;
    wclk_at[cycle%History] = wclk;
    reset_at[cycle%History] = rst_n;
    edge_ps[cycle%History] = now_ps();
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  always @(negedge rst_n) reset_seen = 1'b1;

  always @(posedge wclk) last_rise_ps = now_ps();

  // model of the time base

  function automatic bit is_step(logic [LocalTimeW-1:0] advance, logic [LocalTimeW-1:0] base);
    logic signed [LocalTimeW:0] difference;
    logic [LocalTimeW:0] magnitude;
    if (advance[LocalTimeW-1]) return 1'b1;
    difference = $signed({1'b0, advance}) - $signed({1'b0, base});
    magnitude = difference[LocalTimeW] ? -difference : difference;
    return magnitude > {5'd0, base[LocalTimeW-1:4]};
  endfunction

  function automatic void model_reset();
    running = 1'b0;
    inc_set = 1'b0;
    pending_steps.delete();
    pending_edges.delete();
    pending_ticks.delete();
    edges_since = 0;
    stamps_since_reset = 0;
    valid_due = 0;
    valid_wrong = 1'b0;
  endfunction

  function automatic void check_in_reset();
    if (edge_pulse !== 1'b0) fail($sformatf("edge_o %b in reset", edge_pulse));
    if (step !== 1'b0) fail($sformatf("step_o %b in reset", step));
    if (tick !== 1'b0) fail($sformatf("tick_o %b in reset", tick));
    if (period_valid !== 1'b0) fail($sformatf("period_valid_o %b in reset", period_valid));
  endfunction

  function automatic void check_edge(expected_edge_t expected);
    longint offset;
    longint sample_offset;
    real pin_error;
    offset = longint'(edge_time - expected.stamp);
    if (offset > StampSlack || offset < -StampSlack)
      fail($sformatf(
           "edge_time_o %h, expected %h (first flop saw the rise at cycle %0d), off by %0d",
           edge_time,
           expected.stamp,
           expected.k,
           offset
           ));
    // a cast inside $itor stops the Verilator build, so the difference is taken first
    sample_offset = longint'(edge_time - expected.sample_time);
    pin_error = $itor(sample_offset) - expected.advance + expected.pin_lead;
    if (pin_error > expected.advance / 2.0 + StampSlack ||
        pin_error < -expected.advance / 2.0 - StampSlack)
      fail($sformatf("edge_time_o %h is %.1f units from the pin, beyond half an increment",
                     edge_time, pin_error));
    pin_error_sum += pin_error / expected.advance;
    if (pin_error / expected.advance < pin_error_min) pin_error_min = pin_error / expected.advance;
    if (pin_error / expected.advance > pin_error_max) pin_error_max = pin_error / expected.advance;
  endfunction

  task automatic model_cycle();
    int c;
    logic [LocalTimeW-1:0] time_now;
    logic [LocalTimeW-1:0] advance;
    longint signed_advance;
    bit expect_tick;
    bit sample;
    bit edge_matched;
    c = cycle;
    if (c == 0) return;
    if (reset_seen || !rst_n || !reset_at[c%History]) begin
      reset_seen = 1'b0;
      model_reset();
      if (!rst_n) check_in_reset();
      return;
    end

    // local time, increment, steps and ticks
    time_now = time_at[c%History];
    sample = wclk_at[c%History];
    advance = '0;
    expect_tick = 1'b0;
    if (!running) begin
      running = 1'b1;
      if (trace) $display("%0d: first cycle after reset, word clock %b", c, sample);
      next_grid = time_now + TickSpan;
      sample_prev = sample;
    end else begin
      advance = time_now - time_prev;
      if (!inc_set) begin
        inc = advance;
        inc_set = 1'b1;
      end else if (is_step(advance, inc)) begin
        pending_steps.push_back(c);
        edges_since = 0;
        next_grid = time_now + TickSpan;
        if (trace) $display("%0d: step expected, advance %h", c, advance);
      end else begin
        inc = advance;
        if ($signed(time_now - next_grid) >= 0) begin
          expect_tick = 1'b1;
          next_grid = next_grid + TickSpan;
        end
      end

      // word clock as seen by the synchronizer's first flop
      if (!sample_prev && sample) begin
        expected_edge_t expected;
        longint lead_ps;
        lead_ps = edge_ps[c%History] - last_rise_ps;
        if (lead_ps <= 0 || lead_ps > ClockPs)
          fail($sformatf("testbench: rise %0d ps before the sampling edge", lead_ps));
        expected.k = c;
        expected.stamp = TimeW'(time_now + (inc >> 1));
        expected.sample_time = TimeW'(time_now);
        signed_advance = longint'(advance);
        expected.advance = $itor(signed_advance);
        expected.pin_lead = $itor(lead_ps) / $itor(ClockPs) * expected.advance;
        pending_edges.push_back(expected);
        if (trace) $display("%0d: rise sampled, %0d ps before the edge", c, lead_ps);
      end
      sample_prev = sample;
    end
    time_prev = time_now;

    // registered time and tick
    if (now !== time_now) fail($sformatf("now_o %h, expected %h", now, time_now));
    if (expect_tick) pending_ticks.push_back(c);
    if (tick_strict) tick_delay = TickStrictLatency;
    while (pending_ticks.size() > 0 && tick_delay >= 0 && pending_ticks[0] + tick_delay < c) begin
      fail($sformatf("no tick_o for the grid point reached at cycle %0d (latency %0d)",
                     pending_ticks[0], tick_delay));
      void'(pending_ticks.pop_front());
    end
    if (tick_delay < 0 && pending_ticks.size() > 0 && pending_ticks[0] + TickLatency < c) begin
      fail($sformatf("no tick_o within %0d cycles of the grid point reached at cycle %0d",
                     TickLatency, pending_ticks[0]));
      void'(pending_ticks.pop_front());
    end
    if (tick === 1'b1) begin
      if (pending_ticks.size() == 0) fail("tick_o without a grid point");
      else if (tick_delay >= 0 && pending_ticks[0] + tick_delay != c)
        fail($sformatf("tick_o %0d cycles after the grid point was reached, expected %0d",
                       c - pending_ticks[0], tick_delay));
      else begin
        if (tick_delay < 0) tick_delay = c - pending_ticks[0];
        ticks_checked++;
        void'(pending_ticks.pop_front());
      end
    end else if (tick !== 1'b0) fail($sformatf("tick_o %b", tick));

    // step pulses
    while (pending_steps.size() > 0 && pending_steps[0] + StepLatency < c) begin
      fail($sformatf("no step_o for the step registered at cycle %0d", pending_steps[0]));
      void'(pending_steps.pop_front());
    end
    if (step === 1'b1) begin
      if (pending_steps.size() == 0) fail("step_o without a step");
      else begin
        void'(pending_steps.pop_front());
        steps_checked++;
      end
    end else if (step !== 1'b0) fail($sformatf("step_o %b", step));

    // edge pulses, timestamps and period
    while (pending_edges.size() > 0 && pending_edges[0].k + 1 + EdgeLatency < c) begin
      fail($sformatf("no edge_o for the rise sampled at cycle %0d", pending_edges[0].k));
      void'(pending_edges.pop_front());
    end
    edge_matched = 1'b0;
    if (trace && edge_pulse === 1'b1) $display("%0d: edge_o, edge_time_o %h", c, edge_time);
    if (edge_pulse === 1'b1) begin
      if (pending_edges.size() == 0 || pending_edges[0].k + 1 > c) begin
        fail("edge_o without a word-clock rise since reset");
      end else begin
        expected_edge_t expected;
        expected = pending_edges.pop_front();
        check_edge(expected);
        edge_matched = 1'b1;
        edges_checked++;
        if (edges_since < 2) edges_since++;
        if (edges_since == 2 && !period_valid) valid_due = c + ValidLatency;
      end
    end else if (edge_pulse !== 1'b0) fail($sformatf("edge_o %b", edge_pulse));
    if (edge_matched) begin
      if (stamps_since_reset > 0) begin
        logic [PeriodW-1:0] expected_period;
        expected_period = PeriodW'(edge_time - last_stamp);
        if (period !== expected_period)
          fail($sformatf("period_o %0d, expected %0d", period, expected_period));
        last_period = expected_period;
      end
      last_stamp = edge_time;
      if (stamps_since_reset < 2) stamps_since_reset++;
    end else begin
      if (stamps_since_reset > 0 && edge_time !== last_stamp)
        fail($sformatf("edge_time_o moved to %h without an edge pulse", edge_time));
      if (stamps_since_reset > 1 && period !== last_period)
        fail($sformatf("period_o moved to %0d without an edge pulse", period));
    end

    // the period turns invalid with the step pulse, valid at the second edge after it, and a
  // wrong level is reported once until it is right again
    if (pending_steps.size() == 0 && c > valid_due) begin
      if (period_valid !== (edges_since >= 2)) begin
        if (!valid_wrong)
          fail($sformatf("period_valid_o %b, %0d edges since reset or step", period_valid,
                         edges_since));
        valid_wrong = 1'b1;
      end else valid_wrong = 1'b0;
      if (period_valid === 1'b1) valid_cycles++;
    end
  endtask

  // time source

  function automatic void drive_time();
    logic [LocalTimeW-1:0] advance;
    if (planned.size() > 0 && planned[0].at_cycle <= cycle) begin
      advance_plan_t plan;
      logic [LocalTimeW-1:0] base;
      plan = planned.pop_front();
      base = inc_set ? inc : LocalTimeW'(rate >>> SourceFracW);
      case (plan.kind)
        AdvanceExact: advance = plan.value;
        AdvanceRelative:
        advance = base + LocalTimeW'(longint'(plan.sixteenths) * longint'(base >> 4)) +
            LocalTimeW'(plan.extra);
        default: begin
          source = source + SourceW'(rate);
          advance = plan.value;
        end
      endcase
      source[SourceW-1:SourceFracW] = source[SourceW-1:SourceFracW] + advance;
      if (trace) $display("%0d: planned advance %h, increment %h", cycle, advance, base);
    end else begin
      source = source + SourceW'(rate);
    end
    time_in = source[SourceW-1:SourceFracW];
  endfunction

  always @(negedge clk) begin
    model_cycle();
    drive_time();
  end

  // word clock: half periods of random length in whole cycles plus a random phase
  function automatic longint pick_half();
    longint delay;
    longint phase;
    delay = longint'($urandom_range(half_min, half_max)) * ClockPs + longint'($urandom_range(
        0, ClockPs - 1));
    phase = (now_ps() + delay - FirstEdgePs) % ClockPs;
    if (phase <= 4 || phase >= ClockPs - 4) delay += 10;
    return delay;
  endfunction

  initial begin
    wclk = 1'b0;
    forever begin
      longint delay;
      int epoch;
      wait (wclk_free);
      epoch = wclk_epoch;
      delay = pick_half();
      #(real'(delay) / 1000.0);
      if (wclk_free && epoch == wclk_epoch) wclk = ~wclk;
    end
  end

  // stimulus

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic bit safe_to_change();
    return wclk === 1'b1 && now_ps() - last_rise_ps >= longint'(GuardCycles) * ClockPs;
  endfunction

  task automatic wait_safe();
    do @(negedge clk); while (!safe_to_change());
  endtask

  function automatic longint rate_of(real ppm);
    return longint'(ClockPeriod * RateUnitsPerNs * rate_scale * (1.0 + ppm * 1.0e-6));
  endfunction

  task automatic set_ppm(real ppm);
    wait_safe();
    rate = rate_of(ppm);
  endtask

  // a step of the source by offset units of 2^-16 ns on top of one normal advance
  task automatic jump(logic [LocalTimeW-1:0] offset);
    advance_plan_t plan;
    wait_safe();
    plan.kind = AdvanceJump;
    plan.value = offset;
    plan.at_cycle = 0;
    planned.push_back(plan);
    @(negedge clk);
  endtask

  task automatic exact_advance(logic [LocalTimeW-1:0] value);
    advance_plan_t plan;
    plan.kind = AdvanceExact;
    plan.value = value;
    plan.at_cycle = 0;
    planned.push_back(plan);
  endtask

  // one advance of inc + sixteenths * (inc >> 4) + extra, inc as the model holds it
  task automatic relative_advance(int sixteenths, longint extra);
    advance_plan_t plan;
    wait_safe();
    plan.kind = AdvanceRelative;
    plan.sixteenths = sixteenths;
    plan.extra = extra;
    plan.at_cycle = 0;
    planned.push_back(plan);
    @(negedge clk);
  endtask

  task automatic relative_pair(int first, longint first_extra, int second, longint second_extra);
    advance_plan_t plan;
    wait_safe();
    plan.kind = AdvanceRelative;
    plan.sixteenths = first;
    plan.extra = first_extra;
    plan.at_cycle = 0;
    planned.push_back(plan);
    plan.sixteenths = second;
    plan.extra = second_extra;
    planned.push_back(plan);
    @(negedge clk);
    @(negedge clk);
  endtask

  task automatic wclk_hold();
    wclk_free = 1'b0;
    wclk_epoch++;
  endtask

  task automatic wclk_run();
    wclk_epoch++;
    wclk_free = 1'b1;
  endtask

  // from a falling clock edge: a delay in ps that keeps clear of the next rising edges
  function automatic longint clear_of_edges(longint delay);
    longint phase;
    phase = (delay + ClockPs / 2) % ClockPs;
    if (phase <= 6 || phase >= ClockPs - 6) delay += 20;
    return delay;
  endfunction

  task automatic set_wclk_after(longint delay, logic value);
    #(real'(clear_of_edges(delay)) / 1000.0);
    wclk = value;
  endtask

  // core reset at a random point of the current cycle, from a falling clock edge
  task automatic assert_reset_random();
    #(real'(clear_of_edges(longint'($urandom_range(10, ClockPs - 10)))) / 1000.0);
    rst_n = 1'b0;
    resets_done++;
    if (trace) $display("%0d: reset asserted, word clock %b", cycle, wclk);
  endtask

  task automatic release_reset();
    @(negedge clk);
    #0.2 rst_n = 1'b1;
  endtask

  task automatic start(logic [LocalTimeW-1:0] start_time, real ppm, int low, int high);
    rst_n = 1'b0;
    source = {start_time, SourceFracW'($urandom())};
    rate = rate_of(ppm);
    time_in = start_time;
    half_min = low;
    half_max = high;
    wclk_run();
    idle(4);
    release_reset();
  endtask

  function automatic logic [LocalTimeW-1:0] random_time();
    return {2'b01, 30'($urandom()), 32'($urandom()), 16'($urandom())};
  endfunction

  task automatic run_edges(int count);
    int target;
    target = edges_checked + count;
    while (edges_checked < target) @(negedge clk);
  endtask

  function automatic logic [LocalTimeW-1:0] ns(longint value);
    return LocalTimeW'(value) << FracW;
  endfunction

  // tests

  task automatic test_edges();
    logic [LocalTimeW-1:0] start_time;
    int spans[4][2];
    spans = '{'{MinHalfCycles, 40}, '{MinHalfCycles, 400}, '{300, 700}, '{3990, 4010}};

    // the 48-bit time of edge_time_o wraps early in the run
    start_time = {16'h0123, 48'hFFFF_FFFF_FFFF - 48'd150_000, 16'h0};
    start_time += LocalTimeW'($urandom_range(0, 65535));
    start(start_time, $itor($urandom_range(0, 600)) - 300.0, MinHalfCycles, 400);
    for (int block = 0; block < 16; block++) begin
      int span;
      span = block == 15 ? 3 : $urandom_range(0, 2);
      half_min = spans[span][0];
      half_max = spans[span][1];
      set_ppm($itor($urandom_range(0, 600)) - 300.0);
      run_edges(span == 3 ? 20 : 150);
    end
    if (pin_error_sum / $itor(edges_checked) > 0.03 || pin_error_sum / $itor(edges_checked) < -0.03)
      fail($sformatf("mean timestamp error %.4f increments, expected near zero",
                     pin_error_sum / $itor(edges_checked)));
    if (pin_error_min > -0.4 || pin_error_max < 0.4)
      fail($sformatf("timestamp errors from %.3f to %.3f increments, not spread over one cycle",
                     pin_error_min, pin_error_max));
  endtask

  task automatic hold_before_release(int cycles, int change);
    idle(2);
    case (change)
      1: begin
        // a rate 10 % off, or back to nominal, from which later rate changes are made
        if (rate_scale != 1.0) rate_scale = 1.0;
        else rate_scale = $urandom_range(0, 1) ? 1.1 : 0.91;
        rate = rate_of(0.0);
      end
      2: begin
        advance_plan_t plan;
        plan.kind = AdvanceJump;
        plan.value = $urandom_range(0, 1) ? ns(1_000_000_000) : -ns(3_000_000);
        plan.at_cycle = 0;
        planned.push_back(plan);
      end
      default: ;
    endcase
    idle(cycles);
    release_reset();
  endtask

  // resets in traffic, with the word clock high, rising and falling around the release
  task automatic reset_round(int kind);
    int change;
    int hold;
    int run;
    change = $urandom_range(0, 3);
    hold = $urandom_range(1, 20);
    if (trace) $display("%0d: reset round %0d, change %0d, hold %0d", cycle, kind, change, hold);
    case (kind)
      0: begin
        // anywhere in free-running traffic
        wclk_run();
        idle($urandom_range(0, 1500));
        if (release_low) hold_low();
        @(negedge clk);
        assert_reset_random();
        hold_before_release(hold, change);
        if (release_low) begin
          idle($urandom_range(0, 40));
          wclk_run();
        end
      end
      1: begin
        // word clock high over the release, a step at the second or third advance after it
        int high;
        int after;
        wclk_hold();
        @(negedge clk);
        if (!wclk) set_wclk_after($urandom_range(10, ClockPs - 10), 1'b1);
        idle(GuardCycles + 2);
        @(negedge clk);
        assert_reset_random();
        hold_before_release(hold, change);
        if ($urandom_range(0, 1)) begin
          advance_plan_t plan;
          plan.kind = AdvanceJump;
          plan.value = $urandom_range(0, 1) ? ns(5_000) : -ns(5_000);
          plan.at_cycle = cycle + $urandom_range(2, 3);
          planned.push_back(plan);
        end
        high = $urandom_range(0, 40);
        idle(high);
        @(negedge clk);
        set_wclk_after($urandom_range(10, ClockPs - 10), 1'b0);
        after = $urandom_range(MinHalfCycles, 60);
        idle(after);
        @(negedge clk);
        set_wclk_after($urandom_range(10, ClockPs - 10), 1'b1);
        idle(MinHalfCycles + 4);
        wclk_run();
      end
      2: begin
        // a rise during the reset
        int pause;
        wclk_hold();
        @(negedge clk);
        if (wclk) set_wclk_after($urandom_range(10, ClockPs - 10), 1'b0);
        idle(MinHalfCycles + 2);
        @(negedge clk);
        assert_reset_random();
        pause = $urandom_range(0, hold);
        idle(pause);
        @(negedge clk);
        set_wclk_after($urandom_range(10, ClockPs - 10), 1'b1);
        hold_before_release(hold - pause, change);
        idle($urandom_range(0, 40));
        @(negedge clk);
        set_wclk_after($urandom_range(10, ClockPs - 10), 1'b0);
        idle(MinHalfCycles + $urandom_range(0, 30));
        wclk_run();
      end
      3: begin
        // a rise from just before the first rising clock edge after the release to four
        // cycles after it
        wclk_hold();
        @(negedge clk);
        if (wclk) set_wclk_after($urandom_range(10, ClockPs - 10), 1'b0);
        idle(MinHalfCycles + 2);
        @(negedge clk);
        assert_reset_random();
        hold_before_release(hold, change);
        if (release_low) idle(GuardCycles);
        set_wclk_after($urandom_range(10, 5 * ClockPs), 1'b1);
        idle(MinHalfCycles + $urandom_range(0, 30));
        @(negedge clk);
        set_wclk_after($urandom_range(10, ClockPs - 10), 1'b0);
        idle(MinHalfCycles + $urandom_range(0, 30));
        wclk_run();
      end
      4: begin
        // a reset while a rise is in the synchronizer or its timestamp in flight
        wclk_hold();
        @(negedge clk);
        if (wclk) set_wclk_after($urandom_range(10, ClockPs - 10), 1'b0);
        idle(MinHalfCycles + 2);
        @(negedge clk);
        set_wclk_after($urandom_range(10, ClockPs - 10), 1'b1);
        idle($urandom_range(0, 8));
        @(negedge clk);
        assert_reset_random();
        if (release_low) begin
          idle(1);
          set_wclk_after($urandom_range(10, ClockPs - 10), 1'b0);
        end
        hold_before_release($urandom_range(0, 3), change);
        idle($urandom_range(0, 40));
        @(negedge clk);
        set_wclk_after($urandom_range(10, ClockPs - 10), 1'b0);
        idle(MinHalfCycles + $urandom_range(0, 30));
        wclk_run();
      end
      default: begin
        // a second reset in the first cycle after the first one ends
        wclk_run();
        idle($urandom_range(0, 600));
        if (release_low) hold_low();
        @(negedge clk);
        assert_reset_random();
        hold_before_release(hold, change);
        #(real'($urandom_range(1200, ClockPs + 1000)) / 1000.0);
        rst_n = 1'b0;
        resets_done++;
        hold_before_release($urandom_range(0, 4), 0);
        if (release_low) begin
          idle($urandom_range(0, 40));
          wclk_run();
        end
      end
    endcase
    run = $urandom_range(0, 9) < 2 ? $urandom_range(50_000, 60_000) : $urandom_range(300, 3000);
    idle(run);
  endtask

  // unit_timebase_reset_low keeps the word clock low from before the reset until GuardCycles
  // or more after the release, which leaves out the rises that the other reset test places in
  // the first cycles after the release

  // holds the word clock low from a full half period before
  task automatic hold_low();
    wclk_hold();
    @(negedge clk);
    if (wclk) set_wclk_after($urandom_range(10, ClockPs - 10), 1'b0);
    idle(MinHalfCycles + 2);
  endtask

  task automatic test_reset();
    int kinds[$];
    kinds = release_low ? '{0, 3, 4, 5} : '{0, 1, 2, 3, 4, 5};
    start(random_time(), $itor($urandom_range(0, 400)) - 200.0, MinHalfCycles, 300);
    run_edges(4);
    for (int round = 0; round < 48; round++)
      reset_round(round < 12 ? kinds[round%kinds.size()] : kinds[$urandom_range(0, kinds.size() - 1)]);
    run_edges(3);
  endtask

  // waits, with the word clock held high, until the tick grid point lies cycles ahead
  task automatic near_grid(int cycles);
    longint ahead;
    wclk_hold();
    @(negedge clk);
    if (!wclk) set_wclk_after($urandom_range(10, ClockPs - 10), 1'b1);
    idle(GuardCycles + 1);
    do begin
      @(negedge clk);
      ahead = longint'(next_grid - time_prev) / longint'(inc);
    end while (ahead > cycles);
  endtask

  task automatic test_step();
    logic [LocalTimeW-1:0] offsets[$];
    start(random_time(), 120.0, MinHalfCycles, 200);
    run_edges(3);

    // forward and back, small to huge, and by the moduli of the tick grid and the 48-bit time
    offsets = '{
        ns(1_000),
        -ns(1_000),
        ns(64'd1_000_000_000),
        -ns(64'd1_000_000_000),
        LocalTimeW'(1) << 36,
        -(LocalTimeW'(1) << 36),
        LocalTimeW'(1) << 64,
        -(LocalTimeW'(1) << 64),
        ns(64'd125_000),
        -ns(64'd125_000),
        ns(3),
        -ns(3)
    };
    foreach (offsets[i]) begin
      jump(offsets[i]);
      run_edges($urandom_range(1, 4));
    end

    // a stalled and a backward advance of one unit, twice the increment
    wait_safe();
    exact_advance('0);
    run_edges(2);
    wait_safe();
    exact_advance('1);
    run_edges(3);
    relative_advance(16, 0);
    run_edges(2);

    // steps in consecutive cycles, and a step between the two edges after a step
    wait_safe();
    exact_advance(ns(2_000));
    exact_advance(-ns(700));
    exact_advance(ns(9));
    run_edges(1);
    jump(ns(40_000));
    run_edges(3);

    // steps just before and just after a tick, and one across it
    for (int i = 0; i < 6; i++) begin
      near_grid(i % 3 + 1);
      case (i % 3)
        0: exact_advance(ns(64'd200_000));
        1: exact_advance(ns(1));
        default: exact_advance(-ns(1));
      endcase
      idle(10);
      wclk_run();
      run_edges(3);
    end
    for (int i = 0; i < 3; i++) begin
      while (tick !== 1'b1) @(negedge clk);
      idle(i);
      wclk_hold();
      exact_advance(ns(100));
      idle(4);
      wclk_run();
      run_edges(3);
    end
    idle(130_000);
  endtask

  task automatic test_rate();
    start(random_time(), 0.0, MinHalfCycles, 200);
    run_edges(3);

    // rate changes of a few hundred ppm
    for (int i = 0; i < 40; i++) begin
      set_ppm($itor($urandom_range(0, 1000)) - 500.0);
      run_edges($urandom_range(1, 3));
    end

    // single advances at the edges of the step window, inside and just outside; after a
    // shortened increment the advance returns in two moves, each within the window
    relative_advance(1, 0);
    run_edges(1);
    relative_pair(-1, 0, 1, 0);
    run_edges(1);
    relative_advance(1, 1);
    run_edges(3);
    relative_advance(-1, -1);
    run_edges(3);
    relative_advance(1, -1);
    run_edges(1);
    relative_pair(-1, 1, 1, 0);
    run_edges(3);

    // a slow climb of 8 % and back, every change inside the window
    for (int i = 1; i <= 40; i++) begin
      set_ppm(2000.0 * $itor(i));
      run_edges(1);
    end
    for (int i = 39; i >= 0; i--) begin
      set_ppm(2000.0 * $itor(i));
      run_edges(1);
    end

    // the largest change within the window, and one beyond it that leaves the increment behind
    set_ppm(60_000.0);
    run_edges(3);
    set_ppm(0.0);
    run_edges(3);
    set_ppm(66_000.0);
    idle(8);
    rate = rate_of(0.0);
    run_edges(3);
    idle(60_000);
  endtask

  task automatic test_random();
    start(random_time(), $itor($urandom_range(0, 600)) - 300.0, MinHalfCycles, 300);
    run_edges(3);
    for (int event_count = 0; event_count < 160; event_count++) begin
      int dice;
      dice = $urandom_range(0, 99);
      if (dice < 30) begin
        set_ppm($itor($urandom_range(0, 1000)) - 500.0);
      end else if (dice < 45) begin
        logic [LocalTimeW-1:0] offset;
        offset = LocalTimeW'({$urandom(), $urandom()}) >> $urandom_range(10, 60);
        jump($urandom_range(0, 1) ? offset : -offset);
      end else if (dice < 52) begin
        if ($urandom_range(0, 1)) relative_advance(1, longint'($urandom_range(0, 2)) - 1);
        else relative_pair(-1, longint'($urandom_range(0, 2)) - 1, 1, 0);
      end else if (dice < 62) begin
        reset_round($urandom_range(0, 5));
      end else if (dice < 72) begin
        half_min = MinHalfCycles;
        half_max = $urandom_range(MinHalfCycles, 800);
      end else begin
        idle($urandom_range(100, 20_000));
      end
      run_edges($urandom_range(0, 3));
    end
  endtask

  task automatic test_tick();
    start(random_time(), -150.0, MinHalfCycles, 400);
    idle(100_000);
    jump(ns(3_000));
    idle(60_000);
    @(negedge clk);
    assert_reset_random();
    hold_before_release(3, 0);
    idle(60_000);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    max_cycles = 3_000_000;
    wclk_free = 1'b0;
    wclk_epoch = 0;
    last_rise_ps = 0;
    reset_seen = 1'b0;
    tick_delay = -1;
    pin_error_sum = 0.0;
    pin_error_min = 0.0;
    pin_error_max = 0.0;
    edges_checked = 0;
    steps_checked = 0;
    ticks_checked = 0;
    resets_done = 0;
    valid_cycles = 0;
    model_reset();
    rst_n = 1'b0;
    time_in = '0;
    rate_scale = 1.0;
    rate = rate_of(0.0);
    source = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_timebase_edges";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    tick_strict = test_name == "unit_timebase_tick";
    release_low = test_name == "unit_timebase_reset_low";
    void'($urandom(seed));
    case (test_name)
      "unit_timebase_edges": test_edges();
      "unit_timebase_reset", "unit_timebase_reset_low": test_reset();
      "unit_timebase_step": test_step();
      "unit_timebase_rate": test_rate();
      "unit_timebase_random": test_random();
      "unit_timebase_tick": test_tick();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    idle(20);
    $display("%s: %0d edges, %0d steps, %0d ticks, %0d resets, %0d cycles with a valid period",
             test_name, edges_checked, steps_checked, ticks_checked, resets_done, valid_cycles);
    $display("%s: timestamp error against the pin from %.3f to %.3f increments, mean %.4f",
             test_name, pin_error_min, pin_error_max, pin_error_sum / $itor(edges_checked));
    if (edges_checked < 20 || ticks_checked < 1) fail("too few edges or ticks checked");
    if (errors > 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
