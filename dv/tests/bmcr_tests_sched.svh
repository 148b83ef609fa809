// scheduler tests: fill_arrival, fill_arrival_edge

localparam real SchedFrameNs = 1.0e9 / 48_000.0;
localparam int unsigned SchedFillStream = 1;
localparam int unsigned SchedPacketFrames = 6;
localparam int unsigned SchedSettlePackets = 48;
localparam int unsigned SchedHoldPackets = 8;
localparam int unsigned SchedDelays = 6;
localparam real SchedFillSpread = 0.05;
localparam real SchedFillStep = 0.25;

// fill_arrival: a resampled stream whose 6-frame packets land half a frame after a word-clock
// edge, with their timestamps kept and their arrival moved one frame later every eight packets.
// The fill is sampled in the first frame prepared after each commit, so FILL and the fill of every
// measurement drop by one sample per frame of delay, whichever frame records the timestamp. The
// fill loop has no trim range, so only the timestamp loop moves the read position, and a quarter
// sample leaves room for its drift over the run.
//
// fill_arrival_edge: the same with 16-channel packets sent at the word-clock edge, so that the
// preparation of a frame catches every packet part way and the next frame samples again.
task automatic test_fill_arrival(string what, int unsigned channels, bit at_edge);
  logic [IndexW-1:0] start;
  logic [63:0] base_ns;
  logic [31:0] data;
  realtime hold_from[SchedDelays];
  realtime hold_until[SchedDelays];
  real fill;
  real level[SchedDelays];
  real low[SchedDelays];
  real high[SchedDelays];
  int unsigned reads[SchedDelays];
  int unsigned records;
  int unsigned delay;
  int unsigned period;
  int unsigned packet;
  int unsigned target;
  watchdog_cycles = 64'd12_000_000;
  target = 64;
  global_cfg.fill_limit = 32'd0;
  stream_cfg[SchedFillStream] =
      stream_on(channels, Rate48k, 0, 192, target, SchedPacketFrames, 250_000);
  for (int unsigned s = 0; s < NumStreams; s++)
    port_mode[s] = s == SchedFillStream ? PortUnchecked : PortSilent;

  // the synthesizer keeps its rate, so every packet lands at the same point of its period
  synth_follow = 1'b0;
  bringup(0);
  clear_events();
  bmcr_loops_mon_pkg::clear();
  start   = 32'(rng.next());
  base_ns = local_ns_now();
  period  = 0;
  foreach (level[d]) begin
    low[d]   = 1.0e9;
    high[d]  = -1.0e9;
    reads[d] = 0;
  end

  for (packet = 0; packet < SchedSettlePackets + SchedDelays * SchedHoldPackets; packet++) begin
    delay = packet < SchedSettlePackets ? 0 : (packet - SchedSettlePackets) / SchedHoldPackets;
    while (period < packet * SchedPacketFrames + delay) begin
      @(posedge wclk);
      period++;
    end
    if (!at_edge) wait_us(SchedFrameNs / 2000.0);
    errors_send(errors_packet(
                SchedFillStream,
                start + IndexW'(packet * SchedPacketFrames),
                SchedPacketFrames,
                channels,
                base_ns + 64'($rtoi(
                    real'(packet * SchedPacketFrames) * SchedFrameNs))
                ));

    // read FILL two frames after the arrival, once the next frame has sampled it
    repeat (2) begin
      @(posedge wclk);
      period++;
    end
    wait_us(SchedFrameNs / 2000.0);
    if (packet < SchedSettlePackets - SchedHoldPackets) continue;
    apb_read(stream_reg(SchedFillStream, RegFill), data);
    fill = real'($signed(data)) / 65536.0;
    if (reads[delay] == 0) hold_from[delay] = $realtime;
    hold_until[delay] = $realtime;
    reads[delay]++;
    if (fill < low[delay]) low[delay] = fill;
    if (fill > high[delay]) high[delay] = fill;
  end

  errors_expect_state(SchedFillStream, StPlaying, "after the arrivals moved");
  expect_events(SchedFillStream, '0, 32'd1 << EvUnderrun, "after the arrivals moved");

  // FILL holds one level per delay, one sample lower for each frame of delay
  for (int unsigned d = 0; d < SchedDelays; d++) begin
    level[d] = (low[d] + high[d]) / 2.0;
    note($sformatf(
         "%s: delay %0d frames, %0d FILL reads from %0.4f to %0.4f",
         what,
         d,
         reads[d],
         low[d],
         high[d]
         ));
    check(reads[d] >= SchedHoldPackets, $sformatf(
          "%s: only %0d FILL reads at a delay of %0d frames", what, reads[d], d));
    check(high[d] - low[d] <= SchedFillSpread, $sformatf(
          "%s: FILL from %0.4f to %0.4f at a delay of %0d frames", what, low[d], high[d], d));
    check(timing_abs(level[d] - level[0] + real'(d)) <= SchedFillStep, $sformatf(
          "%s: FILL %0.4f at a delay of %0d frames, %0.4f at none, expected %0d lower",
          what,
          level[d],
          d,
          level[0],
          d
          ));
  end
  check(timing_abs(level[0] - real'(target)) <= real'(SchedPacketFrames), $sformatf(
        "%s: FILL %0.4f without delay, target %0d", what, level[0], target));

  // every measurement of a hold carries the level of FILL in that hold
  records = 0;
  foreach (bmcr_loops_mon_pkg::rate_records[i]) begin
    if (bmcr_loops_mon_pkg::rate_records[i].meas.stream != StreamW'(SchedFillStream)) continue;
    for (int unsigned d = 0; d < SchedDelays; d++) begin
      if (reads[d] == 0 || bmcr_loops_mon_pkg::rate_records[i].at < hold_from[d] ||
          bmcr_loops_mon_pkg::rate_records[i].at > hold_until[d])
        continue;
      fill = real'(bmcr_loops_mon_pkg::rate_records[i].meas.fill) / 65536.0;
      records++;
      check(timing_abs(fill - level[d]) <= SchedFillSpread, $sformatf(
            "%s: measurement at %0t carries a fill of %0.4f, FILL %0.4f at a delay of %0d frames",
            what,
            bmcr_loops_mon_pkg::rate_records[i].at,
            fill,
            level[d],
            d
            ));
    end
  end
  note($sformatf("%s: %0d measurements compared with FILL", what, records));
  check(records >= SchedDelays * (SchedHoldPackets - 3), $sformatf(
        "%s: only %0d measurements fell within the holds", what, records));
endtask

task automatic tests_sched_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "fill_arrival": test_fill_arrival("fill_arrival", 2, 1'b0);
    "fill_arrival_edge": test_fill_arrival("fill_arrival_edge", 16, 1'b1);
    default: found = 1'b0;
  endcase
endtask
