// Release closure tests

// atomic kind as operation and operand size
function automatic int atomic_kind(atomic_op_e aop, bit size64);
  return int'(aop) * 2 + int'(size64);
endfunction

localparam int AtomicKinds = 14;

// I/O operations seen in flight, by sequence number
int io_seen_kind[int];
bit io_watching = 1'b0;

// Record every write and atomic of the I/O agent while it is outstanding, so that the kinds that
// completed can be counted at the end.
task automatic watch_io_ops();
  while (io_watching) begin
    foreach (env.io.ops[t]) begin
      if (io_seen_kind.exists(env.io.ops[t].seq)) continue;
      if (env.io.ops[t].op == ReqAtomic)
        io_seen_kind[env.io.ops[t].seq] = atomic_kind(env.io.ops[t].aop, env.io.ops[t].asize);
      else if (env.io.ops[t].op == ReqWritePartial) io_seen_kind[env.io.ops[t].seq] = -2;
      else io_seen_kind[env.io.ops[t].seq] = -1;
    end
    @(posedge clk);
  end
endtask

// flush one way of a traffic set and wait for the end without stopping the traffic
task automatic flush_under_traffic(int slice, int set, int way, string what);
  logic [31:0] v;
  flush_start(slice, set, way, what);
  wait_status(slice, StFlushDone, 60000, what);
  apb_read(slice, RegIrqStatus, v);
  if (!v[10]) fail($sformatf("%s: interrupt status of the flush end is clear", what));
  apb_write(slice, RegIrqStatus, 32'(1) << 10);
endtask

// requests that are never retried, mixed into random_all
bit mix_no_retry = 1'b0;
bit mix_on = 1'b0;
int mix_ungranted = 0;
int mix_inactive = 0;
int mix_departing = 0;

// Send resends without a grant into slice 0 at random, at most two at a time. The agent takes
// no other part in the traffic, so it never holds a grant that one of them could use.
task automatic inject_ungranted(int agent);
  req_op_e op;
  while (mix_on) begin
    @(posedge clk);
    if (env.ag[agent].outstanding() >= 2 || !percent(1)) continue;
    op = percent(50) ? ReqReadShared : ReqReadUnique;
    void'(send_ungranted(agent, op, fresh_line(0), qos_t'($urandom_range(NumQos - 1, 0))));
    mix_ungranted++;
  end
endtask

// The departing agent gives up two of its lines and sends a read after its SHN_OFFBOARD writes.
// None of them may be retried, and only the read gets the error flag.
task automatic departing_requests(int agent);
  line_t line;
  for (int i = 0; i < 2; i++) begin
    if (!env.ag[agent].pick_cached(line, 1)) break;
    env.ag[agent].evict(line, 0);
    mix_departing++;
  end
  void'(env.ag[agent].issue(
      ReqReadShared, fresh_line(0), qos_t'($urandom_range(NumQos - 1, 0)), -1, 1
  ));
  mix_departing++;
endtask

