// Transaction tracker table
module shn_tracker_table
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int SliceId = 0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // new tracker
    input  logic                alloc_valid_i,
    input  alloc_t              alloc_i,
    input  logic                alloc_spec_taken_i,
    // hazard unit
    input  logic                hz_res_valid_i,
    input  trk_t                hz_res_trk_i,
    input  logic                hz_res_chained_i,
    input  logic                wake_valid_i,
    input  trk_t                wake_trk_i,
    output logic                release_valid_o,
    output trk_t                release_trk_o,
    // ingress
    output logic                trk_grantable_valid_o,
    output trk_t                trk_grantable_o,
    // filter pipeline
    output logic                replay_valid_o,
    output alloc_t              replay_o,
    input  logic                replay_ready_i,
    input  logic                dec_valid_i,
    input  sf_dec_t             dec_i,
    // snoop unit
    output logic                job_valid_o,
    output snp_job_t            job_o,
    input  logic                job_ready_i,
    input  logic                snp_done_valid_i,
    input  snp_done_t           snp_done_i,
    // AXI master
    output logic                rd_req_valid_o,
    output rd_req_t             rd_req_o,
    input  logic                rd_req_ready_i,
    output logic                wr_req_valid_o,
    output wr_req_t             wr_req_o,
    input  logic                wr_req_ready_i,
    input  logic                rd_done_valid_i,
    input  rd_done_t            rd_done_i,
    input  logic                wr_posted_valid_i,
    input  slot_t               wr_posted_i,
    input  logic                hdr_req_valid_i,
    input  trk_t                hdr_req_trk_i,
    output r_hdr_t              hdr_o,
    // inbound responses
    input  logic                compack_valid_i,
    input  trk_t                compack_trk_i,
    input  logic                wdata_valid_i,
    input  trk_t                wdata_trk_i,
    output logic [NumTrk-1:0]   ack_exp_o,
    output logic [NumTrk-1:0]   wdata_exp_o,
    // egress
    output logic                rsp_valid_o,
    output rsp_flit_t           rsp_o,
    input  logic                rsp_ready_i,
    output logic                dat_valid_o,
    output dat_slot_req_t       dat_o,
    input  logic                dat_ready_i,
    // data buffer
    output logic                buf_clr_valid_o,
    output slot_t               buf_clr_slot_o,
    // errors
    output logic                err_valid_o,
    output err_evt_t            err_o
);
endmodule
