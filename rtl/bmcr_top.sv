module bmcr_top
  import bmcr_pkg::*;
#(
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg,
    parameter type apb_req_t = bmcr_apb_req_t,
    parameter type apb_rsp_t = bmcr_apb_rsp_t,
    parameter type axis_req_t = bmcr_axis_req_t,
    parameter type axis_rsp_t = bmcr_axis_rsp_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         bclk_i,
    input  logic                         bclk_rst_ni,
    input  logic                         wclk_i,
    input  apb_req_t                     apb_req_i,
    output apb_rsp_t                     apb_rsp_o,
    output logic                         irq_o,
    input  axis_req_t                    axis_req_i,
    output axis_rsp_t                    axis_rsp_o,
    input  logic        [LocalTimeW-1:0] time_i,
    output logic signed [     FreqW-1:0] synth_freq_o,
    output logic                         synth_freq_valid_o,
    output logic        [NumStreams-1:0] tdm_fsync_o,
    output logic        [NumStreams-1:0] tdm_sdata_o
);

  // resets
  logic core_rst_n;
  logic bit_rst_n;

  bmcr_reset_sync u_core_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  bmcr_reset_sync u_bit_reset_sync (
      .clk_i (bclk_i),
      .rst_ni(bclk_rst_ni),
      .rst_no(bit_rst_n)
  );

  // time base
  logic [LocalTimeW-1:0] now;
  logic step;
  logic edge_pulse;
  bmcr_time_t edge_time;
  logic [PeriodW-1:0] period;
  logic period_valid;
  logic tick;

  bmcr_timebase #(
      .Cfg(Cfg)
  ) u_timebase (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .time_i        (time_i),
      .wclk_i        (wclk_i),
      .now_o         (now),
      .step_o        (step),
      .edge_o        (edge_pulse),
      .edge_time_o   (edge_time),
      .period_o      (period),
      .period_valid_o(period_valid),
      .tick_o        (tick)
  );

  // loop status
  logic servo_locked;
  logic servo_holdover;
  logic servo_lock_change;
  logic signed [ErrorW-1:0] servo_phase_error;
  logic [NumStreams-1:0] rate_locked;
  logic [NumStreams-1:0] rate_lock_change;
  logic signed [ErrorW-1:0] rate_phase_error[NumStreams];

  // registers
  bmcr_global_ctl_t global_ctl;
  bmcr_stream_ctl_t stream_ctl[NumStreams];
  bmcr_loop_ctl_t loop_ctl;
  logic [NumStreams-1:0] restart;
  logic coef_req_valid;
  bmcr_coef_req_t coef_req;
  logic coef_req_ready;
  logic coef_rsp_valid;
  logic [CoefWordW-1:0] coef_rsp_rdata;
  bmcr_ingress_evt_t ingress_evt[NumStreams];
  bmcr_sched_evt_t sched_evt[NumStreams];
  bmcr_stream_status_t stream_status[NumStreams];

  bmcr_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (core_rst_n),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp_o),
      .irq_o              (irq_o),
      .global_ctl_o       (global_ctl),
      .stream_ctl_o       (stream_ctl),
      .loop_ctl_o         (loop_ctl),
      .restart_o          (restart),
      .coef_req_valid_o   (coef_req_valid),
      .coef_req_o         (coef_req),
      .coef_req_ready_i   (coef_req_ready),
      .coef_rsp_valid_i   (coef_rsp_valid),
      .coef_rsp_rdata_i   (coef_rsp_rdata),
      .ingress_evt_i      (ingress_evt),
      .sched_evt_i        (sched_evt),
      .status_i           (stream_status),
      .step_i             (step),
      .servo_locked_i     (servo_locked),
      .servo_holdover_i   (servo_holdover),
      .servo_lock_change_i(servo_lock_change),
      .servo_freq_i       (synth_freq_o),
      .servo_phase_error_i(servo_phase_error),
      .rate_locked_i      (rate_locked),
      .rate_lock_change_i (rate_lock_change),
      .rate_phase_error_i (rate_phase_error)
  );

  // ingress
  bmcr_ingress_pub_t ingress_pub[NumStreams];
  logic [NumStreams-1:0] resync;
  bmcr_play_pub_t play_pub[NumStreams];
  logic jb_wr_valid;
  bmcr_jb_wr_t jb_wr;
  logic jb_wr_ready;
  logic [NumStreams-1:0] ts_head_valid;
  bmcr_ts_entry_t ts_head[NumStreams];
  logic [NumStreams-1:0] ts_pop;

  bmcr_ingress #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_ingress (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .axis_req_i     (axis_req_i),
      .axis_rsp_o     (axis_rsp_o),
      .now_ns_i       (now[LocalTimeW-1:FracW]),
      .step_i         (step),
      .global_ctl_i   (global_ctl),
      .stream_ctl_i   (stream_ctl),
      .restart_i      (restart),
      .play_i         (play_pub),
      .pub_o          (ingress_pub),
      .resync_o       (resync),
      .jb_wr_valid_o  (jb_wr_valid),
      .jb_wr_o        (jb_wr),
      .jb_wr_ready_i  (jb_wr_ready),
      .ts_head_valid_o(ts_head_valid),
      .ts_head_o      (ts_head),
      .ts_pop_i       (ts_pop),
      .evt_o          (ingress_evt)
  );

  // scheduler
  logic [RatioW-1:0] ratio[NumStreams];
  logic tap_rd_valid;
  logic [BufAddrW-1:0] tap_rd_addr;
  logic tap_rd_ready;
  logic [SampleW-1:0] jb_rdata;
  logic job_valid;
  bmcr_job_t job;
  logic job_ready;
  logic result_valid;
  bmcr_job_result_t result;
  bmcr_port_ctl_t port_ctl[NumStreams];
  logic [NumStreams-1:0] port_live;
  logic [NumStreams-1:0] push;
  bmcr_fifo_entry_t entry[NumStreams];
  logic [FifoCountW-1:0] space[NumStreams];
  logic [NumStreams-1:0] report_valid;
  bmcr_group_report_t report[NumStreams];
  logic ref_meas_valid;
  bmcr_meas_t ref_meas;
  logic rate_meas_valid;
  bmcr_meas_t rate_meas;

  logic realign;
  logic ref_change;

  bmcr_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .global_ctl_i     (global_ctl),
      .stream_ctl_i     (stream_ctl),
      .restart_i        (restart),
      .pub_i            (ingress_pub),
      .resync_i         (resync),
      .play_o           (play_pub),
      .ts_head_valid_i  (ts_head_valid),
      .ts_head_i        (ts_head),
      .ts_pop_o         (ts_pop),
      .edge_i           (edge_pulse),
      .edge_time_i      (edge_time),
      .period_i         (period),
      .period_valid_i   (period_valid),
      .ratio_i          (ratio),
      .jb_wr_valid_i    (jb_wr_valid),
      .jb_wr_i          (jb_wr),
      .jb_wr_ready_o    (jb_wr_ready),
      .tap_rd_valid_i   (tap_rd_valid),
      .tap_rd_addr_i    (tap_rd_addr),
      .tap_rd_ready_o   (tap_rd_ready),
      .jb_rdata_o       (jb_rdata),
      .job_valid_o      (job_valid),
      .job_o            (job),
      .job_ready_i      (job_ready),
      .result_valid_i   (result_valid),
      .result_i         (result),
      .port_ctl_o       (port_ctl),
      .port_live_i      (port_live),
      .push_o           (push),
      .entry_o          (entry),
      .space_i          (space),
      .report_valid_i   (report_valid),
      .report_i         (report),
      .ref_meas_valid_o (ref_meas_valid),
      .ref_meas_o       (ref_meas),
      .rate_meas_valid_o(rate_meas_valid),
      .rate_meas_o      (rate_meas),
      .status_o         (stream_status),
      .evt_o            (sched_evt),
      .realign_i        (realign),
      .ref_change_o     (ref_change)
  );

  // resampler
  logic prod_valid;
  bmcr_prod_req_t prod;
  logic prod_ready;
  logic prod_rsp_valid;
  logic signed [ProdW-1:0] prod_rsp;

  bmcr_resampler #(
      .Cfg(Cfg)
  ) u_resampler (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .job_valid_i     (job_valid),
      .job_i           (job),
      .job_ready_o     (job_ready),
      .result_valid_o  (result_valid),
      .result_o        (result),
      .tap_rd_valid_o  (tap_rd_valid),
      .tap_rd_addr_o   (tap_rd_addr),
      .tap_rd_ready_i  (tap_rd_ready),
      .jb_rdata_i      (jb_rdata),
      .prod_valid_i    (prod_valid),
      .prod_i          (prod),
      .prod_ready_o    (prod_ready),
      .prod_rsp_valid_o(prod_rsp_valid),
      .prod_rsp_o      (prod_rsp),
      .coef_req_valid_i(coef_req_valid),
      .coef_req_i      (coef_req),
      .coef_req_ready_o(coef_req_ready),
      .coef_rsp_valid_o(coef_rsp_valid),
      .coef_rsp_rdata_o(coef_rsp_rdata)
  );

  // bit-clock framer
  localparam int unsigned PeriodBits = 512;
  localparam int unsigned NumRates = 3;
  localparam int unsigned SlotBitW = $clog2(LaneW);
  localparam int unsigned SlotIndexW = $clog2(PeriodBits) - SlotBitW;

  logic [NumRates-1:0]                 frame_first;
  logic [NumRates-1:0]                 frame_last;
  logic [NumRates-1:0][SlotIndexW-1:0] slot;
  logic [SlotBitW-1:0]                 slot_bit;
  logic                                slot_first;
  logic                                period_start;
  logic                                period_cut;

  bmcr_tdm_framer #(
      .PeriodBits(PeriodBits)
  ) u_framer (
      .clk_i         (bclk_i),
      .rst_ni        (bit_rst_n),
      .wclk_i        (wclk_i),
      .frame_first_o (frame_first),
      .frame_last_o  (frame_last),
      .slot_o        (slot),
      .slot_bit_o    (slot_bit),
      .slot_first_o  (slot_first),
      .period_start_o(period_start),
      .period_cut_o  (period_cut)
  );

  // codec ports
  for (genvar p = 0; p < NumStreams; p++) begin : g_port
    bmcr_codec_port #(
        .Cfg       (Cfg),
        .PeriodBits(PeriodBits)
    ) u_port (
        .clk_i         (clk_i),
        .rst_ni        (core_rst_n),
        .bclk_i        (bclk_i),
        .bclk_rst_ni   (bit_rst_n),
        .push_i        (push[p]),
        .entry_i       (entry[p]),
        .space_o       (space[p]),
        .live_o        (port_live[p]),
        .report_valid_o(report_valid[p]),
        .report_o      (report[p]),
        .ctl_i         (port_ctl[p]),
        .frame_first_i (frame_first),
        .frame_last_i  (frame_last),
        .slot_i        (slot),
        .slot_bit_i    (slot_bit),
        .slot_first_i  (slot_first),
        .period_start_i(period_start),
        .period_cut_i  (period_cut),
        .fsync_o       (tdm_fsync_o[p]),
        .sdata_o       (tdm_sdata_o[p])
    );
  end

  // media clock servo
  bmcr_servo #(
      .Cfg(Cfg)
  ) u_servo (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .global_ctl_i    (global_ctl),
      .stream_ctl_i    (stream_ctl),
      .loop_ctl_i      (loop_ctl),
      .tick_i          (tick),
      .step_i          (step),
      .period_i        (period),
      .ref_meas_valid_i(ref_meas_valid),
      .ref_meas_i      (ref_meas),
      .ref_change_i    (ref_change),
      .freq_o          (synth_freq_o),
      .freq_valid_o    (synth_freq_valid_o),
      .realign_o       (realign),
      .locked_o        (servo_locked),
      .holdover_o      (servo_holdover),
      .lock_change_o   (servo_lock_change),
      .phase_error_o   (servo_phase_error)
  );

  // rate estimator
  bmcr_rate_est #(
      .Cfg(Cfg)
  ) u_rate_est (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .global_ctl_i     (global_ctl),
      .stream_ctl_i     (stream_ctl),
      .loop_ctl_i       (loop_ctl),
      .step_i           (step),
      .rate_meas_valid_i(rate_meas_valid),
      .rate_meas_i      (rate_meas),
      .status_i         (stream_status),
      .prod_valid_o     (prod_valid),
      .prod_o           (prod),
      .prod_ready_i     (prod_ready),
      .prod_rsp_valid_i (prod_rsp_valid),
      .prod_rsp_i       (prod_rsp),
      .ratio_o          (ratio),
      .locked_o         (rate_locked),
      .lock_change_o    (rate_lock_change),
      .phase_error_o    (rate_phase_error)
  );

endmodule
