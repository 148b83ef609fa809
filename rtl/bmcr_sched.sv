module bmcr_sched
  import bmcr_pkg::*;
#(
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  bmcr_global_ctl_t                     global_ctl_i,
    input  bmcr_stream_ctl_t                     stream_ctl_i     [NumStreams],
    input  logic                [NumStreams-1:0] restart_i,
    input  bmcr_ingress_pub_t                    pub_i            [NumStreams],
    input  logic                [NumStreams-1:0] resync_i,
    output bmcr_play_pub_t                       play_o           [NumStreams],
    input  logic                [NumStreams-1:0] ts_head_valid_i,
    input  bmcr_ts_entry_t                       ts_head_i        [NumStreams],
    output logic                [NumStreams-1:0] ts_pop_o,
    input  logic                                 edge_i,
    input  bmcr_time_t                           edge_time_i,
    input  logic                [   PeriodW-1:0] period_i,
    input  logic                                 period_valid_i,
    input  logic                [    RatioW-1:0] ratio_i          [NumStreams],
    input  logic                                 jb_wr_valid_i,
    input  bmcr_jb_wr_t                          jb_wr_i,
    output logic                                 jb_wr_ready_o,
    input  logic                                 tap_rd_valid_i,
    input  logic                [  BufAddrW-1:0] tap_rd_addr_i,
    output logic                                 tap_rd_ready_o,
    output logic                [   SampleW-1:0] jb_rdata_o,
    output logic                                 job_valid_o,
    output bmcr_job_t                            job_o,
    input  logic                                 job_ready_i,
    input  logic                                 result_valid_i,
    input  bmcr_job_result_t                     result_i,
    output bmcr_port_ctl_t                       port_ctl_o       [NumStreams],
    input  logic                [NumStreams-1:0] port_live_i,
    output logic                [NumStreams-1:0] push_o,
    output bmcr_fifo_entry_t                     entry_o          [NumStreams],
    input  logic                [FifoCountW-1:0] space_i          [NumStreams],
    input  logic                [NumStreams-1:0] report_valid_i,
    input  bmcr_group_report_t                   report_i         [NumStreams],
    output logic                                 ref_meas_valid_o,
    output bmcr_meas_t                           ref_meas_o,
    output logic                                 rate_meas_valid_o,
    output bmcr_meas_t                           rate_meas_o,
    output bmcr_stream_status_t                  status_o         [NumStreams],
    output bmcr_sched_evt_t                      evt_o            [NumStreams],
    input  logic                                 realign_i,
    output logic                                 ref_change_o
);

  localparam int unsigned FrameW = 2;
  localparam int unsigned CountW = FifoCountW + 1;
  localparam int unsigned JobDepth = 2;
  localparam int unsigned RawW = SlotW + 3;
  localparam logic [ShiftW-1:0] ShiftMute = ShiftW'(MuteShift);
  localparam logic [IndexW-1:0] Window = IndexW'(HistoryTaps);
  localparam logic [IndexW-1:0] Ahead = IndexW'(HistoryTaps + 1);
  localparam logic [TapW-1:0] AllTaps = TapW'(Cfg.taps);

  function automatic logic [SampleW-1:0] mute(logic [SampleW-1:0] sample, logic [ShiftW-1:0] shift);
    if (shift >= ShiftMute) begin
      return '0;
    end
    return SampleW'($signed(sample) >>> shift);
  endfunction

  // per-stream playout
  logic [NumStreams-1:0] offer_valid;
  logic [NumStreams-1:0] offer_job;
  logic [NumStreams-1:0] offer_read;
  bmcr_job_t offer[NumStreams];
  logic [NumStreams-1:0] grant;
  logic [NumStreams-1:0] drained;
  logic [NumStreams-1:0] align_valid;
  logic [FrameW-1:0] align_frame[NumStreams];
  logic [FrameW-1:0] align_shift[NumStreams];
  logic [DueW-1:0] align_due[NumStreams];
  logic [NumStreams-1:0] align_ready;
  logic [NumStreams-1:0] align_done;
  logic align_stale;
  logic align_start;
  logic [NumStreams-1:0] meas_valid;
  logic [FrameW-1:0] meas_frame[NumStreams];
  logic [FrameW-1:0] meas_shift[NumStreams];
  logic [DueW-1:0] meas_due[NumStreams];
  logic [OvershootW-1:0] meas_overshoot[NumStreams];
  logic signed [ErrorW-1:0] meas_fill[NumStreams];
  logic [NumStreams-1:0] meas_ref;
  logic [NumStreams-1:0] meas_ready;
  logic [NumStreams-1:0] ref_take;
  logic [IndexW-1:0] align_index;
  logic [TsIndexW-1:0] align_head[NumStreams];
  logic [IndexW-1:0] align_commit[NumStreams];
  logic [NumStreams-1:0] head_ready;
  logic [NumStreams-1:0] prep_valid;
  logic [NumStreams-1:0] prep_grant;
  logic [NumStreams-1:0] prep_done;
  logic [TapW-1:0] prep_first_tap_q;
  logic [TapW-1:0] prep_end_tap_q;
  logic [SlotW-1:0] prep_slot_q;
  logic [BufAddrW-1:0] prep_read_base_q;
  logic prep_inside_q;
  logic prep_underrun_q;
  logic prep_in_gap_q;
  logic prep_head_pass_q;
  logic prep_head_equal_q;
  logic prep_head_near_q;
  logic prep_head_stale_q;
  logic [OvershootW-PosFracW-1:0] prep_head_whole_q;
  logic [TsIndexW-1:0] start_index[NumStreams];
  logic signed [ErrorW-1:0] prep_fill;
  logic [NumStreams-1:0] look_ahead_q;
  logic [PosW-1:0] pos[NumStreams];
  logic [NumStreams-1:0] resampled;
  logic [BufAddrW-1:0] ring_base[NumStreams];
  logic [SlotW-1:0] ring_depth[NumStreams];
  bmcr_stream_state_e state[NumStreams];

  for (genvar s = 0; s < NumStreams; s++) begin : g_play
    bmcr_sched_play #(
        .Cfg (Cfg),
        .Port(StreamW'(s))
    ) u_play (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .enable_i         (global_ctl_i.enable && stream_ctl_i[s].enable),
        .is_ref_i         (global_ctl_i.ref_select == StreamW'(s)),
        .ctl_i            (stream_ctl_i[s]),
        .restart_i        (restart_i[s]),
        .pub_i            (pub_i[s]),
        .resync_i         (resync_i[s]),
        .realign_i        (realign_i),
        .ref_change_o     (ref_take[s]),
        .edge_i           (edge_i),
        .live_i           (port_live_i[s]),
        .report_valid_i   (report_valid_i[s]),
        .report_i         (report_i[s]),
        .head_valid_i     (ts_head_valid_i[s]),
        .head_i           (ts_head_i[s]),
        .pop_o            (ts_pop_o[s]),
        .head_ready_o     (head_ready[s]),
        .prep_valid_o     (prep_valid[s]),
        .prep_grant_i     (prep_grant[s]),
        .prep_done_i      (prep_done[s]),
        .prep_first_tap_i (prep_first_tap_q),
        .prep_end_tap_i   (prep_end_tap_q),
        .prep_slot_i      (prep_slot_q),
        .prep_read_base_i (prep_read_base_q),
        .prep_inside_i    (prep_inside_q),
        .prep_underrun_i  (prep_underrun_q),
        .prep_in_gap_i    (prep_in_gap_q),
        .prep_head_pass_i (prep_head_pass_q),
        .prep_head_equal_i(prep_head_equal_q),
        .prep_head_near_i (prep_head_near_q),
        .prep_head_stale_i(prep_head_stale_q),
        .prep_head_whole_i(prep_head_whole_q),
        .start_index_o    (start_index[s]),
        .prep_fill_i      (prep_fill),
        .look_ahead_i     (look_ahead_q[s]),
        .pos_o            (pos[s]),
        .ratio_i          (ratio_i[s]),
        .resampled_o      (resampled[s]),
        .ring_base_o      (ring_base[s]),
        .ring_depth_o     (ring_depth[s]),
        .offer_valid_o    (offer_valid[s]),
        .offer_job_o      (offer_job[s]),
        .offer_read_o     (offer_read[s]),
        .offer_o          (offer[s]),
        .grant_i          (grant[s]),
        .drained_i        (drained[s]),
        .align_valid_o    (align_valid[s]),
        .align_frame_o    (align_frame[s]),
        .align_shift_o    (align_shift[s]),
        .align_due_o      (align_due[s]),
        .align_ready_i    (align_ready[s]),
        .align_done_i     (align_done[s]),
        .align_stale_i    (align_stale),
        .align_start_i    (align_start),
        .align_index_i    (align_index),
        .meas_valid_o     (meas_valid[s]),
        .meas_frame_o     (meas_frame[s]),
        .meas_shift_o     (meas_shift[s]),
        .meas_due_o       (meas_due[s]),
        .meas_overshoot_o (meas_overshoot[s]),
        .meas_fill_o      (meas_fill[s]),
        .meas_ref_o       (meas_ref[s]),
        .meas_ready_i     (meas_ready[s]),
        .port_ctl_o       (port_ctl_o[s]),
        .play_o           (play_o[s]),
        .state_o          (state[s]),
        .status_fill_o    (status_o[s].fill),
        .evt_o            (evt_o[s])
    );
  end

  // alignment and measurement records
  bmcr_sched_meas u_meas (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ref_select_i     (global_ctl_i.ref_select),
      .codec_latency_i  (global_ctl_i.codec_latency_ns),
      .edge_i           (edge_i),
      .edge_time_i      (edge_time_i),
      .period_i         (period_i),
      .period_valid_i   (period_valid_i),
      .report_valid_i   (report_valid_i),
      .align_valid_i    (align_valid),
      .align_frame_i    (align_frame),
      .align_shift_i    (align_shift),
      .align_due_i      (align_due),
      .align_head_i     (align_head),
      .align_commit_i   (align_commit),
      .align_ready_o    (align_ready),
      .align_done_o     (align_done),
      .align_stale_o    (align_stale),
      .align_start_o    (align_start),
      .align_index_o    (align_index),
      .meas_valid_i     (meas_valid),
      .meas_frame_i     (meas_frame),
      .meas_shift_i     (meas_shift),
      .meas_due_i       (meas_due),
      .meas_overshoot_i (meas_overshoot),
      .meas_fill_i      (meas_fill),
      .meas_ref_i       (meas_ref),
      .meas_ready_o     (meas_ready),
      .ref_meas_valid_o (ref_meas_valid_o),
      .ref_meas_o       (ref_meas_o),
      .rate_meas_valid_o(rate_meas_valid_o),
      .rate_meas_o      (rate_meas_o)
  );

  for (genvar s = 0; s < NumStreams; s++) begin : g_align_index
    assign align_head[s]   = ts_head_i[s].index;
    assign align_commit[s] = pub_i[s].commit_index;
  end

  // frame preparation, one frame at a time for all streams
  typedef enum logic [2:0] {
    PrepIdle,
    PrepLow,
    PrepHigh,
    PrepClamp,
    PrepSlot,
    PrepBase,
    PrepDone
  } prep_stage_e;

  prep_stage_e prep_stage_q;
  logic [StreamW-1:0] prep_sel_q;
  logic [StreamW-1:0] prep_next_q;
  logic [StreamW-1:0] prep_pick;
  logic prep_start;

  always_comb begin
    prep_pick = prep_next_q;
    for (int k = NumStreams - 1; k >= 0; k--) begin
      if (prep_valid[StreamW'(prep_next_q+StreamW'(k))]) begin
        prep_pick = StreamW'(prep_next_q + StreamW'(k));
      end
    end
  end

  assign prep_start = ((prep_stage_q == PrepIdle) || (prep_stage_q == PrepDone))
      && (prep_valid != '0);
  assign prep_grant = prep_start ? NumStreams'(1) << prep_pick : '0;
  assign prep_done = (prep_stage_q == PrepDone) ? NumStreams'(1) << prep_sel_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_stage_q <= PrepIdle;
      prep_sel_q   <= '0;
      prep_next_q  <= '0;
    end else begin
      unique case (prep_stage_q)
        PrepLow:   prep_stage_q <= PrepHigh;
        PrepHigh:  prep_stage_q <= PrepClamp;
        PrepClamp: prep_stage_q <= PrepSlot;
        PrepSlot:  prep_stage_q <= PrepBase;
        PrepBase:  prep_stage_q <= PrepDone;
        default:   prep_stage_q <= PrepIdle;
      endcase
      if (prep_start) begin
        prep_stage_q <= PrepLow;
        prep_sel_q   <= prep_pick;
        prep_next_q  <= prep_pick + 1'b1;
      end
    end
  end

  // compare the read index with the stream's indices and its timestamp head, in two halves
  localparam int unsigned IndexHalfW = IndexW / 2;

  bmcr_ingress_pub_t prep_pub;
  logic prep_playing_q;
  logic [IndexW-1:0] prep_index;
  logic [IndexW-1:0] prep_window;
  logic high;
  logic [IndexHalfW:0] ahead_half;
  logic [IndexHalfW:0] behind_half;
  logic [IndexHalfW:0] gap_start_half;
  logic [IndexHalfW:0] gap_end_half;
  logic [IndexHalfW:0] whole_half;
  logic [TsIndexW-1:0] head_diff;
  logic [TsIndexW-1:0] head_start_diff;
  logic [IndexW-1:0] ahead_q;
  logic [IndexW-1:0] behind_q;
  logic [IndexHalfW-1:0] gap_start_low_q;
  logic [4:0] borrow_q;
  logic [SlotW-1:0] commit_slot_q;
  logic [IndexW-1:IndexHalfW] commit_high_q;
  logic [IndexW-1:IndexHalfW] first_valid_high_q;
  logic [IndexW-1:IndexHalfW] whole_high_q;
  logic [IndexW-1:0] whole_ahead_q;
  logic [IndexW-1:0] prep_commit;
  logic [IndexW-1:0] prep_first_valid;
  logic [IndexW-1:0] prep_whole;
  logic prep_resampled_q;
  logic gap_near;

  assign prep_pub   = pub_i[prep_sel_q];
  assign prep_index = pos[prep_sel_q][PosW-1:PosFracW];

  // the flags of a packet in progress serve the playout's start
  logic unused_pub;
  assign unused_pub  = ^{prep_pub.writing, prep_pub.whole_valid};

  // the window of a resampled stream starts at its tail, 31 samples behind floor(x)
  assign prep_window = resampled[prep_sel_q] ? play_o[prep_sel_q].tail : prep_index;

  function automatic logic [IndexHalfW:0] half_difference(
      logic [IndexW-1:0] minuend, logic [IndexW-1:0] subtrahend, logic upper, logic borrow);
    if (upper) begin
      return {1'b0, minuend[IndexW-1:IndexHalfW]} - {1'b0, subtrahend[IndexW-1:IndexHalfW]}
          - (IndexHalfW + 1)'(borrow);
    end
    return {1'b0, minuend[IndexHalfW-1:0]} - {1'b0, subtrahend[IndexHalfW-1:0]};
  endfunction

  // the upper halves of the moving indices are taken with their lower halves, because a step
  // between the two cycles would otherwise carry into a half that was not read with it
  assign high = prep_stage_q == PrepHigh;
  assign prep_commit = high ? {commit_high_q, prep_pub.commit_index[IndexHalfW-1:0]}
      : prep_pub.commit_index;
  assign prep_first_valid = high ? {first_valid_high_q, prep_pub.first_valid[IndexHalfW-1:0]}
      : prep_pub.first_valid;
  assign prep_whole = high ? {whole_high_q, prep_pub.whole_index[IndexHalfW-1:0]}
      : prep_pub.whole_index;
  assign ahead_half = half_difference(prep_commit, prep_window, high, borrow_q[0]);
  assign behind_half = half_difference(prep_first_valid, prep_window, high, borrow_q[1]);
  assign gap_start_half = half_difference(prep_index, prep_pub.gap_start, high, borrow_q[2]);
  assign gap_end_half = half_difference(prep_index, prep_pub.gap_end, high, borrow_q[3]);
  assign whole_half = half_difference(prep_whole, prep_index, high, borrow_q[4]);
  assign head_diff = prep_index[TsIndexW-1:0] - ts_head_i[prep_sel_q].index;
  assign head_start_diff = ts_head_i[prep_sel_q].index - start_index[prep_sel_q];

  // from gap_start - 24 up to gap_end, exclusive
  assign gap_near = (gap_start_half[IndexHalfW-1:0] == '1)
      ? (gap_start_low_q >= -IndexHalfW'(MuteShift)) : !gap_start_half[IndexHalfW-1];

  always_ff @(posedge clk_i) begin
    if (prep_stage_q == PrepLow) begin
      ahead_q[IndexHalfW-1:0] <= ahead_half[IndexHalfW-1:0];
      behind_q[IndexHalfW-1:0] <= behind_half[IndexHalfW-1:0];
      whole_ahead_q[IndexHalfW-1:0] <= whole_half[IndexHalfW-1:0];
      gap_start_low_q <= gap_start_half[IndexHalfW-1:0];
      borrow_q <= {
        whole_half[IndexHalfW],
        gap_end_half[IndexHalfW],
        gap_start_half[IndexHalfW],
        behind_half[IndexHalfW],
        ahead_half[IndexHalfW]
      };
      commit_slot_q <= prep_pub.commit_slot;
      commit_high_q <= prep_pub.commit_index[IndexW-1:IndexHalfW];
      first_valid_high_q <= prep_pub.first_valid[IndexW-1:IndexHalfW];
      whole_high_q <= prep_pub.whole_index[IndexW-1:IndexHalfW];
      prep_resampled_q <= resampled[prep_sel_q];
      prep_playing_q <= (state[prep_sel_q] == StPlaying) && prep_pub.active;
      prep_head_pass_q <= head_ready[prep_sel_q] && !head_diff[TsIndexW-1];
      prep_head_equal_q <= head_diff == '0;
      prep_head_near_q <= head_diff[TsIndexW-1:1] == '0;
      prep_head_stale_q <= head_start_diff[TsIndexW-1];
      prep_head_whole_q <= head_diff[OvershootW-PosFracW-1:0];
    end
    if (prep_stage_q == PrepHigh) begin
      ahead_q[IndexW-1:IndexHalfW] <= ahead_half[IndexHalfW-1:0];
      behind_q[IndexW-1:IndexHalfW] <= behind_half[IndexHalfW-1:0];
      whole_ahead_q[IndexW-1:IndexHalfW] <= whole_half[IndexHalfW-1:0];
      prep_in_gap_q <= prep_pub.gap_valid && gap_near && gap_end_half[IndexHalfW-1];
    end
  end

  // clamp the taps and place the window in the ring
  logic [SlotW-1:0] prep_depth;
  logic signed [RawW-1:0] raw_slot_q;
  logic in_ring_q;

  assign prep_depth = ring_depth[prep_sel_q];

  // only a playing stream with data reads its ring, because the ingress and the playout take a
  // new partition at different boundaries
  always_ff @(posedge clk_i) begin
    if (prep_stage_q == PrepClamp) begin
      if (!prep_playing_q || ($signed(ahead_q) <= 0)) begin
        prep_end_tap_q <= '0;
      end else if ($signed(ahead_q) >= $signed(IndexW'(AllTaps))) begin
        prep_end_tap_q <= AllTaps;
      end else begin
        prep_end_tap_q <= TapW'(ahead_q);
      end
      if ($signed(behind_q) <= 0) begin
        prep_first_tap_q <= '0;
      end else if ($signed(behind_q) >= $signed(IndexW'(AllTaps))) begin
        prep_first_tap_q <= AllTaps;
      end else begin
        prep_first_tap_q <= TapW'(behind_q);
      end
      raw_slot_q <= $signed({3'b0, commit_slot_q}) - $signed({1'b0, ahead_q[SlotW+1:0]});
      in_ring_q <= prep_playing_q && ($signed(ahead_q) > 0) && (ahead_q <= {prep_depth, 1'b0});
      prep_inside_q <= prep_playing_q && ($signed(ahead_q) > 0) && ($signed(behind_q) <= 0);
      prep_underrun_q <= prep_resampled_q ? ($signed(
          ahead_q
      ) < $signed(
          IndexW'(AllTaps)
      )) : ($signed(
          ahead_q
      ) <= 0);
    end
  end

  // fill of the frame, the whole index minus the read position, saturated to 16 integer bits
  localparam logic [IndexW-1:0] FillMax = IndexW'(2 ** (IndexW - FracW - 1) - 1);

  logic [FracW-1:0] prep_frac;
  logic [IndexW-1:0] fill_whole_q;
  logic [FracW-1:0] fill_frac_q;
  logic fill_high;
  logic fill_low;

  assign prep_frac = pos[prep_sel_q][PosFracW-1:PosFracW-FracW];

  always_ff @(posedge clk_i) begin
    if (prep_stage_q == PrepClamp) begin
      fill_whole_q <= whole_ahead_q - IndexW'(prep_frac != '0);
      fill_frac_q  <= -prep_frac;
    end
  end

  assign fill_high = !fill_whole_q[IndexW-1] && (fill_whole_q > FillMax);
  assign fill_low  = fill_whole_q[IndexW-1] && (fill_whole_q < ~FillMax);

  // held from the last stage of the preparation until the frame has recorded
  always_comb begin
    if (fill_high) begin
      prep_fill = {1'b0, {(ErrorW - 1) {1'b1}}};
    end else if (fill_low) begin
      prep_fill = {1'b1, {(ErrorW - 1) {1'b0}}};
    end else begin
      prep_fill = {fill_whole_q[ErrorW-FracW-1:0], fill_frac_q};
    end
  end

  // a window inside the ring lies at most two ring lengths behind the commit slot
  logic signed [RawW-1:0] raw_once;
  logic [SlotW-1:0] raw_twice;
  logic [SlotW-1:0] slot;

  assign raw_once  = raw_slot_q + $signed({3'b0, prep_depth});
  assign raw_twice = SlotW'(raw_slot_q + $signed({2'b0, prep_depth, 1'b0}));

  always_comb begin
    if (!in_ring_q) begin
      slot = commit_slot_q;
    end else if (raw_slot_q >= 0) begin
      slot = SlotW'(raw_slot_q);
    end else if (raw_once >= 0) begin
      slot = SlotW'(raw_once);
    end else begin
      slot = raw_twice;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_stage_q == PrepSlot) begin
      prep_slot_q <= slot;
    end
    if (prep_stage_q == PrepBase) begin
      prep_read_base_q <= ring_base[prep_sel_q] + prep_slot_q;
    end
  end

  // look-ahead of the reference after the advance of its prepared frame, from the commit index
  // of the preparation, which can only be short of the true one
  logic [IndexW-1:0] look_ahead_floor;

  assign look_ahead_floor = IndexW'(stream_ctl_i[prep_sel_q].packet_frames) + Ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_ahead_q <= '0;
    end else if (prep_stage_q == PrepSlot) begin
      look_ahead_q[prep_sel_q] <= $signed(fill_whole_q) > $signed(look_ahead_floor);
    end
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_status
    assign status_o[s].state = state[s];
    assign status_o[s].ratio = ratio_i[s];
  end

  // a new reference has taken over
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_change_o <= 1'b0;
    end else begin
      ref_change_o <= |ref_take;
    end
  end

  // credit: free entries minus entries in flight and pushes the count may not show yet
  logic [FifoCountW-1:0] inflight_q[NumStreams];
  logic [NumStreams-1:0] push_q;
  logic [NumStreams-1:0] push_d1_q;
  logic [NumStreams-1:0] push_d2_q;
  logic [NumStreams-1:0] credit;
  logic [JobDepth-1:0] job_count_q;
  logic job_room;
  logic [NumStreams-1:0] eligible;

  assign job_room = job_count_q < JobDepth'(JobDepth);

  for (genvar s = 0; s < NumStreams; s++) begin : g_credit
    logic [CountW-1:0] used;

    assign used = CountW'(inflight_q[s]) + CountW'(push_d1_q[s]) + CountW'(push_d2_q[s]);
    assign credit[s] = CountW'(space_i[s]) > used;
    assign drained[s] = inflight_q[s] == '0;
    assign eligible[s] = offer_valid[s] && credit[s] && (!offer_job[s] || job_room);
  end

  // round robin issue, one entry a cycle
  logic [StreamW-1:0] rr_next_q;
  logic [StreamW-1:0] issue_port;
  logic issue_valid;

  always_comb begin
    grant = '0;
    issue_port = '0;
    issue_valid = 1'b0;
    for (int k = NumStreams - 1; k >= 0; k--) begin
      if (eligible[StreamW'(rr_next_q+StreamW'(k))]) begin
        issue_port  = StreamW'(rr_next_q + StreamW'(k));
        issue_valid = 1'b1;
      end
    end
    if (issue_valid) begin
      grant[issue_port] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_next_q <= '0;
    end else if (issue_valid) begin
      rr_next_q <= issue_port + 1'b1;
    end
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_inflight
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inflight_q[s] <= '0;
      end else begin
        inflight_q[s] <= inflight_q[s] + FifoCountW'(grant[s]) - FifoCountW'(push_q[s]);
      end
    end
  end

  // job queue, which keeps what changes from channel to channel and reads the rest from the
  // stream, whose frame stays put until its last result has been pushed
  logic [StreamW-1:0] job_port_q[JobDepth];
  logic [BufAddrW-1:0] job_base_q[JobDepth];
  logic [JobDepth-1:0] job_start_q;
  logic job_head_q;
  logic job_tail_q;
  logic job_push;
  logic job_pop;

  assign job_push = issue_valid && offer_job[issue_port];
  assign job_pop = job_valid_o && job_ready_i;
  assign job_valid_o = job_count_q != '0;

  always_comb begin
    job_o = offer[job_port_q[job_head_q]];
    job_o.ring_base = job_base_q[job_head_q];
    job_o.tag.group_start = job_start_q[job_head_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_count_q <= '0;
      job_head_q  <= 1'b0;
      job_tail_q  <= 1'b0;
    end else begin
      job_count_q <= job_count_q + JobDepth'(job_push) - JobDepth'(job_pop);
      if (job_push) begin
        job_tail_q <= !job_tail_q;
      end
      if (job_pop) begin
        job_head_q <= !job_head_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_push) begin
      job_port_q[job_tail_q]  <= issue_port;
      job_base_q[job_tail_q]  <= offer[issue_port].ring_base;
      job_start_q[job_tail_q] <= offer[issue_port].tag.group_start;
    end
  end

  // bypass and zero entries: request, read data, push
  logic direct_valid_q;
  logic direct_read_q;
  logic [BufAddrW-1:0] direct_addr_q;
  bmcr_entry_tag_t direct_tag_q;
  logic data_valid_q;
  logic data_read_q;
  bmcr_entry_tag_t data_tag_q;
  logic bypass_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_valid_q <= 1'b0;
      direct_read_q <= 1'b0;
      data_valid_q <= 1'b0;
      data_read_q <= 1'b0;
    end else begin
      direct_valid_q <= issue_valid && !offer_job[issue_port];
      direct_read_q <= issue_valid && offer_read[issue_port];
      data_valid_q <= direct_valid_q;
      data_read_q <= direct_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    direct_addr_q <= offer[issue_port].ring_base;
    direct_tag_q <= offer[issue_port].tag;
    data_tag_q <= direct_tag_q;
  end

  bmcr_sched_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bypass_valid_i(direct_valid_q && direct_read_q),
      .bypass_addr_i (direct_addr_q),
      .bypass_ready_o(bypass_ready),
      .wr_valid_i    (jb_wr_valid_i),
      .wr_i          (jb_wr_i),
      .wr_ready_o    (jb_wr_ready_o),
      .tap_valid_i   (tap_rd_valid_i),
      .tap_addr_i    (tap_rd_addr_i),
      .tap_ready_o   (tap_rd_ready_o),
      .rdata_o       (jb_rdata_o)
  );

  // port writes after the mute shift, at most one from each source a cycle
  bmcr_fifo_entry_t result_entry_q;
  bmcr_fifo_entry_t direct_entry_q;
  logic [NumStreams-1:0] from_result_q;

  always_ff @(posedge clk_i) begin
    result_entry_q.sample <= mute(result_i.sample, result_i.tag.shift);
    result_entry_q.group_start <= result_i.tag.group_start;
    result_entry_q.tag <= result_i.tag.tag;
    direct_entry_q.sample <= data_read_q ? mute(jb_rdata_o, data_tag_q.shift) : '0;
    direct_entry_q.group_start <= data_tag_q.group_start;
    direct_entry_q.tag <= data_tag_q.tag;
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_push
    logic direct_hit;
    logic result_hit;

    assign direct_hit = data_valid_q && (data_tag_q.port == StreamW'(s));
    assign result_hit = result_valid_i && (result_i.tag.port == StreamW'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        push_q[s] <= 1'b0;
        push_d1_q[s] <= 1'b0;
        push_d2_q[s] <= 1'b0;
        from_result_q[s] <= 1'b0;
      end else begin
        push_q[s] <= direct_hit || result_hit;
        push_d1_q[s] <= push_q[s];
        push_d2_q[s] <= push_d1_q[s];
        from_result_q[s] <= result_hit;
      end
    end

    assign entry_o[s] = from_result_q[s] ? result_entry_q : direct_entry_q;

    // a port in reset takes no writes, and the entry is dropped
    assign push_o[s]  = push_q[s] && port_live_i[s];
  end

`ifndef SYNTHESIS
  a_one_prep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(prep_grant));

  // the window compared is the one the stream publishes as its tail
  logic [IndexW-1:0] prep_index_q;

  always_ff @(posedge clk_i) begin
    if (prep_stage_q == PrepLow) begin
      prep_index_q <= prep_index;
    end
  end

  a_tail_is_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prep_stage_q == PrepLow) |-> play_o[prep_sel_q].tail == prep_index - Window);

  a_prep_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prep_stage_q != PrepIdle) && (prep_stage_q != PrepLow)
      |-> $stable(
      prep_sel_q
  ) && (prep_index == prep_index_q));

  // the fill of a preparation is the whole index read in one cycle minus the read position
  logic [IndexW-1:0] read_whole_q;
  logic [IndexW-1:0] read_fill_q;

  always_ff @(posedge clk_i) begin
    if (prep_stage_q == PrepLow) begin
      read_whole_q <= prep_pub.whole_index;
    end
    if (prep_stage_q == PrepClamp) begin
      read_fill_q <= read_whole_q - prep_index - IndexW'(prep_frac != '0);
    end
  end

  a_fill_whole_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prep_stage_q == PrepSlot) |-> fill_whole_q == read_fill_q);

  a_commit_read_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prep_stage_q == PrepHigh) |-> (prep_commit[IndexW-1:IndexHalfW] == $past(
      prep_pub.commit_index[IndexW-1:IndexHalfW]
  )) && (prep_whole[IndexW-1:IndexHalfW] == $past(
      prep_pub.whole_index[IndexW-1:IndexHalfW]
  )));

  a_underrun_at_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prep_stage_q == PrepSlot) && !prep_resampled_q && ($signed(
      ahead_q
  ) <= 0) |-> prep_underrun_q);

  a_slot_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prep_stage_q == PrepSlot) && in_ring_q |-> slot < prep_depth);

  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  a_bypass_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (direct_valid_q && direct_read_q) |-> bypass_ready);

  a_job_queue_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_push |-> job_room);

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));

  for (genvar s = 0; s < NumStreams; s++) begin : g_port_checks
    logic [CountW-1:0] bypass_inflight_q;
    logic [CountW-1:0] job_inflight_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bypass_inflight_q <= '0;
        job_inflight_q <= '0;
      end else begin
        bypass_inflight_q <= bypass_inflight_q
            + CountW'(grant[s] && !offer_job[s])
            - CountW'(data_valid_q && (data_tag_q.port == StreamW'(s)));
        job_inflight_q <= job_inflight_q + CountW'(grant[s] && offer_job[s])
            - CountW'(result_valid_i && (result_i.tag.port == StreamW'(s)));
      end
    end

    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_o[s] |-> space_i[s] != '0);

    a_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant[s] |-> CountW'(inflight_q[s]) < CountW'(space_i[s]));

    a_no_mixing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !((bypass_inflight_q != '0) && (job_inflight_q != '0)));

    a_one_push_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(data_valid_q && (data_tag_q.port == StreamW'(s)) && result_valid_i
          && (result_i.tag.port == StreamW'(s))));

    a_result_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (result_valid_i && (result_i.tag.port == StreamW'(s))) |-> job_inflight_q != '0);
  end

  // results come back in job order
  localparam int unsigned OrderDepth = 8;
  bmcr_entry_tag_t order_q[OrderDepth];
  logic [$clog2(OrderDepth)-1:0] order_head_q;
  logic [$clog2(OrderDepth)-1:0] order_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q <= '0;
      order_tail_q <= '0;
    end else begin
      if (job_push) begin
        order_q[order_tail_q] <= offer[issue_port].tag;
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (result_valid_i) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  a_result_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i |-> (order_head_q != order_tail_q) && (result_i.tag == order_q[order_head_q]));
`endif

endmodule
