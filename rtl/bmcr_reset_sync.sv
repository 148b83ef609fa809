module bmcr_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // the two stages are separate signals so that the output flop is only
  // ever used as a reset
  logic stage_q;
  logic release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q   <= 1'b0;
      release_q <= 1'b0;
    end else begin
      stage_q   <= 1'b1;
      release_q <= stage_q;
    end
  end

  assign rst_no = release_q;

endmodule
