`timescale 1ns / 1ps

// jitter-buffer port and resampler issue counts per word-clock period
package bmcr_budget_pkg;

  localparam int unsigned JitterBufferWords = 12_288;
  localparam int unsigned PeriodCycles = 8_000;
  localparam int unsigned MeanBusyBudget = 4_224;
  localparam int unsigned IssueBudget = 6_144;
  localparam int unsigned JobTaps = 64;
  localparam int unsigned JobIssueBudget = 128;

  // levels of the probed ports
  bit jb_request;
  bit tap_valid;
  bit tap_ready;
  bit wclk_edge;
  bit job_valid;
  bit job_ready;
  int unsigned job_reads;
  int unsigned jb_probes;
  int unsigned tap_probes;
  int unsigned edge_probes;
  int unsigned job_probes;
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

  // jobs in the resampler: tap reads still to be granted, and taps that lost the port
  int unsigned job_left[$];
  int unsigned job_lost[$];
  int unsigned jobs;
  int unsigned worst_job_lost;
  int unsigned orphan_taps;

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
    jobs = 0;
    worst_job_lost = 0;
    orphan_taps = 0;
  endfunction

  function automatic void stop();
    run = 1'b0;
    in_period = 1'b0;
  endfunction

  function automatic void close_period();
    periods++;
    if (busy > PeriodCycles || issues > IssueBudget) over_budget++;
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
    job_cycle();
    if (!in_period) return;
    if (jb_request) busy++;
    if (tap_valid) begin
      issues++;
      if (tap_ready) taps++;
      else lost++;
    end
  endfunction

  // A job accepted in a cycle is queued before that cycle's tap, which belongs to the oldest
  // job still reading. A job ends with its last granted read.
  function automatic void job_cycle();
    if (job_valid && job_ready) begin
      job_left.push_back(job_reads);
      job_lost.push_back(0);
    end
    if (tap_valid) begin
      while (job_left.size() > 0 && job_left[0] == 0) job_done();
      if (job_left.size() == 0) begin
        if (run) orphan_taps++;
      end else if (tap_ready) begin
        job_left[0]--;
      end else begin
        job_lost[0]++;
      end
    end
    while (job_left.size() > 0 && job_left[0] == 0) job_done();
  endfunction

  function automatic void job_done();
    if (run) begin
      jobs++;
      if (job_lost[0] > worst_job_lost) worst_job_lost = job_lost[0];
    end
    void'(job_left.pop_front());
    void'(job_lost.pop_front());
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

// reads of a job: its taps from first_tap to end_tap - 1
module bmcr_job_probe (
    input logic valid,
    input logic ready,
    input bmcr_pkg::bmcr_job_t job
);
  initial bmcr_budget_pkg::job_probes++;
  always @* begin
    bmcr_budget_pkg::job_valid = valid === 1'b1;
    bmcr_budget_pkg::job_ready = ready === 1'b1;
    bmcr_budget_pkg::job_reads = job.end_tap > job.first_tap ?
        int'(job.end_tap) - int'(job.first_tap) : 0;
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

`ifndef BMCR_NETLIST
bind bmcr_sp_ram bmcr_jb_port_probe #(.Words(Words)) jb_port_probe (.request(req_i));
bind bmcr_resampler bmcr_tap_probe tap_probe (
    .valid(tap_rd_valid_o),
    .ready(tap_rd_ready_i)
);
bind bmcr_resampler bmcr_job_probe job_probe (
    .valid(job_valid_i),
    .ready(job_ready_o),
    .job  (job_i)
);
bind bmcr_timebase bmcr_edge_probe edge_probe (.edge_pulse(edge_o));
bind bmcr_top bmcr_budget_counter budget_counter (
    .clk  (clk_i),
    .rst_n(rst_ni)
);
`endif
