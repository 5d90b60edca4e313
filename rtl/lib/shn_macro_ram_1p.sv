// ASAP7 single-port RAM tiling
module shn_macro_ram_1p #(
    parameter  int Width      = 32,
    parameter  int Depth      = 256,
    parameter  bit RequestReg = 1'b0,
    parameter  bit LateWdata  = 1'b0,
    localparam int AddrW      = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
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
  logic [      Rows-1:0] col_ce     [Cols];
  logic                  col_we     [Cols];
  logic [MacroAddrW-1:0] col_addr   [Cols];
  logic [MacroWidth-1:0] col_wdata  [Cols];
  logic                  read;
  logic [      RowW-1:0] read_row;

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

  // Give every column its own registered copy of the request, so that no
  // net of the request drives more than one column of macros. Synthesis
  // keeps the copies apart.
  if (RequestReg) begin : g_request_reg
    logic [RowW-1:0] row_q;
    logic            read_q;

    for (genvar c = 0; c < Cols; c++) begin : g_col_reg
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) col_ce[c] <= '0;
        else col_ce[c] <= row_ce;
      end

      (* keep *)
      always_ff @(posedge clk_i) begin
        if (req_i) begin
          col_we[c]   <= we_i;
          col_addr[c] <= macro_addr;
        end
      end

      if (LateWdata) begin : g_late_wdata
        assign col_wdata[c] = wdata_pad[c*MacroWidth+:MacroWidth];
      end else begin : g_wdata_reg
        always_ff @(posedge clk_i) begin
          if (req_i) col_wdata[c] <= wdata_pad[c*MacroWidth+:MacroWidth];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) read_q <= 1'b0;
      else read_q <= req_i && !we_i;
    end

    always_ff @(posedge clk_i) begin
      if (req_i) row_q <= row;
    end

    assign read = read_q;
    assign read_row = row_q;
  end else begin : g_request_direct
    for (genvar c = 0; c < Cols; c++) begin : g_col_wire
      assign col_ce[c] = row_ce;
      assign col_we[c] = we_i;
      assign col_addr[c] = macro_addr;
      assign col_wdata[c] = wdata_pad[c*MacroWidth+:MacroWidth];
    end

    assign read = req_i && !we_i;
    assign read_row = row;
  end

  // Place the macro array
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (MacroDepth == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (col_ce[c][r]),
            .we_in  (col_we[c]),
            .addr_in(col_addr[c]),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (col_ce[c][r]),
            .we_in  (col_we[c]),
            .addr_in(col_addr[c]),
            .wd_in  (col_wdata[c]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (col_ce[c][r]),
            .we_in  (col_we[c]),
            .addr_in(col_addr[c]),
            .wd_in  (col_wdata[c]),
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
      if (read) read_row_q <= read_row;
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];
  end else begin : g_read_one
    assign rdata_o = row_rdata[0][Width-1:0];
  end

  `include "shn_assert.svh"
  `SHN_ASSERT(row_in_range_a, !req_i || int'(row) < Rows)

endmodule
