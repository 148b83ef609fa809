module bmcr_ts_store
  import bmcr_pkg::*;
#(
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg,
    // cycles from a pop to the next head, with every stream popping at once
    parameter int unsigned RefillCycles = NumStreams
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            push_i,
    input  logic           [   StreamW-1:0] push_stream_i,
    input  bmcr_ts_entry_t                  push_entry_i,
    output logic                            push_ready_o,
    input  logic           [NumStreams-1:0] flush_i,
    input  logic           [NumStreams-1:0] pop_i,
    output logic           [NumStreams-1:0] head_valid_o,
    output bmcr_ts_entry_t                  head_o       [NumStreams]
);

  localparam int unsigned QueueDepth = Cfg.ts_depth;
  localparam int unsigned SlotBits = $clog2(QueueDepth);
  localparam int unsigned PtrW = SlotBits + 1;
  localparam int unsigned Words = NumStreams << SlotBits;
  localparam int unsigned EntryW = $bits(bmcr_ts_entry_t);

  // queue pointers and the head copy
  logic [PtrW-1:0] write_ptr_q[NumStreams];
  logic [PtrW-1:0] fetch_ptr_q[NumStreams];
  logic [PtrW-1:0] count[NumStreams];
  logic [NumStreams-1:0] head_valid_q;
  bmcr_ts_entry_t head_q[NumStreams];
  logic [NumStreams-1:0] inflight_q;

  // ram port
  logic ram_req;
  logic ram_we;
  logic [TsAddrW-1:0] ram_addr;
  logic [EntryW-1:0] ram_rdata;
  logic read_valid_q;
  logic [StreamW-1:0] read_stream_q;

  logic push_accept;
  logic push_ram;
  logic push_write;
  logic [NumStreams-1:0] pop;
  logic [NumStreams-1:0] returning;
  logic [NumStreams-1:0] fetch_need;
  logic [NumStreams-1:0] fetch_grant;
  logic fetch_any;
  logic [StreamW-1:0] fetch_stream;

  // pops and returning reads
  // a head read back from the ram is shown straight from its output, so that
  // with every stream popping at once the last refill still arrives in time,
  // and a flush in that cycle clears it only from the next cycle on, as it
  // does a held head
  for (genvar s = 0; s < NumStreams; s++) begin : g_need
    assign returning[s] = read_valid_q && (read_stream_q == StreamW'(s));
    assign head_valid_o[s] = head_valid_q[s] || returning[s];
    assign head_o[s] = returning[s] ? bmcr_ts_entry_t'(ram_rdata) : head_q[s];
    assign pop[s] = pop_i[s] && head_valid_o[s] && !flush_i[s];
    assign fetch_need[s] = !flush_i[s] && (write_ptr_q[s] != fetch_ptr_q[s]) &&
        (!inflight_q[s] || returning[s]) && (!head_valid_o[s] || pop[s]);
  end

  // every push goes through the ram, and an empty queue takes it as its head with
  // the refill that follows
  assign push_accept = push_i && !flush_i[push_stream_i] &&
      (count[push_stream_i] != PtrW'(QueueDepth));
  assign push_ram = push_accept;

  // one ram access a cycle, refills first because they are due within a few
  // cycles, while a push waits at the ingress
  always_comb begin
    fetch_any = 1'b0;
    fetch_stream = '0;
    fetch_grant = '0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (fetch_need[s]) begin
        fetch_any = 1'b1;
        fetch_stream = StreamW'(s);
      end
    end
    if (fetch_any) begin
      fetch_grant[fetch_stream] = 1'b1;
    end
  end

  assign push_write = push_ram && !fetch_any;
  assign push_ready_o = !push_ram || !fetch_any;

  assign ram_req = push_write || fetch_any;
  assign ram_we = push_write;
  assign ram_addr = push_write ?
      {push_stream_i, write_ptr_q[push_stream_i][SlotBits-1:0]} :
      {fetch_stream, fetch_ptr_q[fetch_stream][SlotBits-1:0]};

  bmcr_sp_ram #(
      .Words(Words),
      .Width(EntryW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(push_entry_i),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_stream_q <= '0;
    end else begin
      read_valid_q  <= fetch_any;
      read_stream_q <= fetch_stream;
    end
  end

  // per-stream queue state
  for (genvar s = 0; s < NumStreams; s++) begin : g_queue
    logic write_here;

    assign write_here = push_write && (push_stream_i == StreamW'(s));

    // entries waiting in the ram, plus the head and a refill on its way
    assign count[s] = (write_ptr_q[s] - fetch_ptr_q[s]) + PtrW'(head_valid_q[s]) +
        PtrW'(inflight_q[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q[s]  <= '0;
        fetch_ptr_q[s]  <= '0;
        head_valid_q[s] <= 1'b0;
        inflight_q[s]   <= 1'b0;
      end else if (flush_i[s]) begin
        write_ptr_q[s]  <= '0;
        fetch_ptr_q[s]  <= '0;
        head_valid_q[s] <= 1'b0;
        inflight_q[s]   <= 1'b0;
      end else begin
        if (write_here) begin
          write_ptr_q[s] <= write_ptr_q[s] + 1'b1;
        end
        if (fetch_grant[s]) begin
          fetch_ptr_q[s] <= fetch_ptr_q[s] + 1'b1;
        end
        head_valid_q[s] <= head_valid_o[s] && !pop[s];
        inflight_q[s]   <= (inflight_q[s] && !returning[s]) || fetch_grant[s];
      end
    end

    // the head copy is data only
    always_ff @(posedge clk_i) begin
      if (returning[s]) begin
        head_q[s] <= bmcr_ts_entry_t'(ram_rdata);
      end
    end
  end

`ifndef SYNTHESIS
  a_push_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_accept |-> count[push_stream_i] < PtrW'(QueueDepth));
  a_push_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && !push_ready_o |=> push_i && $stable(
      push_stream_i
  ) && $stable(
      push_entry_i
  ));

  for (genvar s = 0; s < NumStreams; s++) begin : g_check
    logic [PtrW-1:0] held_q;

    // pushes less pops, counted apart from the pointers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= '0;
      end else if (flush_i[s]) begin
        held_q <= '0;
      end else begin
        held_q <= held_q + PtrW'(push_write && (push_stream_i == StreamW'(s))) - PtrW'(pop[s]);
      end
    end

    a_pop_not_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[s] && !flush_i[s] |->
        head_valid_o[s]);
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count[s] <= PtrW'(QueueDepth));
    a_count_consistent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q == count[s]);
    a_bypass_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count[s] == '0 |-> !head_valid_q[s] && !inflight_q[s]);
    a_head_refill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop[s] && (count[s] > PtrW'(1)) |-> ##[1:RefillCycles] (head_valid_o[s] || flush_i[s]));
  end
`endif

endmodule
