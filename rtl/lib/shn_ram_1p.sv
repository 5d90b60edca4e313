// Single-port RAM wrapper
module shn_ram_1p #(
    parameter int Width = 32,
    parameter int Depth = 256,
    localparam int AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // behavioral array; the synthesis build maps large arrays to macros
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) mem[addr_i] <= wdata_i;
      else rdata_o <= mem[addr_i];
    end
  end

  `include "shn_assert.svh"
  `SHN_ASSERT(addr_in_range_a, !req_i || int'(addr_i) < Depth, clk_i, 1'b1)

endmodule
