module bmcr_clock_gate (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic enable_i,
    output logic clk_o
);

  // the gate is held open while its domain is in reset, so the flops behind
  // it see clock edges with the reset asserted and leave reset with their
  // reset values whatever state they powered up in
  logic enable;

  assign enable = enable_i || !rst_ni;

`ifdef BMCR_ASAP7_CLOCK_GATE
  bmcr_asap7_clock_gate u_gate (
      .clk_i   (clk_i),
      .enable_i(enable),
      .clk_o   (clk_o)
  );
`else
  // the enable is held by a flop on the falling edge rather than a latch, so
  // it changes only while the clock is low and the gated clock cannot glitch
  logic enable_q;

  always_ff @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b1;
    end else begin
      enable_q <= enable;
    end
  end

  assign clk_o = clk_i & enable_q;
`endif

endmodule
