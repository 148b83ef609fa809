module bmcr_ts_store
  import bmcr_pkg::*;
#(
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            push_i,
    input  logic           [   StreamW-1:0] push_stream_i,
    input  bmcr_ts_entry_t                  push_entry_i,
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
  localparam int unsigned WindowDepth = 2;

  // queue pointers and the head window
  logic [PtrW-1:0] write_ptr_q[NumStreams];
  logic [PtrW-1:0] fetch_ptr_q[NumStreams];
  logic [PtrW-1:0] count_q[NumStreams];
  logic [1:0] window_count_q[NumStreams];
  bmcr_ts_entry_t window_q[NumStreams][WindowDepth];
  logic [NumStreams-1:0] inflight_q;

  // ram port
  logic ram_req;
  logic ram_we;
  logic [TsAddrW-1:0] ram_addr;
  bmcr_ts_entry_t ram_wdata;
  logic [EntryW-1:0] ram_rdata;
  logic read_valid_q;
  logic [StreamW-1:0] read_stream_q;

  logic push_accept;
  logic push_bypass;
  logic push_write;
  logic [NumStreams-1:0] pop;
  logic [NumStreams-1:0] returning;
  logic [NumStreams-1:0] fetch_need;
  logic [NumStreams-1:0] fetch_grant;
  logic fetch_any;
  logic [StreamW-1:0] fetch_stream;

  // push
  assign push_accept = push_i && !flush_i[push_stream_i] &&
      (count_q[push_stream_i] != PtrW'(QueueDepth));
  assign push_bypass = push_accept && !inflight_q[push_stream_i] &&
      (write_ptr_q[push_stream_i] == fetch_ptr_q[push_stream_i]) &&
      (window_count_q[push_stream_i] != 2'(WindowDepth));
  assign push_write = push_accept && !push_bypass;

  // pops and returning reads
  for (genvar s = 0; s < NumStreams; s++) begin : g_need
    logic [1:0] occupancy;
    assign pop[s] = pop_i[s] && (window_count_q[s] != '0) && !flush_i[s];
    assign returning[s] = read_valid_q && (read_stream_q == StreamW'(s)) && !flush_i[s];
    assign occupancy = window_count_q[s] - 2'(pop[s]) + 2'(returning[s]);
    assign fetch_need[s] = !flush_i[s] && (write_ptr_q[s] != fetch_ptr_q[s]) &&
        (!inflight_q[s] || returning[s]) && (occupancy < 2'(WindowDepth));
  end

  // one ram access a cycle, the push first
  always_comb begin
    fetch_any = 1'b0;
    fetch_stream = '0;
    fetch_grant = '0;
    if (!push_write) begin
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
  end

  assign ram_req = push_write || fetch_any;
  assign ram_we = push_write;
  assign ram_wdata = push_entry_i;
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
      .wdata_i(ram_wdata),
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
    logic push_here;
    logic bypass_here;
    logic [1:0] kept;
    logic append;
    bmcr_ts_entry_t append_entry;

    assign push_here = push_accept && (push_stream_i == StreamW'(s));
    assign bypass_here = push_bypass && (push_stream_i == StreamW'(s));
    assign kept = window_count_q[s] - 2'(pop[s]);
    assign append = bypass_here || returning[s];
    assign append_entry = bypass_here ? push_entry_i : bmcr_ts_entry_t'(ram_rdata);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q[s] <= '0;
        fetch_ptr_q[s] <= '0;
        count_q[s] <= '0;
        window_count_q[s] <= '0;
        inflight_q[s] <= 1'b0;
      end else if (flush_i[s]) begin
        write_ptr_q[s] <= '0;
        fetch_ptr_q[s] <= '0;
        count_q[s] <= '0;
        window_count_q[s] <= '0;
        inflight_q[s] <= 1'b0;
      end else begin
        if (push_here) begin
          write_ptr_q[s] <= write_ptr_q[s] + 1'b1;
        end
        if (bypass_here || fetch_grant[s]) begin
          fetch_ptr_q[s] <= fetch_ptr_q[s] + 1'b1;
        end
        count_q[s] <= count_q[s] + PtrW'(push_here) - PtrW'(pop[s]);
        window_count_q[s] <= kept + 2'(append);
        inflight_q[s] <= (inflight_q[s] && !returning[s]) || fetch_grant[s];
      end
    end

    // window contents are data only
    always_ff @(posedge clk_i) begin
      if (pop[s]) begin
        window_q[s][0] <= window_q[s][1];
      end
      if (append) begin
        window_q[s][kept[0]] <= append_entry;
      end
    end

    assign head_valid_o[s] = (window_count_q[s] != '0);
    assign head_o[s] = window_q[s][0];
  end

`ifndef SYNTHESIS
  a_push_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_accept |-> count_q[push_stream_i] < PtrW'(QueueDepth));

  for (genvar s = 0; s < NumStreams; s++) begin : g_check
    logic [PtrW-1:0] held;
    assign held = (write_ptr_q[s] - fetch_ptr_q[s]) + PtrW'(window_count_q[s]) +
        PtrW'(inflight_q[s]);

    a_pop_not_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[s] && !flush_i[s] |->
        head_valid_o[s]);
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[s] <= PtrW'(QueueDepth));
    a_count_consistent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held == count_q[s]);
    a_window_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) window_count_q[s] <= 2'(WindowDepth));
  end
`endif

endmodule
