module bmcr_sp_ram #(
    parameter  int unsigned Words = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef BMCR_ASAP7
  localparam int unsigned FlopBits = 4096;
  localparam bit UseFlops = Words * Width <= FlopBits;
`else
  localparam bit UseFlops = 1'b1;
`endif

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem_q[Words];

`ifdef SYNTHESIS
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
`else
    // the model takes a plain always block because its contents are also
    // set at time zero, and its read data is unknown after every cycle
    // without a read, as the macros keep none
    always @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end else begin
        rdata_o <= 'x;
      end
    end

    initial begin
      logic [31:0] fill;
      for (int word = 0; word < Words; word++) begin
        fill = '0;
        for (int bit_index = 0; bit_index < Width; bit_index++) begin
`ifndef BMCR_RAM_ZERO
          if ((bit_index & 31) == 0) begin
            fill = $urandom();
          end
`endif
          mem_q[word][bit_index] = fill[bit_index&31];
        end
      end
    end
`endif

  end

`ifdef BMCR_ASAP7
  if (!UseFlops) begin : g_macro
    bmcr_asap7_ram #(
        .Words(Words),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end
`endif

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Words);
`endif

endmodule
