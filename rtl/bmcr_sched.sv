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
  localparam logic [ShiftW-1:0] ShiftMute = ShiftW'(MuteShift);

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
  logic [PosFracW-1:0] meas_overshoot[NumStreams];
  logic [NumStreams-1:0] meas_ref;
  logic [NumStreams-1:0] meas_ready;
  logic [NumStreams-1:0] ref_take;

  for (genvar s = 0; s < NumStreams; s++) begin : g_play
    bmcr_sched_play #(
        .Cfg (Cfg),
        .Port(StreamW'(s))
    ) u_play (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (global_ctl_i.enable && stream_ctl_i[s].enable),
        .is_ref_i        (global_ctl_i.ref_select == StreamW'(s)),
        .ctl_i           (stream_ctl_i[s]),
        .restart_i       (restart_i[s]),
        .pub_i           (pub_i[s]),
        .resync_i        (resync_i[s]),
        .realign_i       (realign_i),
        .ref_change_o    (ref_take[s]),
        .ratio_i         (ratio_i[s]),
        .edge_i          (edge_i),
        .live_i          (port_live_i[s]),
        .report_valid_i  (report_valid_i[s]),
        .report_i        (report_i[s]),
        .head_valid_i    (ts_head_valid_i[s]),
        .head_i          (ts_head_i[s]),
        .pop_o           (ts_pop_o[s]),
        .offer_valid_o   (offer_valid[s]),
        .offer_job_o     (offer_job[s]),
        .offer_read_o    (offer_read[s]),
        .offer_o         (offer[s]),
        .grant_i         (grant[s]),
        .drained_i       (drained[s]),
        .align_valid_o   (align_valid[s]),
        .align_frame_o   (align_frame[s]),
        .align_shift_o   (align_shift[s]),
        .align_due_o     (align_due[s]),
        .align_ready_i   (align_ready[s]),
        .align_done_i    (align_done[s]),
        .align_stale_i   (align_stale),
        .align_start_i   (align_start),
        .meas_valid_o    (meas_valid[s]),
        .meas_frame_o    (meas_frame[s]),
        .meas_shift_o    (meas_shift[s]),
        .meas_due_o      (meas_due[s]),
        .meas_overshoot_o(meas_overshoot[s]),
        .meas_ref_o      (meas_ref[s]),
        .meas_ready_i    (meas_ready[s]),
        .port_ctl_o      (port_ctl_o[s]),
        .play_o          (play_o[s]),
        .status_o        (status_o[s]),
        .evt_o           (evt_o[s])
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
      .align_ready_o    (align_ready),
      .align_done_o     (align_done),
      .align_stale_o    (align_stale),
      .align_start_o    (align_start),
      .meas_valid_i     (meas_valid),
      .meas_frame_i     (meas_frame),
      .meas_shift_i     (meas_shift),
      .meas_due_i       (meas_due),
      .meas_overshoot_i (meas_overshoot),
      .meas_ref_i       (meas_ref),
      .meas_ready_o     (meas_ready),
      .ref_meas_valid_o (ref_meas_valid_o),
      .ref_meas_o       (ref_meas_o),
      .rate_meas_valid_o(rate_meas_valid_o),
      .rate_meas_o      (rate_meas_o)
  );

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

  // job queue
  bmcr_job_t job_q[JobDepth];
  logic job_head_q;
  logic job_tail_q;
  logic job_push;
  logic job_pop;

  assign job_push = issue_valid && offer_job[issue_port];
  assign job_pop = job_valid_o && job_ready_i;
  assign job_valid_o = job_count_q != '0;
  assign job_o = job_q[job_head_q];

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
      job_q[job_tail_q] <= offer[issue_port];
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

  // port writes after the mute shift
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
      end else begin
        push_q[s] <= direct_hit || result_hit;
        push_d1_q[s] <= push_q[s];
        push_d2_q[s] <= push_d1_q[s];
      end
    end

    always_ff @(posedge clk_i) begin
      if (result_hit) begin
        entry_o[s].sample <= mute(result_i.sample, result_i.tag.shift);
        entry_o[s].group_start <= result_i.tag.group_start;
        entry_o[s].tag <= result_i.tag.tag;
      end else if (direct_hit) begin
        entry_o[s].sample <= data_read_q ? mute(jb_rdata_o, data_tag_q.shift) : '0;
        entry_o[s].group_start <= data_tag_q.group_start;
        entry_o[s].tag <= data_tag_q.tag;
      end
    end

    // a port in reset takes no writes, and the entry is dropped
    assign push_o[s] = push_q[s] && port_live_i[s];
  end

`ifndef SYNTHESIS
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
