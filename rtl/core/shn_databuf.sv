// Line data buffer
module shn_databuf
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // slot clear at allocation
    input  logic                    clr_valid_i,
    input  slot_t                   clr_slot_i,
    // writes, port BufWrRx never stalls
    input  logic [BufWrPorts-1:0]   wr_valid_i,
    input  buf_wr_t [BufWrPorts-1:0] wr_i,
    output logic [BufWrPorts-1:0]   wr_ready_o,
    // reads, data BufRdLat cycles after the accepted request
    input  logic [BufRdPorts-1:0]   rd_valid_i,
    input  slot_t [BufRdPorts-1:0]  rd_slot_i,
    output logic [BufRdPorts-1:0]   rd_ready_o,
    output logic [BufRdPorts-1:0]   rd_data_valid_o,
    output buf_rd_t [BufRdPorts-1:0] rd_data_o
);
endmodule
