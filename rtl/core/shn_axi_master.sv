// AXI4 memory master
module shn_axi_master
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // first read of a decision
    input  logic       sf_ar_valid_i,
    input  sf_ar_t     sf_ar_i,
    output logic       sf_ar_ready_o,
    input  logic       wbb_cmp_valid_i,
    input  line_t      wbb_cmp_addr_i,
    output wbb_match_t wbb_cmp_o,
    // tracker reads and writes
    input  logic       rd_req_valid_i,
    input  rd_req_t    rd_req_i,
    output logic       rd_req_ready_o,
    input  logic       wr_req_valid_i,
    input  wr_req_t    wr_req_i,
    output logic       wr_req_ready_o,
    output logic       rd_done_valid_o,
    output rd_done_t   rd_done_o,
    output logic       wr_posted_valid_o,
    output slot_t      wr_posted_o,
    // CompData header lookup, result one cycle later
    output logic       hdr_req_valid_o,
    output trk_t       hdr_req_trk_o,
    input  r_hdr_t     hdr_i,
    // memory data straight to the requester
    output logic       byp_valid_o,
    output dat_flit_t  byp_o,
    input  logic       byp_ready_i,
    // data buffer
    output logic       buf_wr_valid_o,
    output buf_wr_t    buf_wr_o,
    input  logic       buf_wr_ready_i,
    output logic       buf_rd_valid_o,
    output slot_t      buf_rd_slot_o,
    input  logic       buf_rd_ready_i,
    input  logic       buf_rd_data_valid_i,
    input  buf_rd_t    buf_rd_data_i,
    // AXI4
    output logic       aw_valid_o,
    output axi_ax_t    aw_o,
    input  logic       aw_ready_i,
    output logic       w_valid_o,
    output axi_w_t     w_o,
    input  logic       w_ready_i,
    input  logic       b_valid_i,
    input  axi_b_t     b_i,
    output logic       b_ready_o,
    output logic       ar_valid_o,
    output axi_ax_t    ar_o,
    input  logic       ar_ready_i,
    input  logic       r_valid_i,
    input  axi_r_t     r_i,
    output logic       r_ready_o,
    // errors
    output logic       err_valid_o,
    output err_evt_t   err_o
);
endmodule
