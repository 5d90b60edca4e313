// Eviction, race and streaming tests

// tests of this file and the case runner, by name
task automatic run_evict_tests(string name, output bit found);
  string path;
  found = 1;
  if (name == "case") begin
    if (!$value$plusargs("CASE=%s", path)) fail("case: no +CASE=<file> given");
    else test_case(path);
  end else if (name.len() > 5 && name.substr(0, 4) == "case:") begin
    test_case({"dv/tests/cases/", name.substr(5, name.len() - 1), ".case"});
  end else begin
    case (name)
      "evict_own_sharer": test_evict_own_sharer();
      "evict_dirty_o": test_evict_dirty_o();
      "evict_coarse": test_evict_coarse();
      "evict_full": test_evict_full();
      "evict_reset": test_evict_reset();
      "random_evict": test_random_evict();
      "wb_cross_race": test_wb_cross_race();
      "perf_stream_full": test_perf_stream_full();
      "fwd_data": test_fwd_data();
      default: run_maint_tests(name, found);
    endcase
  end
endtask

// ------------------------------------------------------------------
// Helpers
// ------------------------------------------------------------------

line_t set_lines[$];

// fill every way of one slice's set through the backdoor, each entry E and owned by agent
// set mod 8, which does not hold the line; the model creates the same entries when it meets them
task automatic preload_set(int s, int set, logic [TagW-1:0] tag_base);
  sf_set_t word;
  sf_entry_t e;
  line_t l;
  logic [TagW-1:0] tag;
  int w;
  word = '0;
  tag = tag_base;
  w = 0;
  while (w < SfWays) begin
    l = {tag, SetW'(set)};
    if (home_slice(l) == s) begin
      e = '0;
      e.tag = tag;
      e.state = SfE;
      e.owner = agent_t'(set % 8);
      word.ways[w].entry = e;
      word.ways[w].ecc = EntryEccW'(secded_encode(1024'(e), EntryW));
      w++;
    end
    tag++;
  end
  sf_write(s, set, word);
  env.ref_model.preload_slice = s;
  env.ref_model.preload_tag = longint'(tag_base);
  env.ref_model.preload_sets[set] = 1'b1;
endtask

// lines of slice 0 with their own sets, away from the directed lines
function automatic void fresh_lines(int count, int start, output line_t lines[$]);
  pick_lines(0, count, start, lines);
endfunction

// wait until the model has seen an eviction of the line, or give up
task automatic wait_eviction_of(line_t line, int limit, output tb_evict found);
  found = null;
  for (int n = 0; n < limit && found == null; n++) begin
    foreach (env.ref_model.ev_log[i]) if (env.ref_model.ev_log[i].line == line) found = env.ref_model.ev_log[i];
    if (found == null) @(posedge clk);
  end
endtask

function automatic int evictions_of(line_t line);
  int n;
  n = 0;
  foreach (env.ref_model.ev_log[i]) if (env.ref_model.ev_log[i].line == line) n++;
  return n;
endfunction

function automatic int evictions_active();
  int n;
  n = 0;
  for (int s = 0; s < TbSlices; s++)
  foreach (env.ref_model.evs[s][i]) if (!env.ref_model.evs[s][i].done) n++;
  return n;
endfunction

// take lines V0 to V<count-1> of one set, each read by the agent in turn
task automatic fill_ways(int agent, int first, int count);
  for (int i = first; i < first + count; i++) request(agent, ReqReadShared, set_lines[i]);
endtask

// ------------------------------------------------------------------
// Filter eviction
// ------------------------------------------------------------------

