module bmcr_resampler_props
  import bmcr_pkg::*;
#(
    parameter  int unsigned Taps    = 64,
    parameter  int unsigned Tracked = 4,
    localparam int unsigned TrackW  = $clog2(Tracked)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                job_valid_i,
    input bmcr_job_t           job_i,
    input logic                job_ready_o,
    input logic                result_valid_o,
    input bmcr_job_result_t    result_o,
    input logic                tap_rd_valid_o,
    input logic [BufAddrW-1:0] tap_rd_addr_o,
    input logic                tap_rd_ready_i,
    input logic                prod_valid_i,
    input bmcr_prod_req_t      prod_i,
    input logic                prod_ready_o,
    input logic                coef_req_valid_i,
    input bmcr_coef_req_t      coef_req_i,
    input logic                coef_req_ready_o
);

  // accepted jobs, oldest first
  bmcr_job_t              job_q       [Tracked];
  logic      [TrackW:0]   accepted_q;
  logic      [TrackW:0]   tapped_q;
  logic      [TrackW:0]   finished_q;
  logic      [  TapW-1:0] tap_k_q;
  logic                   job_fire;
  logic                   tap_fire;
  bmcr_job_t              tap_job;
  bmcr_job_t              result_job;
  logic      [   SlotW:0] slot_sum;
  logic      [ SlotW-1:0] slot;
  logic      [BufAddrW-1:0] expected_addr;

  assign job_fire = job_valid_i && job_ready_o;
  assign tap_fire = tap_rd_valid_o && tap_rd_ready_i;
  assign tap_job = job_q[tapped_q[TrackW-1:0]];
  assign result_job = job_q[finished_q[TrackW-1:0]];
  assign slot_sum = (SlotW + 1)'(tap_job.start_slot) + (SlotW + 1)'(tap_k_q);
  assign slot = (slot_sum >= (SlotW + 1)'(tap_job.depth)) ? SlotW'(slot_sum - (SlotW + 1)'(tap_job.depth))
      : SlotW'(slot_sum);
  assign expected_addr = tap_job.ring_base + BufAddrW'(slot);

  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      job_q[accepted_q[TrackW-1:0]] <= job_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      tapped_q   <= '0;
      finished_q <= '0;
      tap_k_q    <= '0;
    end else begin
      if (job_fire) begin
        accepted_q <= accepted_q + 1'b1;
      end
      if (result_valid_o) begin
        finished_q <= finished_q + 1'b1;
      end
      if (tapped_q != accepted_q && tap_fire && tap_k_q + 1'b1 == tap_job.end_tap) begin
        tapped_q <= tapped_q + 1'b1;
        tap_k_q  <= '0;
      end else if (tapped_q != accepted_q && tap_k_q < tap_job.first_tap) begin
        tap_k_q <= tap_job.first_tap;
      end else if (tap_fire) begin
        tap_k_q <= tap_k_q + 1'b1;
      end
    end
  end

  // jobs and requests from the scheduler and the registers hold until taken
  p_res_job_hold :
  assume property (@(posedge clk_i) !rst_ni || !$past(job_valid_i && !job_ready_o)
      || (job_valid_i && job_i == $past(job_i)));

  p_res_prod_hold :
  assume property (@(posedge clk_i) !rst_ni || !$past(prod_valid_i && !prod_ready_o)
      || (prod_valid_i && prod_i == $past(prod_i)));

  p_res_coef_hold :
  assume property (@(posedge clk_i) !rst_ni || !$past(coef_req_valid_i && !coef_req_ready_o)
      || (coef_req_valid_i && coef_req_i == $past(coef_req_i)));

  // jobs as the scheduler forms them: a window of at least one tap inside a ring
  p_res_job_shape :
  assume property (@(posedge clk_i) !rst_ni || !job_valid_i || (job_i.first_tap < job_i.end_tap
      && job_i.end_tap <= TapW'(Taps) && job_i.depth >= SlotW'(Taps) && job_i.start_slot < job_i.depth));

  // results leave in job order, one per job
  p_res_result_order :
  assert property (@(posedge clk_i) !rst_ni || !result_valid_o || (finished_q != accepted_q
      && result_o.tag == result_job.tag));

  // a result follows every tap of its job
  p_res_result_after_taps :
  assert property (@(posedge clk_i) !rst_ni || !result_valid_o || finished_q != tapped_q);

  // every tap of the window is read once, in order, and no other
  p_res_tap_owner :
  assert property (@(posedge clk_i) !rst_ni || !tap_fire || tapped_q != accepted_q);

`ifndef BMCR_PROOF_ORDER_ONLY
  p_res_tap_addr :
  assert property (@(posedge clk_i) !rst_ni || !tap_fire || (tap_k_q >= tap_job.first_tap
      && tap_rd_addr_o == expected_addr));
`endif

endmodule
