// Tracker table chain head harness
module shn_comp_head
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ingress choices
    input logic   alloc_valid_i,
    input alloc_t alloc_i,

    // hazard unit choices
    input logic              hz_res_valid_i,
    input trk_t              hz_res_trk_i,
    input logic              hz_res_chained_i,
    input logic              hz_rereport_valid_i,
    input trk_t              hz_rereport_trk_i,
    input logic              wake_valid_i,
    input trk_t              wake_trk_i,
    input logic [NumTrk-1:0] hz_waiting_i,
    input logic [NumTrk-1:0] post_hold_i,
    input logic [NumTrk-1:0] comp_hold_i,
    input logic [NumTrk-1:0] release_hold_i,

    // filter pipeline choices
    input logic    spec_taken_i,
    input trk_t    spec_trk_i,
    input logic    replay_ready_i,
    input logic    dec_valid_i,
    input sf_dec_t dec_i,
    input logic    evict_free_i,

    // snoop unit choices
    input logic      job_ready_i,
    input logic      snp_done_valid_i,
    input snp_done_t snp_done_i,

    // AXI master choices
    input logic     rd_req_ready_i,
    input logic     wr_req_ready_i,
    input logic     rd_done_valid_i,
    input rd_done_t rd_done_i,
    input logic     wr_posted_valid_i,
    input slot_t    wr_posted_i,
    input logic     rd_take_valid_i,
    input trk_t     rd_take_trk_i,
    input logic     hdr_req_valid_i,
    input trk_t     hdr_req_trk_i,

    // agent, atomic unit and egress choices
    input logic [RspInLanes-1:0] compack_valid_i,
    input trk_t [RspInLanes-1:0] compack_trk_i,
    input logic                  wdata_valid_i,
    input trk_t                  wdata_trk_i,
    input logic                  opnd_req_ready_i,
    input logic                  exec_ready_i,
    input logic                  alu_done_valid_i,
    input trk_t                  alu_done_trk_i,
    input logic                  rsp_ready_i,
    input logic                  dat_ready_i
);

  // ------------------------------------------------------------------
  // Unit under proof
  // ------------------------------------------------------------------

  logic [NumRelease-1:0] release_valid;
  trk_t [NumRelease-1:0] release_trk;
  logic rd_arrive_valid_q;
  trk_t rd_arrive_trk_q;
  logic post_valid;
  trk_t post_trk;
  logic comp_valid;
  trk_t comp_trk;
  logic trk_grantable_valid;
  trk_t trk_grantable;
  logic replay_valid;
  alloc_t replay;
  logic replay_repair;
  logic job_valid;
  snp_job_t job;
  logic rd_req_valid;
  rd_req_t rd_req;
  logic wr_req_valid;
  wr_req_t wr_req;
  r_hdr_t hdr;
  logic [NumTrk-1:0] ack_exp;
  logic [NumTrk-1:0] wdata_exp;
  logic [NumTrk-1:0] opnd_exp;
  logic opnd_req_valid;
  trk_t opnd_req_trk;
  logic exec_valid;
  trk_t exec_trk;
  logic exec_discard;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic dat_valid;
  dat_slot_req_t dat;
  logic buf_clr_valid;
  slot_t buf_clr_slot;
  logic err_valid;
  err_evt_t err;

  shn_tracker_table u_tracker_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alloc_valid_i        (alloc_valid_i),
      .alloc_i              (alloc_i),
      .alloc_spec_taken_i   (spec_taken_i),
      .alloc_spec_trk_i     (spec_trk_i),
      .hz_res_valid_i       (hz_res_valid_i),
      .hz_res_trk_i         (hz_res_trk_i),
      .hz_res_chained_i     (hz_res_chained_i),
      .hz_rereport_valid_i  (hz_rereport_valid_i),
      .hz_rereport_trk_i    (hz_rereport_trk_i),
      .wake_valid_i         (wake_valid_i),
      .wake_trk_i           (wake_trk_i),
      .hz_waiting_i         (hz_waiting_i),
      .release_valid_o      (release_valid),
      .release_trk_o        (release_trk),
      .post_valid_o         (post_valid),
      .post_trk_o           (post_trk),
      .comp_valid_o         (comp_valid),
      .comp_trk_o           (comp_trk),
      .post_hold_i          (post_hold_i),
      .comp_hold_i          (comp_hold_i),
      .release_hold_i       (release_hold_i),
      .trk_grantable_valid_o(trk_grantable_valid),
      .trk_grantable_o      (trk_grantable),
      .replay_valid_o       (replay_valid),
      .replay_o             (replay),
      .replay_repair_o      (replay_repair),
      .replay_ready_i       (replay_ready_i),
      .dec_valid_i          (dec_valid_i),
      .dec_i                (dec_i),
      .evict_free_i         (evict_free_i),
      .job_valid_o          (job_valid),
      .job_o                (job),
      .job_ready_i          (job_ready_i),
      .snp_done_valid_i     (snp_done_valid_i),
      .snp_done_i           (snp_done_i),
      .rd_req_valid_o       (rd_req_valid),
      .rd_req_o             (rd_req),
      .rd_req_ready_i       (rd_req_ready_i),
      .wr_req_valid_o       (wr_req_valid),
      .wr_req_o             (wr_req),
      .wr_req_ready_i       (wr_req_ready_i),
      .rd_done_valid_i      (rd_done_valid_i),
      .rd_done_i            (rd_done_i),
      .wr_posted_valid_i    (wr_posted_valid_i),
      .wr_posted_i          (wr_posted_i),
      .rd_take_valid_i      (rd_take_valid_i),
      .rd_take_trk_i        (rd_take_trk_i),
      .hdr_req_valid_i      (hdr_req_valid_i),
      .hdr_req_trk_i        (hdr_req_trk_i),
      .hdr_o                (hdr),
      .compack_valid_i      (compack_valid_i),
      .compack_trk_i        (compack_trk_i),
      .wdata_valid_i        (wdata_valid_i),
      .wdata_trk_i          (wdata_trk_i),
      .ack_exp_o            (ack_exp),
      .wdata_exp_o          (wdata_exp),
      .opnd_exp_o           (opnd_exp),
      .opnd_req_valid_o     (opnd_req_valid),
      .opnd_req_trk_o       (opnd_req_trk),
      .opnd_req_ready_i     (opnd_req_ready_i),
      .exec_valid_o         (exec_valid),
      .exec_trk_o           (exec_trk),
      .exec_discard_o       (exec_discard),
      .exec_ready_i         (exec_ready_i),
      .alu_done_valid_i     (alu_done_valid_i),
      .alu_done_trk_i       (alu_done_trk_i),
      .rsp_valid_o          (rsp_valid),
      .rsp_o                (rsp),
      .rsp_ready_i          (rsp_ready_i),
      .dat_valid_o          (dat_valid),
      .dat_o                (dat),
      .dat_ready_i          (dat_ready_i),
      .buf_clr_valid_o      (buf_clr_valid),
      .buf_clr_slot_o       (buf_clr_slot),
      .err_valid_o          (err_valid),
      .err_o                (err)
  );

  logic unused_outputs;
  assign unused_outputs = ^{post_valid, post_trk, comp_valid, comp_trk, trk_grantable_valid,
                            trk_grantable, hdr, ack_exp, opnd_exp, opnd_req_valid, opnd_req_trk,
                            exec_valid, exec_trk, exec_discard, rsp_valid, rsp, dat_valid, dat,
                            buf_clr_valid, buf_clr_slot, err_valid, err};

  // ------------------------------------------------------------------
  // Checks and record
  // ------------------------------------------------------------------

  logic [NumTrk-1:0] busy;
  logic [NumTrk-1:0] live;
  logic [NumTrk-1:0] looked;
  logic [NumTrk-1:0] known;
  logic [NumTrk-1:0] fresh;
  logic result_due;
  trk_t result_trk;
  logic [NumTrk-1:0] released;

  shn_tracker_table_head_check u_check (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_i            (alloc_i),
      .hz_res_valid_i     (hz_res_valid_i),
      .hz_res_trk_i       (hz_res_trk_i),
      .hz_res_chained_i   (hz_res_chained_i),
      .hz_rereport_valid_i(hz_rereport_valid_i),
      .hz_rereport_trk_i  (hz_rereport_trk_i),
      .wake_valid_i       (wake_valid_i),
      .wake_trk_i         (wake_trk_i),
      .hz_waiting_i       (hz_waiting_i),
      .release_valid_o    (release_valid),
      .release_trk_o      (release_trk),
      .replay_valid_o     (replay_valid),
      .replay_o           (replay),
      .replay_repair_o    (replay_repair),
      .dec_valid_i        (dec_valid_i),
      .dec_i              (dec_i),
      .job_valid_o        (job_valid),
      .job_o              (job),
      .rd_req_valid_o     (rd_req_valid),
      .rd_req_o           (rd_req),
      .wr_req_valid_o     (wr_req_valid),
      .wr_req_o           (wr_req),
      .busy_o             (busy),
      .live_o             (live),
      .looked_o           (looked),
      .known_o            (known),
      .fresh_o            (fresh),
      .result_due_o       (result_due),
      .result_trk_o       (result_trk),
      .released_o         (released)
  );

  // Lookups in flight and open jobs, reads and writes of each tracker
  logic [NumTrk-1:0] pending_q;
  logic [NumTrk-1:0] job_open_q;
  logic [NumTrk-1:0] rd_open_q;
  logic [NumTrk-1:0] rd_arrived_q;
  logic [NumTrk-1:0] wr_open_q;
  logic [NumTrk-1:0] exec_open_q;
  trk_t done_trk;
  trk_t posted_trk;

  assign done_trk   = trk_t'(snp_done_i.htxn);
  assign posted_trk = trk_t'(wr_posted_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      job_open_q   <= '0;
      rd_open_q    <= '0;
      rd_arrived_q <= '0;
      wr_open_q    <= '0;
      exec_open_q  <= '0;
    end else begin
      if (spec_taken_i) pending_q[spec_trk_i] <= 1'b1;
      if (replay_valid && replay_ready_i) pending_q[replay.trk] <= 1'b1;
      if (job_valid && job_ready_i) job_open_q[trk_t'(job.htxn)] <= 1'b1;
      if (rd_req_valid && rd_req_ready_i) rd_open_q[rd_req.trk] <= 1'b1;
      if (wr_req_valid && wr_req_ready_i) wr_open_q[trk_t'(wr_req.slot)] <= 1'b1;
      if (dec_valid_i) begin
        pending_q[dec_i.trk] <= 1'b0;
        if (!dec_i.retry && live[dec_i.trk] && !looked[dec_i.trk]) begin
          if (dec_i.mem_read && dec_i.ar_pushed) rd_open_q[dec_i.trk] <= 1'b1;
          if (dec_i.snp_wait && dec_i.snp_pushed) job_open_q[dec_i.trk] <= 1'b1;
        end
      end
      if (snp_done_valid_i && !snp_done_i.htxn[HtxnW-1]) job_open_q[done_trk] <= 1'b0;
      if (rd_done_valid_i) rd_open_q[rd_done_i.trk] <= 1'b0;
      if (rd_take_valid_i) rd_arrived_q[rd_take_trk_i] <= 1'b1;
      if (wr_posted_valid_i) wr_open_q[posted_trk] <= 1'b0;
      if (exec_valid && exec_ready_i) exec_open_q[exec_trk] <= 1'b1;
      if (alu_done_valid_i) exec_open_q[alu_done_trk_i] <= 1'b0;
      if (alloc_valid_i) begin
        pending_q[alloc_i.trk]    <= 1'b0;
        job_open_q[alloc_i.trk]   <= 1'b0;
        rd_open_q[alloc_i.trk]    <= 1'b0;
        rd_arrived_q[alloc_i.trk] <= 1'b0;
        wr_open_q[alloc_i.trk]    <= 1'b0;
        exec_open_q[alloc_i.trk]  <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Contracts of the neighbours
  // ------------------------------------------------------------------

  // ingress allocates an idle tracker, or one released now
  logic k_alloc_free;
  assign k_alloc_free = !alloc_valid_i || !busy[alloc_i.trk] || released[alloc_i.trk];

  // the hazard unit reports the place of every allocation without an error
  // exactly two cycles later, with a chained result beside the wait
  logic k_result;
  assign k_result = hz_res_valid_i == result_due && (!result_due || hz_res_trk_i == result_trk) &&
      (!hz_res_valid_i || hz_res_chained_i == hz_waiting_i[hz_res_trk_i]);

  // only a live tracker past its insert stage that has not looked up waits
  logic k_waiting;
  assign k_waiting = (hz_waiting_i & ~(live & ~looked & ~fresh)) == '0;

  // a re-report names a known tracker that waits, never beside its result,
  // and a wake names a known tracker that does not wait
  logic k_rereport;
  logic k_wake;
  assign k_rereport = !hz_rereport_valid_i ||
      (known[hz_rereport_trk_i] && hz_waiting_i[hz_rereport_trk_i] &&
       !(hz_res_valid_i && hz_res_trk_i == hz_rereport_trk_i));
  assign k_wake = !wake_valid_i || (known[wake_trk_i] && !hz_waiting_i[wake_trk_i]);

  // The filter pipeline takes the speculative lookup of an allocation only
  // in the next cycle, decides only a lookup in flight and acts on a first
  // lookup only while the tracker does not wait.
  logic k_spec;
  logic k_decision;
  assign k_spec = !spec_taken_i || fresh[spec_trk_i];
  assign k_decision = !dec_valid_i || (pending_q[dec_i.trk] &&
      (dec_i.retry || !live[dec_i.trk] || looked[dec_i.trk] || !hz_waiting_i[dec_i.trk]));

  // the snoop unit ends only an open job of a tracker
  logic k_snoop_done;
  assign k_snoop_done = !snp_done_valid_i || snp_done_i.htxn[HtxnW-1] || job_open_q[done_trk];

  // Announce each R beat in the cycle after the AXI master takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_arrive_valid_q <= 1'b0;
      rd_arrive_trk_q   <= '0;
    end else begin
      rd_arrive_valid_q <= rd_take_valid_i;
      rd_arrive_trk_q   <= rd_take_trk_i;
    end
  end

  // The AXI master completes only a read that is open and posts only a write
  // that it has taken. It takes the R beat of an open read once, and the
  // read ends neither in that cycle nor in the next, when the beat is
  // announced.
  logic k_read_done;
  logic k_read_take;
  logic k_write_posted;
  assign k_read_done = !rd_done_valid_i || (rd_open_q[rd_done_i.trk] &&
      !(rd_arrive_valid_q && rd_arrive_trk_q == rd_done_i.trk));
  assign k_read_take = !rd_take_valid_i ||
      (rd_open_q[rd_take_trk_i] && !rd_arrived_q[rd_take_trk_i] &&
       !(rd_done_valid_i && rd_done_i.trk == rd_take_trk_i));
  assign k_write_posted = !wr_posted_valid_i ||
      (int'(wr_posted_i) < NumTrk && wr_open_q[posted_trk]);

  // the response receiver hands on WriteData only to a tracker that expects it
  logic k_write_data;
  assign k_write_data = !wdata_valid_i || wdata_exp[wdata_trk_i];

  // the atomic unit ends only an execution that it has taken
  logic k_alu_done;
  assign k_alu_done = !alu_done_valid_i || exec_open_q[alu_done_trk_i];

  // ------------------------------------------------------------------
  // Strengthening invariants
  // ------------------------------------------------------------------

  `include "shn_comp_table.svh"

  // Writes of each tracker
  logic [NumTrk-1:0] state_posted;

  for (genvar t = 0; t < NumTrk; t++) begin : g_write
    assign state_posted[t] = u_tracker_table.gen_trk[t].u_trk.state_q.posted;
  end

  // Record of the checker, by name
  logic [NumTrk-1:0] head;
  logic [NumTrk-1:0] displaced;
  logic ins1;
  trk_t ins1_trk;

  assign head      = u_check.head_q;
  assign displaced = u_check.displaced_q;
  assign ins1      = u_check.ins1_q;
  assign ins1_trk  = u_check.ins1_trk_q;

  // The replay arbiter carries the repair flag that its tracker had when
  // taken, and holds a first lookup only for a tracker whose place is known
  // and that is at the head or was displaced from it
  function automatic logic replay_held_bad(input logic held_valid, input trk_t held_trk,
                                           input logic held_repair);
    if (!held_valid) return 1'b0;
    if (held_repair != state_looked[held_trk]) return 1'b1;
    return !held_repair && !(known[held_trk] && (head[held_trk] || displaced[held_trk]));
  endfunction

  logic replay_bad;

  assign replay_bad = replay_held_bad(
      u_tracker_table.u_replay_arb.group_valid_q[0],
      trk_t'(u_tracker_table.u_replay_arb.group_local_q[0]),
      u_tracker_table.u_replay_arb.group_info_q[0][0]
  ) || replay_held_bad(
      u_tracker_table.u_replay_arb.out_valid_q,
      trk_t'(u_tracker_table.u_replay_arb.out_idx_q),
      u_tracker_table.u_replay_arb.out_info_q[0]
  );

  // Record of the checker and the harness against the tracker states, and
  // the allocation in the two cycles before its result
  logic [6:0] record_terms;

  always_comb begin
    record_terms[0] = (state_busy & ~busy) != '0 || (busy & ~state_busy) != released ||
        (released & state_busy) != '0;
    record_terms[1] = (state_busy & (state_err ^ ~live)) != '0 ||
        (state_busy & ~state_err & (state_looked ^ looked)) != '0 ||
        (looked & ~live) != '0 || (known & ~live) != '0;
    record_terms[2] = pending_q != (state_busy & state_pending) || (pending_q & ~live) != '0 ||
        rd_open_q != (state_busy & state_read_open) ||
        job_open_q != (state_busy & state_job_open);
    record_terms[3] = (state_busy & (state_head ^ head)) != '0 ||
        (busy & (head | displaced) & ~known) != '0;
    record_terms[4] = (state_busy & state_final & ~state_looked & ~state_err) != '0 ||
        (state_busy & state_early) != '0 || state_job_bad != '0;
    if (ins1 && !(live[ins1_trk] && !known[ins1_trk] && !looked[ins1_trk] &&
                  !pending_q[ins1_trk] && !released[ins1_trk]))
      record_terms[4] = 1'b1;
    if (result_due && !(live[result_trk] && !known[result_trk] && !looked[result_trk] &&
                        !released[result_trk] && !(ins1 && ins1_trk == result_trk)))
      record_terms[4] = 1'b1;

    // Keep every lookup state off a tracker with an error, because the hazard
    // unit and the filter pipeline ignore its request
    record_terms[5] = (state_busy & state_err & (state_looked | state_pending | state_head)) != '0;

    // Match the open writes to the sent and unposted ones, because a post
    // without its write would let the tracker go while the arbiter holds it
    record_terms[6] = (state_busy & (wr_open_q ^ (state_wr_sent & ~state_posted))) != '0 ||
        (state_busy & state_posted & ~state_wr_sent) != '0;
  end

  logic record_bad;
  logic arbiter_bad;

  assign record_bad  = record_terms != '0;
  assign arbiter_bad = arbiter_terms != '0 || replay_bad;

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
      k_result_c : assume (k_result);
      k_waiting_c : assume (k_waiting);
      k_rereport_c : assume (k_rereport);
      k_wake_c : assume (k_wake);
      k_spec_c : assume (k_spec);
      k_decision_c : assume (k_decision);
      k_snoop_done_c : assume (k_snoop_done);
      k_read_done_c : assume (k_read_done);
      k_read_take_c : assume (k_read_take);
      k_write_posted_c : assume (k_write_posted);
      k_write_data_c : assume (k_write_data);
      k_alu_done_c : assume (k_alu_done);
    end
  end

  // Assert the invariants that make the head checks inductive
  always_comb begin
    if (!init_q) begin
      p_head_record : assert (!record_bad);
      p_head_arbiter : assert (!arbiter_bad);
    end
  end

  // Cover a snoop job, a memory read and a write of a tracker, and a first
  // lookup that leaves after a re-report
  always_comb begin
    if (!init_q) begin
      c_head_job : cover (job_valid && job_ready_i);
      c_head_read : cover (rd_req_valid && rd_req_ready_i);
      c_head_write : cover (wr_req_valid && wr_req_ready_i);
      c_head_displaced : cover (replay_valid && !replay_repair && u_check.displaced_q[replay.trk]);
    end
  end
`endif

endmodule
