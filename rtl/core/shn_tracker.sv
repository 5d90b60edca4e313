// Transaction tracker
module shn_tracker
  import shn_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    // allocation
    input  logic    alloc_i,
    input  req_op_e alloc_op_i,
    input  logic    alloc_caching_i,
    input  logic    alloc_err_i,
    input  logic    spec_i,
    // chain position
    input  logic    hz_res_i,
    input  logic    hz_chained_i,
    input  logic    wake_i,
    input  logic    waiting_i,
    // filter decision
    input  logic    dec_i,
    input  logic    dec_retry_i,
    input  logic    dec_mem_read_i,
    input  logic    dec_ar_pushed_i,
    input  logic    dec_snp_wait_i,
    input  logic    dec_snp_pushed_i,
    input  logic    dec_snp2_i,
    input  logic    dec_fwd_i,
    input  logic    dec_owned_i,
    input  logic    dec_send_data_i,
    input  cstate_e dec_grant_i,
    input  logic    dec_wb_post_i,
    input  logic    dec_evict_wait_i,
    input  logic    evict_free_i,
    input  logic    dec_recall_i,
    // arrivals
    input  logic    snp_done_i,
    input  logic    snp_fwd_i,
    input  logic    snp_data_i,
    input  logic    rd_done_i,
    input  logic    rd_err_i,
    input  logic    rd_bypassed_i,
    input  logic    wr_posted_i,
    input  logic    compack_i,
    input  logic    wdata_i,
    input  logic    alu_done_i,
    // I/O stream order
    input  logic    post_hold_i,
    input  logic    comp_hold_i,
    input  logic    release_hold_i,
    // messages taken at the output ports
    input  logic    replay_sent_i,
    input  logic    job_sent_i,
    input  logic    rd_sent_i,
    input  logic    wr_sent_i,
    input  logic    rsp_sent_i,
    input  logic    dat_sent_i,
    input  logic    grantable_sent_i,
    input  logic    release_sent_i,
    input  logic    opnd_sent_i,
    input  logic    exec_sent_i,
    // message requests
    output logic    replay_req_o,
    output logic    replay_repair_o,
    output logic    job_req_o,
    output logic    job_second_o,
    output logic    rd_req_o,
    output logic    rd_fwd_err_o,
    output logic    wr_req_o,
    output logic    wr_fwd_err_o,
    output logic    rsp_req_o,
    output rsp_op_e rsp_op_o,
    output logic    dat_req_o,
    output cstate_e msg_state_o,
    output logic    msg_err_o,
    output logic    grantable_req_o,
    output logic    release_req_o,
    output logic    opnd_req_o,
    output logic    exec_req_o,
    output logic    exec_discard_o,
    output logic    ack_release_o,
    output logic    bypass_grant_o,
    // status
    output logic    busy_o,
    output logic    ack_exp_o,
    output logic    wdata_exp_o,
    output logic    opnd_exp_o,
    output logic    bypass_ok_o,
    output cstate_e grant_o
);

  `include "shn_assert.svh"

  typedef struct packed {
    logic    busy;
    req_op_e op;
    logic    caching;
    logic    err;
    // lookup
    logic    head;
    logic    lookup_pending;
    logic    lookup_done;
    logic    evict_wait;
    // decision
    logic    snp_wait;
    logic    snp2;
    logic    fwd;
    logic    was_owned;
    logic    send_data;
    cstate_e grant;
    logic    wb_post;
    logic    recall;
    // snoop jobs
    logic    first_sent;
    logic    first_done;
    logic    second_sent;
    logic    second_done;
    logic    fwd_missing;
    logic    fwd_data;
    logic    repair;
    logic    repair_done;
    // memory
    logic    rd_need;
    logic    rd_sent;
    logic    rd_in;
    logic    rd_err;
    logic    wr_sent;
    logic    posted;
    // requester
    logic    datareq_sent;
    logic    wdata_in;
    logic    final_sent;
    logic    ack_in;
    logic    grantable_sent;
    // atomic
    logic    opnd_held;
    logic    exec_sent;
    logic    alu_done;
  } trk_state_t;

  trk_state_t state_q;
  trk_state_t state_d;

  logic datareq_owed;
  logic ack_owed;
  logic ready_to_answer;
  logic jobs_done;
  logic memory_done;
  logic post_done;
  logic wdata_done;
  logic datareq_req;
  logic final_req;
  logic comp_req;
  logic settled;
  logic job_outstanding;
  logic nothing_owed;
  logic atomic;
  logic atomic_live;
  logic exec_done;
  logic datareq_ok;

  // requests that owe a DataReq at allocation
  function automatic logic write_op(input req_op_e op);
    return op inside {ReqWriteBack, ReqWriteFull, ReqWritePartial};
  endfunction

  // requests answered with CompData
  function automatic logic data_op(input req_op_e op);
    return op inside {ReqReadShared, ReqReadUnique, ReqReadOnce, ReqAtomic};
  endfunction

  // requests whose caching requester owes CompAck
  function automatic logic ack_op(input req_op_e op);
    return op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique};
  endfunction

  // owed and done terms
  assign atomic = state_q.op == ReqAtomic && !state_q.err;
  assign atomic_live = atomic && state_q.lookup_done;
  assign datareq_owed = (write_op(state_q.op) || atomic) && !state_q.err;
  assign datareq_ok = !atomic || state_q.opnd_held;
  assign exec_done = !atomic_live || state_q.alu_done;
  assign ack_owed = state_q.caching && ack_op(state_q.op);
  assign ready_to_answer = state_q.lookup_done || state_q.err;
  assign jobs_done = (!state_q.snp_wait || state_q.first_done) &&
                     (!state_q.snp2 || state_q.second_done);
  assign memory_done = !state_q.rd_need || state_q.rd_in;
  assign post_done = (!state_q.wb_post && !state_q.fwd_data) || state_q.posted;
  assign wdata_done = !datareq_owed || state_q.wdata_in;
  assign settled = jobs_done && memory_done && post_done && wdata_done && exec_done &&
                   !state_q.lookup_pending && (!state_q.repair || state_q.repair_done);

  // next state
  always_comb begin
    state_d = state_q;

    // take a new request
    if (alloc_i) begin
      state_d = '0;
      state_d.busy = 1'b1;
      state_d.op = alloc_op_i;
      state_d.caching = alloc_caching_i;
      state_d.err = alloc_err_i;
      state_d.lookup_pending = 1'b0;
      state_d.send_data = alloc_err_i && data_op(alloc_op_i);
      state_d.grant = CsI;
    end

    // speculative lookup taken one cycle after allocation
    if (spec_i) state_d.lookup_pending = 1'b1;

    // track the chain head; a wake wins over a late chained result
    if (hz_res_i) state_d.head = !hz_chained_i;
    if (wake_i) state_d.head = 1'b1;

    // An allocation cancelled on a full eviction buffer replays once an entry
    // is free. The free flag is a level, so a release in the cycle of the
    // cancel is still seen afterwards.
    if (evict_free_i) state_d.evict_wait = 1'b0;

    // replay and decision
    if (replay_sent_i) state_d.lookup_pending = 1'b1;
    if (dec_i) begin
      state_d.lookup_pending = 1'b0;
      if (dec_retry_i && dec_evict_wait_i) state_d.evict_wait = 1'b1;
      if (!dec_retry_i && state_q.lookup_done) state_d.repair_done = 1'b1;
      if (!dec_retry_i && !state_q.err && !state_q.lookup_done) begin
        state_d.lookup_done = 1'b1;
        state_d.rd_need = dec_mem_read_i;
        state_d.rd_sent = dec_mem_read_i && dec_ar_pushed_i;
        state_d.snp_wait = dec_snp_wait_i;
        state_d.first_sent = dec_snp_wait_i && dec_snp_pushed_i;
        state_d.snp2 = dec_snp2_i;
        state_d.fwd = dec_fwd_i;
        state_d.was_owned = dec_owned_i;
        state_d.send_data = dec_send_data_i;
        state_d.grant = dec_grant_i;
        state_d.wb_post = dec_wb_post_i;
        state_d.recall = dec_recall_i;
      end
    end

    // snoop jobs
    if (job_sent_i) begin
      if (state_q.first_sent) state_d.second_sent = 1'b1;
      else state_d.first_sent = 1'b1;
    end
    if (snp_done_i) begin
      if (state_q.first_done) state_d.second_done = 1'b1;
      else state_d.first_done = 1'b1;

      // settle a forwarding job once its last response is in
      if (state_q.fwd && (state_q.first_done || !state_q.snp2)) begin
        if (snp_fwd_i) begin
          state_d.final_sent = 1'b1;
        end else if (snp_data_i) begin
          // The owner broke agent rule 2 and sent the line to the home, so
          // the requester is answered from the slot and memory is written.
          state_d.fwd_data = 1'b1;
        end else begin
          state_d.fwd_missing = 1'b1;
          state_d.rd_need = 1'b1;
          // The owner no longer holds the line, but a shared or one-time
          // read left it recorded, so a second pass removes it.
          state_d.repair = state_q.op == ReqReadShared || state_q.op == ReqReadOnce;
        end
      end

      // An Atomic reads memory when its owner returned no line.
      if (atomic && state_q.recall && !snp_data_i) begin
        state_d.fwd_missing = 1'b1;
        state_d.rd_need = 1'b1;
      end
    end

    // memory
    if (rd_sent_i) state_d.rd_sent = 1'b1;
    if (rd_done_i) begin
      state_d.rd_in  = 1'b1;
      state_d.rd_err = rd_err_i;
      // An Atomic never writes a line computed from a failed read.
      if (atomic && rd_err_i) state_d.wb_post = 1'b0;
      if (rd_bypassed_i) state_d.final_sent = 1'b1;
    end
    if (wr_sent_i) state_d.wr_sent = 1'b1;
    if (wr_posted_i) state_d.posted = 1'b1;

    // requester messages
    if (rsp_sent_i) begin
      if (datareq_owed && !state_q.datareq_sent) state_d.datareq_sent = 1'b1;
      else state_d.final_sent = 1'b1;
    end
    if (dat_sent_i) state_d.final_sent = 1'b1;
    if (wdata_i) state_d.wdata_in = 1'b1;
    if (compack_i) state_d.ack_in = 1'b1;
    if (grantable_sent_i) state_d.grantable_sent = 1'b1;

    // atomic operand entry and execution
    if (opnd_sent_i) state_d.opnd_held = 1'b1;
    if (exec_sent_i) begin
      state_d.exec_sent = 1'b1;
      if (state_q.rd_err) state_d.alu_done = 1'b1;
    end
    if (alu_done_i) state_d.alu_done = 1'b1;

    // free
    if (release_sent_i) state_d.busy = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= '0;
    else state_q <= state_d;
  end

  // lookup requests
  assign replay_req_o = state_q.busy && !state_q.err && state_q.head && !state_q.lookup_pending &&
                        ((!state_q.lookup_done && !state_q.evict_wait && !waiting_i) ||
                         (state_q.repair && !state_q.repair_done));
  assign replay_repair_o = state_q.lookup_done;

  // second job only after the first is done
  assign job_req_o = state_q.busy && state_q.lookup_done &&
                     ((state_q.snp_wait && !state_q.first_sent) ||
                      (state_q.snp2 && state_q.first_done && !state_q.second_sent));
  assign job_second_o = state_q.first_sent;

  // memory requests
  assign rd_req_o = state_q.busy && state_q.rd_need && !state_q.rd_sent;
  assign rd_fwd_err_o = state_q.fwd_missing && state_q.was_owned;
  assign wr_req_o = state_q.busy && state_q.lookup_done && jobs_done && exec_done &&
                    !state_q.wr_sent && !post_hold_i &&
                    ((state_q.wb_post && state_q.wdata_in) || state_q.fwd_data);
  assign wr_fwd_err_o = state_q.fwd_data;

  // DataReq first, then the answer once every invalidation is in
  assign datareq_req = state_q.busy && datareq_owed && datareq_ok && !state_q.datareq_sent;
  // A WriteBack is answered only once its WriteData is in, because the
  // agent frees its writeback buffer at Comp.
  // An Atomic answers from the slot before its line is computed and posted.
  assign final_req = state_q.busy && ready_to_answer && !state_q.final_sent &&
                     jobs_done && memory_done && (post_done || atomic) && wdata_done;
  assign comp_req = final_req && !state_q.send_data && !comp_hold_i;
  assign rsp_req_o = datareq_req || comp_req;
  assign rsp_op_o = datareq_req ? RspDataReq : RspComp;
  assign dat_req_o = final_req && state_q.send_data && !datareq_req;
  assign msg_state_o = datareq_req ? CsI : state_q.grant;
  assign msg_err_o = state_q.err || state_q.rd_err;

  // grantable before release, so that ingress never sees them reversed
  assign grantable_req_o = state_q.busy && ack_owed && state_q.final_sent &&
                           settled && !state_q.grantable_sent;
  assign release_req_o = state_q.busy && state_q.final_sent && settled && !release_hold_i &&
                         (!ack_owed || (state_q.ack_in && state_q.grantable_sent));
  // waits for nothing but its CompAck
  assign ack_release_o = state_q.busy && ack_owed && state_q.final_sent && settled &&
                         state_q.grantable_sent && !state_q.ack_in;
  // waits for nothing but its memory data and CompAck
  assign bypass_grant_o = state_q.busy && ack_owed && !state_q.grantable_sent &&
                              !state_q.final_sent && jobs_done && post_done && wdata_done &&
                              !state_q.lookup_pending && (!state_q.repair || state_q.repair_done);

  // Reserve an operand entry after the lookup, and execute once CompData
  // has taken the old line out of the slot.
  assign opnd_req_o = state_q.busy && atomic_live && !state_q.opnd_held;
  assign exec_req_o = state_q.busy && atomic_live && state_q.final_sent && state_q.wdata_in &&
                      !state_q.exec_sent;
  assign exec_discard_o = state_q.rd_err;

  // status
  assign busy_o = state_q.busy;
  // CompAck may overtake the forwarding owner's snoop response, so it is
  // expected from the decision on.
  assign ack_exp_o = state_q.busy && ack_owed && ready_to_answer && !state_q.ack_in;
  assign wdata_exp_o = state_q.busy && state_q.datareq_sent && !state_q.wdata_in;
  assign opnd_exp_o = wdata_exp_o && atomic;
  assign grant_o = state_q.grant;

  // An atomic line always goes through the slot for the ALU.
  assign bypass_ok_o = state_q.busy && !state_q.err && state_q.send_data &&
                       state_q.op != ReqAtomic && state_q.rd_need && state_q.rd_sent &&
                       !state_q.rd_in && jobs_done && !state_q.final_sent;

  // protocol checks
  assign job_outstanding = (state_q.first_sent && !state_q.first_done) ||
                           (state_q.second_sent && !state_q.second_done);
  assign nothing_owed = state_q.final_sent && !state_q.lookup_pending && !job_outstanding &&
                        (!state_q.rd_sent || state_q.rd_in) &&
                        (!state_q.wr_sent || state_q.posted) &&
                        (!state_q.datareq_sent || state_q.wdata_in) &&
                        (!ack_owed || state_q.ack_in) &&
                        (!state_q.exec_sent || state_q.alu_done);

  `SHN_ASSERT(alloc_idle_a, alloc_i |-> !state_q.busy)
  `SHN_ASSERT(spec_new_a, spec_i |-> state_q.busy && !state_q.head && !state_q.lookup_pending)
  `SHN_ASSERT(dec_pending_a, dec_i |-> state_q.busy && state_q.lookup_pending)
  `SHN_ASSERT(dec_read_or_fwd_a, dec_i && !dec_retry_i |-> !(dec_mem_read_i && dec_fwd_i))
  `SHN_ASSERT(one_job_a, job_sent_i |-> !job_outstanding)
  `SHN_ASSERT(done_expected_a, snp_done_i |-> state_q.busy && job_outstanding)
  `SHN_ASSERT(rd_done_expected_a, rd_done_i |-> state_q.busy && state_q.rd_sent && !state_q.rd_in)
  `SHN_ASSERT(posted_expected_a, wr_posted_i |-> state_q.busy && state_q.wr_sent && !state_q.posted)
  `SHN_ASSERT(compack_expected_a, compack_i |-> ack_exp_o)
  `SHN_ASSERT(wdata_expected_a, wdata_i |-> wdata_exp_o)
  `SHN_ASSERT(release_clean_a,
              release_sent_i |-> state_q.busy && (nothing_owed || (ack_release_o && compack_i)))
  `SHN_ASSERT(opnd_sent_expected_a, opnd_sent_i |-> opnd_req_o)
  `SHN_ASSERT(exec_sent_expected_a, exec_sent_i |-> exec_req_o)
  `SHN_ASSERT(alu_done_expected_a,
              alu_done_i |-> state_q.exec_sent && !state_q.alu_done && !state_q.rd_err)
  `SHN_ASSERT(atomic_release_a, release_sent_i && atomic_live |-> state_q.alu_done)

endmodule
