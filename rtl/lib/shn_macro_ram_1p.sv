// ASAP7 single-port RAM tiling
module shn_macro_ram_1p #(
    parameter  int Width = 32,
    parameter  int Depth = 256,
    localparam int AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // Pick the macro by depth
  localparam int MacroDepth = (Depth <= 64) ? 64 : (Depth <= 256) ? 256 : 2048;
  localparam int MacroWidth = (Depth <= 256) ? 256 : 39;
  localparam int MacroAddrW = $clog2(MacroDepth);

  localparam int Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int PadW = Cols * MacroWidth;
  localparam int RowW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [MacroAddrW-1:0] macro_addr;
  logic [      RowW-1:0] row;
  logic [      Rows-1:0] row_ce;
  logic [      PadW-1:0] wdata_pad;
  logic [      PadW-1:0] row_rdata  [Rows];

  // Split the address into row and word
  assign macro_addr = MacroAddrW'(addr_i);

  if (Rows > 1) begin : g_row_select
    assign row = addr_i[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign row = '0;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row_ce
    assign row_ce[r] = req_i && row == RowW'(r);
  end

  assign wdata_pad = PadW'(wdata_i);

  // Place the macro array
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (MacroDepth == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  // Select the row that was read. The select only moves on a read, so the
  // output holds between reads like the flop array.
  if (Rows > 1) begin : g_read_mux
    logic [RowW-1:0] read_row_q;

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) read_row_q <= row;
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];
  end else begin : g_read_one
    assign rdata_o = row_rdata[0][Width-1:0];
  end

  `include "shn_assert.svh"
  `SHN_ASSERT(row_in_range_a, !req_i || int'(row) < Rows, clk_i, 1'b1)

endmodule
