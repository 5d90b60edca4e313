// Top-level tests

line_t lines0[$];
line_t lines1[$];

// start random traffic over a few lines
function automatic void start_traffic(int agents, int nlines, int req_pct);
  line_t l0[$];
  line_t l1[$];
  pick_lines(0, (nlines + 1) / 2, 64, l0);
  pick_lines(1, nlines / 2, 64, l1);
  env.cfg.lines   = {l0, l1};
  env.cfg.traffic = 1;
  env.cfg.req_pct = req_pct;
  for (int a = 0; a < agents; a++) env.ag[a].enabled = 1;
  env.io.enabled = 1;
endfunction

task automatic drop(int agent, line_t line);
  env.ag[agent].cache.delete(line);
endtask

task automatic store_line(int agent, line_t line);
  if (!env.ag[agent].store(line))
    fail($sformatf("agent %0d cannot store to %s", agent, hex_line(line)));
endtask

task automatic issue_pair(int a0, req_op_e op0, int a1, req_op_e op1, line_t line);
  int t0;
  int t1;
  t0 = env.ag[a0].issue(op0, line);
  t1 = env.ag[a1].issue(op1, line);
  wait_quiet(5000);
endtask

task automatic need_rows(int op, int st);
  if (env.ref_model.cov_rows[op][st] == 0)
    fail($sformatf("row %s on %s was never reached", req_op_e'(op), sf_state_e'(st)));
endtask

// ------------------------------------------------------------------

task automatic test_smoke();
  line_t l;
  l = lines0[0];
  note($sformatf("smoke: agent 0 reads %s", hex_line(l)));
  request(0, ReqReadShared, l);
  void'(expect_state(0, l, CsE));
  env.ag[0].load(l);
  note("smoke: agent 0 evicts the line");
  request(0, ReqEvict, l);
  note("smoke: agent 1 reads the line after the release");
  request(1, ReqReadShared, l);
  void'(expect_state(1, l, CsE));
  need_rows(ReqReadShared, SfI);
endtask

task automatic test_rows_read();
  line_t a;
  line_t b;
  line_t c;
  a = lines0[0];
  b = lines0[1];
  c = lines1[0];

  // ReadShared on I, E and O
  note("rows_read: ReadShared on I, E, O");
  request(0, ReqReadShared, a);
  void'(expect_state(0, a, CsE));
  request(1, ReqReadShared, a);
  void'(expect_state(0, a, CsO));
  void'(expect_state(1, a, CsS));
  request(2, ReqReadShared, a);

  // ReadOnce on O, then ReadUnique on O in two phases
  note("rows_read: ReadOnce on O, ReadUnique on O");
  request(IoNode, ReqReadOnce, a);
  request(3, ReqReadUnique, a);
  void'(expect_state(3, a, CsE));
  void'(expect_state(1, a, CsI));
  store_line(3, a);

  // ReadOnce and ReadShared on E, precise CleanUnique against a dirty owner
  note("rows_read: ReadOnce and ReadShared on E, CleanUnique precise");
  request(IoNode, ReqReadOnce, a);
  request(1, ReqReadShared, a);
  void'(expect_state(3, a, CsO));
  request(1, ReqCleanUnique, a);
  void'(expect_state(1, a, CsM));
  void'(expect_state(3, a, CsI));

  // ReadUnique on E
  note("rows_read: ReadUnique on E");
  request(2, ReqReadUnique, a);
  void'(expect_state(2, a, CsM));

  // ReadShared and ReadOnce on S, ReadUnique on S
  note("rows_read: ReadShared, ReadOnce and ReadUnique on S");
  request(0, ReqReadShared, b);
  request(1, ReqReadShared, b);
  request(0, ReqEvict, b);
  request(2, ReqReadShared, b);
  void'(expect_state(2, b, CsS));
  request(IoNode, ReqReadOnce, b);
  request(3, ReqReadUnique, b);
  void'(expect_state(1, b, CsI));
  void'(expect_state(2, b, CsI));

  // ReadUnique and ReadOnce on I, CleanUnique converted
  note("rows_read: ReadUnique and ReadOnce on I, CleanUnique converted");
  request(IoNode, ReqReadOnce, c);
  request(0, ReqReadUnique, c);
  request(1, ReqReadShared, c);
  request(0, ReqWriteBack, c);
  request(2, ReqReadShared, c);
  issue_pair(1, ReqCleanUnique, 2, ReqCleanUnique, c);
  need_rows(ReqReadShared, SfI);
  need_rows(ReqReadShared, SfS);
  need_rows(ReqReadShared, SfE);
  need_rows(ReqReadShared, SfO);
  need_rows(ReqReadUnique, SfI);
  need_rows(ReqReadUnique, SfS);
  need_rows(ReqReadUnique, SfE);
  need_rows(ReqReadUnique, SfO);
  need_rows(ReqReadOnce, SfI);
  need_rows(ReqReadOnce, SfS);
  need_rows(ReqReadOnce, SfE);
  need_rows(ReqReadOnce, SfO);
  if (env.ref_model.cov_cu_converted == 0) fail("no CleanUnique was converted");
  if (env.ref_model.cov_two_phase == 0) fail("no ReadUnique on O snooped in two phases");
