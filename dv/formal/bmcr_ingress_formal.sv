module bmcr_ingress_formal
  import bmcr_pkg::*;
(
    input  logic                                clk_i,
    input  bmcr_axis_req_t                      axis_req_i,
    output bmcr_axis_rsp_t                      axis_rsp_o,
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

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // the register file's side: partitions that the commit accepted, changed
  // only together with a restart pulse
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    p_env_partition :
    assume property (@(posedge clk_i) !stream_ctl_i[s].enable || (stream_ctl_i[s].channels != '0
        && stream_ctl_i[s].channels <= ChanW'(16) && stream_ctl_i[s].depth != '0
        && 20'(stream_ctl_i[s].base) + 20'(stream_ctl_i[s].channels) * 20'(stream_ctl_i[s].depth)
        <= 20'(12288)));

    p_env_change_with_restart :
    assume property (@(posedge clk_i) !rst_n || restart_i[s] || stream_ctl_i[s] == $past(stream_ctl_i[s]));

    p_env_restart_with_change :
    assume property (@(posedge clk_i) !rst_n || !restart_i[s] || stream_ctl_i[s] != $past(stream_ctl_i[s]));
  end

  // the stream holds a beat until it is taken
  p_env_axis_hold :
  assume property (@(posedge clk_i) !rst_n || !$past(axis_req_i.tvalid && !axis_rsp_o.tready)
      || (axis_req_i == $past(axis_req_i)));

  bmcr_ingress u_ingress (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .axis_req_i     (axis_req_i),
      .axis_rsp_o     (axis_rsp_o),
      .now_ns_i       (now_ns_i),
      .step_i         (step_i),
      .global_ctl_i   (global_ctl_i),
      .stream_ctl_i   (stream_ctl_i),
      .restart_i      (restart_i),
      .play_i         (play_i),
      .pub_o          (pub_o),
      .resync_o       (resync_o),
      .jb_wr_valid_o  (jb_wr_valid_o),
      .jb_wr_o        (jb_wr_o),
      .jb_wr_ready_i  (jb_wr_ready_i),
      .ts_head_valid_o(ts_head_valid_o),
      .ts_head_o      (ts_head_o),
      .ts_pop_i       (ts_pop_i),
      .evt_o          (evt_o)
  );

endmodule
