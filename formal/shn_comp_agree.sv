// Filter agreement harness
module shn_comp_agree
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the second line in another set, taken during reset
    input logic line_split_i,

    // agent choices
    input logic    issue_go_i,
    input node_t   issue_src_i,
    input logic    issue_line_i,
    input req_op_e issue_op_i,
    input logic    silent_go_i,
    input agent_t  silent_agent_i,
    input logic    silent_line_i,
    input logic    silent_store_i,

    // tracker table and hazard unit choices
    input logic                   alloc_go_i,
    input trk_t                   alloc_trk_i,
    input node_t                  alloc_src_i,
    input logic                   alloc_line_i,
    input req_flit_t              alloc_req_i,
    input logic                   replay_go_i,
    input trk_t                   replay_trk_i,
    input logic      [NumTrk-1:0] chained_i,
    input logic      [NumTrk-1:0] waiting_i,
    input logic      [NumTrk-1:0] release_i,

    // choices of the other pipeline neighbours
    input logic       ar_ready_i,
    input logic       job_ready_i,
    input wbb_match_t wbb_cmp_i,

    // eviction engine neighbours
    input logic      wake_go_i,
    input evict_t    wake_idx_i,
    input logic      evict_job_ready_i,
    input logic      done_go_i,
    input evict_t    done_idx_i,
    input snp_done_t done_i,
    input logic      wr_ready_i,
    input logic      posted_go_i,
    input evict_t    posted_idx_i
);

  localparam int NumLines = 2;
  localparam int NumSources = NumCaching + 1;

  // ------------------------------------------------------------------
  // Lines and helpers
  // ------------------------------------------------------------------

  // Place the second line in the first line's set, or in the next set and
  // bank. Constant lines keep BMC within reach, and the units compare every
  // line field alike.
  localparam line_t Line0 = line_t'('h4);
  localparam line_t LineSameSet = line_t'('h8);
  localparam line_t LineNextSet = line_t'('h5);

  line_t [NumLines-1:0] line_q;
  logic                 split_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) split_q <= line_split_i;
  end

  assign line_q[0] = Line0;
  assign line_q[1] = split_q ? LineNextSet : LineSameSet;

  `include "shn_comp_agree.svh"

endmodule
