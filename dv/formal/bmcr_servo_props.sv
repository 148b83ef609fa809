module bmcr_servo_props
  import bmcr_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       idle,
    input logic                       tick_write,
    input logic                       update,
    input bmcr_loop_ctl_t             loop_ctl_i,
    input logic signed    [FreqW-1:0] integral_q,
    input logic signed    [FreqW-1:0] output_q,
    input logic signed    [FreqW-1:0] freq_o,
    input logic                       freq_valid_o
);

  localparam logic signed [FreqW-1:0] LimitMax = {1'b0, {(FreqW - 1) {1'b1}}};

  // The limit can be written while the servo runs, and a tick clamps its values in
  // several cycles. Each stored value is therefore checked against the largest limit
  // in force from the start of the sequence that wrote it, and it keeps that bound
  // until it is written again.
  logic signed [FreqW-1:0] applied_limit_q;
  logic signed [FreqW-1:0] tick_limit_q;
  logic signed [FreqW-1:0] tick_limit;
  logic signed [FreqW-1:0] write_limit_q;
  logic signed [FreqW-1:0] integral_bound_q;
  logic signed [FreqW-1:0] output_bound_q;
  logic signed [FreqW-1:0] output_bound;
  logic        [FreqW-1:0] output_last_q;
  logic                    fresh_write;
  logic                    output_written;

  assign tick_limit = (applied_limit_q > tick_limit_q) ? applied_limit_q : tick_limit_q;
  assign fresh_write = tick_write && update;

  // The output of an update is written one cycle ahead of the tick write, and it
  // stays written when the enable drops in between. A tick that holds the output
  // at the integrator writes it together with the word. A change of the value marks
  // both writes.
  assign output_written = fresh_write || output_q != output_last_q;
  assign output_bound = output_written ? write_limit_q : output_bound_q;

  // limits of 2^31 or more act as 2^31 - 1, from the cycle after the register write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applied_limit_q <= '0;
    end else begin
      applied_limit_q <= loop_ctl_i.freq_limit[FreqW-1] ? LimitMax : loop_ctl_i.freq_limit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_limit_q     <= '0;
      write_limit_q    <= '0;
      integral_bound_q <= '0;
      output_bound_q   <= '0;
      output_last_q    <= '0;
    end else begin
      tick_limit_q  <= idle ? applied_limit_q : tick_limit;
      write_limit_q <= tick_limit;
      if (fresh_write) begin
        integral_bound_q <= tick_limit;
      end
      output_bound_q <= output_bound;
      output_last_q  <= output_q;
    end
  end

  p_servo_integral_clamp :
  assert property (@(posedge clk_i) !rst_ni || (integral_q <= integral_bound_q
      && integral_q >= -integral_bound_q));

  p_servo_output_clamp :
  assert property (@(posedge clk_i) !rst_ni || (output_q <= output_bound
      && output_q >= -output_bound));

  // the word carries the output as the tick left it
  p_servo_word_clamp :
  assert property (@(posedge clk_i) !rst_ni || !freq_valid_o
      || (freq_o <= output_bound && freq_o >= -output_bound));

endmodule
