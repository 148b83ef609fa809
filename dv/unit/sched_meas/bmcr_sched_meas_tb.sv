`timescale 1ns / 1ps

module bmcr_sched_meas_tb;

  import bmcr_pkg::*;

  localparam int unsigned FrameW = 2;
  localparam real ClockPeriod = 2.604;
  localparam int unsigned EdgeCycles = 400;
  localparam int unsigned ReportDelay = 40;
  localparam logic [PeriodW-1:0] NominalPeriod = PeriodW'(64'd1_365_333_333);

  // clock, reset and dut ports
  logic clk;
  logic rst_n;
  logic [StreamW-1:0] ref_select;
  logic edge_pulse;
  bmcr_time_t edge_time;
  logic [NumStreams-1:0] report_valid;
  logic [NumStreams-1:0] align_valid;
  logic [FrameW-1:0] align_frame[NumStreams];
  logic [FrameW-1:0] align_shift[NumStreams];
  logic [DueW-1:0] align_due[NumStreams];
  logic [TsIndexW-1:0] align_head[NumStreams];
  logic [IndexW-1:0] align_commit[NumStreams];
  logic [NumStreams-1:0] align_ready;
  logic [NumStreams-1:0] align_done;
  logic align_stale;
  logic align_start;
  logic [IndexW-1:0] align_index;
  logic [NumStreams-1:0] meas_valid;
  logic [FrameW-1:0] meas_frame[NumStreams];
  logic [FrameW-1:0] meas_shift[NumStreams];
  logic [DueW-1:0] meas_due[NumStreams];
  logic [OvershootW-1:0] meas_overshoot[NumStreams];
  logic signed [ErrorW-1:0] meas_fill[NumStreams];
  logic [NumStreams-1:0] meas_ref;
  logic [NumStreams-1:0] meas_ready;
  logic ref_meas_valid;
  bmcr_meas_t ref_meas;
  logic rate_meas_valid;
  bmcr_meas_t rate_meas;

  bmcr_sched_meas dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ref_select_i     (ref_select),
      .codec_latency_i  (32'sd0),
      .edge_i           (edge_pulse),
      .edge_time_i      (edge_time),
      .period_i         (NominalPeriod),
      .period_valid_i   (1'b1),
      .report_valid_i   (report_valid),
      .align_valid_i    (align_valid),
      .align_frame_i    (align_frame),
      .align_shift_i    (align_shift),
      .align_due_i      (align_due),
      .align_head_i     (align_head),
      .align_commit_i   (align_commit),
      .align_ready_o    (align_ready),
      .align_done_o     (align_done),
      .align_stale_o    (align_stale),
      .align_start_o    (align_start),
      .align_index_o    (align_index),
      .meas_valid_i     (meas_valid),
      .meas_frame_i     (meas_frame),
      .meas_shift_i     (meas_shift),
      .meas_due_i       (meas_due),
      .meas_overshoot_i (meas_overshoot),
      .meas_fill_i      (meas_fill),
      .meas_ref_i       (meas_ref),
      .meas_ready_o     (meas_ready),
      .ref_meas_valid_o (ref_meas_valid),
      .ref_meas_o       (ref_meas),
      .rate_meas_valid_o(rate_meas_valid),
      .rate_meas_o      (rate_meas)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = !clk;

  string test_name;
  int unsigned errors;
  int unsigned checks;

  function automatic void fail(string message);
    errors++;
    $error("%s: %s", test_name, message);
  endfunction

  // word-clock edges on the nominal period, each port reporting every edge
  int unsigned cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      edge_pulse <= 1'b0;
      edge_time <= bmcr_time_t'(64'd1_000_000) << FracW;
      report_valid <= '0;
    end else begin
      cycle <= cycle + 1;
      edge_pulse <= (cycle % EdgeCycles) == 0;
      if ((cycle % EdgeCycles) == 0) edge_time <= edge_time + bmcr_time_t'(NominalPeriod);
      report_valid <= (cycle % EdgeCycles) == ReportDelay ? '1 : '0;
    end
  end

  // outputs seen since the last record was raised
  int unsigned ref_seen;
  int unsigned rate_seen;
  logic [StreamW-1:0] seen_stream;
  bmcr_time_t seen_departure;

  always @(posedge clk) begin
    if (rst_n && ref_meas_valid) begin
      ref_seen++;
      seen_stream = ref_meas.stream;
      seen_departure = ref_meas.departure;
    end
    if (rst_n && rate_meas_valid) begin
      rate_seen++;
      seen_stream = rate_meas.stream;
      seen_departure = rate_meas.departure;
    end
  end

  // one record of stream s made with role made_as_ref under ref_select made_under, then
  // finished with ref_select finished_under. As in the playout, the record is offered from the
  // cycle after its report, and the new selection comes in that cycle too.
  task automatic record(int unsigned s, bit made_as_ref, int unsigned made_under,
                        int unsigned finished_under, string what);
    bit expect_ref;
    bit expect_rate;
    expect_ref = made_as_ref && finished_under == s;
    expect_rate = !made_as_ref && finished_under != s;
    ref_select <= StreamW'(made_under);
    @(posedge clk);
    while (!report_valid[s]) @(posedge clk);
    ref_seen = 0;
    rate_seen = 0;
    meas_ref[s] <= made_as_ref;
    meas_valid[s] <= 1'b1;
    ref_select <= StreamW'(finished_under);
    @(posedge clk);
    while (!meas_ready[s]) @(posedge clk);
    meas_valid[s] <= 1'b0;
    repeat (4) @(posedge clk);
    checks++;
    if (ref_seen != int'(expect_ref) || rate_seen != int'(expect_rate)) begin
      fail($sformatf("%s: %0d reference and %0d rate measurements, expected %0d and %0d", what,
                     ref_seen, rate_seen, expect_ref, expect_rate));
    end else if ((expect_ref || expect_rate) && seen_stream != StreamW'(s)) begin
      fail($sformatf("%s: measurement of stream %0d, expected %0d", what, seen_stream, s));
    end else if ((expect_ref || expect_rate) && seen_departure != edge_time) begin
      fail($sformatf("%s: departure is not the timestamp of the reported edge", what));
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    ref_select = '0;
    align_valid = '0;
    meas_valid = '0;
    meas_ref = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      align_frame[s] = '0;
      align_shift[s] = '0;
      align_due[s] = '0;
      align_head[s] = '0;
      align_commit[s] = '0;
      meas_frame[s] = '0;
      meas_shift[s] = '0;
      meas_due[s] = DueW'(s + 1);
      meas_overshoot[s] = '0;
      meas_fill[s] = '0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_sched_meas_role";
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // two edges give a valid period and a fresh report
    repeat (2 * EdgeCycles) @(posedge clk);

    // every role kept from record to report, then every change of reference between them
    for (int unsigned s = 0; s < NumStreams; s++) begin
      for (int unsigned made = 0; made < NumStreams; made++) begin
        for (int unsigned finished = 0; finished < NumStreams; finished++) begin
          // the playout makes a reference record only while its stream is selected, and makes
          // no record while its stream waits for a change of role
          record(s, made == s, made, finished, $sformatf(
                 "stream %0d, made under reference %0d, finished under %0d", s, made, finished));
        end
      end
    end

    $display("%s: %0d records checked", test_name, checks);
    if (checks != NumStreams * NumStreams * NumStreams) fail("records missing");
    if (errors > 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
