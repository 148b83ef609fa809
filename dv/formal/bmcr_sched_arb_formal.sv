module bmcr_sched_arb_formal
  import bmcr_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       bypass_valid_i,
    input  logic        [BufAddrW-1:0] bypass_addr_i,
    output logic                       bypass_ready_o,
    input  logic                       wr_valid_i,
    input  bmcr_jb_wr_t                wr_i,
    output logic                       wr_ready_o,
    input  logic                       tap_valid_i,
    input  logic        [BufAddrW-1:0] tap_addr_i,
    output logic                       tap_ready_o,
    output logic        [ SampleW-1:0] rdata_o
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  bmcr_sched_arb u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .bypass_valid_i(bypass_valid_i),
      .bypass_addr_i (bypass_addr_i),
      .bypass_ready_o(bypass_ready_o),
      .wr_valid_i    (wr_valid_i),
      .wr_i          (wr_i),
      .wr_ready_o    (wr_ready_o),
      .tap_valid_i   (tap_valid_i),
      .tap_addr_i    (tap_addr_i),
      .tap_ready_o   (tap_ready_o),
      .rdata_o       (rdata_o)
  );

  bmcr_sched_arb_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .bypass_valid_i(bypass_valid_i),
      .bypass_ready_o(bypass_ready_o),
      .wr_valid_i    (wr_valid_i),
      .wr_i          (wr_i),
      .wr_ready_o    (wr_ready_o),
      .tap_valid_i   (tap_valid_i),
      .tap_ready_o   (tap_ready_o)
  );

endmodule