task automatic test_evict_own_sharer();
  tb_evict e;
  int txn;
  bit seen_in_flight;
  pick_set_lines(20, set_lines);
  note($sformatf("evict_own_sharer: set %0d of slice 0, V0 shared by agent 2", set_of(set_lines[0])));

  // V0 in S with sharer 2, then V1 to V15 used after it, so V0 is least recently used
  request(1, ReqReadShared, set_lines[0]);
  request(2, ReqReadShared, set_lines[0]);
  request(1, ReqEvict, set_lines[0]);
  void'(expect_state(2, set_lines[0], CsS));
  fill_ways(3, 1, 15);
  if (env.ref_model.ev_count != 0) fail("eviction before the set was full");

  // a miss to V16 evicts V0 while its sharer upgrades it
  note("evict_own_sharer: V16 misses while agent 2 sends CleanUnique for V0");
  env.ag[2].snp_delay = 0;
  void'(env.ag[4].issue(ReqReadShared, set_lines[16]));
  wait_cycles(1);
  txn = env.ag[2].issue(ReqCleanUnique, set_lines[0]);
  seen_in_flight = 0;
  for (int n = 0; n < 3000 && env.ag[2].reqs.exists(txn); n++) begin
    @(posedge clk);
    foreach (env.ref_model.ev_log[i]) begin
      e = env.ref_model.ev_log[i];
      if (e.line == set_lines[0] && e.acked.exists(2) && e.acked[2] && env.ag[2].reqs.exists(txn))
        seen_in_flight = 1;
    end
  end
  wait_quiet(5000);
  if (evictions_of(set_lines[0]) != 1) fail($sformatf("V0 evicted %0d times, expected once", evictions_of(set_lines[0])));
  if (!seen_in_flight) fail("agent 2 did not answer the eviction's SnpInv with its CleanUnique in flight");
  void'(expect_state(2, set_lines[0], CsE));
  void'(expect_state(4, set_lines[16], CsE));

  // the refill of V0 evicts the next oldest way
  if (evictions_of(set_lines[1]) != 1) fail("the refill of V0 did not evict V1");
  check_filter_covers(0);
endtask

task automatic test_evict_dirty_o();
  tb_evict e;
  data_t dirty;
  pick_set_lines(20, set_lines);
  note("evict_dirty_o: V0 dirty in O with two sharers");
  request(1, ReqReadUnique, set_lines[0]);
  store_line(1, set_lines[0]);
  dirty = env.shadow_of(set_lines[0]);
  request(2, ReqReadShared, set_lines[0]);
  request(4, ReqReadShared, set_lines[0]);
  void'(expect_state(1, set_lines[0], CsO));
  fill_ways(3, 1, 15);

  note("evict_dirty_o: V16 evicts V0");
  request(5, ReqReadShared, set_lines[16]);
  wait_eviction_of(set_lines[0], 10, e);
  if (e == null) begin
    fail("V0 was not evicted");
    return;
  end
  if (!e.dirty) fail("the eviction of V0 recalled no dirty data");
  if (!e.acked.exists(1) || !e.acked.exists(2) || !e.acked.exists(4))
    fail("the eviction of V0 did not snoop the owner and both sharers");
  void'(expect_state(1, set_lines[0], CsI));
  void'(expect_state(2, set_lines[0], CsI));
  void'(expect_state(4, set_lines[0], CsI));
  if (env.mem_of(set_lines[0]) != dirty) fail("memory does not hold the recalled dirty line");

  note("evict_dirty_o: a later read of V0 returns the dirty data");
  request(6, ReqReadShared, set_lines[0]);
  void'(expect_state(6, set_lines[0], CsE));
  if (env.ag[6].cache.exists(set_lines[0]) && env.ag[6].cache[set_lines[0]].data != dirty)
    fail("the read after the eviction did not return the dirty data");
endtask

