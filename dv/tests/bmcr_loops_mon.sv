`timescale 1ns / 1ps

// measurement records seen at the loop units' ports, for the top-level loop tests
package bmcr_loops_mon_pkg;

  import bmcr_pkg::*;

  typedef struct {
    realtime at;
    bmcr_meas_t meas;
  } record_t;

  record_t rate_records[$];
  record_t ref_records[$];
  int unsigned ratio_changes[NumStreams];

  // product jobs of the rate estimator, and the frame operand each arrival expects
  typedef struct {
    realtime at;
    bmcr_prod_req_t request;
  } product_t;

  product_t expected_products[$];
  product_t issued_products[$];

  // held fill samples of the scheduler's status, and moves of the ingress commit index
  typedef struct {
    realtime at;
    logic [31:0] value;
  } fill_t;

  fill_t held_fills[NumStreams][$];
  realtime commit_moves[NumStreams][$];
  logic [IndexW-1:0] commit_values[NumStreams][$];

  // ratio of each stream as the scheduler takes it, logged when it changes
  typedef struct {
    realtime at;
    logic [RatioW-1:0] value;
  } ratio_t;

  ratio_t ratios[NumStreams][$];

  // servo events
  realtime servo_ticks[$];
  realtime servo_ref_changes[$];
  realtime servo_lock_rises[$];
  realtime servo_lock_falls[$];

  function automatic void clear();
    rate_records.delete();
    ref_records.delete();
    foreach (ratio_changes[s]) ratio_changes[s] = 0;
    expected_products.delete();
    issued_products.delete();
    foreach (held_fills[s]) held_fills[s].delete();
    foreach (commit_moves[s]) commit_moves[s].delete();
    foreach (commit_values[s]) commit_values[s].delete();
    foreach (ratios[s]) ratios[s].delete();
    servo_ticks.delete();
    servo_ref_changes.delete();
    servo_lock_rises.delete();
    servo_lock_falls.delete();
  endfunction

endpackage

module bmcr_loops_rate_mon
  import bmcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rate_meas_valid_i,
    input bmcr_meas_t rate_meas_i,
    input bmcr_stream_ctl_t stream_ctl_i[NumStreams],
    input bmcr_stream_status_t status_i[NumStreams],
    input logic prod_valid_o,
    input logic prod_ready_i,
    input bmcr_prod_req_t prod_o
);

  // the operands of the specification, with the measurement's period and the rate of its arrival
  function automatic bmcr_prod_req_t expected_request(bmcr_meas_t meas);
    bmcr_prod_req_t request;
    logic [PeriodW-1:0] frame_period;
    logic [63:0] overshoot;
    case (stream_ctl_i[meas.stream].rate)
      Rate96k: frame_period = meas.period >> 1;
      Rate192k: frame_period = meas.period >> 2;
      default: frame_period = meas.period;
    endcase
    overshoot = 64'(meas.overshoot);
    request.a = {1'b0, overshoot[33:10]};
    request.b = ProdBW'(frame_period >> 9);
    return request;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && rate_meas_valid_i === 1'b1) begin
      bmcr_loops_mon_pkg::rate_records.push_back('{$realtime, rate_meas_i});
      bmcr_loops_mon_pkg::expected_products.push_back('{$realtime, expected_request(rate_meas_i)});
    end
    if (rst_ni === 1'b1 && prod_valid_o === 1'b1 && prod_ready_i === 1'b1)
      bmcr_loops_mon_pkg::issued_products.push_back('{$realtime, prod_o});
    for (int s = 0; s < NumStreams; s++) begin
      if (rst_ni === 1'b1 && (bmcr_loops_mon_pkg::held_fills[s].size() == 0 ||
                              bmcr_loops_mon_pkg::held_fills[s][$].value !== status_i[s].fill))
        bmcr_loops_mon_pkg::held_fills[s].push_back('{$realtime, status_i[s].fill});
      if (rst_ni === 1'b1 && (bmcr_loops_mon_pkg::ratios[s].size() == 0 ||
                              bmcr_loops_mon_pkg::ratios[s][$].value !== status_i[s].ratio))
        bmcr_loops_mon_pkg::ratios[s].push_back('{$realtime, status_i[s].ratio});
    end
  end

endmodule

module bmcr_loops_commit_mon
  import bmcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input bmcr_ingress_pub_t pub_o[NumStreams]
);

  logic [IndexW-1:0] commit_before[NumStreams];

  always @(posedge clk_i) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (rst_ni === 1'b1 && pub_o[s].commit_index !== commit_before[s]) begin
        bmcr_loops_mon_pkg::commit_moves[s].push_back($realtime);
        bmcr_loops_mon_pkg::commit_values[s].push_back(pub_o[s].commit_index);
      end
      commit_before[s] <= pub_o[s].commit_index;
    end
  end

endmodule

module bmcr_loops_servo_mon
  import bmcr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ref_meas_valid_i,
    input bmcr_meas_t ref_meas_i,
    input logic tick_i,
    input logic ref_change_i,
    input logic locked_o
);

  logic locked_before;

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && ref_meas_valid_i === 1'b1)
      bmcr_loops_mon_pkg::ref_records.push_back('{$realtime, ref_meas_i});
    if (rst_ni === 1'b1 && tick_i === 1'b1) bmcr_loops_mon_pkg::servo_ticks.push_back($realtime);
    if (rst_ni === 1'b1 && ref_change_i === 1'b1)
      bmcr_loops_mon_pkg::servo_ref_changes.push_back($realtime);
    if (rst_ni === 1'b1 && locked_o === 1'b1 && locked_before === 1'b0)
      bmcr_loops_mon_pkg::servo_lock_rises.push_back($realtime);
    if (rst_ni === 1'b1 && locked_o === 1'b0 && locked_before === 1'b1)
      bmcr_loops_mon_pkg::servo_lock_falls.push_back($realtime);
    locked_before <= (rst_ni === 1'b1) ? locked_o : 1'b0;
  end

endmodule

`ifndef BMCR_NETLIST
bind bmcr_rate_est bmcr_loops_rate_mon loops_rate_mon (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rate_meas_valid_i(rate_meas_valid_i),
    .rate_meas_i(rate_meas_i),
    .stream_ctl_i(stream_ctl_i),
    .status_i(status_i),
    .prod_valid_o(prod_valid_o),
    .prod_ready_i(prod_ready_i),
    .prod_o(prod_o)
);

bind bmcr_ingress bmcr_loops_commit_mon loops_commit_mon (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pub_o(pub_o)
);

bind bmcr_servo bmcr_loops_servo_mon loops_servo_mon (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ref_meas_valid_i(ref_meas_valid_i),
    .ref_meas_i(ref_meas_i),
    .tick_i(tick_i),
    .ref_change_i(ref_change_i),
    .locked_o(locked_o)
);
`endif
