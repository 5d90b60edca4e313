// Maintenance tests

localparam int RegStatus = 'h008;
localparam int RegActiveLo = 'h010;
localparam int RegActiveHi = 'h014;
localparam int RegIrqStatus = 'h020;
localparam int RegIrqEnable = 'h024;
localparam int RegFlush = 'h080;
localparam int RegOffboard = 'h084;

localparam int StInitBusy = 0;
localparam int StFlushBusy = 1;
localparam int StFlushDone = 2;
localparam int StOffbBusy = 3;
localparam int StOffbDone = 4;

// write that must be refused, or accepted, as the register rules say
task automatic apb_write_expect(int slice, int offset, logic [31:0] data, bit refused);
  @(posedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b1;
  paddr <= 15'((slice << 12) | offset);
  pwdata <= data;
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  while (!pready) @(posedge clk);
  if (pslverr != refused)
    fail($sformatf("APB write of 0x%0h to 0x%0h: PSLVERR %0d, expected %0d", data,
                   (slice << 12) | offset, pslverr, refused));
  psel <= 1'b0;
  penable <= 1'b0;
endtask

function automatic int offb_step(logic [31:0] status);
  return int'(status[10:8]);
endfunction

// poll a status bit of one slice until it is set
task automatic wait_status(int slice, int bit_index, int limit, string what);
  logic [31:0] v;
  int n;
  n = 0;
  do begin
    apb_read(slice, RegStatus, v);
    n += 4;
  end while (!v[bit_index] && n < limit);
  if (!v[bit_index]) fail($sformatf("%s: slice %0d status 0x%0h after %0d cycles", what, slice, v, n));
  else note($sformatf("%s: slice %0d done after about %0d cycles", what, slice, n));
endtask

task automatic flush_start(int slice, int set, int way, string what);
  logic [31:0] v;
  note($sformatf("%s: flush set %0d way %0d of slice %0d", what, set, way, slice));
  apb_write(slice, RegFlush, 32'((way << 16) | set));
  apb_read(slice, RegStatus, v);
  if (!v[StFlushBusy] && !v[StFlushDone]) fail($sformatf("%s: flush neither busy nor done", what));
endtask

task automatic flush_way(int slice, int set, int way, string what);
  flush_start(slice, set, way, what);
  flush_wait(slice, what);
endtask

task automatic flush_wait(int slice, string what);
  logic [31:0] v;
  wait_status(slice, StFlushDone, 5000, what);
  apb_read(slice, RegIrqStatus, v);
  if (!v[10]) fail($sformatf("%s: interrupt status of the flush end is clear", what));
  apb_write(slice, RegIrqStatus, 32'(1) << 10);
endtask

// flush the way that holds a line
task automatic flush_line(line_t line, string what);
  sf_hit_t hit;
  hit = sf_lookup(home_slice(line), line);
  if (!hit.found) begin
    fail($sformatf("%s: %s has no filter entry to flush", what, hex_line(line)));
    return;
  end
  flush_way(home_slice(line), set_of(line), hit.way, what);
endtask

function automatic bit line_gone(line_t line, string what);
  if (sf_lookup(home_slice(line), line).found) begin
    fail($sformatf("%s: %s still in the filter", what, hex_line(line)));
    return 0;
  end
  return 1;
endfunction

// ------------------------------------------------------------------

task automatic test_flush();
  line_t a;
  line_t b;
  line_t c;
  line_t d;
  line_t e;
  data_t dirty;
  int n;
  sf_set_t word;
  int free_way;
  a = lines0[0];
  b = lines0[1];
  c = lines0[2];
  d = lines0[3];
  e = lines0[4];

  // clean E: the owner returns its line, memory is not written
  request(0, ReqReadShared, a);
  n = env.mem[0].writes;
  flush_line(a, "flush clean");
  wait_quiet(2000);
  void'(line_gone(a, "flush clean"));
  void'(expect_state(0, a, CsI));
  if (env.mem[0].writes != n) fail("flush of a clean line wrote memory");

  // dirty M: the line is written and read back
  request(1, ReqReadUnique, b);
  store_line(1, b);
  dirty = env.shadow_of(b);
  flush_line(b, "flush dirty");
  wait_quiet(2000);
  void'(line_gone(b, "flush dirty"));
  void'(expect_state(1, b, CsI));
  if (env.mem_of(b) != dirty) fail("flush of a dirty line did not write it");
  request(2, ReqReadShared, b);
  void'(expect_state(2, b, CsE));

  // shared by two agents: both invalidated
  request(1, ReqReadShared, c);
  request(2, ReqReadShared, c);
  request(1, ReqEvict, c);
  request(3, ReqReadShared, c);
  n = env.ref_model.ev_snoops;
  flush_line(c, "flush shared");
  wait_quiet(2000);
  void'(line_gone(c, "flush shared"));
  void'(expect_state(2, c, CsI));
  void'(expect_state(3, c, CsI));
  if (env.ref_model.ev_snoops - n != 2) fail("flush of a shared line did not snoop both sharers");

  // coarse entry, large build: every active agent of the groups
  if (!SfPrecise) begin
    request(1, ReqReadUnique, d);
    store_line(1, d);
    request(8, ReqReadShared, d);
    request(12, ReqReadShared, d);
    request(40, ReqReadShared, d);
    n = env.ref_model.ev_snoops;
    flush_line(d, "flush coarse");
    wait_quiet(2000);
    void'(line_gone(d, "flush coarse"));
    if (env.ref_model.ev_snoops - n != 13) fail($sformatf(
        "flush of a coarse entry sent %0d snoops, expected 13", env.ref_model.ev_snoops - n));
  end

  // transaction in flight: the flush waits behind it and removes what it wrote
  request(0, ReqReadUnique, e);
  store_line(0, e);
  dirty = env.shadow_of(e);
  env.ag[0].resp_delay = 150;
  void'(env.ag[1].issue(ReqReadShared, e));
  wait_cycles(40);
  flush_start(0, set_of(e), sf_lookup(0, e).way, "flush in flight");
  apb_write_expect(0, RegFlush, 32'(set_of(a)), 1);
  apb_write_expect(0, RegOffboard, 32'd5, 1);
  flush_wait(0, "flush in flight");
  env.ag[0].resp_delay = 0;
  wait_quiet(3000);
  void'(line_gone(e, "flush in flight"));
  void'(expect_state(0, e, CsI));
  void'(expect_state(1, e, CsI));
  if (env.mem_of(e) != dirty) fail("flush after the forwarded read did not write the dirty line");

  // a free way: no snoop
  word = sf_read(0, set_of(a));
  free_way = -1;
  for (int w = SfWays - 1; w >= 0; w--) if (word.ways[w].entry.state == SfI) free_way = w;
  n = env.ref_model.ev_snoops;
  if (free_way < 0) fail("no free way to flush");
  else flush_way(0, set_of(a), free_way, "flush free way");
  wait_quiet(2000);
  if (env.ref_model.ev_snoops != n) fail("flush of a free way sent a snoop");

  // set out of range
  if (SfSets < 8192) apb_write_expect(0, RegFlush, 32'(SfSets), 1);
endtask

// background traffic of other agents on lines of both slices, some shared with the agent
task automatic offb_traffic(int skip, line_t extra[$]);
  line_t l0[$];
  line_t l1[$];
  int agents;
  pick_lines(0, 3, 2048, l0);
  pick_lines(1, 3, 2048, l1);
  env.cfg.lines = {l0, l1, extra};
  env.cfg.traffic = 1;
  env.cfg.req_pct = 6;
  env.cfg.qos_mix = 4;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  for (int a = 0; a < agents; a++) if (a != skip) env.ag[a].enabled = 1;
endtask

// Snoops to the departing agent and the interrupt, sampled at the same clock edges. The
// offboarding end is dated by irq_o with only its own interrupt enabled, because a status poll
// over APB sees it a few cycles late.
int offb_watch = -1;
longint offb_edge = 0;
longint offb_last_snoop[Slices];
longint offb_irq_rise = -1;
bit offb_irq_q = 1'b0;
logic [31:0] offb_irq_enable[Slices];

always @(posedge clk) begin
  offb_edge++;
  if (offb_watch >= 0) begin
    for (int s = 0; s < Slices; s++)
      if (snp_valid[s] && int'(snp_flit[s].tgt) == offb_watch) offb_last_snoop[s] = offb_edge;
    if (irq && !offb_irq_q) offb_irq_rise = offb_edge;
  end
  offb_irq_q = irq;
end

task automatic offboard_all(int agent, string what);
  logic [31:0] v;

  // leave only the offboarding interrupt enabled
  for (int s = 0; s < Slices; s++) begin
    apb_read(s, RegIrqEnable, offb_irq_enable[s]);
    apb_write(s, RegIrqEnable, 32'(1) << 11);
    apb_write(s, RegIrqStatus, 32'(1) << 11);
    offb_last_snoop[s] = -1;
  end
  wait_cycles(3);
  if (irq) fail($sformatf("%s: interrupt high with only the offboarding end enabled", what));
  offb_irq_rise = -1;
  offb_watch = agent;

  env.ref_model.offb_agent = agent;
  env.ref_model.offb_since = cycle;
  foreach (env.ref_model.offb_done[s]) env.ref_model.offb_done[s] = 0;
  for (int s = 0; s < Slices; s++) apb_write(s, RegOffboard, 32'(agent));
endtask

// Date the end of every slice by the rise of irq_o. A slice found done alone after a rise ended
// in the cycle before the rise, and no snoop to the agent may leave it from that cycle on. When
// two slices show done after one rise, the later end is known only to the poll, so it is checked
// against the poll instead.
task automatic offboard_finish(int agent, string what);
  logic [31:0] v;
  int n;
  int found[$];
  longint rise;
  longint polled;
  bit all_done;

  n = 0;
  do begin
    all_done = 1;
    for (int s = 0; s < Slices; s++) if (!env.ref_model.offb_done[s]) all_done = 0;
    if (all_done) break;

    // wait for a rise, polling now and then in case the interrupt never comes
    while (offb_irq_rise == -1 && n < 40 * SfSets) begin
      @(posedge clk);
      n++;
      if (n % 4000 == 0) break;
    end
    rise = offb_irq_rise;

    // find the slices that have ended
    found.delete();
    for (int s = 0; s < Slices; s++) begin
      if (env.ref_model.offb_done[s]) continue;
      apb_read(s, RegStatus, v);
      n += 4;
      if (v[StOffbDone]) found.push_back(s);
    end
    polled = offb_edge;
    foreach (found[i]) begin
      int s;
      s = found[i];
      env.ref_model.offb_done[s] = 1;
      env.ref_model.offb_done_at[s] = cycle;
      if (rise >= 0 && found.size() == 1) begin
        note($sformatf("%s: slice %0d done after about %0d cycles, dated by the interrupt", what, s, n));
        if (offb_last_snoop[s] >= rise - 1)
          fail($sformatf("%s: slice %0d snooped agent %0d at edge %0d, after its offboarding ended (interrupt high from edge %0d)",
                         what, s, agent, offb_last_snoop[s], rise));
      end else begin
        note($sformatf("%s: slice %0d done after about %0d cycles, dated by polling", what, s, n));
        if (offb_last_snoop[s] >= polled)
          fail($sformatf("%s: slice %0d snooped agent %0d after its offboarding ended", what, s, agent));
      end
      apb_read(s, RegIrqStatus, v);
      if (!v[11]) fail($sformatf("%s: interrupt status of the offboarding end is clear", what));
      apb_write(s, RegIrqStatus, 32'(1) << 11);
    end
    if (rise >= 0 && found.size() == 0)
      fail($sformatf("%s: interrupt rose but no slice shows its offboarding ended", what));

    // a slice that ended while the others were cleared keeps the interrupt high
    wait_cycles(3);
    offb_irq_rise = -1;
    if (irq) offb_irq_rise = -2;
  end while (n < 40 * SfSets);

  all_done = 1;
  for (int s = 0; s < Slices; s++) if (!env.ref_model.offb_done[s]) all_done = 0;
  if (!all_done) fail($sformatf("%s: offboarding did not end within %0d cycles", what, n));
  offb_watch = -1;
  env.active[agent] = 0;
  for (int s = 0; s < Slices; s++) begin
    apb_read(s, agent < 32 ? RegActiveLo : RegActiveHi, v);
    if (v[agent%32]) fail($sformatf("%s: active bit of agent %0d still set in slice %0d", what, agent, s));
    apb_write(s, RegIrqEnable, offb_irq_enable[s]);
  end
  if (env.ag[agent].cache.size() != 0)
    fail($sformatf("%s: agent %0d still holds %0d lines", what, agent, env.ag[agent].cache.size()));
  foreach (env.ref_model.dir[l]) begin
    tb_dir d;
    d = env.ref_model.dir[l];
    if ((d.st inside {SfE, SfO} && d.owner == agent) || (!d.coarse && d.shr[agent]))
      fail($sformatf("%s: model still records agent %0d for %s", what, agent, hex_line(l)));
  end
endtask

// Set the active bit of an offboarded agent in every slice. Each slice snoops the agent for a
// coarse group bit from its own write on, while the next slice is still being written, so the
// model follows the bit per slice and takes every request sent until the last write as sent
// before the return.
task automatic reactivate_agent(int agent);
  env.ref_model.back_agent = agent;
  env.ref_model.back_since = longint'(64'h7fff_ffff_ffff_ffff);
  for (int s = 0; s < Slices; s++) begin
    env.ref_model.back_set[s] = 1;
    apb_write(s, agent < 32 ? RegActiveLo : RegActiveHi, '1);
  end
  env.active[agent] = 1;
  foreach (env.ref_model.back_set[s]) env.ref_model.back_set[s] = 0;
  env.ref_model.back_since = cycle;
  env.ref_model.offb_agent = -1;
endtask

// bring the agent back after it was removed
task automatic offboard_return(int agent, line_t line);
  reactivate_agent(agent);
  request(agent, ReqReadShared, line);
endtask

task automatic test_offboard();
  int a;
  line_t held[$];
  data_t dirty1;
  data_t dirty3;
  a = 5;
  pick_lines(0, 5, 3072, held);
  note("offboard: agent 5 holds E, M, S and O lines, other agents keep running");
  request(a, ReqReadShared, held[0]);
  request(a, ReqReadUnique, held[1]);
  store_line(a, held[1]);
  dirty1 = env.shadow_of(held[1]);
  request(6, ReqReadShared, held[2]);
  request(a, ReqReadShared, held[2]);
  request(a, ReqReadUnique, held[3]);
  store_line(a, held[3]);
  dirty3 = env.shadow_of(held[3]);
  request(7, ReqReadShared, held[3]);
  void'(expect_state(a, held[3], CsO));
  offb_traffic(a, held[4:4]);
  wait_cycles(500);

  offboard_all(a, "offboard");
  void'(env.ag[a].issue(ReqReadShared, held[4], 0, -1, 1));
  offboard_finish(a, "offboard");
  env.stop_traffic();
  wait_quiet(20000);
  if (env.mem_of(held[1]) != dirty1) fail("the offboarded agent's dirty M line was not written");
  if (env.mem_of(held[3]) != dirty3) fail("the offboarded agent's dirty O line was not written");
  expect_err_count(7, 1);
  offboard_return(a, held[0]);
  void'(expect_state(a, held[0], CsE));
endtask

task automatic test_offboard_inflight();
  int a;
  line_t held[$];
  logic [31:0] v;
  int n;
  a = 5;
  pick_lines(0, 6, 3072, held);
  note("offboard_inflight: reads of agent 5 in flight, a forwarding snoop waits at it");
  request(a, ReqReadShared, held[0]);
  request(a, ReqReadUnique, held[1]);
  store_line(a, held[1]);
  request(a, ReqReadShared, held[2]);
  request(2, ReqReadShared, held[2]);
  offb_traffic(a, held[5:5]);

  // Keep agents 2, 3 and 4 out of the random traffic, because its evictions would give up
  // the lines this test scripts for them.
  for (int i = 2; i <= 4; i++) env.ag[i].enabled = 0;

  // two reads of the agent accepted and waiting on memory
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 300;
  void'(env.ag[a].issue(ReqReadShared, held[3]));
  void'(env.ag[a].issue(ReqReadShared, held[4]));

  // a forwarding snoop to the agent, answered late
  env.ag[a].snp_delay = 250;
  void'(env.ag[3].issue(ReqReadShared, held[1]));
  wait_cycles(40);
  offboard_all(a, "offboard_inflight");

  // another agent's ReadUnique meets the sweep on a line the agent shares
  n = 0;
  do begin
    apb_read(0, RegStatus, v);
    n += 4;
  end while (offb_step(v) < 2 && n < 4000);
  if (offb_step(v) != 2) fail($sformatf("offboard_inflight: sweep not reached, step %0d", offb_step(v)));
  void'(env.ag[4].issue(ReqReadUnique, held[2]));
  env.cfg.mem_fixed = 0;
  env.ag[a].snp_delay = 0;
  offboard_finish(a, "offboard_inflight");
  env.stop_traffic();
  wait_quiet(20000);
  void'(expect_state(3, held[1], CsS));
  void'(expect_state(4, held[2], CsE));
  offboard_return(a, held[0]);
endtask

task automatic test_offboard_reset();
  logic [31:0] v;
  int n;
  note("offboard_reset: reset in the middle of the sweep");
  request(5, ReqReadShared, lines0[0]);
  offb_traffic(5, lines0[1:1]);
  offboard_all(5, "offboard_reset");
  n = 0;
  do begin
    apb_read(0, RegStatus, v);
    n += 4;
  end while (offb_step(v) < 2 && n < 4000);
  if (offb_step(v) != 2) fail("offboard_reset: sweep not reached");
  rst_n <= 1'b0;
  wait_cycles(3);
  env = new();
  rst_n <= 1'b1;

  // APB in the first cycle after the release edge, during the initialization sweep
  repeat (2) @(posedge clk);
  psel <= 1'b1;
  pwrite <= 1'b0;
  paddr <= 15'(RegStatus);
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  while (!pready) @(posedge clk);
  v = prdata;
  psel <= 1'b0;
  penable <= 1'b0;
  if (!v[StInitBusy] || v[StOffbBusy] || v[StOffbDone])
    fail($sformatf("offboard_reset: status 0x%0h after reset", v));
  apb_write_expect(0, RegFlush, 32'd1, 1);
  apb_write_expect(0, RegOffboard, 32'd5, 1);
  wait_ready(SfSets);
  apb_read(0, RegActiveLo, v);
  if (v[5] != 1'b1) fail("offboard_reset: active bit not restored by reset");
  request(5, ReqReadShared, lines0[0]);
  void'(expect_state(5, lines0[0], CsE));
  offb_traffic(5, lines0[1:1]);
  wait_cycles(2000);
endtask

// ------------------------------------------------------------------
// Urgent maintenance on a busy set
// ------------------------------------------------------------------

// S0 wait of an urgent operation on a held set: three cycles until it is taken from a free set,
// five of S1 to S5, four for the write queue to drain an older image of the set, and one more
// before the drained set can be read.
localparam int UrgentS0Bound = 3 + 5 + 4 + 1;

// Delay that traffic can add to a flush after S0, beyond the same flush on an idle slice: eight
// snoop jobs ahead of its own with up to eight snoops each, and one B round trip of a full
// writeback buffer.
localparam int UrgentQueueBound = 8 * 8 + 16;

// Offboarding of one slice under the hammer: one sweep operation per set, each taken within four
// cycles, and 2,000 cycles for the drain steps.
localparam int UrgentOffbBound = 4 * SfSets + 2000;

// S0 to the first snoop on the link, for an eviction (S0 to S4, S4 to the wake, job to SNP flit)
// and for a lookup's own snoop job (S0 to S4, job to SNP flit)
localparam int EvictSnoopLatency = 4 + 4 + 3;
localparam int LookupSnoopLatency = 4 + 3;

// Slice 0 port events of one run, dated by the watcher's own edge count. The flush end is dated
// by the rise of irq_o while only the flush interrupt is enabled. Snoops count only for the
// flushed line and the line of the woken read, because the background traffic can evict other
// lines of the set.
bit urgent_on = 1'b0;
int urgent_set = -1;
line_t urgent_target;
line_t urgent_woken;
int urgent_ack_agent = -1;
int urgent_wait_agent = -1;
longint urgent_edge = 0;
longint urgent_apb_at;
longint urgent_ack_at;
longint urgent_wait_ack_at;
longint urgent_irq_at;
longint urgent_evict_at;
line_t urgent_evict_line;
snp_op_e urgent_evict_op;
int urgent_evict_target;
longint urgent_lookup_at;
line_t urgent_lookup_line;
snp_op_e urgent_lookup_op;
int urgent_lookup_target;
longint urgent_requests[$];
longint urgent_arrivals[$];
longint urgent_stalls[$];
bit urgent_irq_q = 1'b0;

always @(posedge clk) begin
  urgent_edge++;
  if (rst_n && urgent_on && env != null) begin
    if (psel && penable && pwrite && (paddr == 15'(RegFlush) || paddr == 15'(RegOffboard)))
      urgent_apb_at = urgent_edge;
    for (int l = 0; l < RspInLanes; l++) begin
      if (!rsp_valid[0][l] || rsp_flit[0][l].op != RspCompAck) continue;
      if (int'(rsp_flit[0][l].src) == urgent_ack_agent && urgent_ack_at < 0)
        urgent_ack_at = urgent_edge;
      if (int'(rsp_flit[0][l].src) == urgent_wait_agent) urgent_wait_ack_at = urgent_edge;
    end
    if (snp_valid[0]) begin
      if (env.ref_model.is_evict_htxn(int'(snp_flit[0].txn))) begin
        if (urgent_evict_at < 0 && snp_flit[0].addr == urgent_target) begin
          urgent_evict_at = urgent_edge;
          urgent_evict_line = snp_flit[0].addr;
          urgent_evict_op = snp_flit[0].op;
          urgent_evict_target = int'(snp_flit[0].tgt);
        end
      end else if (urgent_lookup_at < 0 && snp_flit[0].addr == urgent_woken) begin
        urgent_lookup_at = urgent_edge;
        urgent_lookup_line = snp_flit[0].addr;
        urgent_lookup_op = snp_flit[0].op;
        urgent_lookup_target = int'(snp_flit[0].tgt);
      end
    end
    if (req_valid[0]) urgent_arrivals.push_back(urgent_edge);
    if (req_valid[0] && set_of(req_flit[0].addr) == urgent_set)
      urgent_requests.push_back(urgent_edge);
    if (u_dut.g_slice[0].u_slice.u_sf_pipe.wq_stall) urgent_stalls.push_back(urgent_edge);
    if (irq && !urgent_irq_q && urgent_irq_at < 0) urgent_irq_at = urgent_edge;
  end
  urgent_irq_q = irq;
end

function automatic void urgent_arm(line_t target, line_t woken, int ack_agent, int wait_agent);
  urgent_set = set_of(target);
  urgent_target = target;
  urgent_woken = woken;
  urgent_ack_agent = ack_agent;
  urgent_wait_agent = wait_agent;
  urgent_apb_at = -1;
  urgent_ack_at = -1;
  urgent_wait_ack_at = -1;
  urgent_irq_at = -1;
  urgent_evict_at = -1;
  urgent_lookup_at = -1;
  urgent_requests.delete();
  urgent_arrivals.delete();
  urgent_stalls.delete();
  urgent_on = 1'b1;
endfunction

function automatic int urgent_count(longint edges[$], longint from, longint to);
  int n;
  n = 0;
  foreach (edges[i]) if (edges[i] >= from && edges[i] <= to) n++;
  return n;
endfunction

// flush a way of slice 0 and return the cycles from the APB write to its snoop and to its end
task automatic urgent_flush(int set, int way, string what, output longint to_snoop,
                            output longint to_end);
  flush_start(0, set, way, what);
  flush_wait(0, what);
  to_snoop = (urgent_evict_at < 0) ? -1 : urgent_evict_at - urgent_apb_at;
  to_end = (urgent_irq_at < 0) ? -1 : urgent_irq_at - urgent_apb_at;
  if (to_end < 0) fail($sformatf("%s: the flush end raised no interrupt", what));
endtask

// wait until memory holds the line's dirty data
task automatic urgent_expect_memory(line_t line, data_t dirty, string what);
  int n;
  n = 0;
  while (env.mem_of(line) != dirty && n < 2000) begin
    @(posedge clk);
    n++;
  end
  if (env.mem_of(line) != dirty)
    fail($sformatf("%s: the dirty data of %s never reached memory", what, hex_line(line)));
endtask

// wait until an agent has no request left
task automatic urgent_agent_idle(int agent, string what);
  int n;
  n = 0;
  while (env.ag[agent].outstanding() > 0 && n < 5000) begin
    @(posedge clk);
    n++;
  end
  if (env.ag[agent].outstanding() > 0)
    fail($sformatf("%s: agent %0d still has %0d requests", what, agent,
                   env.ag[agent].outstanding()));
endtask

// A flush of a dirty line in a set that seven agents (eight in the large build) hammer with reads,
// stores, WriteBacks and Evicts, alongside seven more sets of its bank, started at a swept delay
// after a request of the set. The other sets keep the bank read in most cycles, so that the set's
// images stay in the write queue. Then the holder of the line is offboarded while the hammer goes
// on.
task automatic test_maint_urgent_held_set();
  string what;
  int set;
  int holder;
  int agents;
  int runs;
  int met_requests;
  int met_stalls;
  int met_both;
  int delayed;
  int requests_in;
  int stalls_in;
  int bound;
  int n;
  line_t hot[$];
  line_t same_bank[$];
  line_t more[$];
  line_t cold;
  line_t other;
  data_t dirty;
  sf_hit_t hit;
  logic [31:0] irq_enable;
  longint idle_snoop;
  longint idle_end;
  longint to_snoop;
  longint to_end;
  longint s0_at;
  longint worst;
  longint started;
  longint took;

  what = "maint_urgent_held_set";
  holder = NumCaching - 1;
  agents = (NumCaching > 8) ? 8 : NumCaching - 1;
  runs = 24;
  set = SfSets - 9;
  lines_of_set(0, set, 9, hot);
  cold = hot.pop_back();
  for (int k = 1; k < 8; k++) begin
    lines_of_set(0, set - 4 * k, 4, more);
    same_bank = {same_bank, more};
  end
  other = fresh_line(1);
  apb_read(0, RegIrqEnable, irq_enable);
  apb_write(0, RegIrqEnable, 32'(1) << 10);

  // time the flush of a dirty line on the idle slice
  note($sformatf("%s: agent %0d holds %s of set %0d dirty, flushed on the idle slice", what,
                 holder, hex_line(cold), set));
  request(holder, ReqReadUnique, cold);
  store_line(holder, cold);
  dirty = env.shadow_of(cold);
  hit = sf_lookup(0, cold);
  urgent_arm(cold, cold, -1, -1);
  urgent_flush(set, hit.way, what, idle_snoop, idle_end);
  wait_quiet(2000);
  void'(line_gone(cold, what));
  void'(expect_state(holder, cold, CsI));
  if (env.mem_of(cold) != dirty) fail($sformatf("%s: the idle flush did not write the line", what));
  if (idle_snoop < 0) fail($sformatf("%s: the idle flush sent no snoop", what));
  bound = int'(idle_end) + UrgentS0Bound + UrgentQueueBound;
  note($sformatf("%s: idle flush snoops after %0d cycles and ends after %0d, bound %0d", what,
                 idle_snoop, idle_end, bound));

  // hammer the set and seven more sets of its bank
  note($sformatf("%s: %0d agents hammer %0d lines of set %0d and %0d lines of sets %0d to %0d of its bank",
                 what, agents, hot.size(), set, same_bank.size(), set - 28, set - 4));
  env.cfg.mem_fixed = 0;
  env.cfg.mem_lat_min = 4;
  env.cfg.mem_lat_max = 12;
  env.cfg.b_lat = 8;
  env.cfg.jitter = 2;
  env.cfg.qos_mix = 4;
  env.cfg.req_pct = 100;
  env.cfg.store_pct = 60;
  env.cfg.evict_pct = 30;
  env.cfg.silent_pct = 0;
  env.cfg.ru_pct = 40;
  env.cfg.max_out = 6;
  env.cfg.capacity = 6;
  env.cfg.lines = {hot, same_bank};
  env.cfg.traffic = 1;
  for (int a = 0; a < agents; a++) env.ag[a].enabled = 1;
  wait_cycles(500);

  // sweep the flush start over 12 cycles after a request of the set
  met_requests = 0;
  met_stalls = 0;
  met_both = 0;
  delayed = 0;
  worst = 0;
  for (int run = 0; run < runs; run++) begin
    lanes_issue_wait(holder, ReqReadUnique, cold);
    store_line(holder, cold);
    dirty = env.shadow_of(cold);
    wait_cycles(20);
    hit = sf_lookup(0, cold);
    if (!hit.found) begin
      fail($sformatf("%s: run %0d, %s has no filter entry to flush", what, run, hex_line(cold)));
      continue;
    end

    // start the flush a swept delay after a request of the set reaches the REQ port
    urgent_arm(cold, cold, -1, -1);
    n = 0;
    while (urgent_requests.size() == 0 && n < 2000) begin
      @(posedge clk);
      n++;
    end
    if (urgent_requests.size() == 0) fail($sformatf("%s: run %0d, the set saw no request", what, run));
    wait_cycles(run % 12);
    urgent_flush(set, hit.way, what, to_snoop, to_end);

    // count what the set saw while the flush waited
    s0_at = urgent_evict_at - EvictSnoopLatency;
    requests_in = urgent_count(urgent_requests, urgent_apb_at - 4, s0_at);
    stalls_in = urgent_count(urgent_stalls, urgent_apb_at, s0_at);
    if (requests_in > 0) met_requests++;
    if (stalls_in > 0) met_stalls++;
    if (requests_in > 0 && stalls_in > 0) met_both++;
    if (to_snoop - idle_snoop >= 3) delayed++;
    if (to_end > worst) worst = to_end;
    note($sformatf(
         "%s: run %0d, start %0d cycles after a request of the set, snoop after %0d, end after %0d, %0d requests of the set and %0d write queue stalls while it waited",
         what, run, run % 12, to_snoop, to_end, requests_in, stalls_in));

    // check the flushed line
    if (urgent_evict_at < 0 || urgent_evict_line != cold || urgent_evict_op != SnpCleanInv ||
        urgent_evict_target != holder)
      fail($sformatf("%s: run %0d, the flush did not send SnpCleanInv for %s to agent %0d", what,
                     run, hex_line(cold), holder));
    if (to_end > bound)
      fail($sformatf("%s: run %0d, the flush ended after %0d cycles, bound %0d", what, run, to_end,
                     bound));
    void'(expect_state(holder, cold, CsI));
    void'(line_gone(cold, what));
    urgent_expect_memory(cold, dirty, what);
    if (run % 6 == 5) check_filter_covers(1);
  end
  note($sformatf(
       "%s: %0d runs, %0d with requests of the set and %0d with write queue stalls while the flush waited (%0d with both), %0d snooped at least 3 cycles later than on the idle slice, longest %0d cycles",
       what, runs, met_requests, met_stalls, met_both, delayed, worst));
  if (met_both == 0)
    fail($sformatf("%s: no flush waited while its set was both requested and queued", what));

  // offboard the holder of the line while the hammer goes on
  for (int round = 0; round < 2; round++) begin
    lanes_issue_wait(holder, ReqReadUnique, cold);
    store_line(holder, cold);
    dirty = env.shadow_of(cold);
    lanes_issue_wait(holder, ReqReadShared, other);
    wait_cycles(20 + 5 * round);
    urgent_arm(cold, cold, -1, -1);
    started = cycle;
    offboard_all(holder, what);
    offboard_finish(holder, what);
    took = env.ref_model.offb_done_at[0] - started;
    s0_at = urgent_evict_at - EvictSnoopLatency;
    requests_in = urgent_count(urgent_requests, s0_at - 16, s0_at);
    stalls_in = urgent_count(urgent_stalls, s0_at - 16, s0_at);
    note($sformatf(
         "%s: offboarding %0d of slice 0 ended after about %0d cycles, %0d requests of the set and %0d write queue stalls in the 16 cycles before the sweep took it",
         what, round, took, requests_in, stalls_in));
    if (urgent_evict_at < 0 || urgent_evict_line != cold || urgent_evict_op != SnpCleanInv ||
        urgent_evict_target != holder)
      fail($sformatf("%s: the sweep did not send SnpCleanInv for %s to agent %0d", what,
                     hex_line(cold), holder));
    if (took > UrgentOffbBound)
      fail($sformatf("%s: offboarding of slice 0 took %0d cycles, bound %0d", what, took,
                     UrgentOffbBound));
    void'(line_gone(cold, what));
    urgent_expect_memory(cold, dirty, what);
    reactivate_agent(holder);
  end

  env.stop_traffic();
  wait_quiet(20000);
  urgent_on = 1'b0;
  apb_write(0, RegIrqEnable, irq_enable);
endtask

// Read misses streamed into slice 0 by the last urgent_streams agents, only while a run's flush
// and woken read are due, so that the stream's silently dropped lines never fill a set.
int urgent_streams = 0;

function automatic void urgent_stream(bit on);
  for (int a = NumCaching - urgent_streams; a < NumCaching; a++) begin
    env.ag[a].enabled = 1;
    env.ag[a].stream = on;
    env.ag[a].drop_fills = 1;
    env.ag[a].stream_slice = 0;
    env.ag[a].stream_max = 10;
  end
endfunction

// Agent 1 holds line L of a fresh set with its CompAck held back, and agent 2 waits on L in the
// hazard chain. The CompAck is released, and a flush of the set starts a given number of cycles
// later, so that the woken ReadShared and the flush want S0 for the set together. The flush
// takes L's way (FlushOwn), the way of a dirty line of agent 3 in the same set (FlushOther), or
// is left out (FlushNone).
typedef enum int {
  FlushNone,
  FlushOwn,
  FlushOther
} urgent_flush_e;

task automatic urgent_replay_run(int set, int delay, urgent_flush_e mode, string what,
                                 output bit flush_first, output longint to_end);
  line_t pair[$];
  line_t line;
  line_t cold;
  line_t target;
  data_t dirty;
  data_t dirty_cold;
  sf_hit_t hit;
  int owner;
  int requester;
  int waiter;
  int holder;
  longint to_snoop;

  owner = 0;
  requester = 1;
  waiter = 2;
  holder = 3;
  flush_first = 0;
  to_end = 0;
  lines_of_set(0, set, 2, pair);
  line = pair[0];
  cold = pair[1];

  // give the owner M, then the requester, with its CompAck held
  lanes_issue_wait(owner, ReqReadUnique, line);
  store_line(owner, line);
  lanes_issue_wait(holder, ReqReadUnique, cold);
  store_line(holder, cold);
  dirty_cold = env.shadow_of(cold);
  env.ag[requester].ack_delay = 1 << 20;
  lanes_issue_wait(requester, ReqReadUnique, line);
  env.ag[requester].ack_delay = 0;
  dirty = env.shadow_of(line);
  if (env.ag[requester].ack_wait.size() != 1)
    fail($sformatf("%s: agent %0d holds %0d CompAcks, expected one", what, requester,
                   env.ag[requester].ack_wait.size()));

  // chain the waiter behind the requester
  void'(env.ag[waiter].issue(ReqReadShared, line));
  wait_cycles(40);
  if (env.ag[waiter].outstanding() != 1)
    fail($sformatf("%s: the ReadShared of agent %0d did not wait on %s", what, waiter,
                   hex_line(line)));
  target = (mode == FlushOwn) ? line : cold;
  hit = sf_lookup(0, target);
  if (!hit.found) fail($sformatf("%s: %s has no filter entry to flush", what, hex_line(target)));

  // release the CompAck, and start the flush delay cycles later
  urgent_arm(target, line, requester, waiter);
  if (urgent_streams > 0) begin
    urgent_stream(1'b1);
    wait_cycles(30);
  end
  if (env.ag[requester].ack_wait.size() > 0) env.ag[requester].ack_wait[0].due = cycle + 16;
  wait_cycles(16 + delay);
  if (mode != FlushNone) urgent_flush(set, hit.way, what, to_snoop, to_end);
  urgent_stream(1'b0);
  urgent_agent_idle(waiter, what);
  wait_cycles(100);
  if (urgent_ack_at < 0) fail($sformatf("%s: set %0d, the CompAck never reached the home", what, set));

  // check L, flushed ahead of the woken read or behind it
  if (mode == FlushOwn) begin
    flush_first = urgent_lookup_at < 0 || urgent_evict_at < urgent_lookup_at;
    if (urgent_evict_at < 0) fail($sformatf("%s: set %0d, the flush sent no snoop", what, set));
    if (flush_first) begin
      if (urgent_evict_op != SnpCleanInv || urgent_evict_target != requester)
        fail($sformatf("%s: set %0d, first flush snoop %s to agent %0d", what, set,
                       urgent_evict_op.name(), urgent_evict_target));
      if (urgent_lookup_at >= 0)
        fail($sformatf("%s: set %0d, %s after the flush took the line", what, set,
                       urgent_lookup_op.name()));
      void'(expect_state(requester, line, CsI));
      void'(expect_state(waiter, line, CsE));
      env.ag[waiter].load(line);
    end else begin
      if (urgent_lookup_op != SnpSharedFwd || urgent_lookup_target != requester)
        fail($sformatf("%s: set %0d, the woken read sent %s to agent %0d", what, set,
                       urgent_lookup_op.name(), urgent_lookup_target));
      if (!(urgent_evict_op == SnpCleanInv && urgent_evict_target == requester) &&
          !(urgent_evict_op == SnpInv && urgent_evict_target == waiter))
        fail($sformatf("%s: set %0d, first flush snoop %s to agent %0d", what, set,
                       urgent_evict_op.name(), urgent_evict_target));
      if (urgent_wait_ack_at < 0 || urgent_irq_at < urgent_wait_ack_at)
        fail($sformatf("%s: set %0d, the flush ended before the read it follows", what, set));
      void'(expect_state(requester, line, CsI));
      void'(expect_state(waiter, line, CsI));
      void'(line_gone(line, what));
    end
    urgent_expect_memory(line, dirty, what);
    return;
  end

  // check the woken read, forwarded by the requester
  if (urgent_lookup_at < 0 || urgent_lookup_op != SnpSharedFwd || urgent_lookup_target != requester)
    fail($sformatf("%s: set %0d, the woken read sent %s to agent %0d", what, set,
                   urgent_lookup_op.name(), urgent_lookup_target));
  void'(expect_state(requester, line, CsO));
  void'(expect_state(waiter, line, CsS));
  env.ag[waiter].load(line);
  if (mode == FlushNone) return;

  // check the other line, flushed on its own
  flush_first = urgent_evict_at - EvictSnoopLatency < urgent_lookup_at - LookupSnoopLatency;
  if (urgent_evict_at < 0 || urgent_evict_line != cold || urgent_evict_op != SnpCleanInv ||
      urgent_evict_target != holder)
    fail($sformatf("%s: set %0d, first flush snoop %s to agent %0d for %s", what, set,
                   urgent_evict_op.name(), urgent_evict_target, hex_line(urgent_evict_line)));
  void'(expect_state(holder, cold, CsI));
  void'(line_gone(cold, what));
  urgent_expect_memory(cold, dirty_cold, what);
endtask

task automatic test_maint_urgent_replay();
  string what;
  int runs;
  int first_delay;
  int delay;
  int met;
  int met_flush_first;
  int own_flush_first;
  int other_flush_first;
  int bound;
  int streams;
  int set;
  bit flush_first;
  urgent_flush_e mode;
  logic [31:0] irq_enable;
  longint to_end;
  longint gap;
  longint idle_end;
  longint idle_snoop;
  longint replay_snoop;
  longint worst;
  int arrivals;
  string target_text;
  string order_text;
  sf_hit_t hit;
  line_t pair[$];

  what = "maint_urgent_replay";
  runs = 48;
  first_delay = -8;
  streams = 4;
  set = SfSets / 2;
  apb_read(0, RegIrqEnable, irq_enable);
  apb_write(0, RegIrqEnable, 32'(1) << 10);

  // time a flush and a woken read on the idle slice
  lines_of_set(0, set, 1, pair);
  request(3, ReqReadUnique, pair[0]);
  store_line(3, pair[0]);
  hit = sf_lookup(0, pair[0]);
  urgent_arm(pair[0], pair[0], -1, -1);
  urgent_flush(set, hit.way, what, idle_snoop, idle_end);
  wait_quiet(2000);
  set++;
  urgent_replay_run(set, 0, FlushNone, what, flush_first, to_end);
  replay_snoop = urgent_lookup_at - urgent_ack_at;
  set++;
  bound = int'(idle_end) + UrgentS0Bound + UrgentQueueBound;
  note($sformatf(
       "%s: on the idle slice a flush snoops %0d cycles and ends %0d cycles after its APB write, bound %0d, and a woken read snoops %0d cycles after the CompAck",
       what, idle_snoop, idle_end, bound, replay_snoop));

  // stream read misses into slice 0 around every flush
  note($sformatf("%s: agents %0d to %0d stream read misses into slice 0 during each flush", what,
                 NumCaching - streams, NumCaching - 1));
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 16;
  urgent_streams = streams;

  // sweep the flush start against the CompAck release, each delay with both flush targets
  met = 0;
  met_flush_first = 0;
  own_flush_first = 0;
  other_flush_first = 0;
  worst = 0;
  for (int run = 0; run < runs; run++) begin
    mode = (run % 2 == 0) ? FlushOwn : FlushOther;
    delay = first_delay + run / 2;
    urgent_replay_run(set + run, delay, mode, what, flush_first, to_end);

    // Estimate both S0 cycles from the APB write and the CompAck with the idle latencies. The
    // flush is taken a cycle later than on the idle slice, because the stream keeps it waiting
    // until it is urgent.
    gap = (urgent_apb_at + idle_snoop - EvictSnoopLatency + 1) -
        (urgent_ack_at + replay_snoop - LookupSnoopLatency);
    if (mode == FlushOwn && flush_first) own_flush_first++;
    if (mode == FlushOther && flush_first) other_flush_first++;
    if (mode == FlushOwn && gap >= -2 && gap <= 2) begin
      met++;
      if (flush_first) met_flush_first++;
    end
    if (to_end > worst) worst = to_end;
    arrivals = urgent_count(urgent_arrivals, urgent_apb_at, urgent_apb_at + idle_snoop);
    target_text = (mode == FlushOwn) ? "the woken line" : "another line";
    order_text = flush_first ? "flush" : "replay";
    note($sformatf(
         "%s: run %0d, flush of %s %0d cycles after the CompAck release, %0d requests at the REQ port in its first %0d cycles, S0 about %0d cycles after the replay, %s first, end after %0d cycles",
         what, run, target_text, delay, arrivals, idle_snoop, gap, order_text, to_end));

    // bound a flush behind the woken read from the end of that read
    if (mode == FlushOwn && !flush_first) begin
      if (urgent_irq_at - urgent_wait_ack_at > bound)
        fail($sformatf("%s: run %0d, the flush ended %0d cycles after the read ahead of it, bound %0d",
                       what, run, urgent_irq_at - urgent_wait_ack_at, bound));
    end else if (to_end > bound) begin
      fail($sformatf("%s: run %0d, the flush ended after %0d cycles, bound %0d", what, run, to_end,
                     bound));
    end
    if (run % 8 == 7) check_filter_covers(1);
  end
  note($sformatf(
       "%s: %0d runs, flush first in %0d of %0d on the woken line and %0d of %0d on another line, %0d runs on the woken line met the replay within 2 cycles at S0 (flush first in %0d), longest flush %0d cycles",
       what, runs, own_flush_first, runs / 2, other_flush_first, runs / 2, met, met_flush_first,
       worst));
  if (met == 0) fail($sformatf("%s: the flush and the replay never met at S0", what));
  if (own_flush_first == 0 || own_flush_first == runs / 2)
    fail($sformatf("%s: the flushes of the woken line never saw both orders", what));

  urgent_streams = 0;
  env.stop_traffic();
  wait_quiet(20000);
  urgent_on = 1'b0;
  apb_write(0, RegIrqEnable, irq_enable);
endtask

task automatic run_maint_tests(string name, output bit found);
  found = 1;
  case (name)
    "flush": test_flush();
    "offboard": test_offboard();
    "offboard_inflight": test_offboard_inflight();
    "offboard_reset": test_offboard_reset();
    "maint_urgent_held_set": test_maint_urgent_held_set();
    "maint_urgent_replay": test_maint_urgent_replay();
    default: found = 0;
  endcase
endtask
