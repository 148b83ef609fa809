module bmcr_sched_play
  import bmcr_pkg::*;
#(
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg,
    parameter logic [StreamW-1:0] Port = '0,
    parameter int unsigned HeadWait = 4,
    localparam int unsigned FrameW = 2
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         enable_i,
    input  logic                                         is_ref_i,
    input  bmcr_stream_ctl_t                             ctl_i,
    input  logic               [             RatioW-1:0] ratio_i,
    input  logic                                         restart_i,
    input  bmcr_ingress_pub_t                            pub_i,
    input  logic                                         resync_i,
    input  logic                                         realign_i,
    output logic                                         ref_change_o,
    input  logic                                         edge_i,
    input  logic                                         live_i,
    input  logic                                         report_valid_i,
    input  bmcr_group_report_t                           report_i,
    input  logic                                         head_valid_i,
    input  bmcr_ts_entry_t                               head_i,
    output logic                                         pop_o,
    output logic                                         head_ready_o,
    output logic                                         prep_valid_o,
    input  logic                                         prep_grant_i,
    input  logic                                         prep_done_i,
    input  logic               [               TapW-1:0] prep_first_tap_i,
    input  logic               [               TapW-1:0] prep_end_tap_i,
    input  logic               [              SlotW-1:0] prep_slot_i,
    input  logic               [           BufAddrW-1:0] prep_read_base_i,
    input  logic                                         prep_inside_i,
    input  logic                                         prep_underrun_i,
    input  logic                                         prep_in_gap_i,
    input  logic                                         prep_head_pass_i,
    input  logic                                         prep_head_equal_i,
    input  logic                                         prep_head_near_i,
    input  logic                                         prep_head_stale_i,
    input  logic               [OvershootW-PosFracW-1:0] prep_head_whole_i,
    output logic               [           TsIndexW-1:0] start_index_o,
    input  logic signed        [             ErrorW-1:0] prep_fill_i,
    input  logic                                         look_ahead_i,
    output logic               [               PosW-1:0] pos_o,
    output logic                                         resampled_o,
    output logic               [           BufAddrW-1:0] ring_base_o,
    output logic               [              SlotW-1:0] ring_depth_o,
    output logic                                         offer_valid_o,
    output logic                                         offer_job_o,
    output logic                                         offer_read_o,
    output bmcr_job_t                                    offer_o,
    input  logic                                         grant_i,
    input  logic                                         drained_i,
    output logic                                         align_valid_o,
    output logic               [             FrameW-1:0] align_frame_o,
    output logic               [             FrameW-1:0] align_shift_o,
    output logic               [               DueW-1:0] align_due_o,
    input  logic                                         align_ready_i,
    input  logic                                         align_done_i,
    input  logic                                         align_stale_i,
    input  logic                                         align_start_i,
    input  logic               [             IndexW-1:0] align_index_i,
    output logic                                         meas_valid_o,
    output logic               [             FrameW-1:0] meas_frame_o,
    output logic               [             FrameW-1:0] meas_shift_o,
    output logic               [               DueW-1:0] meas_due_o,
    output logic               [         OvershootW-1:0] meas_overshoot_o,
    output logic signed        [             ErrorW-1:0] meas_fill_o,
    output logic                                         meas_ref_o,
    input  logic                                         meas_ready_i,
    output bmcr_port_ctl_t                               port_ctl_o,
    output bmcr_play_pub_t                               play_o,
    output bmcr_stream_state_e                           state_o,
    output logic signed        [             ErrorW-1:0] status_fill_o,
    output bmcr_sched_evt_t                              evt_o
);

  localparam int unsigned SkipW = 4;
  localparam int unsigned HoldW = 2;
  localparam int unsigned SettleW = $clog2(HeadWait + 1);
  localparam logic [ShiftW-1:0] ShiftMute = ShiftW'(MuteShift);
  localparam logic [IndexW-1:0] Window = IndexW'(HistoryTaps);
  localparam logic [IndexW-1:0] Ahead = IndexW'(HistoryTaps + 1);
  localparam logic [TapW-1:0] AllTaps = TapW'(Cfg.taps);

  typedef enum logic [3:0] {
    IdleNone,
    IdleLost,
    IdleDisable,
    IdleEnable,
    IdleResync,
    IdleRestart,
    IdleRole,
    IdleAbort,
    IdleSkip,
    IdleFrame,
    IdleGroup
  } idle_action_e;

  typedef enum logic [3:0] {
    FrIdle,
    FrSettle,
    FrAlign,
    FrPrep,
    FrRecord,
    FrIssue,
    FrDrain,
    FrAdvance,
    FrCarry
  } frame_state_e;

  bmcr_stream_state_e state_q;
  frame_state_e frame_q;

  // position, mute and group state
  logic [PosW-1:0] pos_q;
  logic [ShiftW-1:0] shift_q;
  logic group_active_q;
  logic [TagW-1:0] group_tag_q;
  logic [FrameW-1:0] group_frame_q;
  logic [FrameW-1:0] group_shift_q;
  logic [ChanW-1:0] group_channels_q;
  logic abort_q;
  logic next_valid_q;
  logic [TagW-1:0] next_tag_q;
  logic [SkipW-1:0] skip_q;
  logic skipping_q;
  logic restart_pending_q;
  logic resync_pending_q;
  logic need_inactive_q;
  logic is_ref_q;
  logic realign_q;
  logic ramp_q;
  logic ref_last_q;
  logic ref_owed_q;
  logic [SettleW-1:0] settle_q;
  logic align_sent_q;
  localparam int unsigned StepW = RatioW - PosFracW + 1;

  logic [StepW-1:0] step_q;
  logic fraction_carry;
  logic [PosFracW-1:0] fraction_sum;

  assign {fraction_carry, fraction_sum} = {1'b0, pos_q[PosFracW-1:0]} + {1'b0, ratio_i[PosFracW-1:0]};
  logic prep_sent_q;

  // partition of the playout, which takes a new configuration only between groups
  logic [BufAddrW-1:0] ring_base_q;
  logic [SlotW-1:0] ring_depth_q;

  // port control
  logic port_enable_q;
  bmcr_rate_e port_rate_q;
  logic [ChanW-1:0] port_channels_q;
  logic [HoldW-1:0] hold_q;

  // measurement record of the current group, which is also the measurement sent on
  logic record_valid_q;
  logic [TagW-1:0] record_tag_q;
  logic [FrameW-1:0] record_frame_q;
  logic [FrameW-1:0] record_shift_q;
  logic [DueW-1:0] record_due_q;
  logic [OvershootW-1:0] record_overshoot_q;
  logic record_ref_q;
  logic signed [ErrorW-1:0] record_fill_q;
  logic record_fill_late_q;
  logic meas_pending_q;

  // fill sample, taken by the first frame prepared after the whole index moves
  logic commit_lsb_q;
  logic commit_moved;
  logic packet_moved_q;
  logic whole_moved;
  logic fill_due_q;
  logic fill_take_q;
  logic fill_ready;
  logic signed [ErrorW-1:0] fill_held_q;

  // frame descriptor
  logic desc_job_q;
  logic desc_read_q;
  logic [BufAddrW-1:0] desc_ring_base_q;
  logic [SlotW-1:0] desc_slot_q;
  logic [TapW-1:0] desc_first_tap_q;
  logic [TapW-1:0] desc_end_tap_q;
  logic [ChanW-1:0] channel_q;
  logic fresh_q;
  logic [TsIndexW-1:0] start_index_q;

  // derived
  logic [FrameW:0] group_frames;
  logic last_frame;
  logic head_ready;
  logic rate_change;
  logic ref_change;
  logic ref_due;
  logic ref_take;
  logic role_pending;
  logic ramp_busy;
  logic role_ready;
  logic role_due;
  logic start_ready;
  logic report_keep;
  logic [SkipW-1:0] skip_add_report;
  logic [SkipW-1:0] skip_add_abort;
  logic skip_take;
  logic record_write;
  logic record_pop;
  logic head_seen;
  logic head_unused;
  logic record_taken;
  logic record_busy;
  logic record_now;
  logic align_start_now;
  logic [ShiftW-1:0] shift_next;
  logic target_mute;
  logic issue_last;
  idle_action_e idle_action;

  assign group_frames = (FrameW + 1)'(1) << group_shift_q;
  assign last_frame   = ({1'b0, group_frame_q} + 1'b1) == group_frames;
  assign head_ready   = head_valid_i && (settle_q == '0);
  assign rate_change  = (port_rate_q != ctl_i.rate) || (port_channels_q != ctl_i.channels);
  assign ref_change   = is_ref_q != is_ref_i;
  assign role_pending = ref_change || realign_q;
  assign ramp_busy    = (state_q == StPlaying) && (shift_q != ShiftMute);
  assign role_ready   = role_pending ? !(ramp_q && ramp_busy) : ramp_q;
  assign role_due     = !group_active_q && (ref_due || role_ready);
  assign start_ready  = pub_i.whole_valid && !need_inactive_q;
  assign report_keep  = group_active_q && (group_tag_q == report_i.tag) && !report_i.missed;
  assign issue_last   = (channel_q + 1'b1) >= group_channels_q;

  // the enable arrives on its own, the latency belongs to the ingress, and the scheduler
  // compares the other indices on its shared datapath
  logic unused_inputs;
  assign unused_inputs = ^{
    ctl_i.enable,
    ctl_i.latency_ns,
    ctl_i.packet_frames,
    pub_i.commit_slot,
    pub_i.first_valid,
    pub_i.commit_index[IndexW-1:1],
    pub_i.gap_valid,
    pub_i.gap_start,
    pub_i.gap_end,
    head_i.index
  };

  // port configuration, held disabled for two periods around a change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_enable_q <= 1'b0;
      port_rate_q <= Rate48k;
      port_channels_q <= '0;
      hold_q <= '0;
    end else if (port_enable_q) begin
      if (!enable_i || rate_change) begin
        port_enable_q <= 1'b0;
        hold_q <= HoldW'(2);
      end
    end else if (hold_q != '0) begin
      if (edge_i) begin
        hold_q <= hold_q - 1'b1;
      end
    end else if (rate_change) begin
      port_rate_q <= ctl_i.rate;
      port_channels_q <= ctl_i.channels;
      hold_q <= HoldW'(2);
    end else if (enable_i) begin
      port_enable_q <= 1'b1;
    end
  end

  assign port_ctl_o.enable = port_enable_q;
  assign port_ctl_o.rate = port_rate_q;
  assign port_ctl_o.channels = port_channels_q;

  // alignment verdicts
  assign align_start_now = (frame_q == FrAlign) && align_done_i && align_start_i;

  // head check of a playing frame, against the head that the preparation compared
  assign head_seen = (frame_q == FrRecord) && prep_head_pass_i && (state_q == StPlaying)
      && head_valid_i;
  assign record_taken = record_valid_q && (record_tag_q == group_tag_q);

  // the reference records its head only at the index itself, and a resampled stream at an
  // overshoot below two samples, except for heads it had passed before it started
  always_comb begin
    if (role_pending || ramp_q) begin
      head_unused = 1'b1;
    end else if (is_ref_q) begin
      head_unused = !prep_head_equal_i;
    end else begin
      head_unused = (fresh_q && prep_head_stale_i) || !prep_head_near_i;
    end
  end

  // a group holds one record, so a second head passed in it goes unused
  assign record_write = head_seen && !head_unused && !record_taken;
  assign record_pop   = head_seen;

  // the record doubles as the measurement, so the preparation of a frame waits until the last
  // one has gone
  assign record_busy  = meas_pending_q || (report_valid_i && record_valid_q);
  assign record_now   = align_start_now || (record_write && !record_busy);

  // mute step
  assign target_mute  = (state_q != StPlaying) || prep_in_gap_i || ramp_q;

  always_comb begin
    shift_next = shift_q;
    if (target_mute && (shift_q != ShiftMute)) begin
      shift_next = shift_q + 1'b1;
    end else if (!target_mute && (shift_q != '0)) begin
      shift_next = shift_q - 1'b1;
    end
  end

  // what an idle frame slot does, by priority
  always_comb begin
    idle_action = IdleNone;
    if (frame_q != FrIdle) begin
      idle_action = IdleNone;
    end else if (!live_i) begin
      idle_action = IdleLost;
    end else if (!enable_i && (state_q != StDisabled)) begin
      idle_action = IdleDisable;
    end else if (enable_i && (state_q == StDisabled)) begin
      idle_action = IdleEnable;
    end else if (resync_pending_q) begin
      idle_action = IdleResync;
    end else if (restart_pending_q && !group_active_q) begin
      idle_action = IdleRestart;
    end else if (role_due) begin
      idle_action = IdleRole;
    end else if (group_active_q && abort_q) begin
      idle_action = IdleAbort;
    end else if (skip_q != '0) begin
      idle_action = IdleSkip;
    end else if (group_active_q) begin
      idle_action = IdleFrame;
    end else if (next_valid_q && !report_valid_i) begin
      idle_action = IdleGroup;
    end
  end

  // a new selection is announced at the first group boundary in any playout state, before a
  // ramp down, so the servo drops its lock at once. a port in reset has no group after the
  // first lost slot, so its later slots are boundaries too
  assign ref_due = is_ref_i && (ref_owed_q || !ref_last_q);
  assign ref_take = ref_due && ((idle_action == IdleRole)
      || ((idle_action == IdleLost) && !group_active_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // set, so that the selection out of reset is not taken for a change
      ref_last_q   <= 1'b1;
      ref_owed_q   <= 1'b0;
      ref_change_o <= 1'b0;
    end else begin
      ref_last_q   <= is_ref_i;
      ref_owed_q   <= ref_due && !ref_take;
      ref_change_o <= ref_take;
    end
  end

  // skip accounting
  always_comb begin
    skip_add_report = '0;
    if (report_valid_i && next_valid_q) begin
      skip_add_report = SkipW'(group_frames);
    end
    skip_add_abort = '0;
    if (idle_action == IdleAbort) begin
      skip_add_abort = SkipW'(group_frames) - SkipW'(group_frame_q);
    end else if ((frame_q == FrCarry) && !skipping_q && abort_q && !last_frame) begin
      skip_add_abort = SkipW'(group_frames) - SkipW'(group_frame_q) - 1'b1;
    end
  end

  assign skip_take = (frame_q == FrCarry) && skipping_q;

  // stream and frame control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StDisabled;
      frame_q <= FrIdle;
      ring_base_q <= '0;
      ring_depth_q <= '0;
      pos_q <= '0;
      shift_q <= ShiftMute;
      group_active_q <= 1'b0;
      group_tag_q <= '0;
      group_frame_q <= '0;
      group_shift_q <= '0;
      group_channels_q <= '0;
      abort_q <= 1'b0;
      next_valid_q <= 1'b0;
      next_tag_q <= '0;
      skip_q <= '0;
      skipping_q <= 1'b0;
      restart_pending_q <= 1'b0;
      resync_pending_q <= 1'b0;
      need_inactive_q <= 1'b0;
      is_ref_q <= 1'b0;
      realign_q <= 1'b0;
      ramp_q <= 1'b0;
      settle_q <= '0;
      align_sent_q <= 1'b0;
      step_q <= '0;
      prep_sent_q <= 1'b0;
      channel_q <= '0;
      desc_job_q <= 1'b0;
      desc_read_q <= 1'b0;
      fresh_q <= 1'b0;
      start_index_q <= '0;
      pop_o <= 1'b0;
    end else begin
      pop_o <= 1'b0;
      if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (restart_i) begin
        restart_pending_q <= 1'b1;
        need_inactive_q   <= 1'b1;
      end else if (!pub_i.active) begin
        need_inactive_q <= 1'b0;
      end
      if (resync_i) begin
        resync_pending_q <= 1'b1;
      end
      if (realign_i && is_ref_q && is_ref_i && (state_q == StPlaying)) begin
        realign_q <= 1'b1;
      end

      // reports
      skip_q <= skip_q + skip_add_report + skip_add_abort - SkipW'(skip_take);
      if (report_valid_i) begin
        next_valid_q <= 1'b1;
        next_tag_q   <= report_i.tag + 1'b1;
        if (group_active_q && !report_keep) begin
          abort_q <= 1'b1;
        end
      end

      unique case (frame_q)
        FrIdle: begin
          unique case (idle_action)
            IdleLost: begin
              group_active_q <= 1'b0;
              next_valid_q <= 1'b0;
              abort_q <= 1'b0;
              skip_q <= '0;
              if (state_q != StDisabled) begin
                state_q <= enable_i ? StWaiting : StDisabled;
              end
            end
            IdleDisable: state_q <= StDisabled;
            IdleEnable: begin
              state_q <= StWaiting;
              ring_base_q <= ctl_i.base;
              ring_depth_q <= ctl_i.depth;
              shift_q <= ShiftMute;
              is_ref_q <= is_ref_i;
              realign_q <= 1'b0;
              ramp_q <= 1'b0;
            end
            IdleResync: begin
              resync_pending_q <= 1'b0;
              if (state_q != StDisabled) begin
                state_q <= StWaiting;
              end
            end
            IdleRestart: begin
              restart_pending_q <= 1'b0;
              ring_base_q <= ctl_i.base;
              ring_depth_q <= ctl_i.depth;
              if (state_q != StDisabled) begin
                state_q <= StWaiting;
              end
            end
            IdleRole: begin
              if (ref_change && is_ref_i) begin
                // the new reference fades out before it switches to bypass
                if (ramp_busy) begin
                  ramp_q <= 1'b1;
                end else begin
                  is_ref_q <= 1'b1;
                  realign_q <= 1'b0;
                  ramp_q <= 1'b0;
                  if ((state_q == StPlaying) || (state_q == StMuted)) begin
                    state_q <= StAligning;
                  end
                end
              end else if (ref_change) begin
                // the old reference goes on in place only with enough samples ahead
                if ((state_q == StPlaying) && !ramp_q && look_ahead_i) begin
                  is_ref_q <= 1'b0;
                  realign_q <= 1'b0;
                  fresh_q <= 1'b1;
                  start_index_q <= pos_q[PosFracW+TsIndexW-1:PosFracW];
                end else if (ramp_busy) begin
                  ramp_q <= 1'b1;
                end else begin
                  is_ref_q <= 1'b0;
                  realign_q <= 1'b0;
                  ramp_q <= 1'b0;
                  if ((state_q == StPlaying) || (state_q == StAligning) || (state_q == StMuted)) begin
                    state_q <= StWaiting;
                  end
                end
              end else if (realign_q) begin
                if (ramp_busy) begin
                  ramp_q <= 1'b1;
                end else begin
                  realign_q <= 1'b0;
                  ramp_q <= 1'b0;
                  if ((state_q == StPlaying) || (state_q == StMuted)) begin
                    state_q <= StAligning;
                  end
                end
              end else begin
                ramp_q <= 1'b0;
              end
            end
            IdleAbort: begin
              group_active_q <= 1'b0;
              abort_q <= 1'b0;
            end
            IdleSkip: begin
              skipping_q <= 1'b1;
              frame_q <= FrAdvance;
            end
            IdleFrame: frame_q <= FrSettle;
            IdleGroup: begin
              next_valid_q <= 1'b0;
              group_active_q <= 1'b1;
              group_tag_q <= next_tag_q;
              group_frame_q <= '0;
              group_shift_q <= FrameW'(port_rate_q);
              group_channels_q <= port_channels_q;
              if ((state_q == StWaiting) && start_ready) begin
                if (is_ref_q) begin
                  state_q <= StAligning;
                end else begin
                  state_q <= StPlaying;
                  pos_q <= {pub_i.whole_index - IndexW'(ctl_i.fill_target), PosFracW'(0)};
                  shift_q <= ShiftMute;
                  fresh_q <= 1'b1;
                  start_index_q <= TsIndexW'(pub_i.whole_index - IndexW'(ctl_i.fill_target));
                end
              end
            end
            default: ;
          endcase
        end

        FrSettle: begin
          if (settle_q == '0) begin
            if ((state_q == StAligning) && is_ref_q && head_valid_i) begin
              frame_q <= FrAlign;
              align_sent_q <= 1'b0;
            end else begin
              frame_q <= FrPrep;
            end
          end
        end

        FrAlign: begin
          if (align_ready_i) begin
            align_sent_q <= 1'b1;
          end
          // a queue emptied meanwhile has nothing to pop
          if (align_done_i) begin
            if (align_stale_i) begin
              pop_o <= head_valid_i;
              settle_q <= SettleW'(HeadWait);
              frame_q <= FrSettle;
            end else begin
              if (align_start_i) begin
                pop_o <= head_valid_i;
                settle_q <= SettleW'(HeadWait);
                state_q <= StPlaying;
                pos_q <= {align_index_i, PosFracW'(0)};
                shift_q <= ShiftMute;
              end
              frame_q <= FrPrep;
            end
          end
        end

        FrPrep: begin
          if (prep_grant_i) begin
            prep_sent_q <= 1'b1;
          end
          if (prep_done_i) begin
            prep_sent_q <= 1'b0;
            shift_q <= shift_next;
            desc_job_q <= (state_q == StPlaying) && !is_ref_q && (shift_next != ShiftMute)
                && (prep_first_tap_i < prep_end_tap_i);
            desc_read_q <= (state_q == StPlaying) && is_ref_q && (shift_next != ShiftMute)
                && prep_inside_i;
            frame_q <= FrRecord;
          end
        end

        FrRecord: begin
          // queued heads behind the start index stay stale only until the first later one
          if (!head_valid_i || !prep_head_stale_i) begin
            fresh_q <= 1'b0;
          end
          if (record_pop) begin
            pop_o <= 1'b1;
            settle_q <= SettleW'(HeadWait);
          end
          frame_q   <= FrIssue;
          channel_q <= '0;
        end

        FrIssue: begin
          if (abort_q || !live_i || (group_channels_q == '0)) begin
            frame_q <= FrDrain;
          end else if (grant_i) begin
            channel_q <= channel_q + 1'b1;
            if (issue_last) begin
              frame_q <= FrDrain;
            end
          end
        end

        FrDrain: begin
          if (drained_i) begin
            frame_q <= FrAdvance;
            skipping_q <= 1'b0;
          end
        end

        // the fraction and its carry first, then the whole samples
        FrAdvance: begin
          frame_q <= FrCarry;
          step_q  <= '0;
          if ((state_q == StPlaying) && is_ref_q) begin
            step_q <= StepW'(1);
          end else if (state_q == StPlaying) begin
            pos_q[PosFracW-1:0] <= fraction_sum;
            step_q <= StepW'(ratio_i[RatioW-1:PosFracW]) + StepW'(fraction_carry);
          end
        end

        FrCarry: begin
          frame_q <= FrIdle;
          pos_q[PosW-1:PosFracW] <= pos_q[PosW-1:PosFracW] + IndexW'(step_q);
          if (!skipping_q) begin
            group_frame_q <= group_frame_q + 1'b1;
            if (last_frame || abort_q) begin
              group_active_q <= 1'b0;
              abort_q <= 1'b0;
            end
          end
          skipping_q <= 1'b0;
        end

        default: frame_q <= FrIdle;
      endcase
    end
  end

  // alignment request
  assign align_valid_o = (frame_q == FrAlign) && !align_sent_q && !meas_pending_q;
  assign align_frame_o = group_frame_q;
  assign align_shift_o = group_shift_q;
  assign align_due_o = head_i.due_ns;

  // frame preparation runs on the shared datapath of the scheduler
  assign prep_valid_o = (frame_q == FrPrep) && !prep_sent_q && !meas_pending_q;
  assign head_ready_o = head_ready;
  assign pos_o = pos_q;
  assign start_index_o = start_index_q;
  assign resampled_o = !is_ref_q;
  assign ring_base_o = ring_base_q;
  assign ring_depth_o = ring_depth_q;

  // descriptor
  always_ff @(posedge clk_i) begin
    if ((frame_q == FrPrep) && prep_done_i) begin
      desc_ring_base_q <= is_ref_q ? prep_read_base_i : ring_base_q;
      desc_slot_q <= prep_slot_i;
      desc_first_tap_q <= prep_first_tap_i;
      desc_end_tap_q <= prep_end_tap_i;
    end else if ((frame_q == FrIssue) && grant_i) begin
      desc_ring_base_q <= desc_ring_base_q + ring_depth_q;
    end
  end

  // the fraction, tag and shift stay put until the frame has drained
  assign offer_valid_o = (frame_q == FrIssue) && !abort_q && live_i && (group_channels_q != '0);
  assign offer_job_o = desc_job_q;
  assign offer_read_o = desc_read_q;
  assign offer_o.ring_base = desc_ring_base_q;
  assign offer_o.depth = ring_depth_q;
  assign offer_o.start_slot = desc_slot_q;
  assign offer_o.first_tap = desc_first_tap_q;
  assign offer_o.end_tap = desc_end_tap_q;
  assign offer_o.frac = pos_q[PosFracW-1:0];
  assign offer_o.tag.port = Port;
  assign offer_o.tag.group_start = (group_frame_q == '0) && (channel_q == '0);
  assign offer_o.tag.tag = group_tag_q;
  assign offer_o.tag.shift = shift_q;

  // measurement records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_tag_q <= '0;
      record_frame_q <= '0;
      record_shift_q <= '0;
      record_due_q <= '0;
      record_overshoot_q <= '0;
      record_ref_q <= 1'b0;
      record_fill_q <= '0;
      record_fill_late_q <= 1'b0;
      meas_pending_q <= 1'b0;
    end else begin
      if (meas_ready_i) begin
        meas_pending_q <= 1'b0;
      end
      if (report_valid_i && record_valid_q) begin
        record_valid_q <= 1'b0;
        if ((record_tag_q == report_i.tag) && !report_i.missed) begin
          meas_pending_q <= 1'b1;
        end
      end

      // an alignment that lands while a measurement still waits replaces it
      if (record_now) begin
        meas_pending_q <= 1'b0;
        record_valid_q <= 1'b1;
        record_tag_q <= group_tag_q;
        record_frame_q <= group_frame_q;
        record_shift_q <= group_shift_q;
        record_due_q <= head_i.due_ns;
        record_overshoot_q <= (align_start_now || is_ref_q) ? '0 : {prep_head_whole_i, pos_q[PosFracW-1:0]};
        record_ref_q <= is_ref_q;
        record_fill_late_q <= align_start_now;
      end

      // an alignment records before its frame is prepared, so its fill follows
      if ((record_now && !align_start_now) || ((frame_q == FrRecord) && record_fill_late_q)) begin
        record_fill_q <= fill_held_q;
        record_fill_late_q <= 1'b0;
      end
    end
  end

  // every commit step moves the index by one, so its lowest bit toggles. the whole index takes
  // the packet's steps once its writes are done
  assign commit_moved = pub_i.commit_index[0] != commit_lsb_q;
  assign whole_moved  = (commit_moved || packet_moved_q) && !pub_i.writing;

  // the preparation reads the whole index in the cycle after its grant, so a step seen up to
  // the grant is in the sample, and a later one leaves the flag set for the next frame
  assign fill_ready   = (frame_q == FrPrep) && prep_done_i && fill_take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_lsb_q <= 1'b0;
      packet_moved_q <= 1'b0;
      fill_due_q <= 1'b1;
      fill_take_q <= 1'b0;
      fill_held_q <= '0;
    end else begin
      commit_lsb_q   <= pub_i.commit_index[0];
      packet_moved_q <= (commit_moved || packet_moved_q) && pub_i.writing;
      if (prep_grant_i) begin
        fill_take_q <= (fill_due_q || whole_moved) && (state_q == StPlaying);
        fill_due_q  <= state_q != StPlaying;
      end else if (whole_moved || (state_q != StPlaying)) begin
        fill_due_q <= 1'b1;
      end
      if (state_q != StPlaying) begin
        fill_held_q <= '0;
      end else if (fill_ready) begin
        fill_held_q <= prep_fill_i;
      end
    end
  end

  assign meas_valid_o = meas_pending_q && !record_fill_late_q;
  assign meas_frame_o = record_frame_q;
  assign meas_shift_o = record_shift_q;
  assign meas_due_o = record_due_q;
  assign meas_overshoot_o = record_overshoot_q;
  assign meas_fill_o = record_fill_q;
  assign status_fill_o = fill_held_q;
  assign meas_ref_o = record_ref_q;

  // tail, horizon and events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      play_o <= '0;
      evt_o  <= '0;
    end else begin
      play_o.valid <= state_q == StPlaying;
      play_o.tail <= pos_q[PosW-1:PosFracW] - Window;
      play_o.horizon <= is_ref_q ? pos_q[PosW-1:PosFracW] : pos_q[PosW-1:PosFracW] + Ahead;
      evt_o.underrun <= (frame_q == FrPrep) && prep_done_i && (state_q == StPlaying)
          && prep_underrun_i;
      evt_o.group_missed <= report_valid_i && report_i.missed && (state_q == StPlaying);
      evt_o.port_underrun <= report_valid_i && (report_i.underrun || report_i.missed)
          && (state_q == StPlaying);
    end
  end

  assign state_o = state_q;

`ifndef SYNTHESIS
  a_tail_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (play_o.valid && $past(
      play_o.valid
  ) && ($past(
      state_q
  ) == StPlaying) && (state_q == StPlaying) && (is_ref_q == $past(
      is_ref_q
  ))) |-> $signed(
      play_o.tail - $past(play_o.tail)
  ) >= 0 && $signed(
      play_o.horizon - $past(play_o.horizon)
  ) >= 0);

  // the ingress keeps every sample from the tail on, so the tail must follow the read window
  a_tail_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((frame_q == FrRecord) || (frame_q == FrIssue) || (frame_q == FrDrain)
       || (frame_q == FrAdvance))
      |-> play_o.tail == pos_q[PosW-1:PosFracW] - Window);

  logic role_last_q;
  logic role_free_q;
  logic audible_q;

  always_ff @(posedge clk_i) begin
    role_last_q <= is_ref_q;
    role_free_q <= !group_active_q || (state_q == StDisabled);
    audible_q   <= (state_q == StPlaying) && (shift_q != ShiftMute);
  end

  // a stream changes role only between groups, and leaves for aligning only once silent
  a_role_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (is_ref_q != role_last_q) |-> role_free_q);

  a_bypass_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (is_ref_q && !role_last_q) |-> !audible_q);

  // one announcement per change of selection, made between groups
  a_ref_change_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_change_o |=> !ref_change_o until (is_ref_i && !ref_last_q));

  a_ref_change_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_change_o |-> $past(
      (frame_q == FrIdle) && !group_active_q
  ));

  a_align_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StAligning) |-> !audible_q);

  logic inside_q;
  logic underrun_q;

  always_ff @(posedge clk_i) begin
    if ((frame_q == FrPrep) && prep_done_i) begin
      inside_q   <= prep_inside_i;
      underrun_q <= prep_underrun_i;
    end
  end

  a_read_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (frame_q == FrIssue) && desc_read_q |-> inside_q && !underrun_q);

  a_underrun_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (frame_q == FrPrep) && prep_done_i && (state_q == StPlaying) && prep_underrun_i
      |=> evt_o.underrun);

  a_prep_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prep_done_i |-> (frame_q == FrPrep) && prep_sent_q);

  // the measurement waiting for the scheduler's pairing is the record itself
  a_record_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meas_pending_q && !meas_ready_i && !align_start_now |=> $stable(
      record_due_q
  ) && $stable(
      record_overshoot_q
  ) && $stable(
      record_frame_q
  ) && $stable(
      record_fill_q
  ));

  // the preparation waits for a pending measurement, so a record is never held up after it
  a_record_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_write |-> !record_busy);

  // a move of the whole index while playing is sampled by the next preparation
  a_fill_move_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      whole_moved && !prep_grant_i |=> fill_due_q);

  a_fill_idle_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q != StPlaying) |=> (fill_held_q == '0) && fill_due_q);

  a_job_taps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      offer_valid_o && offer_job_o |-> (offer_o.first_tap < offer_o.end_tap)
          && (offer_o.end_tap <= AllTaps) && (offer_o.start_slot < offer_o.depth));

  a_offer_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(offer_job_o && offer_read_o));

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_o |-> head_valid_i);

  a_skip_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_q <= SkipW'(12));
`endif

endmodule
