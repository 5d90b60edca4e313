// Retry, grant and back-pressure tests

line_t qos_cursor[TbSlices];

typedef struct {
  int agent;
  int txn;
} qos_req_t;

// a line of the slice that no earlier request of the run has used
function automatic line_t fresh_line(int slice);
  line_t l;
  if (qos_cursor[slice] == '0) qos_cursor[slice] = line_t'(42'h3000000);
  l = env.next_line(slice, qos_cursor[slice]);
  qos_cursor[slice] = l + 1;
  return l;
endfunction

function automatic bit was_retried(qos_req_t r);
  return env.ag[r.agent].reqs.exists(r.txn) && env.ag[r.agent].reqs[r.txn].retried;
endfunction

function automatic bit in_flight(qos_req_t r);
  return env.ag[r.agent].reqs.exists(r.txn);
endfunction

// the home has not yet seen the resend of a retried request
function automatic bit resend_owed(qos_req_t r);
  int k;
  k = env.ref_model.key(r.agent, r.txn);
  return !env.ref_model.by_key.exists(k) || env.ref_model.by_key[k].req.allow_retry;
endfunction

// Fill slice 0 with reads of one class that wait on memory: every shared tracker and the
// class's own reserved tracker, then `extra` more that must be retried.
task automatic hold_trackers(int cls, int extra, string what);
  qos_req_t sent[$];
  qos_req_t r;
  int count;
  int usable;
  int grants_before;
  usable = NumTrk - NumQos + 1;
  count = usable + extra;
  grants_before = env.ref_model.grant_seq[0].size();
  note($sformatf(
       "%s: %0d reads of class %0d into slice 0, %0d trackers usable by the class",
       what,
       count,
       cls,
       usable
       ));

  // send them from agents 0 to 3
  for (int i = 0; i < count; i++) begin
    r.agent = i % 4;
    r.txn   = env.ag[r.agent].issue(ReqReadShared, fresh_line(0), qos_t'(cls));
    sent.push_back(r);
  end
  wait_cycles(count + 100);

  // check that exactly the last `extra` were retried
  for (int i = 0; i < count; i++) begin
    if (!in_flight(sent[i])) begin
      fail($sformatf("%s: read %0d of the fill finished while memory was held", what, i));
      continue;
    end
    if (was_retried(sent[i]) != (i >= usable))
      fail($sformatf(
           "%s: read %0d of %0d of class %0d %s",
           what,
           i,
           count,
           cls,
           was_retried(
               sent[i]
           ) ? "retried with a tracker free" : "took a tracker that should not exist"
           ));
  end
  if (env.ref_model.grant_seq[0].size() != grants_before)
    fail($sformatf("%s: CreditGrant sent while every tracker waited on memory", what));
endtask

// The class's reserved tracker must be free: one read of the class takes it, a second is retried.
task automatic probe_reserved(int cls, string what);
  qos_req_t first;
  qos_req_t second;
  first.agent = 6;
  first.txn   = env.ag[6].issue(ReqReadShared, fresh_line(0), qos_t'(cls));
  wait_cycles(60);
  second.agent = 7;
  second.txn   = env.ag[7].issue(ReqReadShared, fresh_line(0), qos_t'(cls));
  wait_cycles(60);
  if (!in_flight(first) || was_retried(first))
    fail($sformatf("%s: the reserved tracker of class %0d was not free", what, cls));
  else if (!in_flight(second) || !was_retried(second))
    fail($sformatf("%s: a second read of class %0d was not retried", what, cls));
  else note($sformatf("%s: class %0d reserved tracker taken, next read retried", what, cls));
endtask

// retry bookkeeping of the model is empty and every link credit is back
task automatic check_retry_drained(string what);
  int total;
  total = 0;
  for (int q = 0; q < NumQos; q++) total += env.ref_model.grants[q];
  for (int s = 0; s < TbSlices; s++) begin
    for (int q = 0; q < NumQos; q++) begin
      if (env.ref_model.retry_fifo[s][q].size() != 0)
        fail($sformatf(
             "%s: slice %0d class %0d still has %0d agents waiting",
             what,
             s,
             q,
             env.ref_model.retry_fifo[s][q].size()
             ));
      for (int a = 0; a <= NumCaching; a++)
      if (env.ref_model.grant_out[s][a][q] != 0)
        fail($sformatf("%s: slice %0d granted class %0d to agent %0d with no resend", what, s, q, a
             ));
    end
    if (env.credits[s][ChReq] != ReqBufDepth || env.credits[s][ChRsp] != RspInDepth ||
        env.credits[s][ChRspLane1] != env.init_credits[s][ChRspLane1] ||
        env.credits[s][ChDat] != DatInDepth)
      fail($sformatf(
           "%s: slice %0d holds inbound credits back when idle (REQ %0d RSP %0d and %0d DAT %0d)",
           what,
           s,
           env.credits[s][ChReq],
           env.credits[s][ChRsp],
           env.credits[s][ChRspLane1],
           env.credits[s][ChDat]
           ));
  end
  if (total != env.ref_model.retries || env.ref_model.resends != env.ref_model.retries)
    fail($sformatf(
         "%s: %0d RetryAck, %0d CreditGrant and %0d resends",
         what,
         env.ref_model.retries,
         total,
         env.ref_model.resends
         ));
  else
    note($sformatf(
         "%s: %0d RetryAck, %0d CreditGrant and %0d resends",
         what,
         env.ref_model.retries,
         total,
         env.ref_model.resends
         ));
endtask

int window_grants[NumQos];

// Every agent keeps a number of reads of its class (agent number mod 4) in flight, alternating
// between the slices. Grants per class are counted after the warm-up.
task automatic stream_reads(int agents, int per_agent, int warmup, int cycles, string what);
  int side[NumCaching];
  int at_start[NumQos];
  int s;
  for (int a = 0; a < agents; a++) begin
    side[a] = a % 2;
    env.ag[a].drop_fills = 1;
  end
  for (int c = 0; c < warmup + cycles; c++) begin
    if (c == warmup) foreach (at_start[q]) at_start[q] = env.ref_model.grants[q];
    for (int a = 0; a < agents; a++) begin
      if (env.ag[a].outstanding() >= per_agent) continue;
      s = side[a];
      side[a] = 1 - side[a];
      void'(env.ag[a].issue(ReqReadShared, fresh_line(s), qos_t'(a % NumQos), s));
    end
    @(posedge clk);
    if (c % 2000 == 1999)
      note($sformatf(
           "%s: %0d transactions completed, %0d retried", what, completed, env.ref_model.retries));
  end
  foreach (window_grants[q]) window_grants[q] = env.ref_model.grants[q] - at_start[q];
endtask

// ------------------------------------------------------------------

task automatic test_retry_qos();
  int expect_seq[$];
  int base;
  int agents;
  int per_agent;
  int window;
  int in_window[NumQos];
  real mean[NumQos];
  int fills[2] = '{0, NumQos - 1};
  int fill;
  string order;

  // reserved trackers and the class order of shared grants
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 3000;
  for (int a = 0; a < NumCaching; a++) env.ag[a].drop_fills = 1;
  foreach (fills[f]) begin
    fill = fills[f];
    hold_trackers(fill, 2, "retry_qos");
    for (int q = 0; q < NumQos; q++) if (q != fill) probe_reserved(q, "retry_qos");

    // shared trackers free first and go to the highest waiting class
    base = env.ref_model.grant_seq[0].size();
    expect_seq.delete();
    for (int q = NumQos - 1; q >= 0; q--) begin
      expect_seq.push_back(q);
      if (q == fill) expect_seq.push_back(q);
    end
    wait_quiet(20000);
    if (env.ref_model.grant_seq[0].size() < base + expect_seq.size())
      fail($sformatf(
           "retry_qos: %0d grants after the release, expected %0d",
           env.ref_model.grant_seq[0].size() - base,
           expect_seq.size()
           ));
    else
      foreach (expect_seq[i])
      if (env.ref_model.grant_seq[0][base+i] != expect_seq[i])
        fail($sformatf(
             "retry_qos: grant %0d after the release went to class %0d, expected %0d",
             i,
             env.ref_model.grant_seq[0][base+i],
             expect_seq[i]
             ));
    order = "";
    for (int i = base; i < env.ref_model.grant_seq[0].size() && i < base + expect_seq.size(); i++)
    order = {order, $sformatf(" %0d", env.ref_model.grant_seq[0][i])};
    note($sformatf("retry_qos: release after a class %0d fill granted classes%s", fill, order));
  end

  // every class keeps requesting into both slices
  agents = (NumCaching > 16) ? 16 : NumCaching;
  per_agent = (3 * NumTrk) / agents + 2;
  window = 8000;
  env.cfg.mem_lat = 200;
  note($sformatf(
       "retry_qos: %0d agents, %0d reads each in flight, classes by agent number", agents, per_agent
       ));
  stream_reads(agents, per_agent, 1000, window, "retry_qos");
  foreach (in_window[q]) in_window[q] = window_grants[q];
  wait_quiet(40000);
  env.cfg.mem_fixed = 0;

  // report and check the classes
  for (int q = 0; q < NumQos; q++) begin
    mean[q] = env.ref_model.grants[q] == 0 ? 0.0 :
        real'(env.ref_model.wait_sum[q]) / real'(env.ref_model.grants[q]);
    note($sformatf(
         "retry_qos: class %0d got %0d grants in %0d saturated cycles, %0d in all, wait mean %0.1f max %0d",
         q,
         in_window[q],
         window,
         env.ref_model.grants[q],
         mean[q],
         env.ref_model.wait_max[q]
         ));
    if (in_window[q] == 0)
      fail($sformatf("retry_qos: class %0d got no CreditGrant while every class requested", q));
  end
  if (mean[NumQos-1] > mean[0])
    fail($sformatf("retry_qos: class %0d waited longer than class 0 on average", NumQos - 1));
  check_retry_drained("retry_qos");
endtask

// ------------------------------------------------------------------

task automatic test_backpressure_links();
  int agents;
  string stalls;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  note("backpressure_links: every link and memory channel stalled in long stretches under traffic");

  // outbound credits withheld, inbound senders paused and credits late
  env.cfg.credit_bp = 1;
  env.cfg.credit_bp_on = 600;
  env.cfg.credit_bp_off = 400;
  env.cfg.in_bp = 1;
  env.cfg.in_bp_on = 300;
  env.cfg.in_bp_off = 300;
  env.cfg.credit_lag = 40;

  // memory ready low at random and in stretches, R and B held back
  env.cfg.axi_bp = 1;
  env.cfg.axi_bp_on = 500;
  env.cfg.axi_bp_off = 300;
  env.cfg.ar_ready_pct = 50;
  env.cfg.aw_ready_pct = 50;
  env.cfg.w_ready_pct = 50;
  env.cfg.r_stall_pct = 30;

  // reads, writebacks, writes and atomics of every class
  env.cfg.qos_mix = 4;
  env.cfg.ro_pct = 5;
  io_traffic_knobs();
  start_traffic(agents, 8, 12);
  for (int i = 0; i < 8; i++) begin
    wait_cycles(2500);
    check_filter_covers(1);
    note($sformatf(
         "backpressure_links: %0d transactions completed, %0d writes and %0d atomics",
         completed,
         env.io.writes_done,
         env.io.atomics_done
         ));
  end

  // Drain the random traffic before the agents start dropping their fills, because a dirty
  // line granted to them then would be lost.
  env.cfg.traffic = 0;
  env.io.enabled  = 0;
  wait_quiet(40000);

  // every tracker taken and retries granted while the stalls go on
  stream_reads(agents, (3 * NumTrk) / agents + 2, 0, 5000, "backpressure_links");
  foreach (window_grants[q])
    if (window_grants[q] == 0)
      fail($sformatf("backpressure_links: class %0d got no CreditGrant under the stalls", q));
  env.cfg.credit_bp = 0;
  env.cfg.in_bp = 0;
  env.cfg.credit_lag = 0;
  env.cfg.axi_bp = 0;

  // every kind of stall took place
  for (int s = 0; s < TbSlices; s++) begin
    stalls = "";
    for (int c = 0; c < 5; c++) begin
      stalls = {stalls, $sformatf(" %0d", env.mem[s].stall_cycles[c])};
      if (env.mem[s].stall_cycles[c] == 0)
        fail($sformatf("backpressure_links: slice %0d memory channel %0d never stalled", s, c));
    end
    note($sformatf(
         "backpressure_links: slice %0d AR AW W R B stalled for%s cycles, home held R %0d and B %0d cycles",
         s,
         stalls,
         env.mem[s].r_held,
         env.mem[s].b_held
         ));
    note($sformatf(
         "backpressure_links: slice %0d senders paused with credits on REQ %0d, RSP %0d, DAT %0d cycles",
         s,
         env.in_paused[s][ChReq],
         env.in_paused[s][ChRsp],
         env.in_paused[s][ChDat]
         ));
    for (int c = ChReq; c <= ChDat; c++)
    if (env.in_paused[s][c] == 0)
      fail($sformatf("backpressure_links: slice %0d inbound channel %0d never paused", s, c));
    if (env.mem[s].reads == 0 || env.mem[s].writes == 0)
      fail($sformatf(
           "backpressure_links: slice %0d saw %0d reads and %0d writes",
           s,
           env.mem[s].reads,
           env.mem[s].writes
           ));
  end
  if (env.io.writes_done == 0 || env.io.atomics_done == 0) fail("no write or atomic completed");
endtask

// ------------------------------------------------------------------

task automatic test_offboard_retry();
  int a;
  line_t x;
  qos_req_t read_1;
  qos_req_t read_2;
  qos_req_t mine;
  qos_req_t evict;
  qos_req_t other;
  qos_req_t late;
  tb_txn t;
  logic [31:0] v;
  int n;
  bit saw_wait;
  a = 5;
  note("offboard_retry: agent 5 has a read and an Evict retried when its offboarding starts");

  // agent 5 holds a line in E
  x = fresh_line(0);
  request(a, ReqReadShared, x);
  void'(expect_state(a, x, CsE));

  // every shared tracker, and the reserved trackers of classes 0, 1 and 2
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 1500;
  for (int i = 0; i < 4; i++) env.ag[i].drop_fills = 1;
  hold_trackers(0, 0, "offboard_retry");
  read_1.agent = 6;
  read_1.txn = env.ag[6].issue(ReqReadShared, fresh_line(0), 1);
  read_2.agent = 6;
  read_2.txn = env.ag[6].issue(ReqReadShared, fresh_line(0), 2);

  // agent 5 retried in classes 1 and 2, agent 7 queued behind it in class 1
  mine.agent = a;
  mine.txn = env.ag[a].issue(ReqReadShared, fresh_line(0), 1);
  evict.agent = a;
  evict.txn = env.ag[a].issue(ReqEvict, x, 2);
  other.agent = 7;
  other.txn = env.ag[7].issue(ReqReadShared, fresh_line(0), 1);
  wait_cycles(100);
  if (was_retried(read_1) || was_retried(read_2))
    fail("offboard_retry: a reserved tracker of class 1 or 2 was not free");
  if (!was_retried(mine) || !was_retried(evict) || !was_retried(other)) begin
    fail("offboard_retry: the requests meant to wait were not retried");
    return;
  end
  env.ag[a].reqs[mine.txn].expect_err = 1;

  // offboard while the retries wait, then send one more read
  offboard_all(a, "offboard_retry");
  late.agent = a;
  late.txn = env.ag[a].issue(ReqReadShared, fresh_line(0), 1, -1, 1);

  // the offboarding must not pass step 1 before both retries were resent
  n = 0;
  saw_wait = 0;
  do begin
    apb_read(0, RegStatus, v);
    n += 4;
    if (offb_step(v) == 1 && (resend_owed(mine) || resend_owed(evict))) saw_wait = 1;
    if (offb_step(v) > 1 && (resend_owed(mine) || resend_owed(evict)))
      fail($sformatf(
           "offboard_retry: step %0d reached before agent %0d resent its retries", offb_step(v), a
           ));
  end while (!v[StOffbDone] && n < 40 * SfSets);
  if (!saw_wait) fail("offboard_retry: step 1 never seen waiting for the retries");
  offboard_finish(a, "offboard_retry");
  wait_quiet(20000);

  // the read's resend and the late read got the error flag, the Evict was served
  t = env.ref_model.by_key[env.ref_model.key(a, mine.txn)];
  if (t.req.allow_retry || !t.is_err || !t.err_seen)
    fail("offboard_retry: the resent read was not answered with the error flag");
  t = env.ref_model.by_key[env.ref_model.key(a, evict.txn)];
  if (t.req.allow_retry || t.is_err || !t.done)
    fail("offboard_retry: the resent Evict was not served");
  t = env.ref_model.by_key[env.ref_model.key(a, late.txn)];
  if (t.status == StRetried || !t.err_seen)
    fail("offboard_retry: the read sent during offboarding was not answered with the error flag");
  expect_err_exact(7, 2);

  // no reserved tracker was kept for the departed agent
  env.cfg.mem_lat = 3000;
  hold_trackers(0, 0, "offboard_retry");
  for (int q = 1; q < NumQos; q++) probe_reserved(q, "offboard_retry");
  wait_quiet(20000);
  env.cfg.mem_fixed = 0;
  check_retry_drained("offboard_retry");
  offboard_return(a, fresh_line(1));
endtask

task automatic run_qos_tests(string name, output bit found);
  found = 1;
  case (name)
    "retry_qos": test_retry_qos();
    "backpressure_links": test_backpressure_links();
    "offboard_retry": test_offboard_retry();
    default: found = 0;
  endcase
endtask
