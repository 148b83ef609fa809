`timescale 1ns / 1ps

// jitter-buffer port and resampler issue counts per word-clock period
package bmcr_budget_pkg;

  localparam int unsigned JitterBufferWords = 12_288;
  localparam int unsigned PortBusyBudget = 4_224;
  localparam int unsigned TapBudget = 4_096;

  // levels of the probed ports
  bit jb_request;
  bit tap_valid;
  bit tap_ready;
  bit wclk_edge;
  int unsigned jb_probes;
  int unsigned tap_probes;
  int unsigned edge_probes;
  int unsigned counters;

  // counting runs between start() and stop(), over whole periods only
  bit run;
  bit in_period;
  int unsigned busy;
  int unsigned taps;
  int unsigned issues;
  int unsigned lost;
  int unsigned periods;
  int unsigned over_budget;
  int unsigned worst_busy;
  int unsigned worst_taps;
  int unsigned worst_issues;
  int unsigned worst_lost;
  longint unsigned total_busy;
  longint unsigned total_taps;
  longint unsigned total_issues;

  function automatic void start();
    run = 1'b1;
    in_period = 1'b0;
    periods = 0;
    over_budget = 0;
    worst_busy = 0;
    worst_taps = 0;
    worst_issues = 0;
    worst_lost = 0;
    total_busy = 0;
    total_taps = 0;
    total_issues = 0;
  endfunction

  function automatic void stop();
    run = 1'b0;
    in_period = 1'b0;
  endfunction

  function automatic void close_period();
    periods++;
    if (busy > PortBusyBudget || taps > TapBudget) over_budget++;
    if (busy > worst_busy) worst_busy = busy;
    if (taps > worst_taps) worst_taps = taps;
    if (issues > worst_issues) worst_issues = issues;
    if (lost > worst_lost) worst_lost = lost;
    total_busy += busy;
    total_taps += taps;
    total_issues += issues;
  endfunction

  // one core cycle: an edge closes the period before it and opens the next
  function automatic void cycle();
    if (wclk_edge) begin
      if (in_period) close_period();
      in_period = run;
      busy = 0;
      taps = 0;
      issues = 0;
      lost = 0;
    end
    if (!in_period) return;
    if (jb_request) busy++;
    if (tap_valid) begin
      issues++;
      if (tap_ready) taps++;
      else lost++;
    end
  endfunction

endpackage

// request of the jitter-buffer RAM, the one RAM of 12,288 words
module bmcr_jb_port_probe #(
    parameter int unsigned Words = 1
) (
    input logic request
);
  if (Words == bmcr_budget_pkg::JitterBufferWords) begin : g_jitter_buffer
    initial bmcr_budget_pkg::jb_probes++;
    always @* bmcr_budget_pkg::jb_request = request === 1'b1;
  end
endmodule

module bmcr_tap_probe (
    input logic valid,
    input logic ready
);
  initial bmcr_budget_pkg::tap_probes++;
  always @* begin
    bmcr_budget_pkg::tap_valid = valid === 1'b1;
    bmcr_budget_pkg::tap_ready = ready === 1'b1;
  end
endmodule

module bmcr_edge_probe (
    input logic edge_pulse
);
  initial bmcr_budget_pkg::edge_probes++;
  always @* bmcr_budget_pkg::wclk_edge = edge_pulse === 1'b1;
endmodule

module bmcr_budget_counter (
    input logic clk,
    input logic rst_n
);
  initial bmcr_budget_pkg::counters++;
  always @(posedge clk) begin
    if (rst_n === 1'b1) bmcr_budget_pkg::cycle();
  end
endmodule

bind bmcr_sp_ram bmcr_jb_port_probe #(.Words(Words)) jb_port_probe (.request(req_i));
bind bmcr_resampler bmcr_tap_probe tap_probe (
    .valid(tap_rd_valid_o),
    .ready(tap_rd_ready_i)
);
bind bmcr_timebase bmcr_edge_probe edge_probe (.edge_pulse(edge_o));
bind bmcr_top bmcr_budget_counter budget_counter (
    .clk  (clk_i),
    .rst_n(rst_ni)
);
