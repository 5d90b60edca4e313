// Snoop fan-out and response collection
module shn_snoop
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int SliceId = 0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // jobs, highest priority first
    input  logic                sf_job_valid_i,
    input  snp_job_t            sf_job_i,
    output logic                sf_job_ready_o,
    input  logic                trk_job_valid_i,
    input  snp_job_t            trk_job_i,
    output logic                trk_job_ready_o,
    input  logic                evict_job_valid_i,
    input  snp_job_t            evict_job_i,
    output logic                evict_job_ready_o,
    // SNP link
    output logic                snp_valid_o,
    output snp_flit_t           snp_flit_o,
    input  logic                snp_credit_i,
    // responses
    input  logic                snp_rsp_valid_i,
    input  snp_rsp_t            snp_rsp_i,
    output logic [NumTrk-1:0]   exp_trk_o,
    output logic [NumEvict-1:0] exp_evict_o,
    output logic                done_valid_o,
    output snp_done_t           done_o,
    // control
    input  agent_mask_t         active_i,
    output logic                err_valid_o,
    output err_evt_t            err_o
);
endmodule
