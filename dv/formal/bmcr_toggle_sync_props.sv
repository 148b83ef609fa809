module bmcr_toggle_sync_props #(
    parameter int unsigned Latency = 3
) (
    input logic source_clk_i,
    input logic source_rst_ni,
    input logic pulse_i,
    input logic dest_clk_i,
    input logic dest_rst_ni,
    input logic pulse_o
);

  logic [1:0] sent_q;
  logic [1:0] arrived_q;
  logic [2:0] wait_q;
  logic       pending;

  assign pending = sent_q != arrived_q;

  always_ff @(posedge source_clk_i or negedge source_rst_ni) begin
    if (!source_rst_ni) begin
      sent_q <= '0;
    end else if (pulse_i) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  always_ff @(posedge dest_clk_i or negedge dest_rst_ni) begin
    if (!dest_rst_ni) begin
      arrived_q <= '0;
      wait_q <= '0;
    end else begin
      if (pulse_o) begin
        arrived_q <= arrived_q + 1'b1;
      end
      wait_q <= (pending && !pulse_o) ? wait_q + 1'b1 : '0;
    end
  end

  // the source sends again only once the last pulse has arrived
  p_toggle_spacing :
  assume property (@(posedge source_clk_i) !source_rst_ni || !pulse_i || !pending);

  // each pulse arrives exactly once
  p_toggle_once :
  assert property (@(posedge dest_clk_i) !dest_rst_ni || !pulse_o || pending);

  p_toggle_count :
  assert property (@(posedge dest_clk_i) !dest_rst_ni || sent_q - arrived_q <= 2'd1);

  // and within the synchronizer latency
  p_toggle_latency :
  assert property (@(posedge dest_clk_i) !dest_rst_ni || wait_q <= 3'(Latency));

endmodule
