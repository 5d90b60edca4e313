// Register-file wrapper, one read and one write port
module shn_ram_1r1w #(
    parameter int Width = 64,
    parameter int Depth = 128,
    parameter int MaxFlopBits = 512,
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

  logic [Width-1:0] mem[Depth];

  // Tile every array above 512 bits from register files in the ASAP7 build.
  // A flop array of that size with its read mux takes about 1,000 cells,
  // and the smallest register file has the area of about 300 flops.
`ifdef SHN_ASAP7
  localparam bit UseMacro = Width * Depth > MaxFlopBits;

  if (UseMacro) begin : g_macro
    shn_macro_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_macro (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .wmask_i(wmask_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
  end
`else
  localparam bit UseMacro = 1'b0;
`endif

  // Behavioral array with a bit write mask. A read of the address written in
  // the same cycle returns the old data, as the macros do.
  if (!UseMacro) begin : g_flop
    always_ff @(posedge clk_i) begin
      if (we_i) mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rdata_o <= mem[raddr_i];
    end
  end

  `include "shn_assert.svh"
  `SHN_ASSERT(waddr_in_range_a, !we_i || int'(waddr_i) < Depth, clk_i, 1'b1)
  `SHN_ASSERT(raddr_in_range_a, !re_i || int'(raddr_i) < Depth, clk_i, 1'b1)

endmodule
