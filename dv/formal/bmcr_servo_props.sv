module bmcr_servo_props
  import bmcr_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input bmcr_loop_ctl_t             loop_ctl_i,
    input logic signed    [FreqW-1:0] integral_q,
    input logic signed    [FreqW-1:0] output_q,
    input logic           [FreqW-1:0] limit_q,
    input logic signed    [FreqW-1:0] freq_o,
    input logic                       freq_valid_o
);

  // the limit register follows the register file one cycle later
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // the limit is set before the servo is enabled and left alone
  p_servo_limit_static :
  assume property (@(posedge clk_i) !rst_ni || loop_ctl_i.freq_limit == $past(loop_ctl_i.freq_limit));

  p_servo_integral_clamp :
  assert property (@(posedge clk_i) !rst_ni || !settled_q || ($signed(integral_q) <= $signed(limit_q)
      && $signed(integral_q) >= -$signed(limit_q)));

  p_servo_output_clamp :
  assert property (@(posedge clk_i) !rst_ni || !settled_q || ($signed(output_q) <= $signed(limit_q)
      && $signed(output_q) >= -$signed(limit_q)));

  p_servo_word_clamp :
  assert property (@(posedge clk_i) !rst_ni || !settled_q || !freq_valid_o
      || ($signed(freq_o) <= $signed(limit_q) && $signed(freq_o) >= -$signed(limit_q)));

endmodule
