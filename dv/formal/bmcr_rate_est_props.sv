module bmcr_rate_est_props
  import bmcr_pkg::*;
#(
    parameter int unsigned AdjustW = 24,
    parameter int unsigned WorkW   = 34
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input bmcr_loop_ctl_t               loop_ctl_i,
    input logic           [  WorkW-1:0] sum,
    input logic signed    [AdjustW-1:0] adjust_clamped,
    input logic                         write_trim,
    input logic                         write_theta,
    input logic                         write_integral,
    input logic                         commit
);

  localparam logic signed [AdjustW-1:0] RatioLimit = AdjustW'(4_294_967);

  // A trim write is compared one cycle and clamped or negated in the next, so the
  // fill limit can change between the two. Each write is held to the largest limit
  // of its own cycle and the two before it.
  localparam logic [ErrorW-1:0] LimitMax = {1'b0, {(ErrorW - 1) {1'b1}}};

  logic [ErrorW-1:0] fill_limit;
  logic [ErrorW-1:0] limit_last_q;
  logic [ErrorW-1:0] limit_before_q;
  logic [ErrorW-1:0] limit_recent;
  logic signed [WorkW-1:0] trim_bound;
  logic signed [WorkW-1:0] written;

  // limits of 2^31 or more act as 2^31 - 1
  assign fill_limit = loop_ctl_i.fill_limit[ErrorW-1] ? LimitMax : loop_ctl_i.fill_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_last_q   <= '0;
      limit_before_q <= '0;
    end else begin
      limit_last_q   <= fill_limit;
      limit_before_q <= limit_last_q;
    end
  end

  always_comb begin
    limit_recent = fill_limit;
    if (limit_last_q > limit_recent) begin
      limit_recent = limit_last_q;
    end
    if (limit_before_q > limit_recent) begin
      limit_recent = limit_before_q;
    end
  end

  assign trim_bound = $signed({2'b00, limit_recent});
  assign written = $signed(sum);

  // The proof cuts the loop state of every stream, so each write below is
  // checked whatever values the state held before it.
  p_rate_trim_write :
  assert property (@(posedge clk_i) !rst_ni || !(write_trim || write_theta)
      || (written <= trim_bound && written >= -trim_bound));

  p_rate_integral_write :
  assert property (@(posedge clk_i) !rst_ni || !write_integral
      || (adjust_clamped <= RatioLimit && adjust_clamped >= -RatioLimit));

  p_rate_ratio_write :
  assert property (@(posedge clk_i) !rst_ni || !commit
      || (adjust_clamped <= RatioLimit && adjust_clamped >= -RatioLimit));

endmodule
