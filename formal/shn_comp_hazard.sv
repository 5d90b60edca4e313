// Hazard unit chain harness
module shn_comp_hazard
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ingress and tracker table choices
    input logic                    alloc_valid_i,
    input alloc_t                  alloc_i,
    input logic   [NumRelease-1:0] release_valid_i,
    input trk_t   [NumRelease-1:0] release_trk_i,

    // filter pipeline choices
    input logic lookup_valid_i,
    input trk_t lookup_trk_i,

    // eviction engine choices
    input logic                  evict_ins_valid_i,
    input evict_t                evict_ins_idx_i,
    input line_t                 evict_ins_addr_i,
    input line_t  [NumEvict-1:0] evict_addr_i,
    input logic                  evict_release_valid_i,
    input evict_t                evict_release_idx_i,

    // stream commit steps, outside the property
    input logic post_valid_i,
    input trk_t post_trk_i,
    input logic comp_valid_i,
    input trk_t comp_trk_i
);

  localparam int NumEntries = NumTrk + NumEvict;

  // ------------------------------------------------------------------
  // Unit under proof
  // ------------------------------------------------------------------

  logic hz_res_valid;
  trk_t hz_res_trk;
  logic hz_res_chained;
  logic hz_rereport_valid;
  trk_t hz_rereport_trk;
  logic [NumTrk-1:0] hz_chained;
  logic [NumTrk-1:0] hz_waiting;
  logic wake_valid;
  trk_t wake_trk;
  logic evict_wake_valid;
  evict_t evict_wake_idx;
  logic [NumTrk-1:0] post_hold;
  logic [NumTrk-1:0] comp_hold;
  logic [NumTrk-1:0] release_hold;

  shn_hazard u_hazard (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alloc_valid_i        (alloc_valid_i),
      .alloc_i              (alloc_i),
      .lookup_valid_i       (lookup_valid_i),
      .lookup_trk_i         (lookup_trk_i),
      .release_valid_i      (release_valid_i),
      .release_trk_i        (release_trk_i),
      .hz_res_valid_o       (hz_res_valid),
      .hz_res_trk_o         (hz_res_trk),
      .hz_res_chained_o     (hz_res_chained),
      .hz_rereport_valid_o  (hz_rereport_valid),
      .hz_rereport_trk_o    (hz_rereport_trk),
      .hz_chained_o         (hz_chained),
      .hz_waiting_o         (hz_waiting),
      .wake_valid_o         (wake_valid),
      .wake_trk_o           (wake_trk),
      .evict_ins_valid_i    (evict_ins_valid_i),
      .evict_ins_idx_i      (evict_ins_idx_i),
      .evict_ins_addr_i     (evict_ins_addr_i),
      .evict_addr_i         (evict_addr_i),
      .evict_release_valid_i(evict_release_valid_i),
      .evict_release_idx_i  (evict_release_idx_i),
      .evict_wake_valid_o   (evict_wake_valid),
      .evict_wake_idx_o     (evict_wake_idx),
      .post_valid_i         (post_valid_i),
      .post_trk_i           (post_trk_i),
      .comp_valid_i         (comp_valid_i),
      .comp_trk_i           (comp_trk_i),
      .post_hold_o          (post_hold),
      .comp_hold_o          (comp_hold),
      .release_hold_o       (release_hold)
  );

  logic unused_outputs;
  assign unused_outputs = ^{hz_chained, post_hold, comp_hold, release_hold};

  // ------------------------------------------------------------------
  // Checks and record
  // ------------------------------------------------------------------

  logic [NumTrk-1:0] live;
  logic [NumTrk-1:0] looked;
  logic [NumTrk-1:0] known;
  logic [NumTrk-1:0] fresh;
  logic [NumEvict-1:0] evict_valid;
  logic [NumEvict-1:0] evict_woken;
  line_t [NumEvict-1:0] evict_line;
  logic evict_last_valid;
  line_t evict_last_line;
  logic again;

  shn_hazard_chain_check u_check (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alloc_valid_i        (alloc_valid_i),
      .alloc_i              (alloc_i),
      .lookup_valid_i       (lookup_valid_i),
      .lookup_trk_i         (lookup_trk_i),
      .release_valid_i      (release_valid_i),
      .release_trk_i        (release_trk_i),
      .hz_res_valid_o       (hz_res_valid),
      .hz_res_trk_o         (hz_res_trk),
      .hz_res_chained_o     (hz_res_chained),
      .hz_rereport_valid_o  (hz_rereport_valid),
      .hz_rereport_trk_o    (hz_rereport_trk),
      .hz_waiting_o         (hz_waiting),
      .wake_valid_o         (wake_valid),
      .wake_trk_o           (wake_trk),
      .evict_ins_valid_i    (evict_ins_valid_i),
      .evict_ins_idx_i      (evict_ins_idx_i),
      .evict_ins_addr_i     (evict_ins_addr_i),
      .evict_release_valid_i(evict_release_valid_i),
      .evict_release_idx_i  (evict_release_idx_i),
      .evict_wake_valid_o   (evict_wake_valid),
      .evict_wake_idx_o     (evict_wake_idx),
      .valid_q              (u_hazard.valid_q),
      .waiting_q            (u_hazard.waiting_q),
      .tail_q               (u_hazard.tail_q),
      .waits_on_q           (u_hazard.waits_on_q),
      .addr                 (u_hazard.addr),
      .looked_q             (u_hazard.looked_q),
      .chained_q            (u_hazard.chained_q),
      .alloc_ins_valid_q    (u_hazard.alloc_ins_valid_q),
      .alloc_ins_trk_q      (u_hazard.alloc_ins_trk_q),
      .alloc_ins_match_q    (u_hazard.alloc_ins_match_q),
      .evict_ins_valid_q    (u_hazard.evict_ins_valid_q),
      .evict_ins_idx_q      (u_hazard.evict_ins_idx_q),
      .evict_ins_match_q    (u_hazard.evict_ins_match_q),
      .wake_pending_q       (u_hazard.wake_pending_q),
      .rereport_pending_q   (u_hazard.rereport_pending_q),
      .evict_wake_pending_q (u_hazard.evict_wake_pending_q),
      .live_o               (live),
      .looked_o             (looked),
      .known_o              (known),
      .fresh_o              (fresh),
      .evict_valid_o        (evict_valid),
      .evict_woken_o        (evict_woken),
      .evict_line_o         (evict_line),
      .evict_last_valid_o   (evict_last_valid),
      .evict_last_line_o    (evict_last_line),
      .again_o              (again)
  );

  // ------------------------------------------------------------------
  // Contracts of the neighbours
  // ------------------------------------------------------------------

  logic [NumTrk-1:0] released;

  always_comb begin
    released = '0;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_valid_i[r]) released[release_trk_i[r]] = 1'b1;
    end
  end

  // ingress allocates a tracker that is not live, or one released now
  logic k_alloc_free;
  assign k_alloc_free = !alloc_valid_i || !live[alloc_i.trk] || released[alloc_i.trk];

  // the tracker table releases a live tracker only after its lookup, and
  // never names one tracker in both slots
  logic k_release_looked;
  always_comb begin
    k_release_looked = 1'b1;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_valid_i[r] && live[release_trk_i[r]] && !looked[release_trk_i[r]]) begin
        k_release_looked = 1'b0;
      end
      for (int q = r + 1; q < NumRelease; q++) begin
        if (release_valid_i[r] && release_valid_i[q] && release_trk_i[r] == release_trk_i[q]) begin
          k_release_looked = 1'b0;
        end
      end
    end
  end

  // The filter pipeline acts on one lookup of a live tracker, after its
  // insert stage and only while the tracker does not wait. It never acts on
  // a line in the insert stage of its eviction, because the victim left the
  // same set at most two cycles before.
  logic k_lookup_head;
  assign k_lookup_head = !lookup_valid_i ||
      (live[lookup_trk_i] && !looked[lookup_trk_i] && !fresh[lookup_trk_i] &&
       !hz_waiting[lookup_trk_i] &&
       !(evict_last_valid && evict_last_line == u_hazard.trk_addr_q[lookup_trk_i]));

  // the eviction engine inserts into a free entry, never on the line it
  // inserted in the cycle before, and releases an entry only after its wake
  logic k_evict_insert;
  logic k_evict_release;
  assign k_evict_insert = !evict_ins_valid_i ||
      (!evict_valid[evict_ins_idx_i] && !(evict_last_valid && evict_last_line == evict_ins_addr_i));
  assign k_evict_release = !evict_release_valid_i ||
      (evict_valid[evict_release_idx_i] && evict_woken[evict_release_idx_i]);

  // the eviction engine shows an entry's line from its insert to its release
  logic k_evict_line;
  always_comb begin
    k_evict_line = 1'b1;
    for (int e = 0; e < NumEvict; e++) begin
      if (evict_valid[e] && evict_addr_i[e] != evict_line[e]) k_evict_line = 1'b0;
      if (evict_ins_valid_i && evict_ins_idx_i == evict_t'(e) &&
          evict_addr_i[e] != evict_ins_addr_i) begin
        k_evict_line = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // Start in reset for one cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      k_alloc_free_c : assume (k_alloc_free);
      k_release_looked_c : assume (k_release_looked);
      k_lookup_head_c : assume (k_lookup_head);
      k_evict_insert_c : assume (k_evict_insert);
      k_evict_release_c : assume (k_evict_release);
      k_evict_line_c : assume (k_evict_line);
    end
  end

  // Cover a displaced head, an eviction behind a looked-up head and two
  // complete transactions on one line
  always_comb begin
    if (!init_q) begin
      c_hazard_displace : cover (hz_rereport_valid);
      c_hazard_behind :
      cover (u_hazard.evict_ins_valid_q && u_hazard.evict_behind &&
                               (u_hazard.waiting_q & ~u_hazard.tail_q) != '0);
      c_hazard_again : cover (again);
    end
  end
`endif

endmodule
