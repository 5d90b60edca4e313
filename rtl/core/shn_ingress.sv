// Request ingress
module shn_ingress
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int NumSlices = 1,
    parameter int SliceId = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // REQ link
    input  logic        req_valid_i,
    input  req_flit_t   req_flit_i,
    output logic        req_credit_o,
    // new tracker
    output logic        alloc_valid_o,
    output alloc_t      alloc_o,
    // tracker life
    input  logic        trk_free_valid_i,
    input  trk_t        trk_free_i,
    input  logic        trk_grantable_valid_i,
    input  trk_t        trk_grantable_i,
    // RetryAck and CreditGrant
    output logic        rsp_valid_o,
    output rsp_flit_t   rsp_o,
    input  logic        rsp_ready_i,
    // control
    input  logic        init_busy_i,
    input  agent_mask_t active_i,
    output logic        err_valid_o,
    output err_evt_t    err_o
);
endmodule
