module bmcr_ingress_fifo #(
    parameter type EntryT = logic [31:0],
    parameter int unsigned Depth = 8,
    localparam int unsigned IndexW = $clog2(Depth),
    localparam int unsigned CountW = IndexW + 1
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  push_i,
    input  EntryT data_i,
    output logic  full_o,
    input  logic  pop_i,
    output logic  valid_o,
    output EntryT data_o
);

  EntryT mem_q[Depth];
  logic [IndexW-1:0] write_q;
  logic [IndexW-1:0] read_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign full_o = (count_q == CountW'(Depth));
  assign valid_o = (count_q != '0);
  assign data_o = mem_q[read_q];
  assign push = push_i && !full_o;
  assign pop = pop_i && valid_o;

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_q <= (write_q == IndexW'(Depth - 1)) ? '0 : write_q + 1'b1;
      end
      if (pop) begin
        read_q <= (read_q == IndexW'(Depth - 1)) ? '0 : read_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // storage, one clock gate per entry
  for (genvar e = 0; e < Depth; e++) begin : g_entry
    logic  entry_clk;
    EntryT entry_q;

    bmcr_clock_gate u_gate (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(push && (write_q == IndexW'(e))),
        .clk_o   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= data_i;
    end

    assign mem_q[e] = entry_q;
  end

`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
`endif

endmodule
