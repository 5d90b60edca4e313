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

task automatic run_grant_tests(string name, output bit found);
  found = 1;
  case (name)
    "head_block_nogrant": head_block(HeadNoGrant, name);
    "head_block_inactive": head_block(HeadInactive, name);
    "head_block_offboard": head_block(HeadOffboard, name);
    default: found = 0;
  endcase
endtask
