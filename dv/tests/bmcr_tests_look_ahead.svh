// in-place test of the old reference with a paced source: look_ahead_paced_switch

localparam int unsigned LookAheadRounds = 4;
localparam int unsigned LookAheadPaceCycles = 701;
localparam int unsigned LookAheadLatencyNs = 820_000;
localparam real LookAheadSettleUs = 1_500.0;
localparam real LookAheadDecisionUs = 3_000.0;

int signed look_commit_fill;
int signed look_whole_fill;
int unsigned look_decisions;
int unsigned look_in_place;
int unsigned look_differ;

// Each preparation of stream 0 as the reference leaves the commit index minus the read index
// (ahead_q, since the window of the reference is its read index) and the fill of the frame. The
// old reference then decides at its next boundary, and the decision must follow the commit
// index, as the unit specification's section Realignment and change of reference states.
`ifndef BMCR_NETLIST
always @(posedge clk) begin
  int signed floor_frames;
  int signed commit_now;
  bit rtl_in_place;
  bit by_commit;
  if (rst_n === 1'b1) begin
    if (dut.u_sched.prep_stage_q == 3'd4 && dut.u_sched.prep_sel_q == 2'd0
        && !dut.u_sched.prep_resampled_q) begin
      look_commit_fill = $signed(dut.u_sched.ahead_q);
      look_whole_fill  = $signed(dut.u_sched.fill_whole_q);
    end
    if (dut.u_sched.g_play[0].u_play.frame_q == 4'd0
        && dut.u_sched.g_play[0].u_play.idle_action == 4'd6
        && dut.u_sched.g_play[0].u_play.is_ref_q && !dut.u_sched.g_play[0].u_play.is_ref_i
        && dut.u_sched.g_play[0].u_play.state_q == StPlaying
        && !dut.u_sched.g_play[0].u_play.ramp_q) begin
      floor_frames = int'(stream_cfg[0].packet_frames) + 32;
      commit_now = $signed(dut.u_sched.g_play[0].u_play.pub_i.commit_index
          - dut.u_sched.g_play[0].u_play.pos_q[PosW-1:PosFracW]);
      rtl_in_place = dut.u_sched.g_play[0].u_play.look_ahead_i;
      by_commit = look_commit_fill > floor_frames;
      look_decisions++;
      if (rtl_in_place) look_in_place++;
      note($sformatf(
           "old reference decides: %s, commit - i %0d and whole - i %0d at its last preparation, commit - i %0d now",
           rtl_in_place ? "in place" : "ramp and restart",
           look_commit_fill,
           look_whole_fill,
           commit_now
           ));
      if (rtl_in_place != by_commit) look_differ++;
      check(rtl_in_place == by_commit, $sformatf(
            "old reference %s with %0d samples between read index and commit index, %0d needed for in place",
            rtl_in_place ? "goes on in place" : "ramps down and restarts",
            look_commit_fill,
            floor_frames + 1
            ));
    end
  end
end
`endif

function automatic bmcr_stream_state_e state_of(int unsigned s);
`ifndef BMCR_NETLIST
  return dut.u_sched.state[s];
`else
  return StDisabled;
