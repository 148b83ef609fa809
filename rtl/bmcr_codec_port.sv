module bmcr_codec_port
  import bmcr_pkg::*;
#(
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg,
    parameter int unsigned PeriodBits = 512,
    localparam int unsigned BitCountW = $clog2(PeriodBits)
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

    input  logic [BitCountW-1:0] bit_count_i,
    input  logic                 period_start_i,
    output logic                 fsync_o,
    output logic                 sdata_o
);

  localparam int unsigned SlotBitW = $clog2(LaneW);
  localparam int unsigned SlotIndexW = BitCountW - SlotBitW;
  localparam int unsigned CtlW = $bits(bmcr_port_ctl_t);

  typedef enum logic [1:0] {
    GroupIdle,
    GroupPlay,
    GroupDrop
  } group_state_e;

  // resets
  // each side stays in reset while either domain is, so that both fifo
  // pointers and both ends of the report toggle are cleared together
  logic both_rst_n;
  logic core_side_rst_n;
  logic bit_side_rst_n;

  assign both_rst_n = rst_ni & bclk_rst_ni;

  bmcr_reset_sync u_core_side_reset (
      .clk_i (clk_i),
      .rst_ni(both_rst_n),
      .rst_no(core_side_rst_n)
  );

  bmcr_reset_sync u_bit_side_reset (
      .clk_i (bclk_i),
      .rst_ni(both_rst_n),
      .rst_no(bit_side_rst_n)
  );

  // fifo
  logic             pop;
  logic             head_valid;
  bmcr_fifo_entry_t head;

  bmcr_async_fifo #(
      .EntryT(bmcr_fifo_entry_t),
      .Depth (Cfg.fifo_depth)
  ) u_fifo (
      .wclk_i  (clk_i),
      .wrst_ni (core_side_rst_n),
      .wflush_i(1'b0),
      .push_i  (push_i),
      .wdata_i (entry_i),
      .space_o (space_o),
      .rclk_i  (bclk_i),
      .rrst_ni (bit_side_rst_n),
      .rflush_i(1'b0),
      .pop_i   (pop),
      .rvalid_o(head_valid),
      .rdata_o (head)
  );

  // core side
  logic               live_q;
  logic               report_send;
  logic               report_arrive;
  logic               report_valid_q;
  bmcr_group_report_t report_out_q;
  bmcr_group_report_t report_q;

  always_ff @(posedge clk_i or negedge core_side_rst_n) begin
    if (!core_side_rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  bmcr_toggle_sync u_report_sync (
      .source_clk_i (bclk_i),
      .source_rst_ni(bit_side_rst_n),
      .pulse_i      (report_send),
      .dest_clk_i   (clk_i),
      .dest_rst_ni  (core_side_rst_n),
      .pulse_o      (report_arrive)
  );

  // the report is held for the whole period, so it is stable when its
  // toggle has crossed
  always_ff @(posedge clk_i or negedge core_side_rst_n) begin
    if (!core_side_rst_n) begin
      report_valid_q <= 1'b0;
      report_out_q   <= '0;
    end else begin
      report_valid_q <= report_arrive;
      if (report_arrive) begin
        report_out_q <= report_q;
      end
    end
  end

  assign live_o = live_q;
  assign report_valid_o = report_valid_q;
  assign report_o = report_out_q;

  // configuration capture
  // the synchronizers have no reset so that they hold the settled value
  // when the bit-clock reset ends, which lets the first edge take it
  bmcr_port_ctl_t ctl_sync;
  bmcr_port_ctl_t ctl_last_q;
  bmcr_port_ctl_t ctl_q;
  bmcr_port_ctl_t ctl;
  logic           ctl_changed;
  logic           ctl_quiet_q;
  logic           ctl_take;

  for (genvar b = 0; b < CtlW; b++) begin : g_ctl_sync
    bmcr_sync u_sync (
        .clk_i (bclk_i),
        .rst_ni(1'b1),
        .d_i   (ctl_i[b]),
        .q_o   (ctl_sync[b])
    );
  end

  always_ff @(posedge bclk_i) begin
    ctl_last_q <= ctl_sync;
  end

  assign ctl_changed = ctl_sync != ctl_last_q;
  assign ctl_take = period_start_i && ctl_quiet_q && !ctl_changed;
  assign ctl = ctl_take ? ctl_sync : ctl_q;

  always_ff @(posedge bclk_i or negedge bclk_rst_ni) begin
    if (!bclk_rst_ni) begin
      ctl_q       <= '0;
      ctl_quiet_q <= 1'b1;
    end else begin
      if (ctl_take) begin
        ctl_q <= ctl_sync;
      end
      if (period_start_i) begin
        ctl_quiet_q <= !ctl_changed;
      end else if (ctl_changed) begin
        ctl_quiet_q <= 1'b0;
      end
    end
  end

  // frame and slot position
  logic [ BitCountW-1:0] frame_mask;
  logic [ BitCountW-1:0] frame_bit;
  logic [SlotIndexW-1:0] slot;
  logic [  SlotBitW-1:0] slot_bit;
  logic                  slot_first;
  logic                  slot_used;
  logic                  bit_zero_again;

  always_comb begin
    unique case (ctl.rate)
      Rate96k:  frame_mask = BitCountW'(PeriodBits / 2 - 1);
      Rate192k: frame_mask = BitCountW'(PeriodBits / 4 - 1);
      default:  frame_mask = BitCountW'(PeriodBits - 1);
    endcase
  end

  assign frame_bit = bit_count_i & frame_mask;
  assign slot = frame_bit[BitCountW-1:SlotBitW];
  assign slot_bit = bit_count_i[SlotBitW-1:0];
  assign slot_first = slot_bit == '0;
  assign slot_used = ChanW'(slot) < ctl.channels;

  // a word-clock edge that lands on bit 0 holds the count there for a
  // second cycle, which repeats the bit and is not a new slot
  assign bit_zero_again = (bit_count_i == '0) && !period_start_i;

  // group state
  group_state_e                     state_q;
  group_state_e                     state_d;
  logic               [   TagW-1:0] tag_q;
  logic               [   TagW-1:0] tag_d;
  logic                             cut_q;
  logic                             cut_d;
  logic               [   TagW-1:0] play_tag;
  logic                             head_starts;
  logic                             head_follows;
  logic                             head_kept;
  logic               [SampleW-1:0] sample_q;
  logic               [SampleW-1:0] sample_d;
  bmcr_group_report_t               report_d;

  assign play_tag = tag_q - 1'b1;
  assign head_starts = head_valid && head.group_start && (head.tag == tag_q);
  assign head_follows = head_valid && !head.group_start && (head.tag == play_tag);
  assign head_kept = head.group_start && (head.tag == tag_q);

  always_comb begin
    state_d = state_q;
    tag_d = tag_q;
    cut_d = cut_q;
    sample_d = sample_q;
    report_d = report_q;
    report_send = 1'b0;
    pop = 1'b0;

    if (period_start_i) begin
      sample_d = '0;
      cut_d = 1'b0;
      if (ctl.enable) begin
        report_send = 1'b1;
        report_d.missed = !head_starts;
        report_d.tag = tag_q;
        report_d.underrun = cut_q;
        tag_d = tag_q + 1'b1;
        if (head_starts) begin
          pop = 1'b1;
          state_d = GroupPlay;
          if (slot_used) begin
            sample_d = head.sample;
          end
        end else begin
          state_d = GroupDrop;
        end
      end else begin
        state_d = GroupIdle;
      end
    end else if (slot_first && !bit_zero_again) begin
      sample_d = '0;
      if (state_q == GroupPlay && slot_used) begin
        if (head_follows) begin
          pop = 1'b1;
          sample_d = head.sample;
        end else begin
          state_d = GroupDrop;
          cut_d   = 1'b1;
        end
      end
    end

    // drop what cannot start the expected group
    if (state_q == GroupDrop && !period_start_i && head_valid && !head_kept) begin
      pop = 1'b1;
    end
  end

  always_ff @(posedge bclk_i or negedge bit_side_rst_n) begin
    if (!bit_side_rst_n) begin
      state_q  <= GroupIdle;
      tag_q    <= '0;
      cut_q    <= 1'b0;
      sample_q <= '0;
      report_q <= '0;
    end else begin
      state_q  <= state_d;
      tag_q    <= tag_d;
      cut_q    <= cut_d;
      sample_q <= sample_d;
      report_q <= report_d;
    end
  end

  // serializer
  logic [LaneW-1:0] lane;
  logic fsync_d;
  logic sdata_d;
  logic fsync_q;
  logic sdata_q;

  assign lane = {sample_d, (LaneW - SampleW)'(0)};
  assign fsync_d = frame_bit == '0;
  assign sdata_d = lane[SlotBitW'(LaneW-1)-slot_bit];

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
      slot_bit >= SlotBitW'(SampleW) |-> !sdata_d);

  a_ctl_at_period_start :
  assert property (@(posedge bclk_i) disable iff (!bclk_rst_ni) !period_start_i |=> $stable(ctl_q));
`endif

endmodule
