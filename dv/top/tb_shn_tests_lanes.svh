// Inbound RSP lane and streaming tests

// RSP lanes of slice 0 at the ports
bit lanes_watch = 1'b0;
int lanes_both = 0;
int lanes_two_acks = 0;
int lanes_ack_with_snp = 0;
int lanes_three = 0;
int lanes_node_flits[NumCaching+1][RspInLanes];

always @(posedge clk) begin
  int acks;
  int snps;
  int ack_txn;
  bit other_txn;
  if (rst_n && lanes_watch) begin
    acks = 0;
    snps = 0;
    ack_txn = -1;
    other_txn = 1'b0;
    for (int l = 0; l < RspInLanes; l++) begin
      if (!rsp_valid[0][l]) continue;
      if (int'(rsp_flit[0][l].src) <= NumCaching) lanes_node_flits[int'(rsp_flit[0][l].src)][l]++;
      if (rsp_flit[0][l].op == RspCompAck) begin
        acks++;
        ack_txn = int'(rsp_flit[0][l].txn);
      end else begin
        snps++;
      end
    end
    for (int l = 0; l < RspInLanes; l++)
    if (rsp_valid[0][l] && rsp_flit[0][l].op == RspSnpResp && int'(rsp_flit[0][l].txn) != ack_txn)
      other_txn = 1'b1;
    if (rsp_valid[0] == '1) lanes_both++;
    if (acks == RspInLanes) lanes_two_acks++;
    if (acks == 1 && snps == 1 && other_txn) lanes_ack_with_snp++;
    if (rsp_valid[0] == '1 && dat_valid[0] && dat_flit[0].hdr.op == DatSnpRespData &&
        rsp_flit[0][0].op == RspSnpResp && rsp_flit[0][1].op == RspSnpResp &&
        rsp_flit[0][0].txn == dat_flit[0].hdr.txn && rsp_flit[0][1].txn == dat_flit[0].hdr.txn)
      lanes_three++;
  end
end

// write-queue stalls of each slice while the R channel is measured
longint wq_stalls[Slices];
for (genvar g = 0; g < Slices; g++) begin : g_wq_probe
  always @(posedge clk)
    if (measure_r && u_dut.g_slice[g].u_slice.u_sf_pipe.wq_stall)
      wq_stalls[g]++;
end

// ------------------------------------------------------------------
// Helpers
// ------------------------------------------------------------------

function automatic void lanes_clear();
  lanes_both = 0;
  lanes_two_acks = 0;
  lanes_ack_with_snp = 0;
  lanes_three = 0;
  foreach (lanes_node_flits[n, l]) lanes_node_flits[n][l] = 0;
  lanes_watch = 1'b1;
endfunction

// hold every inbound RSP and DAT flit of slice 0 in the fabric
function automatic void lanes_hold();
  env.rsp_allow[0] = 0;
  env.dat_allow[0] = 0;
endfunction

function automatic void lanes_flow();
  env.rsp_allow[0] = -1;
  env.dat_allow[0] = -1;
endfunction

// number of queued RSP flits of slice 0 with this opcode, and from this source unless negative
function automatic int lanes_queued(rsp_op_e op, int src = -1, int txn = -1);
  int n;
  n = 0;
  foreach (env.rspi_q[0][i])
  if (env.rspi_q[0][i].f.op == op && (src < 0 || int'(env.rspi_q[0][i].f.src) == src) &&
      (txn < 0 || int'(env.rspi_q[0][i].f.txn) == txn))
    n++;
  return n;
endfunction

task automatic lanes_wait_queued(rsp_op_e op, int want, int src, string what);
  int n;
  n = 0;
  while (lanes_queued(
      op, src
  ) < want && n < 3000) begin
    @(posedge clk);
    n++;
  end
  if (lanes_queued(op, src) < want)
    fail($sformatf("%s: %0d %s never queued", what, want, op.name()));
endtask

// Move the first queued RSP flit of slice 0 that matches to the head of the queue, on a given lane
// if lane is not negative. Returns 0 when no flit matches.
function automatic bit lanes_to_front(rsp_op_e op, int src, int lane, output tb_rsp_item_t item);
  foreach (env.rspi_q[0][i]) begin
    if (env.rspi_q[0][i].f.op != op || (src >= 0 && int'(env.rspi_q[0][i].f.src) != src)) continue;
    item = env.rspi_q[0][i];
    item.lane = lane;
    env.rspi_q[0].delete(i);
    env.rspi_q[0].push_front(item);
    return 1;
  end
  return 0;
endfunction

function automatic bit lanes_due(int rsp_count, int dat_count);
  if (env.rspi_q[0].size() < rsp_count || env.dati_q[0].size() < dat_count) return 0;
  for (int i = 0; i < rsp_count; i++) if (env.rspi_q[0][i].due >= cycle) return 0;
  for (int i = 0; i < dat_count; i++) if (env.dati_q[0][i].due >= cycle) return 0;
  return 1;
endfunction

// let the first n RSP flits and m DAT flits go once all of them are due, and wait until they have left
task automatic lanes_release(int rsp_count, int dat_count);
  int n;
  n = 0;
  while (!lanes_due(
      rsp_count, dat_count
  ) && n < 200) begin
    @(posedge clk);
    n++;
  end
  env.rsp_allow[0] = rsp_count;
  env.dat_allow[0] = dat_count;
  n = 0;
  while ((env.rsp_allow[0] > 0 || env.dat_allow[0] > 0) && n < 200) begin
    @(posedge clk);
    n++;
  end
  if (env.rsp_allow[0] > 0 || env.dat_allow[0] > 0)
    fail($sformatf(
         "lanes: %0d RSP and %0d DAT flits still held after 200 cycles",
         env.rsp_allow[0],
         env.dat_allow[0]
         ));
  @(posedge clk);
endtask

// issue a request and wait until the agent has its answer, leaving its CompAck to the agent
task automatic lanes_issue_wait(int agent, req_op_e op, line_t line);
  int txn;
  int n;
  txn = env.ag[agent].issue(op, line);
  n   = 0;
  while (env.ag[agent].reqs.exists(
      txn
  ) && n < 3000) begin
    @(posedge clk);
    n++;
  end
  if (n >= 3000)
    fail($sformatf("%s from %0d to %s did not finish", op.name(), agent, hex_line(line)));
endtask

function automatic void lanes_expect(int seen, string what);
  if (seen == 0) fail($sformatf("lanes: no cycle with %s", what));
  else note($sformatf("lanes: %0d cycles with %s", seen, what));
endfunction

// both lanes must have returned every credit of their buffer
function automatic void lanes_expect_credits(string what);
  for (int s = 0; s < Slices; s++)
  for (int l = 0; l < RspInLanes; l++)
  if (env.credits[s][env.rsp_channel(l)] != RspInDepth)
    fail($sformatf(
         "%s: slice %0d RSP lane %0d holds %0d credits, its buffer has %0d",
         what,
         s,
         l,
         env.credits[s][env.rsp_channel(
             l
         )],
         RspInDepth
         ));
endfunction

task automatic lanes_wait_credits(string what);
  int n;
  bit full;
  n = 0;
  do begin
    @(posedge clk);
    n++;
    full = 1;
    for (int s = 0; s < Slices; s++)
    for (int l = 0; l < RspInLanes; l++)
    if (env.credits[s][env.rsp_channel(l)] != RspInDepth) full = 0;
  end while (!full && n < 200);
  lanes_expect_credits(what);
endtask

// lines of slice 0 in one set, starting from a given tag
function automatic void lanes_set_lines(int set, int count, output line_t lines[$]);
  line_t l;
  lines.delete();
  for (longint k = 1; lines.size() < count; k++) begin
    l = line_t'((k << SetW) | set);
    if (home_slice(l) == 0) lines.push_back(l);
  end
endfunction

// WriteData to an idle tracker, which the reference model ignores
task automatic stray_dat(int src, int txn);
  dat_flit_t d;
  d = '0;
  d.hdr.op = DatWriteData;
  d.hdr.src = node_t'(src);
  d.hdr.tgt = home_node(0);
  d.hdr.txn = txn_t'(txn);
  d.be = '1;
  env.send_dat(0, d);
endtask

// RSP lane use and write-queue stalls over the measured window
task automatic stream_report(string name);
  longint busy;
  busy = env.lane_use[0][1] + env.lane_use[0][2];
  note($sformatf(
       "%s: RSP lanes of slice 0, %0d cycles with no flit, %0d with one, %0d with two (%0d on lane 0, %0d on lane 1)",
       name,
       env.lane_use[0][0],
       env.lane_use[0][1],
       env.lane_use[0][2],
       env.lane_flits[0][0],
       env.lane_flits[0][1]
       ));
  for (int s = 0; s < Slices; s++)
  note($sformatf("%s: slice %0d write queue stalled %0d of %0d cycles", name, s, wq_stalls[s], r_cycles));
endtask

task automatic stream_measure_start();
  measure_r = 1;
  r_busy = 0;
  r_cycles = 0;
  env.clear_lane_use();
  foreach (wq_stalls[s]) wq_stalls[s] = 0;
endtask

// ------------------------------------------------------------------
// Responses meeting in one cycle
// ------------------------------------------------------------------

task automatic test_lanes_two_acks();
  line_t a;
  line_t b;
  tb_rsp_item_t item;
  a = lines0[4];
  b = lines0[5];
  note("lanes_two_acks: two reads answered, their CompAcks held in the fabric");
  lanes_clear();
  lanes_hold();
  void'(env.ag[0].issue(ReqReadShared, a));
  void'(env.ag[1].issue(ReqReadShared, b));
  lanes_wait_queued(RspCompAck, 2, -1, "lanes_two_acks");

  // Release both CompAcks together
  note("lanes_two_acks: both CompAcks in one cycle");
  lanes_release(2, 0);
  lanes_flow();
  wait_quiet(3000);
  lanes_expect(lanes_two_acks, "two CompAcks");
  void'(expect_state(0, a, CsE));
  void'(expect_state(1, b, CsE));

  // Check that both trackers were released
  note("lanes_two_acks: both lines requested again by other agents");
  request(2, ReqReadUnique, a);
  request(3, ReqReadUnique, b);
  void'(expect_state(0, a, CsI));
  void'(expect_state(3, b, CsE));
endtask

task automatic test_lanes_ack_snoop();
  line_t a;
  line_t b;
  tb_rsp_item_t item;
  int held;
  a = lines0[6];
  b = lines0[7];
  note("lanes_ack_snoop: line B shared by agents 3 and 4");
  request(3, ReqReadShared, b);
  request(4, ReqReadShared, b);
  request(3, ReqEvict, b);
  request(3, ReqReadShared, b);

  // A read of A and a ReadUnique of B that snoops both sharers, every response held
  note("lanes_ack_snoop: ReadShared of A by agent 0, ReadUnique of B by agent 2");
  lanes_clear();
  lanes_hold();
  void'(env.ag[0].issue(ReqReadShared, a));
  void'(env.ag[2].issue(ReqReadUnique, b));
  lanes_wait_queued(RspCompAck, 1, 0, "lanes_ack_snoop");
  lanes_wait_queued(RspSnpResp, 2, -1, "lanes_ack_snoop");

  // First SnpResp alone, then the last one together with the other CompAck
  void'(lanes_to_front(RspSnpResp, -1, -1, item));
  lanes_release(1, 0);
  void'(lanes_to_front(RspSnpResp, -1, -1, item));
  void'(lanes_to_front(RspCompAck, 0, -1, item));
  note("lanes_ack_snoop: CompAck of A and the last SnpResp of B in one cycle");
  lanes_release(2, 0);
  lanes_flow();
  wait_quiet(3000);
  lanes_expect(lanes_ack_with_snp, "a CompAck and a SnpResp of another transaction");
  void'(expect_state(0, a, CsE));
  void'(expect_state(2, b, CsE));
  void'(expect_state(3, b, CsI));
  void'(expect_state(4, b, CsI));
  store_line(2, b);
  request(4, ReqReadShared, b);
  env.ag[4].load(b);
endtask

task automatic test_lanes_evict_three();
  line_t l[$];
  tb_rsp_item_t picked[$];
  int evict_txn;
  int n;
  data_t dirty;
  lanes_set_lines(SfSets - 9, 17, l);
  note($sformatf(
       "lanes_evict_three: set %0d of slice 0, V0 owned dirty by agent 1 and shared by 2 and 3",
       set_of(
           l[0]
       )
       ));
  request(1, ReqReadUnique, l[0]);
  store_line(1, l[0]);
  dirty = env.shadow_of(l[0]);
  request(2, ReqReadShared, l[0]);
  request(3, ReqReadShared, l[0]);
  void'(expect_state(1, l[0], CsO));

  // V1 to V15 fill the set after V0, so V0 is the victim of V16
  for (int i = 1; i < 16; i++) request(4, ReqReadShared, l[i]);
  note("lanes_evict_three: V16 evicts V0, the answers of its back-invalidation held");
  lanes_clear();
  lanes_hold();
  void'(env.ag[5].issue(ReqReadShared, l[16]));

  // Wait for the owner's SnpRespData and both sharers' SnpResps
  evict_txn = -1;
  n = 0;
  while (n < 3000 && (evict_txn < 0 || env.dati_q[0].size() == 0 || lanes_queued(
      RspSnpResp, -1, evict_txn
  ) < 2)) begin
    @(posedge clk);
    n++;
    foreach (env.rspi_q[0][i])
    if (env.rspi_q[0][i].f.op == RspSnpResp && env.ref_model.is_evict_htxn(
            int'(env.rspi_q[0][i].f.txn)
        ))
      evict_txn = int'(env.rspi_q[0][i].f.txn);
  end
  if (evict_txn < 0 || env.dati_q[0].size() == 0 || lanes_queued(
          RspSnpResp, -1, evict_txn
      ) < 2) begin
    fail("lanes_evict_three: the eviction's three answers never queued");
    lanes_flow();
    return;
  end
  if (env.dati_q[0][0].f.hdr.op != DatSnpRespData || int'(env.dati_q[0][0].f.hdr.txn) != evict_txn)
    fail("lanes_evict_three: the first held DAT flit is not the eviction's SnpRespData");

  // Move the eviction's last two SnpResps to the head, then release them with the SnpRespData
  picked.delete();
  for (int k = env.rspi_q[0].size() - 1; k >= 0 && picked.size() < 2; k--)
    if (env.rspi_q[0][k].f.op == RspSnpResp && int'(env.rspi_q[0][k].f.txn) == evict_txn) begin
      picked.push_front(env.rspi_q[0][k]);
      env.rspi_q[0].delete(k);
    end
  for (int k = picked.size() - 1; k >= 0; k--) env.rspi_q[0].push_front(picked[k]);
  note($sformatf(
       "lanes_evict_three: two SnpResps and the SnpRespData of home txn %0d in one cycle", evict_txn
       ));
  lanes_release(2, 1);
  lanes_flow();
  wait_quiet(5000);
  lanes_expect(lanes_three, "SnpResp on both lanes and SnpRespData of one eviction entry");
  if (evictions_of(l[0]) == 0) fail("lanes_evict_three: V0 was never evicted");
  if (env.mem_of(l[0]) != dirty) fail("lanes_evict_three: the owner's dirty line was not written");
  for (int a = 1; a <= 3; a++) void'(expect_state(a, l[0], CsI));
  request(6, ReqReadShared, l[0]);
  env.ag[6].load(l[0]);
endtask

// ------------------------------------------------------------------
// Surplus and stray responses
// ------------------------------------------------------------------

task automatic test_lanes_duplicate();
  line_t a;
  tb_rsp_item_t item;
  tb_rsp_item_t copy;
  tb_txn t;
  int txn;
  logic [31:0] code;
  logic [31:0] info;
  a = lines0[8];
  apb_write(0, RegErrLogCode, '0);
  note("lanes_duplicate: agent 3 holds the line, agent 2 reads it unique");
  request(3, ReqReadShared, a);
  lanes_clear();
  lanes_hold();
  txn = env.ag[2].issue(ReqReadUnique, a);
  lanes_wait_queued(RspSnpResp, 1, 3, "lanes_duplicate");

  // The expected SnpResp on lane 0 and a copy on lane 1 in the same cycle
  void'(lanes_to_front(RspSnpResp, 3, 0, item));
  copy = item;
  copy.lane = 1;
  copy.req_key = -2;
  env.rspi_q[0].insert(1, copy);
  t = env.ref_model.by_key[env.ref_model.key(2, txn)];
  note($sformatf("lanes_duplicate: SnpResp to tracker %0d on lane 0, its copy on lane 1", t.htxn));
  lanes_release(2, 0);
  lanes_flow();
  wait_quiet(3000);
  lanes_expect(lanes_both, "flits on both lanes");
  if (!t.done) fail("lanes_duplicate: the ReadUnique never completed");
  void'(expect_state(2, a, CsE));
  void'(expect_state(3, a, CsI));

  // The copy is dropped and logged once, as a flit of lane 1
  expect_err_exact(8, 1);
  apb_read(0, RegErrLogCode, code);
  apb_read(0, RegErrLogInfoLo, info);
  if (!code[31] || code[3:0] != 4'd8 || info[7:0] != 8'(t.htxn) || info[15:8] != 8'd3 ||
      info[18:16] != 3'(RspSnpResp) || info[19] || !info[20])
    fail($sformatf("lanes_duplicate: logged as code 0x%08h info 0x%08h", code, info));
  apb_write(0, RegErrLogCode, '0);
  store_line(2, a);
  request(3, ReqReadShared, a);
  env.ag[3].load(a);
endtask

task automatic test_lanes_unexpected();
  tb_rsp_item_t item;
  rsp_flit_t r;
  logic [31:0] code;
  apb_write(0, RegErrLogCode, '0);
  note("lanes_unexpected: stray SnpResps on both lanes and a stray WriteData, one cycle");
  lanes_clear();
  lanes_hold();
  for (int l = 0; l < RspInLanes; l++) begin
    r = '0;
    r.op = RspSnpResp;
    r.src = node_t'(1 + l);
    r.tgt = home_node(0);
    r.txn = txn_t'(NumTrk - 1 - l);
    r.state = CsI;
    env.send_rsp(0, r, '0, -2);
    env.rspi_q[0][env.rspi_q[0].size()-1].lane = l;
  end
  stray_dat(3, NumTrk - 3);
  wait_cycles(10);
  lanes_release(2, 1);
  lanes_flow();
  wait_cycles(40);
  lanes_expect(lanes_both, "flits on both lanes");

  // All three counted, the first logged
  expect_err_exact(8, 3);
  apb_read(0, RegErrLogCode, code);
  if (!code[31] || code[3:0] != 4'd8) fail($sformatf("lanes_unexpected: log code 0x%08h", code));
  apb_write(0, RegErrLogCode, '0);
  request(0, ReqReadShared, lines0[9]);
  void'(expect_state(0, lines0[9], CsE));
endtask

// ------------------------------------------------------------------
// Credits of one lane held back
// ------------------------------------------------------------------

task automatic test_lanes_credit_hold();
  int agents;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  start_traffic(agents, 8, 12);
  for (int l = 0; l < RspInLanes; l++) begin
    note($sformatf("lanes_credit_hold: the fabric keeps the credits of lane %0d from the agents", l
         ));
    lanes_clear();
    env.clear_lane_use();
    env.lane_held[0][l] = 1;
    wait_cycles(3000);
    env.lane_held[0][l] = 0;
    note($sformatf(
         "lanes_credit_hold: %0d flits on lane 0, %0d on lane 1, %0d transactions completed",
         env.lane_flits[0][0],
         env.lane_flits[0][1],
         completed
         ));
    if (env.lane_flits[0][l] != 0)
      fail($sformatf("lanes_credit_hold: lane %0d was used while held", l));
    if (env.lane_flits[0][1-l] == 0)
      fail($sformatf("lanes_credit_hold: lane %0d carried nothing", 1 - l));
  end

  // both lanes again, then drain and count the credits
  note("lanes_credit_hold: both lanes free");
  env.clear_lane_use();
  wait_cycles(2000);
  lanes_expect(lanes_both, "flits on both lanes");
  env.stop_traffic();
  wait_quiet(20000);
  lanes_wait_credits("lanes_credit_hold");
endtask

// ------------------------------------------------------------------
// Same-line request and eviction insertion around a release
// ------------------------------------------------------------------

// Agent 2 holds V0 answered, with its CompAck parked in the agent, and V0 is the set's LRU line.
// Its CompAck is released at cycle 0, a miss to V16 (which evicts V0) reaches the fabric at
// cycle offset and agent 0's ReadUnique of V0 one cycle later.
task automatic lanes_release_case(int set, int offset);
  line_t l[$];
  int n;
  lanes_set_lines(set, 17, l);
  note($sformatf("lanes_release: set %0d, requests %0d cycles from the CompAck", set, offset));
  for (int i = 1; i < 16; i++) request(1, ReqReadShared, l[i]);
  env.ag[2].ack_delay = 1000000;
  lanes_issue_wait(2, ReqReadShared, l[0]);
  for (int i = 1; i < 16; i++) lanes_issue_wait(3, ReqReadShared, l[i]);
  wait_cycles(20);
  if (env.ag[2].ack_wait.size() != 1) begin
    fail($sformatf(
         "lanes_release: agent 2 holds %0d CompAcks, expected 1", env.ag[2].ack_wait.size()));
    return;
  end
  env.ag[2].ack_delay = 0;

  // CompAck and the two requests, in the order of the offset
  if (offset < 0) begin
    void'(env.ag[4].issue(ReqReadShared, l[16]));
    @(posedge clk);
    void'(env.ag[0].issue(ReqReadUnique, l[0]));
    wait_cycles(-offset - 1);
    env.ag[2].ack_wait[0].due = cycle;
  end else begin
    env.ag[2].ack_wait[0].due = cycle;
    wait_cycles(offset);
    void'(env.ag[4].issue(ReqReadShared, l[16]));
    @(posedge clk);
    void'(env.ag[0].issue(ReqReadUnique, l[0]));
  end
  wait_quiet(5000);
  if (evictions_of(l[0]) == 0)
    fail($sformatf("lanes_release: V0 of set %0d was never evicted", set));
  if (env.ag[0].reqs.size() != 0 || env.ag[4].reqs.size() != 0)
    fail($sformatf("lanes_release: requests of set %0d still open", set));
  env.ag[0].load(l[0]);
endtask

task automatic test_lanes_release();
  note(
      "lanes_release: a same-line request and an eviction insertion in every cycle around a release");
  for (int offset = -4; offset <= 12; offset++) lanes_release_case(SfSets - 20 - offset, offset);
endtask

// ------------------------------------------------------------------
// Reset with both lanes busy
// ------------------------------------------------------------------

task automatic test_lanes_reset();
  int n;
  int agents;
  rsp_flit_t r;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  note("lanes_reset: traffic until both RSP lanes carry a flit in one cycle");
  start_traffic(agents, 6, 15);
  env.cfg.ro_pct = 5;
  n = 0;
  do begin
    @(posedge clk);
    n++;
  end while (rsp_valid[0] != '1 && n < 20000);
  if (n >= 20000) begin
    fail("lanes_reset: no cycle with flits on both lanes of slice 0");
    return;
  end

  // reset in the cycle after both lanes carried a flit, while they still carry flits
  rst_n <= 1'b0;
  wait_cycles(1);
  for (int i = 0; i < 5; i++) begin
    @(posedge clk);
    if (rsp_credit != '0 || req_credit != '0 || dat_credit != '0)
      fail("lanes_reset: home returns credits during reset");
  end
  env = new();
  rst_n <= 1'b1;

  // A REQ and a stray SnpResp on each lane wait for the first credits, so they go at once
  note("lanes_reset: a request and a stray SnpResp on each lane sent with the first credits");
  apb_write(0, RegErrLogCode, '0);
  void'(env.ag[0].issue(ReqReadShared, lines0[10]));
  for (int l = 0; l < RspInLanes; l++) begin
    r = '0;
    r.op = RspSnpResp;
    r.src = node_t'(1);
    r.tgt = home_node(0);
    r.txn = txn_t'(NumTrk - 1 - l);
    r.state = CsI;
    env.send_rsp(0, r, '0, -2);
    env.rspi_q[0][env.rspi_q[0].size()-1].lane = l;
  end
  wait_ready(SfSets);
  lanes_wait_credits("lanes_reset");
  wait_quiet(5000);
  void'(expect_state(0, lines0[10], CsE));
  expect_err_exact(8, RspInLanes);
  apb_write(0, RegErrLogCode, '0);
  start_traffic(agents, 6, 10);
  wait_cycles(3000);
endtask

// ------------------------------------------------------------------
// Offboarding
// ------------------------------------------------------------------

task automatic test_lanes_offboard();
  int a;
  line_t held[$];
  data_t dirty;
  int turn;
  bit alternate;
  a = 5;
  pick_lines(0, 8, 3072, held);
  // Agent 5 shares six lines with agent 6 and holds one dirty, so the sweep draws six SnpResps
  note("lanes_offboard: agent 5 shares six lines and holds one in M, other agents keep running");
  for (int i = 0; i < 7; i++) begin
    if (i == 1) continue;
    request(6, ReqReadShared, held[i]);
    request(a, ReqReadShared, held[i]);
  end
  request(a, ReqReadUnique, held[1]);
  store_line(a, held[1]);
  dirty = env.shadow_of(held[1]);
  offb_traffic(a, held[7:7]);
  wait_cycles(500);

  // Put the departing agent's responses on the lanes in turn
  note("lanes_offboard: agent 5's responses alternate between the lanes");
  lanes_clear();
  offboard_all(a, "lanes_offboard");
  turn = 0;
  alternate = 1;
  fork
    while (alternate) begin
      @(posedge clk);
      foreach (env.rspi_q[0][i])
      if (int'(env.rspi_q[0][i].f.src) == a && env.rspi_q[0][i].lane < 0) begin
        env.rspi_q[0][i].lane = turn;
        turn = (turn + 1) % RspInLanes;
      end
    end
  join_none
  offboard_finish(a, "lanes_offboard");
  alternate = 0;
  env.stop_traffic();
  wait_quiet(20000);
  note($sformatf(
       "lanes_offboard: agent 5 sent %0d flits on lane 0 and %0d on lane 1",
       lanes_node_flits[a][0],
       lanes_node_flits[a][1]
       ));
  for (int l = 0; l < RspInLanes; l++)
    if (lanes_node_flits[a][l] == 0)
      fail($sformatf("lanes_offboard: agent 5 sent nothing on lane %0d", l));
  if (env.mem_of(held[1]) != dirty) fail("lanes_offboard: the agent's dirty line was not written");
  offboard_return(a, held[0]);
  void'(expect_state(a, held[0], CsE));
endtask

// ------------------------------------------------------------------
// Streaming to random sets
// ------------------------------------------------------------------

bit random_stream_on = 1'b0;

// Fresh lines of slice 0 in random sets: every agent counts its own tags, so no line repeats
// and none meets a preloaded line.
task automatic random_stream(int agents, int depth);
  int count[NumCaching];
  line_t line;
  foreach (count[a]) count[a] = 0;
  while (random_stream_on) begin
    @(posedge clk);
    for (int a = 0; a < agents; a++) begin
      if (env.ag[a].outstanding() >= depth) continue;
      // Draw a new tag with every set, because the slice hash may take tag bits alone
      do begin
        line = {
          TagW'(32'h0040_0000 + a * 32'h0001_0000 + count[a]), SetW'($urandom_range(SfSets - 1, 0))
        };
        count[a]++;
      end while (home_slice(
          line
      ) != 0);
      void'(env.ag[a].issue(ReqReadShared, line));
    end
  end
endtask

task automatic perf_random(string name, bit full);
  real use_pct;
  real target;
  if (full) begin
    note($sformatf(
         "%s: every way of the %0d sets of slice 0 recorded for agents that dropped the lines",
         name,
         SfSets
         ));
    for (int set = 0; set < SfSets; set++) preload_set(0, set, TagW'(32'h0010_0000));
  end
  note($sformatf("%s: eight agents reading random sets of slice 0", name));
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 80;
  for (int a = 0; a < 8; a++) env.ag[a].drop_fills = 1;
  check_swmr_on = 0;
  random_stream_on = 1;
  fork
    random_stream(8, 64);
  join_none
  wait_cycles(1000);
  stream_measure_start();
  wait_cycles(10000);
  measure_r = 0;
  random_stream_on = 0;
  note(
      $sformatf(
      "%s: %0d R beats in %0d cycles, %0d evictions", name, r_busy, r_cycles, env.ref_model.ev_count
      ));
  stream_report(name);
  use_pct = 100.0 * real'(r_busy) / real'(r_cycles);
  target  = (BuildName == "large") ? 85.0 : 45.0;
  measure(
      full ? "R-channel use on random sets with a full filter, slice 0" :
          "R-channel use on random sets, slice 0",
      use_pct, target, 1, "%");
  if (full && env.ref_model.ev_count == 0) fail("no eviction while streaming into a full filter");
  wait_cycles(2);
  check_swmr_on = 1;
endtask

// ------------------------------------------------------------------

task automatic run_lanes_tests(string name, output bit found);
  found = 1;
  case (name)
    "lanes_two_acks": test_lanes_two_acks();
    "lanes_ack_snoop": test_lanes_ack_snoop();
    "lanes_evict_three": test_lanes_evict_three();
    "lanes_duplicate": test_lanes_duplicate();
    "lanes_unexpected": test_lanes_unexpected();
    "lanes_credit_hold": test_lanes_credit_hold();
    "lanes_release": test_lanes_release();
    "lanes_reset": test_lanes_reset();
    "lanes_offboard": test_lanes_offboard();
    "perf_stream_random": perf_random("perf_stream_random", 0);
    "perf_stream_random_full": perf_random("perf_stream_random_full", 1);
    default: found = 0;
  endcase
endtask
