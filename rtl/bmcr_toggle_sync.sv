module bmcr_toggle_sync (
    input  logic source_clk_i,
    input  logic source_rst_ni,
    input  logic pulse_i,
    input  logic dest_clk_i,
    input  logic dest_rst_ni,
    output logic pulse_o
);

  logic toggle_q;
  logic toggle_sync;
  logic toggle_seen_q;

  // source toggle
  always_ff @(posedge source_clk_i or negedge source_rst_ni) begin
    if (!source_rst_ni) begin
      toggle_q <= 1'b0;
    end else if (pulse_i) begin
      toggle_q <= !toggle_q;
    end
  end

  bmcr_sync u_sync (
      .clk_i (dest_clk_i),
      .rst_ni(dest_rst_ni),
      .d_i   (toggle_q),
      .q_o   (toggle_sync)
  );

  // destination edge
  always_ff @(posedge dest_clk_i or negedge dest_rst_ni) begin
    if (!dest_rst_ni) begin
      toggle_seen_q <= 1'b0;
    end else begin
      toggle_seen_q <= toggle_sync;
    end
  end

  assign pulse_o = toggle_sync ^ toggle_seen_q;

`ifndef SYNTHESIS
  // a pulse must not follow the previous one before it has crossed
  a_pulse_spacing :
  assert property (@(posedge source_clk_i) disable iff (!source_rst_ni) pulse_i |=> !pulse_i);
`endif

endmodule
