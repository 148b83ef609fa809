module bmcr_toggle_sync_formal (
    input  logic source_clk_i,
    input  logic pulse_i,
    input  logic dest_clk_i,
    output logic pulse_o
);

  // both sides leave reset once, at the first source clock edge
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge source_clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  bmcr_toggle_sync u_sync (
      .source_clk_i (source_clk_i),
      .source_rst_ni(rst_n),
      .pulse_i      (pulse_i),
      .dest_clk_i   (dest_clk_i),
      .dest_rst_ni  (rst_n),
      .pulse_o      (pulse_o)
  );

  bmcr_toggle_sync_props u_props (
      .source_clk_i (source_clk_i),
      .source_rst_ni(rst_n),
      .pulse_i      (pulse_i),
      .dest_clk_i   (dest_clk_i),
      .dest_rst_ni  (rst_n),
      .pulse_o      (pulse_o)
  );

endmodule