`endif
endfunction

task automatic look_ahead_wait_state(int unsigned s, bmcr_stream_state_e state, real limit_us,
                                     string what);
  realtime deadline;
  deadline = $realtime + limit_us * 1000.0 * SimPerLocalNs;
  while (state_of(s) != state && $realtime < deadline) wait_us(10.0);
  check(state_of(s) == state, $sformatf("stream %0d not %s %s", s, state.name(), what));
endtask

// Stream 0 is the reference with a source that paces each packet's beats over most of the
// packet interval, and enough latency that its commit index always lies more than 32 +
// PACKET_FRAMES samples ahead of its read index. Each round moves the reference to stream 1
// and back.
task automatic test_look_ahead_paced_switch();
  realtime deadline;
  int unsigned seen;
  watchdog_cycles = 64'd40_000_000;
  timing_defaults();
  timing_reference(0, 8, 0, 96, 24, LookAheadLatencyNs);
  talker_cfg[0].payload = PayloadRandom;
  port_mode[0] = PortUnchecked;
  timing_resampled(1, 8, 1024, PayloadRandom, 0.0);
  stream_cfg[1].depth = 112;
  stream_cfg[1].fill_target = 40;
  stream_cfg[1].latency_ns = 600_000;
  port_mode[1] = PortUnchecked;
  timing_silent_rest();
  talker_cfg[0].beat_pace = LookAheadPaceCycles;
  bringup(0);
  start_talkers(1'b0);
  look_ahead_wait_state(0, StPlaying, 5_000.0, "after bring-up");
  for (int unsigned round = 0; round < LookAheadRounds; round++) begin
    wait_us(LookAheadSettleUs);
    seen = look_decisions;
    apb_write(RegCtrl, {26'd0, 2'd1, 4'd1});
    apb_write(RegCommit, 32'h10);
    deadline = $realtime + LookAheadDecisionUs * 1000.0 * SimPerLocalNs;
    while (look_decisions == seen && $realtime < deadline) wait_us(5.0);
    check(look_decisions == seen + 1, $sformatf("round %0d: old reference made no decision",
                                                  round));
    wait_us(LookAheadSettleUs);
    apb_write(RegCtrl, {26'd0, 2'd0, 4'd1});
    apb_write(RegCommit, 32'h10);
    look_ahead_wait_state(0, StPlaying, 5_000.0, $sformatf("round %0d: after the return", round));
  end
  note($sformatf("%0d decisions, %0d in place, %0d against the commit index", look_decisions,
                 look_in_place, look_differ));
  stop_talkers();
endtask

// start and fill samples of a resampled stream whose source paces its beats: paced_start_fill
localparam int unsigned OneChannelStream = 1;
localparam int unsigned OneChannelPace = 9_401;
localparam real OneChannelRunUs = 6_000.0;

bit one_channel_watch;
int unsigned one_channel_starts;
int unsigned one_channel_starts_inside;
int unsigned one_channel_samples;
int unsigned one_channel_samples_inside;
logic signed [ErrorW-1:0] one_channel_last_fill;
bmcr_stream_state_e one_channel_last_state;
bit one_channel_prep_inside;

`ifndef BMCR_NETLIST
always @(posedge clk) begin
  logic [IndexW-1:0] index;
  logic [IndexW-1:0] whole;
  logic [IndexW-1:0] commit;
  logic [PosW-1:0] position;
  logic signed [ErrorW-1:0] fill;
  longint offset;
  if (rst_n === 1'b1 && one_channel_watch) begin
    position = dut.u_sched.g_play[OneChannelStream].u_play.pos_q;
    commit = dut.u_sched.g_play[OneChannelStream].u_play.pub_i.commit_index;
    fill = dut.u_sched.g_play[OneChannelStream].u_play.fill_held_q;
    if (dut.u_sched.prep_stage_q == 3'd1 && dut.u_sched.prep_sel_q == 2'(OneChannelStream))
      one_channel_prep_inside = dut.u_sched.g_play[OneChannelStream].u_play.pub_i.writing;

    // a start takes a packet boundary at or below the commit index
    if (dut.u_sched.state[OneChannelStream] == StPlaying && one_channel_last_state != StPlaying) begin
      index = position[PosW-1:PosFracW] + IndexW'(stream_cfg[OneChannelStream].fill_target);
      one_channel_starts++;
      if (dut.u_sched.g_play[OneChannelStream].u_play.pub_i.writing) one_channel_starts_inside++;
      check((index - talker_cfg[OneChannelStream].first_index) % 6 == 0 && $signed(commit - index) >= 0,
            $sformatf("stream %0d starts at x = %0d, from index %0d, commit index %0d", OneChannelStream,
                      position[PosW-1:PosFracW], index, commit));
    end

    // every held sample is a packet boundary minus the read position of its preparation
    if (dut.u_sched.state[OneChannelStream] == StPlaying && fill != one_channel_last_fill && fill != '0) begin
      offset = longint'(fill) + longint'(position[PosW-1:PosFracW-FracW]);
      whole = IndexW'(offset >>> FracW);
      one_channel_samples++;
      if (one_channel_prep_inside) one_channel_samples_inside++;
      check((whole - talker_cfg[OneChannelStream].first_index) % 6 == 0 && $signed(commit - whole) >= 0
            && $signed(commit - whole) < 6 + 6,
            $sformatf("stream %0d fill sample %0.3f at x = %0d gives index %0d, commit index %0d",
                      OneChannelStream, real'(fill) / 65536.0, position[PosW-1:PosFracW], whole,
                      commit));
    end
    one_channel_last_fill  = fill;
    one_channel_last_state = dut.u_sched.state[OneChannelStream];
  end
end
`endif

task automatic test_paced_start_fill();
  realtime deadline;
  logic [31:0] data;
  watchdog_cycles = 64'd30_000_000;
  timing_defaults();
  timing_reference(0, 8, 0, 192, 48, 500_000);
  port_mode[0] = PortUnchecked;
  timing_resampled(OneChannelStream, 1, 1536, PayloadRandom, 0.0);
  stream_cfg[OneChannelStream].latency_ns = 600_000;
  port_mode[OneChannelStream] = PortUnchecked;
  timing_silent_rest();
  talker_cfg[OneChannelStream].beat_pace = OneChannelPace;
  bringup(0);
  one_channel_watch = 1'b1;
  start_talkers(1'b0);
  deadline = $realtime + 5_000.0 * 1000.0 * SimPerLocalNs;
  while (state_of(OneChannelStream) != StPlaying && $realtime < deadline) wait_us(10.0);
  check(state_of(OneChannelStream) == StPlaying, "paced stream never starts");
  wait_us(OneChannelRunUs);
  apb_read(stream_reg(OneChannelStream, RegFill), data);
  note($sformatf("paced stream: %0d starts (%0d inside writes), %0d samples (%0d prepared inside writes), FILL %0.3f",
                 one_channel_starts, one_channel_starts_inside, one_channel_samples, one_channel_samples_inside,
                 real'($signed(data)) / 65536.0));
  check(one_channel_samples > 20, "too few fill samples");
  stop_talkers();
endtask

task automatic tests_look_ahead_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "look_ahead_paced_switch": test_look_ahead_paced_switch();
    "paced_start_fill": test_paced_start_fill();
    default: found = 1'b0;
  endcase
endtask
