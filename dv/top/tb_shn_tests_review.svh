// Offboarding and counted grants at a stalled REQ head

localparam int ReviewDepart = 6;
localparam int ReviewInactive = 7;

// Answer a request in the model with the error flag although it reached the port before the
// offboarding began. It must still be pending, so the model has not started it on its line.
function automatic void refuse_in_model(int agent, int txn, string what);
  tb_txn t;
  tb_txn kept[$];
  int k;
  k = env.ref_model.key(agent, txn);
  if (!env.ref_model.by_key.exists(k)) begin
    fail($sformatf("%s: agent %0d txn %0d never reached the port", what, agent, txn));
    return;
  end
  t = env.ref_model.by_key[k];
  if (t.status != StPending) begin
    fail($sformatf("%s: %s was answered before the offboarding began", what, t.name()));
    return;
  end
  t.is_err  = 1'b1;
  t.ack_due = t.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique};

  // Rebuild the line's queue, because Verilator cannot delete from a queue held in an
  // associative array of a class member.
  foreach (env.ref_model.lineq[t.line][i])
  if (env.ref_model.lineq[t.line][i] != t) kept.push_back(env.ref_model.lineq[t.line][i]);
  env.ref_model.lineq[t.line] = kept;
endfunction

// let the memory read of one line return now
function automatic void release_one_read(int slice, line_t line);
  foreach (env.mem[slice].rds[i])
  if (env.mem[slice].rds[i].line == line) env.mem[slice].rds[i].due = cycle;
endfunction

// a request reached the port and has no answer yet
function automatic bit waits_in_buffer(int agent, int txn);
  int k;
  k = env.ref_model.key(agent, txn);
  return env.ref_model.by_key.exists(
      k
  ) && env.ref_model.by_key[k].status == StPending && !env.ref_model.by_key[k].got_resp;
endfunction