// a coarse entry, evicted, snoops the active agents of its groups and nobody else
task automatic test_evict_coarse();
  tb_evict e;
  sf_hit_t hit;
  bit [NumCaching-1:0] m;
  bit coarse;
  bit [CoarseW-1:0] groups;
  bit [NumCaching-1:0] want;
  int quiet_agent;
  int late_sharer;
  quiet_agent = 41;
  late_sharer = 13;
  if (SfPrecise) begin
    fail("evict_coarse runs in the large build only");
    return;
  end
  pick_set_lines(20, set_lines);
  note("evict_coarse: dirty owner 1 with sharers 8, 12 and 40");
  request(1, ReqReadUnique, set_lines[0]);
  store_line(1, set_lines[0]);
  request(8, ReqReadShared, set_lines[0]);
  request(12, ReqReadShared, set_lines[0]);
  hit = sf_lookup(0, set_lines[0]);
  m = entry_holders(hit.entry, coarse, groups);
  if (coarse) fail("two sharers already in coarse mode");
  request(40, ReqReadShared, set_lines[0]);
  hit = sf_lookup(0, set_lines[0]);
  m = entry_holders(hit.entry, coarse, groups);
  if (!coarse || groups != 16'h040c)
    fail($sformatf("third sharer: coarse %0d groups 0x%0h, expected groups 2, 3 and 10", coarse, groups));

  // agent 41 leaves the active mask, so its group's snoops skip it
  apb_write(0, 'h14, ~32'(1 << (41 - 32)));
  env.active[quiet_agent] = 0;
  fill_ways(3, 1, 15);

  note("evict_coarse: V16 evicts the coarse entry");
  request(5, ReqReadShared, set_lines[16]);
  wait_eviction_of(set_lines[0], 10, e);
  if (e == null) begin
    fail("V0 was not evicted");
    return;
  end
  want = '0;
  for (int a = 8; a < 16; a++) want[a] = 1;
  for (int a = 40; a < 44; a++) want[a] = (a != quiet_agent);
  want[1] = 1;
  m = '0;
  foreach (e.acked[a]) m[a] = 1;
  if (m != want) fail($sformatf("eviction snooped agents %0h, expected %0h", m, want));
  if (!e.dirty) fail("the owner's dirty data was not recalled");

  note("evict_coarse: V0 comes back in pointer mode");
  request(9, ReqReadShared, set_lines[0]);
  request(13, ReqReadShared, set_lines[0]);
  hit = sf_lookup(0, set_lines[0]);
  m = entry_holders(hit.entry, coarse, groups);
  if (coarse || !m[late_sharer] || hit.entry.owner != 9)
    fail($sformatf("V0 after the eviction: coarse %0d holders %0h owner %0d", coarse, m, hit.entry.owner));
  apb_write(0, 'h14, '1);
  env.active[quiet_agent] = 1;
endtask

// every eviction entry waits on a slow agent while more allocations arrive
task automatic test_evict_full();
  line_t lines[$];
  int sets;
  int max_active;
  sets = 3 * NumEvict;
  fresh_lines(sets, 4096, lines);
  note($sformatf("evict_full: %0d full sets, every agent answers snoops 400 cycles late", sets));
  foreach (lines[i]) preload_set(0, set_of(lines[i]), TagW'(32'h0010_0000));
  for (int a = 0; a < 8; a++) env.ag[a].snp_delay = 400;
  for (int i = 0; i < sets; i++) void'(env.ag[i % 4].issue(ReqReadShared, lines[i]));
  max_active = 0;
  for (int n = 0; n < 3000 && !env.quiet(); n++) begin
    @(posedge clk);
    if (evictions_active() > max_active) max_active = evictions_active();
  end
  note($sformatf("evict_full: at most %0d evictions in flight, %0d in all", max_active,
                 env.ref_model.ev_count));
  if (max_active > NumEvict) fail("more evictions in flight than eviction entries");
  if (max_active < NumEvict) fail("the eviction buffer never filled");
  if (env.ref_model.ev_count != sets) fail("not every allocation evicted one entry");
  for (int a = 0; a < 8; a++) env.ag[a].snp_delay = 0;
  wait_quiet(5000);
  foreach (lines[i]) void'(expect_state(i % 4, lines[i], CsE));
endtask

// reset while evictions wait for their snoop responses
task automatic test_evict_reset();
  line_t lines[$];
  fresh_lines(2 * NumEvict, 4096, lines);
  note("evict_reset: evictions in flight, then reset");
  foreach (lines[i]) preload_set(0, set_of(lines[i]), TagW'(32'h0010_0000));
  for (int a = 0; a < 8; a++) env.ag[a].snp_delay = 200;
  foreach (lines[i]) void'(env.ag[i % 4].issue(ReqReadShared, lines[i]));
  wait_cycles(120);
  if (evictions_active() == 0) fail("no eviction in flight at the reset");
  note($sformatf("evict_reset: reset with %0d evictions in flight", evictions_active()));
  rst_n <= 1'b0;
  wait_cycles(1);
  for (int i = 0; i < 5; i++) begin
    @(posedge clk);
    if (snp_valid != 0 || rspo_valid != 0 || dato_valid != 0 || ar_valid != 0 || aw_valid != 0)
      fail("home sends during reset");
  end
  env = new();
  rst_n <= 1'b1;
  wait_ready(SfSets);

  // the filter came back empty, so the same lines allocate without evicting
  foreach (lines[i]) void'(env.ag[i % 4].issue(ReqReadShared, lines[i]));
  wait_quiet(5000);
  if (env.ref_model.ev_count != 0) fail("eviction after reset in an empty filter");
  pick_set_lines(20, set_lines);
  fill_ways(3, 0, 16);
  request(4, ReqReadShared, set_lines[16]);
  if (evictions_of(set_lines[0]) != 1) fail("no eviction after reset");
endtask

