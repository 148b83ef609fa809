module bmcr_asap7_ram #(
    parameter  int unsigned Words = 2048,
    parameter  int unsigned Width = 39,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned SmallWords = 128;
  localparam int unsigned SmallWidth = 64;
  localparam int unsigned BigWords = 2048;
  localparam int unsigned BigWidth = 39;
  localparam bit UseSmall = (Words <= SmallWords) && (Width <= SmallWidth);
  localparam int unsigned MacroWords = UseSmall ? SmallWords : BigWords;
  localparam int unsigned MacroWidth = UseSmall ? SmallWidth : BigWidth;
  localparam int unsigned MacroAddrW = $clog2(MacroWords);
  localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned SliceW = (Width + Columns - 1) / Columns;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [RowW-1:0] row;
  logic [RowW-1:0] row_q;
  logic [MacroAddrW-1:0] macro_addr;
  logic [Width-1:0] macro_rdata[2**RowW];

  if (Rows > 1) begin : g_row
    assign row = addr_i[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign row = '0;
  end

  assign macro_addr = MacroAddrW'(addr_i);

  // rows past the last macro read zero, so the row select never leaves the array
  for (genvar r = Rows; r < 2 ** RowW; r++) begin : g_spare_rows
    assign macro_rdata[r] = '0;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_rows
    for (genvar c = 0; c < Columns; c++) begin : g_columns
      localparam int unsigned Low = c * SliceW;
      localparam int unsigned Bits = (Width - Low < SliceW) ? Width - Low : SliceW;
      logic                  enable;
      logic [MacroWidth-1:0] wdata;
      // a slice narrower than the macro leaves its top read bits unused
      /* verilator lint_off UNUSEDSIGNAL */
      logic [MacroWidth-1:0] rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      assign enable = req_i && (row == RowW'(r));
      assign wdata = MacroWidth'(wdata_i[Low+:Bits]);
      assign macro_rdata[r][Low+:Bits] = rdata[Bits-1:0];

      if (UseSmall) begin : g_small
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end else begin : g_big
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
    end
  end

  // read data is valid in the cycle after the read only, every reader takes it
  // there, so the macro output is not held
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      row_q <= row;
    end
  end

  assign rdata_o = macro_rdata[row_q];

endmodule