endtask

task automatic test_rows_wb();
  line_t a;
  line_t b;
  line_t c;
  a = lines0[0];
  b = lines0[1];
  c = lines1[0];

  // WriteBack by the owner in E (M at the agent) and in O
  note("rows_wb: WriteBack by the owner in E and O");
  request(0, ReqReadUnique, a);
  store_line(0, a);
  request(0, ReqWriteBack, a);
  request(1, ReqReadShared, a);
  void'(expect_state(1, a, CsE));
  store_line(1, a);
  request(2, ReqReadShared, a);
  request(1, ReqWriteBack, a);
  request(3, ReqReadUnique, a);
  void'(expect_state(2, a, CsI));

  // Evict by the owner in E and in O, Evict by a sharer
  note("rows_wb: Evict by the owner in E and O, and by a sharer");
  request(0, ReqReadShared, b);
  request(0, ReqEvict, b);
  request(0, ReqReadShared, b);
  request(1, ReqReadShared, b);
  request(0, ReqEvict, b);
  request(2, ReqReadShared, b);
  request(1, ReqEvict, b);
  request(3, ReqReadUnique, b);

  // stale WriteBack and Evict, crossing an earlier ReadUnique
  note("rows_wb: stale WriteBack and Evict are dropped");
  request(0, ReqReadUnique, c);
  store_line(0, c);
  issue_pair(1, ReqReadUnique, 0, ReqWriteBack, c);
  void'(expect_state(1, c, CsM));
  request(2, ReqReadShared, c);
  issue_pair(3, ReqReadUnique, 2, ReqEvict, c);
  need_rows(ReqWriteBack, SfE);
  need_rows(ReqWriteBack, SfO);
  need_rows(ReqEvict, SfE);
  need_rows(ReqEvict, SfO);
  need_rows(ReqEvict, SfS);
  if (env.ref_model.cov_wb_stale == 0) fail("no stale WriteBack was seen");
endtask

task automatic test_wb_cross_fwd();
  line_t a;
  a = lines0[0];

  // WriteBack crossing SnpSharedFwd: the writer stays owner and its data is written
  note("wb_cross_fwd: WriteBack crossing SnpSharedFwd");
  request(0, ReqReadUnique, a);
  store_line(0, a);
  issue_pair(1, ReqReadShared, 0, ReqWriteBack, a);
  void'(expect_state(1, a, CsS));
  request(2, ReqReadUnique, a);

  // WriteBack crossing SnpUniqueFwd: dropped
  note("wb_cross_fwd: WriteBack crossing SnpUniqueFwd");
  store_line(2, a);
  issue_pair(3, ReqReadUnique, 2, ReqWriteBack, a);
  void'(expect_state(3, a, CsM));

  // WriteBack crossing SnpInv from a precise CleanUnique
  note("wb_cross_fwd: WriteBack crossing SnpInv");
  request(0, ReqReadShared, a);
  issue_pair(0, ReqCleanUnique, 3, ReqWriteBack, a);
  void'(expect_state(0, a, CsM));

  // Evict crossing SnpSharedFwd and SnpUniqueFwd
  note("wb_cross_fwd: Evict crossing forwarding snoops");
  request(0, ReqWriteBack, a);
  request(1, ReqReadShared, a);
  issue_pair(2, ReqReadShared, 1, ReqEvict, a);
  request(2, ReqEvict, a);
  request(3, ReqReadShared, a);
  issue_pair(0, ReqReadUnique, 3, ReqEvict, a);
  void'(expect_state(0, a, CsE));
