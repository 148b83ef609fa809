module bmcr_async_fifo #(
    parameter type EntryT = logic [31:0],
    parameter int unsigned Depth = 16,
    localparam int unsigned IndexW = $clog2(Depth),
    localparam int unsigned CountW = IndexW + 1
) (
    input  logic               wclk_i,
    input  logic               wrst_ni,
    input  logic               wflush_i,
    input  logic               push_i,
    input  EntryT              wdata_i,
    output logic  [CountW-1:0] space_o,

    input  logic  rclk_i,
    input  logic  rrst_ni,
    input  logic  rflush_i,
    input  logic  pop_i,
    output logic  rvalid_o,
    output EntryT rdata_o
);

  // a flush never moves a pointer by more than one, because its gray code
  // crosses to the other side: the write flush refuses pushes and the read
  // flush drops one entry a cycle until the fifo is empty. for the same reason
  // the pointers and their synchronizers are cleared only while both sides are
  // in reset, and a side in reset alone only stops.

  function automatic logic [CountW-1:0] to_gray(logic [CountW-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [CountW-1:0] to_binary(logic [CountW-1:0] gray);
    logic [CountW-1:0] binary;
    binary[CountW-1] = gray[CountW-1];
    for (int i = CountW - 2; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  EntryT              entries         [Depth];

  // each side keeps only its gray pointer, which is what crosses, and decodes
  // the binary value from it for the address and the count
  logic               write_live_q;
  logic  [CountW-1:0] write_gray_q;
  logic  [CountW-1:0] write_bin;
  logic  [CountW-1:0] read_gray_sync;
  logic  [CountW-1:0] used;
  logic               push;
  logic  [ Depth-1:0] writes;

  logic               read_live_q;
  logic  [CountW-1:0] read_gray_q;
  logic  [CountW-1:0] read_bin;
  logic  [CountW-1:0] write_gray_sync;
  logic               read_nonempty;
  logic               pop;
  logic               both_rst_n;

  assign both_rst_n = wrst_ni | rrst_ni;

  // write side
  assign write_bin = to_binary(write_gray_q);
  assign used = write_bin - to_binary(read_gray_sync);
  assign space_o = (write_live_q && !wflush_i) ? CountW'(Depth) - used : '0;
  assign push = push_i && (space_o != '0);

  always_ff @(posedge wclk_i or negedge wrst_ni) begin
    if (!wrst_ni) begin
      write_live_q <= 1'b0;
    end else begin
      write_live_q <= 1'b1;
    end
  end

  always_ff @(posedge wclk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      write_gray_q <= '0;
    end else if (push) begin
      write_gray_q <= to_gray(write_bin + 1'b1);
    end
  end

  // entries
  // each entry takes its own gated clock instead of holding its value through
  // a multiplexer per bit; the gate opens for the rising edge that ends the
  // push cycle, so the entry takes the same data as a plain write would. the
  // gate's generic model samples the enable on the falling edge, so push_i
  // must come from a flop and settle within half a cycle.
  for (genvar e = 0; e < Depth; e++) begin : g_entry
    logic  entry_clk;
    EntryT entry_q;

    assign writes[e] = push && (write_bin[IndexW-1:0] == IndexW'(e));

    bmcr_clock_gate u_gate (
        .clk_i   (wclk_i),
        .rst_ni  (both_rst_n),
        .enable_i(writes[e]),
        .clk_o   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= wdata_i;
    end

    assign entries[e] = entry_q;
  end

  for (genvar b = 0; b < CountW; b++) begin : g_read_sync
    bmcr_sync u_sync (
        .clk_i (wclk_i),
        .rst_ni(both_rst_n),
        .d_i   (read_gray_q[b]),
        .q_o   (read_gray_sync[b])
    );
  end

  // read side
  assign read_bin = to_binary(read_gray_q);
  assign read_nonempty = read_live_q && (read_gray_q != write_gray_sync);
  assign rvalid_o = read_nonempty && !rflush_i;
  assign rdata_o = entries[read_bin[IndexW-1:0]];
  assign pop = (pop_i || rflush_i) && read_nonempty;

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      read_live_q <= 1'b0;
    end else begin
      read_live_q <= 1'b1;
    end
  end

  always_ff @(posedge rclk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      read_gray_q <= '0;
    end else if (pop) begin
      read_gray_q <= to_gray(read_bin + 1'b1);
    end
  end

  for (genvar b = 0; b < CountW; b++) begin : g_write_sync
    bmcr_sync u_sync (
        .clk_i (rclk_i),
        .rst_ni(both_rst_n),
        .d_i   (write_gray_q[b]),
        .q_o   (write_gray_sync[b])
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2 && (Depth & (Depth - 1)) == 0)
    else $fatal(1, "fifo depth must be a power of two");
  end

  a_no_push_when_full :
  assert property (@(posedge wclk_i) disable iff (!wrst_ni) push_i |-> space_o != '0);

  a_one_write :
  assert property (@(posedge wclk_i) disable iff (!wrst_ni) $onehot0(writes));

  a_space_range :
  assert property (@(posedge wclk_i) disable iff (!wrst_ni) write_live_q |-> used <= CountW'(Depth));

  a_write_gray_one_bit :
  assert property (@(posedge wclk_i) disable iff (!wrst_ni) write_live_q && $past(
      write_live_q
  ) |-> $countones(
      write_gray_q ^ $past(write_gray_q)
  ) <= 1);

  a_no_pop_when_empty :
  assert property (@(posedge rclk_i) disable iff (!rrst_ni) pop_i |-> rvalid_o);

  a_read_gray_one_bit :
  assert property (@(posedge rclk_i) disable iff (!rrst_ni) read_live_q && $past(
      read_live_q
  ) |-> $countones(
      read_gray_q ^ $past(read_gray_q)
  ) <= 1);
`endif

endmodule
