module bmcr_rate_est_props
  import bmcr_pkg::*;
#(
    parameter int unsigned AdjustW = 24,
    parameter int unsigned WorkW   = 34
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input bmcr_loop_ctl_t            loop_ctl_i,
    input logic        [ ErrorW-1:0] fill_limit,
    input logic        [  WorkW-1:0] sum,
    input logic signed [AdjustW-1:0] adjust_clamped,
    input logic                      write_trim,
    input logic                      write_theta,
    input logic                      write_integral,
    input logic                      commit
);

  localparam logic signed [AdjustW-1:0] RatioLimit = AdjustW'(4_294_967);

  logic signed [WorkW-1:0] trim_bound;

  assign trim_bound = $signed({2'b00, fill_limit});

  // the fill limit is set before the streams run and left alone
  p_rate_limit_static :
  assume property (@(posedge clk_i) !rst_ni || loop_ctl_i.fill_limit == $past(loop_ctl_i.fill_limit));

  // The proof cuts the loop state of every stream, so each write below is
  // checked whatever values the state held before it.
  p_rate_trim_write :
  assert property (@(posedge clk_i) !rst_ni || !(write_trim || write_theta)
      || ($signed(sum) <= trim_bound && $signed(sum) >= -trim_bound));

  p_rate_integral_write :
  assert property (@(posedge clk_i) !rst_ni || !write_integral
      || (adjust_clamped <= RatioLimit && adjust_clamped >= -RatioLimit));

  p_rate_ratio_write :
  assert property (@(posedge clk_i) !rst_ni || !commit
      || (adjust_clamped <= RatioLimit && adjust_clamped >= -RatioLimit));

endmodule
