`timescale 1ns / 1ps

module bmcr_rate_est_tb;

  import bmcr_pkg::*;
  import bmcr_loop_model_pkg::*;

  localparam real ClockPeriod = 2.604;
  localparam int unsigned MaxErrors = 40;

  // compressed time: a measurement is written within 300 cycles, the product job and the
  // other streams included, so the plant spaces them by MeasCycles or more
  localparam int unsigned SettleCycles = 48;
  localparam int unsigned MeasCycles = 320;
  localparam int unsigned MeasLimit = 300;
  localparam real PpmUnits = 4294.967296;
  localparam real TwoTo32 = 4294967296.0;
  localparam logic [PeriodW-1:0] NominalPeriod = 32'd1_365_333_333;

  // 10 us in the 2^-8 ns of FILL_LIMIT, half a sample at 48 kHz
  localparam logic [31:0] ShortTrimLimit = 32'd2_560_000;
  localparam int unsigned SlopeRounds = 2;

  // theta and FILL_LIMIT count 2^-8 ns, the loop's time 2^-16 ns
  localparam longint TrimFactor = 256;

  // clock, reset and dut ports
  logic clk;
  logic rst_n;

  bmcr_global_ctl_t global_ctl;
  bmcr_stream_ctl_t stream_ctl[NumStreams];
  bmcr_loop_ctl_t loop_ctl;
  logic step;
  logic [PeriodW-1:0] period;
  logic rate_meas_valid;
  bmcr_meas_t rate_meas;
  bmcr_stream_status_t status[NumStreams];
  logic prod_valid;
  bmcr_prod_req_t prod;
  logic prod_ready;
  logic prod_rsp_valid;
  logic signed [ProdW-1:0] prod_rsp;
  logic [RatioW-1:0] ratio[NumStreams];
  logic [NumStreams-1:0] locked;
  logic [NumStreams-1:0] lock_change;
  logic signed [ErrorW-1:0] phase_error[NumStreams];

  bmcr_rate_est #(
      .Cfg(BmcrDefaultCfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .global_ctl_i(global_ctl),
      .stream_ctl_i(stream_ctl),
      .loop_ctl_i(loop_ctl),
      .step_i(step),
      .rate_meas_valid_i(rate_meas_valid),
      .rate_meas_i(rate_meas),
      .status_i(status),
      .prod_valid_o(prod_valid),
      .prod_o(prod),
      .prod_ready_i(prod_ready),
      .prod_rsp_valid_i(prod_rsp_valid),
      .prod_rsp_i(prod_rsp),
      .ratio_o(ratio),
      .locked_o(locked),
      .lock_change_o(lock_change),
      .phase_error_o(phase_error)
  );

  typedef struct {
    bmcr_prod_req_t request;
    bit optional;
    int stream;
    int sent_cycle;
  } expected_product_t;

  typedef struct {
    int due_cycle;
    product_t value;
  } pending_response_t;

  // test state
  string test_name;
  int unsigned seed;
  bit trace;
  int cycle;
  int max_cycles;
  int errors;
  bmcr_rate_model model;

  // product-job responder
  int ready_percent;
  int unsigned delay_low;
  int unsigned delay_high;
  int unsigned spacing;
  expected_product_t expected_products[$];
  pending_response_t responses[$];
  int last_response_cycle;
  int unsigned products_done;

  // per-stream expectations: the settled value and the one before it
  logic [RatioW-1:0] ratio_now[NumStreams];
  logic [RatioW-1:0] ratio_before[NumStreams];
  bit locked_now[NumStreams];
  bit locked_before[NumStreams];
  int unsigned lock_pulses[NumStreams];
  int last_event_cycle[NumStreams];

  // plant of each stream: talker offset, read-position lag in samples, timing offset
  real talker_offset[NumStreams];
  real lag[NumStreams];
  real timing_offset[NumStreams];
  real fill_offset[NumStreams];
  real noise_units;
  int unsigned frames_per_meas;
  bit status_fill_junk;
  bit overshoot_wide;
  int unsigned overshoots_high;
  longint due_time[NumStreams];

  // sampled linear loop of stream 1 without quantization
  real linear_offset;
  real linear_integ;
  real linear_out;
  real linear_theta;
  real linear_trim;
  bit linear_first;
  real record_error[$];
  real record_linear[$];
  real record_fill[$];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2.0) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(string message);
    errors++;
    $error("%s: %s (cycle %0d)", test_name, message, cycle);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  // product jobs: a * b after a random delay, in order
  always @(posedge clk) begin
    if (!rst_n) begin
      responses.delete();
      prod_rsp_valid <= 1'b0;
      prod_ready <= 1'b0;
    end else begin
      prod_rsp_valid <= 1'b0;
      prod_rsp <= ProdW'({$urandom, $urandom});
      if (responses.size() != 0 && responses[0].due_cycle <= cycle) begin
        pending_response_t head;
        head = responses.pop_front();
        prod_rsp_valid <= 1'b1;
        prod_rsp <= head.value;
      end
      if (prod_valid && prod_ready) begin
        pending_response_t entry;
        int found;
        found = -1;
        // a measurement that needs its job first, then one that may have none
        foreach (expected_products[i]) begin
          if (found < 0 && !expected_products[i].optional && expected_products[i].request == prod)
            found = i;
        end
        foreach (expected_products[i]) begin
          if (found < 0 && expected_products[i].request == prod) found = i;
        end
        if (trace)
          $display(
              "%0d: product job a=%0d b=%0d, %0d expected",
              cycle,
              prod.a,
              prod.b,
              expected_products.size()
          );
        if (found < 0) begin
          fail($sformatf("product job a=%0d b=%0d matches no measurement", prod.a, prod.b));
        end else begin
          expected_products.delete(found);
        end
        entry.value = ProdW'(longint'(prod.a) * longint'(prod.b));
        entry.due_cycle = cycle + int'($urandom_range(delay_low, delay_high));
        if (entry.due_cycle <= last_response_cycle) entry.due_cycle = last_response_cycle + 1;
        last_response_cycle = entry.due_cycle;
        responses.push_back(entry);
        products_done++;
      end
      prod_ready <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  // outputs between events: settled value or the one before it, and no lock and a zero error
  // from the cycle after a stream stops being resampled
  bit resampled_before[NumStreams];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NumStreams; s++) begin
        if (ratio[s] !== ratio_now[s] && ratio[s] !== ratio_before[s])
          fail($sformatf("stream %0d ratio %h, expected %h", s, ratio[s], ratio_now[s]));
        if (locked[s] !== locked_now[s] && locked[s] !== locked_before[s])
          fail($sformatf("stream %0d locked_o %b", s, locked[s]));
        if (!model.resampled(s) && !resampled_before[s] && locked[s] !== 1'b0)
          fail($sformatf("stream %0d locked_o %b while not resampled", s, locked[s]));
        if (!model.resampled(s) && !resampled_before[s] && phase_error[s] !== '0)
          fail($sformatf("stream %0d phase_error_o %0d while not resampled", s, phase_error[s]));
        resampled_before[s] <= model.resampled(s);
        if (lock_change[s]) lock_pulses[s]++;
      end
    end
  end

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // settled outputs of one stream
  task automatic check_stream(int s);
    if (ratio[s] !== model.ratio(s))
      fail($sformatf("stream %0d ratio %h, expected %h", s, ratio[s], model.ratio(s)));
    if (locked[s] !== model.locked(s))
      fail($sformatf("stream %0d locked_o %b, expected %b", s, locked[s], model.locked(s)));
    if (lock_pulses[s] != model.loop[s].lock_changes)
      fail($sformatf(
           "stream %0d has %0d lock_change_o pulses, expected %0d",
           s,
           lock_pulses[s],
           model.loop[s].lock_changes
           ));
    if (model.resampled(
            s
        ) && model.phase_error_known[s] && longint'(phase_error[s]) != model.phase_error[s])
      fail($sformatf(
           "stream %0d phase_error_o %0d, expected %0d", s, phase_error[s], model.phase_error[s]));
    if (!model.resampled(s) && phase_error[s] !== '0)
      fail($sformatf("stream %0d phase_error_o %0d while not resampled", s, phase_error[s]));
  endtask

  task automatic check_all();
    for (int s = 0; s < NumStreams; s++) check_stream(s);
  endtask

  // the model moved: the old settled value stays allowed until the new one is seen
  function automatic void expect_stream(int s);
    ratio_before[s] = ratio_now[s];
    locked_before[s] = locked_now[s];
    ratio_now[s] = model.ratio(s);
    locked_now[s] = model.locked(s);
  endfunction

  function automatic void expect_all();
    for (int s = 0; s < NumStreams; s++) expect_stream(s);
  endfunction

  // a control or status change seen by the model and the dut together
  task automatic apply_inputs();
    model.global_ctl = global_ctl;
    model.loop_ctl = loop_ctl;
    model.period = period;
    for (int s = 0; s < NumStreams; s++) begin
      model.stream_ctl[s] = stream_ctl[s];
      model.status[s] = status[s];
    end
    model.refresh();
    expect_all();
    idle(SettleCycles);
    check_all();
  endtask

  function automatic real frame_units(int s);
    return $itor(period >> frames_log2(stream_ctl[s].rate));
  endfunction

  function automatic real fill_samples(int s);
    return $itor(stream_ctl[s].fill_target) + fill_offset[s] + lag[s];
  endfunction

  // an overshoot in [0, 4) samples with 32 fraction bits, often at the edges of a sample and
  // mostly below two
  function automatic logic [63:0] wide_overshoot();
    logic [63:0] value;
    case ($urandom_range(0, 11))
      0: value = 64'h0;
      1: value = 64'h0_ffff_ffff;
      2: value = 64'h1_0000_0000;
      3: value = 64'h1_0000_0001;
      4: value = 64'h1_ffff_ffff;
      5: value = 64'h2_0000_0000;
      6: value = 64'h3_ffff_ffff;
      7: value = {30'd0, 2'($urandom), $urandom};
      8: value = {31'd0, 1'b1, $urandom};
      default: value = {31'd0, 1'($urandom), $urandom};
    endcase
    if (value >= 64'h1_0000_0000) overshoots_high++;
    return value;
  endfunction

  // one measurement of stream s from its plant
  task automatic send_meas(int s, bit wait_settle);
    bmcr_meas_t meas;
    bmcr_prod_req_t request;
    expected_product_t expected;
    longint overshoot_time;
    longint offset_time;
    real noise;
    if (cycle - last_event_cycle[s] < int'(spacing)) idle(spacing);
    check_stream(s);

    // the record's fill sample, which the status fill holds until the next one
    meas.fill = 32'($rtoi(fill_samples(s) * 65536.0));
    status[s].fill = status_fill_junk ? 32'($urandom) : meas.fill;
    model.status[s] = status[s];
    noise = 0.0;
    if (noise_units > 0.0) noise = noise_units * ($itor($urandom_range(0, 2000)) / 1000.0 - 1.0);
    offset_time = longint'(timing_offset[s] + lag[s] * frame_units(s) + noise);

    meas.stream = StreamW'(s);
    meas.period = period;
    meas.overshoot = overshoot_wide ? wide_overshoot() : $urandom;
    due_time[s] += (64'd125_000 << FracW) + 64'($urandom_range(0, 65535));
    meas.due = due_time[s];
    request = model.product_request(meas);
    overshoot_time = model.overshoot_time(meas);
    meas.departure =
        bmcr_time_t'(due_time[s] + latency_units(global_ctl) + overshoot_time + offset_time);

    expected.request = request;
    expected.optional = !model.resampled(s);
    while (expected_products.size() != 0 && expected_products[0].optional
           && cycle - expected_products[0].sent_cycle > 4 * int'(spacing))
      void'(expected_products.pop_front());
    expected.stream = s;
    expected.sent_cycle = cycle;
    expected_products.push_back(expected);
    void'(model.measure(meas));
    expect_stream(s);

    if (trace)
      $display(
          "%0d: stream %0d measurement, ratio %h, first %b",
          cycle,
          s,
          model.ratio(
              s
          ),
          model.first[s]
      );
    rate_meas = meas;
    rate_meas_valid = 1'b1;
    @(negedge clk);
    rate_meas_valid = 1'b0;
    rate_meas = bmcr_meas_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    last_event_cycle[s] = cycle;
    if (wait_settle) idle(spacing);
  endtask

  function automatic real ratio_units(int s);
    longint offset;
    offset = longint'(64'(ratio[s])) - longint'(RatioOne);
    return real'(offset);
  endfunction

  // theta in 2^-16 ns
  function automatic real trim_units(int s);
    return $itor(model.theta[s] * TrimFactor);
  endfunction

  // The timestamp loop follows a moving trim with a ratio offset of its slope, so while the fill
  // loop still settles the ratio lies off the talker by that much.
  function automatic real trim_slope_ppm(int s, longint theta_before, int unsigned rounds);
    return -$itor((model.theta[s] - theta_before) * TrimFactor) /
        ($itor(rounds * frames_per_meas) * frame_units(s)) * 1.0e6;
  endfunction

  // the read position moves by frames x (talker - ratio) between measurements
  function automatic void advance_plant(int s);
    real ratio_offset;
    ratio_offset = ratio_units(s);
    lag[s] += $itor(frames_per_meas) * (talker_offset[s] - ratio_offset) / TwoTo32;
  endfunction

  // one round: a measurement of every stream in the list, in a random order
  task automatic run_round(int streams[$], bit bursts);
    streams.shuffle();
    foreach (streams[i]) begin
      int s;
      s = streams[i];
      send_meas(s, 1'b0);
      if (bursts && $urandom_range(0, 3) == 0) idle(1);
      else idle($urandom_range(SettleCycles, SettleCycles + 30));
    end
    idle(spacing);
    foreach (streams[i]) advance_plant(streams[i]);
  endtask

  task automatic drain();
    idle(spacing + SettleCycles);
    foreach (expected_products[i]) begin
      if (!expected_products[i].optional)
        fail($sformatf(
             "no product job for the measurement of stream %0d at cycle %0d",
             expected_products[i].stream,
             expected_products[i].sent_cycle
             ));
    end
    expected_products.delete();
    check_all();
  endtask

  // register reset values
  function automatic bmcr_loop_ctl_t default_loop();
    bmcr_loop_ctl_t value;
    value = '0;
    value.acq_kp_shift = 2;
    value.acq_ki_shift = 5;
    value.trk_kp_shift = 4;
    value.trk_ki_shift = 9;
    value.lock_threshold = 32'd3_276_800;
    value.unlock_threshold = 32'd32_768_000;
    value.lock_count = 8'd16;
    value.holdover_ticks = 16'd80;
    value.freq_limit = 32'd4_294_967;
    value.rate_kp_shift = 6;
    value.rate_ki_shift = 13;
    value.fill_kp_shift = 6'sd0;
    value.fill_ki_shift = -6'sd2;
    value.fill_limit = 32'd655_360_000;
    return value;
  endfunction

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    model = new();
    expected_products.delete();
    last_response_cycle = 0;
    for (int s = 0; s < NumStreams; s++) begin
      lock_pulses[s] = 0;
      last_event_cycle[s] = -1000;
      ratio_now[s] = RatioOne;
      ratio_before[s] = RatioOne;
      locked_now[s] = 0;
      locked_before[s] = 0;
    end
    idle(cycles);
    rst_n = 1'b1;
  endtask

  task automatic reset_plant(int s, real talker, real timing, real fill);
    talker_offset[s] = talker;
    lag[s] = 0.0;
    timing_offset[s] = timing;
    fill_offset[s] = fill;
  endtask

  task automatic start(int unsigned reset_cycles);
    global_ctl = '0;
    global_ctl.enable = 1'b1;
    global_ctl.ref_select = 2'd0;
    global_ctl.codec_latency_ns = 32'($urandom_range(0, 4000)) - 32'sd2000;
    loop_ctl = default_loop();
    period = NominalPeriod;
    for (int s = 0; s < NumStreams; s++) begin
      stream_ctl[s] = '0;
      stream_ctl[s].enable = 1'b1;
      stream_ctl[s].channels = 5'd2;
      stream_ctl[s].rate = Rate48k;
      stream_ctl[s].depth = 14'd1024;
      stream_ctl[s].fill_target = 14'(200 + 50 * s);
      stream_ctl[s].packet_frames = 8'd6;
      status[s] = '0;
      status[s].state = StPlaying;
      status[s].ratio = RatioOne;
      due_time[s] = {$urandom, $urandom};
      reset_plant(s, 0.0, 0.0, 0.0);
    end
    step = 1'b0;
    rate_meas_valid = 1'b0;
    rate_meas = '0;
    frames_per_meas = 6;
    status_fill_junk = 0;
    overshoot_wide = 0;
    overshoots_high = 0;
    noise_units = 0.0;
    ready_percent = 100;
    delay_low = 2;
    delay_high = 6;
    spacing = MeasCycles;
    products_done = 0;
    apply_reset(reset_cycles);
    apply_inputs();
  endtask

  function automatic void check_within(string what, real seen, real expected, real tolerance);
    $display("%s: %s %.4g, theory %.4g, tolerance %.3g", test_name, what, seen, expected,
             tolerance);
    if (seen < expected - tolerance || seen > expected + tolerance)
      fail($sformatf("%s %.4g outside %.4g +/- %.3g", what, seen, expected, tolerance));
  endfunction

  // the sampled linear loop of stream s without quantization, returns its error
  function automatic real linear_step(int s, real lag_now);
    real offset_now;
    real error;
    real fill_error;
    offset_now = timing_offset[s] + lag_now * frame_units(s);
    if (linear_first) begin
      linear_offset = offset_now;
      linear_theta  = 0.0;
      linear_trim   = 0.0;
      linear_first  = 0;
      return 0.0;
    end
    error = offset_now - linear_offset - linear_theta;
    linear_integ += 2.0 ** (-$itor(loop_ctl.rate_ki_shift)) * error;
    linear_out = linear_integ + 2.0 ** (-$itor(loop_ctl.rate_kp_shift)) * error;
    fill_error = (fill_offset[s] + lag_now) * 65536.0;
    linear_trim += fill_error * 2.0 ** (-$itor(loop_ctl.fill_ki_shift));
    linear_theta = -(linear_trim + fill_error * 2.0 ** (-$itor(loop_ctl.fill_kp_shift)));
    return error;
  endfunction

  // stream 1 against theory, the other streams alongside
  task automatic loop_response(string kind, real talker, real timing, real fill,
                               int unsigned measurements);
    int streams[$];
    real gain;
    real amplitude;
    real band;
    real quantum;
    real deviation;
    real lag_linear;
    response_t theory;
    response_t seen;
    for (int s = 1; s < NumStreams; s++) begin
      reset_plant(s, (s == 1) ? talker : $itor($urandom_range(0, 400)
                  ) * PpmUnits - 200.0 * PpmUnits, $itor($urandom_range(0, 20000)
                  ) * 65536.0 - 10000.0 * 65536.0, 0.0);
      streams.push_back(s);
    end
    timing_offset[1] = timing;
    fill_offset[1] = fill;
    linear_first = 1;
    linear_integ = 0.0;
    linear_out = 0.0;
    lag_linear = 0.0;
    record_error.delete();
    record_linear.delete();
    record_fill.delete();
    for (int k = 0; k < measurements; k++) begin
      real offset_seen;
      real error_linear;
      offset_seen = timing_offset[1] + lag[1] * frame_units(1);
      if (k > 0)
        record_error.push_back(offset_seen - real'(model.offset[1]) - trim_units(1));
      record_fill.push_back(fill_samples(1));

      // linear loop: same plant, real arithmetic
      error_linear = linear_step(1, lag_linear);
      if (k > 0) record_linear.push_back(error_linear);
      lag_linear += $itor(frames_per_meas) * (talker - linear_out) / TwoTo32;

      run_round(streams, 1'b1);
    end
    drain();

    gain = $itor(frames_per_meas) * frame_units(1) / TwoTo32;
    theory = continuous_response(
        gain,
        0.0,
        -talker,
        0.0,
        loop_ctl.rate_kp_shift,
        loop_ctl.rate_ki_shift,
        1,
        measurements,
        0.0
    );
    amplitude = theory.peak;
    band = 0.05 * amplitude;
    quantum = 2.0 ** $itor(loop_ctl.rate_ki_shift) + 2.0 ** $itor(loop_ctl.rate_kp_shift);
    theory = continuous_response(
        gain,
        0.0,
        -talker,
        0.0,
        loop_ctl.rate_kp_shift,
        loop_ctl.rate_ki_shift,
        1,
        measurements,
        band
    );
    seen = measured_response(record_error, 1, band + quantum);
    $display("%s: %s, natural frequency %.4g rad per measurement, damping %.4g", test_name, kind,
             theory.natural, theory.damping);
    deviation = 0.0;
    foreach (record_error[k]) begin
      real gap;
      gap = record_error[k] - record_linear[k];
      if (gap < 0.0) gap = -gap;
      if (gap > deviation) deviation = gap;
    end
    check_within("largest deviation from the sampled linear loop", deviation, 0.0,
                 0.005 * amplitude + 2.0 * quantum);
    check_within("peak error", seen.peak, theory.peak, 0.10 * theory.peak + quantum);
    check_within("settling time to 5 percent (measurements)", $itor(seen.settle_tick), $itor(
                 theory.settle_tick), 0.15 * $itor(theory.settle_tick) + 2.0);
    check_within("steady-state error", seen.final_mean, 0.0, quantum);
    check_within("ratio offset (ppm)", ratio_units(1) / PpmUnits, talker / PpmUnits, 0.2);
  endtask

  // Stream 1 from a fill error of fill0 samples against the continuous theory of both loops,
  // the other streams alongside. The sampled loop runs a fraction of an update behind the
  // continuous one and the rate loop's g x Kp of 0.03 shifts its timing by a few percent, so the
  // trajectory may deviate by 5 percent of the fill's move and the half-way time by 10 percent.
  // The shifts truncate by less than one unit of 2^-16 samples per update, which the 0.003 and
  // 0.002 samples cover.
  task automatic fill_response_check(string kind, real fill0, real talker,
                                     int unsigned measurements);
    int streams[$];
    real theory[$];
    real seen[$];
    real move;
    real deviation;
    real limit;
    real leftover;
    real slope_ppm;
    real time_constant;
    longint theta_before;
    int half_seen;
    int half_theory;
    for (int s = 1; s < NumStreams; s++) begin
      reset_plant(s, (s == 1) ? talker : $itor($urandom_range(0, 400)
                  ) * PpmUnits - 200.0 * PpmUnits, (s == 1) ? 0.0 : $itor($urandom_range(0, 20000)
                  ) * 65536.0 - 10000.0 * 65536.0, 0.0);
      streams.push_back(s);
    end
    fill_offset[1] = fill0;
    theta_before = 0;
    for (int k = 0; k < measurements; k++) begin
      if (k == measurements - SlopeRounds) theta_before = model.theta[1];
      seen.push_back(fill_samples(1) - $itor(stream_ctl[1].fill_target));
      run_round(streams, 1'b1);
    end
    drain();
    slope_ppm = trim_slope_ppm(1, theta_before, SlopeRounds);

    limit = $itor(limit_of(loop_ctl.fill_limit) * TrimFactor);
    fill_response(frame_units(1), $itor(frames_per_meas), talker, fill0, loop_ctl.rate_kp_shift,
                  loop_ctl.rate_ki_shift, int'(loop_ctl.fill_kp_shift), int'(
                  loop_ctl.fill_ki_shift), limit, measurements, theory);
    leftover = fill0 - ((fill0 > 0.0) ? 1.0 : -1.0) * limit / frame_units(1);
    if (leftover * fill0 < 0.0) leftover = 0.0;
    time_constant = frame_units(1) / 65536.0;
    for (int k = 0; k < int'(loop_ctl.fill_ki_shift); k++) time_constant *= 2.0;
    for (int k = 0; k > int'(loop_ctl.fill_ki_shift); k--) time_constant /= 2.0;
    $display(
        "%s: %s, fill time constant %.0f measurements, trim limit %.3f samples, %.3f samples left over",
        test_name, kind, time_constant, limit / frame_units(1), leftover);

    move = theory[$] - theory[0];
    deviation = 0.0;
    half_seen = -1;
    half_theory = -1;
    foreach (seen[k]) begin
      real gap;
      gap = seen[k] - theory[k];
      if (gap < 0.0) gap = -gap;
      if (gap > deviation) deviation = gap;
      if (half_seen < 0 && (seen[k] - seen[0]) / move >= 0.5) half_seen = k;
      if (half_theory < 0 && (theory[k] - theory[0]) / move >= 0.5) half_theory = k;
    end
    check_within("start fill error (samples)", seen[0], fill0, 0.001);
    check_within("largest deviation from the theory (samples)", deviation, 0.0,
                 0.05 * (move < 0.0 ? -move : move) + 0.003);
    check_within("half-way time (measurements)", $itor(half_seen), $itor(half_theory),
                 0.10 * $itor(half_theory) + 2.0);
    check_within("end fill error (samples)", seen[$], theory[$], 0.01 * (move < 0.0 ? -move : move
                 ) + 0.002);
    if (leftover != 0.0)
      check_within("end fill error against the trim limit (samples)", seen[$], leftover, 0.01);
    check_within("ratio offset against the talker and the trim slope (ppm)", ratio_ppm(1),
                 talker / PpmUnits + slope_ppm, 0.2);
  endtask

  // a fill error of ten samples at the reset gains, beyond a trim limit of 10 us and within the
  // reset trim limit
  task automatic test_fill_ten(real sign);
    start(5);
    loop_ctl.fill_limit = ShortTrimLimit;
    apply_inputs();
    fill_response_check("reset gains, trim limit 10 us", sign * 10.0, 20.0 * PpmUnits, 1500);
    start(5);
    fill_response_check("reset gains and trim limit", sign * 10.0, -20.0 * PpmUnits, 3000);
  endtask

  // tests
  task automatic test_loop();
    start(5);
    loop_response("talker 100 ppm fast", 100.0 * PpmUnits, 3000.0 * 65536.0, 0.0, 4000);
    start(5);
    loop_response("talker 200 ppm slow", -200.0 * PpmUnits, -500.0 * 65536.0, 0.0, 4000);
  endtask

  task automatic test_1ms();
    start(5);
    frames_per_meas = 48;
    loop_ctl.rate_kp_shift = 9;
    loop_ctl.rate_ki_shift = 16;
    apply_inputs();
    loop_response("talker 100 ppm fast, 1 ms", 100.0 * PpmUnits, 0.0, 0.0, 4000);
  endtask

  task automatic send_step();
    check_all();
    model.step();
    step = 1'b1;
    @(negedge clk);
    step = 1'b0;
    idle(SettleCycles);
  endtask

  function automatic void all_streams(ref int streams[$]);
    streams.delete();
    for (int s = 0; s < NumStreams; s++) streams.push_back(s);
  endfunction

  task automatic run_rounds(int unsigned count, bit bursts);
    int streams[$];
    all_streams(streams);
    repeat (count) run_round(streams, bursts);
  endtask

  function automatic real ratio_ppm(int s);
    return ratio_units(s) / PpmUnits;
  endfunction

  // fill offsets within and beyond the trim limit
  task automatic test_fill();
    real limit_samples;
    real timing_error;
    start(5);
    loop_ctl.fill_kp_shift = -6'sd8;
    loop_ctl.fill_ki_shift = -6'sd4;
    loop_ctl.fill_limit = ShortTrimLimit;
    apply_inputs();
    limit_samples = $itor(limit_of(loop_ctl.fill_limit) * TrimFactor) / frame_units(1);
    reset_plant(1, 50.0 * PpmUnits, 0.0, 0.3);
    reset_plant(2, -80.0 * PpmUnits, 0.0, -0.25);
    reset_plant(3, 10.0 * PpmUnits, 0.0, 1.5);
    for (int k = 0; k < 6000; k++) begin
      run_rounds(1, 1'b0);
      for (int s = 1; s < NumStreams; s++) begin
        real fill_error;
        fill_error = fill_samples(s) - $itor(stream_ctl[s].fill_target);
        if (fill_error > 2.0 || fill_error < -2.0)
          fail($sformatf("stream %0d fill %.3f samples off target", s, fill_error));
      end
    end
    drain();
    for (int s = 1; s < 3; s++)
      check_within($sformatf("stream %0d fill error (samples)", s), fill_samples(s) - $itor(
                   stream_ctl[s].fill_target), 0.0, 0.01);

    // beyond the limit: the trim stops at the limit and the fill keeps the rest
    timing_error = timing_offset[3] + lag[3] * frame_units(3) - real'(model.offset[3]);
    check_within("stream 3 timing offset at the trim limit (samples)", timing_error / frame_units(3
                 ), -limit_samples, 0.01);
    check_within("stream 3 fill error (samples)", fill_samples(3) - $itor(stream_ctl[3].fill_target
                 ), 1.5 - limit_samples, 0.01);
    if (magnitude(
            model.theta[3]
        ) > longint'(loop_ctl.fill_limit) || magnitude(
            model.trim_integ[3]
        ) > longint'(loop_ctl.fill_limit))
      fail("trim beyond its limit");

    // saturated left shifts of a large fill error
    loop_ctl.fill_kp_shift = -6'sd20;
    loop_ctl.fill_ki_shift = -6'sd31;
    apply_inputs();
    fill_offset[2] += 3000.0;
    run_rounds(20, 1'b1);
    loop_ctl.fill_kp_shift = 6'sd31;
    loop_ctl.fill_ki_shift = -6'sd32;
    apply_inputs();
    fill_offset[2] -= 6000.0;
    run_rounds(20, 1'b1);
  endtask

  // Overshoots of up to four samples, as a ratio above one gives when floor(x) steps over the
  // head's index or a head waits for the next group. The product job's operands, the ratios and the phase errors follow the model,
  // and the loops still reach the talkers' rates.
  // The fill loop settles with a time constant of frame / 2^-FILL_KI_SHIFT updates, about 1,300
  // at 192 kHz, so after 3,000 rounds its trim still moves, and the timestamp loop follows that
  // slope with a ratio offset of 2^-FILL_KI_SHIFT x 2^32 / (frames x frame) per unit of fill
  // error. At 192 kHz that is 128 ppm per sample, so a leftover fill error of 0.006 samples moves
  // the ratio by 0.8 ppm. The ratio is therefore checked against the talker plus the slope of
  // theta over the last rounds.
  task automatic test_overshoot();
    int unsigned width;
    longint theta_before[NumStreams];
    real slope_ppm;
    width = $bits(rate_meas.overshoot);
    start(5);
    if (width < 34)
      fail($sformatf(
           "bmcr_meas_t.overshoot has %0d bits, the specification gives 34 with 32 fraction bits",
           width));
    overshoot_wide = 1;
    for (int s = 0; s < NumStreams; s++)
      reset_plant(s, $itor($urandom_range(0, 1600)) * PpmUnits - 800.0 * PpmUnits, $itor(
                  $urandom_range(0, 20000)) * 65536.0 - 10000.0 * 65536.0, 0.0);
    global_ctl.ref_select = 2'd0;
    apply_inputs();
    run_rounds(3000, 1'b1);

    // every rate, so every frame period operand
    for (int r = 0; r < 3; r++) begin
      for (int s = 1; s < NumStreams; s++) status[s].state = StWaiting;
      apply_inputs();
      for (int s = 1; s < NumStreams; s++) begin
        stream_ctl[s].rate = bmcr_rate_e'(r);
        status[s].state = StPlaying;
        reset_plant(s, talker_offset[s], timing_offset[s], 0.0);
      end
      period = NominalPeriod + 32'($urandom_range(0, 400_000)) - 32'd200_000;
      apply_inputs();
      run_rounds(3000 - SlopeRounds, 1'b1);
      for (int s = 1; s < NumStreams; s++) theta_before[s] = model.theta[s];
      run_rounds(SlopeRounds, 1'b1);
      for (int s = 1; s < NumStreams; s++) begin
        slope_ppm = trim_slope_ppm(s, theta_before[s], SlopeRounds);
        $display("%s: stream %0d fill trim slope %.3f ppm at rate %0d", test_name, s, slope_ppm, r);
        check_within($sformatf("stream %0d ratio offset at rate %0d (ppm)", s, r), ratio_ppm(s),
                     talker_offset[s] / PpmUnits + slope_ppm, 0.5);
      end
    end
    $display("%s: %0d overshoots of one sample or more", test_name, overshoots_high);
    if (overshoots_high < 1000) fail($sformatf("only %0d overshoots of one sample or more",
                                               overshoots_high));
  endtask

  // the fill loop takes the record's fill, whatever the status fill shows
  task automatic test_fill_record();
    start(5);
    status_fill_junk = 1;
    loop_ctl.fill_kp_shift = -6'sd8;
    loop_ctl.fill_ki_shift = -6'sd4;
    apply_inputs();
    reset_plant(1, 50.0 * PpmUnits, 0.0, 0.3);
    reset_plant(2, -80.0 * PpmUnits, 0.0, -0.25);
    reset_plant(3, 10.0 * PpmUnits, 0.0, 1.5);
    run_rounds(6000, 1'b1);
    drain();
    for (int s = 1; s < 3; s++)
      check_within($sformatf("stream %0d fill error (samples)", s), fill_samples(s) - $itor(
                   stream_ctl[s].fill_target), 0.0, 0.01);
  endtask

  task automatic test_clamp();
    start(5);
    reset_plant(1, 2000.0 * PpmUnits, 0.0, 0.0);
    reset_plant(2, -2000.0 * PpmUnits, 0.0, 0.0);
    reset_plant(3, 900.0 * PpmUnits, 0.0, 0.0);
    run_rounds(3000, 1'b1);
    if (ratio[1] !== RatioOne + RatioW'(RateLimit))
      fail($sformatf("stream 1 ratio %h not at the upper limit", ratio[1]));
    if (ratio[2] !== RatioOne - RatioW'(RateLimit))
      fail($sformatf("stream 2 ratio %h not at the lower limit", ratio[2]));

    // back in range: anti-windup lets the loop recover
    reset_plant(1, 100.0 * PpmUnits, 0.0, 0.0);
    reset_plant(2, -100.0 * PpmUnits, 0.0, 0.0);
    send_step();
    run_rounds(4000, 1'b1);
    check_within("stream 1 ratio offset (ppm)", ratio_ppm(1), 100.0, 0.2);
    check_within("stream 2 ratio offset (ppm)", ratio_ppm(2), -100.0, 0.2);
    check_within("stream 3 ratio offset (ppm)", ratio_ppm(3), 900.0, 0.2);
  endtask

  task automatic test_lock();
    start(5);
    for (int s = 1; s < NumStreams; s++) reset_plant(s, 20.0 * PpmUnits * s, 0.0, 0.0);
    run_rounds(3000, 1'b1);
    for (int s = 1; s < NumStreams; s++)
      if (!model.locked(s)) fail($sformatf("stream %0d not locked", s));

    // a timing jump of 2 us unlocks, then the loop locks again
    timing_offset[2] += 2000.0 * 65536.0;
    for (int k = 0; k < 100 && model.locked(2); k++) run_rounds(1, 1'b1);
    if (model.locked(2)) fail("stream 2 locked through a 2 us jump");
    run_rounds(3000, 1'b1);
    if (!model.locked(2)) fail("stream 2 did not lock again");
    for (int s = 1; s < NumStreams; s++)
      if (model.loop[s].lock_changes < 1) fail($sformatf("stream %0d never changed lock", s));
  endtask

  // a timing jump leaves stream s with a phase error that the model knows to be large
  task automatic disturb(int s);
    timing_offset[s] += 2000.0 * 65536.0;
    run_rounds(3, 1'b1);
    if (!model.phase_error_known[s] || model.phase_error[s] < 64'sd65_536_000)
      fail($sformatf("stream %0d has no phase error to clear, model %0d", s, model.phase_error[s]));
  endtask

  // reference, not playing, step and restart
  task automatic test_status();
    real ratio_settled[NumStreams];
    bmcr_stream_state_e stops[4];
    stops = '{StMuted, StWaiting, StAligning, StDisabled};
    start(5);
    for (int s = 1; s < NumStreams; s++) reset_plant(s, 50.0 * PpmUnits, 0.0, 0.0);
    run_rounds(2000, 1'b1);

    // stream 2 stops playing in each way and starts again at equilibrium
    foreach (stops[i]) begin
      disturb(2);
      status[2].state = stops[i];
      apply_inputs();
      if (ratio[2] !== RatioOne)
        fail($sformatf("stream 2 ratio not one in state %s", stops[i].name()));
      run_rounds(5, 1'b1);
      status[2].state = StPlaying;
      reset_plant(2, 50.0 * PpmUnits, 7000.0 * 65536.0, 0.0);
      apply_inputs();
      run_rounds(i == 3 ? 3000 : 800, 1'b1);
    end

    // stream 3 becomes the reference and stream 0 is resampled
    disturb(3);
    global_ctl.ref_select = 2'd3;
    reset_plant(0, -30.0 * PpmUnits, 100.0 * 65536.0, 0.0);
    apply_inputs();
    if (ratio[3] !== RatioOne) fail("the reference ratio is not one");
    run_rounds(3000, 1'b1);

    // a step of time reloads O at the next measurement and keeps the ratio
    for (int s = 0; s < NumStreams; s++) begin
      ratio_settled[s] = ratio_ppm(s);
      timing_offset[s] += (3_000_000.0 + $itor($urandom_range(0, 1_000_000))) * 65536.0;
    end
    send_step();
    for (int k = 0; k < 500; k++) begin
      run_rounds(1, 1'b1);
      for (int s = 0; s < 3; s++) begin
        if (ratio_ppm(s) > ratio_settled[s] + 1.0 || ratio_ppm(s) < ratio_settled[s] - 1.0)
          fail($sformatf("stream %0d ratio %.3f ppm after a step", s, ratio_ppm(s)));
      end
    end

    // a step back in time
    for (int s = 0; s < NumStreams; s++) timing_offset[s] -= 40_000_000.0 * 65536.0;
    send_step();
    for (int k = 0; k < 20; k++) begin
      run_rounds(1, 1'b1);
      for (int s = 0; s < 3; s++) begin
        if (ratio_ppm(s) > ratio_settled[s] + 1.0 || ratio_ppm(s) < ratio_settled[s] - 1.0)
          fail($sformatf("stream %0d ratio %.3f ppm after a step back", s, ratio_ppm(s)));
      end
    end
  endtask

  // natural fill far from the target: O takes it and the ratio stays at one
  task automatic test_offset();
    real offsets[2][NumStreams];
    int trim_stream[2];
    bit reported[NumStreams];
    real fill_error;
    int streams[$];
    offsets[0] = '{0.0, 640_000.0, -640_000.0, 7_000_000.0};
    offsets[1] = '{-7_000_000.0, 640_000.0, 40.0, 0.0};
    trim_stream[0] = 3;
    trim_stream[1] = 0;
    start(5);
    for (int pass = 0; pass < 2; pass++) begin
      loop_ctl = default_loop();
      global_ctl.ref_select = StreamW'(pass == 0 ? 0 : 3);
      for (int s = 0; s < NumStreams; s++) status[s].state = StWaiting;
      apply_inputs();
      for (int s = 0; s < NumStreams; s++) begin
        reset_plant(s, 0.0, offsets[pass][s] * 65536.0, 0.0);
        status[s].state = StPlaying;
        reported[s] = 0;
      end
      apply_inputs();
      all_streams(streams);

      // a talker without drift: one exactly, at every measurement
      for (int k = 0; k < 400; k++) begin
        run_round(streams, 1'b1);
        for (int s = 0; s < NumStreams; s++) begin
          if (ratio[s] !== RatioOne && !reported[s]) begin
            reported[s] = 1;
            fail($sformatf(
                 "stream %0d ratio %.3f ppm at %.0f ns of natural offset, expected one",
                 s,
                 ratio_ppm(
                     s
                 ),
                 timing_offset[s] / 65536.0
                 ));
          end
        end
      end
      for (int s = 0; s < NumStreams; s++) begin
        if (model.resampled(s) && phase_error[s] !== '0)
          fail($sformatf("stream %0d phase error %0d without drift", s, phase_error[s]));
      end

      // drift on top of the natural offset: the ratio follows and the fill stays
      talker_offset[1] = 100.0 * PpmUnits;
      talker_offset[2] = -100.0 * PpmUnits;
      for (int k = 0; k < 2000; k++) begin
        run_round(streams, 1'b1);
        for (int s = 1; s < 3; s++) begin
          fill_error = fill_samples(s) - $itor(stream_ctl[s].fill_target);
          if ((fill_error > 0.05 || fill_error < -0.05) && !reported[s]) begin
            reported[s] = 1;
            fail($sformatf("stream %0d fill %.4f samples off target with drift", s, fill_error));
          end
        end
      end
      check_within("stream 1 ratio offset (ppm)", ratio_ppm(1), 100.0, 0.2);
      check_within("stream 2 ratio offset (ppm)", ratio_ppm(2), -100.0, 0.2);

      // a fill offset within the trim range is taken up by theta
      loop_ctl.fill_kp_shift = -6'sd8;
      loop_ctl.fill_ki_shift = -6'sd4;
      apply_inputs();
      fill_offset[trim_stream[pass]] = 0.3;
      run_rounds(6000, 1'b0);
      check_within($sformatf("stream %0d fill error (samples)", trim_stream[pass]), fill_samples(
                   trim_stream[pass]) - $itor(stream_ctl[trim_stream[pass]].fill_target), 0.0,
                   0.01);
    end
  endtask

  // every measurement is written within 300 cycles while the other streams wait
  task automatic test_latency();
    int streams[$];
    start(5);
    for (int s = 1; s < NumStreams; s++)
      reset_plant(s, 30.0 * PpmUnits * s, 500.0 * 65536.0 * s, 0.1 * s);
    all_streams(streams);
    for (int round = 0; round < 600; round++) begin
      // the longest shift sequences
      if (round == 200) begin
        loop_ctl.rate_kp_shift = 5'd31;
        loop_ctl.rate_ki_shift = 5'd31;
        loop_ctl.fill_kp_shift = -6'sd31;
        loop_ctl.fill_ki_shift = 6'sd31;
        apply_inputs();
      end
      if (round == 400) begin
        loop_ctl.rate_kp_shift = 5'd23;
        loop_ctl.rate_ki_shift = 5'd31;
        loop_ctl.fill_kp_shift = 6'sd31;
        loop_ctl.fill_ki_shift = -6'sd31;
        apply_inputs();
      end

      // back to back, then every stream settled
      streams.shuffle();
      foreach (streams[i]) send_meas(streams[i], 1'b0);
      idle(MeasLimit);
      check_all();
      idle(spacing);
      foreach (streams[i]) advance_plant(streams[i]);
    end
  endtask

  task automatic test_reset();
    int streams[$];
    start(5);
    for (int s = 1; s < NumStreams; s++) reset_plant(s, 40.0 * PpmUnits, 0.0, 0.0);
    run_rounds(1000, 1'b1);

    // reset with a product job in flight
    all_streams(streams);
    send_meas(1, 1'b0);
    idle($urandom_range(1, 4));
    apply_reset(3);
    apply_inputs();
    for (int s = 1; s < NumStreams; s++) reset_plant(s, 40.0 * PpmUnits, 0.0, 0.0);

    // a measurement in the first cycle after the reset
    send_meas(2, 1'b1);
    idle(SettleCycles);
    if (expected_products.size() != 0) fail("no product job for the first measurement after reset");
    run_rounds(3000, 1'b1);
    for (int s = 1; s < NumStreams; s++)
      if (!model.locked(s)) fail($sformatf("stream %0d not locked after the reset", s));
  endtask

  task automatic test_random();
    start(5);
    ready_percent = $urandom_range(30, 100);
    delay_low = 1;
    delay_high = $urandom_range(2, 14);

    // slow product jobs lengthen every sequence
    spacing = MeasCycles + 4 * (delay_high + 100 / ready_percent * 4);
    noise_units = 1000.0 * $itor($urandom_range(0, 100));
    for (int s = 0; s < NumStreams; s++)
      reset_plant(s, $itor($urandom_range(0, 1600)) * PpmUnits - 800.0 * PpmUnits, $itor(
                  $urandom_range(0, 20000)) * 65536.0 - 10000.0 * 65536.0, $itor(
                  $urandom_range(0, 100)) / 100.0 - 0.5);
    for (int round = 0; round < 3000; round++) begin
      int unsigned dice;
      int s;
      dice = $urandom_range(0, 999);
      s = $urandom_range(0, NumStreams - 1);
      if (dice < 3) begin
        for (int t = 0; t < NumStreams; t++) timing_offset[t] += $itor($urandom) * 16.0;
        send_step();
      end else if (dice < 6) begin
        status[s].state = bmcr_stream_state_e'($urandom_range(0, 4));
        apply_inputs();
        reset_plant(s, talker_offset[s], timing_offset[s], fill_offset[s]);
      end else if (dice < 8) begin
        global_ctl.ref_select = StreamW'(s);
        apply_inputs();
      end else if (dice < 10) begin
        loop_ctl.rate_kp_shift = ShiftW'($urandom_range(5, 12));
        loop_ctl.rate_ki_shift = ShiftW'(loop_ctl.rate_kp_shift + $urandom_range(6, 10));
        loop_ctl.fill_kp_shift = 6'($urandom_range(0, 63));
        loop_ctl.fill_ki_shift = 6'($urandom_range(0, 63));
        loop_ctl.fill_limit = $urandom_range(1000, 32'h7fff_ffff);
        loop_ctl.lock_threshold = $urandom_range(100_000, 10_000_000);
        loop_ctl.unlock_threshold = loop_ctl.lock_threshold + $urandom_range(0, 50_000_000);
        loop_ctl.lock_count = 8'($urandom_range(1, 30));
        apply_inputs();
      end else if (dice < 12) begin
        // rate and period change while the stream is not playing
        status[s].state = StWaiting;
        apply_inputs();
        stream_ctl[s].rate = bmcr_rate_e'($urandom_range(0, 2));
        stream_ctl[s].fill_target = 14'($urandom_range(64, 4000));
        period = NominalPeriod + 32'($urandom_range(0, 400_000)) - 32'd200_000;
        apply_inputs();
        status[s].state = StPlaying;
        apply_inputs();
        reset_plant(s, talker_offset[s], timing_offset[s], fill_offset[s]);
      end else if (dice < 14) begin
        // a measurement of a stream that is not resampled is ignored
        send_meas(int'(global_ctl.ref_select), 1'b1);
      end
      run_rounds(1, 1'b1);
    end
  endtask

  // The frame period of the product job is the one that the measurement carries. Product jobs
  // are held off so that three measurements with different periods wait in their slots, so a
  // period taken from anywhere else gives a product job that matches no measurement.
  task automatic test_period_held();
    int streams[$];
    start(5);
    for (int s = 1; s < NumStreams; s++) begin
      reset_plant(s, $itor($urandom_range(0, 400)) * PpmUnits - 200.0 * PpmUnits, $itor(
                  $urandom_range(0, 20000)) * 65536.0 - 10000.0 * 65536.0, 0.0);
      stream_ctl[s].rate = bmcr_rate_e'($urandom_range(0, 2));
      streams.push_back(s);
    end
    apply_inputs();
    run_rounds(20, 1'b1);
    for (int round = 0; round < 300; round++) begin
      streams.shuffle();
      ready_percent = 0;
      foreach (streams[i]) begin
        period = NominalPeriod + 32'($urandom_range(0, 400_000)) - 32'd200_000;
        send_meas(streams[i], 1'b0);
        idle($urandom_range(0, 3));
      end
      idle($urandom_range(0, 40));
      ready_percent = 100;
      idle(spacing);
      foreach (streams[i]) advance_plant(streams[i]);
    end
    period = NominalPeriod;
    drain();
  endtask

  // A fill error of ten samples within the reset trim limit and fill gains that drive the ratio
  // into its clamp. The fill integrator holds while the ratio is clamped in its direction, so the
  // fill comes back to its target without swinging past it by more than a few samples.
  task automatic test_fill_authority();
    int streams[$];
    real fill_error;
    real peak_past[NumStreams];
    real sign[NumStreams];
    int unsigned clamped[NumStreams];
    start(5);
    loop_ctl.fill_kp_shift = -6'sd4;
    loop_ctl.fill_ki_shift = -6'sd7;
    apply_inputs();
    reset_plant(1, 40.0 * PpmUnits, 0.0, 10.0);
    reset_plant(2, -40.0 * PpmUnits, 0.0, -10.0);
    reset_plant(3, $itor($urandom_range(0, 400)) * PpmUnits - 200.0 * PpmUnits, 0.0, 0.0);
    all_streams(streams);
    for (int s = 0; s < NumStreams; s++) begin
      peak_past[s] = 0.0;
      sign[s] = fill_offset[s] >= 0.0 ? 1.0 : -1.0;
      clamped[s] = 0;
    end
    for (int k = 0; k < 4000; k++) begin
      run_round(streams, 1'b1);
      for (int s = 1; s < 3; s++) begin
        fill_error = fill_samples(s) - $itor(stream_ctl[s].fill_target);
        if (-sign[s] * fill_error > peak_past[s]) peak_past[s] = -sign[s] * fill_error;
        if (model.loop[s].sat_high || model.loop[s].sat_low) clamped[s]++;
      end
    end
    drain();
    for (int s = 1; s < 3; s++) begin
      fill_error = fill_samples(s) - $itor(stream_ctl[s].fill_target);
      $display("%s: stream %0d ratio clamped at %0d measurements, %0d fill integrator holds",
               test_name, s, clamped[s], model.trim_holds[s]);
      if (clamped[s] < 100 || model.trim_holds[s] < 100)
        fail($sformatf("stream %0d: the ratio clamp and the hold of T were not exercised", s));
      check_within($sformatf("stream %0d fill swing past the target (samples)", s), peak_past[s],
                   0.0, 2.0);
      check_within($sformatf("stream %0d end fill error (samples)", s), fill_error, 0.0, 0.5);
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    max_cycles = 16_000_000;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_rate_loop";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    // each test is a process of its own, so that Verilator compiles it as a function of its own
    case (test_name)
      "unit_rate_loop": fork test_loop(); join
      "unit_rate_1ms": fork test_1ms(); join
      "unit_rate_fill": fork test_fill(); join
      "unit_rate_fill_plus10": fork test_fill_ten(1.0); join
      "unit_rate_fill_record": fork test_fill_record(); join
      "unit_rate_overshoot": fork test_overshoot(); join
      "unit_rate_fill_minus10": fork test_fill_ten(-1.0); join
      "unit_rate_clamp": fork test_clamp(); join
      "unit_rate_lock": fork test_lock(); join
      "unit_rate_status": fork test_status(); join
      "unit_rate_offset": fork test_offset(); join
      "unit_rate_latency": fork test_latency(); join
      "unit_rate_reset": fork test_reset(); join
      "unit_rate_random": fork test_random(); join
      "unit_rate_period_held": fork test_period_held(); join
      "unit_rate_fill_authority": fork test_fill_authority(); join
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drain();
    $display("%s: %0d product jobs", test_name, products_done);
    if (errors > 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
