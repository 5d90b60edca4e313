// Single-port RAM wrapper
module shn_ram_1p #(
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

  logic [Width-1:0] mem[Depth];

  if (LateWdata && !RequestReg) begin : g_late_check
    $error("shn_ram_1p: LateWdata needs RequestReg");
  end

  // Tile larger arrays from macros in the ASAP7 build, because the flow
  // refuses a flop memory over 4,096 bits.
`ifdef SHN_ASAP7
  localparam int MaxFlopBits = 4096;
  localparam bit UseMacro = Width * Depth > MaxFlopBits;

  if (UseMacro) begin : g_macro
    shn_macro_ram_1p #(
        .Width     (Width),
        .Depth     (Depth),
        .RequestReg(RequestReg),
        .LateWdata (LateWdata)
    ) u_macro (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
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
    logic             req;
    logic             we;
    logic [AddrW-1:0] addr;
    logic [Width-1:0] wdata;

    // register the request like the macro tiling
    if (RequestReg) begin : g_request_reg
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) req <= 1'b0;
        else req <= req_i;
      end

      always_ff @(posedge clk_i) begin
        if (req_i) begin
          we   <= we_i;
          addr <= addr_i;
        end
      end

      // With LateWdata the write data comes a cycle after the request
      if (LateWdata) begin : g_late_wdata
        assign wdata = wdata_i;
      end else begin : g_wdata_reg
        always_ff @(posedge clk_i) begin
          if (req_i) wdata <= wdata_i;
        end
      end
    end else begin : g_request_direct
      assign req   = req_i;
      assign we    = we_i;
      assign addr  = addr_i;
      assign wdata = wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (req) begin
        if (we) mem[addr] <= wdata;
        else rdata_o <= mem[addr];
      end
    end
  end

  `include "shn_assert.svh"
  `SHN_ASSERT(addr_in_range_a, !req_i || int'(addr_i) < Depth)

endmodule
