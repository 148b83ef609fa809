`timescale 1ns / 1ps

// core-side outputs of the codec ports, watched between start() and stop()
package bmcr_crossing_mon_pkg;

  bit watch;
  longint unsigned changes;
  longint unsigned live_falls;
  longint unsigned off_edge;

  function automatic void start();
    watch = 1'b1;
    changes = 0;
    live_falls = 0;
    off_edge = 0;
  endfunction

  function automatic void stop();
    watch = 1'b0;
  endfunction

endpackage

// live_o and space_o come from flops on clk_i, so they may change only in the time step of a
// rising edge of clk_i. The edge is recorded in the active region and the outputs change in the
// nonblocking region after it, so a change at an edge always sees that edge's time.
module bmcr_crossing_mon
  import bmcr_pkg::*;
  import bmcr_tb_pkg::*;
#(
    parameter int unsigned Ports = NumStreams
) (
    input logic                             clk,
    input logic [Ports-1:0]                 live,
    input logic [Ports-1:0][FifoCountW-1:0] space
);

  realtime last_rise = -1.0;
  logic [Ports-1:0] live_seen;
  logic [Ports-1:0][FifoCountW-1:0] space_seen;

  always @(posedge clk) last_rise = $realtime;

  always @(live or space) begin
    if (bmcr_crossing_mon_pkg::watch) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        if (live[p] === live_seen[p] && space[p] === space_seen[p]) continue;
        bmcr_crossing_mon_pkg::changes++;
        if (live_seen[p] === 1'b1 && live[p] === 1'b0) bmcr_crossing_mon_pkg::live_falls++;
        if ($realtime != last_rise) begin
          bmcr_crossing_mon_pkg::off_edge++;
          bmcr_tb_log::fail($sformatf(
                            "port %0d: live_o %b to %b, space_o %0d to %0d, %0.3f ns after a rising edge of clk_i",
                            p,
                            live_seen[p],
                            live[p],
                            space_seen[p],
                            space[p],
                            $realtime - last_rise
                            ));
        end
      end
    end
    live_seen  = live;
    space_seen = space;
  end

endmodule

`ifndef BMCR_NETLIST
bind bmcr_tb bmcr_crossing_mon crossing_mon (
    .clk(clk),
    .live({
      dut.g_port[3].u_port.live_o,
      dut.g_port[2].u_port.live_o,
      dut.g_port[1].u_port.live_o,
      dut.g_port[0].u_port.live_o
    }),
    .space({
      dut.g_port[3].u_port.space_o,
      dut.g_port[2].u_port.space_o,
      dut.g_port[1].u_port.space_o,
      dut.g_port[0].u_port.space_o
    })
);
`endif
