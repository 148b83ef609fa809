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
  localparam int unsigned LatencyW = 32;
  localparam int unsigned WideW = IndexW + 1;
  localparam int unsigned SumW = IndexW + 2;
  localparam int unsigned DueHighW = DueW - PresW;

  typedef struct packed {
    logic [SampleW-1:0] sample;
    logic last;
  } beat_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [IndexW-1:0] first_index;
    logic [PresW-1:0] pres_time;
    logic [DueW-1:0] arrival_ns;
  } header_t;

  // the part of a stream's configuration the ingress uses
  typedef struct packed {
    logic enable;
    logic [ChanW-1:0] channels;
    logic [BufAddrW-1:0] base;
    logic [SlotW-1:0] depth;
    logic [LatencyW-1:0] latency_ns;
  } ring_cfg_t;

  typedef enum logic [3:0] {
    PktIdle,
    PktLoad,
    PktDiffer,
    PktCompare,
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
  logic header_push;
  logic header_take;
  logic header_pop;
  logic tready;
  logic beat_accept;
  logic in_packet_q;

  // stream state
  ring_cfg_t cfg_q[NumStreams];
  logic [NumStreams-1:0] active_q;
  logic [NumStreams-1:0] restart_pending_q;
  logic [NumStreams-1:0] play_mask_q;
  logic [NumStreams-1:0] gap_valid_q;
  logic [IndexW-1:0] commit_index_q[NumStreams];
  logic [SlotW-1:0] commit_slot_q[NumStreams];
  logic [IndexW-1:0] first_valid_q[NumStreams];
  logic [IndexW-1:0] gap_start_q[NumStreams];
  logic [IndexW-1:0] gap_end_q[NumStreams];
  logic [NumStreams-1:0] resync_q;
  bmcr_ingress_evt_t evt_q[NumStreams];
  logic [NumStreams-1:0] locked;
  logic [NumStreams-1:0] restart_apply;
  logic [NumStreams-1:0] ts_flush;
  logic [NumStreams-1:0] play_valid;

  // packet state
  pkt_state_e state_q;
  logic [StreamW-1:0] stream_q;
  logic [IndexW-1:0] first_index_q;
  logic enable_q;
  logic stream_active_q;
  logic play_valid_q;
  logic [ChanW-1:0] last_channel_q;
  ring_cfg_t packet_cfg;
  logic [IndexW-1:0] commit_q;
  logic [SlotW-1:0] slot_q;
  logic [BufAddrW-1:0] slot_addr_q;
  logic [PresW-1:0] time_diff_q;
  logic [IndexW-1:0] index_diff_q;
  logic [IndexW-1:0] tail_diff_q;
  logic [IndexW-1:0] horizon_diff_q;
  logic [IndexW-1:0] ramp_diff_q;
  logic ramp_passed_q;
  logic gap_merge;
  logic signed [SumW-1:0] time_sum_q;
  logic late_by_time_q;
  logic [1:0] settle_q;
  logic far_q;
  logic index_behind_q;
  logic index_equal_q;
  logic horizon_behind_q;
  logic first_overrun_q;
  logic [PresW-1:0] due_low_q;
  logic due_carry_q;
  logic [DueHighW-1:0] due_high_q;
  logic accepted_q;
  logic check_beats_q;
  outcome_e outcome;
  logic deciding;
  logic anchor;

  // write stage
  logic wr_valid_q;
  bmcr_jb_wr_t wr_q;
  logic wr_frame_end_q;
  logic wr_first_frame_q;
  logic [IndexW-1:0] wr_index_q;
  logic [SlotW-1:0] wr_slot_q;
  logic [BufAddrW-1:0] frame_addr_q;
  logic [BufAddrW-1:0] chan_addr_q;
  logic [ChanW-1:0] channel_q;
  logic [SlotW-1:0] fill_left_q;
  logic frame_zero_q;
  logic cut_q;
  logic first_committed_q;
  logic [SlotW-1:0] span_q;
  logic [SlotW-1:0] lead_q;
  logic frame_open;
  logic lead_full;
  logic [IndexW-1:0] limit_q;
  logic limit_check_q;
  logic [IndexW-1:0] room_q;
  logic room_check_q;
  logic advanced_q;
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
  assign header_in.pres_time = axis_req_i.tuser.pres_time;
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
    end else if (header_push) begin
      header_valid_q <= 1'b1;
    end else if (header_pop) begin
      header_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_push) begin
      header_q <= header_in;
    end
  end

  // restarts wait for the packet boundary
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream_view
    assign locked[s] = (state_q != PktIdle) && (stream_q == StreamW'(s));
    assign restart_apply[s] = restart_pending_q[s] && !locked[s];
    assign ts_flush[s] = step_i || restart_apply[s] || (anchor && (stream_q == StreamW'(s)));
    // after a start or resynchronization the published tail still belongs to the old
    // anchor, so it is ignored until the scheduler has dropped play valid once
    assign play_valid[s] = play_i[s].valid && !play_mask_q[s];
  end

  // the configuration of the packet's stream holds still until the packet ends,
  // so it is read in place
  assign packet_cfg = cfg_q[stream_q];

  // packet sequence
  assign header_take = (state_q == PktIdle) && header_valid_q;
  assign deciding = (state_q == PktDecide);
  assign header_pop = deciding;
  assign anchor = deciding && ((outcome == OutStart) || (outcome == OutResync));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PktIdle;
    end else begin
      unique case (state_q)
        PktIdle: begin
          if (header_valid_q) begin
            state_q <= PktLoad;
          end
        end
        PktLoad: state_q <= PktDiffer;
        PktDiffer: state_q <= PktCompare;
        PktCompare: state_q <= PktDecide;
        PktDecide: begin
          unique case (outcome)
            OutStart, OutResync, OutGap, OutAccept: state_q <= PktSettle;
            default: state_q <= PktDrop;
          endcase
        end
        PktSettle: begin
          if (settle_q == '0) begin
            state_q <= (fill_left_q != '0) ? PktFill : PktData;
          end
        end
        PktFill: begin
          if (fill_load && frame_last && (fill_left_q == SlotW'(1))) begin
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

  // header and configuration of the packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
      first_index_q <= '0;
    end else if (header_take) begin
      stream_q <= header_q.stream;
      first_index_q <= header_q.first_index;
    end
  end

  // first beat checks, first stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      stream_active_q <= 1'b0;
      play_valid_q <= 1'b0;
    end else if (state_q == PktLoad) begin
      enable_q <= global_ctl_i.enable && cfg_q[stream_q].enable &&
          (cfg_q[stream_q].channels != '0) && (cfg_q[stream_q].depth != '0);
      stream_active_q <= active_q[stream_q];
      play_valid_q <= play_valid[stream_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PktLoad) begin
      last_channel_q <= packet_cfg.channels - 1'b1;
      commit_q <= commit_index_q[stream_q];
      slot_q <= commit_slot_q[stream_q];
      span_q <= SlotW'(commit_index_q[stream_q] - first_valid_q[stream_q]);
      slot_addr_q <= packet_cfg.base + commit_slot_q[stream_q];
      tail_diff_q <= first_index_q - play_i[stream_q].tail;
      horizon_diff_q <= first_index_q - play_i[stream_q].horizon;
      ramp_diff_q <= play_i[stream_q].tail - gap_end_q[stream_q];
    end
  end

  // the header holds still from the load to the decision, so the differences of
  // held values run free. with a state enable the synthesis shares their
  // subtractors with the other stages and puts the state decode in front of the
  // carry chain
  always_ff @(posedge clk_i) begin
    time_diff_q <= header_q.pres_time - header_q.arrival_ns[PresW-1:0];
  end

  // second stage: differences, where the offset to local time lies in (-2^31, 2^31]
  // so that an exact tie extends to the later value
  logic signed [WideW-1:0] time_offset;

  assign time_offset = {time_diff_q[PresW-1] && (time_diff_q[PresW-2:0] != '0), time_diff_q};

  always_ff @(posedge clk_i) begin
    if (state_q == PktDiffer) begin
      time_sum_q <= SumW'(time_offset) + signed'(SumW'(packet_cfg.latency_ns));
    end
  end

  // the first index and the commit index hold still from the load to the decision
  always_ff @(posedge clk_i) begin
    index_diff_q <= first_index_q - commit_q;
  end

  // third stage: comparisons and the low half of the due time
  logic signed [WideW-1:0] index_wide;
  logic signed [WideW-1:0] tail_wide;
  logic signed [WideW-1:0] depth_wide;

  assign index_wide = WideW'(signed'(index_diff_q));
  assign tail_wide  = WideW'(signed'(tail_diff_q));
  assign depth_wide = signed'(WideW'(packet_cfg.depth));

  always_ff @(posedge clk_i) begin
    if (state_q == PktCompare) begin
      {due_carry_q, due_low_q} <= {1'b0, header_q.arrival_ns[PresW-1:0]} +
          {1'b0, time_sum_q[PresW-1:0]};
    end
    if (deciding) begin
      due_high_q <= header_q.arrival_ns[DueW-1:PresW] +
          DueHighW'(signed'(time_sum_q[SumW-1:PresW])) + DueHighW'(due_carry_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_q <= 1'b0;
      index_behind_q <= 1'b0;
      index_equal_q <= 1'b0;
      horizon_behind_q <= 1'b0;
      first_overrun_q <= 1'b0;
      late_by_time_q <= 1'b0;
      ramp_passed_q <= 1'b0;
    end else if (state_q == PktCompare) begin
      late_by_time_q <= time_sum_q[SumW-1] || (time_sum_q == '0);
      far_q <= ((index_wide + depth_wide) < 0) || ((index_wide - depth_wide) >= 0);
      index_behind_q <= index_diff_q[IndexW-1];
      index_equal_q <= (index_diff_q == '0);
      horizon_behind_q <= horizon_diff_q[IndexW-1] || (horizon_diff_q == '0);
      first_overrun_q <= play_valid_q && ((tail_wide - depth_wide) >= 0);
      // the read position is the tail plus 31, so it has passed the end of the
      // recorded gap's ramp once tail - gap_end >= 24 - 31
      ramp_passed_q <= play_valid_q &&
          (signed'(ramp_diff_q) >= -signed'(IndexW'(HistoryTaps - MuteShift)));
    end
  end

  // fourth stage: outcome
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

  // the room is tested only while the tail it came from is valid, so that the newest
  // frames overwrite the oldest while the playout aligns
  assign room_ok = !room_check_q ||
      (!room_q[IndexW-1] && (room_q != '0) && !(advanced_q && (room_q == IndexW'(1))));

  // overrun room of the frame at wr_index, one cycle behind the index and two behind
  // the tail, so a packet waits one cycle after its decision for the new index and
  // three after a start or resynchronization for the new tail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      limit_check_q <= 1'b0;
      room_q <= '0;
      room_check_q <= 1'b0;
      advanced_q <= 1'b0;
    end else begin
      limit_q <= play_i[stream_q].tail + IndexW'(packet_cfg.depth);
      limit_check_q <= play_valid[stream_q];
      room_q <= limit_q - wr_index_q;
      room_check_q <= limit_check_q;
      advanced_q <= frame_advance;
    end
  end

  // feeding the write register
  assign grant = wr_valid_q && jb_wr_ready_i;
  assign slot_free = !wr_valid_q || grant;
  assign frame_start = (channel_q == '0);
  assign frame_last = (channel_q == last_channel_q);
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
  assign lead_full = (lead_q == packet_cfg.depth);
  assign commit_step = grant && wr_frame_end_q;
  assign wr_slot_next = wr_slot_q + 1'b1;
  assign wr_slot_wrap = (wr_slot_next == packet_cfg.depth);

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_index_q <= '0;
      wr_slot_q <= '0;
      frame_addr_q <= '0;
      chan_addr_q <= '0;
      channel_q <= '0;
      fill_left_q <= '0;
      lead_q <= '0;
      frame_zero_q <= 1'b0;
      cut_q <= 1'b0;
      first_committed_q <= 1'b0;
    end else if (deciding) begin
      wr_index_q <= anchor ? first_index_q : commit_q;
      wr_slot_q <= anchor ? '0 : slot_q;
      frame_addr_q <= anchor ? packet_cfg.base : slot_addr_q;
      chan_addr_q <= anchor ? packet_cfg.base : slot_addr_q;
      channel_q <= '0;
      fill_left_q <= (outcome == OutGap) ? index_diff_q[SlotW-1:0] : '0;
      lead_q <= anchor ? '0 : span_q;
      frame_zero_q <= 1'b1;
      cut_q <= 1'b0;
      first_committed_q <= 1'b0;
    end else begin
      if (write_load) begin
        if (frame_last) begin
          wr_index_q <= wr_index_q + 1'b1;
          wr_slot_q <= wr_slot_wrap ? '0 : wr_slot_next;
          frame_addr_q <= wr_slot_wrap ? packet_cfg.base : frame_addr_q + 1'b1;
          chan_addr_q <= wr_slot_wrap ? packet_cfg.base : frame_addr_q + 1'b1;
        end else begin
          chan_addr_q <= chan_addr_q + BufAddrW'(packet_cfg.depth);
        end
      end
      if (fill_load || beat_pop) begin
        channel_q <= frame_last ? '0 : channel_q + 1'b1;
      end
      if (fill_load && frame_last) begin
        fill_left_q <= fill_left_q - 1'b1;
      end
      if (frame_open && lead_full && !frame_advance) begin
        lead_q <= lead_q - 1'b1;
      end else if (frame_advance && !(frame_open && lead_full)) begin
        lead_q <= lead_q + 1'b1;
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

  // a gap met before the playout is through the recorded gap's ramp extends the record
  assign gap_merge = gap_valid_q[stream_q] && !ramp_passed_q;

  // per-stream indices
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    logic current;
    logic [SlotW-1:0] commit_slot_next;

    assign current = (stream_q == StreamW'(s));
    assign commit_slot_next = commit_slot_q[s] + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[s] <= '0;
        active_q[s] <= 1'b0;
        restart_pending_q[s] <= 1'b0;
        play_mask_q[s] <= 1'b0;
        gap_valid_q[s] <= 1'b0;
        commit_index_q[s] <= '0;
        commit_slot_q[s] <= '0;
        first_valid_q[s] <= '0;
        gap_start_q[s] <= '0;
        gap_end_q[s] <= '0;
        resync_q[s] <= 1'b0;
        evt_q[s] <= '0;
      end else begin
        restart_pending_q[s] <= (restart_pending_q[s] && !restart_apply[s]) || restart_i[s];
        resync_q[s] <= anchor && current;
        evt_q[s] <= current ? packet_evt : '0;

        if (!play_i[s].valid) begin
          play_mask_q[s] <= 1'b0;
        end

        if (restart_apply[s]) begin
          cfg_q[s].enable <= stream_ctl_i[s].enable;
          cfg_q[s].channels <= stream_ctl_i[s].channels;
          cfg_q[s].base <= stream_ctl_i[s].base;
          cfg_q[s].depth <= stream_ctl_i[s].depth;
          cfg_q[s].latency_ns <= stream_ctl_i[s].latency_ns;
          active_q[s] <= 1'b0;
          gap_valid_q[s] <= 1'b0;
        end else if (anchor && current) begin
          active_q[s] <= 1'b1;
          play_mask_q[s] <= 1'b1;
          gap_valid_q[s] <= 1'b0;
          commit_index_q[s] <= first_index_q;
          commit_slot_q[s] <= '0;
          first_valid_q[s] <= first_index_q;
        end else if (deciding && current && (outcome == OutGap)) begin
          gap_valid_q[s] <= 1'b1;
          if (!gap_merge) begin
            gap_start_q[s] <= commit_q;
          end
          gap_end_q[s] <= first_index_q;
        end else if (deciding && current && ramp_passed_q) begin
          gap_valid_q[s] <= 1'b0;
        end else if (commit_step && current) begin
          commit_index_q[s] <= commit_index_q[s] + 1'b1;
          commit_slot_q[s]  <= (commit_slot_next == packet_cfg.depth) ? '0 : commit_slot_next;
        end

        // the first valid index moves when a frame that reuses its slot is opened, not at
        // the commit, because an incomplete frame is written but never committed
        if (frame_open && current && lead_full) begin
          first_valid_q[s] <= first_valid_q[s] + 1'b1;
        end
      end
    end

    assign pub_o[s].active = active_q[s];
    assign pub_o[s].commit_index = commit_index_q[s];
    assign pub_o[s].commit_slot = commit_slot_q[s];
    assign pub_o[s].first_valid = first_valid_q[s];
    assign pub_o[s].gap_valid = gap_valid_q[s];
    assign pub_o[s].gap_start = gap_start_q[s];
    assign pub_o[s].gap_end = gap_end_q[s];
    assign evt_o[s] = evt_q[s];
  end

  assign resync_o = resync_q;

  // timestamp of a packet whose first frame was committed, held in the
  // packet registers until the store takes it
  assign ts_push = (state_q == PktClose) && !wr_valid_q && accepted_q && first_committed_q;
  assign ts_entry.index = first_index_q[TsIndexW-1:0];
  assign ts_entry.due_ns = {due_high_q, due_low_q};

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
      global_ctl_i.ref_select, global_ctl_i.codec_latency_ns, unused_stream_ctl};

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
  assign stream_end = partition_end(
      cfg_q[stream_q].base, cfg_q[stream_q].depth, cfg_q[stream_q].channels
  );

  a_tready_from_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_rsp_o.tready == (rst_ni && !beat_full && (in_packet_q || !header_valid_q)));
  a_header_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_push |-> !header_valid_q);
  a_header_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_valid_q && !header_pop |=> header_valid_q && $stable(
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
      jb_wr_valid_o |-> (int'(jb_wr_o.addr) >= int'(cfg_q[stream_q].base)) &&
      (int'(jb_wr_o.addr) < int'(stream_end)));
  a_write_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jb_wr_valid_o |-> int'(jb_wr_o.addr) < int'(Cfg.buf_words));
  a_packet_cfg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locked[stream_q] |=> !locked[stream_q] || $stable(
      packet_cfg
  ));
  a_write_owner_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jb_wr_valid_o |-> locked[stream_q]);

  for (genvar s = 0; s < NumStreams; s++) begin : g_check
    logic [IndexW-1:0] span;
    logic [IndexW-1:0] last_commit_q;
    logic last_anchor_q;
    assign span = commit_index_q[s] - first_valid_q[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_commit_q <= '0;
        last_anchor_q <= 1'b0;
      end else begin
        last_commit_q <= commit_index_q[s];
        last_anchor_q <= anchor && (stream_q == StreamW'(s));
      end
    end

    a_commit_monotonic :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (commit_index_q[s] != last_commit_q) |->
        (commit_index_q[s] == last_commit_q + 1'b1) || last_anchor_q);
    a_first_valid_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        active_q[s] |-> span <= IndexW'(cfg_q[s].depth));
    a_commit_slot_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        active_q[s] |-> commit_slot_q[s] < cfg_q[s].depth);
  end

  logic writing;
  assign writing = (state_q == PktFill) || (state_q == PktData) || (state_q == PktClose);

  a_lead_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writing |-> (wr_index_q - first_valid_q[stream_q]) == IndexW'(lead_q));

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
