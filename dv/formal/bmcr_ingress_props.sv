module bmcr_ingress_props
  import bmcr_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         jb_wr_valid_o,
    input bmcr_jb_wr_t                                  jb_wr_o,
    input bmcr_ingress_pub_t                            pub_o        [NumStreams],
    input logic              [ChanW+BufAddrW+SlotW-1:0] ring_q,
    input logic              [             StreamW-1:0] stream_q,
    input logic              [          NumStreams-1:0] locked,
    input logic                                         header_take,
    input logic                                         anchor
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

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    logic [IndexW-1:0] last_commit_q;
    logic              last_anchor_q;
    logic              last_writing_q;
    logic [IndexW-1:0] last_whole_q;
    logic              fallen;
    logic              after_fall_q;

    // fall of the flag, remembered until the next packet is taken
    assign fallen = last_writing_q && !pub_o[s].writing;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_commit_q  <= '0;
        last_anchor_q  <= 1'b0;
        last_writing_q <= 1'b0;
        last_whole_q   <= '0;
        after_fall_q   <= 1'b0;
      end else begin
        last_commit_q  <= pub_o[s].commit_index;
        last_anchor_q  <= anchor && (stream_q == StreamW'(s));
        last_writing_q <= pub_o[s].writing;
        last_whole_q   <= pub_o[s].whole_index;
        after_fall_q   <= !header_take && (fallen || after_fall_q);
      end
    end

    // the commit index moves only in the cycle after one with the flag high, apart from the
    // move of a start or resynchronization
    p_ingress_commit_moves_while_writing :
    assert property (@(posedge clk_i) !rst_ni || pub_o[s].commit_index == last_commit_q
        || last_anchor_q || last_writing_q);

    // the flag is high only for the stream that holds the packet
    p_ingress_writing_owner_locked :
    assert property (@(posedge clk_i) !rst_ni || !pub_o[s].writing || locked[s]);

    // a packet's writes begin from the commit index that it was decided on, and the whole index
    // moves only as the flag falls or to the first index of a start or resynchronization
    p_ingress_whole_at_rise :
    assert property (@(posedge clk_i) !rst_ni || !pub_o[s].writing || last_writing_q
        || last_anchor_q || pub_o[s].whole_index == last_commit_q);

    p_ingress_whole_moves_at_end :
    assert property (@(posedge clk_i) !rst_ni || pub_o[s].whole_index == last_whole_q
        || last_anchor_q || (last_writing_q && !pub_o[s].writing));

    // no write of the packet is presented once its flag has fallen
    p_ingress_no_write_after_fall :
    assert property (@(posedge clk_i) !rst_ni || !(fallen || after_fall_q) || !jb_wr_valid_o);
  end

endmodule
