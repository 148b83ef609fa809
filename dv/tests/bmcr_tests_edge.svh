// fill sampling across the arrival of a packet: fill_edge_sweep, fill_edge_sweep_96k

localparam int unsigned EdgeStream = 1;
localparam int unsigned EdgePacketFrames = 6;
localparam int unsigned EdgeTarget = 64;
localparam int unsigned EdgeSettlePackets = 24;
localparam real EdgeFineFromNs = -300.0;
localparam real EdgeFineStepNs = 25.0;
localparam int unsigned EdgeFineSteps = 16;
localparam real EdgeCoarseStepNs = 250.0;
localparam int unsigned EdgeCoarseSteps = 82;
localparam int unsigned EdgeSweepSteps = EdgeFineSteps + EdgeCoarseSteps;
localparam real EdgeSynthPpm = 60.0;
localparam real EdgeFillSpread = 0.05;
localparam int unsigned EdgeSampleGroups = 2;
localparam longint EdgeRatioMin = 64'd16_384;

// word-clock edge times, recorded while a sweep runs
realtime edge_wclk_times[$];
bit edge_wclk_record = 1'b0;

always @(posedge wclk) begin
  if (edge_wclk_record) edge_wclk_times.push_back($realtime);
end

// A resampled stream of 6-frame packets, with as many channels as its rate allows (16 at 48 kHz,
// 8 at 96 kHz), whose timestamps stay on their nominal grid. The arrival of the packets is swept
// over one word-clock period, from 300 ns before an edge in steps of 25 ns and on from 100 ns after
// it in steps of 250 ns, so that the writes of some packets straddle the preparation of a group at
// many cycle offsets. The fill loop has no trim range and the synthesizer keeps its rate.
//
// Every packet must give exactly one held sample, taken after its last commit move and within
// two word-clock periods of it, and every measurement record must carry the held sample of the
// latest packet or of the one before. The held samples are logged only when their value changes,
// so the word clock runs 60 ppm fast. x then advances by a ratio off one, and two whole samples
// five to seven frames apart differ in the fraction. RATIO is read before every packet to confirm
// this, because with a ratio of exactly one two equal samples would look like a missing one.
//
// A sweep over a whole period crosses the start of a group's preparation once, where the sample
// moves one group later and FILL drops by the frames of a group. Each FILL read is therefore
// compared with one level after adding back the frames of the groups between the packet's edge
// and its sample. At 96 kHz with 8 channels the port FIFO holds the second frame of a group back
// by about half a period, so a packet completed after the first frame was prepared is sampled by
// the second, one sample lower, and a level one sample below is also accepted.
task automatic test_fill_edge_sweep(string what, bmcr_rate_e rate);
  logic [IndexW-1:0] start;
  logic [63:0] base_ns;
  logic [31:0] data;
  logic [31:0] fill_read[];
  logic [31:0] whole[];
  logic [31:0] value;
  realtime sent_at[];
  realtime edge_at[];
  realtime window_end;
  realtime first_move;
  realtime last_move;
  realtime sample_at;
  realtime send_at;
  real frame_ns;
  real period_sim;
  real period_ns;
  real offset_ns;
  real delay_ns;
  real corrected[$];
  real sorted[$];
  real level;
  real low;
  real high;
  real max_delay;
  real min_delay;
  longint ratio;
  longint ratio_low;
  int unsigned group_frames;
  int unsigned edges_per_packet;
  int unsigned first_edge;
  int unsigned settle;
  int unsigned packets;
  int unsigned channels;
  int unsigned moves;
  int unsigned samples;
  int unsigned groups_late;
  int unsigned late_packets;
  int unsigned lower_frames;
  int unsigned records;
  int unsigned packet;
  bit matched;

  group_frames = rate_hz(rate) / 48_000;
  edges_per_packet = EdgePacketFrames / group_frames;
  channels = 16 / group_frames;
  settle = EdgeSettlePackets * group_frames;
  packets = settle + EdgeSweepSteps;
  fill_read = new[packets];
  whole = new[packets];
  sent_at = new[packets];
  edge_at = new[packets];
  frame_ns = 1.0e9 / real'(rate_hz(rate));
  watchdog_cycles = 64'd4_000_000 + 64'(packets) * 64'(edges_per_packet) * 64'd8_200;
  global_cfg.fill_limit = 32'd0;
  stream_cfg[EdgeStream] = stream_on(channels, rate, 0, 192, EdgeTarget, EdgePacketFrames, 250_000);
  for (int unsigned s = 0; s < NumStreams; s++)
    port_mode[s] = s == EdgeStream ? PortUnchecked : PortSilent;

  // word clock held fast
  synth_follow = 1'b0;
  synth_set_ppm(EdgeSynthPpm);
  bringup(0);
  clear_events();
  bmcr_loops_mon_pkg::clear();
  start = 32'(rng.next());
  base_ns = local_ns_now();
  ratio_low = 64'h7fff_ffff_ffff_ffff;

  // edge times for the whole run
  edge_wclk_times.delete();
  edge_wclk_record = 1'b1;
  wait (edge_wclk_times.size() >= 2);
  first_edge = edge_wclk_times.size() - 1;
  period_ns  = bclk_period_ns() * real'(BitsPerPeriod);

  // each packet timed from the edge before its own, half a period late while settling
  for (packet = 0; packet < packets; packet++) begin
    if (packet < settle) offset_ns = period_ns / 2.0;
    else if (packet < settle + EdgeFineSteps)
      offset_ns = EdgeFineFromNs + EdgeFineStepNs * real'(packet - settle);
    else
      offset_ns = EdgeFineFromNs + EdgeFineStepNs * real'(EdgeFineSteps) +
          EdgeCoarseStepNs * real'(packet - settle - EdgeFineSteps);
    wait (edge_wclk_times.size() > first_edge + packet * edges_per_packet);
    send_at = edge_wclk_times[first_edge+packet*edges_per_packet] +
        (period_ns + offset_ns) * SimPerLocalNs;
    if (send_at > $realtime) #(send_at - $realtime);

    // FILL and RATIO as the previous packet left them
    if (packet > settle) begin
      apb_read(stream_reg(EdgeStream, RegFill), fill_read[packet-1]);
      apb_read(stream_reg(EdgeStream, RegRatio), data);
      ratio = longint'($signed(data));
      if (ratio < 0) ratio = -ratio;
      if (ratio < ratio_low) ratio_low = ratio;
    end

    sent_at[packet] = $realtime;
    errors_send(errors_packet(
                EdgeStream,
                start + IndexW'(packet * EdgePacketFrames),
                EdgePacketFrames,
                channels,
                base_ns + 64'($rtoi(
                    real'(packet * EdgePacketFrames) * frame_ns))
                ));
  end
  repeat (edges_per_packet) @(posedge wclk);
  apb_read(stream_reg(EdgeStream, RegFill), fill_read[packets-1]);
  window_end = $realtime;
  for (packet = 0; packet < packets; packet++)
    edge_at[packet] = edge_wclk_times[first_edge+1+packet*edges_per_packet];

  errors_expect_state(EdgeStream, StPlaying, "after the sweep");
  expect_events(EdgeStream, '0, 32'd1 << EvUnderrun, "after the sweep");
  note($sformatf("%s: smallest RATIO magnitude %0d", what, ratio_low));
  check(
      ratio_low >= EdgeRatioMin, $sformatf(
      "%s: RATIO magnitude fell to %0d, too close to one to tell two samples apart", what, ratio_low
      ));

  // the held sample before the sweep
  whole[settle-1] = '0;
  foreach (bmcr_loops_mon_pkg::held_fills[EdgeStream][i])
    if (bmcr_loops_mon_pkg::held_fills[EdgeStream][i].at < sent_at[settle])
      whole[settle-1] = bmcr_loops_mon_pkg::held_fills[EdgeStream][i].value;

  // one sample per packet, after its last commit move
  period_sim = edge_wclk_times[edge_wclk_times.size()-1] - edge_wclk_times[edge_wclk_times.size()-2];
  max_delay = -1.0e9;
  min_delay = 1.0e9;
  late_packets = 0;
  for (packet = settle; packet < packets; packet++) begin
    realtime next_sent;
    offset_ns = (sent_at[packet] - edge_at[packet]) / SimPerLocalNs;
    next_sent = packet + 1 < packets ? sent_at[packet+1] : window_end;
    moves = 0;
    foreach (bmcr_loops_mon_pkg::commit_moves[EdgeStream][i]) begin
      realtime at;
      at = bmcr_loops_mon_pkg::commit_moves[EdgeStream][i];
      if (at < sent_at[packet] || at >= next_sent) continue;
      if (moves == 0) first_move = at;
      last_move = at;
      moves++;
    end
    samples = 0;
    foreach (bmcr_loops_mon_pkg::held_fills[EdgeStream][i]) begin
      realtime at;
      at = bmcr_loops_mon_pkg::held_fills[EdgeStream][i].at;
      if (at < sent_at[packet] || at >= next_sent) continue;
      value = bmcr_loops_mon_pkg::held_fills[EdgeStream][i].value;
      if (samples == 0) sample_at = at;
      samples++;
      if (moves > 0 && at < last_move)
        fail($sformatf(
             "%s: packet %0d sent %0.1f ns after the edge, sample %0.4f at %0t before its last commit move at %0t (first at %0t)",
             what,
             packet,
             offset_ns,
             real'($signed(
                 value
             )) / 65536.0,
             at,
             last_move,
             first_move
             ));
    end
    whole[packet] = value;
    check(moves > 0, $sformatf("%s: packet %0d moved no commit index", what, packet));
    check(samples == 1, $sformatf(
          "%s: packet %0d sent %0.1f ns after the edge gave %0d held samples, expected one",
          what,
          packet,
          offset_ns,
          samples
          ));
    if (moves == 0 || samples == 0) continue;

    // the last sample counts, within two periods of the last commit move
    foreach (bmcr_loops_mon_pkg::held_fills[EdgeStream][i]) begin
      if (bmcr_loops_mon_pkg::held_fills[EdgeStream][i].at >= sent_at[packet] &&
          bmcr_loops_mon_pkg::held_fills[EdgeStream][i].at < next_sent)
        sample_at = bmcr_loops_mon_pkg::held_fills[EdgeStream][i].at;
    end
    delay_ns = (sample_at - last_move) / SimPerLocalNs;
    if (delay_ns > max_delay) max_delay = delay_ns;
    if (delay_ns < min_delay) min_delay = delay_ns;
    check(delay_ns >= 0.0 && delay_ns <= real'(EdgeSampleGroups) * period_sim / SimPerLocalNs,
          $sformatf(
          "%s: packet %0d sent %0.1f ns after the edge sampled %0.1f ns after its last commit move",
          what,
          packet,
          offset_ns,
          delay_ns
          ));

    // FILL shows the held sample
    check(fill_read[packet] === whole[packet], $sformatf(
          "%s: FILL 0x%08h after packet %0d, held sample 0x%08h",
          what,
          fill_read[packet],
          packet,
          whole[packet]
          ));

    // level with the groups between the packet's edge and its sample added back
    groups_late = sample_at > edge_at[packet] ? $rtoi((sample_at - edge_at[packet]) / period_sim) :
        0;
    if (groups_late > 1) late_packets++;
    corrected.push_back(real'($signed(whole[packet]
                        )) / 65536.0 + real'(groups_late * group_frames));
  end
  note($sformatf(
       "%s: samples %0.1f to %0.1f ns after the last commit move, %0d packets sampled in the second group after their edge",
       what,
       min_delay,
       max_delay,
       late_packets
       ));

  // one level, or at 96 kHz one sample below it
  sorted = corrected;
  sorted.sort();
  if (sorted.size() > 0) begin
    level = sorted[sorted.size()/2];
    low   = sorted[0];
    high  = sorted[sorted.size()-1];
    note($sformatf(
         "%s: %0d FILL levels from %0.4f to %0.4f, median %0.4f",
         what,
         sorted.size(),
         low,
         high,
         level
         ));
    lower_frames = 0;
    foreach (corrected[i]) begin
      matched = 1'b0;
      for (int unsigned m = 0; m < group_frames; m++) begin
        if (timing_abs(corrected[i] - level + real'(m)) <= EdgeFillSpread) begin
          matched = 1'b1;
          if (m > 0) lower_frames++;
        end
      end
      check(matched, $sformatf(
            "%s: packet %0d sent %0.1f ns after the edge holds a fill of %0.4f with its groups added back, level %0.4f",
            what,
            settle + i,
            (sent_at[settle+i] - edge_at[settle+i]) / SimPerLocalNs,
            corrected[i],
            level
            ));
    end
    if (group_frames > 1)
      note($sformatf("%s: %0d packets sampled by the second frame of a group", what, lower_frames));
    check(timing_abs(real'($signed(whole[settle])) / 65536.0 - real'(EdgeTarget)
          ) <= real'(EdgePacketFrames), $sformatf(
          "%s: FILL %0.4f at the start of the sweep, target %0d",
          what,
          real'($signed(
              whole[settle]
          )) / 65536.0,
          EdgeTarget
          ));
  end

  // every record carries the whole sample of the latest packet or of the one before
  records = 0;
  foreach (bmcr_loops_mon_pkg::rate_records[i]) begin
    realtime at;
    at = bmcr_loops_mon_pkg::rate_records[i].at;
    if (bmcr_loops_mon_pkg::rate_records[i].meas.stream != StreamW'(EdgeStream)) continue;
    if (at < sent_at[settle] || at >= window_end) continue;
    packet = settle;
    while (packet + 1 < packets && sent_at[packet+1] <= at) packet++;
    value = bmcr_loops_mon_pkg::rate_records[i].meas.fill;
    records++;
    check(value === whole[packet] || value === whole[packet-1], $sformatf(
          "%s: measurement at %0t carries a fill of %0.6f, packet %0d (sent %0.1f ns after the edge) gave %0.6f and the one before %0.6f",
          what,
          at,
          real'($signed(
              value
          )) / 65536.0,
          packet,
          (sent_at[packet] - edge_at[packet]) / SimPerLocalNs,
          real'($signed(
              whole[packet]
          )) / 65536.0,
          real'($signed(
              whole[packet-1]
          )) / 65536.0
          ));
  end
  edge_wclk_record = 1'b0;
  note($sformatf("%s: %0d measurements compared with the held samples", what, records));
  check(records >= EdgeSweepSteps - 3, $sformatf(
        "%s: only %0d measurements during the sweep", what, records));
endtask

task automatic tests_edge_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "fill_edge_sweep": test_fill_edge_sweep("fill_edge_sweep", Rate48k);
    "fill_edge_sweep_96k": test_fill_edge_sweep("fill_edge_sweep_96k", Rate96k);
    default: found = 1'b0;
  endcase
endtask
