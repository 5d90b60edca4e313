// Functional cover points of the reference model

  // Keep the counts in the package, because a reset of the home builds a new environment.
  int unsigned cover_count[string];

  function automatic void cover_hit(string bin, int unsigned times = 1);
    if (times == 0) return;
    cover_count[bin] = cover_count.exists(bin) ? cover_count[bin] + times : times;
  endfunction

  // one line per bin, then the number of bins, for the coverage report
  function automatic void cover_report();
    foreach (cover_count[bin]) $display("cover bin %s %0d", bin, cover_count[bin]);
    $display("cover bins %0d", cover_count.size());
  endfunction

  function automatic string cover_state(sf_state_e st);
    case (st)
      SfS: return "S";
      SfE: return "E";
      SfO: return "O";
      default: return "I";
    endcase
  endfunction

  function automatic string cover_op(req_op_e op);
    string s;
    s = op.name();
    return s.substr(3, s.len() - 1);
  endfunction

  // any agent holding the line dirty, in its cache or its writeback buffer
  function automatic bit cover_dirty_holder(tb_env env, line_t line);
    for (int a = 0; a < NumCaching; a++) begin
      if (env.ag[a].cache.exists(line) &&
          (env.ag[a].cache[line].dirty || env.ag[a].cache[line].st == CsM))
        return 1'b1;
      if (env.ag[a].wbuf.exists(line) &&
          (env.ag[a].wbuf[line].dirty || env.ag[a].wbuf[line].st == CsM))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // first request error of the interface's table that applies
  function automatic string cover_error_cause(tb_ref m, tb_txn t);
    req_flit_t f;
    bit [NumCaching-1:0] act;
    f = t.req;
    if (t.slice != home_slice(f.addr)) return "slice";
    if (int'(f.op) > int'(ReqAtomic)) return "opcode_undefined";
    if (int'(f.src) == IoNode &&
        !(f.op inside {ReqReadOnce, ReqWriteFull, ReqWritePartial, ReqAtomic}))
      return "opcode_io_caching";
    if (f.op == ReqAtomic && int'(f.aop) > int'(AtoUmax)) return "atomic_aop";
    if (f.op == ReqAtomic && m.io_op_error(f)) return "atomic_offset";
    if (!is_caching(f.src) && int'(f.src) != IoNode) return "agent_undefined";
    act = m.active_in(t.slice);
    if (is_caching(f.src) && !act[int'(f.src)]) return "agent_inactive";
    if (int'(f.src) == m.offb_agent &&
        f.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqReadOnce, ReqAtomic})
      return "agent_offboarding";
    return "resend_without_grant";
  endfunction

  // request at the REQ port, before it joins its line's chain
  function automatic void cover_arrival(tb_ref m, tb_txn t);
    tb_txn h;
    if (t.is_err) begin
      cover_hit({"err.cause.", cover_error_cause(m, t)});
      return;
    end
    h = m.head(t.line);
    t.cov_busy = h != null && h.started && !h.done;
    if (t.cov_busy && h.got_resp && h.ack_due && !h.got_ack)
      cover_hit("race.3.request_waits_for_compack");
    if (t.req.op == ReqCleanUnique) t.cov_dirty_owner = cover_dirty_holder(m.env, t.line);
  endfunction

  // an earlier write of the line posted and not yet answered by B when the read arrived
  function automatic bit cover_write_pending(tb_ref m, tb_txn t);
    if (m.unacked_wr.exists(t.line))
      foreach (m.unacked_wr[t.line][i]) if (m.unacked_wr[t.line][i] != t) return 1'b1;
    if (m.env.mem[t.slice].b_at.exists(t.line) && m.env.mem[t.slice].b_at[t.line] > t.t_req)
      return 1'b1;
    return 1'b0;
  endfunction

  // lookup, with the entry as found and before the transaction changes it
  function automatic void cover_lookup(tb_ref m, tb_txn t, tb_dir d, sf_state_e st, int owner);
    int r;
    string op;
    string state;
    bit precise;
    r = t.src;
    op = cover_op(t.req.op);
    state = cover_state(st);
    if (t.cov_busy) cover_hit("race.1.same_line_waits");

    // sharer format of the large build
    if (!SfPrecise && st inside {SfS, SfO})
      cover_hit({"format.", d.coarse ? "coarse." : "pointer.", state});
    if (!SfPrecise && d.coarse && st == SfO && owner >= 0 && d.groups[owner/GroupSize])
      cover_hit("format.coarse_covers_owner");

    // a request from the recorded owner has a group of its own
    if (t.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique} && owner == r &&
        st inside {SfE, SfO}) begin
      cover_hit({"owner.", op, ".", state});
      return;
    end

    case (t.req.op)
      ReqReadShared, ReqReadUnique, ReqReadOnce: cover_hit({"row.", op, ".", state});
      ReqCleanUnique: begin
        precise = r < NumCaching && d.precise(r) && st != SfI;
        cover_hit({"row.CleanUnique.", precise ? "precise." : "other.", state});
        if (!precise && r < NumCaching) cover_hit("race.6.cleanunique_converted");
        if (precise && st == SfO && t.cov_dirty_owner) cover_hit("race.7.cleanunique_dirty_owner");
      end
      ReqWriteBack: begin
        if (owner == r && st inside {SfE, SfO}) cover_hit({"row.WriteBack.owner.", state});
        else cover_hit("row.WriteBack.other");
      end
      ReqEvict: begin
        if (owner == r && st inside {SfE, SfO}) cover_hit({"row.Evict.owner.", state});
        else if (r < NumCaching && d.precise(r) && st inside {SfS, SfO})
          cover_hit({"row.Evict.sharer.", state});
        else cover_hit("row.Evict.other");
      end
      default: ;
    endcase
  endfunction

  // lookup, with the entry the transaction leaves
  function automatic void cover_lookup_end(tb_ref m, tb_txn t, tb_dir d, bit was_coarse);
    if (!SfPrecise && !was_coarse && d.coarse) cover_hit("format.enter_coarse");
    if (!SfPrecise && was_coarse && !d.coarse &&
        t.req.op inside {ReqReadUnique, ReqCleanUnique, ReqWriteFull, ReqWritePartial, ReqAtomic})
      cover_hit("format.leave_coarse");
    if (t.phase2 >= 0) cover_hit("race.2.two_phase");
    if (t.from_mem && t.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqReadOnce} &&
        cover_write_pending(m, t))
      cover_hit("race.10.read_meets_write");
  endfunction

  // answer to a forwarding snoop: 0 forwarded, 1 SnpResp without the line, 2 SnpRespData
  function automatic void cover_forward(tb_txn t, snp_op_e op, int answer);
    if (!(t.found inside {SfE, SfO})) return;
    cover_hit({"fwd.", op.name(), ".", cover_state(t.found), answer == 0 ? ".with" : ".without"});
    if (answer == 1 && t.found == SfE) cover_hit("race.8.silent_drop_fwd");
  endfunction

  function automatic void cover_done(tb_txn t);
    if (t.is_err) return;
    if (t.req.op inside {ReqReadUnique, ReqCleanUnique} && t.inv_sent > 0)
      cover_hit("race.2.unique_grant_after_acks");
    if (t.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqReadOnce} &&
        t.expect_data && t.from_mem && !t.fwd_missing && !t.cov_ar)
      cover_hit("mem.read_from_buffer");
  endfunction

  // snoop arriving at a caching agent that has its own request on the line
  function automatic void cover_snoop(tb_agent ag, snp_flit_t f, bit in_wbuf);
    tb_ref m;
    tb_txn s;
    req_op_e op;
    int slice;
    string via;
    if (!ag.line_txn.exists(f.addr) || !ag.reqs.exists(ag.line_txn[f.addr])) return;
    m = ag.env.ref_model;
    if (m.is_evict_htxn(int'(f.txn))) return;
    op = ag.reqs[ag.line_txn[f.addr]].op;
    if (!(op inside {ReqWriteBack, ReqEvict})) begin
      cover_hit("race.9.snoop_meets_own_request");
      return;
    end
    if (!in_wbuf) return;

    // find the snooping transaction, by its tracker or as the head of the line
    slice = int'(f.src) - HomeBase;
    s = null;
    if (slice >= 0 && slice < TbSlices && m.by_htxn[slice].exists(int'(f.txn)))
      s = m.by_htxn[slice][int'(f.txn)];
    if (s == null || s.line != f.addr || s.done) s = m.head(f.addr);

    via = f.op.name();
    if (f.op == SnpInv) begin
      if (s == null || s.req.op != ReqCleanUnique) return;
      via = "SnpInv_CleanUnique";
    end
    if (op == ReqWriteBack) cover_hit({"race.4.WriteBack.", via});
    else if (f.op != SnpCleanInv && f.op != SnpOnceFwd) cover_hit({"race.5.Evict.", via});
  endfunction
