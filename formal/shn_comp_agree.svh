// Body of the filter agreement harnesses

  function automatic logic owned(input cstate_e state);
    return state == CsE || state == CsM || state == CsO;
  endfunction

  // Agent state after a snoop, as an agent answers it
  function automatic cstate_e snooped(input cstate_e held, input snp_op_e op);
    unique case (op)
      SnpSharedFwd: return owned(held) ? CsO : held;
      SnpOnceFwd:   return held;
      default:      return CsI;
    endcase
  endfunction

  // Whether the snooped agent forwards the line, and in which state
  function automatic logic forwards(input cstate_e held, input snp_op_e op);
    return owned(held) && (op == SnpSharedFwd || op == SnpUniqueFwd || op == SnpOnceFwd);
  endfunction

  function automatic cstate_e forward_state(input cstate_e held, input snp_op_e op);
    unique case (op)
      SnpSharedFwd: return CsS;
      SnpUniqueFwd: return (held == CsE) ? CsE : CsM;
      default:      return CsI;
    endcase
  endfunction

  // Requests an agent may send from a state
  function automatic logic legal(input node_t src, input cstate_e state, input req_op_e op);
    if (!is_caching(src)) return op == ReqReadOnce || op == ReqWriteFull || op == ReqWritePartial;
    unique case (op)
      ReqReadShared:                 return state == CsI;
      ReqReadUnique:                 return state == CsI || state == CsS;
      ReqCleanUnique:                return state == CsS;
      ReqWriteBack:                  return state == CsM || state == CsO;
      ReqEvict:                      return state == CsE || state == CsS;
      ReqWriteFull, ReqWritePartial: return state == CsI;
      default:                       return 1'b0;
    endcase
  endfunction

  // Agent recorded as holder, or as owner, by a filter entry
  function automatic logic holder_in(input int agent, input sf_state_e state, input agent_t owner,
                                     input shr_t sharers);
    agent_mask_t mask;
    mask = shr_mask(sharers);
    return ((state == SfE || state == SfO) && int'(owner) == agent) ||
        ((state == SfS || state == SfO) && mask[agent]);
  endfunction

  function automatic logic owner_in(input int agent, input sf_state_e state, input agent_t owner);
    return (state == SfE || state == SfO) && int'(owner) == agent;
  endfunction

  // ------------------------------------------------------------------
  // Units under proof
  // ------------------------------------------------------------------

  logic                     alloc_valid;
  alloc_t                   alloc;
  logic                     spec_taken;
  trk_t                     spec_trk;
  logic        [NumTrk-1:0] hz_chained;
  logic        [NumTrk-1:0] hz_waiting;
  logic                     replay_valid;
  alloc_t                   replay;
  logic                     replay_repair;
  logic                     replay_ready;
  logic                     maint_ready;
  logic                     maint_done_valid;
  maint_done_t              maint_done;
  logic                     victim_valid;
  sf_victim_t               victim;
  logic                     evict_free;
  logic                     dec_valid;
  sf_dec_t                  dec;
  logic                     ar_valid;
  sf_ar_t                   ar;
  logic                     wbb_cmp_valid;
  line_t                    wbb_cmp_addr;
  logic                     job_valid;
  snp_job_t                 job;
  logic                     init_busy;
  logic                     err_valid;
  err_evt_t                 err;

  shn_sf_pipe u_pipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid),
      .alloc_i           (alloc),
      .alloc_spec_taken_o(spec_taken),
      .alloc_spec_trk_o  (spec_trk),
      .hz_chained_i      (hz_chained),
      .hz_waiting_i      (hz_waiting),
      .replay_valid_i    (replay_valid),
      .replay_i          (replay),
      .replay_repair_i   (replay_repair),
      .replay_ready_o    (replay_ready),
      .maint_valid_i     (1'b0),
      .maint_i           ('0),
      .maint_ready_o     (maint_ready),
      .maint_done_valid_o(maint_done_valid),
      .maint_done_o      (maint_done),
      .victim_valid_o    (victim_valid),
      .victim_o          (victim),
      .evict_free_i      (evict_free),
      .dec_valid_o       (dec_valid),
      .dec_o             (dec),
      .ar_valid_o        (ar_valid),
      .ar_o              (ar),
      .ar_ready_i        (ar_ready_i),
      .wbb_cmp_valid_o   (wbb_cmp_valid),
      .wbb_cmp_addr_o    (wbb_cmp_addr),
      .wbb_cmp_i         (wbb_cmp_i),
      .job_valid_o       (job_valid),
      .job_o             (job),
      .job_ready_i       (job_ready_i),
      .init_busy_o       (init_busy),
      .err_valid_o       (err_valid),
      .err_o             (err)
  );

  logic      [NumEvict-1:0] evict_valid;
  logic                     ins_valid;
  evict_t                   ins_idx;
  line_t                    ins_addr;
  line_t     [NumEvict-1:0] evict_addr;
  logic                     wake_valid;
  logic                     evict_release_valid;
  evict_t                   evict_release_idx;
  logic                     evict_job_valid;
  snp_job_t                 evict_job;
  logic                     done_valid;
  snp_done_t                done;
  logic                     buf_clr_valid;
  slot_t                    buf_clr_slot;
  logic                     wr_valid;
  wr_req_t                  wr;
  logic                     posted_valid;
  slot_t                    posted_slot;

  shn_sf_evict u_evict (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .victim_valid_i   (victim_valid),
      .victim_i         (victim),
      .free_o           (evict_free),
      .valid_o          (evict_valid),
      .ins_valid_o      (ins_valid),
      .ins_idx_o        (ins_idx),
      .ins_addr_o       (ins_addr),
      .addr_o           (evict_addr),
      .wake_valid_i     (wake_valid),
      .wake_idx_i       (wake_idx_i),
      .release_valid_o  (evict_release_valid),
      .release_idx_o    (evict_release_idx),
      .job_valid_o      (evict_job_valid),
      .job_o            (evict_job),
      .job_ready_i      (evict_job_ready_i),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .buf_clr_valid_o  (buf_clr_valid),
      .buf_clr_slot_o   (buf_clr_slot),
      .wr_valid_o       (wr_valid),
      .wr_o             (wr),
      .wr_ready_i       (wr_ready_i),
      .wr_posted_valid_i(posted_valid),
      .wr_posted_i      (posted_slot)
  );

  logic unused_outputs;

  assign unused_outputs = ^{maint_ready, maint_done_valid, maint_done, ar_valid, ar, wbb_cmp_valid,
                            wbb_cmp_addr, job_valid, job, err_valid, err, ins_valid, ins_idx,
                            ins_addr, buf_clr_valid, buf_clr_slot};

  // ------------------------------------------------------------------
  // Abstract agents and trackers
  // ------------------------------------------------------------------

  cstate_e [NumCaching-1:0][NumLines-1:0] cache_q;
  cstate_e [NumCaching-1:0][NumLines-1:0] cache_d;
  logic    [NumSources-1:0][NumLines-1:0] pending_q;
  req_op_e [NumSources-1:0][NumLines-1:0] pending_op_q;
  logic    [    NumTrk-1:0]               busy_q;
  logic    [    NumTrk-1:0]               fresh_q;
  logic    [    NumTrk-1:0]               inflight_q;
  logic    [    NumTrk-1:0]               looked_q;
  logic    [    NumTrk-1:0]               repair_q;
  logic    [    NumTrk-1:0]               trk_line_q;
  alloc_t  [    NumTrk-1:0]               trk_req_q;
  logic    [  NumEvict-1:0]               woken_q;
  logic    [  NumEvict-1:0]               open_q;
  logic    [  NumEvict-1:0]               writing_q;

  // Mark each source and line with a request that is queued or allocated
  logic    [NumSources-1:0][NumLines-1:0] outstanding;

  always_comb begin
    outstanding = pending_q;
    for (int t = 0; t < NumTrk; t++) begin
      if (busy_q[t] && int'(trk_req_q[t].req.src) < NumSources) begin
        outstanding[trk_req_q[t].req.src][trk_line_q[t]] = 1'b1;
      end
    end
  end

  // Mark each line that a looked-up tracker or an eviction entry holds
  logic [NumLines-1:0] line_looked;
  logic [NumLines-1:0] line_evicting;

  always_comb begin
    line_looked   = '0;
    line_evicting = '0;
    for (int t = 0; t < NumTrk; t++) begin
      if (busy_q[t] && looked_q[t]) line_looked[trk_line_q[t]] = 1'b1;
    end
    for (int e = 0; e < NumEvict; e++) begin
      for (int l = 0; l < NumLines; l++) begin
        if (evict_valid[e] && evict_addr[e] == line_q[l]) line_evicting[l] = 1'b1;
      end
    end
  end

  // Issue a request that the agent's state allows
  logic    issue;
  cstate_e issue_state;

  always_comb begin
    issue_state = CsI;
    if (is_caching(issue_src_i)) issue_state = cache_q[issue_src_i[AgentW-1:0]][issue_line_i];
    issue = issue_go_i && int'(issue_src_i) < NumSources && !outstanding[issue_src_i][issue_line_i] &&
        legal(issue_src_i, issue_state, issue_op_i);
  end

  // Allocate a free tracker to a queued request
  assign alloc_valid = alloc_go_i && !busy_q[alloc_trk_i] && int'(alloc_src_i) < NumSources &&
      pending_q[alloc_src_i][alloc_line_i];

  always_comb begin
    alloc          = '0;
    alloc.trk      = alloc_trk_i;
    alloc.req      = alloc_req_i;
    alloc.req.op   = pending_op_q[alloc_src_i][alloc_line_i];
    alloc.req.src  = alloc_src_i;
    alloc.req.addr = line_q[alloc_line_i];
    alloc.err      = ReqOk;
  end

  // Replay a tracker that has no lookup in flight: its first lookup, or the
  // repair pass after a forwarding snoop that found no owner. The tracker
  // learns its chain place two cycles after the allocation, so a new tracker
  // does not replay in the next cycle.
  assign replay_valid = replay_go_i && busy_q[replay_trk_i] && !fresh_q[replay_trk_i] &&
      !inflight_q[replay_trk_i] && (!looked_q[replay_trk_i] || repair_q[replay_trk_i]);
  assign replay = trk_req_q[replay_trk_i];
  assign replay_repair = looked_q[replay_trk_i];

  // Cancel every lookup of a tracker whose line another tracker or an
  // eviction entry holds, as the hazard unit does through the chained and
  // waiting ports. A looked-up tracker never waits.
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      logic blocked;
      blocked = line_evicting[trk_line_q[t]];
      for (int u = 0; u < NumTrk; u++) begin
        if (u != t && busy_q[u] && looked_q[u] && trk_line_q[u] == trk_line_q[t]) blocked = 1'b1;
      end
      hz_chained[t] = chained_i[t] || blocked;
      hz_waiting[t] = !looked_q[t] && (waiting_i[t] || blocked);
    end
  end

  // Wake an eviction entry once no looked-up tracker holds its line
  always_comb begin
    logic held;
    held = 1'b0;
    for (int l = 0; l < NumLines; l++) begin
      if (line_looked[l] && evict_addr[wake_idx_i] == line_q[l]) held = 1'b1;
    end
    wake_valid = wake_go_i && evict_valid[wake_idx_i] && !woken_q[wake_idx_i] && !held;
  end

  // End an open back-invalidation, and post a write that was sent
  always_comb begin
    done      = done_i;
    done.htxn = evict_htxn(done_idx_i);
  end

  assign done_valid   = done_go_i && open_q[done_idx_i];
  assign posted_valid = posted_go_i && writing_q[posted_idx_i];
  assign posted_slot  = evict_slot(posted_idx_i);

  // Decode the decision and the back-invalidation
  logic   acted;
  logic   first_pass;
  alloc_t dec_req;
  logic   dec_line;
  logic   evict_job_take;
  logic   evict_job_line;
  logic   evict_job_known;
  evict_t evict_job_idx;

  assign acted = dec_valid && !dec.retry;
  assign first_pass = acted && !looked_q[dec.trk];
  assign dec_req = trk_req_q[dec.trk];
  assign dec_line = trk_line_q[dec.trk];
  assign evict_job_take = evict_job_valid && evict_job_ready_i;
  assign evict_job_known = evict_job.addr == line_q[0] || evict_job.addr == line_q[1];
  assign evict_job_line = evict_job.addr == line_q[1];
  assign evict_job_idx = evict_t'(evict_job.htxn[EvictW-1:0]);

  // Apply silent moves, the back-invalidation and the decided transaction
  logic repair_owed;

  always_comb begin
    agent_mask_t requester_mask;
    agent_mask_t owner_mask;
    agent_mask_t sharer_mask;
    agent_t      requester;
    logic        caching;
    logic        forwarded;
    cstate_e     forward_to;
    cstate_e     held;

    cache_d = cache_q;
    repair_owed = 1'b0;
    forwarded = 1'b0;
    forward_to = CsI;

    // drop a clean line, or write an E line
    if (silent_go_i && !outstanding[silent_agent_i][silent_line_i]) begin
      held = cache_d[silent_agent_i][silent_line_i];
      if (!silent_store_i && (held == CsS || held == CsE))
        cache_d[silent_agent_i][silent_line_i] = CsI;
      if (silent_store_i && held == CsE) cache_d[silent_agent_i][silent_line_i] = CsM;
    end

    // invalidate the holders that the eviction entry names
    if (evict_job_take && evict_job_known) begin
      owner_mask  = evict_job.has_owner ? agent_mask_t'(1) << evict_job.owner : '0;
      sharer_mask = evict_job.shr_valid ? shr_mask(evict_job.sharers) & ~owner_mask : '0;
      if (evict_job.own_valid) begin
        cache_d[evict_job.owner][evict_job_line] =
            snooped(cache_d[evict_job.owner][evict_job_line], evict_job.own_op);
      end
      for (int a = 0; a < NumCaching; a++) begin
        if (sharer_mask[a]) cache_d[a][evict_job_line] = CsI;
      end
    end

    // carry out the decided transaction at once
    if (first_pass) begin
      caching = is_caching(dec_req.req.src);
      requester = agent_t'(dec_req.req.src);
      requester_mask = caching ? agent_mask_t'(1) << requester : '0;
      owner_mask     = (dec.job.own_valid || dec.job.has_owner) ? agent_mask_t'(1) << dec.job.owner :
          '0;
      sharer_mask = dec.job.shr_valid ? shr_mask(dec.job.sharers) & ~requester_mask & ~owner_mask :
          '0;

      // send the first job, then the second one to the owner alone
      if (dec.snp_wait) begin
        if (dec.job.own_valid && !(caching && requester == dec.job.owner)) begin
          held = cache_d[dec.job.owner][dec_line];
          if (forwards(held, dec.job.own_op)) begin
            forwarded  = 1'b1;
            forward_to = forward_state(held, dec.job.own_op);
          end
          cache_d[dec.job.owner][dec_line] = snooped(held, dec.job.own_op);
        end
        for (int a = 0; a < NumCaching; a++) begin
          if (sharer_mask[a]) cache_d[a][dec_line] = CsI;
        end
        if (dec.snp2 && !(caching && requester == dec.job.owner)) begin
          held = cache_d[dec.job.owner][dec_line];
          if (forwards(held, dec.snp2_op)) begin
            forwarded  = 1'b1;
            forward_to = forward_state(held, dec.snp2_op);
          end
          cache_d[dec.job.owner][dec_line] = snooped(held, dec.snp2_op);
        end
      end

      // answer the requester, from the owner or from memory
      unique case (dec_req.req.op)
        ReqReadShared, ReqReadUnique, ReqCleanUnique: begin
          if (caching)
            cache_d[requester][dec_line] = (dec.fwd && forwarded) ? forward_to : dec.grant;
        end
        ReqWriteBack, ReqEvict: begin
          if (caching) cache_d[requester][dec_line] = CsI;
        end
        default: ;
      endcase

      // a shared or one-time read whose owner had dropped the line repairs
      // the entry in a second pass
      repair_owed = dec.fwd && !forwarded &&
          (dec_req.req.op == ReqReadShared || dec_req.req.op == ReqReadOnce);
    end
  end

  // Release a looked-up tracker that owes no lookup
  logic [NumTrk-1:0] freed;
  logic [NumTrk-1:0] busy_d;

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      freed[t] = release_i[t] && busy_q[t] && looked_q[t] && !repair_q[t] && !inflight_q[t] &&
          !(dec_valid && dec.trk == trk_t'(t));
    end
  end

  assign busy_d = busy_q & ~freed;

  // Advance the agents, the trackers and the eviction entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_q      <= '0;
      pending_q    <= '0;
      pending_op_q <= '0;
      busy_q       <= '0;
      fresh_q      <= '0;
      inflight_q   <= '0;
      looked_q     <= '0;
      repair_q     <= '0;
      trk_line_q   <= '0;
      trk_req_q    <= '0;
      woken_q      <= '0;
      open_q       <= '0;
      writing_q    <= '0;
    end else begin
      cache_q <= cache_d;
      fresh_q <= '0;

      // queue and allocate requests
      if (issue) begin
        pending_q[issue_src_i][issue_line_i]    <= 1'b1;
        pending_op_q[issue_src_i][issue_line_i] <= issue_op_i;
      end
      if (alloc_valid) begin
        pending_q[alloc_src_i][alloc_line_i] <= 1'b0;
        busy_q[alloc_trk_i]                  <= 1'b1;
        fresh_q[alloc_trk_i]                 <= 1'b1;
        looked_q[alloc_trk_i]                <= 1'b0;
        repair_q[alloc_trk_i]                <= 1'b0;
        trk_line_q[alloc_trk_i]              <= alloc_line_i;
        trk_req_q[alloc_trk_i]               <= alloc;
      end

      // follow each lookup from its start to its decision
      if (spec_taken) inflight_q[spec_trk] <= 1'b1;
      if (replay_valid && replay_ready) inflight_q[replay_trk_i] <= 1'b1;
      if (dec_valid) inflight_q[dec.trk] <= 1'b0;
      if (first_pass) begin
        looked_q[dec.trk] <= 1'b1;
        repair_q[dec.trk] <= repair_owed;
      end
      if (acted && looked_q[dec.trk]) repair_q[dec.trk] <= 1'b0;

      // free the released trackers
      for (int t = 0; t < NumTrk; t++) begin
        if (freed[t]) begin
          busy_q[t]   <= 1'b0;
          looked_q[t] <= 1'b0;
        end
      end

      // follow each eviction entry through its job and write
      if (wake_valid) woken_q[wake_idx_i] <= 1'b1;
      if (evict_release_valid) woken_q[evict_release_idx] <= 1'b0;
      if (evict_job_take) open_q[evict_job_idx] <= 1'b1;
      if (done_valid) open_q[done_idx_i] <= 1'b0;
      if (wr_valid && wr_ready_i) writing_q[evict_t'(int'(wr.slot)-NumTrk)] <= 1'b1;
      if (posted_valid) writing_q[posted_idx_i] <= 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------

  // Compare the entry that a first lookup acts on with the agents
  logic lookup_bad;

  always_comb begin
    lookup_bad = 1'b0;
    if (first_pass && !line_looked[dec_line] && !line_evicting[dec_line]) begin
      for (int a = 0; a < NumCaching; a++) begin
        if (cache_q[a][dec_line] != CsI && !holder_in(a, dec.state, dec.job.owner, dec.job.sharers))
          lookup_bad = 1'b1;
        if (owned(cache_q[a][dec_line]) && !owner_in(a, dec.state, dec.job.owner))
          lookup_bad = 1'b1;
      end
    end
  end

  // Compare the entry that leaves for the eviction buffer with the agents
  logic victim_bad;
  logic victim_line;
  logic victim_known;

  assign victim_known = victim.addr == line_q[0] || victim.addr == line_q[1];
  assign victim_line  = victim.addr == line_q[1];

  always_comb begin
    victim_bad = 1'b0;
    if (victim_valid && victim_known && !line_looked[victim_line] && !line_evicting[victim_line]) begin
      for (int a = 0; a < NumCaching; a++) begin
        if (cache_q[a][victim_line] != CsI && !holder_in(
                a, victim.state, victim.owner, victim.sharers
            ))
          victim_bad = 1'b1;
        if (owned(cache_q[a][victim_line]) && !owner_in(a, victim.state, victim.owner))
          victim_bad = 1'b1;
      end
    end
    if (victim_valid && !victim_known) victim_bad = 1'b1;
  end

  // Decide only a lookup in flight, and act on none that the hazard ports cancel
  logic cancel_bad;

  assign cancel_bad = dec_valid && !inflight_q[dec.trk] ||
      first_pass && (line_looked[dec_line] || line_evicting[dec_line]);

  // At most one agent holds a line in E or M, and at most one owns it
  logic swmr_bad;

  always_comb begin
    swmr_bad = 1'b0;
    for (int l = 0; l < NumLines; l++) begin
      for (int a = 0; a < NumCaching; a++) begin
        for (int b = 0; b < NumCaching; b++) begin
          if (a != b && (cache_q[a][l] == CsE || cache_q[a][l] == CsM) && cache_q[b][l] != CsI)
            swmr_bad = 1'b1;
          if (a != b && owned(cache_q[a][l]) && owned(cache_q[b][l])) swmr_bad = 1'b1;
        end
      end
    end
  end

  // Tie the harness record to itself
  logic record_bad;

  always_comb begin
    record_bad = 1'b0;
    for (int t = 0; t < NumTrk; t++) begin
      if ((inflight_q[t] || looked_q[t] || fresh_q[t]) && !busy_q[t]) record_bad = 1'b1;
      if (repair_q[t] && !looked_q[t]) record_bad = 1'b1;
      if (busy_q[t] && trk_req_q[t].req.addr != line_q[trk_line_q[t]]) record_bad = 1'b1;
      if (busy_q[t] && int'(trk_req_q[t].req.src) >= NumSources) record_bad = 1'b1;
      if (busy_q[t] && pending_q[trk_req_q[t].req.src][trk_line_q[t]]) record_bad = 1'b1;
      for (int u = t + 1; u < NumTrk; u++) begin
        if (busy_q[t] && busy_q[u] && trk_line_q[t] == trk_line_q[u] &&
            trk_req_q[t].req.src == trk_req_q[u].req.src)
          record_bad = 1'b1;
        if (busy_q[t] && busy_q[u] && looked_q[t] && looked_q[u] && trk_line_q[t] == trk_line_q[u])
          record_bad = 1'b1;
      end
    end
    for (int e = 0; e < NumEvict; e++) begin
      if ((woken_q[e] || open_q[e] || writing_q[e]) && !evict_valid[e]) record_bad = 1'b1;
    end
  end

  logic agree_bad;

  assign agree_bad = lookup_bad || victim_bad || cancel_bad || swmr_bad;

`ifdef FORMAL
  // Start in reset for one cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Show a second transaction on a line that a first one left recorded,
  // and two released transactions on one line
  logic [NumLines-1:0]      decided_q;
  logic                     again_q;
  logic [NumLines-1:0][1:0] ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= '0;
      again_q   <= 1'b0;
      ended_q   <= '0;
    end else begin
      if (first_pass) begin
        decided_q[dec_line] <= 1'b1;
        if (decided_q[dec_line] && dec.state != SfI) again_q <= 1'b1;
      end
      for (int t = 0; t < NumTrk; t++) begin
        if (busy_q[t] && !busy_d[t] && ended_q[trk_line_q[t]] != 2'd2) begin
          ended_q[trk_line_q[t]] <= ended_q[trk_line_q[t]] + 2'd1;
        end
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      p_agree : assert (!agree_bad);
      p_agree_record : assert (!record_bad);
      c_agree_again : cover (again_q);
      c_agree_twice : cover (ended_q[0] == 2'd2 || ended_q[1] == 2'd2);
      c_agree_victim : cover (evict_job_take && evict_job.own_valid);
    end
  end
`endif

`ifndef SYNTHESIS
  a_agree_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lookup_bad)
  else $error("%m: a lookup acted on an entry that misses a holder or the owner");

  a_agree_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !victim_bad)
  else $error("%m: a victim left the filter without a holder or the owner");

  a_agree_cancel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cancel_bad)
  else $error("%m: a decision came without a lookup in flight or acted on a cancelled lookup");

  a_agree_swmr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !swmr_bad)
  else $error("%m: two agents hold a line against single writer or multiple readers");

  a_agree_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !record_bad)
  else $error("%m: the harness record of trackers and entries is inconsistent");
`endif

