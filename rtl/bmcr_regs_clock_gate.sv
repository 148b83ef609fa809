module bmcr_regs_clock_gate (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic enable_i,
    output logic clk_o
);

  // the enable is taken on the falling edge, so it changes only while the clock is low and the
  // gated clock cannot glitch. enable_i must come from rising-edge flops or inputs and settle
  // within half a cycle. A library clock-gate cell can take the place of the flop and the gate.
  logic enable_q;

  always_ff @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  assign clk_o = clk_i & enable_q;

endmodule
