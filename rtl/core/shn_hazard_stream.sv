// I/O write stream ordering
module shn_hazard_stream
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // new tracker
    input  logic                alloc_valid_i,
    input  alloc_t              alloc_i,
    // commit steps taken
    input  logic                post_valid_i,
    input  trk_t                post_trk_i,
    input  logic                comp_valid_i,
    input  trk_t                comp_trk_i,
    input  logic                release_valid_i,
    input  trk_t                release_trk_i,
    // steps that wait for the previous write of the stream
    output logic   [NumTrk-1:0] post_hold_o,
    output logic   [NumTrk-1:0] comp_hold_o,
    output logic   [NumTrk-1:0] release_hold_o
);

  `include "shn_assert.svh"

  localparam int StepPost = 0;
  localparam int StepComp = 1;
  localparam int StepRelease = 2;
  localparam int NumSteps = 3;

  typedef logic [NumSteps-1:0] steps_t;

  if (NumStreams > (1 << StreamW)) begin : gen_stream_check
    $error("shn_hazard_stream: more streams than the stream field names");
  end

  // ------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------

  // A member waits on the write accepted just before it in its stream
  // (pred) and may take a step once pred has taken it. Steps of one
  // tracker are always post, Comp, release, in that order.
  logic [NumTrk-1:0] member_q;
  logic [NumTrk-1:0] member_d;
  logic [NumTrk-1:0] pred_valid_q;
  logic [NumTrk-1:0] pred_valid_d;
  trk_t [NumTrk-1:0] pred_q;
  trk_t [NumTrk-1:0] pred_d;
  steps_t [NumTrk-1:0] ok_q;
  steps_t [NumTrk-1:0] ok_d;

  // newest write of each stream and the steps it has taken
  logic [NumStreams-1:0] tail_valid_q;
  logic [NumStreams-1:0] tail_valid_d;
  trk_t [NumStreams-1:0] tail_q;
  trk_t [NumStreams-1:0] tail_d;
  steps_t [NumStreams-1:0] tail_done_q;
  steps_t [NumStreams-1:0] tail_done_d;

  // link stage, one cycle after allocation
  logic link_valid_q;
  trk_t link_trk_q;
  stream_t link_stream_q;

  // ------------------------------------------------------------------
  // Events
  // ------------------------------------------------------------------

  logic alloc_member;
  steps_t step_valid;
  trk_t [NumSteps-1:0] step_trk;

  // Only writes of the I/O agent belong to a stream.
  assign alloc_member = alloc_valid_i && alloc_i.err == ReqOk &&
                        alloc_i.req.src == node_t'(IoNode) &&
                        alloc_i.req.op inside {ReqWriteFull, ReqWritePartial};

  always_comb begin
    step_valid[StepPost] = post_valid_i;
    step_valid[StepComp] = comp_valid_i;
    step_valid[StepRelease] = release_valid_i;
    step_trk[StepPost] = post_trk_i;
    step_trk[StepComp] = comp_trk_i;
    step_trk[StepRelease] = release_trk_i;
  end

  // ------------------------------------------------------------------
  // Link stage
  // ------------------------------------------------------------------

  logic   link_has_pred;
  trk_t   link_pred;
  steps_t link_pred_done;

  assign link_has_pred = tail_valid_q[link_stream_q];
  assign link_pred = tail_q[link_stream_q];

  // count a step that the predecessor takes in the link cycle
  always_comb begin
    for (int x = 0; x < NumSteps; x++) begin
      link_pred_done[x] = tail_done_q[link_stream_q][x] ||
                          (step_valid[x] && step_trk[x] == link_pred);
    end
  end

  // ------------------------------------------------------------------
  // Next state
  // ------------------------------------------------------------------

  always_comb begin
    member_d     = member_q;
    pred_valid_d = pred_valid_q;
    pred_d       = pred_q;
    ok_d         = ok_q;
    tail_valid_d = tail_valid_q;
    tail_d       = tail_q;
    tail_done_d  = tail_done_q;

    // pass each step to the successor
    for (int t = 0; t < NumTrk; t++) begin
      for (int x = 0; x < NumSteps; x++) begin
        if (step_valid[x] && pred_valid_q[t] && pred_q[t] == step_trk[x]) ok_d[t][x] = 1'b1;
      end
      if (step_valid[StepRelease] && pred_valid_q[t] && pred_q[t] == release_trk_i) begin
        pred_valid_d[t] = 1'b0;
      end
    end

    // record the steps of each tail, and drop a released tail
    for (int s = 0; s < NumStreams; s++) begin
      for (int x = 0; x < NumSteps; x++) begin
        if (step_valid[x] && tail_valid_q[s] && tail_q[s] == step_trk[x]) tail_done_d[s][x] = 1'b1;
      end
      if (release_valid_i && tail_valid_q[s] && tail_q[s] == release_trk_i) begin
        tail_valid_d[s] = 1'b0;
      end
    end

    // leave the stream at release
    if (release_valid_i) begin
      member_d[release_trk_i]     = 1'b0;
      pred_valid_d[release_trk_i] = 1'b0;
    end

    // link a new write behind the tail of its stream
    if (link_valid_q) begin
      ok_d[link_trk_q]            = link_has_pred ? link_pred_done : '1;
      pred_valid_d[link_trk_q]    = link_has_pred && !link_pred_done[StepRelease];
      pred_d[link_trk_q]          = link_pred;
      tail_valid_d[link_stream_q] = 1'b1;
      tail_d[link_stream_q]       = link_trk_q;
      tail_done_d[link_stream_q]  = '0;
    end

    // hold every step of a new member until it is linked
    if (alloc_valid_i) begin
      member_d[alloc_i.trk]     = alloc_member;
      pred_valid_d[alloc_i.trk] = 1'b0;
      ok_d[alloc_i.trk]         = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q      <= '0;
      pred_valid_q  <= '0;
      pred_q        <= '0;
      ok_q          <= '0;
      tail_valid_q  <= '0;
      tail_q        <= '0;
      tail_done_q   <= '0;
      link_valid_q  <= 1'b0;
      link_trk_q    <= '0;
      link_stream_q <= '0;
    end else begin
      member_q     <= member_d;
      pred_valid_q <= pred_valid_d;
      pred_q       <= pred_d;
      ok_q         <= ok_d;
      tail_valid_q <= tail_valid_d;
      tail_q       <= tail_d;
      tail_done_q  <= tail_done_d;
      link_valid_q <= alloc_member;
      if (alloc_member) begin
        link_trk_q    <= alloc_i.trk;
        link_stream_q <= alloc_i.req.stream;
      end
    end
  end

  // ------------------------------------------------------------------
  // Holds
  // ------------------------------------------------------------------

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      post_hold_o[t]    = member_q[t] && !ok_q[t][StepPost];
      comp_hold_o[t]    = member_q[t] && !ok_q[t][StepComp];
      release_hold_o[t] = member_q[t] && !ok_q[t][StepRelease];
    end
  end

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `SHN_ASSERT(
      alloc_not_member_a,
      alloc_valid_i |-> !member_q[alloc_i.trk] || (release_valid_i && release_trk_i == alloc_i.trk))
  `SHN_ASSERT(post_allowed_a, post_valid_i |-> !post_hold_o[post_trk_i])
  `SHN_ASSERT(comp_allowed_a, comp_valid_i |-> !comp_hold_o[comp_trk_i])
  `SHN_ASSERT(release_allowed_a, release_valid_i |-> !release_hold_o[release_trk_i])
  `SHN_ASSERT(release_unlinked_a,
              release_valid_i && member_q[release_trk_i] |-> !pred_valid_q[release_trk_i])
  `SHN_ASSERT(link_not_released_a,
              link_valid_q |-> !(release_valid_i && release_trk_i == link_trk_q))
  `SHN_ASSERT(pred_member_a, (pred_valid_q & ~member_q) == '0)

`ifndef SYNTHESIS
  // Record the steps each tracker has taken since its allocation. A member
  // released without its post or its Comp would hold every later write of
  // its stream for good, because its successor waits for both steps.
  steps_t [NumTrk-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      for (int x = 0; x < NumSteps; x++) begin
        if (step_valid[x]) taken_q[step_trk[x]][x] <= 1'b1;
      end
      if (alloc_valid_i) taken_q[alloc_i.trk] <= '0;
    end
  end

  `SHN_ASSERT(
      release_after_steps_a,
      release_valid_i && member_q[release_trk_i] |-> taken_q[release_trk_i][StepPost] && taken_q[release_trk_i][StepComp])
`endif

  // the tail of a stream is a live member
  for (genvar s = 0; s < NumStreams; s++) begin : gen_tail_check
    `SHN_ASSERT(tail_member_a, tail_valid_q[s] |-> member_q[tail_q[s]])
  end

endmodule