// Take every tracker of slice 0 with reads that wait on memory.
task automatic fill_all_trackers(string what);
  qos_req_t r;
  int reserved[$];
  hold_trackers(NumQos - 1, 0, what);
  for (int q = 0; q < NumQos - 1; q++) begin
    r.agent = 4;
    r.txn   = env.ag[4].issue(ReqReadShared, fresh_line(0), qos_t'(q));
    reserved.push_back(r.txn);
  end
  wait_cycles(60);
  foreach (reserved[i])
    if (!env.ag[4].reqs.exists(reserved[i]) || env.ag[4].reqs[reserved[i]].retried)
      fail($sformatf("%s: class %0d did not take its reserved tracker", what, i));
  note($sformatf("%s: all %0d trackers wait on memory", what, NumTrk));
endtask

// The departing agent's ReadUnique and ReadShared wait in the REQ buffer behind a request of an
// inactive agent, which holds the head while every tracker waits on memory. Another agent's
// ReadUnique of the same line is queued just ahead of the departing one.
task automatic test_offboard_buffered_pair();
  string what;
  line_t dirty_line;
  line_t shared_line;
  line_t read_line;
  data_t dirty;
  int head_txn;
  int other_txn;
  int unique_txn;
  int read_txn;
  int other;
  sf_hit_t hit;
  bit coarse;
  bit [CoarseW-1:0] groups;
  bit [NumCaching-1:0] holders;
  line_t checked[$];
  tb_txn t;

  what  = "offboard_buffered_pair";
  other = 5;
  if (!$test$plusargs("TIMEOUT")) timeout = 100000;

  // give the departing agent a dirty line
  dirty_line = fresh_line(0);
  request(ReviewDepart, ReqReadUnique, dirty_line);
  store_line(ReviewDepart, dirty_line);
  dirty = env.shadow_of(dirty_line);
  set_active(ReviewInactive, 0);
  note($sformatf("%s: agent %0d holds %s dirty", what, ReviewDepart, hex_line(dirty_line)));

  // hold every memory read and take every tracker
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 1000000;
  for (int a = 0; a < 5; a++) env.ag[a].drop_fills = 1;
  fill_all_trackers(what);

  // stall the head with a request that is never retried
  head_txn = env.ag[ReviewInactive].issue(ReqReadShared, fresh_line(0), 0, -1, 1);
  wait_cycles(40);
  if (!waits_in_buffer(ReviewInactive, head_txn))
    fail($sformatf("%s: the inactive agent's read does not wait at the head", what));

  // queue the two reads of the departing agent behind it
  shared_line = fresh_line(0);
  read_line = fresh_line(0);
  other_txn = env.ag[other].issue(ReqReadUnique, shared_line, 1);
  unique_txn = env.ag[ReviewDepart].issue(ReqReadUnique, shared_line, 1, -1, 1);
  read_txn = env.ag[ReviewDepart].issue(ReqReadShared, read_line, 2, -1, 1);
  wait_cycles(40);
  if (!waits_in_buffer(
          other, other_txn
      ) || !waits_in_buffer(
          ReviewDepart, unique_txn
      ) || !waits_in_buffer(
          ReviewDepart, read_txn
      ))
    fail($sformatf("%s: the queued reads are not all waiting in the REQ buffer", what));
  note($sformatf(
       "%s: agent %0d ReadUnique of %s and agent %0d ReadUnique and ReadShared wait behind the head",
       what,
       other,
       hex_line(
           shared_line
       ),
       ReviewDepart
       ));

  // start the offboarding, then let memory return
  refuse_in_model(ReviewDepart, unique_txn, what);
  refuse_in_model(ReviewDepart, read_txn, what);
  offboard_all(ReviewDepart, what);
  env.cfg.mem_lat = 80;
  release_reads(0);
  note($sformatf("%s: offboarding started and memory released", what));

  // check the end, the snoops after it and the filter
  offboard_finish(ReviewDepart, what);
  checked = '{dirty_line, shared_line, read_line};
  foreach (checked[i]) begin
    hit = sf_lookup(0, checked[i]);
    if (!hit.found) hit = evb_lookup(0, checked[i]);
    if (!hit.found) continue;
    holders = entry_holders(hit.entry, coarse, groups);
    if ((hit.entry.state inside {SfE, SfO} && int'(hit.entry.owner) == ReviewDepart) ||
        (!coarse && holders[ReviewDepart]))
      fail($sformatf(
           "%s: filter still records agent %0d for %s at OFFB_DONE (%s owner %0d)",
           what,
           ReviewDepart,
           hex_line(
               checked[i]
           ),
           hit.entry.state.name(),
           hit.entry.owner
           ));
  end
  note($sformatf("%s: filter records agent %0d for none of the test's lines", what, ReviewDepart));

  // drain, then check every answer
  wait_quiet(20000);
  t = env.ref_model.by_key[env.ref_model.key(ReviewDepart, unique_txn)];
  if (!t.err_seen) fail($sformatf("%s: buffered %s was not refused", what, t.name()));
  t = env.ref_model.by_key[env.ref_model.key(ReviewDepart, read_txn)];
  if (!t.err_seen) fail($sformatf("%s: buffered %s was not refused", what, t.name()));
  t = env.ref_model.by_key[env.ref_model.key(other, other_txn)];
  if (!t.done || t.err_seen) fail($sformatf("%s: %s did not complete", what, t.name()));
  if (env.mem_of(dirty_line) != dirty) fail($sformatf("%s: the dirty line was not written", what));
  expect_err_exact(7, 3);

  // bring both agents back
  env.cfg.mem_fixed = 0;
  set_active(ReviewInactive, 1);
  offboard_return(ReviewDepart, fresh_line(0));
  wait_quiet(20000);
endtask

// Class 0 waits with agents 0 and 1 while the shared pool is full. The reserved grant of class
// 0 goes to agent 0, and an inactive agent's class 0 read takes the reserved tracker before
// that resend arrives. The tracker is then reported grantable with its grant still owed.
task automatic test_grant_overpromise();
  string what;
  qos_req_t holder;
  qos_req_t first;
  qos_req_t second;
  qos_req_t resends[$];
  line_t first_line;
  line_t holder_line;
  int head_txn;
  int grants_at;
  int seen;
  int class0;
  int n;
  longint grant_at[$];
  longint refused_at;
  bit early;
  tb_txn t;

  what = "grant_overpromise";
  if (!$test$plusargs("TIMEOUT")) timeout = 100000;
  set_active(ReviewInactive, 0);

  // fill the shared pool, then take the class 0 reserved tracker
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 1000000;
  for (int a = 0; a < 6; a++) env.ag[a].drop_fills = 1;
  hold_trackers(NumQos - 1, 0, what);
  holder_line  = fresh_line(0);
  holder.agent = 4;
  holder.txn   = env.ag[4].issue(ReqReadShared, holder_line, 0);
  wait_cycles(60);
  if (!in_flight(holder) || was_retried(holder))
    fail($sformatf("%s: the class 0 reserved tracker was not taken", what));

  // retry two class 0 reads
  first_line  = fresh_line(0);
  first.agent = 0;
  first.txn   = env.ag[0].issue(ReqReadShared, first_line, 0);
  wait_cycles(20);
  second.agent = 1;
  second.txn   = env.ag[1].issue(ReqReadShared, fresh_line(0), 0);
  wait_cycles(60);
  if (!was_retried(first) || !was_retried(second))
    fail($sformatf("%s: the two class 0 reads were not both retried", what));
  note($sformatf("%s: agents 0 and 1 wait in class 0", what));

  // stall the head with the inactive agent's class 0 read
  head_txn = env.ag[ReviewInactive].issue(ReqReadShared, fresh_line(0), 0, -1, 1);
  wait_cycles(40);
  if (!waits_in_buffer(ReviewInactive, head_txn))
    fail($sformatf("%s: the inactive agent's read does not wait at the head", what));

  // free the reserved tracker and watch the class 0 grants
  grants_at = env.ref_model.grant_seq[0].size();
  seen = grants_at;
  env.cfg.mem_lat = 80;
  release_one_read(0, holder_line);
  note($sformatf("%s: reserved tracker's read released", what));
  early = 0;
  refused_at = -1;
  n = 0;
  while (n < 20000 && (in_flight(
      first
  ) || in_flight(
      second
  ))) begin
    @(posedge clk);
    n++;
    if (refused_at < 0 && !env.ag[ReviewInactive].reqs.exists(head_txn)) refused_at = cycle;
    while (seen < env.ref_model.grant_seq[0].size()) begin
      if (env.ref_model.grant_seq[0][seen] == 0) begin
        grant_at.push_back(cycle);
        if (grant_at.size() == 2 && !env.mem[0].ar_at.exists(first_line)) early = 1;
      end
      seen++;
    end
  end

  // check the grants against the resend of agent 0
  class0 = grant_at.size();
  if (refused_at < 0 || !env.mem[0].ar_at.exists(
          first_line
      ) || refused_at > env.mem[0].ar_at[first_line])
    fail($sformatf(
         "%s: the inactive read did not take the reserved tracker ahead of the resend", what));
  if (early)
    fail($sformatf(
         "%s: second class 0 grant in cycle %0d, before agent 0's resend took the reserved tracker",
         what,
         grant_at[1]
         ));
  if (class0 != 2) fail($sformatf("%s: %0d class 0 grants for 2 retries", what, class0));
  else
    note($sformatf(
         "%s: class 0 grants in cycles %0d and %0d, inactive read refused in %0d, resend AR in %0d",
         what,
         grant_at[0],
         grant_at[1],
         refused_at,
         env.mem[0].ar_at.exists(
             first_line
         ) ? env.mem[0].ar_at[first_line] : -1
         ));
  if (in_flight(first) || in_flight(second))
    fail($sformatf("%s: a class 0 resend did not finish within %0d cycles", what, n));

  // release the shared pool and drain
  release_reads(0);
  wait_quiet(20000);

  // check that both resends were served and only the inactive read refused
  resends = '{first, second};
  foreach (resends[i]) begin
    t = env.ref_model.by_key[env.ref_model.key(resends[i].agent, resends[i].txn)];
    if (t.req.allow_retry || !t.done || t.err_seen || t.is_err)
      fail($sformatf("%s: resend %s was not served", what, t.name()));
  end
  t = env.ref_model.by_key[env.ref_model.key(ReviewInactive, head_txn)];
  if (!t.done || !t.err_seen) fail($sformatf("%s: %s was not refused", what, t.name()));
  expect_err_exact(7, 1);
  check_retry_drained(what);
  set_active(ReviewInactive, 1);

  // check that the reserved tracker of class 0 is free again
  env.cfg.mem_lat = 1500;
  hold_trackers(NumQos - 1, 0, what);
  probe_reserved(0, what);
  wait_quiet(20000);
  env.cfg.mem_fixed = 0;
endtask

// An inactive agent's class 0 read takes the free reserved tracker while the shared pool is
// full, and its CompAck is held back. The tracker is reported grantable, agent 0 gets the
// reserved grant of class 0, and its resend waits at the head until the CompAck arrives.
task automatic test_grant_late_ack();
  string what;
  qos_req_t waiter;
  int head_txn;
  int late;
  int n;
  longint acked_at;
  tb_txn t;

  what = "grant_late_ack";
  late = 3000;
  if (!$test$plusargs("TIMEOUT")) timeout = 100000;
  set_active(ReviewInactive, 0);

  // fill the shared pool
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 1000000;
  for (int a = 0; a < 6; a++) env.ag[a].drop_fills = 1;
  hold_trackers(NumQos - 1, 0, what);
  env.cfg.mem_lat = 80;

  // let the inactive read take the reserved tracker and hold its CompAck
  env.ag[ReviewInactive].ack_delay = late;
  head_txn = env.ag[ReviewInactive].issue(ReqReadShared, fresh_line(0), 0, -1, 1);
  n = 0;
  while (n < 2000 && env.ag[ReviewInactive].reqs.exists(
      head_txn
  )) begin
    @(posedge clk);
    n++;
  end
  if (env.ag[ReviewInactive].reqs.exists(head_txn))
    fail($sformatf("%s: the inactive agent's read was not answered", what));
  note($sformatf("%s: inactive read answered, CompAck held for %0d cycles", what, late));

  // retry a class 0 read, which is granted the reserved tracker
  waiter.agent = 0;
  waiter.txn   = env.ag[0].issue(ReqReadShared, fresh_line(0), 0);
  wait_cycles(200);
  if (!was_retried(waiter)) fail($sformatf("%s: the class 0 read was not retried", what));
  if (env.ag[0].reqs.exists(waiter.txn) && !env.ag[0].reqs[waiter.txn].resent)
    fail($sformatf("%s: no reserved grant while the tracker waited for CompAck", what));

  // wait for the held CompAck, then for the resend
  acked_at = -1;
  n = 0;
  while (n < late + 4000 && in_flight(
      waiter
  )) begin
    @(posedge clk);
    n++;
    if (acked_at < 0 && env.ag[ReviewInactive].ack_wait.size() == 0) acked_at = cycle;
  end
  if (in_flight(waiter))
    fail($sformatf("%s: the resend did not finish within %0d cycles", what, n));
  else if (acked_at < 0)
    fail($sformatf("%s: the resend finished before the held CompAck was sent", what));
  else
    note($sformatf(
         "%s: CompAck sent in cycle %0d, resend finished %0d cycles later",
         what,
         acked_at,
         cycle - acked_at
         ));

  // release the shared pool and drain
  env.ag[ReviewInactive].ack_delay = 0;
  release_reads(0);
  wait_quiet(20000);

  // check the resend and the error count
  t = env.ref_model.by_key[env.ref_model.key(waiter.agent, waiter.txn)];
  if (t.req.allow_retry || !t.done || t.err_seen)
    fail($sformatf("%s: resend %s was not served", what, t.name()));
  expect_err_exact(7, 1);
  check_retry_drained(what);
  set_active(ReviewInactive, 1);

  // check that the reserved tracker of class 0 is free again
  env.cfg.mem_lat = 1500;
  hold_trackers(NumQos - 1, 0, what);
  probe_reserved(0, what);
  wait_quiet(20000);
  env.cfg.mem_fixed = 0;
endtask

task automatic run_review_tests(string name, output bit found);
  found = 1;
  case (name)
    "offboard_buffered_pair": test_offboard_buffered_pair();
    "grant_overpromise": test_grant_overpromise();
    "grant_late_ack": test_grant_late_ack();
    default: found = 0;
  endcase
endtask
