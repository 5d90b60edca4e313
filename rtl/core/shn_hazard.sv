// Address hazard unit
module shn_hazard
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // new tracker
    input  logic                    alloc_valid_i,
    input  alloc_t                  alloc_i,
    // filter lookup acted on
    input  logic                    lookup_valid_i,
    input  trk_t                    lookup_trk_i,
    // tracker completion
    input  logic   [NumRelease-1:0] release_valid_i,
    input  trk_t   [NumRelease-1:0] release_trk_i,
    // chain place of each new tracker
    output logic                    hz_res_valid_o,
    output trk_t                    hz_res_trk_o,
    output logic                    hz_res_chained_o,
    output logic                    hz_rereport_valid_o,
    output trk_t                    hz_rereport_trk_o,
    output logic   [    NumTrk-1:0] hz_chained_o,
    output logic   [    NumTrk-1:0] hz_waiting_o,
    // head of a chain handed to the next tracker
    output logic                    wake_valid_o,
    output trk_t                    wake_trk_o,
    // eviction entries
    input  logic                    evict_ins_valid_i,
    input  evict_t                  evict_ins_idx_i,
    input  line_t                   evict_ins_addr_i,
    input  line_t  [  NumEvict-1:0] evict_addr_i,
    input  logic                    evict_release_valid_i,
    input  evict_t                  evict_release_idx_i,
    output logic                    evict_wake_valid_o,
    output evict_t                  evict_wake_idx_o,
    // I/O write stream commit steps
    input  logic                    post_valid_i,
    input  trk_t                    post_trk_i,
    input  logic                    comp_valid_i,
    input  trk_t                    comp_trk_i,
    output logic   [    NumTrk-1:0] post_hold_o,
    output logic   [    NumTrk-1:0] comp_hold_o,
    output logic   [    NumTrk-1:0] release_hold_o
);

  `include "shn_assert.svh"

  localparam int NumEntries = NumTrk + NumEvict;
  localparam int EntryIdxW = $clog2(NumEntries);

  typedef logic [EntryIdxW-1:0] entry_idx_t;
  typedef logic [NumEntries-1:0] entry_vec_t;

  function automatic entry_idx_t trk_entry(input trk_t trk);
    return entry_idx_t'(trk);
  endfunction

  function automatic entry_idx_t evict_entry(input evict_t idx);
    return entry_idx_t'(NumTrk) + entry_idx_t'(idx);
  endfunction

  // index of a one-hot vector
  function automatic entry_idx_t onehot_index(input entry_vec_t vec);
    entry_idx_t idx;
    idx = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (vec[i]) idx = idx | entry_idx_t'(i);
    end
    return idx;
  endfunction

  // lowest set bit above the last pick, else the lowest set bit
  function automatic trk_t pick_trk(input logic [NumTrk-1:0] candidates, input trk_t last);
    return trk_t'(rr_pick(PickW'(candidates), int'(last)));
  endfunction

  function automatic evict_t pick_evict(input logic [NumEvict-1:0] candidates);
    evict_t idx;
    idx = '0;
    for (int i = NumEvict - 1; i >= 0; i--) begin
      if (candidates[i]) idx = evict_t'(i);
    end
    return idx;
  endfunction

  // ------------------------------------------------------------------
  // Entry state
  // ------------------------------------------------------------------

  // An entry that waits names the entry ahead of it in waits_on, and a valid
  // entry that does not wait is the head of its line. Trackers come first,
  // eviction entries follow from NumTrk.
  entry_vec_t valid_q;
  entry_vec_t valid_d;
  entry_vec_t waiting_q;
  entry_vec_t waiting_d;
  entry_vec_t tail_q;
  entry_vec_t tail_d;
  entry_idx_t [NumEntries-1:0] waits_on_q;
  entry_idx_t [NumEntries-1:0] waits_on_d;
  line_t [NumTrk-1:0] trk_addr_q;
  line_t [NumEntries-1:0] addr;
  logic [NumTrk-1:0] looked_q;
  logic [NumTrk-1:0] looked_d;
  logic [NumTrk-1:0] chained_q;
  logic [NumTrk-1:0] chained_d;

  // ------------------------------------------------------------------
  // Releases
  // ------------------------------------------------------------------

  logic [NumRelease-1:0] trk_released;
  entry_idx_t [NumRelease-1:0] release_trk_entry;
  entry_idx_t release_evict_entry;
  logic evict_released;
  entry_vec_t release_vec;
  entry_vec_t looked_vec;

  // A tracker whose request had an error never entered the unit, and its
  // release is ignored.
  always_comb begin
    for (int r = 0; r < NumRelease; r++) begin
      release_trk_entry[r] = trk_entry(release_trk_i[r]);
      trk_released[r] = release_valid_i[r] && valid_q[release_trk_entry[r]];
    end
  end

  assign release_evict_entry = evict_entry(evict_release_idx_i);
  assign evict_released = evict_release_valid_i;

  always_comb begin
    release_vec = '0;
    for (int r = 0; r < NumRelease; r++) begin
      if (trk_released[r]) release_vec[release_trk_entry[r]] = 1'b1;
    end
    if (evict_released) release_vec[release_evict_entry] = 1'b1;
  end

  // ------------------------------------------------------------------
  // Compare stage
  // ------------------------------------------------------------------

  logic alloc_ok;
  entry_idx_t alloc_entry;
  entry_idx_t evict_new_entry;
  entry_vec_t pending_evict;
  entry_vec_t new_evict;
  entry_vec_t alloc_match;
  entry_vec_t evict_match;

  logic alloc_ins_valid_q;
  trk_t alloc_ins_trk_q;
  entry_vec_t alloc_ins_match_q;
  logic evict_ins_valid_q;
  evict_t evict_ins_idx_q;
  entry_vec_t evict_ins_match_q;

  assign alloc_ok = alloc_valid_i && alloc_i.err == ReqOk;
  assign alloc_entry = trk_entry(alloc_i.trk);
  assign evict_new_entry = evict_entry(evict_ins_idx_i);

  // An eviction entry in its insert stage is not valid yet, but an
  // allocation compared in that cycle must still see it.
  always_comb begin
    pending_evict = '0;
    new_evict = '0;
    if (evict_ins_valid_q) pending_evict[evict_entry(evict_ins_idx_q)] = 1'b1;
    if (evict_ins_valid_i) new_evict[evict_new_entry] = 1'b1;
  end

  // Compare the new line against every held line. An eviction inserted in
  // the same cycle goes ahead of the allocation, so it is compared too.
  // Its line is already held by the eviction engine when it is inserted.
  // An entry released in this cycle is skipped, because its tracker has
  // already completed and would never wake a successor. Its tracker may
  // even be the one allocated now.
  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      alloc_match[i] = (valid_q[i] || pending_evict[i] || new_evict[i]) && !release_vec[i] &&
                       addr[i] == alloc_i.req.addr;
      evict_match[i] = valid_q[i] && !release_vec[i] && addr[i] == evict_ins_addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ins_valid_q <= 1'b0;
      alloc_ins_trk_q   <= '0;
      alloc_ins_match_q <= '0;
      evict_ins_valid_q <= 1'b0;
      evict_ins_idx_q   <= '0;
      evict_ins_match_q <= '0;
    end else begin
      alloc_ins_valid_q <= alloc_ok;
      evict_ins_valid_q <= evict_ins_valid_i;
      alloc_ins_trk_q   <= alloc_i.trk;
      alloc_ins_match_q <= alloc_match;
      evict_ins_idx_q   <= evict_ins_idx_i;
      evict_ins_match_q <= evict_match;
    end
  end

  // Hold tracker lines here and read eviction lines from the eviction
  // engine, which keeps each one from victim capture until its entry frees.
  // The lines are packed vectors rather than arrays, because every one is
  // compared in parallel and must stay in flops. They need no reset.
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTrk; t++) begin
      if (alloc_ok && alloc_i.trk == trk_t'(t)) trk_addr_q[t] <= alloc_i.req.addr;
    end
  end

  assign addr = {evict_addr_i, trk_addr_q};

  // Treat an eviction entry as looked up. A lookup of this cycle is left
  // out, because the filter decision arrives late and would feed every chain
  // update. It never names the head of an eviction being inserted, since
  // the victim and that head share a set and the pipeline holds one lookup
  // per set from S1 to S5.
  assign looked_vec = {{NumEvict{1'b1}}, looked_q};

  // ------------------------------------------------------------------
  // Eviction insert stage
  // ------------------------------------------------------------------

  entry_idx_t evict_ins_entry;
  entry_vec_t evict_head_vec;
  entry_idx_t evict_head;
  logic evict_found;
  logic evict_head_looked;
  logic evict_head_tail;
  logic evict_head_released;
  logic evict_behind;
  logic evict_ahead;
  logic evict_is_head;
  logic evict_is_tail;

  assign evict_ins_entry = evict_entry(evict_ins_idx_q);
  assign evict_head_vec = evict_ins_valid_q ? evict_ins_match_q & valid_q & ~waiting_q : '0;
  assign evict_head = onehot_index(evict_head_vec);
  assign evict_found = |evict_head_vec;
  assign evict_head_looked = |(evict_head_vec & looked_vec);
  assign evict_head_tail = |(evict_head_vec & tail_q);
  assign evict_head_released = |(evict_head_vec & release_vec);

  // Go behind a head that has looked up, else at the head.
  assign evict_behind = evict_found && evict_head_looked;
  assign evict_ahead = evict_found && !evict_head_looked;
  assign evict_is_head = evict_ins_valid_q && (!evict_found || evict_ahead || evict_head_released);
  assign evict_is_tail = evict_ins_valid_q && (!evict_found || (evict_behind && evict_head_tail));

  // ------------------------------------------------------------------
  // Allocation insert stage
  // ------------------------------------------------------------------

  entry_idx_t alloc_ins_entry;
  entry_vec_t alloc_tail_vec;
  entry_idx_t alloc_tail;
  logic alloc_found;
  logic alloc_tail_released;
  logic alloc_same_evict;
  logic alloc_behind_evict;
  entry_idx_t alloc_waits_on;
  logic alloc_waiting;

  assign alloc_ins_entry = trk_entry(alloc_ins_trk_q);
  assign alloc_tail_vec = alloc_ins_valid_q ? alloc_ins_match_q & valid_q & tail_q : '0;
  assign alloc_tail = onehot_index(alloc_tail_vec);
  assign alloc_found = |alloc_tail_vec;
  assign alloc_tail_released = |(alloc_tail_vec & release_vec);

  // An eviction compared in the same cycle as this allocation is inserted
  // first. Link behind it when it has just become the tail of the line.
  assign alloc_same_evict = evict_ins_valid_q && alloc_ins_match_q[evict_ins_entry];
  assign alloc_behind_evict = alloc_same_evict && evict_is_tail;
  assign alloc_waits_on = alloc_behind_evict ? evict_ins_entry : alloc_tail;

  // A predecessor released in this cycle leaves the new tracker at the head
  // with no wake owed.
  assign alloc_waiting = alloc_ins_valid_q && (alloc_behind_evict || (alloc_found && !alloc_tail_released));

  // ------------------------------------------------------------------
  // Wake and re-report bookkeeping
  // ------------------------------------------------------------------

  logic [NumTrk-1:0] wake_pending_q;
  logic [NumTrk-1:0] wake_pending_d;
  logic [NumTrk-1:0] wake_set;
  logic [NumTrk-1:0] wake_kill;
  logic [NumEvict-1:0] evict_wake_pending_q;
  logic [NumEvict-1:0] evict_wake_pending_d;
  logic [NumEvict-1:0] evict_wake_set;
  logic [NumTrk-1:0] rereport_pending_q;
  logic [NumTrk-1:0] rereport_pending_d;
  logic [NumTrk-1:0] rereport_set;

  // ------------------------------------------------------------------
  // Successors of released entries
  // ------------------------------------------------------------------

  // An eviction placed behind a released head in the same cycle takes the
  // head instead, and the old successor stays waiting on it.
  entry_vec_t woken;

  always_comb begin
    for (int s = 0; s < NumEntries; s++) begin
      woken[s] = evict_released && waits_on_q[s] == release_evict_entry;
      for (int r = 0; r < NumRelease; r++) begin
        if (trk_released[r] && waits_on_q[s] == release_trk_entry[r]) woken[s] = 1'b1;
      end
      woken[s] = woken[s] && waiting_q[s] && !(evict_behind && waits_on_q[s] == evict_head);
    end
  end

  // ------------------------------------------------------------------
  // Next state
  // ------------------------------------------------------------------

  always_comb begin
    waits_on_d = waits_on_q;
    rereport_set = '0;

    // drop the queued wake of a released tracker
    wake_kill = release_vec[NumTrk-1:0];

    // free released entries
    valid_d   = valid_q & ~release_vec;
    waiting_d = waiting_q & ~release_vec;
    tail_d    = tail_q & ~release_vec;
    looked_d  = looked_q & ~release_vec[NumTrk-1:0];
    chained_d = chained_q & ~release_vec[NumTrk-1:0];

    // hand each released line to its successor
    waiting_d = waiting_d & ~woken;
    wake_set = woken[NumTrk-1:0];
    evict_wake_set = woken[NumEntries-1:NumTrk];

    // insert an eviction entry
    if (evict_ins_valid_q) begin
      valid_d[evict_ins_entry]   = 1'b1;
      waiting_d[evict_ins_entry] = !evict_is_head;
      tail_d[evict_ins_entry]    = evict_is_tail;
      waits_on_d[evict_ins_entry]    = evict_head;
      if (evict_is_head) evict_wake_set[evict_ins_idx_q] = 1'b1;

      // behind a looked-up head: take over its successor
      if (evict_behind) begin
        if (evict_head_tail) tail_d = tail_d & ~evict_head_vec;
        for (int s = 0; s < NumEntries; s++) begin
          if (waiting_q[s] && waits_on_q[s] == evict_head) waits_on_d[s] = evict_ins_entry;
        end
      end

      // Ahead of a head that has not looked up: that tracker waits again
      // and is told so. A wake still queued for it is dropped, because the
      // eviction entry now owes it.
      if (evict_ahead) begin
        waiting_d = waiting_d | evict_head_vec;
        for (int t = 0; t < NumTrk; t++) begin
          if (evict_head_vec[t]) waits_on_d[t] = evict_ins_entry;
        end
        chained_d = chained_d | evict_head_vec[NumTrk-1:0];
        rereport_set = evict_head_vec[NumTrk-1:0];
        wake_kill = wake_kill | evict_head_vec[NumTrk-1:0];
      end
    end

    // link a new tracker behind the tail of its line
    if (alloc_ins_valid_q) begin
      waiting_d[alloc_ins_entry] = alloc_waiting;
      waits_on_d[alloc_ins_entry] = alloc_waits_on;
      chained_d[alloc_ins_trk_q] = alloc_waiting;
      tail_d = tail_d & ~(alloc_behind_evict ? pending_evict : alloc_tail_vec);
    end

    // claim an entry for a new tracker
    if (alloc_ok) begin
      valid_d[alloc_entry]   = 1'b1;
      waiting_d[alloc_entry] = 1'b0;
      tail_d[alloc_entry]    = 1'b1;
      looked_d[alloc_i.trk]  = 1'b0;
      chained_d[alloc_i.trk] = 1'b0;
    end

    // mark lookups acted on
    if (lookup_valid_i) looked_d[lookup_trk_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      waiting_q <= '0;
      tail_q    <= '0;
      waits_on_q    <= '0;
      looked_q  <= '0;
      chained_q <= '0;
    end else begin
      valid_q   <= valid_d;
      waiting_q <= waiting_d;
      tail_q    <= tail_d;
      waits_on_q    <= waits_on_d;
      looked_q  <= looked_d;
      chained_q <= chained_d;
    end
  end

  assign hz_chained_o = chained_q;
  assign hz_waiting_o = waiting_q[NumTrk-1:0];

  // ------------------------------------------------------------------
  // Result port
  // ------------------------------------------------------------------

  // An allocation result is due two cycles after allocation. A tracker
  // displaced from the head by an eviction is re-reported on a port of its
  // own, so that allocations in every cycle never hold it back, and
  // displacements that meet a re-report still queued share it.
  logic result_valid_q;
  trk_t result_trk_q;
  logic result_chained_q;
  logic rereport_fire;
  trk_t rereport_pick;
  trk_t rereport_last_q;
  logic rereport_valid_q;

  assign rereport_pick = pick_trk(rereport_pending_q, rereport_last_q);
  assign rereport_fire = |rereport_pending_q;

  always_comb begin
    rereport_pending_d = rereport_pending_q | rereport_set;
    if (rereport_fire) rereport_pending_d[rereport_pick] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q     <= 1'b0;
      result_trk_q       <= '0;
      result_chained_q   <= 1'b0;
      rereport_pending_q <= '0;
      rereport_last_q    <= '0;
      rereport_valid_q   <= 1'b0;
    end else begin
      result_valid_q     <= alloc_ins_valid_q;
      result_trk_q       <= alloc_ins_trk_q;
      result_chained_q   <= alloc_waiting;
      rereport_pending_q <= rereport_pending_d;
      rereport_valid_q   <= rereport_fire;
      if (rereport_fire) rereport_last_q <= rereport_pick;
    end
  end

  assign hz_res_valid_o      = result_valid_q;
  assign hz_res_trk_o        = result_trk_q;
  assign hz_res_chained_o    = result_chained_q;
  assign hz_rereport_valid_o = rereport_valid_q;
  assign hz_rereport_trk_o   = rereport_last_q;

  // ------------------------------------------------------------------
  // Wake ports
  // ------------------------------------------------------------------

  // Hold a wake back while the same tracker still has a re-report queued,
  // so the tracker table never sees them reversed.
  logic [NumTrk-1:0] wake_candidates;
  trk_t wake_pick;
  logic wake_fire;
  trk_t wake_last_q;
  logic wake_valid_q;
  evict_t evict_wake_pick;
  logic evict_wake_fire;
  logic evict_wake_valid_q;
  evict_t evict_wake_idx_q;

  assign wake_candidates = wake_pending_q & ~rereport_pending_q;
  assign wake_pick = pick_trk(wake_candidates, wake_last_q);
  assign wake_fire = |wake_candidates && !wake_kill[wake_pick];

  always_comb begin
    wake_pending_d = (wake_pending_q | wake_set) & ~wake_kill;
    if (wake_fire) wake_pending_d[wake_pick] = 1'b0;
  end

  assign evict_wake_pick = pick_evict(evict_wake_pending_q);
  assign evict_wake_fire = |evict_wake_pending_q;

  always_comb begin
    evict_wake_pending_d = evict_wake_pending_q | evict_wake_set;
    if (evict_wake_fire) evict_wake_pending_d[evict_wake_pick] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_pending_q       <= '0;
      wake_last_q          <= '0;
      wake_valid_q         <= 1'b0;
      evict_wake_pending_q <= '0;
      evict_wake_valid_q   <= 1'b0;
      evict_wake_idx_q     <= '0;
    end else begin
      wake_pending_q       <= wake_pending_d;
      wake_valid_q         <= wake_fire;
      evict_wake_pending_q <= evict_wake_pending_d;
      evict_wake_valid_q   <= evict_wake_fire;
      evict_wake_idx_q     <= evict_wake_pick;
      if (wake_fire) wake_last_q <= wake_pick;
    end
  end

  assign wake_valid_o       = wake_valid_q;
  assign wake_trk_o         = wake_last_q;
  assign evict_wake_valid_o = evict_wake_valid_q;
  assign evict_wake_idx_o   = evict_wake_idx_q;

  // ------------------------------------------------------------------
  // I/O write streams
  // ------------------------------------------------------------------

  // I/O writes owe no CompAck, so their releases always come from the
  // release arbiter, which takes the first slot of the register.
  shn_hazard_stream u_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_i        (alloc_i),
      .post_valid_i   (post_valid_i),
      .post_trk_i     (post_trk_i),
      .comp_valid_i   (comp_valid_i),
      .comp_trk_i     (comp_trk_i),
      .release_valid_i(release_valid_i[0]),
      .release_trk_i  (release_trk_i[0]),
      .post_hold_o    (post_hold_o),
      .comp_hold_o    (comp_hold_o),
      .release_hold_o (release_hold_o)
  );

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

`ifndef SYNTHESIS
  // Walk every chain from its tail to its head. Each walk must stay on one
  // line, end at a valid head and cover every entry of that line, and the
  // walks together must cover every entry. A second head, a second tail, a
  // cycle or a stray entry on a line breaks one of these. The bound is a
  // variable so that the simulator keeps the walk as a loop.
  int walk_limit;
  initial walk_limit = NumEntries;

  function automatic logic chains_ok();
    entry_vec_t settled;
    int covered;
    int on_line;
    int steps;
    int cur;
    logic done;
    logic ok;
    settled = valid_q;
    if (alloc_ins_valid_q) settled[alloc_ins_entry] = 1'b0;
    ok = 1'b1;
    covered = 0;
    for (int i = 0; i < walk_limit; i++) begin
      if (settled[i] && tail_q[i]) begin
        on_line = 0;
        for (int j = 0; j < walk_limit; j++) begin
          if (settled[j] && addr[j] == addr[i]) on_line++;
        end
        steps = 0;
        cur   = i;
        done  = 1'b0;
        while (!done && steps < walk_limit) begin
          steps++;
          if (!settled[cur] || addr[cur] != addr[i]) begin
            ok   = 1'b0;
            done = 1'b1;
          end else if (!waiting_q[cur]) begin
            done = 1'b1;
          end else begin
            cur = int'(waits_on_q[cur]);
          end
        end
        if (!done || steps != on_line) ok = 1'b0;
        covered += steps;
      end
    end
    if (covered != $countones(settled)) ok = 1'b0;
    return ok;
  endfunction

  `SHN_ASSERT(chains_acyclic_a, chains_ok())
  `SHN_ASSERT(waiting_owes_wake_a, (wake_pending_q & waiting_q[NumTrk-1:0]) == '0)
  `SHN_ASSERT(waiting_tracker_chained_a, (waiting_q[NumTrk-1:0] & ~chained_q) == '0)
`endif

  `SHN_ASSERT_ONEHOT0(one_tail_a, alloc_tail_vec)
  `SHN_ASSERT_ONEHOT0(one_head_a, evict_head_vec)
  `SHN_ASSERT(alloc_free_a, alloc_ok |-> !valid_q[alloc_entry] || release_vec[alloc_entry])
  `SHN_ASSERT(evict_ins_free_a,
              evict_ins_valid_i |-> !valid_q[evict_new_entry] && !pending_evict[evict_new_entry])
  `SHN_ASSERT(evict_ins_line_a,
              evict_ins_valid_i && evict_ins_valid_q |-> evict_ins_addr_i != addr[evict_ins_entry])
  for (genvar r = 0; r < NumRelease; r++) begin : gen_release_check
    `SHN_ASSERT(release_head_a,
                trk_released[r] |-> !waiting_q[release_trk_entry[r]] &&
                    looked_q[release_trk_i[r]] &&
                    !(alloc_ins_valid_q && alloc_ins_trk_q == release_trk_i[r]))
  end

  `SHN_ASSERT(
      evict_release_head_a,
      evict_released |-> valid_q[release_evict_entry] && !waiting_q[release_evict_entry] && !evict_wake_pending_q[evict_release_idx_i])
  `SHN_ASSERT(lookup_head_a, lookup_valid_i |-> valid_q[trk_entry(lookup_trk_i
                             )] && !waiting_q[trk_entry(lookup_trk_i)])
  `SHN_ASSERT(ahead_not_released_a, evict_ahead |-> !evict_head_released)
  `SHN_ASSERT(lookup_apart_from_evict_a, lookup_valid_i |-> !evict_head_vec[trk_entry(lookup_trk_i
                                         )])
  `SHN_ASSERT(wake_live_a, wake_valid_o |-> valid_q[trk_entry(wake_trk_o)])
  `SHN_ASSERT(chained_live_a, (hz_chained_o & ~valid_q[NumTrk-1:0]) == '0)
  `SHN_ASSERT_KNOWN(res_known_a, {hz_res_valid_o, hz_rereport_valid_o, wake_valid_o,
                                  evict_wake_valid_o})
  `SHN_ASSERT(rereport_not_result_a,
              hz_res_valid_o && hz_rereport_valid_o |-> hz_res_trk_o != hz_rereport_trk_o)
  `SHN_ASSERT_KNOWN(res_trk_known_a, hz_res_valid_o ? hz_res_trk_o : '0)

endmodule