// random traffic over two small groups of lines that each share one set
task automatic test_random_evict();
  int agents;
  line_t l1[$];
  line_t l;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  pick_set_lines(20, set_lines);
  l1.delete();
  for (longint k = 1; l1.size() < 20; k++) begin
    l = line_t'((k << SetW) | (SfSets - 9));
    if (home_slice(l) == 1) l1.push_back(l);
  end
  note($sformatf("random_evict: %0d agents over 20 lines of one set in each slice", agents));
  env.cfg.jitter = 3;
  env.cfg.qos_mix = 4;
  env.cfg.ro_pct = 5;
  env.cfg.capacity = 6;
  env.cfg.lines = {set_lines, l1};
  env.cfg.traffic = 1;
  env.cfg.req_pct = 8;
  for (int a = 0; a < agents; a++) env.ag[a].enabled = 1;
  env.io.enabled = 1;
  for (int i = 0; i < 8; i++) begin
    wait_cycles(2000);
    check_filter_covers(1);
    note($sformatf("random_evict: %0d transactions, %0d evictions", completed,
                   env.ref_model.ev_count));
  end
  if (env.ref_model.ev_count == 0) fail("no eviction happened");
  if (env.ref_model.ev_dirty == 0) fail("no eviction recalled dirty data");
endtask

// ------------------------------------------------------------------
// WriteBack and Evict crossing a snoop
// ------------------------------------------------------------------

