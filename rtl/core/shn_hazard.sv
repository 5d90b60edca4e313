// Address hazard unit
module shn_hazard
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    // new tracker
    input  logic              alloc_valid_i,
    input  alloc_t            alloc_i,
    // filter lookup acted on
    input  logic              lookup_valid_i,
    input  trk_t              lookup_trk_i,
    // tracker completion
    input  logic              release_valid_i,
    input  trk_t              release_trk_i,
    // chain place of each new tracker
    output logic              hz_res_valid_o,
    output trk_t              hz_res_trk_o,
    output logic              hz_res_chained_o,
    output logic [NumTrk-1:0] hz_chained_o,
    // head of a chain handed to the next tracker
    output logic              wake_valid_o,
    output trk_t              wake_trk_o,
    // eviction entries
    input  logic              evict_ins_valid_i,
    input  evict_t            evict_ins_idx_i,
    input  line_t             evict_ins_addr_i,
    input  logic              evict_release_valid_i,
    input  evict_t            evict_release_idx_i,
    output logic              evict_wake_valid_o,
    output evict_t            evict_wake_idx_o
);
endmodule
