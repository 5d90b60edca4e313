// ASAP7 register-file tiling
module shn_macro_ram_1r1w #(
    parameter  int Width = 64,
    parameter  int Depth = 128,
    localparam int AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // Pick the macro by depth
  localparam int MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
  localparam int MacroWidth = (Depth <= 32) ? 46 : 64;
  localparam int MacroAddrW = $clog2(MacroDepth);

  localparam int Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int PadW = Cols * MacroWidth;
  localparam int RowW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [MacroAddrW-1:0] macro_waddr;
  logic [MacroAddrW-1:0] macro_raddr;
  logic [      RowW-1:0] write_row;
  logic [      RowW-1:0] read_row;
  logic [      Rows-1:0] row_wen;
  logic [      Rows-1:0] row_ren;
  logic [      PadW-1:0] wdata_pad;
  logic [      PadW-1:0] wmask_pad;
  logic [      PadW-1:0] row_rdata   [Rows];

  // Split the addresses into row and word
  assign macro_waddr = MacroAddrW'(waddr_i);
  assign macro_raddr = MacroAddrW'(raddr_i);

  if (Rows > 1) begin : g_row_select
    assign write_row = waddr_i[AddrW-1:MacroAddrW];
    assign read_row  = raddr_i[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign write_row = '0;
    assign read_row  = '0;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row_enable
    assign row_wen[r] = we_i && write_row == RowW'(r);
    assign row_ren[r] = re_i && read_row == RowW'(r);
  end

  // Pad the top column with masked-off bits
  assign wdata_pad = PadW'(wdata_i);
  assign wmask_pad = PadW'(wmask_i);

  // Place the macro array
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (MacroDepth == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk_i),
            .wen_in   (row_wen[r]),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in (wmask_pad[c*MacroWidth+:MacroWidth]),
            .rclk     (clk_i),
            .ren_in   (row_ren[r]),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (row_wen[r]),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in (wmask_pad[c*MacroWidth+:MacroWidth]),
            .rclk     (clk_i),
            .ren_in   (row_ren[r]),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (row_wen[r]),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in (wmask_pad[c*MacroWidth+:MacroWidth]),
            .rclk     (clk_i),
            .ren_in   (row_ren[r]),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  // Select the row that was read
  if (Rows > 1) begin : g_read_mux
    logic [RowW-1:0] read_row_q;

    always_ff @(posedge clk_i) begin
      if (re_i) read_row_q <= read_row;
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];
  end else begin : g_read_one
    assign rdata_o = row_rdata[0][Width-1:0];
  end

  `include "shn_assert.svh"
  `SHN_ASSERT(write_row_in_range_a, !we_i || int'(write_row) < Rows, clk_i, 1'b1)
  `SHN_ASSERT(read_row_in_range_a, !re_i || int'(read_row) < Rows, clk_i, 1'b1)

endmodule
