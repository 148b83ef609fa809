module bmcr_async_fifo_formal #(
    parameter  int unsigned Width  = 2,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth) + 1
) (
    input  logic              wclk_i,
    input  logic              wrst_release_i,
    input  logic              push_i,
    input  logic [ Width-1:0] wdata_i,
    output logic [CountW-1:0] space_o,
    input  logic              rclk_i,
    input  logic              rrst_release_i,
    input  logic              pop_i,
    output logic              rvalid_o,
    output logic [ Width-1:0] rdata_o
);

  // each side enters and leaves reset on its own clock, whenever the solver
  // chooses, and both start in reset
  logic wrst_q = 1'b0;
  logic rrst_q = 1'b0;
  logic wrst_ni;
  logic rrst_ni;

  always_ff @(posedge wclk_i) begin
    wrst_q <= wrst_release_i;
  end

  always_ff @(posedge rclk_i) begin
    rrst_q <= rrst_release_i;
  end

  assign wrst_ni = wrst_q;
  assign rrst_ni = rrst_q;

  // the writer drives push and data from rising-edge flops, as the scheduler does
  logic             push_q = 1'b0;
  logic [Width-1:0] wdata_q = '0;

  // a push is passed on only while the entry it takes is free, counting the one in flight
  always_ff @(posedge wclk_i) begin
    push_q  <= push_i && (space_o > CountW'(push_q));
    wdata_q <= wdata_i;
  end

  bmcr_async_fifo #(
      .EntryT(logic [Width-1:0]),
      .Depth (Depth)
  ) u_fifo (
      .wclk_i  (wclk_i),
      .wrst_ni (wrst_ni),
      .wflush_i(1'b0),
      .push_i  (push_q),
      .wdata_i (wdata_q),
      .space_o (space_o),
      .rclk_i  (rclk_i),
      .rrst_ni (rrst_ni),
      .rflush_i(1'b0),
      .pop_i   (pop_i),
      .rvalid_o(rvalid_o),
      .rdata_o (rdata_o)
  );

  bmcr_async_fifo_props #(
      .Width(Width),
      .Depth(Depth)
  ) u_props (
      .wclk_i  (wclk_i),
      .wrst_ni (wrst_ni),
      .push_i  (push_q),
      .wdata_i (wdata_q),
      .space_o (space_o),
      .rclk_i  (rclk_i),
      .rrst_ni (rrst_ni),
      .pop_i   (pop_i),
      .rvalid_o(rvalid_o),
      .rdata_o (rdata_o)
  );

endmodule
