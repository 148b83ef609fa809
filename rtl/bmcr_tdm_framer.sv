module bmcr_tdm_framer #(
    parameter  int unsigned PeriodBits = 512,
    localparam int unsigned BitCountW  = $clog2(PeriodBits)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 wclk_i,
    output logic [BitCountW-1:0] bit_count_o,
    output logic                 period_start_o
);

  logic                 wclk_q;
  logic                 wclk_last_q;
  logic                 wclk_rise;
  logic [BitCountW-1:0] count_q;
  logic [BitCountW-1:0] count_d;
  logic                 start_q;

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

  // bit count
  assign count_d   = wclk_rise ? '0 : count_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      start_q <= 1'b0;
    end else begin
      count_q <= count_d;
      start_q <= (count_d == '0) && (count_q != '0);
    end
  end

  assign bit_count_o = count_q;
  assign period_start_o = start_q;

`ifndef SYNTHESIS
  initial begin
    assert (PeriodBits == 2 ** BitCountW)
    else $fatal(1, "period must be a power of two bits");
  end

  a_start_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) period_start_o |-> bit_count_o == '0);

  a_start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) period_start_o |=> !period_start_o);

  // verilog_format: off
  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bit_count_o == '0 || bit_count_o == $past(bit_count_o) + 1'b1);
  // verilog_format: on
`endif

endmodule
