`timescale 1ns / 1ps

module bmcr_resampler_tb;

  import bmcr_pkg::*;
  import bmcr_resampler_model_pkg::*;

  localparam real ClockPeriod = 2.604;
  localparam int unsigned BufWords = BmcrDefaultCfg.buf_words;
  localparam int unsigned Taps = BmcrDefaultCfg.taps;
  localparam int unsigned MaxErrors = 40;
  localparam int unsigned CoefWaitLimit = 70;
  localparam int unsigned CoefWaitFullLoad = 256;
  localparam int unsigned ResultTimeout = 2000;
  localparam string RealTablePath = "dv/tests/cases/coef_table.hex";

  // precision runs: ring placement, start position and tone level
  localparam int unsigned PrecisionBase = 1536;
  localparam int unsigned PrecisionDepth = 4093;
  localparam int unsigned PrecisionSlot0 = 1000;
  localparam int unsigned PrecisionStart = 64;
  localparam int unsigned PrecisionOutputs = 33_024;
  localparam int unsigned PrecisionQueue = 2;
  localparam real PrecisionLevelDb = -1.0;
  localparam real Pi = 3.141592653589793;
  localparam logic signed [SampleW-1:0] SampleMax = {1'b0, {(SampleW - 1) {1'b1}}};
  localparam logic signed [SampleW-1:0] SampleMin = {1'b1, {(SampleW - 1) {1'b0}}};

  // coefficient ranges of the random tables, the moderate one never wraps the accumulator
  localparam longint ModerateCoef = 2 ** 17 - 1;
  localparam longint FullCoef = 2 ** (CoefW - 1) - 1;

  typedef logic signed [SampleW-1:0] sample_t;

  typedef struct {
    bmcr_job_t job;
    int accept_cycle;
    int first_req_cycle;
    int last_grant_cycle;
    int reads_left;
    int next_tap;
    bit expected_known;
    sample_t expected;
  } job_record_t;

  // clock, reset and dut ports
  logic clk;
  logic rst_n;

  logic job_valid;
  bmcr_job_t job;
  logic job_ready;
  logic result_valid;
  bmcr_job_result_t result;
  logic tap_rd_valid;
  logic [BufAddrW-1:0] tap_rd_addr;
  logic tap_rd_ready;
  logic [SampleW-1:0] jb_rdata;
  logic prod_valid;
  bmcr_prod_req_t prod;
  logic prod_ready;
  logic prod_rsp_valid;
  logic signed [ProdW-1:0] prod_rsp;
  logic coef_req_valid;
  bmcr_coef_req_t coef_req;
  logic coef_req_ready;
  logic coef_rsp_valid;
  logic [CoefWordW-1:0] coef_rsp_rdata;

  bmcr_resampler #(
      .Cfg(BmcrDefaultCfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_valid_i(job_valid),
      .job_i(job),
      .job_ready_o(job_ready),
      .result_valid_o(result_valid),
      .result_o(result),
      .tap_rd_valid_o(tap_rd_valid),
      .tap_rd_addr_o(tap_rd_addr),
      .tap_rd_ready_i(tap_rd_ready),
      .jb_rdata_i(jb_rdata),
      .prod_valid_i(prod_valid),
      .prod_i(prod),
      .prod_ready_o(prod_ready),
      .prod_rsp_valid_o(prod_rsp_valid),
      .prod_rsp_o(prod_rsp),
      .coef_req_valid_i(coef_req_valid),
      .coef_req_i(coef_req),
      .coef_req_ready_o(coef_req_ready),
      .coef_rsp_valid_o(coef_rsp_valid),
      .coef_rsp_rdata_o(coef_rsp_rdata)
  );

  // test state
  string test_name;
  string phase_name;
  int unsigned seed;
  longint unsigned rng_state;
  int cycle;
  int max_cycles;
  int errors;
  bit release_request;
  bit hold_requests;
  logic [6:0] reset_reported;

  int grant_percent;
  int job_gap_percent;
  int prod_gap_percent;
  int coef_gap_percent;
  bit check_coef_wait;
  int coef_wait_limit;
  bit alternate_grants;
  bit port_free;
  int deny_left;
  logic [BufAddrW-1:0] deny_addr;

  sample_t jb_mem[BufWords];

  bmcr_job_t pending_jobs[$];
  bmcr_prod_req_t pending_prods[$];
  bmcr_coef_req_t pending_coef[$];
  job_record_t inflight[$];
  bmcr_prod_req_t prods_inflight[$];
  int prod_accept_cycles[$];
  logic [CoefWordW-1:0] coef_reads_expected[$];

  int jobs_done;
  int prods_done;
  int coef_reads_done;
  int coef_writes_done;
  int stall_cycles;
  int coef_wait_max;
  int coef_pending_since;
  int prod_latency_min;
  int prod_latency_max;
  int result_cycles[$];
  int first_req_cycles[$];
  int saturated_high;
  int saturated_low;

  string out_dir;
  bit precision_run;
  int output_fd;
  longint precision_index[$];
  bit prev_tap_waiting;
  logic [BufAddrW-1:0] prev_tap_addr;

  // random numbers, the same in every simulator
  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("[%s] cycle %0d: %s", phase_name, cycle, message);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  // clock
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2.0) clk = ~clk;
  end

  // arbiter stand-in, grant from the request of the same cycle
  assign tap_rd_ready = tap_rd_valid && port_free && !(deny_left > 0 && tap_rd_addr == deny_addr);

  // job helpers
  function automatic int unsigned tap_addr(bmcr_job_t j, int k);
    return int'(j.ring_base) + (int'(j.start_slot) + k) % int'(j.depth);
  endfunction

  function automatic bit tap_in_window(bmcr_job_t j, int k);
    return k >= int'(j.first_tap) && k < int'(j.end_tap);
  endfunction

  function automatic int first_read_tap(bmcr_job_t j, int from);
    for (int k = from; k < Taps; k++) if (tap_in_window(j, k)) return k;
    return Taps;
  endfunction

  function automatic int window_reads(bmcr_job_t j);
    int count = 0;
    for (int k = 0; k < Taps; k++) if (tap_in_window(j, k)) count++;
    return count;
  endfunction

  function automatic sample_t expected_output(bmcr_job_t j);
    sample_t window[64];
    for (int k = 0; k < Taps; k++) window[k] = jb_mem[tap_addr(j, k)];
    return resample(window, int'(j.first_tap), int'(j.end_tap), j.frac);
  endfunction

  // reset outputs, each reported once per reset
  function automatic void check_reset_outputs();
    logic [6:0] seen;
    string names[7] = '{
        "job_ready_o",
        "prod_ready_o",
        "coef_req_ready_o",
        "result_valid_o",
        "prod_rsp_valid_o",
        "coef_rsp_valid_o",
        "tap_rd_valid_o"
    };
    seen = {
      tap_rd_valid,
      coef_rsp_valid,
      prod_rsp_valid,
      result_valid,
      coef_req_ready,
      prod_ready,
      job_ready
    };
    for (int i = 0; i < 7; i++) begin
      if (seen[i] !== 1'b0 && !reset_reported[i]) begin
        reset_reported[i] = 1'b1;
        fail($sformatf("%s not low in reset", names[i]));
      end
    end
  endfunction

  // monitors
  function automatic int reading_job();
    foreach (inflight[i]) if (inflight[i].reads_left > 0) return i;
    return -1;
  endfunction

  // the access waits for the current job and one already handed over
  function automatic void monitor_coef();
    bit granted_last;
    int reader;
    if (coef_req_valid && job_valid && job_ready && coef_pending_since < cycle)
      fail($sformatf(
           "job accepted while a coefficient access waited (since %0d)", coef_pending_since));
    if (!(coef_req_valid && coef_req_ready)) return;
    reader = reading_job();
    foreach (inflight[i]) begin
      if (inflight[i].reads_left == 0) continue;
      granted_last = i == reader && inflight[i].reads_left == 1 && tap_rd_valid && tap_rd_ready;
      if (!granted_last)
        fail($sformatf(
             "coefficient access accepted before the job accepted at %0d issued its taps (%0d reads left)",
             inflight[i].accept_cycle,
             inflight[i].reads_left
             ));
    end
    if (check_coef_wait && cycle - coef_pending_since > coef_wait_limit)
      fail($sformatf("coefficient access waited %0d cycles", cycle - coef_pending_since));
    if (cycle - coef_pending_since > coef_wait_max) coef_wait_max = cycle - coef_pending_since;
    if (coef_req.write) begin
      set_word(32'(coef_req.addr), coef_req.wdata);
      coef_writes_done++;
    end else begin
      coef_reads_expected.push_back(get_word(32'(coef_req.addr)));
    end
  endfunction

  function automatic void monitor_taps();
    int reader;
    int expected_addr;
    bit granted;
    granted = tap_rd_valid && tap_rd_ready;
    if ($isunknown(tap_rd_valid)) fail("tap_rd_valid_o unknown");
    if (prev_tap_waiting && !(tap_rd_valid && tap_rd_addr == prev_tap_addr))
      fail("tap read withdrawn or changed before its grant");
    prev_tap_waiting = tap_rd_valid && !tap_rd_ready;
    prev_tap_addr = tap_rd_addr;
    if (tap_rd_valid && !tap_rd_ready) stall_cycles++;
    if (tap_rd_valid && tap_rd_addr == deny_addr && deny_left > 0) deny_left--;
    if (!tap_rd_valid) return;
    reader = reading_job();
    if (reader < 0) begin
      fail($sformatf("tap read of %0d without a job that reads", tap_rd_addr));
      return;
    end
    expected_addr = tap_addr(inflight[reader].job, inflight[reader].next_tap);
    if (int'(tap_rd_addr) != expected_addr) begin
      fail(
          $sformatf(
          "tap %0d read at %0d, expected %0d", inflight[reader].next_tap, tap_rd_addr, expected_addr
          ));
      return;
    end
    if (inflight[reader].first_req_cycle < 0) begin
      inflight[reader].first_req_cycle = cycle;
      inflight[reader].expected = expected_output(inflight[reader].job);
      inflight[reader].expected_known = 1'b1;
      if (inflight[reader].job.first_tap == 0) first_req_cycles.push_back(cycle);
    end
    if (granted) begin
      inflight[reader].reads_left--;
      inflight[reader].next_tap =
          first_read_tap(inflight[reader].job, inflight[reader].next_tap + 1);
      if (inflight[reader].reads_left == 0) inflight[reader].last_grant_cycle = cycle;
    end
  endfunction

  function automatic void monitor_results();
    job_record_t record;
    if ($isunknown(result_valid)) fail("result_valid_o unknown");
    if (inflight.size() > 0 && cycle - inflight[0].accept_cycle > ResultTimeout)
      fail($sformatf("no result for the job accepted at %0d", inflight[0].accept_cycle));
    if (!result_valid) return;
    if (inflight.size() == 0) begin
      fail("result without a job");
      return;
    end
    record = inflight.pop_front();
    result_cycles.push_back(cycle);
    if (record.reads_left > 0) fail($sformatf("result before %0d tap reads", record.reads_left));
    if (!record.expected_known) record.expected = expected_output(record.job);
    if (result.tag !== record.job.tag)
      fail($sformatf("result tag %h, expected %h", result.tag, record.job.tag));
    if (result.sample !== record.expected)
      fail($sformatf(
           "sample %h, expected %h (frac %h taps %0d..%0d base %0d depth %0d start %0d)",
           result.sample,
           record.expected,
           record.job.frac,
           record.job.first_tap,
           record.job.end_tap,
           record.job.ring_base,
           record.job.depth,
           record.job.start_slot
           ));
    if (record.expected == SampleMax) saturated_high++;
    if (record.expected == SampleMin) saturated_low++;
    if (precision_run)
      $fdisplay(
          output_fd, "%0d %0d %0d", precision_index.pop_front(), record.job.frac, result.sample
      );
    jobs_done++;
  endfunction

  function automatic void monitor_prods();
    bmcr_prod_req_t request;
    int latency;
    if ($isunknown(prod_rsp_valid)) fail("prod_rsp_valid_o unknown");
    if (!prod_rsp_valid) return;
    if (prods_inflight.size() == 0) begin
      fail("product result without a product job");
      return;
    end
    request = prods_inflight.pop_front();
    latency = cycle - prod_accept_cycles.pop_front();
    if (latency < prod_latency_min) prod_latency_min = latency;
    if (latency > prod_latency_max) prod_latency_max = latency;
    if (prod_rsp !== product(request.a, request.b))
      fail($sformatf(
           "product %h * %h gave %h, expected %h",
           request.a,
           request.b,
           prod_rsp,
           product(
               request.a, request.b
           )
           ));
    prods_done++;
  endfunction

  function automatic void monitor_coef_rsp();
    logic [CoefWordW-1:0] expected;
    if ($isunknown(coef_rsp_valid)) fail("coef_rsp_valid_o unknown");
    if (!coef_rsp_valid) return;
    if (coef_reads_expected.size() == 0) begin
      fail("coefficient read data without a read");
      return;
    end
    expected = coef_reads_expected.pop_front();
    if (coef_rsp_rdata !== expected)
      fail($sformatf("coefficient read %h, expected %h", coef_rsp_rdata, expected));
    coef_reads_done++;
  endfunction

  // handshakes of this cycle, then the next inputs
  function automatic void take_handshakes();
    job_record_t record;
    if (job_valid && job_ready) begin
      record.job = job;
      record.accept_cycle = cycle;
      record.first_req_cycle = -1;
      record.last_grant_cycle = -1;
      record.reads_left = window_reads(job);
      record.next_tap = first_read_tap(job, 0);
      record.expected_known = 1'b0;
      if (record.reads_left == 0) begin
        record.expected = expected_output(job);
        record.expected_known = 1'b1;
      end
      inflight.push_back(record);
    end
    if (prod_valid && prod_ready) begin
      prods_inflight.push_back(prod);
      prod_accept_cycles.push_back(cycle);
    end
  endfunction

  // restart treats every valid as dropped by the reset
  task automatic drive_inputs(bit restart);
    if (restart || !job_valid || job_ready) begin
      if (pending_jobs.size() > 0 && !chance(job_gap_percent)) begin
        job_valid <= 1'b1;
        job <= pending_jobs.pop_front();
      end else begin
        job_valid <= 1'b0;
      end
    end
    if (restart || !prod_valid || prod_ready) begin
      if (pending_prods.size() > 0 && !chance(prod_gap_percent)) begin
        prod_valid <= 1'b1;
        prod <= pending_prods.pop_front();
      end else begin
        prod_valid <= 1'b0;
      end
    end
    if (restart || !coef_req_valid || coef_req_ready) begin
      if (pending_coef.size() > 0 && !chance(coef_gap_percent)) begin
        coef_req_valid <= 1'b1;
        coef_req <= pending_coef.pop_front();
        coef_pending_since = cycle + 1;
      end else begin
        coef_req_valid <= 1'b0;
      end
    end
    // full ingress load takes every other cycle of the port
    if (alternate_grants) port_free <= !(tap_rd_valid && tap_rd_ready);
    else port_free <= chance(grant_percent);
    if (tap_rd_valid && tap_rd_ready) jb_rdata <= jb_mem[tap_rd_addr];
    else jb_rdata <= SampleW'(rand32());
  endtask

  // a requester outside the reset keeps its request until it is accepted
  task automatic clear_traffic();
    if (!hold_requests) begin
      job_valid <= 1'b0;
      prod_valid <= 1'b0;
      coef_req_valid <= 1'b0;
    end
    inflight.delete();
    prods_inflight.delete();
    prod_accept_cycles.delete();
    coef_reads_expected.delete();
    prev_tap_waiting = 1'b0;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (!rst_n) begin
      if (cycle > 1) check_reset_outputs();
      clear_traffic();
      port_free <= chance(grant_percent);
      jb_rdata  <= SampleW'(rand32());
      if (release_request) begin
        release_request = 1'b0;
        rst_n <= 1'b1;
        if (coef_req_valid) coef_pending_since = cycle + 1;
        drive_inputs(!hold_requests);
      end
    end else begin
      reset_reported = '0;
      monitor_coef();
      monitor_taps();
      monitor_results();
      monitor_prods();
      monitor_coef_rsp();
      take_handshakes();
      drive_inputs(1'b0);
    end
  end

  // scenario helpers
  function automatic bit traffic_idle();
    return pending_jobs.size() == 0 && pending_prods.size() == 0 && pending_coef.size() == 0 &&
        inflight.size() == 0 && prods_inflight.size() == 0 && coef_reads_expected.size() == 0 &&
        !job_valid && !prod_valid && !coef_req_valid;
  endfunction

  task automatic wait_idle();
    do @(posedge clk); while (!traffic_idle());
    repeat (4) @(posedge clk);
    if (!traffic_idle()) fail("late output after the traffic ended");
  endtask

  task automatic set_phase(string name, int grant, int job_gap, int prod_gap, int coef_gap);
    phase_name = name;
    grant_percent = grant;
    job_gap_percent = job_gap;
    prod_gap_percent = prod_gap;
    coef_gap_percent = coef_gap;
    $display("phase %s (grant %0d%%)", name, grant);
  endtask

  task automatic reset_release();
    release_request = 1'b1;
    while (release_request) @(posedge clk);
  endtask

  // requesters share the reset unless hold_valids is set
  task automatic reset_async(int hold_cycles, bit hold_valids);
    #(real'(rand_below(2000)) / 1000.0);
    rst_n = 1'b0;
    hold_requests = hold_valids;
    if (!hold_valids) begin
      job_valid = 1'b0;
      prod_valid = 1'b0;
      coef_req_valid = 1'b0;
    end
    pending_jobs.delete();
    pending_prods.delete();
    pending_coef.delete();
    repeat (hold_cycles) @(posedge clk);
  endtask

  // stimulus
  function automatic logic [PosFracW-1:0] special_frac();
    logic [PosFracW-1:0] fracs[] = '{
        32'h0000_0000,
        32'h0000_0001,
        32'h0000_01ff,
        32'h0000_0200,
        32'h0000_8000,
        32'h01ff_fe00,
        32'h01ff_ffff,
        32'h0200_0000,
        32'h7fff_ffff,
        32'h8000_0000,
        32'hfc00_0000,
        32'hfe00_0000,
        32'hfe00_0200,
        32'hffff_fe00,
        32'hffff_ffff
    };
    return fracs[rand_below(fracs.size())];
  endfunction

  function automatic bmcr_job_t random_job(bit full_window);
    bmcr_job_t   j;
    int unsigned depth;
    int unsigned first;
    int unsigned last;
    depth = chance(50) ? 64 + rand_below(193) : 64 + rand_below(BufWords - 63);
    j.depth = SlotW'(depth);
    j.ring_base = BufAddrW'(rand_below(BufWords - depth + 1));
    j.start_slot = SlotW'(chance(10) ? depth - 1 - rand_below(3) : rand_below(depth));
    if (full_window || chance(60)) begin
      first = 0;
      last  = Taps;
    end else if (chance(75)) begin
      first = rand_below(Taps + 1);
      last  = first + rand_below(Taps + 1 - first);
    end else begin
      case (rand_below(
          5
      ))
        0: begin
          first = 0;
          last  = 0;
        end
        1: begin
          first = Taps;
          last  = Taps;
        end
        2: begin
          first = 40;
          last  = 10;
        end
        3: begin
          first = 0;
          last  = 1 + rand_below(3);
        end
        default: begin
          first = Taps - 1 - rand_below(3);
          last  = Taps;
        end
      endcase
    end
    j.first_tap = TapW'(first);
    j.end_tap = TapW'(last);
    j.frac = chance(15) ? special_frac() : rand32();
    j.tag = $bits(bmcr_entry_tag_t)'(rand32());
    return j;
  endfunction

  function automatic bmcr_prod_req_t random_prod();
    bmcr_prod_req_t p;
    p.a = ProdAW'(rand32());
    p.b = ProdBW'(rand32());
    case (rand_below(
        8
    ))
      0: p.a = SampleMin;
      1: p.a = SampleMax;
      2: p.b = {1'b1, {(ProdBW - 1) {1'b0}}};
      3: p.b = {1'b0, {(ProdBW - 1) {1'b1}}};
      default: ;
    endcase
    return p;
  endfunction

  function automatic logic [CoefWordW-1:0] random_word();
    return CoefWordW'({rand32(), rand32()});
  endfunction

  function automatic sample_t random_sample();
    case (rand_below(
        10
    ))
      0: return SampleMax;
      1: return SampleMin;
      2: return '0;
      default: return SampleW'(rand32());
    endcase
  endfunction

  function automatic void fill_memory();
    foreach (jb_mem[a]) jb_mem[a] = random_sample();
  endfunction

  // tables
  function automatic logic [CoefWordW-1:0] make_word(longint coef_value, longint delta_value);
    logic [ CoefW-1:0] coef_bits;
    logic [DeltaW-1:0] delta_bits;
    coef_bits  = CoefW'(coef_value);
    delta_bits = DeltaW'(delta_value);
    return {coef_bits, delta_bits};
  endfunction

  // a random walk whose deltas match the next point
  task automatic make_consistent_table(input longint coef_limit,
                                       output logic [CoefWordW-1:0] words[TableWords]);
    longint value;
    longint next_value;
    longint delta_limit;
    delta_limit = (longint'(1) <<< (DeltaW - 1)) - 1;
    value = longint'(rand_below(32'(2 * coef_limit + 1))) - coef_limit;
    for (int a = 0; a < TableWords; a++) begin
      do begin
        next_value = value + longint'(rand_below(32'(2 * delta_limit + 1))) - delta_limit;
      end while (next_value > coef_limit || next_value < -coef_limit);
      words[a] = make_word(value, next_value - value);
      value = next_value;
    end
  endtask

  task automatic make_random_table(output logic [CoefWordW-1:0] words[TableWords]);
    for (int a = 0; a < TableWords; a++) words[a] = random_word();
  endtask

  // writes the table through the coefficient port
  task automatic load_dut_table(input logic [CoefWordW-1:0] words[TableWords]);
    bmcr_coef_req_t request;
    for (int a = 0; a < TableWords; a++) begin
      request.write = 1'b1;
      request.addr  = CoefAddrW'(a);
      request.wdata = words[a];
      pending_coef.push_back(request);
    end
    wait_idle();
  endtask

  task automatic read_back_table(int count);
    bmcr_coef_req_t request;
    for (int i = 0; i < count; i++) begin
      request.write = 1'b0;
      request.addr  = CoefAddrW'(count >= TableWords ? i : rand_below(TableWords));
      request.wdata = random_word();
      pending_coef.push_back(request);
    end
    wait_idle();
  endtask

  // floating-point prototype of the model table
  function automatic real table_point(int point);
    logic [CoefWordW-1:0] word;
    int index;
    index = point > TableWords ? MirrorPoint - point : point;
    if (index == TableWords) begin
      word = get_word(TableWords - 1);
      return real'(longint'(word_coef(word)) + longint'(word_delta(word))) / 2.0 ** 21;
    end
    return real'(word_coef(get_word(index))) / 2.0 ** 21;
  endfunction

  function automatic real prototype(int tap, logic [PosFracW-1:0] frac);
    int  point;
    real weight;
    real low;
    real high;
    point = NumPhases * (Taps - 1 - tap) + int'(frac[PosFracW-1-:PhaseW]);
    weight = real'(frac[PosFracW-PhaseW-1-:InterpW]) / 65536.0;
    low = table_point(point);
    high = table_point(point + 1);
    return low + (high - low) * weight;
  endfunction

  // model coefficient against the prototype, truncation by less than one LSB
  task automatic check_prototype(logic [PosFracW-1:0] frac);
    real exact;
    real modelled;
    real error;
    for (int k = 0; k < Taps; k++) begin
      exact = prototype(k, frac);
      modelled = real'(interp_coef(k, frac)) / 2.0 ** 22;
      error = exact - modelled;
      if (error < -1.0e-12 || error >= 2.0 ** -22 - 1.0e-12)
        fail($sformatf(
             "tap %0d frac %h: model coefficient %f, prototype %f", k, frac, modelled, exact));
    end
  endtask

  function automatic bit table_consistent(output int first_bad);
    logic [CoefWordW-1:0] word;
    first_bad = -1;
    for (int a = 0; a + 1 < TableWords; a++) begin
      word = get_word(a);
      if (longint'(word_coef(
              word
          )) + longint'(word_delta(
              word
          )) != longint'(word_coef(
              get_word(a + 1)
          ))) begin
        first_bad = a;
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // scenarios
  // spreads the other requests over the jobs
  task automatic pace_requests();
    while (pending_jobs.size() > 0) @(posedge clk);
    repeat (rand_below(48)) @(posedge clk);
  endtask

  task automatic random_traffic(int count, bit full_windows, int prod_percent, int coef_percent,
                                bit coef_writes_same);
    bmcr_coef_req_t request;
    for (int i = 0; i < count; i++) begin
      pending_jobs.push_back(random_job(full_windows));
      pace_requests();
      if (chance(prod_percent)) pending_prods.push_back(random_prod());
      if (chance(coef_percent)) begin
        request.addr  = CoefAddrW'(rand_below(TableWords));
        request.write = coef_writes_same && chance(50);
        request.wdata = get_word(32'(request.addr));
        pending_coef.push_back(request);
      end
    end
    wait_idle();
  endtask

  task automatic end_phase_sweep();
    logic [PosFracW-1:0] fracs[] = '{
        32'h0000_0000,
        32'h0000_0200,
        32'h01ff_fe00,
        32'hfe00_0000,
        32'hfe00_0200,
        32'hffff_fe00,
        32'hffff_ffff,
        32'h8000_0000
    };
    bmcr_job_t j;
    foreach (fracs[f]) check_prototype(fracs[f]);
    for (int i = 0; i < 24; i++) check_prototype(rand32());

    // single taps at full scale
    for (int a = 0; a < Taps; a++) jb_mem[a] = SampleMax;
    for (int a = Taps; a < 2 * Taps; a++) jb_mem[a] = SampleMin;
    j.depth = SlotW'(Taps);
    j.start_slot = '0;
    foreach (fracs[f]) begin
      for (int k = 0; k < Taps; k++) begin
        j.ring_base = BufAddrW'(k % 2 == 0 ? 0 : Taps);
        j.first_tap = TapW'(k);
        j.end_tap = TapW'(k + 1);
        j.frac = fracs[f];
        j.tag = $bits(bmcr_entry_tag_t)'(rand32());
        pending_jobs.push_back(j);
      end
    end
    wait_idle();

    // whole windows at the same phases
    fill_memory();
    foreach (fracs[f]) begin
      for (int i = 0; i < 4; i++) begin
        j = random_job(1'b1);
        j.frac = fracs[f];
        pending_jobs.push_back(j);
      end
    end
    wait_idle();
  endtask

  // samples of the coefficients' signs drive the output to a rail
  task automatic saturation_jobs(int count, bit expect_rails);
    bmcr_job_t j;
    int rails_before;
    rails_before = saturated_high + saturated_low;
    for (int i = 0; i < count; i++) begin
      j.depth = SlotW'(Taps);
      j.ring_base = BufAddrW'(i * Taps);
      j.start_slot = '0;
      j.first_tap = '0;
      j.end_tap = TapW'(Taps);
      j.frac = i < 4 ? special_frac() : rand32();
      j.tag = $bits(bmcr_entry_tag_t)'(rand32());
      for (int k = 0; k < Taps; k++) begin
        case (i % 4)
          0: jb_mem[i*Taps+k] = interp_coef(k, j.frac) >= 0 ? SampleMax : SampleMin;
          1: jb_mem[i*Taps+k] = interp_coef(k, j.frac) >= 0 ? SampleMin : SampleMax;
          2: jb_mem[i*Taps+k] = SampleMax;
          default: jb_mem[i*Taps+k] = SampleMin;
        endcase
      end
      pending_jobs.push_back(j);
    end
    wait_idle();
    if (expect_rails && saturated_high + saturated_low - rails_before < count / 2)
      fail($sformatf(
           "only %0d of %0d full-scale jobs reached a rail",
           saturated_high + saturated_low - rails_before,
           count
           ));
  endtask

  // rounding, saturation and accumulator wrap on a table built by hand
  task automatic rounding_jobs();
    bmcr_coef_req_t request;
    bmcr_job_t j;
    sample_t samples[] = '{
        24'sh10_0000,
        -24'sh10_0000,
        24'sh0f_ffff,
        -24'sh10_0001,
        24'sh30_0000,
        24'sh7f_ffff,
        -24'sh80_0000
    };
    sample_t hand[] = '{
        24'sh00_0001,
        24'sh00_0000,
        24'sh00_0000,
        -24'sh00_0001,
        24'sh00_0002,
        24'sh00_0004,
        -24'sh00_0004
    };
    int wrap_taps[] = '{3, 4, 5, 8};
    sample_t wrap_hand[] = '{24'sh7f_ffff, 24'sh80_0000, 24'sh80_0000, 24'sh00_0000};
    sample_t window[64];

    // coefficient 1 at point 0, read by tap 63 at phase 0
    request.write = 1'b1;
    request.addr  = '0;
    request.wdata = make_word(1, 0);
    pending_coef.push_back(request);
    wait_idle();
    foreach (samples[i]) begin
      foreach (window[k]) window[k] = samples[i];
      if (resample(window, Taps - 1, Taps, 32'h0) !== hand[i])
        fail($sformatf(
             "model rounds %h to %h, by hand %h",
             samples[i],
             resample(
                 window, Taps - 1, Taps, 32'h0
             ),
             hand[i]
             ));
      jb_mem[i] = samples[i];
      j.ring_base = BufAddrW'(i);
      j.depth = SlotW'(BufWords - i);
      j.start_slot = SlotW'(BufWords - i - (Taps - 1));
      j.first_tap = TapW'(Taps - 1);
      j.end_tap = TapW'(Taps);
      j.frac = '0;
      j.tag = $bits(bmcr_entry_tag_t)'(i);
      pending_jobs.push_back(j);
    end
    wait_idle();

    // coefficient -1.0 at the eight points of taps 56 to 63, products of 2^45 each
    for (int t = 0; t < 8; t++) begin
      request.addr  = CoefAddrW'(NumPhases * t);
      request.wdata = make_word(-(longint'(1) <<< (CoefW - 1)), 0);
      pending_coef.push_back(request);
    end
    wait_idle();
    for (int a = 0; a < Taps; a++) jb_mem[a] = SampleMin;
    foreach (window[k]) window[k] = SampleMin;
    foreach (wrap_taps[i]) begin
      if (resample(window, Taps - wrap_taps[i], Taps, 32'h0) !== wrap_hand[i])
        fail($sformatf(
             "model sums %0d products of 2^45 to %h, by hand %h",
             wrap_taps[i],
             resample(
                 window, Taps - wrap_taps[i], Taps, 32'h0
             ),
             wrap_hand[i]
             ));
      j.ring_base = '0;
      j.depth = SlotW'(Taps);
      j.start_slot = '0;
      j.first_tap = TapW'(Taps - wrap_taps[i]);
      j.end_tap = TapW'(Taps);
      j.frac = '0;
      j.tag = $bits(bmcr_entry_tag_t)'(rand32());
      pending_jobs.push_back(j);
    end
    wait_idle();
  endtask

  // full windows without stalls issue one tap a cycle
  task automatic back_to_back_jobs(int count, bit with_products);
    first_req_cycles.delete();
    result_cycles.delete();
    for (int i = 0; i < count; i++) begin
      pending_jobs.push_back(random_job(1'b1));
      if (with_products) pending_prods.push_back(random_prod());
    end
    wait_idle();
    if (first_req_cycles.size() != count || result_cycles.size() != count) begin
      fail($sformatf(
           "back-to-back run saw %0d job starts and %0d results of %0d",
           first_req_cycles.size(),
           result_cycles.size(),
           count
           ));
      return;
    end
    for (int i = 1; i < count; i++) begin
      if (first_req_cycles[i] - first_req_cycles[i-1] != Taps)
        fail($sformatf(
             "job %0d began %0d cycles after the one before",
             i,
             first_req_cycles[i] - first_req_cycles[i-1]
             ));
      if (result_cycles[i] - result_cycles[i-1] != Taps)
        fail($sformatf(
             "result %0d came %0d cycles after the one before",
             i,
             result_cycles[i] - result_cycles[i-1]
             ));
    end
    $display("back to back: %0d jobs, result %0d cycles after the first tap read", count,
             result_cycles[0] - first_req_cycles[0]);
  endtask

  // partial windows without stalls, spacing for information only
  task automatic partial_window_spacing();
    bmcr_job_t j;
    result_cycles.delete();
    for (int i = 0; i < 6; i++) begin
      j = random_job(1'b1);
      j.first_tap = TapW'(16);
      j.end_tap = TapW'(48);
      pending_jobs.push_back(j);
    end
    wait_idle();
    for (int i = 1; i < result_cycles.size(); i++)
      $display("partial window result spacing: %0d cycles", result_cycles[i] - result_cycles[i-1]);
  endtask

  // coefficient writes and reads while full-window jobs run
  task automatic coef_while_running(int count);
    bmcr_coef_req_t request;
    for (int i = 0; i < count; i++) begin
      pending_jobs.push_back(random_job(1'b1));
      pace_requests();
      if (chance(30)) begin
        request.addr  = CoefAddrW'(rand_below(TableWords));
        request.write = chance(60);
        request.wdata = random_word();
        pending_coef.push_back(request);
      end
      if (chance(20)) pending_prods.push_back(random_prod());
    end
    wait_idle();
  endtask

  // a coefficient read at every offset into a run of jobs without stalls
  task automatic coef_offset_sweep(int offsets);
    bmcr_coef_req_t request;
    for (int offset = 0; offset < offsets; offset++) begin
      first_req_cycles.delete();
      for (int i = 0; i < 3; i++) pending_jobs.push_back(random_job(1'b1));
      while (first_req_cycles.size() == 0) @(posedge clk);
      repeat (offset) @(posedge clk);
      request.write = 1'b0;
      request.addr  = CoefAddrW'(rand_below(TableWords));
      request.wdata = '0;
      pending_coef.push_back(request);
      wait_idle();
    end
  endtask

  // a coefficient read arrives while the last tap of a job waits for its grant
  task automatic coef_last_tap_stall();
    bmcr_job_t j;
    bmcr_coef_req_t request;
    for (int trial = 0; trial < 4; trial++) begin
      j = random_job(1'b1);
      j.ring_base = '0;
      j.depth = SlotW'(Taps);
      j.start_slot = '0;
      pending_jobs.push_back(j);
      j = random_job(1'b1);
      j.ring_base = BufAddrW'(Taps);
      j.depth = SlotW'(Taps);
      j.start_slot = SlotW'(rand_below(Taps));
      pending_jobs.push_back(j);
      deny_addr = BufAddrW'(Taps - 1);
      deny_left = 3 + trial;
      do @(posedge clk); while (!(tap_rd_valid && tap_rd_addr == deny_addr));
      request.write = 1'b0;
      request.addr  = CoefAddrW'(rand_below(TableWords));
      request.wdata = '0;
      pending_coef.push_back(request);
      wait_idle();
    end
  endtask

  task automatic reset_in_traffic(int traffic_cycles, bit write_first, bit hold_valids);
    bmcr_job_t j;
    bmcr_coef_req_t request;
    for (int i = 0; i < 40; i++) begin
      pending_jobs.push_back(random_job(1'b0));
      if (chance(40)) pending_prods.push_back(random_prod());
      if (chance(20)) begin
        request.addr  = CoefAddrW'(rand_below(TableWords));
        request.write = 1'b0;
        request.wdata = '0;
        pending_coef.push_back(request);
      end
    end
    repeat (traffic_cycles) @(posedge clk);
    reset_async(1 + rand_below(5), hold_valids);

    // an access of each kind in the first cycle after reset
    j = random_job(1'b1);
    pending_jobs.push_back(j);
    pending_jobs.push_back(random_job(1'b0));
    pending_prods.push_back(random_prod());
    request.addr  = CoefAddrW'(rand_below(TableWords));
    request.write = write_first;
    request.wdata = random_word();
    pending_coef.push_back(request);
    request.write = 1'b0;
    pending_coef.push_back(request);
    job_gap_percent  = 0;
    prod_gap_percent = 0;
    coef_gap_percent = 0;
    reset_release();
    wait_idle();
  endtask

  task automatic report_counts();
    $display(
        "jobs %0d, products %0d (latency %0d..%0d), coefficient reads %0d writes %0d, stalls %0d, coefficient wait up to %0d, rails %0d/%0d",
        jobs_done, prods_done, prod_latency_min, prod_latency_max, coef_reads_done,
        coef_writes_done, stall_cycles, coef_wait_max, saturated_high, saturated_low);
  endtask

  task automatic test_main();
    logic [CoefWordW-1:0] words[TableWords];

    set_phase("load", 100, 0, 0, 0);
    make_consistent_table(ModerateCoef, words);
    load_dut_table(words);
    read_back_table(256);

    set_phase("back_to_back", 100, 0, 0, 0);
    back_to_back_jobs(8, 1'b0);
    back_to_back_jobs(8, 1'b1);
    partial_window_spacing();

    set_phase("end_phases", 70, 0, 0, 0);
    end_phase_sweep();

    set_phase("full_scale", 60, 10, 0, 0);
    saturation_jobs(16, 1'b1);

    set_phase("random", 60, 10, 30, 30);
    fill_memory();
    random_traffic(300, 1'b0, 60, 15, 1'b1);

    set_phase("random_no_stall", 100, 5, 20, 30);
    random_traffic(100, 1'b0, 60, 15, 1'b1);

    set_phase("wide_table", 60, 10, 30, 30);
    make_consistent_table(FullCoef, words);
    load_dut_table(words);
    fill_memory();
    random_traffic(150, 1'b0, 40, 10, 1'b1);
    saturation_jobs(8, 1'b0);

    set_phase("rounding", 50, 0, 0, 0);
    rounding_jobs();

    set_phase("raw_table", 60, 10, 30, 30);
    make_random_table(words);
    load_dut_table(words);
    fill_memory();
    random_traffic(150, 1'b0, 40, 10, 1'b1);
    saturation_jobs(8, 1'b0);
  endtask

  task automatic test_coef();
    logic [CoefWordW-1:0] words[TableWords];
    set_phase("load", 100, 0, 0, 0);
    make_consistent_table(ModerateCoef, words);
    load_dut_table(words);

    set_phase("coef_offsets", 100, 0, 0, 0);
    check_coef_wait = 1'b1;
    coef_offset_sweep(Taps + 8);

    set_phase("coef_run", 100, 0, 0, 20);
    coef_while_running(120);
    check_coef_wait = 1'b0;

    set_phase("coef_last_tap_stall", 100, 0, 0, 0);
    coef_last_tap_stall();
    check_coef_wait = 1'b0;

    set_phase("coef_full_load", 100, 0, 0, 0);
    alternate_grants = 1'b1;
    check_coef_wait  = 1'b1;
    coef_wait_limit  = CoefWaitFullLoad;
    coef_offset_sweep(2 * Taps + 8);
    set_phase("coef_run_full_load", 100, 0, 20, 20);
    coef_while_running(120);
    alternate_grants = 1'b0;
    check_coef_wait  = 1'b0;
    coef_wait_limit  = CoefWaitLimit;

    set_phase("coef_run_stalls", 55, 5, 20, 30);
    coef_while_running(120);

    set_phase("coef_read_back", 100, 0, 0, 0);
    read_back_table(TableWords);
  endtask

  task automatic test_reset();
    logic [CoefWordW-1:0] words[TableWords];
    set_phase("load", 100, 0, 0, 0);
    make_consistent_table(ModerateCoef, words);
    load_dut_table(words);
    for (int i = 0; i < 6; i++) begin
      set_phase($sformatf("reset_%0d", i), i % 2 == 0 ? 60 : 100, 5, 20, 20);
      reset_in_traffic(20 + rand_below(600), i >= 3, i >= 4);
    end
    set_phase("after_reset", 70, 10, 20, 20);
    random_traffic(60, 1'b0, 40, 20, 1'b1);
  endtask

  task automatic test_table();
    logic [CoefWordW-1:0] words[TableWords];
    int first_bad;
    real gain;
    real gain_min;
    real gain_max;
    set_phase("real_table", 100, 0, 0, 0);
    load_table(RealTablePath);
    if (!table_consistent(first_bad))
      fail($sformatf("table delta at %0d does not reach the next coefficient", first_bad));
    gain_min = 1.0e9;
    gain_max = -1.0e9;
    for (int p = 0; p < NumPhases; p++) begin
      gain = 0.0;
      for (int k = 0; k < Taps; k++) gain += real'(interp_coef(k, {PhaseW'(p), 25'h0})) / 2.0 ** 22;
      if (gain < gain_min) gain_min = gain;
      if (gain > gain_max) gain_max = gain;
    end
    $display("table dc gain over phases %f..%f, peak %f", gain_min, gain_max, table_point(
             TableWords));
    foreach (words[a]) words[a] = get_word(a);
    load_dut_table(words);
    read_back_table(512);

    set_phase("real_end_phases", 70, 0, 0, 0);
    end_phase_sweep();
    set_phase("real_full_scale", 60, 10, 0, 0);
    saturation_jobs(16, 1'b1);
    set_phase("real_random", 60, 10, 30, 30);
    fill_memory();
    random_traffic(200, 1'b0, 40, 10, 1'b1);
  endtask

  // precision runs: a long tone through the real table, x advancing by the ratio
  function automatic int precision_slot(longint index);
    return int'((index + longint'(PrecisionSlot0)) % longint'(PrecisionDepth));
  endfunction

  function automatic int open_output(string file_name);
    int fd;
    fd = $fopen({out_dir, "/", file_name}, "w");
    if (fd == 0) $fatal(1, "cannot write %s/%s", out_dir, file_name);
    return fd;
  endfunction

  task automatic precision_segment(int params_fd, int segment, real rate, real tone,
                                   logic [RatioW-1:0] ratio, logic [PosFracW-1:0] frac0, int count);
    int input_fd;
    longint unsigned position;
    longint first;
    longint next_input;
    real amplitude;
    real phase;
    real omega;
    real value;
    bmcr_job_t j;

    amplitude = 2.0 ** (SampleW - 1) * 10.0 ** (PrecisionLevelDb / 20.0);
    phase = 2.0 * Pi * real'(rand32()) / 2.0 ** 32;
    omega = 2.0 * Pi * tone / rate;
    $fdisplay(
        params_fd,
        "segment %0d rate %.17g tone %.17g ratio %0d frac0 %0d amplitude %.17g phase %.17g outputs %0d",
        segment, rate, tone, ratio, frac0, amplitude, phase, count);
    input_fd = open_output($sformatf("input_%0d.txt", segment));
    output_fd = open_output($sformatf("output_%0d.txt", segment));
    precision_run = 1'b1;

    position = {32'(PrecisionStart), frac0};
    next_input = 0;
    for (int n = 0; n < count; n++) begin
      while (pending_jobs.size() >= PrecisionQueue) @(posedge clk);

      // inputs up to the newest tap
      first = longint'(position >> PosFracW) - longint'(HistoryTaps);
      while (next_input < first + longint'(Taps)) begin
        value = $floor(amplitude * $sin(omega * real'(next_input) + phase) + 0.5);
        jb_mem[PrecisionBase+precision_slot(next_input)] = SampleW'(longint'(value));
        $fdisplay(input_fd, "%0d", longint'(value));
        next_input++;
      end

      j.ring_base = BufAddrW'(PrecisionBase);
      j.depth = SlotW'(PrecisionDepth);
      j.start_slot = SlotW'(precision_slot(first));
      j.first_tap = '0;
      j.end_tap = TapW'(Taps);
      j.frac = position[PosFracW-1:0];
      j.tag = $bits(bmcr_entry_tag_t)'(n);
      pending_jobs.push_back(j);
      precision_index.push_back(first + longint'(HistoryTaps));
      position += 64'(ratio);
    end
    wait_idle();
    precision_run = 1'b0;
    $fclose(input_fd);
    $fclose(output_fd);
  endtask

  task automatic test_precision();
    logic [CoefWordW-1:0] words[TableWords];
    string tones;
    real rate;
    int rate_hz;
    int ppm;
    int count;
    int params_fd;
    int segment;
    int start;
    logic [RatioW-1:0] ratio;
    logic [PosFracW-1:0] frac0;

    if (!$value$plusargs("OUTDIR=%s", out_dir)) $fatal(1, "precision run without +OUTDIR");
    if (!$value$plusargs("RATE=%d", rate_hz)) rate_hz = 48_000;
    rate = real'(rate_hz);
    if (!$value$plusargs("PPM=%d", ppm)) ppm = 0;
    if (!$value$plusargs("TONES=%s", tones)) tones = "997";
    if (!$value$plusargs("FRAC0=%h", frac0)) frac0 = '0;
    if (!$value$plusargs("OUTPUTS=%d", count)) count = PrecisionOutputs;
    ratio = RatioOne + RatioW'(longint'($floor(real'(ppm) * 2.0 ** 32 / 1.0e6 + 0.5)));

    set_phase("precision_load", 100, 0, 0, 0);
    load_table(RealTablePath);
    foreach (words[a]) words[a] = get_word(a);
    load_dut_table(words);
    read_back_table(64);

    set_phase("precision", 100, 0, 0, 0);
    params_fd = open_output("params.txt");
    segment = 0;
    start = 0;
    for (int i = 0; i <= tones.len(); i++) begin
      if (i == tones.len() || tones[i] == ":") begin
        max_cycles = cycle + count * (Taps + 8) + 10_000;
        precision_segment(params_fd, segment, rate, tones.substr(start, i - 1).atoreal(), ratio,
                          frac0, count);
        $display("segment %0d: %s Hz at %0.0f Hz, ratio %h, %0d outputs", segment, tones.substr(
                 start, i - 1), rate, ratio, count);
        segment++;
        start = i + 1;
      end
    end
    $fclose(params_fd);
  endtask

  initial begin
    string mode;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_resampler";
    if (!$value$plusargs("MODE=%s", mode)) mode = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    void'(rand32());
    phase_name = "reset";
    max_cycles = 400_000;
    errors = 0;
    deny_left = 0;
    deny_addr = '0;
    hold_requests = 1'b0;
    reset_reported = '0;
    prod_latency_min = 1 << 30;
    prod_latency_max = 0;
    coef_pending_since = 0;
    check_coef_wait = 1'b0;
    coef_wait_limit = CoefWaitLimit;
    alternate_grants = 1'b0;
    grant_percent = 100;
    job_valid = 1'b0;
    prod_valid = 1'b0;
    coef_req_valid = 1'b0;
    job = '0;
    prod = '0;
    coef_req = '0;
    port_free = 1'b0;
    jb_rdata = '0;
    fill_memory();
    for (int a = 0; a < TableWords; a++) set_word(a, '0);

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    reset_release();
    @(posedge clk);

    if (mode == "precision") test_precision();
    else if (mode != "") $fatal(1, "unknown mode %s", mode);
    else
      case (test_name)
        "unit_resampler": test_main();
        "unit_resampler_coef": test_coef();
        "unit_resampler_reset": test_reset();
        "unit_resampler_table": test_table();
        default: $fatal(1, "unknown test %s", test_name);
      endcase

    report_counts();
    if (jobs_done == 0) fail("no job completed");
    if (errors > 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    if (mode == "precision") $display("SIM DONE %s", test_name);
    else $display("PASS %s", test_name);
    $finish;
  end

endmodule
