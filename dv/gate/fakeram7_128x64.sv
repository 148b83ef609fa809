module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int unsigned Words = 128;
  localparam int unsigned Width = 64;

  logic [Width-1:0] mem[Words];

  // read data lasts one cycle after a read, and an unknown enable, write or
  // address spoils every word that the cycle could have written
  always @(posedge clk) begin
    rd_out <= 'x;
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if ($isunknown(addr_in)) begin
        for (int word = 0; word < Words; word++) mem[word] <= 'x;
      end else begin
        mem[addr_in] <= 'x;
      end
    end
  end

`ifndef BMCR_RAM_UNKNOWN
  // random contents, as the RTL model starts
  initial begin
    for (int word = 0; word < Words; word++) begin
      for (int bit_index = 0; bit_index < Width; bit_index++) begin
        mem[word][bit_index] = 1'($urandom());
      end
    end
  end
`endif

endmodule
