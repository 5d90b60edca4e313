// Snoop unit testbench
module tb_shn_snoop;
  import shn_pkg::*;
  import shn_cfg_pkg::*;

  localparam int SliceId = 2;
  localparam int NumEntries = NumTrk + NumEvict;
  localparam int JobDepth = 8;
  localparam int PhaseCycles = 6000;
  localparam int DoneBound = NumEntries;
  localparam int Watchdog = 200_000;

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sf_job_valid;
  snp_job_t sf_job;
  logic sf_job_ready;
  logic trk_job_valid;
  snp_job_t trk_job;
  logic trk_job_ready;
  logic evict_job_valid;
  snp_job_t evict_job;
  logic evict_job_ready;
  logic snp_valid;
  snp_flit_t snp_flit;
  logic snp_credit;
  logic [SnpRspPorts-1:0] snp_rsp_valid;
  snp_rsp_t [SnpRspPorts-1:0] snp_rsp;
  logic [NumTrk-1:0] exp_trk;
  logic [NumEvict-1:0] exp_evict;
  logic done_valid;
  snp_done_t done;
  agent_mask_t active;
  logic [SnpRspPorts-1:0] err_valid;
  err_evt_t [SnpRspPorts-1:0] err;

  always #5 clk = ~clk;

  shn_snoop #(
      .SliceId(SliceId)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sf_job_valid_i   (sf_job_valid),
      .sf_job_i         (sf_job),
      .sf_job_ready_o   (sf_job_ready),
      .trk_job_valid_i  (trk_job_valid),
      .trk_job_i        (trk_job),
      .trk_job_ready_o  (trk_job_ready),
      .evict_job_valid_i(evict_job_valid),
      .evict_job_i      (evict_job),
      .evict_job_ready_o(evict_job_ready),
      .snp_valid_o      (snp_valid),
      .snp_flit_o       (snp_flit),
      .snp_credit_i     (snp_credit),
      .snp_rsp_valid_i  (snp_rsp_valid),
      .snp_rsp_i        (snp_rsp),
      .exp_trk_o        (exp_trk),
      .exp_evict_o      (exp_evict),
      .done_valid_o     (done_valid),
      .done_o           (done),
      .active_i         (active),
      .err_valid_o      (err_valid),
      .err_o            (err)
  );

  // ------------------------------------------------------------------
  // Model state
  // ------------------------------------------------------------------

  typedef struct {
    bit busy;
    bit fan;
    int owed;
    bit fwd;
    bit data;
    bit dirty;
    int pend_since;
  } entry_t;

  typedef struct {
    int due;
    snp_rsp_t rsp;
  } rsp_sched_t;

  int cycle = 0;
  int errors = 0;

  // job queue and head progress
  snp_job_t queue[$];
  bit own_sent;
  agent_mask_t inv_sent;
  bit evict_turn;
  int credits;

  // send awaiting its flit
  bit sent_last;
  bit sent_own_last;
  agent_mask_t inv_choice_last;
  snp_job_t sent_job_last;

  entry_t ent[NumEntries];
  bit done_exp;
  bit done_cand[NumEntries];
  bit err_exp[SnpRspPorts];
  snp_rsp_t err_rsp[SnpRspPorts];

  // stimulus state
  bit job_open[NumEntries];
  snp_job_t trk_backlog[$];
  snp_job_t evict_backlog[$];
  rsp_sched_t rsp_pending[$];
  int credit_due[$];
  int credits_initial;
  int credits_given;
  bit rsp_injected[SnpRspPorts];

  // knobs
  int job_pct = 30;
  int rsp_delay_max = 12;
  int credit_delay_max = 4;
  int inject_pct = 0;
  int flicker_pct = 0;
  int port_pct = 100;
  int group_pct = 0;
  int dup_pct = 0;
  bit jobs_on = 1;

  // statistics
  int jobs_taken = 0;
  int jobs_done = 0;
  int snoops_sent = 0;
  int rsp_taken = 0;
  int rsp_dropped = 0;
  int sf_refused = 0;
  int empty_jobs = 0;
  int three_taken = 0;
  int shared_takes = 0;
  int surplus_drops = 0;
  int three_drops = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check_eq(input string what, input logic [127:0] got,
                                   input logic [127:0] want);
    if (got !== want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
  endfunction

  // ------------------------------------------------------------------
  // Reference rules
  // ------------------------------------------------------------------

  function automatic int entry_of(input htxn_t htxn);
    if (htxn[HtxnW-1]) return NumTrk + int'(htxn[EvictW-1:0]);
    return int'(htxn[TrkW-1:0]);
  endfunction

  function automatic htxn_t htxn_of(input int idx);
    if (idx >= NumTrk) return evict_htxn(evict_t'(idx - NumTrk));
    return trk_htxn(trk_t'(idx));
  endfunction

  // reject IDs past either table
  function automatic bit htxn_known(input htxn_t htxn);
    if (htxn[HtxnW-1]) return int'(htxn[HtxnW-2:0]) < NumEvict;
    return int'(htxn[HtxnW-2:0]) < NumTrk;
  endfunction

  function automatic bit is_forwarding(input snp_op_e op);
    return op inside {SnpSharedFwd, SnpUniqueFwd, SnpOnceFwd};
  endfunction

  // owner snoop still to send
  function automatic bit own_due(input snp_job_t job);
    if (!job.own_valid || own_sent || !active[job.owner]) return 0;
    return !(is_caching(job.requester) && agent_t'(job.requester) == job.owner);
  endfunction

  // remaining SnpInv targets
  function automatic agent_mask_t inv_due(input snp_job_t job);
    agent_mask_t mask;
    if (!job.shr_valid) return '0;
    mask = shr_mask(job.sharers) & active & ~inv_sent;
    if (is_caching(job.requester)) mask[agent_t'(job.requester)] = 1'b0;
    if (job.own_valid || job.has_owner) mask[job.owner] = 1'b0;
    return mask;
  endfunction

  // log info of a dropped response
  function automatic logic [PaW-1:0] rsp_err_info(input snp_rsp_t rsp, input int port);
    logic [PaW-1:0] info;
    info = '0;
    info[7:0] = 8'(rsp.htxn);
    info[15:8] = 8'(rsp.src);
    info[18:16] = rsp.data ? 3'(DatSnpRespData) : 3'(RspSnpResp);
    info[19] = rsp.data;
    info[20] = port == SnpRspPorts - 1;
    return info;
  endfunction

  function automatic int ones(input agent_mask_t mask);
    int n;
    n = 0;
    for (int a = 0; a < NumCaching; a++) n += int'(mask[a]);
    return n;
  endfunction

  function automatic void model_reset();
    queue.delete();
    own_sent = 0;
    inv_sent = '0;
    evict_turn = 0;
    credits = 0;
    sent_last = 0;
    done_exp = 0;
    foreach (err_exp[p]) err_exp[p] = 0;
    foreach (ent[i]) begin
      ent[i].busy  = 0;
      ent[i].fan   = 0;
      ent[i].owed  = 0;
      done_cand[i] = 0;
      job_open[i]  = 0;
    end
    trk_backlog.delete();
    evict_backlog.delete();
    rsp_pending.delete();
    credit_due.delete();
    credits_initial = $urandom_range(15, 1);
    credits_given   = 0;
  endfunction

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------

  function automatic snp_job_t random_job(input int idx);
    snp_job_t job;
    int kind;
    job = snp_job_t'({$urandom, $urandom, $urandom, $urandom});
    job.htxn = htxn_of(idx);
    job.own_valid = $urandom_range(99) < 60;
    job.has_owner = $urandom_range(99) < 60;
    job.shr_valid = $urandom_range(99) < 70;
    job.owner = agent_t'($urandom_range(NumCaching - 1));
    kind = $urandom_range(3);
    case (kind)
      0: job.own_op = SnpSharedFwd;
      1: job.own_op = SnpUniqueFwd;
      2: job.own_op = SnpOnceFwd;
      default: job.own_op = SnpCleanInv;
    endcase
    if ($urandom_range(3) == 0) job.sharers = '0;
    if (idx >= NumTrk) begin
      job.own_op = SnpCleanInv;
      job.requester = home_node(SliceId);
      job.req_txn = '0;
    end else if ($urandom_range(5) == 0) begin
      job.requester = node_t'(IoNode);
    end else if ($urandom_range(3) == 0) begin
      job.requester = node_t'(job.owner);
    end else begin
      job.requester = node_t'($urandom_range(NumCaching - 1));
    end
    return job;
  endfunction

  function automatic int free_entry(input int first, input int count);
    int start;
    start = $urandom_range(count - 1);
    for (int k = 0; k < count; k++) begin
      if (!job_open[first+(start+k)%count]) return first + (start + k) % count;
    end
    return -1;
  endfunction

  // an earlier port of this cycle names the entry
  function automatic bit grouped(input htxn_t htxn, input int port);
    for (int other = 0; other < port; other++) begin
      if (snp_rsp_valid[other] && snp_rsp[other].htxn == htxn) return 1;
    end
    return 0;
  endfunction

  // drive one cycle of inputs
  task automatic drive();
    int idx;
    int pick;

    // offer a filter job regardless of ready
    sf_job_valid = 1'b0;
    sf_job = snp_job_t'({$urandom, $urandom, $urandom});
    if (jobs_on && $urandom_range(99) < job_pct) begin
      idx = free_entry(0, NumTrk);
      if (idx >= 0) begin
        sf_job_valid = 1'b1;
        sf_job = random_job(idx);
        job_open[idx] = 1;
      end
    end

    // hold tracker and eviction jobs until taken
    if (jobs_on && trk_backlog.size() < 4 && $urandom_range(99) < job_pct) begin
      idx = free_entry(0, NumTrk);
      if (idx >= 0) begin
        trk_backlog.push_back(random_job(idx));
        job_open[idx] = 1;
      end
    end
    if (jobs_on && evict_backlog.size() < 4 && $urandom_range(99) < job_pct) begin
      idx = free_entry(NumTrk, NumEvict);
      if (idx >= 0) begin
        evict_backlog.push_back(random_job(idx));
        job_open[idx] = 1;
      end
    end
    trk_job_valid = trk_backlog.size() > 0;
    trk_job = trk_job_valid ? trk_backlog[0] : snp_job_t'({$urandom, $urandom});
    evict_job_valid = evict_backlog.size() > 0;
    evict_job = evict_job_valid ? evict_backlog[0] : snp_job_t'({$urandom, $urandom});

    // Return due responses, SnpRespData on port 0 and SnpResp on the
    // two lanes, grouped on one entry when group_pct asks for it.
    for (int port = 0; port < SnpRspPorts; port++) begin
      snp_rsp_valid[port] = 1'b0;
      snp_rsp[port] = snp_rsp_t'({$urandom, $urandom});
      rsp_injected[port] = 0;
      pick = -1;
      if ($urandom_range(99) < port_pct) begin
        foreach (rsp_pending[k]) begin
          if (rsp_pending[k].due <= cycle && rsp_pending[k].rsp.data == (port == 0)) begin
            if (pick < 0 || $urandom_range(2) == 0) pick = k;
            if (port > 0 && $urandom_range(
                    99
                ) < group_pct && grouped(
                    rsp_pending[k].rsp.htxn, port
                )) begin
              pick = k;
              break;
            end
          end
        end
      end
      if (pick >= 0) begin
        snp_rsp_valid[port] = 1'b1;
        snp_rsp[port] = rsp_pending[pick].rsp;
        rsp_pending.delete(pick);
      end else if (port > 0 && $urandom_range(99) < dup_pct && snp_rsp_valid[port-1]) begin
        // repeat the response of the port before, as a faulty agent might
        snp_rsp_valid[port] = 1'b1;
        snp_rsp[port] = snp_rsp[port-1];
        snp_rsp[port].data = 1'b0;
      end else if ($urandom_range(99) < inject_pct) begin
        // inject a response nothing is owed
        snp_rsp[port] = snp_rsp_t'({$urandom, $urandom});
        idx = $urandom_range(NumEntries - 1);
        if ($urandom_range(3) != 0) snp_rsp[port].htxn = htxn_of(idx);
        if (!htxn_known(snp_rsp[port].htxn) || ent[entry_of(snp_rsp[port].htxn)].owed == 0) begin
          snp_rsp_valid[port] = 1'b1;
          rsp_injected[port]  = 1;
        end
      end
    end

    // return the depth, then per flit
    snp_credit = 1'b0;
    if (credits_given < credits_initial) begin
      snp_credit = 1'b1;
      credits_given++;
    end else if (credit_due.size() > 0 && credit_due[0] <= cycle) begin
      snp_credit = 1'b1;
      void'(credit_due.pop_front());
    end

    // toggle an agent now and then
    if ($urandom_range(99) < flicker_pct) begin
      active[$urandom_range(NumCaching-1)] = $urandom_range(1);
    end else if (flicker_pct == 0) begin
      active = '1;
    end
  endtask

  // ------------------------------------------------------------------
  // Checks and model update
  // ------------------------------------------------------------------

  task automatic observe();
    snp_job_t head;
    bit head_valid;
    bit own_now;
    agent_mask_t inv_now;
    bit send;
    bit send_own;
    bit pop;
    bit room;
    bit trk_take;
    bit evict_take;
    bit push;
    snp_job_t push_job;
    int idx;
    int head_idx;
    int rsp_idx[SnpRspPorts];
    bit rsp_take[SnpRspPorts];
    int left[NumEntries];
    int takes_here;
    int drops_here;
    agent_t tgt;

    // check last cycle's flit
    check_eq("snp_valid", 128'(snp_valid), 128'(sent_last));
    if (sent_last && snp_valid) begin
      check_eq("snp.src", 128'(snp_flit.src), 128'(home_node(SliceId)));
      check_eq("snp.txn", 128'(snp_flit.txn), 128'(sent_job_last.htxn));
      check_eq("snp.addr", 128'(snp_flit.addr), 128'(sent_job_last.addr));
      tgt = agent_t'(snp_flit.tgt);
      if (sent_own_last) begin
        check_eq("snp.op (owner)", 128'(snp_flit.op), 128'(sent_job_last.own_op));
        check_eq("snp.tgt (owner)", 128'(snp_flit.tgt), 128'(sent_job_last.owner));
      end else begin
        check_eq("snp.op (sharer)", 128'(snp_flit.op), 128'(SnpInv));
        if (!is_caching(snp_flit.tgt) || !inv_choice_last[tgt]) begin
          fail($sformatf("SnpInv to node %0d, not due", snp_flit.tgt));
        end else if (queue.size() > 0 && queue[0].htxn == sent_job_last.htxn) begin
          inv_sent[tgt] = 1'b1;
        end
      end
      if (is_forwarding(snp_op_e'(snp_flit.op)) || sent_job_last.htxn[HtxnW-1]) begin
        check_eq("snp.fwd_node", 128'(snp_flit.fwd_node), 128'(sent_job_last.requester));
        check_eq("snp.fwd_txn", 128'(snp_flit.fwd_txn), 128'(sent_job_last.req_txn));
      end
      schedule_response(sent_job_last, snp_op_e'(snp_flit.op), snp_flit.tgt);
      credit_due.push_back(cycle + $urandom_range(credit_delay_max, 1));
    end

    // check last cycle's done
    check_eq("done_valid", 128'(done_valid), 128'(done_exp));
    if (done_exp && done_valid) begin
      idx = entry_of(done.htxn);
      if (!htxn_known(done.htxn) || !done_cand[idx]) begin
        fail($sformatf("done for %0h, which has not finished", done.htxn));
      end else begin
        check_eq($sformatf("done.fwd %0h", done.htxn), 128'(done.fwd), 128'(ent[idx].fwd));
        check_eq($sformatf("done.data %0h", done.htxn), 128'(done.data), 128'(ent[idx].data));
        check_eq($sformatf("done.dirty %0h", done.htxn), 128'(done.dirty), 128'(ent[idx].dirty));
        ent[idx].busy = 0;
        job_open[idx] = 0;
        jobs_done++;
      end
    end

    // check the error event of each port
    for (int port = 0; port < SnpRspPorts; port++) begin
      check_eq($sformatf("err_valid[%0d]", port), 128'(err_valid[port]), 128'(err_exp[port]));
      if (err_exp[port] && err_valid[port]) begin
        check_eq($sformatf("err[%0d].code", port), 128'(err[port].code), 128'(ErrRspUnexpected));
        check_eq($sformatf("err[%0d].info", port), 128'(err[port].info), 128'(rsp_err_info(
                 err_rsp[port], port)));
      end
    end

    // check the expectation bits
    for (int i = 0; i < NumEntries; i++) begin
      bit expect_rsp;
      bit got;
      expect_rsp = ent[i].fan || ent[i].owed > 0;
      got = (i < NumTrk) ? exp_trk[i] : exp_evict[i-NumTrk];
      if (got !== expect_rsp) begin
        fail($sformatf("expectation of %0h: got %0b, expected %0b", htxn_of(i), got, expect_rsp));
      end
    end

    // check job acceptance
    room = queue.size() < JobDepth;
    check_eq("sf_job_ready", 128'(sf_job_ready), 128'(room));
    trk_take   = room && !sf_job_valid && trk_job_valid && (!evict_job_valid || !evict_turn);
    evict_take = room && !sf_job_valid && evict_job_valid && (!trk_job_valid || evict_turn);
    check_eq("trk job taken", 128'(trk_job_valid && trk_job_ready), 128'(trk_take));
    check_eq("evict job taken", 128'(evict_job_valid && evict_job_ready), 128'(evict_take));
    push = 0;
    if (sf_job_valid && room) begin
      push = 1;
      push_job = sf_job;
    end else if (trk_take) begin
      push = 1;
      push_job = trk_job;
      evict_turn = 1;
    end else if (evict_take) begin
      push = 1;
      push_job = evict_job;
      evict_turn = 0;
    end

    // hand refused filter jobs to trackers
    if (sf_job_valid && !room) begin
      trk_backlog.push_back(sf_job);
      sf_refused++;
    end
    if (trk_job_valid && trk_job_ready) void'(trk_backlog.pop_front());
    if (evict_job_valid && evict_job_ready) void'(evict_backlog.pop_front());

    // fan out the head job
    head_valid = queue.size() > 0;
    if (head_valid) head = queue[0];
    own_now = head_valid && own_due(head);
    inv_now = head_valid ? inv_due(head) : '0;
    send = head_valid && credits > 0 && (own_now || inv_now != '0);
    send_own = send && own_now;
    pop = head_valid && !(own_now && !send_own) && ones(inv_now) - int'(send && !send_own) == 0;
    if (head_valid && !own_now && inv_now == '0) empty_jobs++;
    sent_last = send;
    sent_own_last = send_own;
    inv_choice_last = inv_now;
    sent_job_last = head;

    // Count the responses in port order against what each entry still
    // owes, and drop the rest.
    foreach (ent[i]) left[i] = ent[i].owed;
    takes_here = 0;
    drops_here = 0;
    for (int port = 0; port < SnpRspPorts; port++) begin
      rsp_idx[port]  = entry_of(snp_rsp[port].htxn);
      rsp_take[port] = 0;
      if (snp_rsp_valid[port] && htxn_known(snp_rsp[port].htxn)) begin
        if (left[rsp_idx[port]] > 0) begin
          rsp_take[port] = 1;
          left[rsp_idx[port]]--;
        end else if (ent[rsp_idx[port]].owed > 0) begin
          surplus_drops++;
        end
      end
      if (rsp_injected[port] && rsp_take[port]) fail("injected response was owed");
      err_exp[port] = snp_rsp_valid[port] && !rsp_take[port];
      err_rsp[port] = snp_rsp[port];
      if (err_exp[port]) begin
        rsp_dropped++;
        drops_here++;
      end
      if (rsp_take[port]) takes_here++;
    end
    if (takes_here == SnpRspPorts) three_taken++;
    if (drops_here == SnpRspPorts) three_drops++;
    for (int port = 1; port < SnpRspPorts; port++) begin
      for (int other = 0; other < port; other++) begin
        if (rsp_take[port] && rsp_take[other] && rsp_idx[port] == rsp_idx[other]) shared_takes++;
      end
    end

    // collect finished jobs
    done_exp = 0;
    for (int i = 0; i < NumEntries; i++) begin
      done_cand[i] = ent[i].busy && !ent[i].fan && ent[i].owed == 0;
      if (done_cand[i]) begin
        done_exp = 1;
        if (cycle - ent[i].pend_since > DoneBound) begin
          fail($sformatf("done of %0h waits %0d cycles", htxn_of(i), cycle - ent[i].pend_since));
        end
      end else begin
        ent[i].pend_since = cycle;
      end
    end

    // update the model
    if (send) begin
      head_idx = entry_of(head.htxn);
      ent[head_idx].owed++;
      credits--;
      snoops_sent++;
      if (send_own) own_sent = 1;
    end
    if (snp_credit) credits++;
    for (int port = 0; port < SnpRspPorts; port++) begin
      if (rsp_take[port]) begin
        ent[rsp_idx[port]].owed--;
        if (snp_rsp[port].fwd) ent[rsp_idx[port]].fwd = 1;
        if (snp_rsp[port].data) ent[rsp_idx[port]].data = 1;
        if (snp_rsp[port].data && snp_rsp[port].dirty) ent[rsp_idx[port]].dirty = 1;
        rsp_taken++;
      end
    end
    if (pop) begin
      ent[entry_of(head.htxn)].fan = 0;
      void'(queue.pop_front());
      own_sent = 0;
      inv_sent = '0;
    end
    if (push) begin
      idx = entry_of(push_job.htxn);
      if (ent[idx].busy) fail($sformatf("second job for %0h", push_job.htxn));
      ent[idx].busy  = 1;
      ent[idx].fan   = 1;
      ent[idx].owed  = 0;
      ent[idx].fwd   = 0;
      ent[idx].data  = 0;
      ent[idx].dirty = 0;
      queue.push_back(push_job);
      jobs_taken++;
    end
  endtask

  // schedule the agent's answer
  function automatic void schedule_response(input snp_job_t job, input snp_op_e op,
                                            input node_t tgt);
    rsp_sched_t item;
    item.due = cycle + $urandom_range(rsp_delay_max, 1);
    item.rsp = snp_rsp_t'({$urandom, $urandom});
    item.rsp.htxn = job.htxn;
    item.rsp.src = tgt;
    item.rsp.fwd = is_forwarding(op) && $urandom_range(1);
    item.rsp.data = !item.rsp.fwd && $urandom_range(2) == 0;
    item.rsp.dirty = $urandom_range(1);
    rsp_pending.push_back(item);
  endfunction

  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > Watchdog) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    #1;
    drive();
    @(negedge clk);
    observe();
  endtask

  function automatic int open_jobs();
    int n;
    n = 0;
    foreach (job_open[i]) n += int'(job_open[i]);
    return n;
  endfunction

  // Leave reset with jobs from the tracker table and the eviction engine
  // waiting together, so the first turn after reset is seen.
  task automatic reset_unit();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    sf_job_valid = 1'b0;
    trk_job_valid = 1'b0;
    evict_job_valid = 1'b0;
    snp_rsp_valid = '0;
    snp_credit = 1'b0;
    model_reset();
    repeat (2) @(posedge clk);
    trk_backlog.push_back(random_job(0));
    job_open[0] = 1;
    evict_backlog.push_back(random_job(NumTrk));
    job_open[NumTrk] = 1;
    #1;
    rst_n = 1'b1;
    @(negedge clk);
    if (snp_valid || done_valid || err_valid != '0 || exp_trk != '0 || exp_evict != '0)
      fail("outputs active after reset");
  endtask

  task automatic run_phase(input string name, input int cycles);
    for (int c = 0; c < cycles; c++) step();
    $display("[%0d] %s: %0d jobs taken, %0d done, %0d snoops, %0d responses, %0d dropped", cycle,
             name, jobs_taken, jobs_done, snoops_sent, rsp_taken, rsp_dropped);
    $display("[%0d] %s: %0d cycles with three taken, %0d shared takes, %0d surplus drops", cycle,
             name, three_taken, shared_takes, surplus_drops);
  endtask

  task automatic drain();
    jobs_on = 0;
    inject_pct = 0;
    rsp_delay_max = 4;
    credit_delay_max = 2;
    while (open_jobs() > 0 && cycle < Watchdog - 100) step();
    repeat (8) step();
    if (open_jobs() != 0) fail($sformatf("%0d jobs never reported done", open_jobs()));
    jobs_on = 1;
  endtask

  initial begin
    sf_job_valid = 1'b0;
    sf_job = '0;
    trk_job_valid = 1'b0;
    trk_job = '0;
    evict_job_valid = 1'b0;
    evict_job = '0;
    snp_rsp_valid = '0;
    snp_rsp = '0;
    snp_credit = 1'b0;
    active = '1;
    $display("snoop: build %s, %0d trackers, %0d eviction entries, %0d agents", BuildName, NumTrk,
             NumEvict, NumCaching);

    for (int round = 0; round < 3; round++) begin
      reset_unit();
      $display("[%0d] reset %0d: %0d SNP credits", cycle, round, credits_initial);

      // run steady traffic
      job_pct = 25;
      rsp_delay_max = 12;
      credit_delay_max = 4;
      run_phase("steady", PhaseCycles);

      // fill the queue behind slow agents
      job_pct = 90;
      rsp_delay_max = 60;
      credit_delay_max = 30;
      run_phase("slow agents", PhaseCycles);

      // flicker agents and inject strays
      job_pct = 40;
      rsp_delay_max = 20;
      credit_delay_max = 6;
      flicker_pct = 5;
      inject_pct = 20;
      run_phase("active mask and stray responses", PhaseCycles);
      flicker_pct = 0;
      inject_pct = 0;

      // answer in bursts on every port, grouped on one entry
      job_pct = 60;
      rsp_delay_max = 3;
      credit_delay_max = 1;
      group_pct = 70;
      run_phase("three responses a cycle", PhaseCycles);

      // repeat responses on the lanes and inject strays on every port
      dup_pct = 30;
      inject_pct = 30;
      run_phase("surplus responses", PhaseCycles);
      group_pct  = 0;
      dup_pct    = 0;
      inject_pct = 0;

      // drain in the last round only
      if (round == 2) drain();
    end

    $display("[%0d] end: %0d jobs taken, %0d done, %0d with nothing to send, %0d refused to S4",
             cycle, jobs_taken, jobs_done, empty_jobs, sf_refused);
    if (snoops_sent == 0 || rsp_dropped == 0 || sf_refused == 0 || empty_jobs == 0)
      fail("stimulus missed a case");
    if (three_taken == 0 || shared_takes == 0 || surplus_drops == 0 || three_drops == 0)
      fail("stimulus missed a case of several responses a cycle");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
