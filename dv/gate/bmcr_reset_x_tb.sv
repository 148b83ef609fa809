`timescale 1ns / 1ps

module bmcr_reset_x_tb;

  import bmcr_pkg::*;

  localparam real CorePeriodNs = 2.604;
  localparam real BitPeriodNs = 40.690;
  localparam int unsigned BitsPerFrame = 512;
  localparam logic [LocalTimeW-1:0] NominalIncrement = LocalTimeW'(170_667);
  localparam int unsigned CoreResetCycles = 20;
  localparam int unsigned BitResetCycles = 4;
  localparam int unsigned CoreCheckCycles = 40_000;
  localparam int unsigned BitCheckCycles = 2_048;
  localparam int unsigned MaxReports = 20;
  localparam logic [ApbAddrW-1:0] RegId = '0;
  localparam logic [ApbDataW-1:0] IdValue = 32'h424D_4352;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bclk = 1'b0;
  logic bclk_rst_n = 1'b0;
  logic wclk = 1'b0;
  bmcr_apb_req_t apb_req = '0;
  bmcr_apb_rsp_t apb_rsp;
  logic irq;
  bmcr_axis_req_t axis_req = '0;
  bmcr_axis_rsp_t axis_rsp;
  logic [LocalTimeW-1:0] time_value = LocalTimeW'(64'd1_000_000_000) << FracW;
  logic signed [FreqW-1:0] synth_freq;
  logic synth_freq_valid;
  logic [NumStreams-1:0] tdm_fsync;
  logic [NumStreams-1:0] tdm_sdata;

  bmcr_top dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .bclk_i(bclk),
      .bclk_rst_ni(bclk_rst_n),
      .wclk_i(wclk),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq),
      .axis_req_i(axis_req),
      .axis_rsp_o(axis_rsp),
      .time_i(time_value),
      .synth_freq_o(synth_freq),
      .synth_freq_valid_o(synth_freq_valid),
      .tdm_fsync_o(tdm_fsync),
      .tdm_sdata_o(tdm_sdata)
  );

  // clocks, local time and word clock
  always #(CorePeriodNs / 2.0) clk = ~clk;
  always #(BitPeriodNs / 2.0) bclk = ~bclk;

  always @(posedge clk) time_value <= time_value + NominalIncrement;

  int unsigned bit_falls = 0;

  always @(negedge bclk) begin
    bit_falls <= bit_falls + 1;
    if (bit_falls % BitsPerFrame == 0) wclk <= 1'b1;
    else if (bit_falls % BitsPerFrame == BitsPerFrame / 2) wclk <= 1'b0;
  end

  // output checks, each output sampled away from the edge that drives it
  int unsigned core_checked = 0;
  int unsigned bit_checked = 0;
  int unsigned failures = 0;

  function automatic void report_unknown(string name, logic [63:0] value, string clock,
                                         int unsigned cycle);
    failures++;
    if (failures <= MaxReports) begin
      $error("%s is unknown (%b) at %s cycle %0d after reset release", name, value, clock, cycle);
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown(irq)) report_unknown("irq_o", 64'(irq), "core", core_checked);
      if ($isunknown(apb_rsp)) report_unknown("apb_rsp_o", 64'(apb_rsp), "core", core_checked);
      if ($isunknown(axis_rsp)) report_unknown("axis_rsp_o", 64'(axis_rsp), "core", core_checked);
      if ($isunknown(synth_freq_valid)) begin
        report_unknown("synth_freq_valid_o", 64'(synth_freq_valid), "core", core_checked);
      end
      core_checked <= core_checked + 1;
    end
  end

  always @(posedge bclk) begin
    if (bclk_rst_n === 1'b1) begin
      if ($isunknown(tdm_fsync)) report_unknown("tdm_fsync_o", 64'(tdm_fsync), "bit", bit_checked);
      if ($isunknown(tdm_sdata)) report_unknown("tdm_sdata_o", 64'(tdm_sdata), "bit", bit_checked);
      bit_checked <= bit_checked + 1;
    end
  end

  // one read shows that the bus answers once out of reset
  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    @(posedge clk);
    apb_req.paddr   <= addr;
    apb_req.pwrite  <= 1'b0;
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    do @(posedge clk); while (apb_rsp.pready !== 1'b1);
    data = apb_rsp.prdata;
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  initial begin : main
    logic [ApbDataW-1:0] id;

    fork
      begin
        repeat (BitResetCycles) @(negedge bclk);
        bclk_rst_n = 1'b1;
      end
      begin
        repeat (CoreResetCycles) @(posedge clk);
        rst_n <= 1'b1;
      end
    join

    repeat (100) @(posedge clk);
    apb_read(RegId, id);
    if (id !== IdValue) begin
      failures++;
      $error("ID reads %h, expected %h", id, IdValue);
    end

    wait (core_checked >= CoreCheckCycles && bit_checked >= BitCheckCycles);
    if (failures != 0) begin
      $error("reset_x: %0d unknown outputs or wrong reads", failures);
    end else begin
      $display("reset_x: every control output known for %0d core and %0d bit-clock cycles",
               core_checked, bit_checked);
      $display("PASS reset_x");
    end
    $finish;
  end

  initial begin : watchdog
    #(CorePeriodNs * (CoreCheckCycles + 10_000) + BitPeriodNs * (BitCheckCycles + 100));
    $fatal(1, "watchdog: reset_x did not end");
  end

endmodule
