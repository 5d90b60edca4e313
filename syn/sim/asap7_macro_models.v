// ASAP7 RAM macro models for netlist simulation

// One-port RAM. A read returns the word one cycle later and the output holds
// until the next read, also through writes.
module shn_model_ram_1p #(
    parameter Words = 64,
    parameter Bits  = 256,
    parameter AddrW = 6
) (
    input                  clk,
    input                  ce_in,
    input                  we_in,
    input      [AddrW-1:0] addr_in,
    input      [ Bits-1:0] wd_in,
    output reg [ Bits-1:0] rd_out
);

  reg [Bits-1:0] mem[0:Words-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule

// One-read one-write register file with a bit write mask (1 writes). A read
// of the word written in the same cycle returns the old data.
module shn_model_regfile_1r1w #(
    parameter Words = 32,
    parameter Bits  = 46,
    parameter AddrW = 5
) (
    input                  wclk,
    input                  wen_in,
    input      [AddrW-1:0] waddr_in,
    input      [ Bits-1:0] wdata_in,
    input      [ Bits-1:0] wmask_in,
    input                  rclk,
    input                  ren_in,
    input      [AddrW-1:0] raddr_in,
    output reg [ Bits-1:0] rdata_out
);

  reg [Bits-1:0] mem[0:Words-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule

module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  shn_model_ram_1p #(
      .Words(64),
      .Bits (256),
      .AddrW(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  shn_model_ram_1p #(
      .Words(256),
      .Bits (256),
      .AddrW(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);

  shn_model_ram_1p #(
      .Words(2048),
      .Bits (39),
      .AddrW(11)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeregfile_32x46 (
    input         wclk,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out
);

  shn_model_regfile_1r1w #(
      .Words(32),
      .Bits (46),
      .AddrW(5)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);

  shn_model_regfile_1r1w #(
      .Words(64),
      .Bits (64),
      .AddrW(6)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_128x64 (
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out
);

  shn_model_regfile_1r1w #(
      .Words(128),
      .Bits (64),
      .AddrW(7)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
