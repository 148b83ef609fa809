module bmcr_ingress
  import bmcr_pkg::*;
#(
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg,
    parameter type axis_req_t = bmcr_axis_req_t,
    parameter type axis_rsp_t = bmcr_axis_rsp_t
) (
    input  logic                               clk_i,
    // tready is gated by the reset so that a beat in the first cycle after it is taken
    // verilator lint_off SYNCASYNCNET
    input  logic                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  axis_req_t                          axis_req_i,
    output axis_rsp_t                          axis_rsp_o,
    input  logic              [       NsW-1:0] now_ns_i,
    input  logic                               step_i,
    input  bmcr_global_ctl_t                   global_ctl_i,
    input  bmcr_stream_ctl_t                   stream_ctl_i   [NumStreams],
    input  logic              [NumStreams-1:0] restart_i,
    input  bmcr_play_pub_t                     play_i         [NumStreams],
    output bmcr_ingress_pub_t                  pub_o          [NumStreams],
    output logic              [NumStreams-1:0] resync_o,
    output logic                               jb_wr_valid_o,
    output bmcr_jb_wr_t                        jb_wr_o,
    input  logic                               jb_wr_ready_i,
    output logic              [NumStreams-1:0] ts_head_valid_o,
    output bmcr_ts_entry_t                     ts_head_o      [NumStreams],
    input  logic              [NumStreams-1:0] ts_pop_i,
    output bmcr_ingress_evt_t                  evt_o          [NumStreams]
);

  localparam int unsigned BeatDepth = 8;
  localparam int unsigned PresW = 32;
  localparam int unsigned WideW = IndexW + 1;
  localparam int unsigned SumW = IndexW + 2;
  localparam int unsigned ReadLead = HistoryTaps - MuteShift;

  typedef struct packed {
    logic [SampleW-1:0] sample;
    logic last;
  } beat_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [IndexW-1:0] first_index;
    logic [PresW-1:0] time_diff;
    logic [DueW-1:0] arrival_ns;
  } header_t;

  // the ring of the packet in progress
  typedef struct packed {
    logic [ChanW-1:0] channels;
    logic [BufAddrW-1:0] base;
    logic [SlotW-1:0] depth;
  } ring_cfg_t;

  // the published state of a stream, less the flag of the packet being written
  typedef struct packed {
    logic active;
    logic [IndexW-1:0] commit_index;
    logic [SlotW-1:0] commit_slot;
    logic [IndexW-1:0] first_valid;
    logic gap_valid;
    logic [IndexW-1:0] gap_start;
    logic [IndexW-1:0] gap_end;
  } stream_state_t;

  typedef enum logic [2:0] {
    PktIdle,
    PktLoad,
    PktDecide,
    PktSettle,
    PktFill,
    PktData,
    PktDrop,
    PktClose
  } pkt_state_e;

  typedef enum logic [2:0] {
    OutDisabled,
    OutLate,
    OutStart,
    OutResync,
    OutStale,
    OutOverrun,
    OutGap,
    OutAccept
  } outcome_e;

  // holding fifos
  beat_t beat_in;
  beat_t beat_head;
  header_t header_in;
  header_t header_q;
  logic beat_full;
  logic beat_valid;
  logic beat_pop;
  logic header_valid_q;
  logic header_fresh_q;
  logic header_push;
  logic header_take;
  logic header_pop;
  logic tready;
  logic beat_accept;
  logic in_packet_q;

  // stream state
  stream_state_t stream_state_q[NumStreams];
  logic [NumStreams-1:0] restart_pending_q;
  logic [NumStreams-1:0] play_mask_q;
  logic [NumStreams-1:0] locked;
  logic [NumStreams-1:0] restart_apply;
  logic [NumStreams-1:0] ts_flush;
  logic [NumStreams-1:0] play_valid;
  logic resync_q;
  bmcr_ingress_evt_t evt_q;
  logic [StreamW-1:0] evt_stream_q;

  // packet state
  pkt_state_e state_q;
  logic [StreamW-1:0] stream_q;
  ring_cfg_t ring_q;
  logic enable_q;
  logic stream_active_q;
  logic play_valid_q;
  stream_state_t current;
  bmcr_play_pub_t current_play;
  logic [ChanW-1:0] last_channel;
  logic [TsIndexW-1:0] ts_index_q;
  logic [DueW-1:0] due_q;
  logic late_by_time_q;
  logic [1:0] settle_q;
  logic far_q;
  logic index_behind_q;
  logic index_equal_q;
  logic horizon_behind_q;
  logic first_overrun_q;
  logic ramp_passed_q;
  logic accepted_q;
  logic check_beats_q;
  outcome_e outcome;
  logic deciding;
  logic anchor;
  logic gap_merge;
  logic [IndexW-1:0] index_diff;

  // write stage
  logic wr_valid_q;
  bmcr_jb_wr_t wr_q;
  logic wr_frame_end_q;
  logic wr_first_frame_q;
  logic [IndexW-1:0] wr_index_q;
  logic [SlotW-1:0] wr_slot_q;
  logic [BufAddrW-1:0] chan_addr_q;
  logic [ChanW-1:0] channel_q;
  logic fill_pending;
  logic fill_final;
  logic frame_zero_q;
  logic cut_q;
  logic first_committed_q;
  logic [SlotW-1:0] lead;
  logic frame_open;
  logic lead_full;
  logic room_check_q;
  logic room_one_q;
  logic room_two_q;
  logic advanced_q;
  logic writing_q;
  logic first_packet_q;
  logic [IndexW-1:0] whole_base_q;
  logic writes_done;
  logic grant;
  logic slot_free;
  logic frame_start;
  logic frame_last;
  logic room_ok;
  logic fill_load;
  logic data_beat;
  logic data_cut;
  logic data_load;
  logic drop_pop;
  logic beat_last;
  logic write_load;
  logic frame_advance;
  logic commit_step;
  logic [SlotW-1:0] wr_slot_next;
  logic wr_slot_wrap;
  logic ts_push;
  logic ts_push_ready;
  bmcr_ts_entry_t ts_entry;
  bmcr_ingress_evt_t packet_evt;

  // input side
  // the next packet's first beat waits for the header register
  assign tready = rst_ni && !beat_full && (in_packet_q || !header_valid_q);
  assign beat_accept = axis_req_i.tvalid && tready;

  always_comb begin
    axis_rsp_o = '0;
    axis_rsp_o.tready = tready;
  end

  assign beat_in.sample = axis_req_i.tdata[SampleW-1:0];
  assign beat_in.last = axis_req_i.tlast;
  assign header_in.stream = axis_req_i.tuser.stream;
  assign header_in.first_index = axis_req_i.tuser.first_index;
  assign header_in.time_diff = axis_req_i.tuser.pres_time;
  assign header_in.arrival_ns = now_ns_i[DueW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (beat_accept) begin
      in_packet_q <= !axis_req_i.tlast;
    end
  end

  bmcr_ingress_fifo #(
      .EntryT(beat_t),
      .Depth (BeatDepth)
  ) u_beat_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (beat_accept),
      .data_i (beat_in),
      .full_o (beat_full),
      .pop_i  (beat_pop),
      .valid_o(beat_valid),
      .data_o (beat_head)
  );

  // the header stays until the packet is decided, so the checks read it in place
  assign header_push = beat_accept && !in_packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_valid_q <= 1'b0;
      header_fresh_q <= 1'b0;
    end else begin
      header_fresh_q <= header_push;
      if (header_push) begin
        header_valid_q <= 1'b1;
      end else if (header_pop) begin
        header_valid_q <= 1'b0;
      end
    end
  end

  // the presentation time becomes its difference to the arrival in the cycle after
  // the push, to keep the subtractor off the input ports
  always_ff @(posedge clk_i) begin
    if (header_push) begin
      header_q <= header_in;
    end else if (header_fresh_q) begin
      header_q.time_diff <= header_q.time_diff - header_q.arrival_ns[PresW-1:0];
    end
  end

  // restarts wait for the packet boundary. the active configuration changes with
  // the restart pulse, so a restart that meets the take of a packet applies at
  // once and the packet starts the stream under the new configuration
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream_view
    assign locked[s] = (state_q != PktIdle) && (stream_q == StreamW'(s));
    assign restart_apply[s] = (restart_pending_q[s] || restart_i[s]) && !locked[s];
    assign ts_flush[s] = step_i || restart_apply[s] || (anchor && (stream_q == StreamW'(s)));
    // after a start or resynchronization the published tail still belongs to the old
    // anchor, so it is ignored until the scheduler has dropped play valid once
    assign play_valid[s] = play_i[s].valid && !play_mask_q[s];
  end

  // packet sequence
  assign header_take = (state_q == PktIdle) && header_valid_q && !header_fresh_q;
  assign deciding = (state_q == PktDecide);
  assign header_pop = deciding;
  assign anchor = deciding && ((outcome == OutStart) || (outcome == OutResync));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PktIdle;
    end else begin
      unique case (state_q)
        PktIdle: begin
          if (header_take) begin
            state_q <= PktLoad;
          end
        end
        PktLoad: state_q <= PktDecide;
        PktDecide: begin
          unique case (outcome)
            OutStart, OutResync, OutGap, OutAccept: state_q <= PktSettle;
            default: state_q <= PktDrop;
          endcase
        end
        PktSettle: begin
          if (settle_q == '0) begin
            state_q <= fill_pending ? PktFill : PktData;
          end
        end
        PktFill: begin
          if (fill_load && frame_last && fill_final) begin
            state_q <= PktData;
          end
        end
        PktData: begin
          if (beat_last) begin
            state_q <= PktClose;
          end
        end
        PktDrop: begin
          if (beat_last) begin
            state_q <= PktIdle;
          end
        end
        PktClose: begin
          if (!wr_valid_q && (!ts_push || ts_push_ready)) begin
            state_q <= PktIdle;
          end
        end
        default: state_q <= PktIdle;
      endcase
    end
  end

  // take: stream, ring and time sum of the packet, from the active configuration
  bmcr_stream_ctl_t take_ctl;
  logic signed [WideW-1:0] time_offset;

  assign take_ctl = stream_ctl_i[header_q.stream];

  // the offset to local time lies in (-2^31, 2^31], so an exact tie extends to the later value
  assign time_offset = {
    header_q.time_diff[PresW-1] && (header_q.time_diff[PresW-2:0] != '0), header_q.time_diff
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
      enable_q <= 1'b0;
    end else if (header_take) begin
      stream_q <= header_q.stream;
      enable_q <= global_ctl_i.enable && take_ctl.enable && (take_ctl.channels != '0) &&
          (take_ctl.depth != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_take) begin
      ring_q.channels <= take_ctl.channels;
      ring_q.base <= take_ctl.base;
      ring_q.depth <= take_ctl.depth;
      due_q <= DueW'(SumW'(time_offset) + signed'(SumW'(take_ctl.latency_ns)));
    end else if (state_q == PktLoad) begin
      due_q <= header_q.arrival_ns + due_q;
    end
  end

  // load: the stream's indices against the packet's first index and the playout
  logic signed [WideW-1:0] depth_wide;
  logic signed [WideW-1:0] index_wide;
  logic [IndexW-1:0] tail_diff;
  logic signed [WideW-1:0] tail_wide;
  logic [IndexW-1:0] room_diff;
  logic signed [WideW-1:0] room_wide;
  logic [IndexW-1:0] horizon_diff;
  logic [IndexW-1:0] ramp_diff;

  assign current = stream_state_q[stream_q];
  assign current_play = play_i[stream_q];

  // the commit index, gap end and tail of the packet's stream, one cycle old, to
  // keep the stream select out of the index comparisons. the tail is only used
  // with the play valid of its own cycle
  logic [StreamW-1:0] view_stream;
  logic tail_valid_view_q;
  logic [IndexW-1:0] commit_view_q;
  logic [IndexW-1:0] tail_view_q;
  logic [IndexW-1:0] gap_end_view_q;

  assign view_stream = header_take ? header_q.stream : stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_view_q <= 1'b0;
    end else begin
      tail_valid_view_q <= play_valid[view_stream];
    end
  end

  always_ff @(posedge clk_i) begin
    commit_view_q <= stream_state_q[view_stream].commit_index;
    tail_view_q <= play_i[view_stream].tail;
    gap_end_view_q <= stream_state_q[view_stream].gap_end;
  end

  assign depth_wide = signed'(WideW'(ring_q.depth));
  assign index_diff = header_q.first_index - commit_view_q;
  assign index_wide = WideW'(signed'(index_diff));
  assign horizon_diff = header_q.first_index - current_play.horizon;
  assign ramp_diff = tail_view_q - gap_end_view_q;

  assign tail_diff = header_q.first_index - tail_view_q;
  assign tail_wide = WideW'(signed'(tail_diff));
  assign room_diff = wr_index_q - tail_view_q;
  assign room_wide = WideW'(signed'(room_diff));

  // the flags run free and are read in the decision, the cycle after the load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      play_valid_q <= 1'b0;
      far_q <= 1'b0;
      index_behind_q <= 1'b0;
      index_equal_q <= 1'b0;
      horizon_behind_q <= 1'b0;
      first_overrun_q <= 1'b0;
      late_by_time_q <= 1'b0;
      ramp_passed_q <= 1'b0;
    end else begin
      stream_active_q <= current.active;
      play_valid_q <= play_valid[stream_q];
      late_by_time_q <= due_q[SumW-1] || (due_q[SumW-1:0] == '0);
      far_q <= ((index_wide + depth_wide) < 0) || ((index_wide - depth_wide) >= 0);
      index_behind_q <= index_diff[IndexW-1];
      index_equal_q <= (index_diff == '0);
      horizon_behind_q <= horizon_diff[IndexW-1] || (horizon_diff == '0);
      first_overrun_q <= tail_valid_view_q && ((tail_wide - depth_wide) >= 0);
      // the read position is the tail plus 31, so it has passed the end of the
      // recorded gap's ramp once tail - gap_end >= 24 - 31
      ramp_passed_q <= tail_valid_view_q && (signed'(ramp_diff) >= -signed'(IndexW'(ReadLead)));
    end
  end

  // decision
  always_comb begin
    if (!enable_q) begin
      outcome = OutDisabled;
    end else if (late_by_time_q) begin
      outcome = OutLate;
    end else if (!stream_active_q) begin
      outcome = OutStart;
    end else if (far_q) begin
      outcome = OutResync;
    end else if (index_behind_q && play_valid_q && horizon_behind_q) begin
      outcome = OutLate;
    end else if (index_behind_q) begin
      outcome = OutStale;
    end else if (first_overrun_q) begin
      outcome = OutOverrun;
    end else if (!index_equal_q) begin
      outcome = OutGap;
    end else begin
      outcome = OutAccept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
      check_beats_q <= 1'b0;
      settle_q <= '0;
    end else if (state_q == PktSettle) begin
      settle_q <= settle_q - 1'b1;
    end else if (deciding) begin
      settle_q <= anchor ? 2'd2 : 2'd0;
      accepted_q <= outcome inside {OutStart, OutResync, OutGap, OutAccept};
      check_beats_q <= (outcome != OutDisabled);
    end
  end

  always_ff @(posedge clk_i) begin
    if (deciding) begin
      ts_index_q <= header_q.first_index[TsIndexW-1:0];
    end
  end

  // the room is tested only while the tail it came from is valid, so that the newest
  // frames overwrite the oldest while the playout aligns
  assign room_ok = !room_check_q || (advanced_q ? room_two_q : room_one_q);

  // overrun room of the frame at wr_index, one cycle behind the index and two behind
  // the tail, so a packet waits one cycle after its decision for the new index and
  // three after a start or resynchronization for the new tail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_check_q <= 1'b0;
      room_one_q   <= 1'b0;
      room_two_q   <= 1'b0;
      advanced_q   <= 1'b0;
    end else begin
      room_check_q <= tail_valid_view_q;
      room_one_q   <= (room_wide - depth_wide) < 0;
      room_two_q   <= (room_wide - depth_wide) < -1;
      advanced_q   <= frame_advance;
    end
  end

  // feeding the write register
  assign last_channel = ring_q.channels - 1'b1;
  assign grant = wr_valid_q && jb_wr_ready_i;
  assign slot_free = !wr_valid_q || grant;
  assign frame_start = (channel_q == '0);
  assign frame_last = (channel_q == last_channel);
  assign fill_load = (state_q == PktFill) && slot_free;
  assign data_beat = (state_q == PktData) && beat_valid;
  assign data_cut = data_beat && (cut_q || (frame_start && !room_ok));
  assign data_load = data_beat && !data_cut && slot_free;
  assign drop_pop = (state_q == PktDrop) && beat_valid;
  assign beat_pop = data_cut || data_load || drop_pop;
  assign beat_last = beat_pop && beat_head.last;
  assign write_load = fill_load || data_load;
  assign frame_advance = write_load && frame_last;
  assign frame_open = write_load && frame_start;
  // frames from the first valid index to the one being written; a full ring makes
  // the frame opened next reuse the slot of the first valid index
  assign lead = SlotW'(wr_index_q - current.first_valid);
  assign lead_full = (lead == ring_q.depth);
  // a gap fills up to the packet's first index, which is less than D ahead
  assign fill_pending = (wr_index_q[SlotW-1:0] != ts_index_q[SlotW-1:0]);
  assign fill_final = ((wr_index_q[SlotW-1:0] + 1'b1) == ts_index_q[SlotW-1:0]);
  assign commit_step = grant && wr_frame_end_q;
  assign wr_slot_next = wr_slot_q + 1'b1;
  assign wr_slot_wrap = (wr_slot_next == ring_q.depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_q <= '0;
      wr_frame_end_q <= 1'b0;
      wr_first_frame_q <= 1'b0;
    end else if (slot_free) begin
      wr_valid_q <= write_load;
      if (write_load) begin
        wr_q.addr <= chan_addr_q;
        wr_q.data <= fill_load ? '0 : beat_head.sample;
        wr_q.fill <= fill_load;
        wr_frame_end_q <= frame_last;
        wr_first_frame_q <= data_load && frame_zero_q;
      end
    end
  end

  logic [SlotW-1:0] start_slot;
  logic [BufAddrW-1:0] start_addr;
  logic [BufAddrW-1:0] next_frame_addr;

  assign start_slot = anchor ? '0 : current.commit_slot;
  assign start_addr = ring_q.base + BufAddrW'(start_slot);
  // channel 0 of the next frame
  assign next_frame_addr = ring_q.base + BufAddrW'(wr_slot_wrap ? '0 : wr_slot_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_index_q <= '0;
      wr_slot_q <= '0;
      chan_addr_q <= '0;
      channel_q <= '0;
      frame_zero_q <= 1'b0;
      cut_q <= 1'b0;
      first_committed_q <= 1'b0;
    end else if (deciding) begin
      wr_index_q <= anchor ? header_q.first_index : commit_view_q;
      wr_slot_q <= start_slot;
      chan_addr_q <= start_addr;
      channel_q <= '0;
      frame_zero_q <= 1'b1;
      cut_q <= 1'b0;
      first_committed_q <= 1'b0;
    end else begin
      if (write_load) begin
        if (frame_last) begin
          wr_index_q  <= wr_index_q + 1'b1;
          wr_slot_q   <= wr_slot_wrap ? '0 : wr_slot_next;
          chan_addr_q <= next_frame_addr;
        end else begin
          chan_addr_q <= chan_addr_q + BufAddrW'(ring_q.depth);
        end
      end
      if (fill_load || beat_pop) begin
        channel_q <= frame_last ? '0 : channel_q + 1'b1;
      end
      if (data_load && frame_last) begin
        frame_zero_q <= 1'b0;
      end
      if (data_cut) begin
        cut_q <= 1'b1;
      end
      if (commit_step && wr_first_frame_q) begin
        first_committed_q <= 1'b1;
      end
    end
  end

  // packet being written, from its first write until its last write is granted, which is the
  // cycle before its commit index takes its final value. a start or resynchronization sets the
  // commit index at the decision, so the flag rises there for those packets
  assign writes_done = (cut_q || !(state_q inside {PktSettle, PktFill, PktData})) &&
      (!wr_valid_q || grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q <= 1'b0;
    end else if (write_load || anchor) begin
      writing_q <= 1'b1;
    end else if (writes_done) begin
      writing_q <= 1'b0;
    end
  end

  // commit index after the latest whole packet, which is the one at the packet's decision. the
  // packet of a start or resynchronization brings the first whole packet of the stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_packet_q <= 1'b0;
      whole_base_q   <= '0;
    end else begin
      if (anchor) begin
        first_packet_q <= 1'b1;
      end else if (writes_done) begin
        first_packet_q <= 1'b0;
      end
      if (deciding) begin
        whole_base_q <= anchor ? header_q.first_index : commit_view_q;
      end
    end
  end

  assign jb_wr_valid_o = wr_valid_q;
  assign jb_wr_o = wr_q;

  // events of the current packet
  always_comb begin
    packet_evt = '0;
    if (deciding) begin
      packet_evt.late = (outcome == OutLate);
      packet_evt.missing = (outcome == OutGap);
      packet_evt.discont = (outcome == OutResync) || (outcome == OutStale);
      packet_evt.malformed = (outcome == OutDisabled);
      packet_evt.overrun = (outcome == OutOverrun);
    end
    if (data_cut && !cut_q) begin
      packet_evt.overrun = 1'b1;
    end
    if (beat_last && !frame_last && check_beats_q) begin
      packet_evt.malformed = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
      evt_stream_q <= '0;
      resync_q <= 1'b0;
    end else begin
      evt_q <= packet_evt;
      evt_stream_q <= stream_q;
      resync_q <= anchor;
    end
  end

  // per-stream state, written from the packet datapath only
  // a gap met before the playout is through the recorded gap's ramp extends the record
  logic [IndexW-1:0] index_wdata;
  logic [IndexW-1:0] first_valid_wdata;
  logic [SlotW-1:0] slot_wdata;
  logic gap_record;
  logic gap_retire;

  assign gap_merge = current.gap_valid && !ramp_passed_q;
  assign gap_record = deciding && (outcome == OutGap);
  assign gap_retire = deciding && ramp_passed_q && !anchor && (outcome != OutGap);
  assign index_wdata = deciding ? header_q.first_index : wr_index_q;
  // a frame that reuses the slot of the first valid index moves it to wr_index - D + 1
  assign first_valid_wdata = deciding ? header_q.first_index :
      wr_index_q - IndexW'(ring_q.depth) + 1'b1;
  assign slot_wdata = deciding ? '0 : wr_slot_q;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    logic here;

    assign here = (stream_q == StreamW'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        restart_pending_q[s] <= 1'b0;
        play_mask_q[s] <= 1'b0;
        stream_state_q[s].active <= 1'b0;
        stream_state_q[s].gap_valid <= 1'b0;
      end else begin
        restart_pending_q[s] <= (restart_pending_q[s] || restart_i[s]) && locked[s];

        if (anchor && here) begin
          play_mask_q[s] <= 1'b1;
        end else if (!play_i[s].valid) begin
          play_mask_q[s] <= 1'b0;
        end

        if (restart_apply[s]) begin
          stream_state_q[s].active <= 1'b0;
          stream_state_q[s].gap_valid <= 1'b0;
        end else if (here) begin
          if (anchor) begin
            stream_state_q[s].active <= 1'b1;
            stream_state_q[s].gap_valid <= 1'b0;
          end else if (gap_record) begin
            stream_state_q[s].gap_valid <= 1'b1;
          end else if (gap_retire) begin
            stream_state_q[s].gap_valid <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stream_state_q[s].commit_index <= '0;
        stream_state_q[s].commit_slot <= '0;
        stream_state_q[s].first_valid <= '0;
        stream_state_q[s].gap_start <= '0;
        stream_state_q[s].gap_end <= '0;
      end else if (here) begin
        if (anchor || commit_step) begin
          stream_state_q[s].commit_index <= index_wdata;
          stream_state_q[s].commit_slot  <= slot_wdata;
        end
        // the first valid index moves when a frame that reuses its slot is opened, not at
        // the commit, because an incomplete frame is written but never committed
        if (anchor || (frame_open && lead_full)) begin
          stream_state_q[s].first_valid <= first_valid_wdata;
        end
        if (gap_record && !gap_merge) begin
          stream_state_q[s].gap_start <= commit_view_q;
        end
        if (gap_record) begin
          stream_state_q[s].gap_end <= header_q.first_index;
        end
      end
    end

    assign pub_o[s] = '{
            active: stream_state_q[s].active,
            commit_index: stream_state_q[s].commit_index,
            commit_slot: stream_state_q[s].commit_slot,
            first_valid: stream_state_q[s].first_valid,
            gap_valid: stream_state_q[s].gap_valid,
            gap_start: stream_state_q[s].gap_start,
            gap_end: stream_state_q[s].gap_end,
            writing: writing_q && here,
            whole_valid: stream_state_q[s].active && !(first_packet_q && here),
            whole_index: (writing_q && here) ? whole_base_q : stream_state_q[s].commit_index
        };
    assign evt_o[s] = (evt_stream_q == StreamW'(s)) ? evt_q : '0;
    assign resync_o[s] = resync_q && (evt_stream_q == StreamW'(s));
  end

  // timestamp of a packet whose first frame was committed, held in the
  // packet registers until the store takes it
  assign ts_push = (state_q == PktClose) && !wr_valid_q && accepted_q && first_committed_q;
  assign ts_entry.index = ts_index_q;
  assign ts_entry.due_ns = due_q;

  bmcr_ts_store #(
      .Cfg(Cfg)
  ) u_ts_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (ts_push),
      .push_stream_i(stream_q),
      .push_entry_i (ts_entry),
      .push_ready_o (ts_push_ready),
      .flush_i      (ts_flush),
      .pop_i        (ts_pop_i),
      .head_valid_o (ts_head_valid_o),
      .head_o       (ts_head_o)
  );

  logic unused_inputs;
  logic [NumStreams-1:0] unused_stream_ctl;
  for (genvar s = 0; s < NumStreams; s++) begin : g_unused
    assign unused_stream_ctl[s] = ^{stream_ctl_i[s].rate, stream_ctl_i[s].fill_target,
        stream_ctl_i[s].packet_frames};
  end
  assign unused_inputs = ^{axis_req_i.tdata[LaneW-1:SampleW], now_ns_i[NsW-1:DueW],
      global_ctl_i.ref_select, global_ctl_i.codec_latency_ns, unused_stream_ctl,
      current.gap_start, current.commit_index, current.gap_end, current_play.valid, current_play.tail, take_ctl.rate, take_ctl.fill_target,
      take_ctl.packet_frames};

`ifndef SYNTHESIS
  // partition end by repeated addition
  function automatic int unsigned partition_end(logic [BufAddrW-1:0] base, logic [SlotW-1:0] depth,
                                                logic [ChanW-1:0] channels);
    int unsigned last;
    last = 32'(base);
    for (int c = 0; c < int'(channels); c++) begin
      last += 32'(depth);
    end
    return last;
  endfunction

  int unsigned stream_end;
  assign stream_end = partition_end(ring_q.base, ring_q.depth, ring_q.channels);

  a_tready_from_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_rsp_o.tready == (rst_ni && !beat_full && (in_packet_q || !header_valid_q)));
  a_header_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_push |-> !header_valid_q);
  a_header_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_valid_q && !header_pop && !header_fresh_q |=> header_valid_q && $stable(
      header_q
  ));
  a_axis_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_req_i.tvalid && !axis_rsp_o.tready |=> axis_req_i.tvalid && $stable(
      axis_req_i
  ));
  a_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jb_wr_valid_o && !jb_wr_ready_i |=> jb_wr_valid_o && $stable(
      jb_wr_o
  ));
  a_write_in_partition :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jb_wr_valid_o |-> (int'(jb_wr_o.addr) >= int'(ring_q.base)) &&
      (int'(jb_wr_o.addr) < int'(stream_end)));
  a_write_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jb_wr_valid_o |-> int'(jb_wr_o.addr) < int'(Cfg.buf_words));
  a_ring_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locked[stream_q] |=> !locked[stream_q] || $stable(
      ring_q
  ));
  // a packet keeps its flag while its beats are still to come, even with its FIFO empty
  a_writing_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writing_q && (state_q inside {PktSettle, PktFill, PktData}) && !cut_q |=> writing_q);
  a_writing_owner_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writing_q |-> locked[stream_q]);
  a_write_owner_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jb_wr_valid_o |-> locked[stream_q]);
  // the active configuration changes only with a restart pulse
  a_ring_is_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locked[stream_q] && !restart_pending_q[stream_q] && !restart_i[stream_q] |->
      ring_q == {stream_ctl_i[stream_q].channels, stream_ctl_i[stream_q].base,
      stream_ctl_i[stream_q].depth});

  for (genvar s = 0; s < NumStreams; s++) begin : g_check
    logic [IndexW-1:0] span;
    logic [IndexW-1:0] last_commit_q;
    logic last_anchor_q;
    logic last_writing_q;
    logic [IndexW-1:0] last_whole_q;
    assign span = stream_state_q[s].commit_index - stream_state_q[s].first_valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_commit_q  <= '0;
        last_anchor_q  <= 1'b0;
        last_writing_q <= 1'b0;
        last_whole_q   <= '0;
      end else begin
        last_commit_q  <= stream_state_q[s].commit_index;
        last_anchor_q  <= anchor && (stream_q == StreamW'(s));
        last_writing_q <= pub_o[s].writing;
        last_whole_q   <= pub_o[s].whole_index;
      end
    end

    // the whole index moves only at the end of a packet's writes, or to a start's first index
    a_whole_moves_at_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (pub_o[s].whole_index != last_whole_q) |->
        (last_writing_q && !pub_o[s].writing) || last_anchor_q);

    a_whole_is_commit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !pub_o[s].writing |-> pub_o[s].whole_index == stream_state_q[s].commit_index);

    // the flag is low only while the commit index holds for the packet
    a_commit_moves_while_writing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (stream_state_q[s].commit_index != last_commit_q) && !last_anchor_q |-> last_writing_q);

    a_commit_monotonic :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (stream_state_q[s].commit_index != last_commit_q) |->
        (stream_state_q[s].commit_index == last_commit_q + 1'b1) || last_anchor_q);
    a_first_valid_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        locked[s] && stream_state_q[s].active |-> span <= IndexW'(ring_q.depth));
    a_commit_slot_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        locked[s] && stream_state_q[s].active |-> stream_state_q[s].commit_slot < ring_q.depth);
  end

  logic writing;
  assign writing = (state_q == PktFill) || (state_q == PktData) || (state_q == PktClose);

  a_lead_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writing |-> (wr_index_q - stream_state_q[stream_q].first_valid) <= IndexW'(ring_q.depth));

  // each kind of event once per packet
  bmcr_ingress_evt_t seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else if (header_take) begin
      seen_q <= '0;
    end else begin
      seen_q <= seen_q | packet_evt;
    end
  end

  a_event_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (seen_q & packet_evt) == '0);
`endif

endmodule
