module bmcr_regs_counter #(
    parameter int unsigned Width = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             increment_i,
    input  logic             clear_i,
    output logic [Width-1:0] count_o
);

  logic [Width-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= Width'(increment_i);
    end else if (increment_i && count_q != '1) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign count_o = count_q;

`ifndef SYNTHESIS
  a_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q == '1 && !clear_i |=> count_q == '1);
`endif

endmodule
