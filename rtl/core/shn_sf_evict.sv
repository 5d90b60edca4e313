// Snoop-filter eviction engine
module shn_sf_evict
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int SliceId = 0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // victim from S4
    input  logic                      victim_valid_i,
    input  sf_victim_t                victim_i,
    output logic                      free_o,
    output logic       [NumEvict-1:0] valid_o,
    // hazard unit
    output logic                      ins_valid_o,
    output evict_t                    ins_idx_o,
    output line_t                     ins_addr_o,
    output line_t      [NumEvict-1:0] addr_o,
    input  logic                      wake_valid_i,
    input  evict_t                    wake_idx_i,
    output logic                      release_valid_o,
    output evict_t                    release_idx_o,
    // back-invalidation
    output logic                      job_valid_o,
    output snp_job_t                  job_o,
    input  logic                      job_ready_i,
    input  logic                      done_valid_i,
    input  snp_done_t                 done_i,
    // recalled data to memory
    output logic                      buf_clr_valid_o,
    output slot_t                     buf_clr_slot_o,
    output logic                      wr_valid_o,
    output wr_req_t                   wr_o,
    input  logic                      wr_ready_i,
    input  logic                      wr_posted_valid_i,
    input  slot_t                     wr_posted_i
);

  `include "shn_assert.svh"

  localparam int IdxW = (NumEvict > 1) ? $clog2(NumEvict) : 1;

  // lowest set bit of a vector
  function automatic evict_t lowest(input logic [NumEvict-1:0] vec);
    evict_t idx;
    idx = '0;
    for (int i = NumEvict - 1; i >= 0; i--) begin
      if (vec[i]) idx = evict_t'(i);
    end
    return idx;
  endfunction

  // lowest set bit above the last pick, else the lowest set bit
  function automatic evict_t next_after(input logic [NumEvict-1:0] vec, input evict_t last);
    return evict_t'(rr_pick(PickW'(vec), int'(last)));
  endfunction

  // Entry state
  logic       [NumEvict-1:0] valid_q;
  logic       [NumEvict-1:0] head_q;
  logic       [NumEvict-1:0] job_sent_q;
  logic       [NumEvict-1:0] done_q;
  logic       [NumEvict-1:0] dirty_q;
  logic       [NumEvict-1:0] wr_sent_q;
  logic       [NumEvict-1:0] posted_q;
  sf_victim_t [NumEvict-1:0] entry_q;

  // Allocate the lowest free entry
  logic       [NumEvict-1:0] free_vec;
  evict_t                    alloc_idx;
  logic                      alloc;

  assign valid_o   = valid_q;
  assign free_vec  = ~valid_q;
  assign free_o    = |free_vec;
  assign alloc_idx = lowest(free_vec);
  assign alloc     = victim_valid_i && free_o;

  // Insert into the victim line's chain one cycle later
  logic   ins_valid_q;
  evict_t ins_idx_q;
  line_t  ins_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_valid_q <= 1'b0;
      ins_idx_q   <= '0;
    end else begin
      ins_valid_q <= alloc;
      ins_idx_q   <= alloc_idx;
    end
  end

  // Keep a copy of the victim line for the insert, which costs fewer cells
  // than reading it back from the entry.
  always_ff @(posedge clk_i) begin
    ins_addr_q <= victim_i.addr;
  end

  assign ins_valid_o = ins_valid_q;
  assign ins_idx_o = ins_idx_q;
  assign ins_addr_o = ins_addr_q;

  // The slot of a new entry is cleared so that recalled data fills it whole.
  assign buf_clr_valid_o = alloc;
  assign buf_clr_slot_o = evict_slot(alloc_idx);

  // Send the back-invalidation of one entry a cycle, once it heads its chain.
  // Jobs and writes go round-robin, so that a busy snoop queue or writeback
  // buffer never starves one entry and the chain behind it.
  evict_t                    job_last_q;
  evict_t                    wr_last_q;

  logic       [NumEvict-1:0] job_req;
  evict_t                    job_idx;
  logic                      job_take;
  sf_victim_t                job_entry;

  assign job_req   = valid_q & head_q & ~job_sent_q;
  assign job_idx   = next_after(job_req, job_last_q);
  assign job_entry = entry_q[job_idx];

  always_comb begin
    job_o           = '0;
    job_o.htxn      = evict_htxn(job_idx);
    job_o.addr      = job_entry.addr;
    job_o.own_valid = job_entry.state == SfE || job_entry.state == SfO;
    job_o.own_op    = SnpCleanInv;
    job_o.has_owner = job_entry.state == SfE || job_entry.state == SfO;
    job_o.owner     = job_entry.owner;
    job_o.shr_valid = job_entry.state == SfS || job_entry.state == SfO;
    job_o.sharers   = job_entry.sharers;
    job_o.requester = home_node(SliceId);
    job_o.req_txn   = '0;
  end

  assign job_valid_o = |job_req;
  assign job_take    = job_valid_o && job_ready_i;

  // Take the end of a back-invalidation
  logic   done_hit;
  evict_t done_idx;

  // An eviction never forwards.
  logic   unused_done_fwd;

  assign unused_done_fwd = done_i.fwd;
  assign done_hit = done_valid_i && done_i.htxn[HtxnW-1];
  assign done_idx = evict_t'(done_i.htxn[IdxW-1:0]);

  // Post recalled dirty data, one entry a cycle
  logic   [NumEvict-1:0] wr_req;
  evict_t                wr_idx;
  logic                  wr_take;
  logic                  posted_hit;
  evict_t                posted_idx;

  assign wr_req     = valid_q & done_q & dirty_q & ~wr_sent_q;
  assign wr_idx     = next_after(wr_req, wr_last_q);
  assign wr_valid_o = |wr_req;
  assign wr_o.slot  = evict_slot(wr_idx);
  assign wr_o.addr  = entry_q[wr_idx].addr;
  assign wr_take    = wr_valid_o && wr_ready_i;

  assign posted_hit = wr_posted_valid_i && int'(wr_posted_i) >= NumTrk;
  assign posted_idx = evict_t'(int'(wr_posted_i) - NumTrk);

  // Free an entry once every response is in and its write is posted
  logic   [NumEvict-1:0] release_req;
  evict_t                release_idx;

  assign release_req     = valid_q & done_q & (~dirty_q | posted_q);
  assign release_idx     = lowest(release_req);
  assign release_valid_o = |release_req;
  assign release_idx_o   = release_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      head_q     <= '0;
      job_sent_q <= '0;
      done_q     <= '0;
      dirty_q    <= '0;
      wr_sent_q  <= '0;
      posted_q   <= '0;
      job_last_q <= '0;
      wr_last_q  <= '0;
    end else begin
      if (job_take) job_last_q <= job_idx;
      if (wr_take) wr_last_q <= wr_idx;
      if (release_valid_o) valid_q[release_idx] <= 1'b0;
      if (wake_valid_i) head_q[wake_idx_i] <= 1'b1;
      if (job_take) job_sent_q[job_idx] <= 1'b1;
      if (done_hit) begin
        done_q[done_idx]  <= 1'b1;
        dirty_q[done_idx] <= done_i.data && done_i.dirty;
      end
      if (wr_take) wr_sent_q[wr_idx] <= 1'b1;
      if (posted_hit) posted_q[posted_idx] <= 1'b1;

      // take a new victim
      if (alloc) begin
        valid_q[alloc_idx]    <= 1'b1;
        head_q[alloc_idx]     <= 1'b0;
        job_sent_q[alloc_idx] <= 1'b0;
        done_q[alloc_idx]     <= 1'b0;
        dirty_q[alloc_idx]    <= 1'b0;
        wr_sent_q[alloc_idx]  <= 1'b0;
        posted_q[alloc_idx]   <= 1'b0;
      end
    end
  end

  // Recorded holders, which stay part of the filter until the entry frees
  always_ff @(posedge clk_i) begin
    if (alloc) entry_q[alloc_idx] <= victim_i;
  end

  // Show every entry line to the hazard CAM
  always_comb begin
    for (int e = 0; e < NumEvict; e++) addr_o[e] = entry_q[e].addr;
  end

  `SHN_ASSERT(victim_has_room_a, !victim_valid_i || free_o)
  `SHN_ASSERT(victim_held_a, !victim_valid_i || victim_i.state != SfI)
  `SHN_ASSERT(wake_live_a, !wake_valid_i || (valid_q[wake_idx_i] && !head_q[wake_idx_i]))
  `SHN_ASSERT(done_live_a,
              !done_hit || (valid_q[done_idx] && job_sent_q[done_idx] && !done_q[done_idx]))
  `SHN_ASSERT(
      posted_live_a,
      !posted_hit || (valid_q[posted_idx] && wr_sent_q[posted_idx] && !posted_q[posted_idx]))
  `SHN_ASSERT_KNOWN(ctrl_known_a, {free_o, ins_valid_o, release_valid_o, job_valid_o, wr_valid_o})

endmodule
