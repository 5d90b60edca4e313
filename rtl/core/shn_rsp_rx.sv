// Inbound response and data receive
module shn_rsp_rx
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // RSP and DAT links
    input  logic                rsp_valid_i,
    input  rsp_flit_t           rsp_flit_i,
    output logic                rsp_credit_o,
    input  logic                dat_valid_i,
    input  dat_flit_t           dat_flit_i,
    output logic                dat_credit_o,
    // what each tracker and job expects
    input  logic [NumTrk-1:0]   ack_exp_i,
    input  logic [NumTrk-1:0]   wdata_exp_i,
    input  logic [NumTrk-1:0]   snp_exp_trk_i,
    input  logic [NumEvict-1:0] snp_exp_evict_i,
    // dispatch
    output logic                compack_valid_o,
    output trk_t                compack_trk_o,
    output logic                wdata_valid_o,
    output trk_t                wdata_trk_o,
    output logic                snp_rsp_valid_o,
    output snp_rsp_t            snp_rsp_o,
    output logic                buf_wr_valid_o,
    output buf_wr_t             buf_wr_o,
    // control
    input  logic                init_busy_i,
    output logic                err_valid_o,
    output err_evt_t            err_o
);
endmodule
