module bmcr_regs_word
  import bmcr_pkg::*;
#(
    parameter  logic        [ApbDataW-1:0] Mask  = '1,
    parameter  logic        [ApbDataW-1:0] Reset = '0,
    localparam int unsigned                Lanes = ApbDataW / 8
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                write_i,
    input  logic [   Lanes-1:0] strobe_i,
    input  logic [ApbDataW-1:0] wdata_i,
    output logic [ApbDataW-1:0] value_o
);

  // each byte lane that holds a field is written through its own clock gate
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    if (Mask[8*l+:8] != '0) begin : g_used
      logic lane_clk;
      logic [7:0] lane_q;

      bmcr_clock_gate u_gate (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .enable_i(write_i && strobe_i[l]),
          .clk_o   (lane_clk)
      );

      always_ff @(posedge lane_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          lane_q <= Reset[8*l+:8] & Mask[8*l+:8];
        end else begin
          lane_q <= wdata_i[8*l+:8] & Mask[8*l+:8];
        end
      end

      assign value_o[8*l+:8] = lane_q;
    end else begin : g_unused
      logic unused_lane;

      assign unused_lane = ^{strobe_i[l], wdata_i[8*l+:8]};
      assign value_o[8*l+:8] = '0;
    end
  end

endmodule
