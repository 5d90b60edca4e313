// Hazard unit chain checks
module shn_hazard_chain_check
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    localparam int NumEntries = NumTrk + NumEvict,
    localparam int EntryIdxW  = $clog2(NumEntries)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // ports of the unit
    input  logic                                   alloc_valid_i,
    input  alloc_t                                 alloc_i,
    input  logic                                   lookup_valid_i,
    input  trk_t                                   lookup_trk_i,
    input  logic   [NumRelease-1:0]                release_valid_i,
    input  trk_t   [NumRelease-1:0]                release_trk_i,
    input  logic                                   hz_res_valid_o,
    input  trk_t                                   hz_res_trk_o,
    input  logic                                   hz_res_chained_o,
    input  logic                                   hz_rereport_valid_o,
    input  trk_t                                   hz_rereport_trk_o,
    input  logic   [    NumTrk-1:0]                hz_waiting_o,
    input  logic                                   wake_valid_o,
    input  trk_t                                   wake_trk_o,
    input  logic                                   evict_ins_valid_i,
    input  evict_t                                 evict_ins_idx_i,
    input  line_t                                  evict_ins_addr_i,
    input  logic                                   evict_release_valid_i,
    input  evict_t                                 evict_release_idx_i,
    input  logic                                   evict_wake_valid_o,
    input  evict_t                                 evict_wake_idx_o,
    // entry state of the unit
    input  logic   [NumEntries-1:0]                valid_q,
    input  logic   [NumEntries-1:0]                waiting_q,
    input  logic   [NumEntries-1:0]                tail_q,
    input  logic   [NumEntries-1:0][EntryIdxW-1:0] waits_on_q,
    input  line_t  [NumEntries-1:0]                addr,
    input  logic   [    NumTrk-1:0]                looked_q,
    input  logic   [    NumTrk-1:0]                chained_q,
    input  logic                                   alloc_ins_valid_q,
    input  trk_t                                   alloc_ins_trk_q,
    input  logic   [NumEntries-1:0]                alloc_ins_match_q,
    input  logic                                   evict_ins_valid_q,
    input  evict_t                                 evict_ins_idx_q,
    input  logic   [NumEntries-1:0]                evict_ins_match_q,
    input  logic   [    NumTrk-1:0]                wake_pending_q,
    input  logic   [    NumTrk-1:0]                rereport_pending_q,
    input  logic   [  NumEvict-1:0]                evict_wake_pending_q,
    // record of the ports, for the contracts of a harness
    output logic   [    NumTrk-1:0]                live_o,
    output logic   [    NumTrk-1:0]                looked_o,
    output logic   [    NumTrk-1:0]                known_o,
    output logic   [    NumTrk-1:0]                fresh_o,
    output logic   [  NumEvict-1:0]                evict_valid_o,
    output logic   [  NumEvict-1:0]                evict_woken_o,
    output line_t  [  NumEvict-1:0]                evict_line_o,
    output logic                                   evict_last_valid_o,
    output line_t                                  evict_last_line_o,
    output logic                                   again_o
);

  `include "shn_assert.svh"

  typedef logic [EntryIdxW-1:0] entry_idx_t;

  // ------------------------------------------------------------------
  // Record of trackers and eviction entries
  // ------------------------------------------------------------------

  // A tracker is live from an allocation without an error until its
  // release, looked from the lookup acted on, and known from its chain
  // place result. Fresh marks the cycle after the allocation.
  logic [NumTrk-1:0] live_q;
  logic [NumTrk-1:0] rec_looked_q;
  logic [NumTrk-1:0] known_q;
  line_t [NumTrk-1:0] line_q;
  logic ins1_q;
  trk_t ins1_trk_q;
  logic ins2_q;
  trk_t ins2_trk_q;
  logic [NumEvict-1:0] ev_valid_q;
  logic [NumEvict-1:0] ev_woken_q;
  line_t [NumEvict-1:0] ev_line_q;
  logic ev_last_q;
  line_t ev_last_line_q;
  logic [NumTrk-1:0] released;
  logic alloc_ok;

  assign alloc_ok = alloc_valid_i && alloc_i.err == ReqOk;

  always_comb begin
    released = '0;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_valid_i[r]) released[release_trk_i[r]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= '0;
      rec_looked_q   <= '0;
      known_q        <= '0;
      line_q         <= '0;
      ins1_q         <= 1'b0;
      ins1_trk_q     <= '0;
      ins2_q         <= 1'b0;
      ins2_trk_q     <= '0;
      ev_valid_q     <= '0;
      ev_woken_q     <= '0;
      ev_line_q      <= '0;
      ev_last_q      <= 1'b0;
      ev_last_line_q <= '0;
    end else begin
      live_q       <= live_q & ~released;
      rec_looked_q <= rec_looked_q & ~released;
      known_q      <= known_q & ~released;
      if (lookup_valid_i) rec_looked_q[lookup_trk_i] <= 1'b1;
      if (hz_res_valid_o) known_q[hz_res_trk_o] <= 1'b1;
      if (alloc_valid_i) begin
        live_q[alloc_i.trk]       <= alloc_ok;
        rec_looked_q[alloc_i.trk] <= 1'b0;
        known_q[alloc_i.trk]      <= 1'b0;
        line_q[alloc_i.trk]       <= alloc_i.req.addr;
      end
      ins1_q     <= alloc_ok;
      ins1_trk_q <= alloc_i.trk;
      ins2_q     <= ins1_q;
      ins2_trk_q <= ins1_trk_q;

      if (evict_wake_valid_o) ev_woken_q[evict_wake_idx_o] <= 1'b1;
      if (evict_release_valid_i) begin
        ev_valid_q[evict_release_idx_i] <= 1'b0;
        ev_woken_q[evict_release_idx_i] <= 1'b0;
      end
      if (evict_ins_valid_i) begin
        ev_valid_q[evict_ins_idx_i] <= 1'b1;
        ev_woken_q[evict_ins_idx_i] <= 1'b0;
        ev_line_q[evict_ins_idx_i]  <= evict_ins_addr_i;
      end
      ev_last_q      <= evict_ins_valid_i;
      ev_last_line_q <= evict_ins_addr_i;
    end
  end

  logic [NumTrk-1:0] fresh;

  always_comb begin
    fresh = '0;
    if (ins1_q) fresh[ins1_trk_q] = 1'b1;
  end

  assign live_o             = live_q;
  assign looked_o           = rec_looked_q;
  assign known_o            = known_q;
  assign fresh_o            = fresh;
  assign evict_valid_o      = ev_valid_q;
  assign evict_woken_o      = ev_woken_q;
  assign evict_line_o       = ev_line_q;
  assign evict_last_valid_o = ev_last_q;
  assign evict_last_line_o  = ev_last_line_q;

  // ------------------------------------------------------------------
  // Settled entries
  // ------------------------------------------------------------------

  // An allocation in its insert stage does not wait yet, so it is left out
  // of the chain checks until its place is written.
  logic [NumEntries-1:0] settled;
  logic [NumEntries-1:0] evict_pending;
  entry_idx_t alloc_entry;
  entry_idx_t evict_entry;

  assign alloc_entry = entry_idx_t'(alloc_ins_trk_q);
  assign evict_entry = entry_idx_t'(NumTrk) + entry_idx_t'(evict_ins_idx_q);

  always_comb begin
    settled = valid_q;
    if (alloc_ins_valid_q) settled[alloc_entry] = 1'b0;
    evict_pending = '0;
    if (evict_ins_valid_q) evict_pending[evict_entry] = 1'b1;
  end

  // ------------------------------------------------------------------
  // Links and successors
  // ------------------------------------------------------------------

  // every waiting entry names a settled entry of its own line
  logic link_bad;
  // no two entries wait on the same entry, and a tail has no successor
  logic successor_bad;
  logic [2**EntryIdxW-1:0] has_successor;

  always_comb begin
    link_bad = 1'b0;
    successor_bad = 1'b0;
    has_successor = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (settled[i] && waiting_q[i]) begin
        if (int'(waits_on_q[i]) >= NumEntries || int'(waits_on_q[i]) == i) link_bad = 1'b1;
        else if (!settled[waits_on_q[i]] || addr[waits_on_q[i]] != addr[i]) link_bad = 1'b1;
        if (has_successor[waits_on_q[i]]) successor_bad = 1'b1;
        has_successor[waits_on_q[i]] = 1'b1;
        if (int'(waits_on_q[i]) < NumEntries && tail_q[waits_on_q[i]]) successor_bad = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Lines to check
  // ------------------------------------------------------------------

  logic head_bad;
  logic tail_bad;
  logic walk_bad;

`ifdef FORMAL
  // Check the line of every settled entry, because the induction step
  // takes the asserted conditions of every line as its hypothesis.
  localparam int NumChecks = NumEntries;
  logic  [ NumChecks-1:0] check_pick;
  line_t [NumEntries-1:0] addr_before;

  assign check_pick  = settled;
  assign addr_before = addr;
