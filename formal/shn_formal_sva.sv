// Concurrent forms of the slice proofs
module shn_formal_sva
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int NumAgents = NumCaching + 1,
    parameter int NumLines = 2,
    parameter line_t Line0 = line_t'(4),
    parameter line_t Line1 = line_t'(8),
    parameter int OutDepth = 2,
    parameter int CompleteBound = 160,
    parameter int CountW = 6,
    parameter int NumErrSrc = 4 + 2 * SnpRspPorts,
    parameter int ClassW = (NumQos > 1) ? $clog2(NumQos) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic dec_valid,
    input sf_dec_t dec,
    input logic [NumTrk-1:0] trk_active_q,
    input logic [NumTrk-1:0] trk_looked_q,
    input line_t trk_addr_q[NumTrk],
    input logic [NumEvict-1:0] evict_head_q,
    input line_t evict_addr_q[NumEvict],

    input logic [2:0] out_valid,
    input logic [2:0] out_credit,
    input logic [2:0][4:0] home_held_q,
    input logic [2:0][7:0] sender_credit,
    input logic [2:0][1:0] pipe_flits,
    input logic [2:0][3:0] out_owed,
    input logic [2:0][3:0] out_init,
    input logic [4:0] in_credit_req,
    input logic [RspInLanes-1:0][4:0] in_credit_rsp,
    input logic [4:0] in_credit_dat,
    input logic rsp_out_valid,
    input rsp_flit_t rsp_out_flit,
    input logic dat_out_valid,
    input dat_flit_t dat_out_flit,
    input logic viol_retry,
    input logic viol_grant,
    input logic req_in_sum_bad,
    input logic alloc_valid,
    input alloc_t alloc,
    input logic [NumTrk-1:0] trk_free,
    input logic [NumQos-1:0] class_waiting,
    input logic shared_ready,
    input logic [NumQos-1:0] reserved_ready,
    input logic alloc_resend,
    input logic alloc_grant_ok,
    input logic alloc_never_retried,
    input logic home_retry,
    input logic [ClassW-1:0] home_retry_class,
    input logic home_grant,
    input logic grant_pool_ok,
    input logic [ClassW-1:0] alloc_class,
    input logic [RspInLanes-1:0] rsp_in_sum_bad,
    input logic dat_in_sum_bad,

    input logic snp_valid,
    input snp_flit_t snp_flit,
    input logic [NumAgents-1:0][NumLines-1:0] snp_owed,
    input txn_t [NumAgents-1:0][NumLines-1:0] snp_txn,
    input logic [NumAgents-1:0][NumLines-1:0] ack_owed,
    input logic [NumRelease-1:0] release_valid,
    input trk_t [NumRelease-1:0] release_trk,
    input logic [NumTrk-1:0] trk_released,
    input logic evict_release_valid,
    input evict_t evict_release_idx,
    input logic [NumErrSrc-1:0] err_valid,
    input err_evt_t [NumErrSrc-1:0] err,

    input logic [NumLines-1:0] line_busy,
    input logic [NumLines-1:0] line_evicting,
    input cstate_e [NumAgents-1:0][NumLines-1:0] cache,
    input logic [NumAgents-1:0][NumLines-1:0] wb_held,
    input cstate_e [NumAgents-1:0][NumLines-1:0] wb_state,
    input logic [NumAgents-1:0][NumLines-1:0] recorded,
    input logic [NumAgents-1:0][NumLines-1:0] recorded_owner,

    input logic [NumAgents-1:0][NumLines-1:0][CountW-1:0] wait_count_q,
    input logic [NumTrk-1:0][CountW-1:0] trk_age_q,

    input logic [NumCaching-1:0] barred
);

  `include "shn_assert.svh"

  function automatic logic owned(input cstate_e state);
    return state == CsE || state == CsM || state == CsO;
  endfunction

  // another tracker past its lookup on the line of tracker t
  function automatic logic line_taken(input trk_t t);
    logic taken;
    taken = 1'b0;
    for (int u = 0; u < NumTrk; u++) begin
      if (trk_t'(u) != t && trk_active_q[u] && trk_looked_q[u] && trk_addr_q[u] == trk_addr_q[t])
        taken = 1'b1;
    end
    for (int e = 0; e < NumEvict; e++) begin
      if (evict_head_q[e] && evict_addr_q[e] == trk_addr_q[t]) taken = 1'b1;
    end
    return taken;
  endfunction

  // a tracker past its lookup on the line of eviction entry e
  function automatic logic evict_line_taken(input evict_t e);
    logic taken;
    taken = 1'b0;
    for (int u = 0; u < NumTrk; u++) begin
      if (trk_active_q[u] && trk_looked_q[u] && trk_addr_q[u] == evict_addr_q[e]) taken = 1'b1;
    end
    return taken;
  endfunction

  function automatic logic snoop_owed_for(input htxn_t htxn);
    logic owed;
    owed = 1'b0;
    for (int a = 0; a < NumCaching; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        if (snp_owed[a][l] && snp_txn[a][l] == txn_t'(htxn)) owed = 1'b1;
      end
    end
    return owed;
  endfunction

  logic snp_line;

  assign snp_line = snp_flit.addr == Line1;

  // Tracker per line
  `SHN_ASSERT(lookup_of_active_a, dec_valid && !dec.retry |-> trk_active_q[dec.trk])
  `SHN_ASSERT(one_tracker_per_line_a, dec_valid && !dec.retry |-> !line_taken(dec.trk))

  for (genvar e = 0; e < NumEvict; e++) begin : g_evict
    `SHN_ASSERT(evict_alone_a, evict_head_q[e] |-> !evict_line_taken(evict_t'(e)))
  end

  // Link and protocol credits
  for (genvar c = 0; c < 3; c++) begin : g_credit
    `SHN_ASSERT(send_with_credit_a, out_valid[c] |-> home_held_q[c] != '0)
    `SHN_ASSERT(credit_conserved_a,
                8'(sender_credit[c]) + 8'(pipe_flits[c]) + 8'(out_valid[c]) + 8'(out_owed[c])
                + 8'(out_init[c]) == 8'(OutDepth))
    `SHN_ASSERT(held_matches_sender_a,
                8'(home_held_q[c]) == 8'(sender_credit[c]) + 8'(pipe_flits[c]) + 8'(out_valid[c]))
  end

  `SHN_ASSERT(req_in_conserved_a, !req_in_sum_bad)
  for (genvar lane = 0; lane < RspInLanes; lane++) begin : g_rsp_lane
    `SHN_ASSERT(rsp_in_conserved_a, !rsp_in_sum_bad[lane])
    `SHN_ASSERT(rsp_credit_bound_a, in_credit_rsp[lane] <= 5'(RspInDepth))
  end
  `SHN_ASSERT(dat_in_conserved_a, !dat_in_sum_bad)

  `SHN_ASSERT(req_credit_bound_a, in_credit_req <= 5'(ReqBufDepth))
  `SHN_ASSERT(dat_credit_bound_a, in_credit_dat <= 5'(DatInDepth))
  `SHN_ASSERT(resend_not_retried_a, rsp_out_valid && rsp_out_flit.op == RspRetryAck |=> !viol_retry)
  `SHN_ASSERT(grant_has_waiter_a,
              rsp_out_valid && rsp_out_flit.op == RspCreditGrant |=> !viol_grant)

  // Reserved trackers
  localparam logic [NumTrk-1:0] ReservedMask = NumTrk'((1 << NumQos) - 1);

  `SHN_ASSERT(reserved_alloc_class_a,
              alloc_valid && ReservedMask[alloc.trk] |-> alloc.trk == trk_t'(alloc_class))
  `SHN_ASSERT(alloc_not_busy_a, alloc_valid |-> trk_free[alloc.trk])
  `SHN_ASSERT(resend_granted_pool_a, alloc_valid && alloc_resend |-> alloc_grant_ok)
  `SHN_ASSERT(grant_available_a, home_grant |-> grant_pool_ok)
  `SHN_ASSERT(
      new_shared_no_waiter_a,
      alloc_valid && alloc.req.allow_retry && !alloc_never_retried && !ReservedMask[alloc.trk] |-> class_waiting == '0 && shared_ready)
  `SHN_ASSERT(
      new_reserved_no_waiter_a,
      alloc_valid && alloc.req.allow_retry && !alloc_never_retried && ReservedMask[alloc.trk] |-> !class_waiting[alloc_class] && reserved_ready[alloc_class])
  `SHN_ASSERT(
      retry_reserved_taken_a,
      home_retry |-> !trk_free[home_retry_class] || !reserved_ready[home_retry_class] || class_waiting[home_retry_class])
  `SHN_ASSERT(
      retry_shared_taken_a,
      home_retry |-> (trk_free & ~ReservedMask) == '0 || !shared_ready || class_waiting != '0)

  // Exactly one snoop response
  `SHN_ASSERT(snoop_target_caching_a, snp_valid |-> is_caching(snp_flit.tgt))
  `SHN_ASSERT(snoop_line_known_a, snp_valid |-> snp_flit.addr == Line0 || snp_flit.addr == Line1)
  `SHN_ASSERT(snoop_not_twice_a, snp_valid |-> !snp_owed[snp_flit.tgt[AgentW-1:0]][snp_line])
  `SHN_ASSERT(snoop_not_before_ack_a, snp_valid |-> !ack_owed[snp_flit.tgt[AgentW-1:0]][snp_line])
  for (genvar r = 0; r < NumRelease; r++) begin : g_release
    `SHN_ASSERT(release_after_responses_a,
                release_valid[r] |-> !snoop_owed_for(trk_htxn(release_trk[r])))
  end
  `SHN_ASSERT(evict_release_after_responses_a, evict_release_valid |-> !snoop_owed_for(
                                               evict_htxn(evict_release_idx)))

  for (genvar k = 0; k < NumErrSrc; k++) begin : g_err
    `SHN_ASSERT(response_expected_a, err_valid[k] |-> err[k].code != ErrRspUnexpected)
  end

  // Filter against agent states
  for (genvar a = 0; a < NumCaching; a++) begin : g_agent
    for (genvar l = 0; l < NumLines; l++) begin : g_line
      `SHN_ASSERT(holder_recorded_a,
                  !line_busy[l] && !line_evicting[l] && (cache[a][l] != CsI || (wb_held[a][l] && wb_state[a][l] != CsI))
                  |-> recorded[a][l])
      `SHN_ASSERT(owner_recorded_a,
                  !line_busy[l] && !line_evicting[l] && (owned(
                      cache[a][l]
                  ) || (wb_held[a][l] && owned(
                      wb_state[a][l]
                  ))) |-> recorded_owner[a][l])
      `SHN_ASSERT(single_writer_a,
                  cache[a][l] == CsE || cache[a][l] == CsM |-> cache[1-a][l] == CsI)
    end
  end

  // Bounded answer
  for (genvar a = 0; a < NumAgents; a++) begin : g_wait
    for (genvar l = 0; l < NumLines; l++) begin : g_line
      `SHN_ASSERT(answer_in_bound_a, int'(wait_count_q[a][l]) < CompleteBound)
    end
  end

  for (genvar t = 0; t < NumTrk; t++) begin : g_age
    `SHN_ASSERT(release_in_bound_a, int'(trk_age_q[t]) < CompleteBound)
  end

  // Error flags, expected only by an agent in or after its offboarding
  function automatic logic may_refuse(input node_t node);
    return is_caching(node) && barred[node[AgentW-1:0]];
  endfunction

  `SHN_ASSERT(rsp_no_error_a, rsp_out_valid && !may_refuse(rsp_out_flit.tgt) |-> !rsp_out_flit.err)
  `SHN_ASSERT(dat_no_error_a, dat_out_valid && !may_refuse(dat_out_flit.hdr.tgt
                              ) |-> !dat_out_flit.hdr.err)

endmodule
