module bmcr_rate_est_formal
  import bmcr_pkg::*;
(
    input  logic                                 clk_i,
    input  bmcr_global_ctl_t                     global_ctl_i,
    input  bmcr_stream_ctl_t                     stream_ctl_i     [NumStreams],
    input  bmcr_loop_ctl_t                       loop_ctl_i,
    input  logic                                 step_i,
    input  logic                                 rate_meas_valid_i,
    input  bmcr_meas_t                           rate_meas_i,
    input  bmcr_stream_status_t                  status_i         [NumStreams],
    output logic                                 prod_valid_o,
    output bmcr_prod_req_t                       prod_o,
    input  logic                                 prod_ready_i,
    input  logic                                 prod_rsp_valid_i,
    input  logic signed         [     ProdW-1:0] prod_rsp_i,
    output logic                [    RatioW-1:0] ratio_o          [NumStreams],
    output logic                [NumStreams-1:0] locked_o,
    output logic                [NumStreams-1:0] lock_change_o,
    output logic signed         [    ErrorW-1:0] phase_error_o    [NumStreams]
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  bmcr_rate_est u_rate_est (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .global_ctl_i     (global_ctl_i),
      .stream_ctl_i     (stream_ctl_i),
      .loop_ctl_i       (loop_ctl_i),
      .step_i           (step_i),
      .rate_meas_valid_i(rate_meas_valid_i),
      .rate_meas_i      (rate_meas_i),
      .status_i         (status_i),
      .prod_valid_o     (prod_valid_o),
      .prod_o           (prod_o),
      .prod_ready_i     (prod_ready_i),
      .prod_rsp_valid_i (prod_rsp_valid_i),
      .prod_rsp_i       (prod_rsp_i),
      .ratio_o          (ratio_o),
      .locked_o         (locked_o),
      .lock_change_o    (lock_change_o),
      .phase_error_o    (phase_error_o)
  );

endmodule
