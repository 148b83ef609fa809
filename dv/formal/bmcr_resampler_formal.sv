module bmcr_resampler_formal
  import bmcr_pkg::*;
#(
    parameter int unsigned ProofTaps = 64
) (
    input  logic                             clk_i,
    input  logic                             job_valid_i,
    input  bmcr_job_t                        job_i,
    output logic                             job_ready_o,
    output logic                             result_valid_o,
    output bmcr_entry_tag_t                  result_tag_o,
    output logic                             tap_rd_valid_o,
    output logic             [ BufAddrW-1:0] tap_rd_addr_o,
    input  logic                             tap_rd_ready_i,
    input  logic             [  SampleW-1:0] jb_rdata_i,
    input  logic                             prod_valid_i,
    input  bmcr_prod_req_t                   prod_i,
    output logic                             prod_ready_o,
    output logic                             prod_rsp_valid_o,
    input  logic                             coef_req_valid_i,
    input  bmcr_coef_req_t                   coef_req_i,
    output logic                             coef_req_ready_o,
    output logic                             coef_rsp_valid_o
);

  // results and products are left unread outside their tags, so the
  // arithmetic drops out of the proof
  bmcr_job_result_t                 result;
  logic signed      [    ProdW-1:0] prod_rsp;
  logic             [CoefWordW-1:0] coef_rsp_rdata;

  assign result_tag_o = result.tag;

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // a small tap count keeps jobs short enough for the proof
  localparam bmcr_cfg_t ProofCfg = '{
      num_streams: BmcrDefaultCfg.num_streams,
      buf_words: BmcrDefaultCfg.buf_words,
      coef_words: BmcrDefaultCfg.coef_words,
      taps: ProofTaps,
      phases: BmcrDefaultCfg.phases,
      fifo_depth: BmcrDefaultCfg.fifo_depth,
      ts_depth: BmcrDefaultCfg.ts_depth,
      max_slots: BmcrDefaultCfg.max_slots
  };

  bmcr_resampler #(
      .Cfg(ProofCfg)
  ) u_resampler (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_valid_i     (job_valid_i),
      .job_i           (job_i),
      .job_ready_o     (job_ready_o),
      .result_valid_o  (result_valid_o),
      .result_o        (result),
      .tap_rd_valid_o  (tap_rd_valid_o),
      .tap_rd_addr_o   (tap_rd_addr_o),
      .tap_rd_ready_i  (tap_rd_ready_i),
      .jb_rdata_i      (jb_rdata_i),
      .prod_valid_i    (prod_valid_i),
      .prod_i          (prod_i),
      .prod_ready_o    (prod_ready_o),
      .prod_rsp_valid_o(prod_rsp_valid_o),
      .prod_rsp_o      (prod_rsp),
      .coef_req_valid_i(coef_req_valid_i),
      .coef_req_i      (coef_req_i),
      .coef_req_ready_o(coef_req_ready_o),
      .coef_rsp_valid_o(coef_rsp_valid_o),
      .coef_rsp_rdata_o(coef_rsp_rdata)
  );

  bmcr_resampler_props #(
      .Taps(ProofTaps)
  ) u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_valid_i     (job_valid_i),
      .job_i           (job_i),
      .job_ready_o     (job_ready_o),
      .result_valid_o  (result_valid_o),
      .result_o        (result),
      .tap_rd_valid_o  (tap_rd_valid_o),
      .tap_rd_addr_o   (tap_rd_addr_o),
      .tap_rd_ready_i  (tap_rd_ready_i),
      .prod_valid_i    (prod_valid_i),
      .prod_i          (prod_i),
      .prod_ready_o    (prod_ready_o),
      .coef_req_valid_i(coef_req_valid_i),
      .coef_req_i      (coef_req_i),
      .coef_req_ready_o(coef_req_ready_o)
  );

endmodule