endtask

task automatic test_silent_e();
  line_t a;
  a = lines0[0];
  note("silent_e: owner drops a clean E line and asks again");
  request(0, ReqReadShared, a);
  drop(0, a);
  request(0, ReqReadShared, a);
  void'(expect_state(0, a, CsE));
  note("silent_e: forwarding snoop on E to the dropped owner");
  drop(0, a);
  request(1, ReqReadShared, a);
  void'(expect_state(1, a, CsS));
  expect_err_exact(9, 0);
  note("silent_e: the dropped owner was removed, so the line is read from memory");
  request(2, ReqReadUnique, a);
  void'(expect_state(2, a, CsE));
  expect_err_exact(9, 0);
  if (env.ref_model.cov_fwd_missing < 1) fail("forwarding snoop was not answered without data");
endtask

task automatic test_cu_keep();
  line_t a;
  a = lines0[0];
  note("cu_keep: CleanUnique from a sharer while the owner is dirty");
  env.cfg.snp_rsp_extra = 30;
  request(0, ReqReadUnique, a);
  store_line(0, a);
  request(1, ReqReadShared, a);
  request(2, ReqReadShared, a);
  void'(env.ag[1].issue(ReqCleanUnique, a));

  // load the kept copy while the upgrade is in flight
  for (int i = 0; i < 40; i++) begin
    @(posedge clk);
    if (!env.ag[1].cache.exists(a)) fail("requester lost its copy before Comp");
    env.ag[1].load(a);
  end
  wait_quiet(5000);
  env.cfg.snp_rsp_extra = 0;
  void'(expect_state(1, a, CsM));
  void'(expect_state(0, a, CsI));
  void'(expect_state(2, a, CsI));
  env.ag[1].load(a);
  request(3, ReqReadShared, a);
endtask

task automatic test_lat_ar();
  longint armed;
  line_t  l;
  l = lines0[0];
  note("lat_ar: one unloaded ReadShared miss");
  wait_cycles(50);
  armed = cycle;
  env.first_ar_cycle = -1;
  void'(env.ag[0].issue(ReqReadShared, l));
  wait_quiet(2000);
  if (env.first_ar_cycle >= 0 && env.first_ar_line != l)
    fail($sformatf(
         "lat_ar: first AR reads %s, the request was for %s",
         hex_line(
             env.first_ar_line
         ),
         hex_line(
             l
         )
         ));
  measure_latency("request to AR on a filter miss", armed, env.last_req_cycle, env.first_ar_cycle,
                  8);
endtask

