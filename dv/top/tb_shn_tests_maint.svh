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

task automatic run_maint_tests(string name, output bit found);
  found = 1;
  case (name)
    "flush": test_flush();
    "offboard": test_offboard();
    "offboard_inflight": test_offboard_inflight();
    "offboard_reset": test_offboard_reset();
    default: found = 0;
  endcase
endtask
