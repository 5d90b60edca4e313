// Single-port RAM wrapper
module shn_ram_1p #(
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

  logic [Width-1:0] mem[Depth];

  // Tile larger arrays from macros in the ASAP7 build, because the flow
  // refuses a flop memory over 4,096 bits.
`ifdef SHN_ASAP7
  localparam int MaxFlopBits = 4096;
  localparam bit UseMacro = Width * Depth > MaxFlopBits;

  if (UseMacro) begin : g_macro
    shn_macro_ram_1p #(
        .Width(Width),
        .Depth(Depth)
    ) u_macro (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end
`else
  localparam bit UseMacro = 1'b0;
`endif

  // behavioral array
  if (!UseMacro) begin : g_flop
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) mem[addr_i] <= wdata_i;
        else rdata_o <= mem[addr_i];
      end
    end
  end

  `include "shn_assert.svh"
  `SHN_ASSERT(addr_in_range_a, !req_i || int'(addr_i) < Depth, clk_i, 1'b1)

endmodule
