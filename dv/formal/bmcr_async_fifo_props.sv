module bmcr_async_fifo_props #(
    parameter  int unsigned Width  = 2,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth) + 1,
    localparam int unsigned TrackW = CountW + 1
) (
    input logic              wclk_i,
    input logic              wrst_ni,
    input logic              push_i,
    input logic [ Width-1:0] wdata_i,
    input logic [CountW-1:0] space_o,
    input logic              rclk_i,
    input logic              rrst_ni,
    input logic              pop_i,
    input logic              rvalid_o,
    input logic [ Width-1:0] rdata_o
);

  // reference copy of the queue, indexed by the push and pop counts
  logic [ Width-1:0] shadow_q     [2*Depth];
  logic [TrackW-1:0] push_count_q;
  logic [TrackW-1:0] pop_count_q;
  logic [TrackW-1:0] held;
  logic              push;
  logic              pop;
  logic [ Width-1:0] expected;
  logic              both_rst_n;

  // the queue empties only while both sides are in reset
  assign both_rst_n = wrst_ni | rrst_ni;

  assign push = push_i && (space_o != '0);
  assign pop  = pop_i && rvalid_o;
  assign held = push_count_q - pop_count_q;
  assign expected = shadow_q[pop_count_q[TrackW-2:0]];

  always_ff @(posedge wclk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      push_count_q <= '0;
    end else if (push) begin
      push_count_q <= push_count_q + 1'b1;
    end
  end

  always_ff @(posedge wclk_i) begin
    if (push) begin
      shadow_q[push_count_q[TrackW-2:0]] <= wdata_i;
    end
  end

  always_ff @(posedge rclk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      pop_count_q <= '0;
    end else if (pop) begin
      pop_count_q <= pop_count_q + 1'b1;
    end
  end

  // order kept, nothing lost or duplicated
  p_fifo_order :
  assert property (@(posedge rclk_i) !rrst_ni || !pop || rdata_o == expected);

  // never read while empty
  p_fifo_not_empty :
  assert property (@(posedge rclk_i) !rrst_ni || !rvalid_o || held != '0);

  // never written past full
  p_fifo_not_over :
  assert property (@(posedge wclk_i) !wrst_ni || (held + TrackW'(space_o)) <= TrackW'(Depth));

  p_fifo_held_range :
  assert property (@(posedge wclk_i) !wrst_ni || held <= TrackW'(Depth));

endmodule
