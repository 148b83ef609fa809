module bmcr_ingress_props
  import bmcr_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                jb_wr_valid_o,
    input bmcr_jb_wr_t                         jb_wr_o,
    input logic [ChanW+BufAddrW+SlotW-1:0]     ring_q
);

  logic [   ChanW-1:0] channels;
  logic [BufAddrW-1:0] base;
  logic [   SlotW-1:0] depth;
  logic [        19:0] ring_end;

  // the ring of the packet in progress, copied from the active configuration at its first beat
  assign {channels, base, depth} = ring_q;
  assign ring_end = 20'(base) + 20'(channels) * 20'(depth);

  // every data or zero-fill write lies inside its stream's partition
  p_ingress_write_in_ring :
  assert property (@(posedge clk_i) !rst_ni || !jb_wr_valid_o || (jb_wr_o.addr >= base
      && 20'(jb_wr_o.addr) < ring_end));

endmodule