// offboard an agent whose own traffic has just stopped, then bring it back into the traffic
task automatic offboard_under_traffic(int agent, string what);
  int n;
  env.ag[agent].enabled = 0;

  // A retried request resent during the offboarding is answered with the error flag, and so may
  // be one already waiting at the REQ port. The reference model checks which it must be.
  foreach (env.ag[agent].reqs[t]) env.ag[agent].reqs[t].expect_err = 1;
  note($sformatf(
       "%s: offboarding agent %0d with %0d requests in flight and %0d lines held",
       what,
       agent,
       env.ag[agent].outstanding(),
       env.ag[agent].cache.size()
       ));

  // Hold every REQ link from before the first SHN_OFFBOARD write until the last, because a
  // request that reaches a slice before its own write may be served either way, and the
  // reference model does not follow that choice. The pause lets the REQ buffers empty first.
  env.req_paused = 1;
  wait_cycles(8);
  offboard_all(agent, what);
  env.req_paused = 0;
  if (mix_no_retry) departing_requests(agent);
  offboard_finish(agent, what);

  // wait for the agent's own writebacks and evictions before it returns
  n = 0;
  while (env.ag[agent].outstanding() > 0 && n < 40000) begin
    @(posedge clk);
    n++;
  end
  if (env.ag[agent].outstanding() > 0)
    fail($sformatf(
         "%s: agent %0d still has %0d requests after its offboarding",
         what,
         agent,
         env.ag[agent].outstanding()
         ));

  // reads from the agent while it is inactive get the error flag and never RetryAck
  if (mix_no_retry) begin
    for (int i = 0; i < 3; i++) begin
      void'(env.ag[agent].issue(ReqReadShared, fresh_line(0), qos_t'(i), -1, 1));
      mix_inactive++;
    end
    n = 0;
    while (env.ag[agent].outstanding() > 0 && n < 40000) begin
      @(posedge clk);
      n++;
    end
    if (env.ag[agent].outstanding() > 0)
      fail($sformatf("%s: reads of inactive agent %0d never answered", what, agent));
    else
      note($sformatf("%s: inactive agent %0d answered %0d cycles after its reads", what, agent, n));
  end

  // set the active bit in every slice before the agent sends again
  reactivate_agent(agent);
  env.ag[agent].enabled = 1;
  note($sformatf("%s: agent %0d active again", what, agent));
endtask

// ------------------------------------------------------------------
// Every feature at once
// ------------------------------------------------------------------