task automatic test_lat_snp();
  longint armed;
  line_t  l;
  l = lines0[0];
  note("lat_snp: one unloaded ReadShared to an E line");
  request(0, ReqReadShared, l);
  wait_cycles(50);
  armed = cycle;
  env.first_snp_cycle = -1;
  void'(env.ag[1].issue(ReqReadShared, l));
  wait_quiet(2000);
  if (env.first_snp_cycle >= 0 &&
      (env.first_snp.op != SnpSharedFwd || int'(env.first_snp.tgt) != 0 || env.first_snp.addr != l))
    fail($sformatf(
         "lat_snp: first snoop is %s to agent %0d for %s, expected SnpSharedFwd to agent 0 for %s",
         env.first_snp.op.name(),
         env.first_snp.tgt,
         hex_line(
             env.first_snp.addr
         ),
         hex_line(
             l
         )
         ));
  measure_latency("request to forwarding snoop", armed, env.last_req_cycle, env.first_snp_cycle, 9);
endtask

task automatic test_random_mix();
  int agents;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  note($sformatf("random_mix: %0d agents over 6 lines", agents));
  env.cfg.jitter  = 3;
  env.cfg.qos_mix = 4;
  env.cfg.ro_pct  = 5;
  start_traffic(agents, 6, 8);
  for (int i = 0; i < 8; i++) begin
    wait_cycles(2000);
    check_filter_covers(1);
    note($sformatf("random_mix: %0d transactions completed", completed));
  end
endtask

task automatic test_backpressure();
  int agents;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  note("backpressure: credits withheld and AXI ready low under traffic");
  env.cfg.credit_bp = 1;
  env.cfg.ar_ready_pct = 30;
  env.cfg.aw_ready_pct = 30;
  env.cfg.w_ready_pct = 30;
  env.cfg.r_stall_pct = 40;
  env.cfg.qos_mix = 4;
  env.cfg.ro_pct = 5;
  start_traffic(agents, 8, 10);
  for (int i = 0; i < 6; i++) begin
    wait_cycles(2500);
    note($sformatf("backpressure: %0d transactions completed", completed));
  end
  env.cfg.credit_bp = 0;
endtask

task automatic test_perf_stream();
  real use_pct;
  real target;
  note("perf_stream: eight agents streaming read misses into slice 0");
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
  note($sformatf("perf_stream: %0d R beats in %0d cycles", r_busy, r_cycles));
  stream_report("perf_stream");
  use_pct = 100.0 * real'(r_busy) / real'(r_cycles);
  target  = (BuildName == "large") ? 85.0 : 45.0;
  measure("R-channel use, slice 0", use_pct, target, 1, "%");
  check_swmr_on = 1;
endtask

task automatic test_perf_hammer();
  int lo;
  int hi;
  int agents;
  line_t a;
  a = lines0[0];
  agents = NumCaching;
  note($sformatf("perf_hammer: %0d agents hammer %s with ReadUnique", agents, hex_line(a)));
  for (int i = 0; i < agents; i++) begin
    env.ag[i].enabled = 1;
    env.ag[i].hammer = 1;
    env.ag[i].hammer_line = a;
  end
  wait_cycles(1000);
  for (int i = 0; i < agents; i++) env.ag[i].done_count = 0;
  wait_cycles(20000);
  lo = 1 << 30;
  hi = 0;
  for (int i = 0; i < agents; i++) begin
    if (env.ag[i].done_count < lo) lo = env.ag[i].done_count;
    if (env.ag[i].done_count > hi) hi = env.ag[i].done_count;
  end
  note($sformatf("perf_hammer: completions per agent from %0d to %0d", lo, hi));
  measure("completions per agent, max minus min", real'(hi - lo), 1, 0);
  if (lo == 0) fail("an agent never completed");
endtask

task automatic test_retry_grant();
  int per_agent;
  int agents;
  note("retry_grant: more reads in flight than trackers, every class in use");
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 300;
  agents = (NumCaching > 32) ? 32 : NumCaching;
  per_agent = (NumTrk * 2) / agents + 1;
  for (int a = 0; a < agents; a++) begin
    env.ag[a].enabled = 1;
    env.ag[a].stream = 1;
    env.ag[a].drop_fills = 1;
    env.ag[a].stream_slice = a % 2;
    env.ag[a].stream_max = per_agent;
    env.ag[a].stream_qos = qos_t'(a % NumQos);
  end
  check_swmr_on = 0;
  wait_cycles(3000);
  env.stop_traffic();
  wait_quiet(20000);
  check_swmr_on = 1;
  for (int q = 0; q < NumQos; q++) begin
    note($sformatf("retry_grant: class %0d got %0d grants", q, env.ref_model.grants[q]));
    if (env.ref_model.grants[q] == 0) fail($sformatf("class %0d never got a CreditGrant", q));
  end
  for (int a = 0; a <= NumCaching; a++)
    for (int q = 0; q < NumQos; q++)
      if (env.ref_model.retry_pending[a][q] != 0)
        fail($sformatf(
             "agent %0d class %0d has %0d retried requests never granted",
             a,
             q,
             env.ref_model.retry_pending[a][q]
             ));
  if (env.ref_model.retries == 0) fail("no request was retried");
endtask

task automatic test_dr4_bypass();
  line_t a;
  a = lines0[0];
  note("dr4_bypass: ReadUnique on S while memory answers before the acks");
  request(0, ReqReadUnique, a);
  store_line(0, a);
  request(1, ReqReadShared, a);
  env.cfg.aw_ready_pct = 0;
  request(0, ReqWriteBack, a);
  env.cfg.snp_rsp_extra = 120;
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 2;
  request(2, ReqReadUnique, a);
  env.cfg.aw_ready_pct = 100;
  env.cfg.snp_rsp_extra = 0;
  env.cfg.mem_fixed = 0;
  wait_quiet(5000);
  request(3, ReqReadShared, lines0[1]);
  request(1, ReqReadShared, lines0[1]);
  env.cfg.snp_rsp_extra = 120;
  env.cfg.mem_fixed = 1;
  request(2, ReqReadUnique, lines0[1]);
  env.cfg.snp_rsp_extra = 0;
endtask

task automatic test_dr5_owed();
  line_t a;
  line_t b;
  a = lines0[0];
  b = lines0[1];
  note("dr5_owed: stale WriteBack with late WriteData, then traffic on the line");
  request(0, ReqReadUnique, a);
  store_line(0, a);
  env.cfg.wdata_extra = 150;
  void'(env.ag[1].issue(ReqReadUnique, a));
  void'(env.ag[0].issue(ReqWriteBack, a));
  wait_cycles(30);
  void'(env.ag[2].issue(ReqReadShared, a));
  env.cfg.wdata_extra = 0;
  wait_quiet(5000);
  note("dr5_owed: ReadOnce with a late snoop response, then traffic on the line");
  request(3, ReqReadShared, b);
  env.cfg.snp_rsp_extra = 150;
  void'(env.io.issue(ReqReadOnce, b));
  wait_cycles(40);
  env.cfg.snp_rsp_extra = 0;
  void'(env.ag[0].issue(ReqReadUnique, b));
  for (int i = 0; i < 8; i++) void'(env.ag[4+i%4].issue(ReqReadShared, lines0[2+i]));
  wait_quiet(5000);
endtask

task automatic expect_err_count(int code, int want);
  logic [31:0] v;
  apb_read(0, 'h40 + 4 * code, v);
  if (int'(v[15:0]) < want)
    fail($sformatf("error counter %0d reads %0d, expected at least %0d", code, v[15:0], want));
  else note($sformatf("check: error counter %0d reads %0d", code, v[15:0]));
endtask

task automatic expect_err_exact(int code, int want);
  logic [31:0] v;
  apb_read(0, 'h40 + 4 * code, v);
  if (int'(v[15:0]) != want)
    fail($sformatf("error counter %0d reads %0d, expected %0d", code, v[15:0], want));
  else note($sformatf("check: error counter %0d reads %0d", code, v[15:0]));
endtask

task automatic expect_irq(int code);
  logic [31:0] v;
  apb_read(0, 'h20, v);
  if (!v[code]) fail($sformatf("interrupt status bit %0d is clear", code));
  wait_cycles(2);
  if (!irq) fail("interrupt output is low");
  apb_write(0, 'h20, 32'(1) << code);
endtask

task automatic test_proto_err();
  line_t a;
  req_flit_t f;
  rsp_flit_t r;
  logic [31:0] v;
  a = lines0[0];

  note("proto_err: request to the wrong slice");
  void'(env.ag[0].issue(ReqReadShared, a, 0, 1, 1));
  wait_quiet(3000);
  expect_err_count(5, 0);
  apb_read(1, 'h40 + 4 * 5, v);
  if (v[15:0] == 0) fail("wrong-slice request not counted");
  if (env.ag[0].cache.exists(a)) fail("wrong-slice request was granted");

  note("proto_err: undefined and unsupported opcodes");
  f = '0;
  f.op = req_op_e'(4'd12);
  f.src = node_t'(2);
  f.tgt = home_node(0);
  f.txn = 8'd200;
  f.addr = a;
  f.allow_retry = 1;
  env.send_req(0, f);
  env.ag[2].reqs[200] = '{ReqReadOnce, a, 0, 0, 0, 0, 1, cycle};
  wait_quiet(3000);
  void'(env.io.atomic(a, atomic_op_e'(7), 0, 0, 0, 0, 1));
  wait_quiet(3000);
  void'(env.io.issue(ReqReadShared, a, 0, -1, 1));
  wait_quiet(3000);
  expect_err_count(6, 3);
  expect_irq(6);

  note("proto_err: resend without a grant");
  f.op = ReqReadShared;
  f.src = node_t'(6);
  f.txn = 8'd201;
  f.allow_retry = 0;
  env.ag[6].reqs[201] = '{ReqReadShared, a, 0, 0, 1, 1, 1, cycle};
  env.send_req(0, f);
  wait_quiet(3000);
  expect_err_count(7, 1);

  note("proto_err: request from an inactive agent");
  apb_write(0, 'h10, ~32'(1 << 5));
  void'(env.ag[5].issue(ReqReadShared, a, 0, -1, 1));
  env.active[5] = 0;
  wait_quiet(3000);
  expect_err_count(7, 2);
  apb_write(0, 'h10, '1);
  env.active[5] = 1;

  note("proto_err: responses that match no expectation");
  r = '0;
  r.op = RspCompAck;
  r.src = node_t'(1);
  r.tgt = home_node(0);
  r.txn = 8'd3;
  env.send_rsp(0, r, '0, -2);
  r.op  = RspSnpResp;
  r.txn = 8'd4;
  env.send_rsp(0, r, '0, -2);
  wait_quiet(3000);
  expect_err_count(8, 2);
  expect_irq(8);
  request(1, ReqReadShared, a);
endtask

task automatic test_axi_err();
  line_t a;
  line_t b;
  logic [31:0] lo;
  logic [31:0] hi;
  logic [31:0] code;
  a = lines0[0];
  b = lines0[1];
  apb_write(0, 'h30, 0);
  note("axi_err: read error on a line");
  env.mem[0].err_lines[a] = 1;
  request(0, ReqReadShared, a);
  env.mem[0].err_lines.delete(a);
  if (!env.ag[0].cache.exists(a)) fail("line not granted after a read error");
  expect_err_count(3, 1);
  apb_read(0, 'h30, code);
  apb_read(0, 'h34, lo);
  apb_read(0, 'h38, hi);
  if (code[3:0] != 3 || !code[31] || {hi[15:0], lo} != {a, 6'b0})
    fail($sformatf(
         "error log holds code %0d valid %0d info 0x%0h", code[3:0], code[31], {hi[15:0], lo}));
  expect_irq(3);
  apb_write(0, 'h30, 0);

  note("axi_err: write error on a writeback");
  request(1, ReqReadUnique, b);
  store_line(1, b);
  env.mem[0].berr_lines[b] = 1;
  request(1, ReqWriteBack, b);
  wait_cycles(50);
  expect_err_count(4, 1);
  apb_read(0, 'h30, code);
  apb_read(0, 'h34, lo);
  apb_read(0, 'h38, hi);
  if (code[3:0] != 4 || {hi[15:0], lo} != {b, 6'b0})
    fail($sformatf("error log holds code %0d info 0x%0h", code[3:0], {hi[15:0], lo}));
  expect_irq(4);
  request(0, ReqEvict, a);
endtask

// flip bits of one way of a line's filter entry
task automatic sf_flip(line_t line, int nbits);
  sf_set_t word;
  sf_hit_t hit;
  int s;
  s   = home_slice(line);
  hit = sf_lookup(s, line);
  if (!hit.found) begin
    fail($sformatf("no filter entry for %s to corrupt", hex_line(line)));
    return;
  end
  word = sf_read(s, set_of(line));
  for (int i = 0; i < nbits; i++) word.ways[hit.way].entry[3+5*i] ^= 1'b1;
  sf_write(s, set_of(line), word);
  note($sformatf("sf_ecc: flipped %0d bits of set %0d way %0d", nbits, set_of(line), hit.way));
endtask

task automatic test_sf_ecc();
  line_t a;
  line_t b;
  sf_hit_t hit;
  logic [31:0] code;
  logic [31:0] info;
  a = lines0[0];
  b = lines0[1];
  secded_selftest();
  apb_write(0, 'h24, 32'h3fe);
  apb_write(0, 'h30, 0);

  note("sf_ecc: single-bit error, corrected");
  request(0, ReqReadShared, a);
  wait_cycles(50);
  sf_flip(a, 1);
  request(1, ReqReadShared, a);
  wait_cycles(50);
  hit = sf_lookup(0, a);
  expect_err_count(1, 1);
  apb_read(0, 'h30, code);
  apb_read(0, 'h34, info);
  if (code[3:0] != 1 || info[31:8] != 24'(set_of(a)))
    fail($sformatf(
         "error log holds code %0d set %0d, expected set %0d", code[3:0], info[31:8], set_of(a)));
  expect_irq(1);
  apb_write(0, 'h30, 0);

  note("sf_ecc: double-bit error, way lost");
  request(2, ReqReadShared, b);
  wait_cycles(50);
  sf_flip(b, 2);

  // coherence of that line is gone, so the model forgets it too
  env.ref_model.get_dir(b).clear();
  drop(2, b);
  request(3, ReqReadShared, b);
  expect_err_count(2, 1);
  expect_irq(2);
  request(3, ReqEvict, b);

  note("sf_ecc: single-bit error in the LRU field");
  apb_write(0, 'h30, 0);
  request(0, ReqEvict, a);
  wait_cycles(50);
  lru_flip(a);
  request(0, ReqReadShared, a);
  wait_cycles(20);
  apb_read(0, 'h30, code);
  apb_read(0, 'h34, info);
  if (code[3:0] != 1 || info[7:0] != 8'hff || info[31:8] != 24'(set_of(a)))
    fail($sformatf(
         "LRU error logged as code %0d way 0x%0h set %0d", code[3:0], info[7:0], info[31:8]));
  expect_err_count(1, 2);
endtask

task automatic lru_flip(line_t line);
  sf_set_t word;
  int s;
  s = home_slice(line);
  word = sf_read(s, set_of(line));
  word.lru[7] ^= 1'b1;
  sf_write(s, set_of(line), word);
endtask

task automatic test_reset_mid();
  logic [31:0] v;
  int n;
  note("reset_mid: traffic, then reset in the middle of it");
  start_traffic((NumCaching > 16) ? 16 : NumCaching, 6, 10);
  wait_cycles(3000);
  rst_n <= 1'b0;
  wait_cycles(1);
  for (int i = 0; i < 5; i++) begin
    @(posedge clk);
    if (snp_valid != 0 || rspo_valid != 0 || dato_valid != 0 || ar_valid != 0 || aw_valid != 0)
      fail("home sends during reset");
  end
  env = new();
  rst_n <= 1'b1;

  // APB setup phase in the cycle after the release edge
  repeat (2) @(posedge clk);
  psel   <= 1'b1;
  pwrite <= 1'b0;
  paddr  <= 15'h0;
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  while (!pready) @(posedge clk);
  v = prdata;
  psel <= 1'b0;
  penable <= 1'b0;
  if (v[31:16] != 16'h5348) fail($sformatf("ID reads 0x%08h after reset", v));
  apb_read(0, 'h8, v);
  note($sformatf("reset_mid: status after reset 0x%0h", v));

  // REQ queued so that it goes out with the first credit
  void'(env.ag[0].issue(ReqReadShared, lines0[0]));
  n = 0;
  while (env.credits[0][ChReq] == 0 && env.req_q[0].size() > 0 && n < SfSets) begin
    @(posedge clk);
    n++;
  end
  wait_ready(SfSets);
  wait_quiet(5000);
  void'(expect_state(0, lines0[0], CsE));
  start_traffic((NumCaching > 16) ? 16 : NumCaching, 6, 10);
  wait_cycles(3000);
endtask

task automatic test_coarse_owner();
  line_t a;
  a = lines0[0];
  if (SfPrecise) begin
    fail("coarse_owner runs in the large build only");
    return;
  end
  note("coarse_owner: dirty owner with a third sharer");
  request(1, ReqReadUnique, a);
  store_line(1, a);
  request(0, ReqReadShared, a);
  request(8, ReqReadShared, a);
  request(12, ReqReadShared, a);
  if (!env.ref_model.get_dir(a).coarse) fail("model did not overflow to the coarse vector");
  note("coarse_owner: ReadUnique from another group");
  request(20, ReqReadUnique, a);
  void'(expect_state(20, a, CsM));
  if (env.ref_model.get_dir(a).coarse) fail("model did not return to pointers");
  request(2, ReqReadShared, a);
  request(3, ReqReadShared, a);
  request(40, ReqReadShared, a);
  note("coarse_owner: CleanUnique from a coarse sharer is converted");
  request(3, ReqCleanUnique, a);
  if (env.ref_model.cov_coarse == 0) fail("no lookup found a coarse field");
endtask

// ------------------------------------------------------------------

initial begin
  // Give the asynchronous reset a falling edge before the first clock edge, because flops that
  // start from random values are otherwise not reset until that edge. A fall at time zero is
  // not seen as an edge, so it comes one time unit later.
  // Keep assertions off until the first reset has been applied, because a
  // reset net that starts low from a random value has no falling edge and
  // the flops behind it hold random values until the first clock edge.
  $assertoff;
  #1;
  rst_n = 1'b0;
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
  void'($value$plusargs("SEED=%d", seed));
  void'($value$plusargs("TIMEOUT=%d", timeout));
  void'($urandom(seed));
  $display("test %s, build %s, seed %0d, %0d slices", test_name, BuildName, seed, Slices);
  secded_selftest();
  do_reset(10);
  $asserton;
  wait_ready(SfSets);
  pick_lines(0, 16, 64, lines0);
  pick_lines(1, 16, 64, lines1);
  case (test_name)
    "smoke": test_smoke();
    "rows_read": test_rows_read();
    "rows_wb": test_rows_wb();
    "wb_cross_fwd": test_wb_cross_fwd();
    "silent_e": test_silent_e();
    "cu_keep": test_cu_keep();
    "random_mix": test_random_mix();
    "backpressure": test_backpressure();
    "lat_ar": test_lat_ar();
    "lat_snp": test_lat_snp();
    "perf_stream": test_perf_stream();
    "perf_hammer": test_perf_hammer();
    "retry_grant": test_retry_grant();
    "dr4_bypass": test_dr4_bypass();
    "dr5_owed": test_dr5_owed();
    "proto_err": test_proto_err();
    "axi_err": test_axi_err();
    "sf_ecc": test_sf_ecc();
    "reset_mid": test_reset_mid();
    "coarse_owner": test_coarse_owner();
    default: begin
      bit found;
      run_evict_tests(test_name, found);
      if (!found) run_qos_tests(test_name, found);
      if (!found) run_kill_tests(test_name, found);
      if (!found) run_audit_tests(test_name, found);
      if (!found) run_cover_tests(test_name, found);
      if (!found) run_lanes_tests(test_name, found);
      if (!found) run_closure_tests(test_name, found);
      if (!found) run_stress_tests(test_name, found);
      if (!found) run_ports_tests(test_name, found);
      if (!found) run_grant_tests(test_name, found);
      if (!found) run_review_tests(test_name, found);
      if (!found) run_release_tests(test_name, found);
      if (!found) run_link_tests(test_name, found);
      if (!found) run_io_test(test_name);
    end
  endcase
  finish_test();
end
