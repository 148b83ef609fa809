module bmcr_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    output logic clk_o
);

`ifdef BMCR_ASAP7_CLOCK_GATE
  bmcr_asap7_clock_gate u_gate (
      .clk_i   (clk_i),
      .enable_i(enable_i),
      .clk_o   (clk_o)
  );
`else
  // the enable is held by a flop on the falling edge rather than a latch, so
  // it changes only while the clock is low and the gated clock cannot glitch;
  // it has no reset because its user keeps the enable low through reset
  logic enable_q;

  always_ff @(negedge clk_i) begin
    enable_q <= enable_i;
  end

  assign clk_o = clk_i & enable_q;
`endif

endmodule
