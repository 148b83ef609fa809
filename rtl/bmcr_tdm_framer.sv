module bmcr_tdm_framer
  import bmcr_pkg::*;
#(
    parameter  int unsigned PeriodBits = 512,
    localparam int unsigned BitCountW  = $clog2(PeriodBits),
    localparam int unsigned SlotBitW   = $clog2(LaneW),
    localparam int unsigned SlotIndexW = BitCountW - SlotBitW,
    localparam int unsigned NumRates   = 3
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                wclk_i,
    output logic [NumRates-1:0]                 frame_first_o,
    output logic [NumRates-1:0]                 frame_last_o,
    output logic [NumRates-1:0][SlotIndexW-1:0] slot_o,
    output logic [SlotBitW-1:0]                 slot_bit_o,
    output logic                                slot_first_o,
    output logic                                period_start_o,
    output logic                                period_cut_o
);

  localparam logic [BitCountW-1:0] RestartEnd = BitCountW'(SampleW - 1);
  localparam logic [BitCountW-1:0] StartFirst = BitCountW'(PeriodBits / 2 - 1);
  localparam logic [BitCountW-1:0] StartFirstWrapped = BitCountW'(PeriodBits / 2);
  localparam logic [BitCountW-1:0] CountLast = BitCountW'(PeriodBits - 1);
  localparam int unsigned LateMax = 2;
  localparam int unsigned LateW = $clog2(LateMax + 1);

  logic                 wclk_q;
  logic                 wclk_last_q;
  logic                 wclk_rise;
  logic [BitCountW-1:0] count_q;
  logic [BitCountW-1:0] count_d;
  logic                 start_q;
  logic                 cut_q;
  logic                 wrapped_q;
  logic                 late_edge;
  logic                 extend;
  logic [BitCountW-1:0] start_first;
  logic [    LateW-1:0] late_q;
  logic [    LateW-1:0] late_d;

  // word clock capture
  // both flops reset high so that a word clock that is already high when the
  // reset ends is not taken for a rising edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wclk_q      <= 1'b1;
      wclk_last_q <= 1'b1;
    end else begin
      wclk_q      <= wclk_i;
      wclk_last_q <= wclk_q;
    end
  end

  assign wclk_rise = wclk_q && !wclk_last_q;

  // bit count and period boundaries
  // an edge less than half a period after the last one starts no group: while
  // the first sample is still being sent it only restarts the period, later it
  // cuts the group short
  //
  // an edge up to two bit clocks after a wrap of the count is a late edge. It
  // leaves the count running, so bit 0 is not sent twice, and the last bit of
  // the period is held that many bit clocks longer to take up the new alignment.
  assign late_edge = wclk_rise && wrapped_q && (count_q < BitCountW'(LateMax));

  // an edge exactly half a period after a wrap cuts the period, so that an edge half a period
  // early followed by a missing one gives as many period starts as the old grid
  assign start_first = wrapped_q ? StartFirstWrapped : StartFirst;
  assign extend = !wclk_rise && (count_q == CountLast) && (late_q != '0);

  always_comb begin
    late_d = late_q;
    if (late_edge) begin
      late_d = LateW'(count_q + 1'b1);
    end else if (wclk_rise) begin
      late_d = '0;
    end else if (extend) begin
      late_d = late_q - 1'b1;
    end

    if (wclk_rise && !late_edge) begin
      count_d = '0;
    end else if (extend) begin
      count_d = count_q;
    end else begin
      count_d = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      start_q   <= 1'b0;
      cut_q     <= 1'b0;
      wrapped_q <= 1'b0;
      late_q    <= '0;
    end else begin
      count_q   <= count_d;
      start_q   <= (count_d == '0) && (count_q >= start_first);
      cut_q     <= wclk_rise && !late_edge && (count_q >= RestartEnd) && (count_q < start_first);
      wrapped_q <= !wclk_rise && (count_q == CountLast || wrapped_q);
      late_q    <= late_d;
    end
  end

  assign period_start_o = start_q;
  assign period_cut_o = cut_q;

  // frame and slot decode per rate (48, 96, 192 kHz)
  assign slot_bit_o = count_q[SlotBitW-1:0];
  assign slot_first_o = (count_q[SlotBitW-1:0] == '0) && (count_q[BitCountW-1:SlotBitW] != '0);

  assign frame_first_o[Rate48k] = count_q == '0;
  assign frame_first_o[Rate96k] = count_q[BitCountW-2:0] == '0;
  assign frame_first_o[Rate192k] = count_q[BitCountW-3:0] == '0;

  assign frame_last_o[Rate48k] = 1'b1;
  assign frame_last_o[Rate96k] = count_q[BitCountW-1];
  assign frame_last_o[Rate192k] = &count_q[BitCountW-1-:2];

  assign slot_o[Rate48k] = count_q[BitCountW-1:SlotBitW];
  assign slot_o[Rate96k] = {1'b0, count_q[BitCountW-2:SlotBitW]};
  assign slot_o[Rate192k] = {2'b0, count_q[BitCountW-3:SlotBitW]};

`ifndef SYNTHESIS
  initial begin
    assert (PeriodBits == 2 ** BitCountW)
    else $fatal(1, "period must be a power of two bits");
  end

  a_start_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) period_start_o |-> count_q == '0);

  a_cut_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) period_cut_o |-> count_q == '0);

  a_start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      period_start_o |=> !period_start_o [* PeriodBits / 2 - 1]);

  a_start_or_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(period_start_o && period_cut_o));

  // verilog_format: off
  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q == '0 || count_q == $past(count_q) + 1'b1 || count_q == CountLast);

  a_late_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_q <= LateW'(LateMax));

  a_hold_while_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q == CountLast && $past(count_q) == CountLast |-> $past(late_q) != '0);
  // verilog_format: on
`endif

endmodule