`else
  // A line whose entries all kept their state since the last cycle gives
  // the same result as then, so only the lines of changed entries are
  // checked. The line an entry left is checked as well, because a line can
  // break by losing an entry. Every line is checked in the first cycle
  // after reset and after any failure, so each result equals that of a
  // check of every line.
  localparam int NumChecks = 2 * NumEntries;
  logic [NumChecks-1:0] check_pick;
  line_t [NumEntries-1:0] addr_before;
  logic [NumEntries-1:0] changed;
  logic [NumEntries-1:0] settled_before_q;
  logic [NumEntries-1:0] waiting_before_q;
  logic [NumEntries-1:0] tail_before_q;
  entry_idx_t [NumEntries-1:0] waits_on_before_q;
  line_t [NumEntries-1:0] addr_before_q;
  logic check_all_q;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      changed[i] = settled[i] != settled_before_q[i] || waiting_q[i] != waiting_before_q[i] ||
          tail_q[i] != tail_before_q[i] || waits_on_q[i] != waits_on_before_q[i] ||
          addr[i] != addr_before_q[i];
    end
  end

  assign addr_before = addr_before_q;

  // Pick current lines first, then the lines entries held a cycle ago
  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      check_pick[i] = settled[i] && (changed[i] || check_all_q);
      check_pick[NumEntries+i] = settled_before_q[i] && changed[i] && !check_all_q &&
          !(settled[i] && addr[i] == addr_before_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_before_q  <= '0;
      waiting_before_q  <= '0;
      tail_before_q     <= '0;
      waits_on_before_q <= '0;
      addr_before_q     <= '0;
      check_all_q       <= 1'b1;
    end else begin
      settled_before_q  <= settled;
      waiting_before_q  <= waiting_q;
      tail_before_q     <= tail_q;
      waits_on_before_q <= waits_on_q;
      addr_before_q     <= addr;
      check_all_q       <= head_bad || tail_bad || walk_bad || link_bad || successor_bad;
    end
  end
`endif

  // ------------------------------------------------------------------
  // Line checks
  // ------------------------------------------------------------------

  // Count the heads and tails of each picked line: at most one settled
  // entry of a line does not wait, and a line with a settled entry has
  // exactly one tail. Its tails are walked below. Each line is read in
  // place rather than gathered into one vector of picked lines, because the
  // simulator builds a vector that wide bit by bit.
  logic [NumEntries-1:0] walk_from;

  always_comb begin
    line_t line;
    int on_line;
    int heads;
    int tails;
    head_bad  = 1'b0;
    tail_bad  = 1'b0;
    walk_from = '0;
    line      = '0;
    on_line   = 0;
    heads     = 0;
    tails     = 0;
    for (int c = 0; c < NumChecks; c++) begin
      if (check_pick[c]) begin
        line = c < NumEntries ? addr[c%NumEntries] : addr_before[c%NumEntries];
        on_line = 0;
        heads = 0;
        tails = 0;
        for (int j = 0; j < NumEntries; j++) begin
          if (settled[j] && addr[j] == line) begin
            on_line++;
            if (!waiting_q[j]) heads++;
            if (tail_q[j]) begin
              tails++;
              walk_from[j] = 1'b1;
            end
          end
        end
        if (heads > 1) head_bad = 1'b1;
        if (on_line > 0 && tails != 1) tail_bad = 1'b1;
      end
    end
  end

  // Walk from each marked tail. The walk must reach a head after exactly as
  // many steps as the line has entries, so a cycle or a second chain on the
  // line is found. The walk is unrolled to the entry count.
  always_comb begin
    int   on_line;
    int   steps;
    int   current;
    logic done;
    walk_bad = 1'b0;
    on_line  = 0;
    steps    = 0;
    current  = 0;
    done     = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      if (walk_from[i]) begin
        on_line = 0;
        for (int j = 0; j < NumEntries; j++) begin
          if (settled[j] && addr[j] == addr[i]) on_line++;
        end
        steps = 0;
        current = i;
        done = 1'b0;
        for (int k = 0; k < NumEntries; k++) begin
          if (!done) begin
            steps++;
            if (!waiting_q[current]) done = 1'b1;
            else if (int'(waits_on_q[current]) < NumEntries) current = int'(waits_on_q[current]);
          end
        end
        if (!done || steps != on_line) walk_bad = 1'b1;
      end
    end
  end

  // Each line's settled entries form one chain
  logic chain_bad;
  assign chain_bad = successor_bad || walk_bad;

  // ------------------------------------------------------------------
  // Entry invariants against the record
  // ------------------------------------------------------------------

  logic [11:0] entry_terms;
  logic entry_bad;

  always_comb begin
    entry_terms = '0;

    // tracker entries, their flags and their lines
    entry_terms[0] = valid_q[NumTrk-1:0] != live_q || looked_q != rec_looked_q ||
        (looked_q & ~live_q) != '0 || (looked_q & waiting_q[NumTrk-1:0]) != '0 ||
        (waiting_q & ~valid_q) != '0 || (tail_q & ~valid_q) != '0 ||
        (waiting_q[NumTrk-1:0] & ~chained_q) != '0 || (known_q & ~live_q) != '0 ||
        (rec_looked_q & ~known_q) != '0;
    for (int t = 0; t < NumTrk; t++) begin
      if (live_q[t] && addr[t] != line_q[t]) entry_terms[1] = 1'b1;
    end

    // queued wakes and re-reports name live trackers in the right state
    entry_terms[2] = (wake_pending_q & ~live_q) != '0 || (rereport_pending_q & ~live_q) != '0 ||
        (rereport_pending_q & rec_looked_q) != '0 ||
        (wake_pending_q & waiting_q[NumTrk-1:0]) != '0 ||
        (wake_pending_q & ~known_q) != '0 || (rereport_pending_q & ~known_q) != '0 ||
        (waiting_q[NumTrk-1:0] & fresh) != '0;

    // insert stages against the record
    entry_terms[3] = alloc_ins_valid_q != ins1_q || (ins1_q && alloc_ins_trk_q != ins1_trk_q) ||
        evict_ins_valid_q != ev_last_q || (ev_last_q && addr[evict_entry] != ev_last_line_q) ||
        (ins1_q && (known_q[ins1_trk_q] || !live_q[ins1_trk_q])) ||
        (ins2_q && (known_q[ins2_trk_q] || !live_q[ins2_trk_q])) ||
        (ins1_q && ins2_q && ins1_trk_q == ins2_trk_q);
    for (int t = 0; t < NumTrk; t++) begin
      if (live_q[t] && !known_q[t] && !fresh[t] && !(ins2_q && ins2_trk_q == trk_t'(t))) begin
        entry_terms[3] = 1'b1;
      end
    end

    // eviction entries and their wakes, each wake sent once
    if (evict_wake_valid_o && evict_wake_pending_q[evict_wake_idx_o]) entry_terms[6] = 1'b1;
    for (int e = 0; e < NumEvict; e++) begin
      if ((valid_q[NumTrk+e] || evict_pending[NumTrk+e]) != ev_valid_q[e] ||
          (valid_q[NumTrk+e] && evict_pending[NumTrk+e]) ||
          (ev_valid_q[e] && addr[NumTrk+e] != ev_line_q[e])) begin
        entry_terms[4] = 1'b1;
      end
      if (ev_woken_q[e] && (!valid_q[NumTrk+e] || waiting_q[NumTrk+e] ||
                            evict_wake_pending_q[e] ||
                            (evict_wake_valid_o && evict_wake_idx_o == evict_t'(e)))) begin
        entry_terms[5] = 1'b1;
      end
      if ((evict_wake_pending_q[e] || (evict_wake_valid_o && evict_wake_idx_o == evict_t'(e))) &&
          (!valid_q[NumTrk+e] || waiting_q[NumTrk+e])) begin
        entry_terms[6] = 1'b1;
      end
    end

    // allocation in its insert stage, with its compare result
    if (alloc_ins_valid_q) begin
      entry_terms[7] = !live_q[alloc_entry] || rec_looked_q[alloc_entry] ||
          waiting_q[alloc_entry] || !tail_q[alloc_entry] || alloc_ins_match_q[alloc_entry];
      for (int i = 0; i < NumEntries; i++) begin
        if (i != int'(alloc_entry) && alloc_ins_match_q[i] !=
            (addr[i] == addr[alloc_entry] && (valid_q[i] || evict_pending[i]))) begin
          entry_terms[8] = 1'b1;
        end
      end
    end

    // eviction in its insert stage, with its compare result
    if (evict_ins_valid_q) begin
      entry_terms[9] = ev_woken_q[evict_ins_idx_q];
      for (int i = 0; i < NumEntries; i++) begin
        if (evict_ins_match_q[i] != (valid_q[i] && settled[i] && addr[i] == addr[evict_entry]))
        begin
          entry_terms[10] = 1'b1;
        end
      end
    end

    // At most one re-report is queued or on the port, for a tracker that
    // waits on an eviction entry whose wake has not yet reached the engine
    if ((rereport_pending_q & (rereport_pending_q - 1'b1)) != '0) entry_terms[11] = 1'b1;
    for (int t = 0; t < NumTrk; t++) begin
      if (rereport_pending_q[t] || (hz_rereport_valid_o && hz_rereport_trk_o == trk_t'(t))) begin
        if (!waiting_q[t] || int'(waits_on_q[t]) < NumTrk || int'(waits_on_q[t]) >= NumEntries)
        begin
          entry_terms[11] = 1'b1;
        end else if (ev_woken_q[int'(waits_on_q[t])-NumTrk]) begin
          entry_terms[11] = 1'b1;
        end
        if (rereport_pending_q[t] && evict_wake_valid_o &&
            int'(evict_wake_idx_o) + NumTrk == int'(waits_on_q[t])) begin
          entry_terms[11] = 1'b1;
        end
      end
    end
  end

  assign entry_bad = entry_terms != '0;

  // ------------------------------------------------------------------
  // Port guarantees to the tracker table
  // ------------------------------------------------------------------

  // The tracker table harness assumes exactly these five rules.
  logic result_bad;
  logic result_chained_bad;
  logic waiting_bad;
  logic rereport_bad;
  logic wake_bad;

  always_comb begin
    // a result exactly two cycles after each allocation without an error
    result_bad = hz_res_valid_o != ins2_q || (ins2_q && hz_res_trk_o != ins2_trk_q);

    // a chained result comes with the wait
    result_chained_bad = hz_res_valid_o && hz_res_chained_o != hz_waiting_o[hz_res_trk_o];

    // only a live tracker past its insert stage that has not looked up waits
    waiting_bad = (hz_waiting_o & ~(live_q & ~rec_looked_q & ~fresh)) != '0;

    // a re-report for a known tracker that waits, never beside its result
    rereport_bad = hz_rereport_valid_o && (!known_q[hz_rereport_trk_o] ||
                                           !hz_waiting_o[hz_rereport_trk_o] ||
                                           (hz_res_valid_o && hz_res_trk_o == hz_rereport_trk_o));

    // a wake for a known tracker that no longer waits
    wake_bad = wake_valid_o && (!known_q[wake_trk_o] || hz_waiting_o[wake_trk_o]);
  end

  logic guarantee_bad;
  assign guarantee_bad = result_bad || result_chained_bad || waiting_bad || rereport_bad || wake_bad;

  // ------------------------------------------------------------------
  // Two transactions on one line
  // ------------------------------------------------------------------

  // Record the line of the first tracker released after its lookup, and see
  // a later release after a lookup on the same line
  logic  first_done_q;
  line_t first_line_q;

  always_comb begin
    again_o = 1'b0;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_valid_i[r] && live_q[release_trk_i[r]] && rec_looked_q[release_trk_i[r]] &&
          first_done_q && line_q[release_trk_i[r]] == first_line_q) begin
        again_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_done_q <= 1'b0;
      first_line_q <= '0;
    end else if (!first_done_q) begin
      for (int r = 0; r < NumRelease; r++) begin
        if (release_valid_i[r] && live_q[release_trk_i[r]] && rec_looked_q[release_trk_i[r]]) begin
          first_done_q <= 1'b1;
          first_line_q <= line_q[release_trk_i[r]];
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      p_hazard_head : assert (!head_bad);
      p_hazard_link : assert (!link_bad);
      p_hazard_tail : assert (!tail_bad);
      p_hazard_chain : assert (!chain_bad);
      p_hazard_entry : assert (!entry_bad);
      p_hazard_ports : assert (!guarantee_bad);
    end
  end
`endif

  `SHN_ASSERT(hazard_one_head_a, !head_bad)
  `SHN_ASSERT(hazard_link_a, !link_bad)
  `SHN_ASSERT(hazard_one_tail_a, !tail_bad)
  `SHN_ASSERT(hazard_chain_a, !chain_bad)
  `SHN_ASSERT(hazard_entry_a, !entry_bad)
  `SHN_ASSERT(hazard_result_a, !result_bad)
  `SHN_ASSERT(hazard_result_chained_a, !result_chained_bad)
  `SHN_ASSERT(hazard_waiting_a, !waiting_bad)
  `SHN_ASSERT(hazard_rereport_a, !rereport_bad)
  `SHN_ASSERT(hazard_wake_a, !wake_bad)

endmodule

`ifndef FORMAL
bind shn_hazard shn_hazard_chain_check u_chain_check (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .alloc_valid_i        (alloc_valid_i),
    .alloc_i              (alloc_i),
    .lookup_valid_i       (lookup_valid_i),
    .lookup_trk_i         (lookup_trk_i),
    .release_valid_i      (release_valid_i),
    .release_trk_i        (release_trk_i),
    .hz_res_valid_o       (hz_res_valid_o),
    .hz_res_trk_o         (hz_res_trk_o),
    .hz_res_chained_o     (hz_res_chained_o),
    .hz_rereport_valid_o  (hz_rereport_valid_o),
    .hz_rereport_trk_o    (hz_rereport_trk_o),
    .hz_waiting_o         (hz_waiting_o),
    .wake_valid_o         (wake_valid_o),
    .wake_trk_o           (wake_trk_o),
    .evict_ins_valid_i    (evict_ins_valid_i),
    .evict_ins_idx_i      (evict_ins_idx_i),
    .evict_ins_addr_i     (evict_ins_addr_i),
    .evict_release_valid_i(evict_release_valid_i),
    .evict_release_idx_i  (evict_release_idx_i),
    .evict_wake_valid_o   (evict_wake_valid_o),
    .evict_wake_idx_o     (evict_wake_idx_o),
    .valid_q              (valid_q),
    .waiting_q            (waiting_q),
    .tail_q               (tail_q),
    .waits_on_q           (waits_on_q),
    .addr                 (addr),
    .looked_q             (looked_q),
    .chained_q            (chained_q),
    .alloc_ins_valid_q    (alloc_ins_valid_q),
    .alloc_ins_trk_q      (alloc_ins_trk_q),
    .alloc_ins_match_q    (alloc_ins_match_q),
    .evict_ins_valid_q    (evict_ins_valid_q),
    .evict_ins_idx_q      (evict_ins_idx_q),
    .evict_ins_match_q    (evict_ins_match_q),
    .wake_pending_q       (wake_pending_q),
    .rereport_pending_q   (rereport_pending_q),
    .evict_wake_pending_q (evict_wake_pending_q),
    .live_o               (),
    .looked_o             (),
    .known_o              (),
    .fresh_o              (),
    .evict_valid_o        (),
    .evict_woken_o        (),
    .evict_line_o         (),
    .evict_last_valid_o   (),
    .evict_last_line_o    (),
    .again_o              ()
);
`endif
