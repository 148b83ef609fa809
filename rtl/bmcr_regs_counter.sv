module bmcr_regs_counter
  import bmcr_pkg::*;
#(
    parameter  int unsigned Width    = 32,
    parameter  int unsigned Kinds    = 3,
    localparam int unsigned Counters = NumStreams * Kinds,
    localparam int unsigned KindW    = $clog2(Kinds)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [Counters-1:0] event_i,
    input  logic                clear_i,
    input  logic [ StreamW-1:0] clear_stream_i,
    input  logic [   KindW-1:0] clear_kind_i,
    input  logic                read_i,
    input  logic [ StreamW-1:0] read_stream_i,
    input  logic [   KindW-1:0] read_kind_i,
    output logic [   Width-1:0] read_data_o
);

  logic [Width-1:0] count[Counters];
  logic [Counters-1:0] pending_q;

  // one-hot selects, counter s * Kinds + k
  logic [Counters-1:0] clear;
  logic [Counters-1:0] read;

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      for (int k = 0; k < Kinds; k++) begin
        clear[s*Kinds+k] = clear_i && (clear_stream_i == StreamW'(s)) && (clear_kind_i == KindW'(k));
        read[s*Kinds+k] = (read_stream_i == StreamW'(s)) && (read_kind_i == KindW'(k));
      end
    end
  end

  // one counter a cycle takes the incrementer: a pending counter that has another event first,
  // then any pending counter, then a new event. A read takes the operand select for its own
  // counter and lets it take a waiting increment, so the others wait a cycle.
  logic [Counters-1:0] repeated;
  logic [Counters-1:0] candidates;
  logic [Counters-1:0] serve;
  logic [Counters-1:0] select;
  logic from_pending;
  logic [Width-1:0] operand;
  logic [Width-1:0] incremented;

  assign repeated = pending_q & event_i;
  assign from_pending = pending_q != '0;

  always_comb begin
    if (read_i) begin
      candidates = read & (pending_q | event_i);
    end else if (clear_i) begin
      candidates = '0;
    end else if (repeated != '0) begin
      candidates = repeated;
    end else if (from_pending) begin
      candidates = pending_q;
    end else begin
      candidates = event_i;
    end
  end

  assign serve  = candidates & (~candidates + 1'b1);
  assign select = read_i ? read : serve;

  always_comb begin
    operand = '0;
    for (int c = 0; c < Counters; c++) begin
      operand |= select[c] ? count[c] : '0;
    end
  end

  assign incremented = (operand == '1) ? operand : operand + 1'b1;

  // a clear takes the write for its own counter and counts an event of its own cycle; no
  // increment is served in its cycle
  logic [Width-1:0] count_next;

  assign count_next = clear_i ? Width'((clear & event_i) != '0) : incremented;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (from_pending) begin
      pending_q <= ((pending_q & ~serve) | event_i) & ~clear;
    end else begin
      pending_q <= event_i & ~serve & ~clear;
    end
  end

  // each counter is written through its own clock gate
  for (genvar c = 0; c < Counters; c++) begin : g_count
    logic count_clk;
    logic [Width-1:0] count_q;

    bmcr_clock_gate u_gate (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(clear[c] || serve[c]),
        .clk_o   (count_clk)
    );

    always_ff @(posedge count_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= count_next;
      end
    end

    assign count[c] = count_q;
  end

  assign read_data_o = operand;

`ifndef SYNTHESIS
  // verilog_format: off
  a_one_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(serve));

  a_served_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !read_i && !clear_i && (pending_q | event_i) != '0 |-> serve != '0);

  a_clear_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !read_i && serve == '0);

  a_read_selects_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> $onehot(read));

  // a second event of a counter that has not taken its first one would be lost
  a_no_lost_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (repeated & ~serve & ~clear) == '0);

  a_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      serve != '0 && operand == '1 |-> incremented == '1);
  // verilog_format: on
`endif

endmodule
