`timescale 1ns / 1ps

module bmcr_tb;

  import bmcr_pkg::*;
  import bmcr_tb_pkg::*;

  localparam string CoefTablePath = "dv/tests/cases/coef_table.hex";
  localparam int unsigned MaxErrorReports = 30;
  localparam int unsigned RampFrames = 22;
  localparam int unsigned AlignSearchFrames = 400;
  localparam int unsigned MaxSlotsTb = 16;

  // design signals
  logic clk = 1'b0;
  logic rst_n;
  logic bclk;
  logic bclk_rst_n;
  logic wclk;
  bmcr_apb_req_t apb_req;
  bmcr_apb_rsp_t apb_rsp;
  logic irq;
  bmcr_axis_req_t axis_req;
  bmcr_axis_rsp_t axis_rsp;
  logic [LocalTimeW-1:0] time_value;
  logic signed [FreqW-1:0] synth_freq;
  logic synth_freq_valid;
  logic [NumStreams-1:0] tdm_fsync;
  logic [NumStreams-1:0] tdm_sdata;

  // a netlist takes no parameters, and its ports carry the same packed bits
`ifdef BMCR_NETLIST
  bmcr_top dut (
`else
  bmcr_top #(
      .Cfg(bmcr_pkg::BmcrDefaultCfg),
      .apb_req_t(bmcr_pkg::bmcr_apb_req_t),
      .apb_rsp_t(bmcr_pkg::bmcr_apb_rsp_t),
      .axis_req_t(bmcr_pkg::bmcr_axis_req_t),
      .axis_rsp_t(bmcr_pkg::bmcr_axis_rsp_t)
  ) dut (
`endif
      .clk_i(clk),
      .rst_ni(rst_n),
      .bclk_i(bclk),
      .bclk_rst_ni(bclk_rst_n),
      .wclk_i(wclk),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq),
      .axis_req_i(axis_req),
      .axis_rsp_o(axis_rsp),
      .time_i(time_value),
      .synth_freq_o(synth_freq),
      .synth_freq_valid_o(synth_freq_valid),
      .tdm_fsync_o(tdm_fsync),
      .tdm_sdata_o(tdm_sdata)
  );

  // run state
  string test_name;
  int unsigned seed;
  bmcr_rng rng;
  longint unsigned checks;
  longint unsigned cycle;
  longint unsigned watchdog_cycles = 64'd8_000_000;

  // checks: check() counts one check, fail() reports one failure, and a test may add to checks
  function automatic void fail(string message);
    bmcr_tb_log::fail(message);
  endfunction

  function automatic void check(bit condition, string message);
    bmcr_tb_log::check(condition, message);
  endfunction

  function automatic void note(string message);
    $display("[%0t] %s", $realtime, message);
  endfunction

  // core clock and watchdog
  always #(CorePeriodNs / 2.0) clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles) begin
      port_summary();
      $fatal(1, "watchdog: %0d core cycles in test %s", cycle, test_name);
    end
  end

  // resets: core_reset(cycles), bclk_reset(periods)
  task automatic core_reset(int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic bclk_reset(int unsigned periods);
    @(negedge bclk);
    bclk_rst_n = 1'b0;
    repeat (periods) @(negedge bclk);
    bclk_rst_n = 1'b1;
  endtask

  // local time source: time_set(ns), time_rate_ppm(ppm), time_step(ns)
  logic [LocalTimeW-1:0] local_now;
  realtime local_edge;
  logic [LocalTimeW-1:0] time_increment = LocalTimeW'(NominalIncrement);
  logic [LocalTimeW-1:0] step_amount;
  bit step_pending;

  always @(posedge clk) begin
    local_now = local_now + time_increment;
    if (step_pending) begin
      local_now = local_now + step_amount;
      step_pending = 1'b0;
    end
    local_edge = $realtime;
    time_value <= local_now;
  end

  function automatic logic [LocalTimeW-1:0] local_at_now();
    real elapsed;
    elapsed = ($realtime - local_edge) / CorePeriodNs;
    return local_now + LocalTimeW'($rtoi(elapsed * real'(time_increment)));
  endfunction

  function automatic logic [63:0] local_ns_now();
    logic [LocalTimeW-1:0] now;
    now = local_at_now();
    return now[LocalTimeW-1:FracW];
  endfunction

  task automatic time_set(logic [63:0] ns);
    local_now  = {ns, 16'h0000};
    local_edge = $realtime;
    time_value <= local_now;
  endtask

  task automatic time_rate_ppm(real ppm);
    time_increment = LocalTimeW'($rtoi(NominalIncrementReal * (1.0 + ppm * 1.0e-6) + 0.5));
  endtask

  task automatic time_step(longint delta_ns);
    step_amount  = LocalTimeW'(delta_ns) << FracW;
    step_pending = 1'b1;
    @(posedge clk);
  endtask

  // synthesizer: synth_set_ppm(ppm), synth_stall_wclk(periods), wclk_rise_times
  real synth_ppm = 0.0;
  logic signed [FreqW-1:0] synth_word = '0;
  int unsigned synth_words;
  bit synth_follow = 1'b1;
  int unsigned wclk_stall;
  // bit clocks that the word-clock grid has been moved back, so a change gives one odd period
  longint unsigned wclk_phase;
  longint unsigned bclk_falls;
  logic [LocalTimeW-1:0] wclk_rise_times[$];
  bit wclk_rise_settled;
  int unsigned bclk_live;

  function automatic real synth_offset();
    return synth_ppm * 1.0e-6 + real'(synth_word) / 4294967296.0;
  endfunction

  function automatic real bclk_period_ns();
    return 1.0e9 / (BclkHz * (1.0 + synth_offset()));
  endfunction

  task automatic synth_set_ppm(real ppm);
    synth_ppm = ppm;
  endtask

  task automatic synth_stall_wclk(int unsigned periods);
    wclk_stall = periods;
  endtask

  initial begin : synthesizer
    realtime edge_time;
    bit skip_period;
    bclk = 1'b0;
    wclk = 1'b0;
    edge_time = 0.0;
    skip_period = 1'b0;
    forever begin
      edge_time = edge_time + SimPerLocalNs * bclk_period_ns() / 2.0;
      #(edge_time - $realtime);
      bclk = ~bclk;
      if (!bclk) begin
        bclk_falls++;
        if ((bclk_falls + wclk_phase) % BitsPerPeriod == 0) begin
          skip_period = wclk_stall > 0;
          if (skip_period) wclk_stall--;
          else begin
            wclk = 1'b1;
            wclk_rise_times.push_back(local_at_now());
            wclk_rise_settled = bclk_live >= BitsPerPeriod;
          end
        end else if ((bclk_falls + wclk_phase) % BitsPerPeriod == BitsPerPeriod / 2) begin
          wclk = 1'b0;
        end
      end
    end
  end

  // edges before a bit-clock reset say nothing about the frames after it
  always @(negedge bclk_rst_n) wclk_rise_settled = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown(synth_freq_valid)) fail("synth_freq_valid_o is unknown out of reset");
      else if (synth_freq_valid) begin
        if (synth_follow) synth_word <= synth_freq;
        synth_words++;
      end
    end
  end

  // stream and talker settings, set by the tests before bring-up
  stream_cfg_t stream_cfg[NumStreams];
  talker_cfg_t talker_cfg[NumStreams];
  global_cfg_t global_cfg;
  int unsigned reference_stream;

  // talker history, by stream and index
  logic [SampleW-1:0] history_sample[NumStreams][MaxSlotsTb][HistoryDepth];
  logic [IndexW-1:0] history_index[NumStreams][HistoryDepth];
  bit history_valid[NumStreams][HistoryDepth];
  logic [63:0] history_due[NumStreams][HistoryDepth];

  function automatic bit history_has(int unsigned s, logic [IndexW-1:0] index);
    int unsigned slot;
    slot = index % HistoryDepth;
    return history_valid[s][slot] && history_index[s][slot] == index;
  endfunction

  function automatic logic [SampleW-1:0] history_get(int unsigned s, int unsigned channel,
                                                     logic [IndexW-1:0] index);
    if (!history_has(s, index)) return '0;
    return history_sample[s][channel][index%HistoryDepth];
  endfunction

  // talkers: talker_fault_next(s, kind, arg), talker_queue, talker_newest
  bmcr_packet talker_queue[NumStreams][$];
  logic [IndexW-1:0] talker_next[NumStreams];
  logic [IndexW-1:0] talker_newest[NumStreams];
  bit talker_started[NumStreams];
  int unsigned talker_packets[NumStreams];
  fault_e talker_fault[NumStreams];
  int talker_fault_arg[NumStreams];
  bit talkers_run;

  // extra network delay of a talker's packets, leaving their timestamps alone
  real talker_delay_ns[NumStreams];

  task automatic talker_fault_next(int unsigned s, fault_e kind, int argument);
    talker_fault[s] = kind;
    talker_fault_arg[s] = argument;
  endtask

  function automatic logic [SampleW-1:0] talker_sample(int unsigned s, int unsigned channel,
                                                       logic [IndexW-1:0] index, bmcr_rng source);
    real phase;
    case (talker_cfg[s].payload)
      PayloadCode: return sample_code(s, channel, index);
      PayloadTone: begin
        phase = 6.283185307179586 * talker_cfg[s].tone_hz * real'(index % 1_000_000) /
            real'(rate_hz(stream_cfg[s].rate));
        phase = phase + 0.7 * real'(channel);
        return SampleW'($rtoi(talker_cfg[s].tone_amplitude * 8388607.0 * $sin(phase)));
      end
      PayloadPositive: return SampleW'(source.range(1_048_576, 4_194_303));
      default: return SampleW'(source.range(-4_194_304, 4_194_303));
    endcase
  endfunction

  function automatic bmcr_packet talker_build(int unsigned s, logic [IndexW-1:0] first,
                                              bmcr_rng source);
    bmcr_packet  packet;
    int unsigned channels;
    packet = new();
    channels = stream_cfg[s].channels;
    packet.stream = s;
    packet.tuser_stream = StreamW'(s);
    packet.first_index = first;
    packet.frames = talker_cfg[s].frames;
    packet.channels = channels;
    for (int unsigned k = 0; k < packet.frames; k++) begin
      for (int unsigned c = 0; c < channels; c++) begin
        packet.beats.push_back(talker_sample(s, c, first + IndexW'(k), source));
      end
    end
    return packet;
  endfunction

  function automatic void talker_record(int unsigned s, bmcr_packet packet, int unsigned frames,
                                        real frame_ns);
    int unsigned slot;
    logic [IndexW-1:0] index;
    for (int unsigned k = 0; k < frames; k++) begin
      index = packet.first_index + IndexW'(k);
      slot = index % HistoryDepth;
      history_index[s][slot] = index;
      history_valid[s][slot] = 1'b1;
      history_due[s][slot] = packet.pres_ns + 64'(stream_cfg[s].latency_ns) +
          64'($rtoi(real'(k) * frame_ns));
      for (int unsigned c = 0; c < packet.channels; c++) begin
        history_sample[s][c][slot] = packet.beats[k*packet.channels+c];
      end
    end
    if (frames > 0) talker_newest[s] = packet.first_index + IndexW'(frames) - 1;
  endfunction

  function automatic bmcr_packet packet_copy(bmcr_packet packet);
    bmcr_packet copy;
    copy = new();
    copy.stream = packet.stream;
    copy.tuser_stream = packet.tuser_stream;
    copy.first_index = packet.first_index;
    copy.pres_ns = packet.pres_ns;
    copy.frames = packet.frames;
    copy.channels = packet.channels;
    copy.first_frame = packet.first_frame;
    copy.beats = packet.beats;
    copy.first_beat_time = packet.first_beat_time;
    copy.last_beat_time = packet.last_beat_time;
    copy.play_seen = packet.play_seen;
    copy.play = packet.play;
    copy.play_low_cycles = packet.play_low_cycles;
    return copy;
  endfunction

  task automatic talker_run(int unsigned s, realtime start);
    bmcr_rng source;
    real frame_ns;
    real frame_sim;
    realtime capture;
    realtime send;
    longint unsigned frame;
    bmcr_packet burst[$];
    bmcr_packet packet;
    int unsigned frames;
    source = new(64'(seed) * 64'd7919 + 64'(s) + 64'd1);
    frame_ns = 1.0e9 /
        (real'(rate_hz(stream_cfg[s].rate)) * (1.0 + talker_cfg[s].drift_ppm * 1.0e-6));
    frame_sim = SimPerLocalNs * frame_ns;
    frame = 0;
    talker_next[s] = talker_cfg[s].first_index;
    talker_started[s] = 1'b1;
    while (talkers_run && talker_cfg[s].enable) begin
      burst.delete();
      for (int unsigned b = 0; b < talker_cfg[s].burst; b++) begin
        packet = talker_build(s, talker_next[s], source);
        packet.first_frame = frame;
        burst.push_back(packet);
        talker_next[s] = talker_next[s] + IndexW'(talker_cfg[s].frames);
        frame = frame + talker_cfg[s].frames;
      end
      send = start + real'(frame) * frame_sim + source.uniform() * talker_cfg[s].jitter_ns * SimPerLocalNs;
      send = send + talker_delay_ns[s] * SimPerLocalNs;
      if (send > $realtime) #(send - $realtime);
      if (!talkers_run) break;
      foreach (burst[b]) begin
        packet = burst[b];
        capture = start + real'(packet.first_frame) * frame_sim;
        packet.pres_ns = local_ns_now() - 64'($rtoi(($realtime - capture) / SimPerLocalNs)) +
            64'($rtoi(talker_cfg[s].transit_ns));
        frames = packet.frames;
        case (talker_fault[s])
          FaultSkip: begin
            // the packet is never sent, so the listener sees a gap
            frames = 0;
          end
          FaultRepeat: begin
            // the copy keeps its own first-beat time
            talker_queue[s].push_back(packet_copy(packet));
            talker_packets[s]++;
          end
          FaultTruncate: begin
            for (int i = 0; i < talker_fault_arg[s] && packet.beats.size() > 1; i++) begin
              void'(packet.beats.pop_back());
            end
            frames = packet.beats.size() / packet.channels;
          end
          FaultLate: packet.pres_ns = packet.pres_ns - 64'(talker_fault_arg[s]);
          FaultWrongStream: begin
            packet.tuser_stream = StreamW'(talker_fault_arg[s]);
            frames = 0;
          end
          default:   ;
        endcase
        if (talker_fault[s] != FaultSkip) begin
          talker_record(s, packet, frames, frame_ns);
          talker_queue[s].push_back(packet);
          talker_packets[s]++;
        end
        talker_fault[s] = FaultNone;
      end
    end
  endtask

  // start every enabled talker; cluster aligns their packet times
  task automatic start_talkers(bit cluster);
    realtime start;
    start = $realtime;
    talkers_run = 1'b1;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (talker_cfg[s].enable) begin
        automatic int unsigned stream = s;
        automatic realtime begin_time = start;
        if (!cluster) begin_time = start + rng.uniform() * 125_000.0 * SimPerLocalNs;
        fork
          talker_run(stream, begin_time);
        join_none
      end
    end
  endtask

  task automatic stop_talkers();
    talkers_run = 1'b0;
  endtask

  // AXI4-Stream driver: round-robin arbiter over the talker queues, random gaps
  int unsigned axis_gap_percent;
  int unsigned axis_last_stream;
  bmcr_packet axis_sent[$];
  longint unsigned axis_beats;
  longint unsigned axis_stall_cycles;

  function automatic int axis_pick();
    int unsigned s;
    for (int unsigned i = 1; i <= NumStreams; i++) begin
      s = (axis_last_stream + i) % NumStreams;
      if (talker_queue[s].size() > 0) return int'(s);
    end
    return -1;
  endfunction

  // The ingress classifies a packet against the tail and horizon that the scheduler publishes,
  // and a resampled stream's floor(x) cannot be read back from its codec output, so the view is
  // sampled in mid-cycle where the design is visible. The cycles with play valid low are
  // counted, because the ingress ignores the view after a start until valid has been low.
  bit play_seen;
  bmcr_play_pub_t play_mid[NumStreams];
  longint unsigned play_low_cycles[NumStreams];

`ifndef BMCR_NETLIST
  always @(negedge clk) begin
    play_seen = 1'b1;
    for (int s = 0; s < NumStreams; s++) begin
      play_mid[s] = dut.play_pub[s];
      if (dut.play_pub[s].valid !== 1'b1) play_low_cycles[s]++;
    end
  end
`endif

  task automatic axis_drive(bmcr_packet packet);
    logic [LaneW-1:0] lane;
    bmcr_axis_user_t user;
    logic [$bits(bmcr_axis_user_t)-1:0] noise;
    int unsigned pace;
    user.stream = packet.tuser_stream;
    user.first_index = packet.first_index;
    user.pres_time = packet.pres_ns[31:0];
    pace = talker_cfg[packet.stream].beat_pace;
    foreach (packet.beats[b]) begin
      // a paced stream holds tvalid low between its beats, and the next packet waits for it
      if (b > 0 && pace > 1) begin
        axis_req.tvalid <= 1'b0;
        repeat (pace - 1) @(posedge clk);
      end
      while (axis_gap_percent > 0 && rng.chance(
          axis_gap_percent
      )) begin
        axis_req.tvalid <= 1'b0;
        @(posedge clk);
      end
      lane = {8'(rng.next()), packet.beats[b]};
      axis_req.tvalid <= 1'b1;
      axis_req.tdata  <= lane;
      axis_req.tlast  <= b == packet.beats.size() - 1;
      // tuser counts on the first beat only, so the other beats carry noise
      noise = {rng.next(), rng.next()};
      axis_req.tuser <= b == 0 ? user : bmcr_axis_user_t'(noise);
      @(posedge clk);
      while (axis_rsp.tready !== 1'b1) begin
        axis_stall_cycles++;
        @(posedge clk);
      end
      if (b == 0) begin
        packet.first_beat_time = time_value;
        packet.play_seen = play_seen;
        packet.play = play_mid[packet.tuser_stream];
        packet.play_low_cycles = play_low_cycles[packet.tuser_stream];
      end
      packet.last_beat_time = time_value;
      axis_beats++;
    end
    axis_sent.push_back(packet);
  endtask

  // beats as the design takes them: tvalid and tready sampled in mid-cycle, counted at the edge
  longint unsigned axis_taken;
  bit axis_take_next;

  always @(negedge clk) axis_take_next = axis_req.tvalid === 1'b1 && axis_rsp.tready === 1'b1;

  always @(posedge clk) begin
    if (axis_take_next) axis_taken++;
  end

  initial begin : axis_driver
    int pick;
    axis_req = '0;
    forever begin
      @(posedge clk);
      pick = axis_pick();
      while (pick >= 0) begin
        axis_last_stream = pick;
        axis_drive(talker_queue[pick].pop_front());
        pick = axis_pick();
      end

      // Drop tvalid only once no packet follows. Verilator commits two nonblocking writes of
      // one variable in a process in the order of the source, not of execution, so a drop at
      // the end of each packet overrode the next packet's first beat.
      axis_req.tvalid <= 1'b0;
      axis_req.tlast  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && cycle > 64 && $isunknown(axis_rsp.tready))
      fail("tready is unknown out of reset");
  end

  // ports under reset: no transfer accepted, no frequency word, quiet codec outputs
  always @(posedge clk) begin
    if (rst_n === 1'b0 && cycle > 2) begin
      check(axis_rsp.tready === 1'b0 && apb_rsp.pready === 1'b0 && synth_freq_valid === 1'b0,
            $sformatf(
            "core reset: tready %b, pready %b, synth_freq_valid_o %b",
            axis_rsp.tready,
            apb_rsp.pready,
            synth_freq_valid
            ));
    end
  end

  always @(posedge bclk) begin
    if (bclk_rst_n === 1'b0 && bclk_falls > 2) begin
      check(tdm_fsync === '0 && tdm_sdata === '0, $sformatf(
            "bit-clock reset: frame sync %b, data %b", tdm_fsync, tdm_sdata));
    end
  end

  // interrupt: low while no interrupt is enabled, unless a test allows it
  bit irq_allowed;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && cycle > 64 && !irq_allowed && irq !== 1'b0)
      fail($sformatf("irq_o is %b with every interrupt enable at zero", irq));
  end

  // APB host: apb_write(addr, data, strb, expect_error), apb_read(addr, data, expect_error)
  bmcr_tb_apb_if apb_bus (.clk(clk));
  bmcr_apb_host apb;

  assign apb_req = apb_bus.req;
  assign apb_bus.rsp = apb_rsp;

  task automatic apb_transfer(logic [ApbAddrW-1:0] addr, bit write, logic [31:0] wdata,
                              logic [3:0] strb, bit expect_error, output logic [31:0] rdata);
    apb.transfer(addr, write, wdata, strb, expect_error, rdata);
  endtask

  task automatic apb_write(logic [ApbAddrW-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           bit expect_error = 1'b0);
    logic [31:0] unused;
    apb_transfer(addr, 1'b1, data, strb, expect_error, unused);
  endtask

  task automatic apb_read(logic [ApbAddrW-1:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    apb_transfer(addr, 1'b0, '0, 4'h0, expect_error, data);
  endtask

  task automatic apb_expect(logic [ApbAddrW-1:0] addr, logic [31:0] expected,
                            logic [31:0] mask = '1, string what = "");
    logic [31:0] data;
    apb_read(addr, data);
    check((data & mask) === (expected & mask), $sformatf(
          "read 0x%03h %s: 0x%08h, expected 0x%08h under mask 0x%08h",
          addr,
          what,
          data,
          expected,
          mask
          ));
  endtask

  // bring-up in the driver's order: coefficients, streams, reference, gains, enable
  function automatic logic [31:0] cfg_word(stream_cfg_t cfg);
    logic [31:0] word;
    word = '0;
    word[0] = cfg.enable;
    word[12:8] = ChanW'(cfg.channels);
    word[17:16] = cfg.rate;
    return word;
  endfunction

  task automatic load_coefficients();
    logic [CoefWordW-1:0] words[4096];
    int fd;
    fd = $fopen(CoefTablePath, "r");
    if (fd == 0) $fatal(1, "coefficient table %s cannot be opened", CoefTablePath);
    $fclose(fd);
    foreach (words[a]) words[a] = 'x;
    $readmemh(CoefTablePath, words);
    foreach (words[a]) begin
      if ($isunknown(words[a])) $fatal(1, "coefficient table %s lacks word %0d", CoefTablePath, a);
    end
    bmcr_resampler_model_pkg::load_table(CoefTablePath);
    apb_write(RegCoefIndex, 32'd0);
    foreach (words[a]) begin
      apb_write(RegCoefDataLo, words[a][31:0]);
      apb_write(RegCoefDataHi, {24'd0, words[a][39:32]});
    end
  endtask

  task automatic write_stream(int unsigned s);
    apb_write(stream_reg(s, RegCfg), cfg_word(stream_cfg[s]));
    apb_write(stream_reg(s, RegBase), 32'(stream_cfg[s].base));
    apb_write(stream_reg(s, RegDepth), 32'(stream_cfg[s].depth));
    apb_write(stream_reg(s, RegFillTarget), 32'(stream_cfg[s].fill_target));
    apb_write(stream_reg(s, RegPacketFrames), 32'(stream_cfg[s].packet_frames));
    apb_write(stream_reg(s, RegLatency), 32'(stream_cfg[s].latency_ns));
  endtask

  task automatic write_globals();
    apb_write(RegServoAcq, global_cfg.servo_acq);
    apb_write(RegServoTrk, global_cfg.servo_trk);
    apb_write(RegLockThreshold, global_cfg.lock_threshold);
    apb_write(RegUnlockThreshold, global_cfg.unlock_threshold);
    apb_write(RegLockCount, global_cfg.lock_count);
    apb_write(RegHoldoverTicks, global_cfg.holdover_ticks);
    apb_write(RegFreqLimit, global_cfg.freq_limit);
    apb_write(RegCodecLatency, global_cfg.codec_latency_ns);
    apb_write(RegRateShifts, global_cfg.rate_shifts);
    apb_write(RegFillShifts, global_cfg.fill_shifts);
    apb_write(RegFillLimit, global_cfg.fill_limit);
  endtask

  task automatic wait_commit_idle();
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      apb_read(RegStatus, status);
      polls++;
    end while (status[StatusCommitBusy] && polls < 100);
    check(!status[StatusCommitBusy], "STATUS.COMMIT_BUSY stays high");
  endtask

  task automatic bringup(int unsigned reference);
    logic [31:0] events;
    reference_stream = reference;
    load_coefficients();
    for (int unsigned s = 0; s < NumStreams; s++) write_stream(s);
    apb_write(RegCtrl, {26'd0, 2'(reference), 4'd0});
    write_globals();
    apb_write(RegCtrl, {26'd0, 2'(reference), 4'd1});
    wait_commit_idle();
    apb_expect(RegStatus, 32'h1 | (32'(reference) << 4), 32'h31, "after enable");
    for (int unsigned s = 0; s < NumStreams; s++) begin
      apb_read(stream_reg(s, RegEvents), events);
      check(!events[EvCommitError], $sformatf("stream %0d: COMMIT_ERROR after bring-up", s));
    end
  endtask

  // codec monitor: port_mode, codec_log, codec_count
  port_mode_e port_mode[NumStreams];
  bit port_ramp_check[NumStreams];
  bmcr_codec_frame codec_current[NumStreams];
  bmcr_codec_frame codec_log[NumStreams][$];
  int unsigned codec_count[NumStreams];

  always @(posedge bclk or negedge bclk_rst_n) begin
    if (!bclk_rst_n) bclk_live <= 0;
    else if (bclk_live < 1000) bclk_live <= bclk_live + 1;
  end

  always @(posedge bclk) begin
    logic [LocalTimeW-1:0] now;
    int unsigned slot;
    now = local_at_now();
    for (int unsigned p = 0; p < NumStreams; p++) begin
      if (bclk_live > 4 && $isunknown({tdm_fsync[p], tdm_sdata[p]}))
        fail($sformatf("port %0d: unknown frame sync or data", p));
      // no frame starts during the bit-clock reset. A flop whose reset starts low sees no reset
      // edge in simulation and keeps its random start value up to its first clock edge.
      if (tdm_fsync[p] === 1'b1 && bclk_rst_n === 1'b1) begin
        if (wclk_rise_settled && port_mode[p] != PortUnchecked) check_frame_timing(p, now);
        if (codec_current[p] != null) begin
          codec_align_cut_slot(codec_current[p]);
          codec_frame_done(p, codec_current[p]);
        end
        codec_current[p] = new();
        codec_current[p].port = p;
        codec_current[p].number = codec_count[p];
        codec_current[p].start = now;
        codec_current[p].bits = 0;
        foreach (codec_current[p].word[j]) codec_current[p].word[j] = '0;
        codec_count[p]++;
      end
      if (codec_current[p] != null) begin
        if (codec_current[p].bits < BitsPerPeriod) begin
          slot = codec_current[p].bits / SlotBits;
          codec_current[p].word[slot] = {codec_current[p].word[slot][30:0], tdm_sdata[p] === 1'b1};
        end
        codec_current[p].bits++;
      end
    end
  end

  // A frame cut inside a slot leaves that slot's bits at the bottom of its word. They are moved
  // to the top, where a whole slot has them, so that a sample sent whole before the cut reads
  // as sent.
  function automatic void codec_align_cut_slot(bmcr_codec_frame frame);
    int unsigned slot;
    int unsigned sent;
    if (frame.bits >= BitsPerPeriod) return;
    slot = frame.bits / SlotBits;
    sent = frame.bits % SlotBits;
    if (sent != 0) frame.word[slot] = frame.word[slot] << (SlotBits - sent);
  endfunction

  // a frame starts two and a half bit clocks after the word-clock edge, on the grid of its rate
  function automatic void check_frame_timing(int unsigned p, logic [LocalTimeW-1:0] now);
    real offset;
    real grid;
    real remainder;
    grid = stream_cfg[p].enable ? real'(frame_bits(stream_cfg[p].rate)) : 128.0;
    offset = local_diff_ns(now, wclk_rise_times[$]) / bclk_period_ns() - 2.5;
    remainder = offset - grid * $floor(offset / grid + 0.5);
    check(remainder < 0.1 && remainder > -0.1, $sformatf(
          "port %0d: frame sync %0.2f bit clocks after the word-clock edge", p, offset + 2.5));
  endfunction

  function automatic void codec_frame_done(int unsigned p, bmcr_codec_frame frame);
    codec_log[p].push_back(frame);
    case (port_mode[p])
      PortSilent: check_silent(p, frame);
      PortIntegrity: check_integrity(p, frame);
      PortModel: check_model(p, frame);
      default: ;
    endcase
  endfunction

  function automatic real departure_error_ns(int unsigned p, bmcr_codec_frame frame,
                                             logic [IndexW-1:0] index);
    // the codec samples bit 0 two and a half bit clocks after the word-clock edge
    real departure;
    logic [63:0] due;
    due = history_due[p][index%HistoryDepth];
    departure = local_diff_ns(frame.start, ns_to_local(longint'(due))) - 2.5 * bclk_period_ns();
    return departure - real'($signed(global_cfg.codec_latency_ns));
  endfunction

  function automatic void check_silent(int unsigned p, bmcr_codec_frame frame);
    logic [31:0] any;
    any = '0;
    foreach (frame.word[j]) any |= frame.word[j];
    check(any == 0, $sformatf("port %0d frame %0d: disabled port plays data", p, frame.number));
  endfunction

  function automatic bit frame_zero_above(bmcr_codec_frame frame, int unsigned first_slot);
    for (int unsigned j = first_slot; j < MaxSlotsTb; j++) if (frame.word[j] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit frame_pads_zero(bmcr_codec_frame frame);
    foreach (frame.word[j]) if (frame.pad(j) != 0) return 1'b0;
    return 1'b1;
  endfunction

  // integrity state per port
  bit integ_aligned[NumStreams];
  logic [IndexW-1:0] integ_next[NumStreams];
  int unsigned integ_frames[NumStreams];
  int unsigned integ_failures[NumStreams];
  real integ_departure_min[NumStreams];
  real integ_departure_max[NumStreams];
  bmcr_codec_frame integ_before[NumStreams][$];

  function automatic logic [IndexW-1:0] integ_full_index(int unsigned s, logic [15:0] low);
    logic [IndexW-1:0] guess;
    guess = {talker_newest[s][IndexW-1:16], low};
    if ($signed(guess - talker_newest[s]) > 32768) guess = guess - 32'h1_0000;
    return guess;
  endfunction

  function automatic void check_integrity(int unsigned p, bmcr_codec_frame frame);
    int unsigned channels;
    logic [15:0] low;
    logic [IndexW-1:0] index;
    bit good;
    logic [SampleW-1:0] seen;
    logic [SampleW-1:0] expected;
    real error_ns;
    channels = stream_cfg[p].channels;
    if (!integ_aligned[p]) begin
      good = channels > 0 && frame.bits == frame_bits(stream_cfg[p].rate);
      low  = frame.sample(0) [15:0];
      for (int unsigned c = 0; c < channels && good; c++) begin
        good = code_matches(frame.sample(c), p, c) && frame.sample(c) [15:0] == low;
      end
      if (!good) begin
        integ_before[p].push_back(frame);
        if (integ_before[p].size() > 2 * RampFrames) void'(integ_before[p].pop_front());
        return;
      end
      index = integ_full_index(p, low);
      integ_aligned[p] = 1'b1;
      integ_next[p] = index;
      error_ns = departure_error_ns(p, frame, index);
      integ_departure_min[p] = error_ns;
      integ_departure_max[p] = error_ns;
      note($sformatf(
           "port %0d: reference at full level from index %0d, departure %0.1f ns from due",
           p,
           index,
           error_ns
           ));
      check(error_ns <= 5.0e8 / real'(rate_hz(stream_cfg[p].rate
            )) + 200.0 && error_ns >= -5.0e8 / real'(rate_hz(stream_cfg[p].rate)) - 200.0,
            $sformatf(
            "port %0d: index %0d leaves %0.1f ns from its due time, beyond half a frame",
            p,
            index,
            error_ns
            ));
      if (port_ramp_check[p]) check_ramp_integrity(p, index);
    end
    error_ns = departure_error_ns(p, frame, integ_next[p]);
    if (error_ns < integ_departure_min[p]) integ_departure_min[p] = error_ns;
    if (error_ns > integ_departure_max[p]) integ_departure_max[p] = error_ns;
    good = frame.bits == frame_bits(stream_cfg[p].rate);
    check(good, $sformatf(
          "port %0d frame %0d: %0d bits, expected %0d",
          p,
          frame.number,
          frame.bits,
          frame_bits(
              stream_cfg[p].rate
          )
          ));
    for (int unsigned c = 0; c < channels; c++) begin
      seen = frame.sample(c);
      expected = sample_code(p, c, integ_next[p]);
      if (seen != expected) begin
        good = 1'b0;
        integ_failures[p]++;
        fail($sformatf(
             "port %0d frame %0d slot %0d: 0x%06h (index %0d), expected 0x%06h (index %0d)",
             p,
             frame.number,
             c,
             seen,
             seen[15:0],
             expected,
             integ_next[p][15:0]
             ));
        break;
      end
    end
    check(frame_zero_above(frame, channels), $sformatf(
          "port %0d frame %0d: a slot at or above %0d is not zero", p, frame.number, channels));
    check(frame_pads_zero(frame), $sformatf(
          "port %0d frame %0d: slot pad bits not zero", p, frame.number));
    if (good) integ_frames[p]++;
    else if (code_matches(frame.sample(0), p, 0))
      integ_next[p] = integ_full_index(p, frame.sample(0) [15:0]);
    integ_next[p] = integ_next[p] + 1;
  endfunction

  // the frames before full level must follow the mute ramp one step per frame
  function automatic void check_ramp_integrity(int unsigned p, logic [IndexW-1:0] index);
    bmcr_codec_frame frame;
    int unsigned count;
    logic [SampleW-1:0] expected;
    count = integ_before[p].size();
    for (int unsigned j = 1; j <= count && j <= RampFrames; j++) begin
      frame = integ_before[p][count-j];
      for (int unsigned c = 0; c < stream_cfg[p].channels; c++) begin
        expected = mute(sample_code(p, c, index - IndexW'(j)), j);
        check(frame.sample(c) == expected, $sformatf(
              "port %0d frame %0d slot %0d: ramp value 0x%06h, expected 0x%06h (index %0d, shift %0d)",
              p,
              frame.number,
              c,
              frame.sample(
                  c
              ),
              expected,
              index - IndexW'(j),
              j
              ));
      end
    end
  endfunction

  // model state per port
  bit model_aligned[NumStreams];
  logic [PosW-1:0] model_position[NumStreams];
  longint model_step[NumStreams];
  longint model_step_min[NumStreams];
  longint model_step_max[NumStreams];
  localparam int TrackWindow = 17_000;
  real model_ratio_bound_ppm;
  localparam int TrackUnit = 512;
  int unsigned model_frames[NumStreams];
  int unsigned model_failures[NumStreams];
  int unsigned model_search[NumStreams];
  logic [IndexW-1:0] model_candidates[NumStreams][$];
  int unsigned model_confirmed[NumStreams];
  bmcr_codec_frame model_before[NumStreams][$];

  // tracked read positions by frame start, kept for the ports that a test names
  bit model_keep[NumStreams];
  logic [LocalTimeW-1:0] model_kept_start[NumStreams][$];
  logic [PosW-1:0] model_kept_position[NumStreams][$];

  function automatic void model_keep_position(int unsigned p, bmcr_codec_frame frame);
    if (!model_keep[p]) return;
    model_kept_start[p].push_back(frame.start);
    model_kept_position[p].push_back(model_position[p]);
  endfunction

  function automatic logic signed [SampleW-1:0] model_output(
      int unsigned s, int unsigned channel, logic [IndexW-1:0] x, logic [PosFracW-1:0] frac = '0);
    logic signed [SampleW-1:0] window[64];
    for (int k = 0; k < 64; k++) window[k] = history_get(s, channel, x - 31 + IndexW'(k));
    return bmcr_resampler_model_pkg::resample(window, 0, 64, frac);
  endfunction

  function automatic bit model_position_matches(int unsigned p, bmcr_codec_frame frame,
                                                logic [PosW-1:0] position);
    for (int unsigned c = 0; c < stream_cfg[p].channels; c++) begin
      if (frame.sample(c) != model_output(p, c, position[PosW-1:PosFracW], position[PosFracW-1:0]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Once the rate loop moves the ratio, x carries a fraction that the ports do not show. The
  // position is tracked from frame to frame within the ratio clamp, nearest to the prediction
  // first, and the first one whose outputs match on every channel is taken. A skipped or
  // repeated sample lies far outside that window, so it still fails.
  function automatic bit model_track(int unsigned p, bmcr_codec_frame frame);
    logic [PosW-1:0] predicted;
    logic [PosW-1:0] position;
    longint step;
    predicted = model_position[p] + (PosW'(1) << PosFracW) + PosW'(model_step[p]);
    for (int d = 0; d <= TrackWindow; d++) begin
      for (int sign = 0; sign < 2; sign++) begin
        if (d == 0 && sign == 1) continue;
        position = sign == 0 ? predicted + PosW'(d * TrackUnit) : predicted - PosW'(d * TrackUnit);
        if (model_position_matches(p, frame, position)) begin
          step = longint'(position - model_position[p]) - (longint'(1) << PosFracW);
          model_step[p] = step;
          if (step < model_step_min[p]) model_step_min[p] = step;
          if (step > model_step_max[p]) model_step_max[p] = step;
          model_position[p] = position;
          return 1'b1;
        end
      end
    end
    model_position[p] = predicted;
    return 1'b0;
  endfunction

  function automatic bit model_frame_matches(int unsigned p, bmcr_codec_frame frame,
                                             logic [IndexW-1:0] x);
    for (int unsigned c = 0; c < stream_cfg[p].channels; c++) begin
      if (frame.sample(c) != model_output(p, c, x)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_model(int unsigned p, bmcr_codec_frame frame);
    int unsigned channels;
    logic [IndexW-1:0] low;
    logic [IndexW-1:0] x;
    logic [IndexW-1:0] kept[$];
    logic [SampleW-1:0] expected;
    bit nonzero;
    bit good;
    channels = stream_cfg[p].channels;
    if (!model_aligned[p]) begin
      if (!talker_started[p]) return;
      nonzero = 1'b0;
      for (int unsigned c = 0; c < channels; c++) nonzero |= frame.sample(c) != 0;
      if (!nonzero) begin
        model_before[p].push_back(frame);
        if (model_before[p].size() > 2 * RampFrames) void'(model_before[p].pop_front());
        model_candidates[p].delete();
        return;
      end
      model_search[p]++;
      if (model_search[p] > AlignSearchFrames) begin
        if (model_search[p] == AlignSearchFrames + 1)
          fail($sformatf("port %0d: no output matches the resampler model at ratio one", p));
        return;
      end
      if (model_candidates[p].size() > 0) begin
        for (int i = 0; i < model_candidates[p].size(); i++) begin
          x = model_candidates[p][i] + 1;
          if (model_frame_matches(p, frame, x)) kept.push_back(x);
        end
        model_confirmed[p]++;
      end
      if (kept.size() == 0) begin
        model_confirmed[p] = 0;
        low = talker_cfg[p].first_index - 32;
        for (x = low; $signed(x - talker_newest[p]) <= 0; x++) begin
          if (model_frame_matches(p, frame, x)) kept.push_back(x);
        end
      end
      model_candidates[p] = kept;
      if (kept.size() == 1 && model_confirmed[p] >= 2) begin
        model_aligned[p] = 1'b1;
        note($sformatf("port %0d: resampled output follows the model from x = %0d", p, kept[0]));
        if (port_ramp_check[p]) check_ramp_model(p, kept[0] - 2);
        model_position[p] = {kept[0], 32'd0};
        model_step[p] = 0;
        model_step_min[p] = 0;
        model_step_max[p] = 0;
        model_keep_position(p, frame);
        model_frames[p] += 3;
        checks += 3;
      end else begin
        model_before[p].push_back(frame);
        if (model_before[p].size() > 2 * RampFrames) void'(model_before[p].pop_front());
      end
      return;
    end
    good = frame.bits == frame_bits(stream_cfg[p].rate);
    check(good, $sformatf(
          "port %0d frame %0d: %0d bits, expected %0d",
          p,
          frame.number,
          frame.bits,
          frame_bits(
              stream_cfg[p].rate
          )
          ));
    if (model_failures[p] >= 3) return;
    if (model_track(p, frame)) model_keep_position(p, frame);
    else begin
      good = 1'b0;
      model_failures[p]++;
      if (model_failures[p] == 3) note($sformatf("port %0d: model tracking stops", p));
      expected =
          model_output(p, 0, model_position[p][PosW-1:PosFracW], model_position[p][PosFracW-1:0]);
      fail($sformatf(
           "port %0d frame %0d: no read position near x = %0d + 0x%08h matches, slot 0 0x%06h, model there 0x%06h",
           p,
           frame.number,
           model_position[p][PosW-1:PosFracW],
           model_position[p][PosFracW-1:0],
           frame.sample(
               0
           ),
           expected
           ));
    end
    check(frame_zero_above(frame, channels), $sformatf(
          "port %0d frame %0d: a slot at or above %0d is not zero", p, frame.number, channels));
    check(frame_pads_zero(frame), $sformatf(
          "port %0d frame %0d: slot pad bits not zero", p, frame.number));
    if (good) model_frames[p]++;
  endfunction

  // the two confirmation frames sit at the end of model_before, the ramp before them
  function automatic void check_ramp_model(int unsigned p, logic [IndexW-1:0] x);
    bmcr_codec_frame frame;
    int unsigned count;
    logic [SampleW-1:0] expected;
    count = model_before[p].size();
    for (int unsigned j = 1; j + 2 <= count && j <= RampFrames; j++) begin
      frame = model_before[p][count-2-j];
      for (int unsigned c = 0; c < stream_cfg[p].channels; c++) begin
        expected = mute(model_output(p, c, x - IndexW'(j)), j);
        check(frame.sample(c) == expected, $sformatf(
              "port %0d frame %0d slot %0d: ramp value 0x%06h, expected 0x%06h (x %0d, shift %0d)",
              p,
              frame.number,
              c,
              frame.sample(
                  c
              ),
              expected,
              x - IndexW'(j),
              j
              ));
      end
    end
  endfunction

  // waits: wait_us(us), wait_checked(frames)
  task automatic wait_us(real us);
    #(us * 1000.0 * SimPerLocalNs);
  endtask

  function automatic int unsigned checked_frames(int unsigned p);
    case (port_mode[p])
      PortIntegrity: return integ_frames[p];
      PortModel: return model_frames[p];
      default: return codec_count[p];
    endcase
  endfunction

  // gives up after twice the time that the frames take at 48 kHz plus 3 ms
  task automatic wait_checked(int unsigned frames);
    bit done;
    realtime deadline;
    deadline = $realtime + (real'(frames) * 41_667.0 + 3.0e6) * SimPerLocalNs;
    do begin
      wait_us(100.0);
      done = 1'b1;
      for (int unsigned p = 0; p < NumStreams; p++) begin
        if (port_mode[p] inside {PortIntegrity, PortModel} && checked_frames(p) < frames)
          done = 1'b0;
      end
    end while (!done && $realtime < deadline);
    if (!done) begin
      port_summary();
      fail($sformatf("ports did not reach %0d checked frames in time", frames));
    end
  endtask

  function automatic void port_summary();
    for (int unsigned p = 0; p < NumStreams; p++) begin
      note($sformatf(
           "port %0d: mode %s, %0d frames seen, %0d checked, aligned %0b/%0b",
           p,
           port_mode[p].name(),
           codec_count[p],
           checked_frames(
               p
           ),
           integ_aligned[p],
           model_aligned[p]
           ));
    end
  endfunction

  // register checks: expect_events(s, expected, mask), clear_events(), expect_clean(what)
  task automatic expect_events(int unsigned s, logic [31:0] expected, logic [31:0] mask,
                               string what);
    apb_expect(stream_reg(s, RegEvents), expected, mask, $sformatf("stream %0d EVENTS %s", s, what
               ));
  endtask

  task automatic clear_events();
    for (int unsigned s = 0; s < NumStreams; s++) apb_write(stream_reg(s, RegEvents), EventsAll);
  endtask

  task automatic expect_clean(string what);
    for (int unsigned s = 0; s < NumStreams; s++) begin
      // a loop that locks raises LOCK_CHANGE in a clean run
      expect_events(s, '0, EventsAll & ~(32'd1 << EvLockChange), what);
      apb_expect(stream_reg(s, RegLateCount), '0, '1, $sformatf("stream %0d LATE_COUNT %s", s, what
                 ));
      apb_expect(stream_reg(s, RegMissingCount), '0, '1, $sformatf(
                 "stream %0d MISSING_COUNT %s", s, what));
      apb_expect(stream_reg(s, RegDiscontCount), '0, '1, $sformatf(
                 "stream %0d DISCONT_COUNT %s", s, what));
      apb_expect(stream_reg(s, RegState), stream_cfg[s].enable ? 32'(StPlaying) : 32'(StDisabled),
                 32'h7, $sformatf("stream %0d STATE %s", s, what));
    end
  endtask

  // end of a test: every checked port must have played
  task automatic expect_played(int unsigned frames);
    for (int unsigned p = 0; p < NumStreams; p++) begin
      if (port_mode[p] inside {PortIntegrity, PortModel}) begin
        check(checked_frames(p) >= frames, $sformatf(
              "port %0d: %0d frames checked, expected %0d", p, checked_frames(p), frames));
      end
      if (port_mode[p] == PortModel && model_aligned[p]) begin
        note($sformatf(
             "port %0d: read position advance minus one %0.3f to %0.3f ppm",
             p,
             real'(model_step_min[p]) / 4294.967296,
             real'(model_step_max[p]) / 4294.967296
             ));
        if (model_ratio_bound_ppm > 0.0) begin
          check(
              real'(model_step_min[p]) / 4294.967296 >= -model_ratio_bound_ppm &&
                    real'(model_step_max[p]) / 4294.967296 <= model_ratio_bound_ppm,
              $sformatf(
              "port %0d: ratio leaves 1 +/- %0.0f ppm with talker and synthesizer at one rate",
              p,
              model_ratio_bound_ppm
              ));
        end
      end
      if (port_mode[p] == PortIntegrity && integ_aligned[p]) begin
        note($sformatf(
             "port %0d: departure minus due %0.1f to %0.1f ns over %0d frames",
             p,
             integ_departure_min[p],
             integ_departure_max[p],
             integ_frames[p]
             ));
      end
    end
  endtask

  task automatic finish_test();
    longint unsigned total;
    @(negedge clk);
    check(axis_taken == axis_beats, $sformatf(
          "the design took %0d AXI beats, the driver counted %0d", axis_taken, axis_beats));
    note($sformatf(
         "%0d checks, %0d failures, %0d beats, %0d stall cycles, %0d frequency words",
         checks + bmcr_tb_log::checks,
         bmcr_tb_log::errors,
         axis_beats,
         axis_stall_cycles,
         synth_words
         ));
    total = checks + bmcr_tb_log::checks;
    if (bmcr_tb_log::errors == 0 && total > 0) $display("PASS %s", test_name);
    else if (total == 0) $error("FAIL %s: nothing was checked", test_name);
    else $error("FAIL %s: %0d of %0d checks failed", test_name, bmcr_tb_log::errors, total);
    $finish;
  endtask

  // defaults before a test
  task automatic harness_defaults();
    for (int unsigned s = 0; s < NumStreams; s++) begin
      stream_cfg[s] = stream_off();
      talker_cfg[s] = talker_default(PayloadCode, 6, 32'(rng.next()));
      talker_cfg[s].enable = 1'b0;
      port_mode[s] = PortUnchecked;
      port_ramp_check[s] = 1'b1;
      model_keep[s] = 1'b0;
      talker_fault[s] = FaultNone;
      talker_delay_ns[s] = 0.0;
    end
    global_cfg = global_default();
    reference_stream = 0;
    axis_gap_percent = 0;
    model_ratio_bound_ppm = 0.0;
  endtask

  `include "dv/tests/bmcr_tests_path.svh"
  `include "dv/tests/bmcr_tests_errors.svh"
  `include "dv/tests/bmcr_tests_timing.svh"
  `include "dv/tests/bmcr_tests_mutants.svh"
  `include "dv/tests/bmcr_tests_review.svh"
  `include "dv/tests/bmcr_tests_fixes.svh"
  `include "dv/tests/bmcr_tests_loops.svh"
  `include "dv/tests/bmcr_tests_coverage.svh"
  `include "dv/tests/bmcr_tests_sched.svh"
  `include "dv/tests/bmcr_tests_edge.svh"
  `include "dv/tests/bmcr_tests_repairs.svh"
  `include "dv/tests/bmcr_tests_crossing.svh"
  `include "dv/tests/bmcr_tests_paced.svh"
  `include "dv/tests/bmcr_tests_bclk_ref.svh"
  `include "dv/tests/bmcr_tests_look_ahead.svh"

  task automatic run_test(string name);
    bit found;
    found = 1'b1;
    case (name)
      "bringup": test_bringup();
      "ref_bypass": test_ref_bypass();
      "resample_ratio1": test_resample_ratio1();
      "full_load": test_full_load();
      "mixed_rates": test_mixed_rates();
      default: found = 1'b0;
    endcase
    // Each group of tests runs as a process of its own, so that Verilator compiles it as a
    // function of its own rather than one function holding every test.
    if (!found) fork tests_errors_run(name, found); join
    if (!found) fork tests_timing_run(name, found); join
    if (!found) fork tests_mutants_run(name, found); join
    if (!found) fork tests_review_run(name, found); join
    if (!found) fork tests_fixes_run(name, found); join
    if (!found) fork tests_loops_run(name, found); join
    if (!found) fork tests_coverage_run(name, found); join
    if (!found) fork tests_sched_run(name, found); join
    if (!found) fork tests_edge_run(name, found); join
    if (!found) fork tests_repairs_run(name, found); join
    if (!found) fork tests_crossing_run(name, found); join
    if (!found) fork tests_paced_run(name, found); join
    if (!found) fork tests_bclk_ref_run(name, found); join
    if (!found) fork tests_look_ahead_run(name, found); join
    if (!found) $fatal(1, "unknown test %s", name);
  endtask

  initial begin : main
    logic [63:0] start_ns;
    $timeformat(-6, 3, " us", 0);
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name>");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = new(64'(seed));

    // both resets fall after time zero, so that a random start state sees their edges
    rst_n = 1'b1;
    bclk_rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    bclk_rst_n = 1'b0;
    apb = new(apb_bus, rng);
    bmcr_tb_log::max_reports = MaxErrorReports;
    start_ns = {14'd0, 50'(rng.next())} + 64'd1_000_000_000;
    time_set(start_ns);
    harness_defaults();
    note($sformatf("test %s seed %0d local time %0d ns", test_name, seed, start_ns));
    repeat (20) @(posedge clk);
    bclk_rst_n = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    run_test(test_name);
    finish_test();
  end

endmodule
