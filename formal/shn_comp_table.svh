// Tracker table states and arbiter checks

  // Stop on a tracker count that needs a second arbiter group, because the
  // arbiter checks below read group 0 alone
  if (NumTrk > 16) begin : g_one_group
    $error("the harness reads one arbiter group of the tracker table");
  end

  // Tracker states
  logic [NumTrk-1:0] state_busy;
  logic [NumTrk-1:0] state_err;
  logic [NumTrk-1:0] state_head;
  logic [NumTrk-1:0] state_looked;
  logic [NumTrk-1:0] state_pending;
  logic [NumTrk-1:0] state_final;
  logic [NumTrk-1:0] state_read_open;
  logic [NumTrk-1:0] state_wr_sent;
  logic [NumTrk-1:0] state_early;
  logic [NumTrk-1:0] state_job_open;
  logic [NumTrk-1:0] state_job_bad;
  logic [NumTrk-1:0] state_settled;
  logic [NumTrk-1:0] state_replay_ok;
  logic [NumTrk-1:0] state_answer_due;
  logic [NumTrk-1:0] state_release_ok;

  for (genvar t = 0; t < NumTrk; t++) begin : g_state
    assign state_busy[t] = u_tracker_table.gen_trk[t].u_trk.state_q.busy;
    assign state_err[t] = u_tracker_table.gen_trk[t].u_trk.state_q.err;
    assign state_head[t] = u_tracker_table.gen_trk[t].u_trk.state_q.head;
    assign state_looked[t] = u_tracker_table.gen_trk[t].u_trk.state_q.lookup_done;
    assign state_pending[t] = u_tracker_table.gen_trk[t].u_trk.state_q.lookup_pending;
    assign state_final[t] = u_tracker_table.gen_trk[t].u_trk.state_q.final_sent;
    assign state_read_open[t] = u_tracker_table.gen_trk[t].u_trk.state_q.rd_sent &&
        !u_tracker_table.gen_trk[t].u_trk.state_q.rd_in;
    assign state_wr_sent[t] = u_tracker_table.gen_trk[t].u_trk.state_q.wr_sent;
    // A read, a forward or a Comp before the lookup could end the tracker early
    assign state_early[t] = !u_tracker_table.gen_trk[t].u_trk.state_q.lookup_done &&
        (u_tracker_table.gen_trk[t].u_trk.state_q.rd_sent ||
         u_tracker_table.gen_trk[t].u_trk.state_q.rd_need ||
         u_tracker_table.gen_trk[t].u_trk.state_q.fwd ||
         u_tracker_table.gen_trk[t].u_trk.state_q.snp_wait ||
         u_tracker_table.gen_trk[t].u_trk.state_q.snp2 ||
         u_tracker_table.gen_trk[t].u_trk.state_q.recall ||
         u_tracker_table.gen_trk[t].u_trk.state_q.fwd_missing ||
         u_tracker_table.gen_trk[t].u_trk.state_q.fwd_data ||
         u_tracker_table.gen_trk[t].u_trk.state_q.repair);
    assign state_job_open[t] = u_tracker_table.gen_trk[t].u_trk.job_outstanding;
    assign state_settled[t] = u_tracker_table.gen_trk[t].u_trk.settled;
    assign state_answer_due[t] = u_tracker_table.gen_trk[t].u_trk.datareq_req ||
        (u_tracker_table.gen_trk[t].u_trk.final_req &&
         !u_tracker_table.gen_trk[t].u_trk.state_q.send_data);
    assign state_release_ok[t] = !u_tracker_table.gen_trk[t].u_trk.ack_owed ||
        (u_tracker_table.gen_trk[t].u_trk.state_q.ack_in &&
         u_tracker_table.gen_trk[t].u_trk.state_q.grantable_sent);
    assign state_replay_ok[t] = !u_tracker_table.gen_trk[t].u_trk.state_q.lookup_done ||
        (u_tracker_table.gen_trk[t].u_trk.state_q.repair &&
         !u_tracker_table.gen_trk[t].u_trk.state_q.repair_done);
    // Keep the snoop jobs, the memory read and the WriteData of a tracker in
    // order
    assign state_job_bad[t] = u_tracker_table.gen_trk[t].u_trk.state_q.busy &&
        ((u_tracker_table.gen_trk[t].u_trk.state_q.first_sent &&
          !u_tracker_table.gen_trk[t].u_trk.state_q.snp_wait) ||
         (u_tracker_table.gen_trk[t].u_trk.state_q.first_done &&
          !u_tracker_table.gen_trk[t].u_trk.state_q.first_sent) ||
         (u_tracker_table.gen_trk[t].u_trk.state_q.second_sent &&
          !(u_tracker_table.gen_trk[t].u_trk.state_q.first_done &&
            u_tracker_table.gen_trk[t].u_trk.state_q.snp2)) ||
         (u_tracker_table.gen_trk[t].u_trk.state_q.second_done &&
          !u_tracker_table.gen_trk[t].u_trk.state_q.second_sent) ||
         (u_tracker_table.gen_trk[t].u_trk.state_q.rd_in &&
          !u_tracker_table.gen_trk[t].u_trk.state_q.rd_sent) ||
         (u_tracker_table.gen_trk[t].u_trk.state_q.rd_sent &&
          !u_tracker_table.gen_trk[t].u_trk.state_q.rd_need) ||
         (u_tracker_table.gen_trk[t].u_trk.state_q.wdata_in &&
          !u_tracker_table.gen_trk[t].u_trk.state_q.datareq_sent) ||
         (u_tracker_table.gen_trk[t].u_trk.state_q.repair &&
          !u_tracker_table.gen_trk[t].u_trk.jobs_done));
  end

  // Check that an arbiter holds only trackers that may still send
  function automatic logic arb_bad(input logic [NumTrk-1:0] pending, input logic group_valid,
                                   input trk_t group_trk, input logic out_valid,
                                   input trk_t out_trk, input logic [NumTrk-1:0] allowed);
    logic [NumTrk-1:0] held;
    held = '0;
    if (group_valid) held[group_trk] = 1'b1;
    if (out_valid) held[out_trk] = 1'b1;
    return held != pending || (group_valid && out_valid && group_trk == out_trk) ||
        (pending & ~allowed) != '0;
  endfunction

  // Requests that the arbiters hold. Each allowed set is taken from the
  // tracker state alone, because a request also drops on a free hold input.
  logic [6:0] arbiter_terms;

  always_comb begin
    arbiter_terms[0] = arb_bad(
      u_tracker_table.u_release_arb.in_pipe,
      u_tracker_table.u_release_arb.group_valid_q[0],
      trk_t'(u_tracker_table.u_release_arb.group_local_q[0]),
      u_tracker_table.u_release_arb.out_valid_q,
      trk_t'(u_tracker_table.u_release_arb.out_idx_q),
      state_busy & state_final & state_settled & state_release_ok
    );
    arbiter_terms[1] = arb_bad(
      u_tracker_table.u_rsp_arb.in_pipe,
      u_tracker_table.u_rsp_arb.group_valid_q[0],
      trk_t'(u_tracker_table.u_rsp_arb.group_local_q[0]),
      u_tracker_table.u_rsp_arb.out_valid_q,
      trk_t'(u_tracker_table.u_rsp_arb.out_idx_q),
      state_answer_due
    );
    arbiter_terms[2] = arb_bad(
      u_tracker_table.u_dat_arb.in_pipe,
      u_tracker_table.u_dat_arb.group_valid_q[0],
      trk_t'(u_tracker_table.u_dat_arb.group_local_q[0]),
      u_tracker_table.u_dat_arb.out_valid_q,
      trk_t'(u_tracker_table.u_dat_arb.out_idx_q),
      u_tracker_table.dat_req
    );
    arbiter_terms[3] = arb_bad(
      u_tracker_table.u_rd_arb.in_pipe,
      u_tracker_table.u_rd_arb.group_valid_q[0],
      trk_t'(u_tracker_table.u_rd_arb.group_local_q[0]),
      u_tracker_table.u_rd_arb.out_valid_q,
      trk_t'(u_tracker_table.u_rd_arb.out_idx_q),
      u_tracker_table.rd_req & state_looked
    );
    arbiter_terms[4] = arb_bad(
      u_tracker_table.u_job_arb.in_pipe,
      u_tracker_table.u_job_arb.group_valid_q[0],
      trk_t'(u_tracker_table.u_job_arb.group_local_q[0]),
      u_tracker_table.u_job_arb.out_valid_q,
      trk_t'(u_tracker_table.u_job_arb.out_idx_q),
      u_tracker_table.job_req & ~state_job_open
    );
    arbiter_terms[5] = arb_bad(
      u_tracker_table.u_replay_arb.in_pipe,
      u_tracker_table.u_replay_arb.group_valid_q[0],
      trk_t'(u_tracker_table.u_replay_arb.group_local_q[0]),
      u_tracker_table.u_replay_arb.out_valid_q,
      trk_t'(u_tracker_table.u_replay_arb.out_idx_q),
      state_busy & ~state_err & ~state_pending & state_replay_ok
    );
    arbiter_terms[6] = arb_bad(
      u_tracker_table.u_wr_arb.in_pipe,
      u_tracker_table.u_wr_arb.group_valid_q[0],
      trk_t'(u_tracker_table.u_wr_arb.group_local_q[0]),
      u_tracker_table.u_wr_arb.out_valid_q,
      trk_t'(u_tracker_table.u_wr_arb.out_idx_q),
      state_busy & state_looked & ~state_wr_sent
    );
  end
