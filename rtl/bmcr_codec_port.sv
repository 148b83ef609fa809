module bmcr_codec_port
  import bmcr_pkg::*;
#(
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg,
    parameter int unsigned PeriodBits = 512,
    localparam int unsigned BitCountW = $clog2(PeriodBits),
    localparam int unsigned SlotBitW = $clog2(LaneW),
    localparam int unsigned SlotIndexW = BitCountW - SlotBitW,
    localparam int unsigned NumRates = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic bclk_i,
    input logic bclk_rst_ni,

    input  logic                                push_i,
    input  bmcr_fifo_entry_t                    entry_i,
    output logic               [FifoCountW-1:0] space_o,
    output logic                                live_o,
    output logic                                report_valid_o,
    output bmcr_group_report_t                  report_o,
    input  bmcr_port_ctl_t                      ctl_i,

    input  logic [NumRates-1:0]                 frame_first_i,
    input  logic [NumRates-1:0]                 frame_last_i,
    input  logic [NumRates-1:0][SlotIndexW-1:0] slot_i,
    input  logic [SlotBitW-1:0]                 slot_bit_i,
    input  logic                                slot_first_i,
    input  logic                                period_start_i,
    input  logic                                period_cut_i,
    output logic                                fsync_o,
    output logic                                sdata_o
);

  typedef enum logic [1:0] {
    GroupIdle,
    GroupPlay,
    GroupDrop,
    GroupDone
  } group_state_e;

  // resets
  // the core side sees a bit-clock reset, and the bit side a core reset, only
  // through a synchronizer, so each side enters reset on its own clock edge.
  // a core reset holds the core side until the bit side has been in reset, so
  // that a short core reset still restarts both. the fifo pointers and the
  // report toggle are cleared only while both sides are in reset, because
  // their values cross to the other side.
  logic bit_live_sync;
  logic bit_release_q;
  logic core_ready;
  logic core_side_rst_n;
  logic core_live_sync;
  logic bit_side_rst_n;
  logic both_rst_n;

  bmcr_sync #(
      .ResetValue(1'b1)
  ) u_bit_live_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (bit_side_rst_n),
      .q_o   (bit_live_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_release_q <= 1'b0;
    end else if (!bit_live_sync) begin
      bit_release_q <= 1'b1;
    end
  end

  assign core_ready = bit_release_q && bit_live_sync;

  bmcr_reset_sync u_core_side_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni & core_ready),
      .rst_no(core_side_rst_n)
  );

  bmcr_sync #(
      .ResetValue(1'b1)
  ) u_core_live_sync (
      .clk_i (bclk_i),
      .rst_ni(bclk_rst_ni),
      .d_i   (bit_release_q),
      .q_o   (core_live_sync)
  );

  bmcr_reset_sync u_bit_side_reset (
      .clk_i (bclk_i),
      .rst_ni(bclk_rst_ni & core_live_sync),
      .rst_no(bit_side_rst_n)
  );

  assign both_rst_n = core_side_rst_n | bit_side_rst_n;

  // fifo
  // a disabled port empties its fifo, so no group left from before the
  // disable can play when the port is enabled again
  logic             pop;
  logic             flush;
  logic             head_valid;
  bmcr_fifo_entry_t head;

  bmcr_async_fifo #(
      .EntryT(bmcr_fifo_entry_t),
      .Depth (Cfg.fifo_depth)
  ) u_fifo (
      .wclk_i  (clk_i),
      .wrst_ni (core_side_rst_n),
      .wflush_i(!core_ready),
      .push_i  (push_i),
      .wdata_i (entry_i),
      .space_o (space_o),
      .rclk_i  (bclk_i),
      .rrst_ni (bit_side_rst_n),
      .rflush_i(flush),
      .pop_i   (pop),
      .rvalid_o(head_valid),
      .rdata_o (head)
  );

  // core side
  logic live_q;
  logic report_send;
  bmcr_group_report_t report_q;

  always_ff @(posedge clk_i or negedge core_side_rst_n) begin
    if (!core_side_rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  logic report_pulse;

  bmcr_toggle_sync u_report_sync (
      .source_clk_i (bclk_i),
      .source_rst_ni(both_rst_n),
      .pulse_i      (report_send),
      .dest_clk_i   (clk_i),
      .dest_rst_ni  (both_rst_n),
      .pulse_o      (report_pulse)
  );

  // the scheduler sees the port leave on the clock edge that takes the
  // synchronized bit-clock reset, before the core side reset clears the flops
  // behind these outputs. the report is read straight from the bit-clock side,
  // which holds it from one period start to the next, well past the crossing
  // of its toggle.
  assign live_o = live_q && core_ready;
  assign report_valid_o = report_pulse && core_ready;
  assign report_o = report_q;

  // configuration capture
  // only the enable is synchronized: rate and channel count change only while
  // the port is disabled, two word-clock periods or more before the enable
  // rises, and they are taken once, at the period start that enables the port
  logic           enable_sync;
  logic           ctl_take;
  bmcr_port_ctl_t ctl_q;
  bmcr_port_ctl_t ctl;

  bmcr_sync u_enable_sync (
      .clk_i (bclk_i),
      .rst_ni(bit_side_rst_n),
      .d_i   (ctl_i.enable),
      .q_o   (enable_sync)
  );

  assign ctl_take = period_start_i && enable_sync && !ctl_q.enable;

  always_comb begin
    ctl = ctl_q;
    if (period_start_i) begin
      ctl.enable = enable_sync;
    end
    if (ctl_take) begin
      ctl.rate     = ctl_i.rate;
      ctl.channels = ctl_i.channels;
    end
  end

  always_ff @(posedge bclk_i or negedge bclk_rst_ni) begin
    if (!bclk_rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= ctl;
    end
  end

  // frame and slot position at this port's rate
  logic [SlotIndexW-1:0] slot;
  logic                  frame_first;
  logic                  frame_last;
  logic                  slot_used;
  logic                  slot_last;

  always_comb begin
    unique case (ctl.rate)
      Rate96k: begin
        slot        = slot_i[Rate96k];
        frame_first = frame_first_i[Rate96k];
        frame_last  = frame_last_i[Rate96k];
      end
      Rate192k: begin
        slot        = slot_i[Rate192k];
        frame_first = frame_first_i[Rate192k];
        frame_last  = frame_last_i[Rate192k];
      end
      default: begin
        slot        = slot_i[Rate48k];
        frame_first = frame_first_i[Rate48k];
        frame_last  = frame_last_i[Rate48k];
      end
    endcase
    slot_used = ChanW'(slot) < ctl.channels;
    slot_last = frame_last && (ChanW'(slot) + 1'b1 == ctl.channels);
  end

  // group state
  group_state_e                  state_q;
  group_state_e                  state_d;
  logic               [TagW-1:0] tag_q;
  logic               [TagW-1:0] tag_d;
  logic                          cut_q;
  logic                          cut_d;
  logic                          hold_q;
  logic                          hold_d;
  logic                          play;
  logic               [TagW-1:0] play_tag;
  logic                          head_starts;
  logic                          head_follows;
  logic                          head_kept;
  logic                          sample_end;
  bmcr_group_report_t            report_d;

  assign play_tag = tag_q - 1'b1;
  assign flush = state_q == GroupIdle;
  assign head_starts = head_valid && head.group_start && (head.tag == tag_q);
  assign head_follows = head_valid && !head.group_start && (head.tag == play_tag);
  assign head_kept = head.group_start && (head.tag == tag_q);
  assign sample_end = slot_bit_i == SlotBitW'(SampleW - 1);

  // the sample of a slot is sent straight from the head of the fifo, which is
  // popped after its last bit; a restart of the period within those bits is
  // neither a start nor a cut, and the head plays again from its first bit
  always_comb begin
    state_d = state_q;
    tag_d = tag_q;
    cut_d = cut_q;
    hold_d = hold_q;
    report_d = report_q;
    report_send = 1'b0;
    pop = 1'b0;

    if (period_start_i) begin
      cut_d  = 1'b0;
      hold_d = 1'b0;
      if (ctl.enable) begin
        report_send = 1'b1;
        report_d.missed = !head_starts;
        report_d.tag = tag_q;
        report_d.underrun = cut_q;
        tag_d = tag_q + 1'b1;
        if (head_starts) begin
          state_d = slot_last ? GroupDone : GroupPlay;
          hold_d  = 1'b1;
        end else begin
          state_d = GroupDrop;
        end
      end else begin
        state_d = GroupIdle;
      end
    end else if (period_cut_i) begin
      hold_d = 1'b0;
      if (state_q == GroupPlay) begin
        state_d = GroupDrop;
        cut_d   = 1'b1;
      end
    end else if (slot_first_i) begin
      hold_d = 1'b0;
      if (state_q == GroupPlay && slot_used) begin
        if (head_follows) begin
          hold_d = 1'b1;
          if (slot_last) begin
            state_d = GroupDone;
          end
        end else begin
          state_d = GroupDrop;
          cut_d   = 1'b1;
        end
      end
    end else if (sample_end && hold_q) begin
      pop = 1'b1;
      hold_d = 1'b0;
    end

    // drop what cannot start the expected group
    if ((state_q == GroupDrop || state_q == GroupDone) && !hold_q && !period_start_i && head_valid
        && !head_kept) begin
      pop = 1'b1;
    end
  end

  always_ff @(posedge bclk_i or negedge bit_side_rst_n) begin
    if (!bit_side_rst_n) begin
      state_q <= GroupIdle;
      tag_q   <= '0;
      cut_q   <= 1'b0;
      hold_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      tag_q   <= tag_d;
      cut_q   <= cut_d;
      hold_q  <= hold_d;
    end
  end

  // the core side can still read the report while a bit-clock reset crosses
  always_ff @(posedge bclk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      report_q <= '0;
    end else begin
      report_q <= report_d;
    end
  end

  // serializer
  logic [LaneW-1:0] lane;
  logic fsync_d;
  logic sdata_d;
  logic fsync_q;
  logic sdata_q;

  assign play = (period_start_i || period_cut_i || slot_first_i) ? hold_d : hold_q;
  assign fsync_d = frame_first;
  assign lane = {head.sample, (LaneW - SampleW)'(0)};
  assign sdata_d = play && lane[SlotBitW'(LaneW-1)-slot_bit_i];

  // outputs change on the falling edge, half a bit clock before the codec
  // samples them
  always_ff @(negedge bclk_i or negedge bclk_rst_ni) begin
    if (!bclk_rst_ni) begin
      fsync_q <= 1'b0;
      sdata_q <= 1'b0;
    end else begin
      fsync_q <= fsync_d;
      sdata_q <= sdata_d;
    end
  end

  assign fsync_o = fsync_q;
  assign sdata_o = sdata_q;

`ifndef SYNTHESIS
  a_pop_needs_head :
  assert property (@(posedge bclk_i) disable iff (!bit_side_rst_n) pop |-> head_valid);

  // verilog_format: off
  a_disabled_pops_nothing :
  assert property (@(posedge bclk_i) disable iff (!bit_side_rst_n)
      !ctl.enable && !period_start_i && state_q == GroupIdle |-> !pop);
  // verilog_format: on

  a_report_at_period_start :
  assert property (@(posedge bclk_i) disable iff (!bit_side_rst_n)
      report_send |-> period_start_i && ctl.enable);

  a_report_stable :
  assert property (@(posedge bclk_i) disable iff (!bit_side_rst_n) !report_send |=> $stable(
      report_q
  ));

  a_report_spacing :
  assert property (@(posedge clk_i) disable iff (!core_side_rst_n)
      report_valid_o |=> !report_valid_o [* 16]);

  a_no_space_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !live_o |-> space_o == '0);

  a_zero_pad :
  assert property (@(posedge bclk_i) disable iff (!bclk_rst_ni)
      slot_bit_i >= SlotBitW'(SampleW) |-> !sdata_d);

  a_hold_needs_head :
  assert property (@(posedge bclk_i) disable iff (!bit_side_rst_n) hold_q |-> head_valid);

  a_hold_ends_in_slot :
  assert property (@(posedge bclk_i) disable iff (!bit_side_rst_n) slot_first_i |-> !hold_q);

  a_ctl_at_period_start :
  assert property (@(posedge bclk_i) disable iff (!bclk_rst_ni) !period_start_i |=> $stable(ctl_q));

  // rate and channel count are taken only while settled, a bit clock either
  // side of the edge that takes them. the enable is not checked here, because
  // the synchronized enable can still be high after the core has dropped it.
  // a core reset changes the configuration at any time, so it ends the check.
  // verilog_format: off
  a_ctl_settled :
  assert property (@(posedge bclk_i) disable iff (!bit_side_rst_n || !rst_ni)
      ctl_take |-> $stable(ctl_i.rate) && $stable(ctl_i.channels)
          ##1 $stable(ctl_i.rate) && $stable(ctl_i.channels));
  // verilog_format: on
`endif

endmodule
