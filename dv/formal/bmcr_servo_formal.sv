module bmcr_servo_formal
  import bmcr_pkg::*;
(
    input  logic                                clk_i,
    input  bmcr_global_ctl_t                    global_ctl_i,
    input  bmcr_stream_ctl_t                    stream_ctl_i    [NumStreams],
    input  bmcr_loop_ctl_t                      loop_ctl_i,
    input  logic                                tick_i,
    input  logic                                step_i,
    input  logic                  [PeriodW-1:0] period_i,
    input  logic                                ref_meas_valid_i,
    input  bmcr_meas_t                          ref_meas_i,
    input  logic                                ref_change_i,
    output logic signed           [  FreqW-1:0] freq_o,
    output logic                                freq_valid_o,
    output logic                                realign_o,
    output logic                                locked_o,
    output logic                                holdover_o,
    output logic                                lock_change_o,
    output logic signed           [ ErrorW-1:0] phase_error_o
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  bmcr_servo u_servo (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .global_ctl_i    (global_ctl_i),
      .stream_ctl_i    (stream_ctl_i),
      .loop_ctl_i      (loop_ctl_i),
      .tick_i          (tick_i),
      .step_i          (step_i),
      .period_i        (period_i),
      .ref_meas_valid_i(ref_meas_valid_i),
      .ref_meas_i      (ref_meas_i),
      .ref_change_i    (ref_change_i),
      .freq_o          (freq_o),
      .freq_valid_o    (freq_valid_o),
      .realign_o       (realign_o),
      .locked_o        (locked_o),
      .holdover_o      (holdover_o),
      .lock_change_o   (lock_change_o),
      .phase_error_o   (phase_error_o)
  );

endmodule
