module bmcr_rate_est_props
  import bmcr_pkg::*;
#(
    parameter int unsigned AdjustW = 24
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input bmcr_loop_ctl_t            loop_ctl_i,
    input logic signed [AdjustW-1:0] integral_q [NumStreams],
    input logic signed [ ErrorW-1:0] theta_q    [NumStreams],
    input logic signed [ ErrorW-1:0] trim_q     [NumStreams],
    input logic        [ ErrorW-1:0] fill_limit,
    input logic        [ RatioW-1:0] ratio_o    [NumStreams],
    input logic        [NumStreams-1:0] first_q
);

  localparam logic signed [ErrorW-1:0] RatioLimit = 32'sd4_294_967;
  localparam logic [RatioW-1:0] RatioHigh = RatioW'(64'h1_0000_0000 + 64'd4_294_967);
  localparam logic [RatioW-1:0] RatioLow = RatioW'(64'h1_0000_0000 - 64'd4_294_967);

  // the fill limit is set before the streams run and left alone
  p_rate_limit_static :
  assume property (@(posedge clk_i) !rst_ni || loop_ctl_i.fill_limit == $past(loop_ctl_i.fill_limit));

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    p_rate_integral_clamp :
    assert property (@(posedge clk_i) !rst_ni || (ErrorW'(integral_q[s]) <= RatioLimit
        && ErrorW'(integral_q[s]) >= -RatioLimit));

    // trim and theta are loaded by a stream's first measurement
    p_rate_theta_clamp :
    assert property (@(posedge clk_i) !rst_ni || first_q[s] || ($signed(theta_q[s]) <= $signed(fill_limit)
        && $signed(theta_q[s]) >= -$signed(fill_limit)));

    p_rate_trim_clamp :
    assert property (@(posedge clk_i) !rst_ni || first_q[s] || ($signed(trim_q[s]) <= $signed(fill_limit)
        && $signed(trim_q[s]) >= -$signed(fill_limit)));

    p_rate_ratio_range :
    assert property (@(posedge clk_i) !rst_ni || (ratio_o[s] <= RatioHigh && ratio_o[s] >= RatioLow));
  end

endmodule
