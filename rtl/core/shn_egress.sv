// Response and data egress
module shn_egress
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // RSP sources
    input  logic          ing_rsp_valid_i,
    input  rsp_flit_t     ing_rsp_i,
    output logic          ing_rsp_ready_o,
    input  logic          trk_rsp_valid_i,
    input  rsp_flit_t     trk_rsp_i,
    output logic          trk_rsp_ready_o,
    // DAT sources
    input  logic          trk_dat_valid_i,
    input  dat_slot_req_t trk_dat_i,
    output logic          trk_dat_ready_o,
    input  logic          byp_valid_i,
    input  dat_flit_t     byp_i,
    output logic          byp_ready_o,
    // data buffer
    output logic          buf_rd_valid_o,
    output slot_t         buf_rd_slot_o,
    input  logic          buf_rd_ready_i,
    input  logic          buf_rd_data_valid_i,
    input  buf_rd_t       buf_rd_data_i,
    // RSP and DAT links
    output logic          rsp_valid_o,
    output rsp_flit_t     rsp_flit_o,
    input  logic          rsp_credit_i,
    output logic          dat_valid_o,
    output dat_flit_t     dat_flit_o,
    input  logic          dat_credit_i
);
endmodule
