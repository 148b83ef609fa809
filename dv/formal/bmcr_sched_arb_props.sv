module bmcr_sched_arb_props
  import bmcr_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        bypass_valid_i,
    input logic        bypass_ready_o,
    input logic        wr_valid_i,
    input bmcr_jb_wr_t wr_i,
    input logic        wr_ready_o,
    input logic        tap_valid_i,
    input logic        tap_ready_o
);

  logic data_write;
  logic write_passed_q;
  logic tap_passed_q;

  assign data_write = wr_valid_i && !wr_i.fill;

  // a waiting requester that saw the other one granted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_passed_q <= 1'b0;
      tap_passed_q   <= 1'b0;
    end else begin
      if (wr_ready_o || !data_write) begin
        write_passed_q <= 1'b0;
      end else if (tap_ready_o) begin
        write_passed_q <= 1'b1;
      end
      if (tap_ready_o || !tap_valid_i) begin
        tap_passed_q <= 1'b0;
      end else if (wr_ready_o && !wr_i.fill) begin
        tap_passed_q <= 1'b1;
      end
    end
  end

  // one access a cycle
  p_arb_one_grant :
  assert property (@(posedge clk_i) !rst_ni || (32'(bypass_ready_o) + 32'(wr_ready_o) + 32'(tap_ready_o)) <= 1);

  // grants only to requesters
  p_arb_grant_valid :
  assert property (@(posedge clk_i) !rst_ni || ((!bypass_ready_o || bypass_valid_i)
      && (!wr_ready_o || wr_valid_i) && (!tap_ready_o || tap_valid_i)));

  // a bypass read is granted in the cycle of its request
  p_arb_bypass_now :
  assert property (@(posedge clk_i) !rst_ni || !bypass_valid_i || bypass_ready_o);

  // without a bypass read the port is never idle while someone waits
  p_arb_work_conserving :
  assert property (@(posedge clk_i) !rst_ni || bypass_valid_i || !(wr_valid_i || tap_valid_i)
      || wr_ready_o || tap_ready_o);

  // a data write or a tap is passed over at most once by the other
  p_arb_write_bound :
  assert property (@(posedge clk_i) !rst_ni || !write_passed_q || bypass_valid_i || !data_write
      || wr_ready_o);

  p_arb_tap_bound :
  assert property (@(posedge clk_i) !rst_ni || !tap_passed_q || bypass_valid_i || !tap_valid_i
      || tap_ready_o);

  // zero-fill writes yield to every read and data write
  p_arb_fill_last :
  assert property (@(posedge clk_i) !rst_ni || !(wr_ready_o && wr_i.fill) || !(bypass_valid_i
      || tap_valid_i));

endmodule
