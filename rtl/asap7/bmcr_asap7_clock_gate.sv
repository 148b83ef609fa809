module bmcr_asap7_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    output logic clk_o
);

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (enable_i),
      .SE  (1'b0),
      .GCLK(clk_o)
  );

endmodule
