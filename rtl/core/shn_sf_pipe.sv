// Snoop-filter pipeline
module shn_sf_pipe
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    // new request, looked up speculatively
    input  logic              alloc_valid_i,
    input  alloc_t            alloc_i,
    output logic              alloc_spec_taken_o,
    input  logic [NumTrk-1:0] hz_chained_i,
    // replay from the tracker table
    input  logic              replay_valid_i,
    input  alloc_t            replay_i,
    output logic              replay_ready_o,
    // decision at S4
    output logic              dec_valid_o,
    output sf_dec_t           dec_o,
    // first memory read
    output logic              ar_valid_o,
    output sf_ar_t            ar_o,
    input  logic              ar_ready_i,
    // writeback-buffer compare, S2 request and S3 result
    output logic              wbb_cmp_valid_o,
    output line_t             wbb_cmp_addr_o,
    input  wbb_match_t        wbb_cmp_i,
    // first snoop job
    output logic              job_valid_o,
    output snp_job_t          job_o,
    input  logic              job_ready_i,
    // status and errors
    output logic              init_busy_o,
    output logic              err_valid_o,
    output err_evt_t          err_o
);
endmodule
