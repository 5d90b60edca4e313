// Requests that are never retried at the REQ head

localparam int HeadNoGrant = 0;
localparam int HeadInactive = 1;
localparam int HeadOffboard = 2;

localparam int HeadAgent = 7;
localparam int HeadDepart = 6;

typedef struct {
  int agent;
  int txn;
  req_op_e op;
  bit err;
} head_req_t;

// Send a request with allow_retry clear from an agent that holds no grant for it. The agent
// keeps it as a resend that expects the error flag.
function automatic int send_ungranted(int agent, req_op_e op, line_t line, qos_t qos);
  int txn;
  txn = env.ag[agent].alloc_txn();
  env.ag[agent].reqs[txn] = '{op, line, home_slice(line), qos, 1'b0, 1'b1, 1'b1, cycle};
  env.ag[agent].line_txn[line] = txn;
  env.ag[agent].send_req(txn, 1'b0);
  return txn;
endfunction

// set or clear an agent's active bit in every slice
task automatic set_active(int agent, bit on);
  logic [31:0] v;
  int offset;
  offset = agent < 32 ? RegActiveLo : RegActiveHi;
  for (int s = 0; s < Slices; s++) begin
    apb_read(s, offset, v);
    v[agent%32] = on;
    apb_write(s, offset, v);
  end
  env.active[agent] = on;
endtask

// let every read that memory holds return, one R beat a cycle in any order
function automatic void release_reads(int slice);
  foreach (env.mem[slice].rds[i]) env.mem[slice].rds[i].due = cycle;
endfunction

function automatic int unfinished(qos_req_t reqs[$]);
  int n;
  n = 0;
  foreach (reqs[i]) if (in_flight(reqs[i])) n++;
  return n;
endfunction

// send the variant's requests that are never retried into slice 0
function automatic void send_head(int variant, line_t dirty_line, ref head_req_t sent[$]);
  head_req_t h;
  qos_t q;
  q = qos_t'($urandom_range(NumQos - 1, 0));
  case (variant)
    HeadNoGrant: begin
      h = '{HeadAgent, 0, ReqReadShared, 1'b1};
      h.txn = send_ungranted(HeadAgent, ReqReadShared, fresh_line(0), q);
      sent.push_back(h);
      h = '{HeadAgent, 0, ReqReadUnique, 1'b1};
      h.txn = send_ungranted(HeadAgent, ReqReadUnique, fresh_line(0), qos_t'(q + 1));
      sent.push_back(h);
    end
    HeadInactive: begin
      h = '{HeadAgent, 0, ReqReadShared, 1'b1};
      h.txn = env.ag[HeadAgent].issue(ReqReadShared, fresh_line(0), q, -1, 1);
      sent.push_back(h);
      h = '{HeadAgent, 0, ReqReadUnique, 1'b1};
      h.txn = env.ag[HeadAgent].issue(ReqReadUnique, fresh_line(0), qos_t'(q + 1), -1, 1);
      sent.push_back(h);
    end
    default: begin
      h = '{HeadDepart, 0, ReqWriteBack, 1'b0};
      h.txn = env.ag[HeadDepart].issue(ReqWriteBack, dirty_line, q);
      sent.push_back(h);
      h = '{HeadDepart, 0, ReqReadShared, 1'b1};
      h.txn = env.ag[HeadDepart].issue(ReqReadShared, fresh_line(0), qos_t'(q + 1), -1, 1);
      sent.push_back(h);
    end
  endcase
  foreach (sent[i])
  note($sformatf(
       "head_block: agent %0d sends %s txn %0d, never retried",
       sent[i].agent,
       sent[i].op.name(),
       sent[i].txn
       ));
endfunction

// Every tracker of slice 0 waits on memory and more retries wait than trackers are busy. Memory
// then returns every read at once, so that each tracker becomes grantable within a few cycles and
// is granted, while requests that are never retried reach the head of the REQ buffer ahead of
// the resends.
task automatic head_block(int variant, string what);
  qos_req_t fill[$];
  qos_req_t waiting[$];
  qos_req_t r;
  head_req_t heads[$];
  int shared;
  int retry_count[NumQos];
  int offset;
  int retries_at;
  int grants_at;
  int resends_at;
  int total;
  int left;
  int n;
  int errs;
  int grants;
  line_t dirty_line;
  tb_txn t;
  string side;
  longint first_resend;

  shared = NumTrk - NumQos;
  offset = $urandom_range(22, 0) - 16;
  if (!$test$plusargs("TIMEOUT")) timeout = 100000;
  if (offset < 0) side = "before";
  else side = "after";
  note($sformatf(
       "%s: %0d trackers, requests that are never retried sent %0d cycles %s the release",
       what,
       NumTrk,
       offset < 0 ? -offset : offset,
       side
       ));

  // give the departing agent a dirty line, or take the agent out of the active mask
  if (variant == HeadOffboard) begin
    dirty_line = fresh_line(0);
    request(HeadDepart, ReqReadUnique, dirty_line);
    store_line(HeadDepart, dirty_line);
  end
  if (variant == HeadInactive) set_active(HeadAgent, 0);

  // hold every memory read
  grants_at = env.ref_model.grant_seq[0].size();
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 1000000;
  for (int a = 0; a < 6; a++) env.ag[a].drop_fills = 1;

  // take every shared tracker and each class's reserved tracker
  for (int i = 0; i <= shared; i++) begin
    r.agent = i % 4;
    r.txn   = env.ag[r.agent].issue(ReqReadShared, fresh_line(0), qos_t'(NumQos - 1));
    fill.push_back(r);
  end
  for (int q = 0; q < NumQos - 1; q++) begin
    r.agent = 4 + q % 2;
    r.txn   = env.ag[r.agent].issue(ReqReadShared, fresh_line(0), qos_t'(q));
    fill.push_back(r);
  end
  wait_cycles(fill.size() + 100);
  foreach (fill[i])
    if (!in_flight(fill[i]) || was_retried(fill[i]))
      fail($sformatf("%s: read %0d of the fill was retried or finished with memory held", what, i));
  note($sformatf("%s: %0d trackers wait on memory", what, fill.size()));

  // retry more reads than there are trackers, in every class
  retries_at = env.ref_model.retries;
  foreach (retry_count[q]) retry_count[q] = 2;
  retry_count[NumQos-1] = shared + 2;
  n = 0;
  for (int q = NumQos - 1; q >= 0; q--) begin
    for (int i = 0; i < retry_count[q]; i++) begin
      r.agent = n % 6;
      r.txn   = env.ag[r.agent].issue(ReqReadShared, fresh_line(0), qos_t'(q));
      waiting.push_back(r);
      n++;
    end
  end
  wait_cycles(waiting.size() + 200);
  foreach (waiting[i])
    if (!was_retried(waiting[i]))
      fail($sformatf(
           "%s: read %0d of %0d sent with every tracker busy was not retried",
           what,
           i,
           waiting.size()
           ));
  if (env.ref_model.retries - retries_at != waiting.size())
    fail($sformatf(
         "%s: %0d RetryAck for %0d reads", what, env.ref_model.retries - retries_at, waiting.size()
         ));
  note($sformatf(
       "%s: %0d reads retried, %0d in class %0d",
       what,
       waiting.size(),
       retry_count[NumQos-1],
       NumQos - 1
       ));

  // start the offboarding while every tracker is held
  if (variant == HeadOffboard) offboard_all(HeadDepart, what);

  // release memory, with the requests that are never retried sent around it
  if (env.ref_model.grant_seq[0].size() != grants_at)
    fail($sformatf("%s: CreditGrant sent while every tracker waited on memory", what));
  retries_at = env.ref_model.retries;
  grants_at = env.ref_model.grant_seq[0].size();
  resends_at = env.ref_model.resends;
  env.cfg.mem_lat = 80;
  if (offset < 0) begin
    send_head(variant, dirty_line, heads);
    wait_cycles(-offset);
    release_reads(0);
    note($sformatf("%s: memory released", what));
  end else begin
    release_reads(0);
    note($sformatf("%s: memory released", what));
    wait_cycles(offset);
    send_head(variant, dirty_line, heads);
  end

  // The slice hangs if it never frees a tracker for the head of the REQ buffer, and then the
  // cycle watchdog ends the test.
  total = fill.size() + waiting.size() + heads.size();
  n = 0;
  do begin
    @(posedge clk);
    n++;
    left = unfinished(fill) + unfinished(waiting);
    foreach (heads[i]) if (env.ag[heads[i].agent].reqs.exists(heads[i].txn)) left++;
    if (n % 2000 == 0)
      note($sformatf(
           "%s: %0d of %0d requests finished, %0d CreditGrant since the release",
           what,
           total - left,
           total,
           env.ref_model.grant_seq[0].size() - grants_at
           ));
  end while (left > 0);
  note($sformatf("%s: all %0d requests finished %0d cycles after the release", what, total, n));
  wait_quiet(20000);

  // check the answers to the requests that were never retried
  errs = 0;
  foreach (heads[i]) begin
    t = env.ref_model.by_key[env.ref_model.key(heads[i].agent, heads[i].txn)];
    if (heads[i].err) errs++;
    if (t.req.op != heads[i].op || !t.done)
      fail($sformatf(
           "%s: %s from agent %0d never completed", what, heads[i].op.name(), heads[i].agent));
    else if (heads[i].err && !t.err_seen)
      fail($sformatf("%s: %s was not answered with the error flag", what, t.name()));
    else if (!heads[i].err && (t.is_err || t.err_seen))
      fail($sformatf("%s: %s was answered with the error flag", what, t.name()));
  end

  // check that the requests that are never retried reached the port ahead of the first resend
  first_resend = -1;
  foreach (waiting[i]) begin
    t = env.ref_model.by_key[env.ref_model.key(waiting[i].agent, waiting[i].txn)];
    if (!t.req.allow_retry && (first_resend < 0 || t.t_req < first_resend)) first_resend = t.t_req;
  end
  foreach (heads[i]) begin
    t = env.ref_model.by_key[env.ref_model.key(heads[i].agent, heads[i].txn)];
    if (first_resend >= 0 && t.t_req > first_resend)
      fail($sformatf(
           "%s: %s reached the port in cycle %0d, after the first resend in cycle %0d",
           what,
           t.name(),
           t.t_req,
           first_resend
           ));
  end
  note($sformatf("%s: first resend reached the port in cycle %0d", what, first_resend));

  // check that every retry was granted and resent once, and nothing retried after the fill
  grants = env.ref_model.grant_seq[0].size() - grants_at;
  if (env.ref_model.retries != retries_at)
    fail($sformatf("%s: %0d RetryAck after the release", what, env.ref_model.retries - retries_at));
  if (grants != waiting.size())
    fail($sformatf("%s: %0d CreditGrant for %0d retries", what, grants, waiting.size()));
  if (env.ref_model.resends - resends_at != waiting.size() + (variant == HeadNoGrant ? 2 : 0))
    fail($sformatf(
         "%s: %0d requests with allow_retry clear after the release",
         what,
         env.ref_model.resends - resends_at
         ));
  for (int q = 0; q < NumQos; q++) begin
    if (env.ref_model.retry_fifo[0][q].size() != 0)
      fail($sformatf("%s: class %0d still has agents waiting", what, q));
    for (int a = 0; a <= NumCaching; a++)
    if (env.ref_model.grant_out[0][a][q] != 0)
      fail($sformatf("%s: class %0d grant to agent %0d never used", what, q, a));
  end
  note($sformatf(
       "%s: %0d CreditGrant and %0d resends, no RetryAck after the fill",
       what,
       grants,
       env.ref_model.resends - resends_at
       ));
  expect_err_exact(7, errs);

  // end the offboarding and read the written-back line from another agent
  if (variant == HeadOffboard) begin
    offboard_finish(HeadDepart, what);
    request(1, ReqReadShared, dirty_line);
    offboard_return(HeadDepart, fresh_line(1));
  end
  if (variant == HeadInactive) set_active(HeadAgent, 1);

  // take every tracker again, shared and reserved
  env.cfg.mem_lat = 1500;
  hold_trackers(NumQos - 1, 0, what);
  for (int q = 0; q < NumQos - 1; q++) probe_reserved(q, what);
  wait_quiet(20000);
  env.cfg.mem_fixed = 0;
endtask

// a class 0 read from the inactive agent, or a resend without a grant
function automatic int send_never_retried(bit inactive);
  if (inactive) return env.ag[HeadAgent].issue(ReqReadShared, fresh_line(0), qos_t'(0), -1, 1);
  return send_ungranted(HeadAgent, ReqReadShared, fresh_line(0), qos_t'(0));
endfunction

// let the held read of one line return
function automatic void release_line(int slice, line_t line);
  foreach (env.mem[slice].rds[i])
  if (env.mem[slice].rds[i].line == line) env.mem[slice].rds[i].due = cycle;
endfunction

// Only the reserved tracker of class 0 completes while every other tracker waits on memory. A
// request that is never retried takes it ahead of the class's first resend, and the class's
// retries must then be served one after another through that tracker alone. With late_ack the
// request comes from an inactive agent that sends its CompAck 2,000 cycles late, so the tracker
// is reported grantable and promised long before it is free.
task automatic head_block_reserved(string what, bit late_ack);
  qos_req_t fill[$];
  qos_req_t low[$];
  qos_req_t high[$];
  qos_req_t r;
  head_req_t h;
  int shared;
  int offset;
  int grants_at;
  int n;
  int busy;
  line_t reserved_line;
  tb_txn t;
  string classes;
  bit pending;
  bit overgranted;
  int taken;
  line_t low_lines[$];

  shared = NumTrk - NumQos;
  offset = $urandom_range(6, 0) - 2;
  if (!$test$plusargs("TIMEOUT")) timeout = 100000;
  note($sformatf("%s: request that is never retried sent %0d cycles from the release", what, offset
       ));
  if (late_ack) set_active(HeadAgent, 0);

  // hold every memory read
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 1000000;
  for (int a = 0; a < 6; a++) env.ag[a].drop_fills = 1;

  // take every shared tracker and each class's reserved tracker
  for (int i = 0; i <= shared; i++) begin
    r.agent = i % 4;
    r.txn   = env.ag[r.agent].issue(ReqReadShared, fresh_line(0), qos_t'(NumQos - 1));
    fill.push_back(r);
  end
  for (int q = 0; q < NumQos - 1; q++) begin
    r.agent = 4 + q % 2;
    r.txn   = env.ag[r.agent].issue(ReqReadShared, fresh_line(0), qos_t'(q));
    fill.push_back(r);
  end
  reserved_line = env.ag[fill[shared+1].agent].reqs[fill[shared+1].txn].line;
  wait_cycles(fill.size() + 100);
  foreach (fill[i])
    if (!in_flight(fill[i]) || was_retried(fill[i]))
      fail($sformatf("%s: read %0d of the fill was retried or finished with memory held", what, i));

  // retry three reads of class 0 and two of class 3
  for (int i = 0; i < 3; i++) begin
    r.agent = i;
    r.txn   = env.ag[r.agent].issue(ReqReadShared, fresh_line(0), qos_t'(0));
    low.push_back(r);
    low_lines.push_back(env.ag[r.agent].reqs[r.txn].line);
  end
  for (int i = 0; i < 2; i++) begin
    r.agent = 3 + i;
    r.txn   = env.ag[r.agent].issue(ReqReadShared, fresh_line(0), qos_t'(NumQos - 1));
    high.push_back(r);
  end
  wait_cycles(100);
  foreach (low[i])
    if (!was_retried(low[i])) fail($sformatf("%s: class 0 read %0d not retried", what, i));
  foreach (high[i])
    if (!was_retried(high[i]))
      fail($sformatf("%s: class %0d read %0d not retried", what, NumQos - 1, i));
  note($sformatf(
       "%s: %0d trackers wait on memory, 3 reads of class 0 and 2 of class %0d retried",
       what,
       fill.size(),
       NumQos - 1
       ));

  // release the read on the reserved tracker of class 0, with the resend sent around it
  grants_at = env.ref_model.grant_seq[0].size();
  env.cfg.mem_lat = 80;
  h = '{HeadAgent, 0, ReqReadShared, 1'b1};
  if (late_ack) env.ag[HeadAgent].ack_delay = 2000;
  if (offset < 0) begin
    h.txn = send_never_retried(late_ack);
    wait_cycles(-offset);
    release_line(0, reserved_line);
  end else begin
    release_line(0, reserved_line);
    wait_cycles(offset);
    h.txn = send_never_retried(late_ack);
  end

  // The class's retries go through its reserved tracker alone. A hang here is reported and the
  // rest of memory is released, so that the cycle watchdog ends the test if the slice stays stuck.
  n = 0;
  pending = 1;
  overgranted = 0;
  while (pending && n < 5000) begin
    @(posedge clk);
    n++;
    pending = unfinished(low) > 0 || env.ag[HeadAgent].reqs.exists(h.txn);

    // A reserved tracker is promised to one grant at a time, and the resend without a grant
    // over-promises it, so a second grant must wait until the previous resend has its AR.
    taken   = 0;
    foreach (low_lines[i]) if (env.mem[0].ar_at.exists(low_lines[i])) taken++;
    if (!overgranted && env.ref_model.grant_seq[0].size() - grants_at > taken + 1) begin
      overgranted = 1;
      fail($sformatf(
           "%s: %0d CreditGrant to class 0 while %0d of its resends had a tracker",
           what,
           env.ref_model.grant_seq[0].size() - grants_at,
           taken
           ));
    end
  end
  if (pending)
    fail($sformatf(
         "%s: %0d retries of class 0 or the request that is never retried still open after %0d cycles",
         what,
         unfinished(
             low
         ),
         n
         ));
  else note($sformatf("%s: class 0 served through its reserved tracker in %0d cycles", what, n));
  t = env.ref_model.by_key[env.ref_model.key(HeadAgent, h.txn)];
  if (!t.err_seen) fail($sformatf("%s: %s was not answered with the error flag", what, t.name()));

  // check that nothing else moved while the rest of memory was held
  busy = 0;
  foreach (fill[i]) if (in_flight(fill[i])) busy++;
  if (busy != fill.size() - 1)
    fail($sformatf("%s: %0d reads of the fill still held, expected %0d", what, busy, fill.size() - 1
         ));
  classes = "";
  for (int i = grants_at; i < env.ref_model.grant_seq[0].size(); i++)
    classes = {classes, $sformatf(" %0d", env.ref_model.grant_seq[0][i])};
  if (env.ref_model.grant_seq[0].size() - grants_at != low.size() || unfinished(
          high
      ) != high.size())
    fail(
        $sformatf(
        "%s: CreditGrant to classes%s with only the reserved tracker of class 0 free", what, classes
        ));
  else note($sformatf("%s: CreditGrant to classes%s", what, classes));

  // release every other read
  release_reads(0);
  n = 0;
  do begin
    @(posedge clk);
    n++;
  end while (unfinished(
      fill
  ) + unfinished(
      low
  ) + unfinished(
      high
  ) > 0);
  note($sformatf("%s: every request finished %0d cycles after the release", what, n));
  wait_quiet(20000);
  if (env.ref_model.grant_seq[0].size() - grants_at != low.size() + high.size())
    fail($sformatf(
         "%s: %0d CreditGrant for %0d retries",
         what,
         env.ref_model.grant_seq[0].size() - grants_at,
         low.size() + high.size()
         ));
  for (int q = 0; q < NumQos; q++)
    for (int a = 0; a <= NumCaching; a++)
      if (env.ref_model.grant_out[0][a][q] != 0)
        fail($sformatf("%s: class %0d grant to agent %0d never used", what, q, a));
  expect_err_exact(7, 1);
  if (late_ack) begin
    env.ag[HeadAgent].ack_delay = 0;
    set_active(HeadAgent, 1);
  end

  // take every tracker again, shared and reserved
  env.cfg.mem_lat = 1500;
  hold_trackers(NumQos - 1, 0, what);
  for (int q = 0; q < NumQos - 1; q++) probe_reserved(q, what);
  wait_quiet(20000);
  env.cfg.mem_fixed = 0;
endtask

// A ReadUnique of the departing agent waits in the REQ buffer when its offboarding starts,
// behind a resend that waits at the head for its reserved tracker and behind another agent's
// ReadUnique of the same line. That read then holds the line on memory across the sweep. The home
// may serve or refuse the departing agent's read, but must end the offboarding with the agent
// holding nothing and recorded nowhere.
task automatic test_offboard_buffered();
  string what;
  qos_req_t fill[$];
  qos_req_t r;
  qos_req_t retried;
  qos_req_t other;
  qos_req_t mine;
  line_t target;
  line_t reserved_line;
  logic [31:0] v;
  int shared;
  int n;
  tb_txn t;

  what   = "offboard_buffered";
  shared = NumTrk - NumQos;
  if (!$test$plusargs("TIMEOUT")) timeout = 100000;

  // pick a line of slice 0 in one of the first sets that the sweep reaches
  target = line_t'(42'h5 << SetW);
  while (home_slice(target) != 0) target++;
  note($sformatf("%s: line %s in set %0d", what, hex_line(target), set_of(target)));

  // hold every memory read and fill every tracker of slice 0
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 1000000;
  for (int a = 0; a < 6; a++) env.ag[a].drop_fills = 1;
  for (int i = 0; i <= shared; i++) begin
    r.agent = i % 4;
    r.txn   = env.ag[r.agent].issue(ReqReadShared, fresh_line(0), qos_t'(NumQos - 1));
    fill.push_back(r);
  end
  for (int q = 0; q < NumQos - 1; q++) begin
    r.agent = 4 + q % 2;
    r.txn   = env.ag[r.agent].issue(ReqReadShared, fresh_line(0), qos_t'(q));
    fill.push_back(r);
  end
  reserved_line = env.ag[fill[shared+1].agent].reqs[fill[shared+1].txn].line;
  wait_cycles(fill.size() + 100);

  // Retry one read of class 0, then let only the read on class 0's reserved tracker return. Its
  // CompAck comes 3,000 cycles late, so the class 0 resend waits at the REQ head for that tracker.
  retried.agent = 2;
  retried.txn   = env.ag[2].issue(ReqReadShared, fresh_line(0), qos_t'(0));
  wait_cycles(60);
  if (!was_retried(retried)) fail($sformatf("%s: the class 0 read was not retried", what));
  env.ag[fill[shared+1].agent].ack_delay = 3000;
  release_line(0, reserved_line);
  wait_cycles(40);
  env.ag[fill[shared+1].agent].ack_delay = 0;

  // queue two ReadUnique of the line behind the resend
  other.agent = 1;
  other.txn = env.ag[1].issue(ReqReadUnique, target, qos_t'(1));
  wait_cycles(2);
  mine.agent = HeadDepart;
  mine.txn   = env.ag[HeadDepart].issue(ReqReadUnique, target, qos_t'(2), -1, 1);
  wait_cycles(20);
  if (!in_flight(other) || !in_flight(mine) || was_retried(other) || was_retried(mine))
    fail($sformatf("%s: the ReadUniques were answered while the head waited", what));
  env.ref_model.by_key[env.ref_model.key(HeadDepart, mine.txn)].err_allowed = 1;

  // offboard the agent while both wait in the buffer, and let the shared trackers finish
  offboard_all(HeadDepart, what);
  release_reads(0);

  // keep the other agent's read on memory until the sweep has ended
  n = 0;
  do begin
    apb_read(0, RegStatus, v);
    n += 4;
  end while (offb_step(
      v
  ) != 3 && !v[StOffbDone] && n < 40 * SfSets);
  note($sformatf("%s: slice 0 status 0x%0h after about %0d cycles", what, v, n));
  if (offb_step(v) != 3)
    fail($sformatf("%s: offboarding never waited in its drain after the sweep", what));
  if (!in_flight(other) || !env.mem[0].ar_at.exists(target))
    fail($sformatf("%s: the other agent's ReadUnique did not hold the line across the sweep", what
         ));
  env.cfg.mem_lat = 80;
  release_reads(0);

  // the agent must end with nothing, whether its read was served or refused
  offboard_finish(HeadDepart, what);
  wait_quiet(20000);
  t = env.ref_model.by_key[env.ref_model.key(HeadDepart, mine.txn)];
  if (t.is_err) note($sformatf("%s: the departing agent's ReadUnique was refused", what));
  else note($sformatf("%s: the departing agent's ReadUnique was served", what));
  offboard_return(HeadDepart, fresh_line(1));
  env.cfg.mem_fixed = 0;
endtask

// ------------------------------------------------------------------
// Request from an undefined node with every tracker busy
// ------------------------------------------------------------------

// answers from slice 0 to the undefined node and to one caching agent
bit undefined_watch = 1'b0;
int undefined_node = 0;
int undefined_retry_acks = 0;
int undefined_grants = 0;
int undefined_other_rsp = 0;
int undefined_answers = 0;
int undefined_bad_answers = 0;
longint undefined_answer_at = -1;
int watched_agent = 0;
int watched_retry_acks = 0;
int watched_grants = 0;

always @(posedge clk) begin
  if (rst_n && undefined_watch && rspo_valid[0]) begin
    if (int'(rspo_flit[0].tgt) == undefined_node) begin
      if (rspo_flit[0].op == RspRetryAck) undefined_retry_acks++;
      else if (rspo_flit[0].op == RspCreditGrant) undefined_grants++;
      else undefined_other_rsp++;
    end
    if (int'(rspo_flit[0].tgt) == watched_agent && rspo_flit[0].op == RspRetryAck)
      watched_retry_acks++;
    if (int'(rspo_flit[0].tgt) == watched_agent && rspo_flit[0].op == RspCreditGrant)
      watched_grants++;
  end
  if (rst_n && undefined_watch && dato_valid[0] && int'(dato_flit[0].hdr.tgt) == undefined_node)
  begin
    undefined_answers++;
    if (undefined_answer_at < 0) undefined_answer_at = cycle;
    if (dato_flit[0].hdr.op != DatCompData || !dato_flit[0].hdr.err ||
        dato_flit[0].hdr.state != CsI || dato_flit[0].data != '0)
      undefined_bad_answers++;
  end
end

// The I/O agent takes every tracker of slice 0 with ReadOnce while memory holds every R beat.
// A ReadShared with allow_retry set from an undefined node and then one from caching agent 2,
// both of class 3, arrive before memory lets the reads go. The undefined node must never get
// RetryAck and must be answered with the error flag once a tracker frees.
task automatic test_retry_undefined_node();
  string what;
  int reads[$];
  line_t read_lines[$];
  int shared;
  int retries_at;
  int txn;
  int n;
  int left;
  longint released_at;
  line_t stray_line;
  line_t agent_line;
  req_flit_t f;
  qos_req_t mine;
  bit retried;
  logic [31:0] v;

  what = "retry_undefined_node";
  shared = NumTrk - NumQos;
  undefined_node = IoNode + 1;
  watched_agent = 2;
  if (!$test$plusargs("TIMEOUT")) timeout = 100000;
  note($sformatf("%s: %0d trackers, undefined node %0d", what, NumTrk, undefined_node));

  // clear the error log and hold every memory read
  apb_write(0, 'h30, 0);
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 1000000;
  retries_at = env.ref_model.retries;

  // take every shared tracker, then each class's reserved tracker
  for (int i = 0; i < NumTrk; i++) begin
    read_lines.push_back(fresh_line(0));
    txn = env.io.issue(ReqReadOnce, read_lines[i], qos_t'(i < shared ? 0 : i - shared));
    reads.push_back(txn);
  end
  wait_cycles(NumTrk + 100);

  // check that every read holds a tracker
  n = 0;
  foreach (read_lines[i]) if (env.mem[0].ar_at.exists(read_lines[i])) n++;
  if (n != NumTrk || env.ref_model.retries != retries_at)
    fail($sformatf(
         "%s: %0d of %0d ReadOnce reached memory and %0d were retried",
         what,
         n,
         NumTrk,
         env.ref_model.retries - retries_at
         ));
  else note($sformatf("%s: %0d ReadOnce wait on memory", what, n));

  // send the undefined node's ReadShared, then agent 2's
  undefined_watch = 1;
  stray_line = fresh_line(0);
  f = '0;
  f.op = ReqReadShared;
  f.src = node_t'(undefined_node);
  f.tgt = home_node(0);
  f.txn = 8'd23;
  f.addr = stray_line;
  f.qos = qos_t'(NumQos - 1);
  f.allow_retry = 1;
  env.stray_answers++;
  env.send_req(0, f);
  wait_cycles(10);
  agent_line = fresh_line(0);
  mine.agent = watched_agent;
  mine.txn   = env.ag[watched_agent].issue(ReqReadShared, agent_line, qos_t'(NumQos - 1));
  wait_cycles(100);
  note($sformatf(
       "%s: before the release, undefined node %0d RetryAck %0d answers, agent %0d %0d RetryAck",
       what,
       undefined_retry_acks,
       undefined_answers,
       watched_agent,
       watched_retry_acks
       ));
  if (undefined_answers != 0)
    fail($sformatf("%s: undefined node answered while every tracker was busy", what));

  // release memory
  env.cfg.mem_lat = 80;
  release_reads(0);
  released_at = cycle;
  note($sformatf("%s: memory released", what));

  // wait for every read, agent 2's ReadShared and the undefined node's answer
  n = 0;
  retried = 0;
  do begin
    @(posedge clk);
    n++;
    left = 0;
    foreach (reads[i]) if (env.io.reqs.exists(reads[i])) left++;
    if (in_flight(mine)) begin
      left++;
      if (was_retried(mine)) retried = 1;
    end
    if (undefined_answers == 0) left++;
    if (n % 1000 == 0) note($sformatf("%s: %0d requests open after %0d cycles", what, left, n));
  end while (left > 0 && n < 5000);
  if (left > 0)
    fail($sformatf("%s: %0d requests still open %0d cycles after the release", what, left, n));
  else note($sformatf("%s: every request answered %0d cycles after the release", what, n));

  // check the undefined node's answers
  if (undefined_retry_acks != 0)
    fail($sformatf(
         "%s: undefined node %0d got %0d RetryAck", what, undefined_node, undefined_retry_acks));
  if (undefined_grants != 0 || undefined_other_rsp != 0)
    fail($sformatf(
         "%s: undefined node %0d got %0d CreditGrant and %0d other RSP flits",
         what,
         undefined_node,
         undefined_grants,
         undefined_other_rsp
         ));
  if (undefined_answers != 1 || undefined_bad_answers != 0)
    fail($sformatf(
         "%s: undefined node %0d got %0d CompData, %0d of them not an error answer",
         what,
         undefined_node,
         undefined_answers,
         undefined_bad_answers
         ));
  else if (undefined_answer_at <= released_at)
    fail($sformatf("%s: undefined node answered before any tracker was free", what));
  else
    note($sformatf(
         "%s: undefined node answered with the error flag %0d cycles after the release",
         what,
         undefined_answer_at - released_at
         ));

  // check agent 2's ReadShared, retried at most once
  if (watched_retry_acks > 1)
    fail($sformatf("%s: agent %0d got %0d RetryAck", what, watched_agent, watched_retry_acks));
  if (watched_grants != watched_retry_acks)
    fail($sformatf(
         "%s: agent %0d got %0d CreditGrant for %0d RetryAck",
         what,
         watched_agent,
         watched_grants,
         watched_retry_acks
         ));
  if (!in_flight(mine) && expect_state(watched_agent, agent_line, CsE)) begin
    if (env.ag[watched_agent].cache[agent_line].data != init_data(agent_line))
      fail($sformatf("%s: agent %0d read wrong data", what, watched_agent));
  end
  note($sformatf(
       "%s: agent %0d %s, %0d CreditGrant",
       what,
       watched_agent,
       retried ? "retried and served on its resend" : "served without a retry",
       watched_grants
       ));

  // check the count, the log and the interrupt of ErrReqAgent
  wait_quiet(5000);
  if (env.stray_answers != 0)
    fail($sformatf("%s: the undefined node's answer is still owed", what));
  expect_err_exact(7, 1);
  apb_read(0, 'h30, v);
  if (!v[31] || v[3:0] != 4'd7) fail($sformatf("%s: error log code reads 0x%0h", what, v));
  apb_read(0, 'h34, v);
  if (v[7:0] != 8'd23 || int'(v[15:8]) != undefined_node || v[19:16] != 4'(ReqReadShared))
    fail($sformatf("%s: error log info reads 0x%0h", what, v));
  else note($sformatf("%s: error log holds ErrReqAgent with info 0x%0h", what, v));
  expect_irq(7);
  undefined_watch   = 0;
  env.cfg.mem_fixed = 0;
endtask

task automatic run_grant_tests(string name, output bit found);
  found = 1;
  case (name)
    "head_block_nogrant": head_block(HeadNoGrant, name);
    "head_block_inactive": head_block(HeadInactive, name);
    "head_block_offboard": head_block(HeadOffboard, name);
    "head_block_reserved": head_block_reserved(name, 0);
    "head_block_late_ack": head_block_reserved(name, 1);
    "offboard_buffered": test_offboard_buffered();
    "retry_undefined_node": test_retry_undefined_node();
    default: found = 0;
  endcase
endtask
