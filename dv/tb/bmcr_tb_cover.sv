`timescale 1ns / 1ps

module bmcr_tb_cover
  import bmcr_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input bmcr_apb_req_t                       apb_req_i,
    input bmcr_apb_rsp_t                       apb_rsp_o,
    input logic                                irq_o,
    input bmcr_axis_req_t                      axis_req_i,
    input bmcr_axis_rsp_t                      axis_rsp_o,
    input bmcr_global_ctl_t                    global_ctl,
    input bmcr_stream_ctl_t                    stream_ctl       [NumStreams],
    input bmcr_ingress_pub_t                   ingress_pub      [NumStreams],
    input bmcr_ingress_evt_t                   ingress_evt      [NumStreams],
    input logic                 [NumStreams-1:0] resync,
    input bmcr_sched_evt_t                     sched_evt        [NumStreams],
    input bmcr_stream_status_t                 stream_status    [NumStreams],
    input logic                                step,
    input logic                                servo_locked,
    input logic                                servo_holdover,
    input logic                                servo_lock_change,
    input logic                                ref_change,
    input logic                 [NumStreams-1:0] rate_lock_change,
    input logic                                jb_wr_valid,
    input bmcr_jb_wr_t                         jb_wr,
    input logic                                jb_wr_ready,
    input logic                                tap_rd_valid,
    input logic                                tap_rd_ready,
    input logic                 [NumStreams-1:0] push,
    input bmcr_fifo_entry_t                    entry            [NumStreams],
    input logic                 [FifoCountW-1:0] space            [NumStreams],
    input bmcr_port_ctl_t                      port_ctl         [NumStreams]
);

  localparam int unsigned FifoEntries = 16;
  localparam int unsigned EventWindow = 8;
  localparam int unsigned RefChangeGroups = 48;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrCommit = 12'h008;
  localparam logic [ApbAddrW-1:0] StreamBase = 12'h100;
  localparam logic [ApbAddrW-1:0] StreamStride = 12'h040;
  localparam int unsigned BufferWords = 12_288;

  // AXI first beats
  logic axis_beat;
  logic axis_first_q;
  logic axis_first;
  logic [StreamW-1:0] axis_stream;

  assign axis_beat = axis_req_i.tvalid && axis_rsp_o.tready;
  assign axis_first = axis_beat && axis_first_q;
  assign axis_stream = axis_req_i.tuser.stream;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) axis_first_q <= 1'b1;
    else if (axis_beat) axis_first_q <= axis_req_i.tlast;
  end

  // APB writes and reads as they complete
  logic apb_done;
  logic apb_write;
  logic apb_read;

  assign apb_done = apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready && !apb_rsp_o.pslverr;
  assign apb_write = apb_done && apb_req_i.pwrite;
  assign apb_read = apb_done && !apb_req_i.pwrite;

  function automatic logic [31:0] merge_strobes(logic [31:0] old, logic [31:0] data,
                                                logic [3:0] strobes);
    logic [31:0] merged;
    merged = old;
    for (int b = 0; b < 4; b++) if (strobes[b]) merged[b*8+:8] = data[b*8+:8];
    return merged;
  endfunction

  // shadow and active partitions as the host wrote and committed them
  typedef struct {
    logic [31:0] cfg;
    logic [31:0] base;
    logic [31:0] depth;
    logic [31:0] fill_target;
    logic [31:0] packet_frames;
  } shadow_t;

  typedef enum int {
    RefuseFit,
    RefuseOverlap,
    RefuseDepth,
    RefuseChannels,
    RefuseRate
  } refusal_e;

  shadow_t shadow[NumStreams];
  shadow_t active[NumStreams];
  bit active_ok[NumStreams];
  bit host_enable;
  bit [4:0] refused;

  function automatic bit enabled(shadow_t cfg);
    return cfg.cfg[0];
  endfunction

  function automatic int unsigned channels(shadow_t cfg);
    return int'(cfg.cfg[12:8]);
  endfunction

  function automatic longint unsigned partition_end(shadow_t cfg);
    return longint'(cfg.base) + longint'(channels(cfg)) * longint'(cfg.depth);
  endfunction

  function automatic bit overlaps(shadow_t a, shadow_t b);
    return longint'(a.base) < partition_end(b) && longint'(b.base) < partition_end(a);
  endfunction

  // classify one commit of stream s by the rules of the interface, section Commit
  function automatic bit [4:0] commit_rules(int unsigned s);
    bit [4:0] broken;
    int unsigned limit;
    shadow_t cfg;
    cfg = shadow[s];
    broken = '0;
    if (!enabled(cfg)) return broken;
    case (cfg.cfg[17:16])
      2'd1: limit = 8;
      2'd2: limit = 4;
      default: limit = 16;
    endcase
    broken[RefuseFit] = partition_end(cfg) > BufferWords;
    for (int unsigned o = 0; o < NumStreams; o++) begin
      if (o != s && active_ok[o] && enabled(active[o]) && overlaps(cfg, active[o]))
        broken[RefuseOverlap] = 1'b1;
    end
    broken[RefuseDepth] = cfg.depth < cfg.fill_target + 64 + cfg.packet_frames;
    broken[RefuseChannels] = channels(cfg) == 0 || channels(cfg) > limit;
    broken[RefuseRate] = cfg.cfg[17:16] == 2'd3;
    return broken;
  endfunction

  always @(posedge clk_i) begin
    int unsigned s;
    int unsigned offset;
    bit [4:0] broken;
    bit [4:0] seen;
    seen = '0;
    if (rst_ni !== 1'b1) begin
      host_enable = 1'b0;
      foreach (active_ok[i]) begin
        active_ok[i] = 1'b0;
        shadow[i] = '{default: '0};
        active[i] = '{default: '0};
      end
    end else if (apb_write) begin
      if (apb_req_i.paddr >= StreamBase &&
          apb_req_i.paddr < StreamBase + NumStreams * StreamStride) begin
        s = int'((apb_req_i.paddr - StreamBase) / StreamStride);
        offset = int'((apb_req_i.paddr - StreamBase) % StreamStride);
        case (offset)
          'h00: shadow[s].cfg = merge_strobes(shadow[s].cfg, apb_req_i.pwdata, apb_req_i.pstrb);
          'h04: shadow[s].base = merge_strobes(shadow[s].base, apb_req_i.pwdata, apb_req_i.pstrb);
          'h08:
          shadow[s].depth = merge_strobes(shadow[s].depth, apb_req_i.pwdata, apb_req_i.pstrb);
          'h0C:
          shadow[s].fill_target =
              merge_strobes(shadow[s].fill_target, apb_req_i.pwdata, apb_req_i.pstrb);
          'h10:
          shadow[s].packet_frames =
              merge_strobes(shadow[s].packet_frames, apb_req_i.pwdata, apb_req_i.pstrb);
          default: ;
        endcase
      end else if (apb_req_i.paddr == AddrCtrl && apb_req_i.pstrb[0]) begin
        if (apb_req_i.pwdata[0] && !host_enable) begin
          for (int unsigned c = 0; c < NumStreams; c++) begin
            broken = commit_rules(c);
            seen |= broken;
            active[c] = shadow[c];
            active_ok[c] = broken == '0;
          end
        end
        host_enable = apb_req_i.pwdata[0];
      end else if (apb_req_i.paddr == AddrCommit && host_enable) begin
        for (int unsigned c = 0; c < NumStreams; c++) begin
          if (apb_req_i.pwdata[c] && apb_req_i.pstrb[0]) begin
            broken = commit_rules(c);
            seen |= broken;
            if (broken == '0) begin
              active[c] = shadow[c];
              active_ok[c] = 1'b1;
            end
          end
        end
      end
    end
    refused <= seen;
  end

  // commit refusals, one rule each
  cover_refuse_fit :
  cover property (@(posedge clk_i) refused[RefuseFit]);
  cover_refuse_overlap :
  cover property (@(posedge clk_i) refused[RefuseOverlap]);
  cover_refuse_depth :
  cover property (@(posedge clk_i) refused[RefuseDepth]);
  cover_refuse_channels :
  cover property (@(posedge clk_i) refused[RefuseChannels]);
  cover_refuse_rate :
  cover property (@(posedge clk_i) refused[RefuseRate]);

  // a refusal as the registers report it
  logic commit_error_read;
  assign commit_error_read = apb_read && apb_req_i.paddr >= StreamBase &&
      apb_req_i.paddr < StreamBase + NumStreams * StreamStride &&
      apb_req_i.paddr[5:0] == 6'h3C && apb_rsp_o.prdata[9];

  // first beats, starts and discontinuities per stream
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    logic first;
    logic [2*EventWindow:0] discont_q;
    logic [2*EventWindow:0] resync_q;
    logic discont_late;
    logic resync_near;
    logic start;

    assign first = axis_first && axis_stream == StreamW'(s);

    // a discontinuity resynchronizes the stream, a stale packet does not
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        discont_q <= '0;
        resync_q <= '0;
      end else begin
        discont_q <= {discont_q[2*EventWindow-1:0], ingress_evt[s].discont};
        resync_q <= {resync_q[2*EventWindow-1:0], resync[s]};
      end
    end

    assign discont_late = discont_q[EventWindow-1];
    assign resync_near = |resync_q;

    // a restart with no discontinuity on either side of it is a start
    assign start = resync_q[EventWindow] && !(|discont_q) && !ingress_evt[s].discont;
  end

  // packet kinds, one cover point per stream
  cover_in_sequence_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[0].first && ingress_pub[0].active && stream_ctl[0].enable &&
      global_ctl.enable && axis_req_i.tuser.first_index == ingress_pub[0].commit_index);
  cover_start_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) g_stream[0].start);
  cover_late_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[0].late);
  cover_gap_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[0].missing);
  cover_discontinuity_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[0].discont_late && g_stream[0].resync_near);
  cover_stale_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[0].discont_late && !g_stream[0].resync_near);
  cover_malformed_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[0].malformed);
  cover_overrun_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[0].overrun);

  cover_in_sequence_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[1].first && ingress_pub[1].active && stream_ctl[1].enable &&
      global_ctl.enable && axis_req_i.tuser.first_index == ingress_pub[1].commit_index);
  cover_start_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) g_stream[1].start);
  cover_late_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[1].late);
  cover_gap_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[1].missing);
  cover_discontinuity_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[1].discont_late && g_stream[1].resync_near);
  cover_stale_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[1].discont_late && !g_stream[1].resync_near);
  cover_malformed_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[1].malformed);
  cover_overrun_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[1].overrun);

  cover_in_sequence_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[2].first && ingress_pub[2].active && stream_ctl[2].enable &&
      global_ctl.enable && axis_req_i.tuser.first_index == ingress_pub[2].commit_index);
  cover_start_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) g_stream[2].start);
  cover_late_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[2].late);
  cover_gap_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[2].missing);
  cover_discontinuity_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[2].discont_late && g_stream[2].resync_near);
  cover_stale_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[2].discont_late && !g_stream[2].resync_near);
  cover_malformed_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[2].malformed);
  cover_overrun_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[2].overrun);

  cover_in_sequence_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[3].first && ingress_pub[3].active && stream_ctl[3].enable &&
      global_ctl.enable && axis_req_i.tuser.first_index == ingress_pub[3].commit_index);
  cover_start_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) g_stream[3].start);
  cover_late_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[3].late);
  cover_gap_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[3].missing);
  cover_discontinuity_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[3].discont_late && g_stream[3].resync_near);
  cover_stale_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_stream[3].discont_late && !g_stream[3].resync_near);
  cover_malformed_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[3].malformed);
  cover_overrun_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_evt[3].overrun);

  // rates and stream states
  logic [2:0] playing_at_rate;
  logic [4:0] in_state;

  always_comb begin
    playing_at_rate = '0;
    in_state = '0;
    for (int s = 0; s < NumStreams; s++) begin
      if (stream_status[s].state == StPlaying) playing_at_rate[stream_ctl[s].rate] = 1'b1;
      in_state[stream_status[s].state] = 1'b1;
    end
  end

  cover_rate_48k :
  cover property (@(posedge clk_i) disable iff (!rst_ni) playing_at_rate[Rate48k]);
  cover_rate_96k :
  cover property (@(posedge clk_i) disable iff (!rst_ni) playing_at_rate[Rate96k]);
  cover_rate_192k :
  cover property (@(posedge clk_i) disable iff (!rst_ni) playing_at_rate[Rate192k]);

  // the muted state is reserved and no unit enters it, so it has no cover point
  cover_state_disabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_state[StDisabled]);
  cover_state_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_state[StWaiting]);
  cover_state_aligning :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_state[StAligning]);
  cover_state_playing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_state[StPlaying]);

  // servo gear shift, holdover and rejoin
  logic locked_q;
  logic holdover_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      holdover_q <= 1'b0;
    end else begin
      locked_q <= servo_locked;
      holdover_q <= servo_holdover;
    end
  end

  cover_gear_to_tracking :
  cover property (@(posedge clk_i) disable iff (!rst_ni) servo_locked && !locked_q);
  cover_gear_to_acquisition :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !servo_locked && locked_q);
  cover_holdover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) servo_holdover && !holdover_q);
  cover_rejoin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !servo_holdover && holdover_q);

  // change of reference: the old reference goes on in place, or ramps to silence and restarts
  logic [StreamW-1:0] ref_q;
  logic [StreamW-1:0] ref_before_q;
  logic [StreamW-1:0] ref_old_q;
  logic change_open_q;
  logic change_zero_q;
  logic [7:0] change_groups_q;
  logic change_close;
  logic old_ref_group;

  assign old_ref_group = push[ref_old_q] && entry[ref_old_q].group_start;
  assign change_close = change_open_q && old_ref_group && change_groups_q == RefChangeGroups - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= '0;
      ref_before_q <= '0;
      ref_old_q <= '0;
      change_open_q <= 1'b0;
      change_zero_q <= 1'b0;
      change_groups_q <= '0;
    end else begin
      ref_q <= global_ctl.ref_select;
      if (global_ctl.ref_select != ref_q) ref_before_q <= ref_q;
      if (ref_change) begin
        ref_old_q <= ref_before_q;
        change_open_q <= 1'b1;
        change_zero_q <= 1'b0;
        change_groups_q <= '0;
      end else if (change_open_q && old_ref_group) begin
        if (entry[ref_old_q].sample == '0) change_zero_q <= 1'b1;
        change_groups_q <= change_groups_q + 1'b1;
        if (change_close) change_open_q <= 1'b0;
      end
    end
  end

  cover_ref_change_in_place :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      change_close && !change_zero_q && entry[ref_old_q].sample != '0);
  cover_ref_change_ramp :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      change_close && (change_zero_q || entry[ref_old_q].sample == '0));

  // interrupt causes: every stream event, the two global ones, and the interrupt itself
  logic [9:0] stream_event;

  always_comb begin
    stream_event = '0;
    for (int s = 0; s < NumStreams; s++) begin
      stream_event[0] |= ingress_evt[s].late;
      stream_event[1] |= ingress_evt[s].missing;
      stream_event[2] |= ingress_evt[s].discont;
      stream_event[3] |= ingress_evt[s].malformed;
      stream_event[4] |= ingress_evt[s].overrun;
      stream_event[5] |= sched_evt[s].underrun;
      stream_event[6] |= sched_evt[s].port_underrun;
      stream_event[7] |= sched_evt[s].group_missed;
      stream_event[8] |= rate_lock_change[s];
    end
    stream_event[9] = commit_error_read;
  end

  cover_irq_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stream_event[0]);
  cover_irq_missing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stream_event[1]);
  cover_irq_discont :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stream_event[2]);
  cover_irq_malformed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stream_event[3]);
  cover_irq_overrun :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stream_event[4]);
  cover_irq_underrun :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stream_event[5]);
  cover_irq_port_underrun :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stream_event[6]);
  cover_irq_group_missed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stream_event[7]);
  cover_irq_lock_change :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stream_event[8]);
  cover_irq_commit_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stream_event[9]);
  cover_irq_servo_lock_change :
  cover property (@(posedge clk_i) disable iff (!rst_ni) servo_lock_change);
  cover_irq_time_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step);
  cover_irq_asserted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o);

  // codec port FIFOs, full and empty, on any enabled port
  logic fifo_full;
  logic fifo_empty;

  always_comb begin
    fifo_full  = 1'b0;
    fifo_empty = 1'b0;
    for (int p = 0; p < NumStreams; p++) begin
      if (port_ctl[p].enable && space[p] == '0) fifo_full = 1'b1;
      if (port_ctl[p].enable && space[p] == FifoCountW'(FifoEntries)) fifo_empty = 1'b1;
    end
  end

  cover_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_full);
  cover_fifo_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_empty);

  // Arbiter conflicts on the jitter-buffer port. A data write that waits while no tap read is
  // granted lost to a reference bypass read, the only request ranked above it, and the same
  // holds for a tap read that waits while no write is granted.
  cover_arb_bypass_over_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      jb_wr_valid && !jb_wr.fill && !jb_wr_ready && !(tap_rd_valid && tap_rd_ready));
  cover_arb_bypass_over_tap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tap_rd_valid && !tap_rd_ready && !(jb_wr_valid && jb_wr_ready));
  cover_arb_fill_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      jb_wr_valid && jb_wr.fill && !jb_wr_ready);
  cover_arb_write_over_tap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      jb_wr_valid && !jb_wr.fill && tap_rd_valid && jb_wr_ready);
  cover_arb_tap_over_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      jb_wr_valid && !jb_wr.fill && tap_rd_valid && tap_rd_ready);

endmodule

`ifndef BMCR_NETLIST
bind bmcr_top bmcr_tb_cover u_cover (
    .clk_i            (clk_i),
    .rst_ni           (core_rst_n),
    .apb_req_i        (apb_req_i),
    .apb_rsp_o        (apb_rsp_o),
    .irq_o            (irq_o),
    .axis_req_i       (axis_req_i),
    .axis_rsp_o       (axis_rsp_o),
    .global_ctl       (global_ctl),
    .stream_ctl       (stream_ctl),
    .ingress_pub      (ingress_pub),
    .ingress_evt      (ingress_evt),
    .resync           (resync),
    .sched_evt        (sched_evt),
    .stream_status    (stream_status),
    .step             (step),
    .servo_locked     (servo_locked),
    .servo_holdover   (servo_holdover),
    .servo_lock_change(servo_lock_change),
    .ref_change       (ref_change),
    .rate_lock_change (rate_lock_change),
    .jb_wr_valid      (jb_wr_valid),
    .jb_wr            (jb_wr),
    .jb_wr_ready      (jb_wr_ready),
    .tap_rd_valid     (tap_rd_valid),
    .tap_rd_ready     (tap_rd_ready),
    .push             (push),
    .entry            (entry),
    .space            (space),
    .port_ctl         (port_ctl)
);
`endif