// Send the writer's request in the cycle its snoop leaves the home, and check that the request
// reached the home before the writer's snoop response did.
task automatic cross_one(string what, int requester, req_op_e req_op, int writer, req_op_e wr_op,
                         line_t line);
  int rtxn;
  int wtxn;
  int s;
  bit sent;
  longint t_snp;
  tb_txn wt;
  s = home_slice(line);
  env.ag[writer].resp_delay = 24;
  if (requester == IoNode) rtxn = env.io.issue(req_op, line);
  else rtxn = env.ag[requester].issue(req_op, line);
  sent = 0;
  for (int n = 0; n < 200 && !sent; n++) begin
    @(posedge clk);
    foreach (env.snp_buf[s][i])
    if (int'(env.snp_buf[s][i].f.tgt) == writer && env.snp_buf[s][i].f.addr == line) sent = 1;
  end
  t_snp = cycle;
  if (!sent) begin
    fail($sformatf("%s: no snoop to agent %0d", what, writer));
    env.ag[writer].resp_delay = 0;
    wait_quiet(5000);
    return;
  end
  wtxn = env.ag[writer].issue(wr_op, line);

  // the writer's request at the home, the snoop still unanswered
  wt = null;
  for (int n = 0; n < 100 && wt == null; n++) begin
    @(posedge clk);
    if (env.ref_model.by_key.exists(env.ref_model.key(writer, wtxn)) &&
        env.ref_model.by_key[env.ref_model.key(writer, wtxn)].req.op == wr_op)
      wt = env.ref_model.by_key[env.ref_model.key(writer, wtxn)];
  end
  if (wt == null) fail($sformatf("%s: %s never reached the home", what, wr_op.name()));
  else if (env.last_snp_rsp[writer] >= t_snp - 1 || wt.t_req < t_snp - 1)
    fail($sformatf("%s: snoop to %0d was not outstanding when %s arrived (snoop %0d, %s %0d, response %0d)",
                   what, writer, wr_op.name(), t_snp, wr_op.name(), wt.t_req,
                   env.last_snp_rsp[writer]));
  else note($sformatf("%s: %s reached the home at %0d, the snoop to agent %0d left at %0d and was unanswered",
                      what, wr_op.name(), wt.t_req, writer, t_snp));
  env.ag[writer].resp_delay = 0;
  wait_quiet(5000);
endtask

task automatic test_wb_cross_race();
  line_t a;
  data_t written;
  a = lines0[0];

  note("wb_cross_race: WriteBack crossing SnpSharedFwd, data written");
  request(0, ReqReadUnique, a);
  store_line(0, a);
  written = env.shadow_of(a);
  cross_one("WriteBack x SnpSharedFwd", 1, ReqReadShared, 0, ReqWriteBack, a);
  void'(expect_state(1, a, CsS));
  if (env.mem_of(a) != written) fail("WriteBack after SnpSharedFwd was not written");

  note("wb_cross_race: WriteBack crossing SnpUniqueFwd, data dropped");
  request(2, ReqReadUnique, a);
  store_line(2, a);
  written = env.mem_of(a);
  cross_one("WriteBack x SnpUniqueFwd", 3, ReqReadUnique, 2, ReqWriteBack, a);
  void'(expect_state(3, a, CsM));
  if (env.mem_of(a) != written) fail("stale WriteBack after SnpUniqueFwd reached memory");

  note("wb_cross_race: WriteBack crossing the SnpInv of a CleanUnique, data dropped");
  request(0, ReqReadShared, a);
  void'(expect_state(3, a, CsO));
  written = env.mem_of(a);
  cross_one("WriteBack x SnpInv", 0, ReqCleanUnique, 3, ReqWriteBack, a);
  void'(expect_state(0, a, CsM));
  if (env.mem_of(a) != written) fail("stale WriteBack after SnpInv reached memory");

  note("wb_cross_race: WriteBack crossing SnpOnceFwd, data written");
  written = env.shadow_of(a);
  cross_one("WriteBack x SnpOnceFwd", IoNode, ReqReadOnce, 0, ReqWriteBack, a);
  if (env.mem_of(a) != written) fail("WriteBack after SnpOnceFwd was not written");

  note("wb_cross_race: Evict crossing SnpSharedFwd, owner removed");
  request(1, ReqReadShared, a);
  void'(expect_state(1, a, CsE));
  cross_one("Evict x SnpSharedFwd", 2, ReqReadShared, 1, ReqEvict, a);
  void'(expect_state(2, a, CsS));

  note("wb_cross_race: Evict crossing SnpUniqueFwd, nothing changed");
  request(2, ReqEvict, a);
  request(1, ReqReadShared, a);
  cross_one("Evict x SnpUniqueFwd", 3, ReqReadUnique, 1, ReqEvict, a);
  void'(expect_state(3, a, CsE));
  check_filter_matches();
endtask

// an owner breaks agent rule 2 and answers forwarding snoops with SnpRespData
task automatic test_fwd_data();
  line_t a;
  data_t dirty;
  a = lines0[0];
  note("fwd_data: dirty owner answers SnpSharedFwd with SnpRespData");
  request(0, ReqReadUnique, a);
  store_line(0, a);
  dirty = env.shadow_of(a);
  env.ag[0].fwd_as_data = 1;
  request(1, ReqReadShared, a);
  void'(expect_state(1, a, CsS));
  void'(expect_state(0, a, CsO));
  if (env.ag[1].cache.exists(a) && env.ag[1].cache[a].data != dirty)
    fail("requester did not get the owner's data");
  if (env.mem_of(a) != dirty) fail("the owner's data was not written to memory");
  expect_err_exact(9, 1);
  expect_irq(9);

  note("fwd_data: owner answers SnpUniqueFwd with SnpRespData");
  request(2, ReqReadUnique, a);
  void'(expect_state(0, a, CsI));
  void'(expect_state(1, a, CsI));
  if (!env.ag[2].cache.exists(a)) fail("ReadUnique requester holds nothing");
  expect_err_exact(9, 2);

  note("fwd_data: owner answers SnpOnceFwd with SnpRespData");
  store_line(2, a);
  env.ag[2].fwd_as_data = 1;
  request(IoNode, ReqReadOnce, a);
  if (env.mem_of(a) != env.shadow_of(a)) fail("the owner's data was not written after SnpOnceFwd");
  expect_err_exact(9, 3);
  if (env.ref_model.cov_fwd_data != 3) fail($sformatf("%0d forwarding snoops answered with data, expected 3",
                                                     env.ref_model.cov_fwd_data));
  env.ag[0].fwd_as_data = 0;
  env.ag[2].fwd_as_data = 0;
  request(3, ReqReadShared, a);
endtask

// ------------------------------------------------------------------
// Steady-state streaming with a full filter
// ------------------------------------------------------------------

task automatic test_perf_stream_full();
  real use_pct;
  real target;
  note($sformatf("perf_stream_full: every way of the %0d sets of slice 0 recorded for agents that dropped the lines", SfSets));
  for (int set = 0; set < SfSets; set++) preload_set(0, set, TagW'(32'h0010_0000));
  note("perf_stream_full: eight agents streaming read misses into slice 0");
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 80;
  for (int a = 0; a < 8; a++) begin
    env.ag[a].enabled = 1;
    env.ag[a].stream = 1;
    env.ag[a].drop_fills = 1;
    env.ag[a].stream_slice = 0;
    env.ag[a].stream_max = 64;
  end
  check_swmr_on = 0;
  wait_cycles(1000);
  stream_measure_start();
  wait_cycles(10000);
  measure_r = 0;
  note($sformatf("perf_stream_full: %0d R beats in %0d cycles, %0d evictions", r_busy, r_cycles,
                 env.ref_model.ev_count));
  stream_report("perf_stream_full");
  use_pct = 100.0 * real'(r_busy) / real'(r_cycles);
  target  = (BuildName == "large") ? 85.0 : 45.0;
  measure("R-channel use with a full filter, slice 0", use_pct, target, 1, "%");
  if (env.ref_model.ev_count == 0) fail("no eviction while streaming into a full filter");
  check_swmr_on = 1;
endtask
