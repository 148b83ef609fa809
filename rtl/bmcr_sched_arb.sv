module bmcr_sched_arb
  import bmcr_pkg::*;
#(
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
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

  logic data_write;
  logic fill_write;
  logic prefer_tap_q;
  logic grant_bypass;
  logic grant_write;
  logic grant_tap;
  logic ram_req;
  logic ram_we;
  logic [BufAddrW-1:0] ram_addr;
  logic [SampleW-1:0] ram_wdata;

  assign data_write = wr_valid_i && !wr_i.fill;
  assign fill_write = wr_valid_i && wr_i.fill;

  // fixed priority with alternation between data writes and taps
  always_comb begin
    grant_bypass = bypass_valid_i;
    grant_write  = 1'b0;
    grant_tap    = 1'b0;
    if (!bypass_valid_i) begin
      if (data_write && tap_valid_i) begin
        grant_tap   = prefer_tap_q;
        grant_write = !prefer_tap_q;
      end else if (data_write) begin
        grant_write = 1'b1;
      end else if (tap_valid_i) begin
        grant_tap = 1'b1;
      end else if (fill_write) begin
        grant_write = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_tap_q <= 1'b0;
    end else if (grant_tap) begin
      prefer_tap_q <= 1'b0;
    end else if (grant_write && data_write) begin
      prefer_tap_q <= 1'b1;
    end
  end

  assign bypass_ready_o = grant_bypass;
  assign wr_ready_o = grant_write;
  assign tap_ready_o = grant_tap;

  // ram port
  always_comb begin
    ram_req   = grant_bypass || grant_write || grant_tap;
    ram_we    = grant_write;
    ram_addr  = tap_addr_i;
    ram_wdata = wr_i.fill ? '0 : wr_i.data;
    if (grant_bypass) begin
      ram_addr = bypass_addr_i;
    end else if (grant_write) begin
      ram_addr = wr_i.addr;
    end
  end

  bmcr_sp_ram #(
      .Words(Cfg.buf_words),
      .Width(SampleW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rdata_o)
  );

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {grant_bypass, grant_write, grant_tap}
  ));

  a_bypass_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_valid_i |-> grant_bypass);

  a_fill_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_write && wr_i.fill) |-> !tap_valid_i && !bypass_valid_i);

  a_alternate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (data_write && tap_valid_i && !bypass_valid_i && grant_tap) ##1
      (data_write && tap_valid_i && !bypass_valid_i) |-> grant_write);

  a_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_req |-> ram_addr < BufAddrW'(Cfg.buf_words));
`endif

endmodule