task automatic test_random_all();
  int agents;
  int windows;
  int depart;
  int flushes;
  int offboards;
  int slice;
  int kind_done[int];
  int partial_done;
  int full_done;
  int rresp;
  int bresp;
  line_t set0[$];
  line_t set1[$];
  line_t spread0[$];
  line_t spread1[$];
  line_t l;
  string missing;
  int streamers[$];
  int injector;
  int stream_depth;

  agents = (NumCaching > 16) ? 16 : NumCaching;
  windows = 8;
  mix_no_retry = $test$plusargs("NO_RETRY_MIX") || test_name == "random_all_no_retry";
  void'($value$plusargs("WINDOWS=%d", windows));

  // In the large build the departing agent owns none of the preloaded entries, because sweeping
  // out one in eight of them would take most of the run.
  depart = (NumCaching > 8) ? 9 : 5;

  // Record every way of slice 0 for agents that have dropped the lines, so that the filter is
  // full from the start and every new line of the slice evicts.
  note($sformatf("random_all: every way of the %0d sets of slice 0 recorded at the start", SfSets));
  for (int set = 0; set < SfSets; set++) preload_set(0, set, TagW'(32'h0010_0000));

  // crowded sets in both slices, and lines spread over their own sets
  pick_set_lines(20, set0);
  for (longint k = 1; set1.size() < 20; k++) begin
    l = line_t'((k << SetW) | (SfSets - 9));
    if (home_slice(l) == 1) set1.push_back(l);
  end
  pick_lines(0, 12, 4096, spread0);
  pick_lines(1, 12, 4096, spread1);

  // stalls on every link and memory channel, and memory errors
  env.cfg.credit_bp = 1;
  env.cfg.credit_bp_on = 300;
  env.cfg.credit_bp_off = 500;
  env.cfg.in_bp = 1;
  env.cfg.in_bp_on = 200;
  env.cfg.in_bp_off = 400;
  env.cfg.credit_lag = 20;
  env.cfg.axi_bp = 1;
  env.cfg.axi_bp_on = 300;
  env.cfg.axi_bp_off = 500;
  env.cfg.ar_ready_pct = 60;
  env.cfg.aw_ready_pct = 60;
  env.cfg.w_ready_pct = 60;
  env.cfg.r_stall_pct = 20;
  env.cfg.rresp_err_pct = 2;
  env.cfg.bresp_err_pct = 2;
  env.cfg.drop_poison = 1;

  // reads, writebacks, evictions, I/O writes and atomics of every class
  env.cfg.jitter = 3;
  env.cfg.qos_mix = 4;
  env.cfg.ro_pct = 5;
  env.cfg.evict_pct = 10;
  env.cfg.capacity = 6;
  io_traffic_knobs();
  env.cfg.io_streams = 8;
  env.cfg.lines = {set0, set1, spread0, spread1};
  env.cfg.traffic = 1;
  env.cfg.req_pct = 10;
  // Keep every tracker of slice 0 busy with streaming reads so that reads are retried, and send
  // requests that are never retried into that load. The small build gives two of its traffic
  // agents to this.
  if (mix_no_retry) begin
    if (NumCaching > 16) begin
      streamers = '{16, 17, 18, 19};
      injector  = 20;
    end else begin
      agents    = NumCaching - 2;
      streamers = '{NumCaching - 2};
      injector  = NumCaching - 1;
    end
    stream_depth = (4 * NumTrk / 3) / streamers.size();
    foreach (streamers[k]) begin
      env.ag[streamers[k]].stream = 1;
      env.ag[streamers[k]].stream_slice = 0;
      env.ag[streamers[k]].stream_max = stream_depth;
      env.ag[streamers[k]].stream_qos = qos_t'(k % NumQos);
      env.ag[streamers[k]].enabled = 1;
    end
    note($sformatf(
         "random_all: %0d agents stream %0d reads each into slice 0, agent %0d sends resends without a grant",
         streamers.size(),
         stream_depth,
         injector
         ));
    mix_on = 1;
    fork
      inject_ungranted(injector);
    join_none
  end

  for (int a = 0; a < agents; a++) env.ag[a].enabled = 1;
  env.io.enabled = 1;
  note($sformatf(
       "random_all: %0d agents and the I/O agent over %0d lines, %0d windows of 2000 cycles",
       agents,
       env.cfg.lines.size(),
       windows
       ));

  io_watching = 1;
  fork
    watch_io_ops();
  join_none

  flushes   = 0;
  offboards = 0;
  for (int i = 0; i < windows; i++) begin
    wait_cycles(2000);
    check_filter_covers(1);
    note($sformatf(
         "random_all: window %0d, %0d transactions, %0d evictions, %0d writes, %0d atomics",
         i,
         completed,
         env.ref_model.ev_count,
         env.io.writes_done,
         env.io.atomics_done
         ));

    // flush a random way of a crowded set in alternate windows
    if (i % 2 == 1) begin
      slice = $urandom_range(1, 0);
      flush_under_traffic(slice, set_of(slice == 0 ? set0[0] : set1[0]), $urandom_range(
                          SfWays - 1, 0), "random_all");
      flushes++;
    end

    // offboard one agent in the middle of the run and bring it back
    if (i == windows / 2) begin
      offboard_under_traffic(depart, "random_all");
      offboards++;
    end
  end

  // drain, with the stalls still on
  mix_on = 0;
  env.stop_traffic();
  env.io.enabled = 0;
  wait_quiet(60000);
  io_watching = 0;
  env.cfg.credit_bp = 0;
  env.cfg.in_bp = 0;
  env.cfg.credit_lag = 0;
  env.cfg.axi_bp = 0;
  env.cfg.rresp_err_pct = 0;
  env.cfg.bresp_err_pct = 0;
  check_filter_covers(1);

  // count what completed
  partial_done = 0;
  full_done = 0;
  foreach (io_seen_kind[seq]) begin
    if (!env.io.op_done(seq)) continue;
    if (io_seen_kind[seq] == -2) partial_done++;
    else if (io_seen_kind[seq] == -1) full_done++;
    else
      kind_done[io_seen_kind[seq]] = kind_done.exists(
          io_seen_kind[seq]
      ) ? kind_done[io_seen_kind[seq]] + 1 : 1;
  end
  missing = "";
  for (int k = 0; k < AtomicKinds; k++)
    if (!kind_done.exists(k))
      missing = {missing, $sformatf(" %s/%0d", atomic_op_e'(k / 2), (k % 2) ? 64 : 32)};
  rresp = 0;
  bresp = 0;
  for (int s = 0; s < Slices; s++) begin
    rresp += env.mem[s].rresp_errs;
    bresp += env.mem[s].bresp_errs;
  end
  note($sformatf(
       "random_all: %0d full and %0d partial writes, %0d atomics of %0d kinds",
       full_done,
       partial_done,
       env.io.atomics_done,
       kind_done.size()
       ));
  note($sformatf(
       "random_all: %0d evictions (%0d dirty), %0d flushes, %0d offboardings",
       env.ref_model.ev_count,
       env.ref_model.ev_dirty,
       flushes,
       offboards
       ));
  note($sformatf(
       "random_all: %0d RRESP and %0d BRESP errors, %0d RetryAck",
       rresp,
       bresp,
       env.ref_model.retries
       ));

  if (mix_no_retry) begin
    note($sformatf(
         "random_all: %0d resends without a grant, %0d requests of the departing agent, %0d of the inactive agent",
         mix_ungranted,
         mix_departing,
         mix_inactive
         ));
    if (mix_ungranted == 0 || mix_departing == 0 || mix_inactive == 0 || env.ref_model.retries == 0)
      fail("random_all: no retry, or a kind of request that is never retried was not sent");
  end

  // every feature took part
  if (full_done == 0 || partial_done == 0)
    fail("random_all: no full or no partial write completed");
  if (missing != "") fail($sformatf("random_all: no atomic completed of kind%s", missing));
  if (env.ref_model.ev_count == 0 || env.ref_model.ev_dirty == 0)
    fail("random_all: no filter eviction, or none with dirty data");
  if (rresp == 0 || bresp == 0) fail("random_all: no RRESP or no BRESP error was returned");
  for (int s = 0; s < Slices; s++)
    for (int c = 0; c < 5; c++)
      if (env.mem[s].stall_cycles[c] == 0)
        fail($sformatf("random_all: slice %0d memory channel %0d never stalled", s, c));
  for (int s = 0; s < Slices; s++)
    for (int c = ChReq; c <= ChDat; c++)
      if (env.in_paused[s][c] == 0)
        fail($sformatf("random_all: slice %0d inbound channel %0d never paused", s, c));
endtask

// ------------------------------------------------------------------
// One line hammered while the trackers are exhausted
// ------------------------------------------------------------------

// The hammered line has a class of its own. An agent resends its retried requests of one class in
// the order they were retried, so a ReadUnique sharing a class with the agent's own background
// reads would wait behind them, which would measure the agent and not the home.
localparam int HammerClass = NumQos - 1;

task automatic test_hammer_retry();
  line_t target;
  int agents;
  int per_agent;
  int hammer_txn[NumCaching];
  int hammer_done[NumCaching];
  bit retry_counted[NumCaching];
  int hammer_retried;
  int background;
  int retries_at_start;
  int grants_at_start;
  int grants;
  int lo;
  int hi;
  bit counting;
  line_t cached[$];

  target = lines0[0];
  agents = NumCaching;
  per_agent = (3 * NumTrk) / agents + 2;
  note($sformatf(
       "hammer_retry: %0d agents hammer %s with ReadUnique, each with %0d background reads",
       agents,
       hex_line(
           target
       ),
       per_agent
       ));
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 300;
  for (int a = 0; a < agents; a++) begin
    env.ag[a].enabled = 1;
    hammer_txn[a] = -1;
    hammer_done[a] = 0;
  end
  hammer_retried = 0;
  background = 0;
  counting = 0;
  retries_at_start = 0;
  grants_at_start = 0;

  for (int c = 0; c < 21000; c++) begin
    if (c == 1000) begin
      counting = 1;
      retries_at_start = env.ref_model.retries;
      grants_at_start = 0;
      for (int q = 0; q < NumQos; q++) grants_at_start += env.ref_model.grants[q];
      for (int a = 0; a < agents; a++) hammer_done[a] = 0;
    end
    for (int a = 0; a < agents; a++) begin

      // count a finished ReadUnique of the line
      if (hammer_txn[a] >= 0 && !env.ag[a].reqs.exists(hammer_txn[a])) begin
        hammer_txn[a] = -1;
        if (counting) hammer_done[a]++;
      end else if (hammer_txn[a] >= 0 && env.ag[a].reqs[hammer_txn[a]].retried && !retry_counted[a]) begin
        hammer_retried++;
        retry_counted[a] = 1;
      end

      // store to the line while it is held, ask for it again once it was taken away
      if (env.ag[a].cache.exists(target)) void'(env.ag[a].store(target));
      else if (hammer_txn[a] < 0 && !env.ag[a].busy(target)) begin
        hammer_txn[a] = env.ag[a].issue(ReqReadUnique, target, qos_t'(HammerClass), 0);
        retry_counted[a] = 0;
      end

      // drop the clean background lines at once
      cached.delete();
      foreach (env.ag[a].cache[l]) if (l != target && !env.ag[a].busy(l)) cached.push_back(l);
      foreach (cached[i]) env.ag[a].cache.delete(cached[i]);

      // keep the trackers of the line's slice taken with background reads of the other classes
      if (env.ag[a].outstanding() < per_agent) begin
        void'(env.ag[a].issue(ReqReadShared, fresh_line(0), qos_t'(a % HammerClass), 0));
        background++;
      end
    end
    @(posedge clk);
    if (c % 2000 == 1999)
      note($sformatf(
           "hammer_retry: cycle %0d, %0d transactions completed, %0d retried",
           c + 1,
           completed,
           env.ref_model.retries
           ));
  end

  // let the line and the background reads drain
  for (int a = 0; a < agents; a++) env.ag[a].enabled = 0;
  wait_quiet(60000);

  grants = 0;
  for (int q = 0; q < NumQos; q++) grants += env.ref_model.grants[q];
  grants -= grants_at_start;
  lo = 1 << 30;
  hi = 0;
  for (int a = 0; a < agents; a++) begin
    if (hammer_done[a] < lo) lo = hammer_done[a];
    if (hammer_done[a] > hi) hi = hammer_done[a];
  end
  note($sformatf(
       "hammer_retry: %0d background reads, %0d RetryAck and %0d CreditGrant in 20000 cycles",
       background,
       env.ref_model.retries - retries_at_start,
       grants
       ));
  note($sformatf(
       "hammer_retry: completions of the line per agent from %0d to %0d, %0d of its requests retried",
       lo,
       hi,
       hammer_retried
       ));
  for (int a = 0; a < agents; a += 8)
    note($sformatf(
         "hammer_retry: completions of agents %0d to %0d:%s",
         a,
         a + 7,
         counts_text(
             hammer_done, a, 8
         )
         ));
  measure("hammered line completions per agent, max minus min", real'(hi - lo), 1, 0);
  if (lo == 0) fail("hammer_retry: an agent never completed a ReadUnique of the line");
  if (env.ref_model.retries - retries_at_start == 0) fail("hammer_retry: no RetryAck was sent");
  if (grants == 0) fail("hammer_retry: no CreditGrant was sent");
  env.cfg.mem_fixed = 0;
  check_retry_drained("hammer_retry");
endtask

function automatic string counts_text(int counts[NumCaching], int first, int count);
  string text;
  text = "";
  for (int i = first; i < first + count && i < NumCaching; i++)
  text = {text, $sformatf(" %0d", counts[i])};
  return text;
endfunction

task automatic run_closure_tests(string name, output bit found);
  found = 1;
  case (name)
    "random_all": test_random_all();
    "random_all_no_retry": test_random_all();
    "hammer_retry": test_hammer_retry();
    default: found = 0;
  endcase
endtask
