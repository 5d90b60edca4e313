// Review findings, conversion and reset tests

// port events of slice 0 while watched
bit audit_watch = 1'b0;
longint audit_cycle = 0;
int audit_up = 0;
longint release_at = -1;
longint first_credit_at = -1;
longint first_req_at = -1;
longint first_psel_at = -1;
longint grant_at[$];
longint compdata_at[$];
int compdata_dbid[$];
longint compack_at[$];
int compack_txn[$];
longint resend_at[$];
int resend_src[$];

always @(posedge clk) begin
  audit_cycle++;

  // reset release and the first transfers after it
  if (!rst_n) begin
    audit_up = 0;
    release_at = -1;
    first_credit_at = -1;
    first_req_at = -1;
    first_psel_at = -1;
  end else if (audit_up < 2) begin
    audit_up++;
    if (audit_up == 2) release_at = audit_cycle;
  end else begin
    if (first_credit_at < 0 && req_credit[0]) first_credit_at = audit_cycle;
    if (first_req_at < 0 && req_valid[0]) first_req_at = audit_cycle;
    if (first_psel_at < 0 && psel) first_psel_at = audit_cycle;
  end

  // grants, data, acks and resends
  if (audit_watch && rst_n) begin
    if (rspo_valid[0] && rspo_flit[0].op == RspCreditGrant) grant_at.push_back(audit_cycle);
    if (dato_valid[0] && dato_flit[0].hdr.op == DatCompData) begin
      compdata_at.push_back(audit_cycle);
      compdata_dbid.push_back(int'(dato_flit[0].hdr.dbid));
    end
    for (int l = 0; l < RspInLanes; l++)
    if (rsp_valid[0][l] && rsp_flit[0][l].op == RspCompAck) begin
      compack_at.push_back(audit_cycle);
      compack_txn.push_back(int'(rsp_flit[0][l].txn));
    end
    if (req_valid[0] && !req_flit[0].allow_retry) begin
      resend_at.push_back(audit_cycle);
      resend_src.push_back(int'(req_flit[0].src));
    end
  end
end

function automatic void audit_clear();
  grant_at.delete();
  compdata_at.delete();
  compdata_dbid.delete();
  compack_at.delete();
  compack_txn.delete();
  resend_at.delete();
  resend_src.delete();
endfunction

// the one retried read of agents 0 to 3
function automatic bit find_retried(output qos_req_t r);
  for (int a = 0; a < 4; a++)
  foreach (env.ag[a].reqs[t])
  if (env.ag[a].reqs[t].retried && !env.ag[a].reqs[t].resent) begin
    r.agent = a;
    r.txn   = t;
    return 1;
  end
  return 0;
endfunction

// ------------------------------------------------------------------

// A tracker that waits only for CompAck is granted to a retried requester before its release.
task automatic test_dr8_grant();
  qos_req_t waiting;
  tb_txn t;
  longint grant;
  longint data;
  longint ack;
  int trk;
  int n;
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 400;
  for (int a = 0; a < 4; a++) begin
    env.ag[a].drop_fills = 1;
    env.ag[a].ack_delay  = 300;
  end

  // every tracker of class 0 waits on memory, one more read is retried
  audit_clear();
  audit_watch = 1'b1;
  hold_trackers(0, 1, "dr8_grant");
  if (!find_retried(waiting)) begin
    fail("dr8_grant: no read was retried");
    return;
  end
  note($sformatf(
       "dr8_grant: agent %0d txn %0d waits for a grant, CompAck held 300 cycles",
       waiting.agent,
       waiting.txn
       ));

  // wait for the first grant
  n = 0;
  while (grant_at.size() == 0 && n < 2000) begin
    @(posedge clk);
    n++;
  end
  if (grant_at.size() == 0 || compdata_at.size() == 0) begin
    fail("dr8_grant: no CreditGrant while the trackers waited for CompAck");
    return;
  end
  grant = grant_at[0];
  data  = compdata_at[0];
  trk   = compdata_dbid[0];
  ack   = compack_at.size() > 0 ? compack_at[0] : -1;
  note($sformatf(
       "dr8_grant: first CompData (tracker %0d) in cycle %0d, CreditGrant in cycle %0d",
       trk,
       data,
       grant
       ));
  if (ack >= 0 && ack <= grant)
    fail($sformatf(
         "dr8_grant: CreditGrant in cycle %0d, after the first CompAck in cycle %0d", grant, ack));
  if (grant - data > 1)
    fail($sformatf(
         "dr8_grant: CreditGrant %0d cycles after the CompData of its tracker, expected 1",
         grant - data
         ));

  // the resend waits for the release and takes the granted tracker
  foreach (env.ag[a]) env.ag[a].ack_delay = 0;
  wait_quiet(40000);
  t = env.ref_model.by_key[env.ref_model.key(waiting.agent, waiting.txn)];
  if (t.req.allow_retry || !t.done)
    fail("dr8_grant: the retried read was not resent and completed");
  else if (t.htxn != trk)
    fail($sformatf(
         "dr8_grant: the resend took tracker %0d, the grant was for tracker %0d", t.htxn, trk));
  else note($sformatf("dr8_grant: resend served by tracker %0d", t.htxn));

  // without the held CompAck the resend arrives with the release
  audit_clear();
  hold_trackers(0, 1, "dr8_grant");
  n = 0;
  while (resend_at.size() == 0 && n < 2000) begin
    @(posedge clk);
    n++;
  end
  if (resend_at.size() == 0 || compack_at.size() == 0) begin
    fail("dr8_grant: no resend or no CompAck seen");
    return;
  end
  note($sformatf(
       "dr8_grant: first CompAck in cycle %0d, resend in cycle %0d", compack_at[0], resend_at[0]));
  if (resend_at[0] - compack_at[0] > 1)
    fail($sformatf(
         "dr8_grant: resend %0d cycles after the first CompAck, expected at most 1",
         resend_at[0] - compack_at[0]
         ));
  audit_watch = 1'b0;
  wait_quiet(40000);
  env.cfg.mem_fixed = 0;
  check_retry_drained("dr8_grant");
endtask

// ------------------------------------------------------------------

// one unloaded request, its first AR and first snoop against the interface bounds
task automatic dr9_one(string what, int agent, req_op_e op, line_t line, bit want_ar, bit want_snp);
  real lat_ar;
  real lat_snp;
  longint armed;
  wait_cycles(50);
  armed = cycle;
  env.first_ar_cycle = -1;
  env.first_snp_cycle = -1;
  if (agent == IoNode) void'(env.io.issue(op, line));
  else void'(env.ag[agent].issue(op, line));
  wait_quiet(3000);
  lat_ar  = real'(env.first_ar_cycle - env.last_req_cycle - 1);
  lat_snp = real'(env.first_snp_cycle - env.last_req_cycle - 1);
  note($sformatf(
       "dr9_latency: %s on slice %0d, AR after %0d, snoop after %0d",
       what,
       home_slice(
           line
       ),
       env.first_ar_cycle < 0 ? -1 : int'(lat_ar),
       env.first_snp_cycle < 0 ? -1 : int'(lat_snp)
       ));
  if (env.last_req_cycle < armed) begin
    fail($sformatf("dr9_latency: %s never reached the REQ port", what));
    return;
  end
  if (env.first_ar_cycle >= 0 && env.first_ar_cycle <= env.last_req_cycle)
    fail($sformatf("dr9_latency: %s saw an AR before its request", what));
  if (env.first_snp_cycle >= 0 && env.first_snp_cycle <= env.last_req_cycle)
    fail($sformatf("dr9_latency: %s saw a snoop before its request", what));
  if (want_ar && env.first_ar_cycle < 0) fail($sformatf("dr9_latency: %s issued no AR", what));
  if (!want_ar && env.first_ar_cycle >= 0) fail($sformatf("dr9_latency: %s read memory", what));
  if (want_snp && env.first_snp_cycle < 0) fail($sformatf("dr9_latency: %s sent no snoop", what));
  if (!want_snp && env.first_snp_cycle >= 0) fail($sformatf("dr9_latency: %s snooped", what));
  if (want_ar && env.first_ar_cycle >= 0 && lat_ar > 8.0)
    fail($sformatf("dr9_latency: %s took %0d cycles to AR, at most 8", what, int'(lat_ar)));
  if (want_snp && env.first_snp_cycle >= 0 && lat_snp > 9.0)
    fail($sformatf("dr9_latency: %s took %0d cycles to its snoop, at most 9", what, int'(lat_snp)));
endtask

task automatic test_dr9_latency();
  line_t l[$];
  real worst_ar;
  real worst_snp;
  for (int s = 0; s < Slices; s++) begin
    l = (s == 0) ? lines0 : lines1;
    note($sformatf("dr9_latency: every read row of slice %0d, unloaded", s));

    // rows on I
    dr9_one("ReadShared on I", 0, ReqReadShared, l[8], 1, 0);
    dr9_one("ReadUnique on I", 0, ReqReadUnique, l[9], 1, 0);
    dr9_one("ReadOnce on I", IoNode, ReqReadOnce, l[10], 1, 0);
    dr9_one("CleanUnique on I", 1, ReqCleanUnique, l[11], 1, 0);

    // forwarding rows on E and O
    dr9_one("ReadShared on E", 1, ReqReadShared, l[8], 0, 1);
    dr9_one("ReadOnce on O", IoNode, ReqReadOnce, l[8], 0, 1);
    dr9_one("ReadUnique on O", 2, ReqReadUnique, l[8], 0, 1);
    dr9_one("ReadOnce on E", IoNode, ReqReadOnce, l[8], 0, 1);
    dr9_one("ReadUnique on E", 3, ReqReadUnique, l[8], 0, 1);

    // an S line: one decision with both an AR and a snoop
    request(0, ReqReadShared, l[12]);
    request(1, ReqReadShared, l[12]);
    request(0, ReqEvict, l[12]);
    dr9_one("ReadShared on S", 2, ReqReadShared, l[12], 1, 0);
    dr9_one("ReadUnique on S", 3, ReqReadUnique, l[12], 1, 1);
    request(0, ReqReadShared, l[13]);
    request(1, ReqReadShared, l[13]);
    request(0, ReqEvict, l[13]);
    request(2, ReqReadShared, l[13]);
    dr9_one("CleanUnique on S, recorded", 1, ReqCleanUnique, l[13], 0, 1);
  end
endtask

// ------------------------------------------------------------------

// flit that the home must drop and log as ErrRspUnexpected
task automatic stray_rsp(rsp_op_e op, int src, int txn);
  rsp_flit_t r;
  r = '0;
  r.op = op;
  r.src = node_t'(src);
  r.tgt = home_node(0);
  r.txn = txn_t'(txn);
  r.state = CsI;
  env.send_rsp(0, r, '0, -2);
endtask

task automatic expect_unexpected(int count, int txn, int src, int opcode, bit dat, string what);
  logic [31:0] code;
  logic [31:0] info;
  wait_cycles(40);
  expect_err_exact(8, count);
  apb_read(0, RegErrLogCode, code);
  apb_read(0, RegErrLogInfoLo, info);
  if (!code[31] || code[3:0] != 4'd8 || info[7:0] != 8'(txn) || info[15:8] != 8'(src) ||
      info[18:16] != 3'(opcode) || info[19] != dat)
    fail($sformatf("dr11_unexpected: %s logged as code 0x%08h info 0x%08h", what, code, info));
  else note($sformatf("dr11_unexpected: %s dropped and logged", what));
  apb_write(0, RegErrLogCode, '0);
endtask

task automatic test_dr11_unexpected();
  line_t a;
  int txn;
  int trk;
  tb_txn t;
  dat_flit_t d;
  logic [31:0] code;
  logic [31:0] info;
  a = lines0[3];
  apb_write(0, RegErrLogCode, '0);

  // a SnpResp naming an idle tracker
  note("dr11_unexpected: SnpResp to an idle tracker");
  stray_rsp(RspSnpResp, 1, NumTrk - 1);
  expect_unexpected(1, NumTrk - 1, 1, RspSnpResp, 0, "SnpResp to an idle tracker");

  // S line held by agents 1 and 3, then a ReadUnique from agent 2 with its CompAck held
  request(0, ReqReadShared, a);
  request(1, ReqReadShared, a);
  request(0, ReqEvict, a);
  request(3, ReqReadShared, a);
  env.ag[2].ack_delay = 400;
  txn = env.ag[2].issue(ReqReadUnique, a);
  while (env.ag[2].reqs.exists(txn)) @(posedge clk);
  wait_cycles(20);
  t   = env.ref_model.by_key[env.ref_model.key(2, txn)];
  trk = t.htxn;
  if (t.snp_acked != 2 || t.done) begin
    fail($sformatf(
         "dr11_unexpected: ReadUnique has %0d acks and done %0d before its CompAck",
         t.snp_acked,
         t.done
         ));
    return;
  end
  note($sformatf("dr11_unexpected: tracker %0d waits only for CompAck", trk));

  // every snoop response is in, so a repeated one is detected
  stray_rsp(RspSnpResp, 1, trk);
  expect_unexpected(2, trk, 1, RspSnpResp, 0, "SnpResp with none outstanding");

  // CompAck from an agent that is not the requester
  stray_rsp(RspCompAck, 3, trk);
  expect_unexpected(3, trk, 3, RspCompAck, 0, "CompAck from the wrong source");

  // WriteData to a read tracker
  d = '0;
  d.hdr.op = DatWriteData;
  d.hdr.src = env.ag[3].node();
  d.hdr.tgt = home_node(0);
  d.hdr.txn = txn_t'(trk);
  d.be = '1;
  d.data = '1;
  env.send_dat(0, d);
  expect_unexpected(4, trk, 3, DatWriteData, 1, "WriteData to a read tracker");

  // the tracker still completes on its own CompAck, and nothing else is logged
  env.ag[2].ack_delay = 0;
  wait_quiet(5000);
  if (!t.done) fail("dr11_unexpected: the ReadUnique never completed");
  expect_err_exact(8, 4);
  apb_read(0, RegErrLogCode, code);
  apb_read(0, RegErrLogInfoLo, info);
  if (code[31])
    fail($sformatf(
         "dr11_unexpected: logged code %0d info 0x%08h after the requester's CompAck",
         code[3:0],
         info
         ));
  void'(expect_state(2, a, CsE));
  void'(expect_state(1, a, CsI));
  void'(expect_state(3, a, CsI));
  store_line(2, a);
  request(1, ReqReadShared, a);
  env.ag[1].load(a);
endtask

// ------------------------------------------------------------------

task automatic expect_converted(int converted_at_start, int want, string what);
  int got;
  got = env.ref_model.cov_cu_converted - converted_at_start;
  if (got != want)
    fail($sformatf("cu_convert: %s, %0d CleanUnique converted, expected %0d", what, got, want));
  else note($sformatf("cu_convert: %s, %0d converted", what, got));
endtask

task automatic test_cu_convert();
  line_t l[$];
  int converted_at_start;
  l = lines0;

  // requester not recorded: on I
  note("cu_convert: CleanUnique from an agent without a copy, on I");
  converted_at_start = env.ref_model.cov_cu_converted;
  request(1, ReqCleanUnique, l[0]);
  void'(expect_state(1, l[0], CsE));
  expect_converted(converted_at_start, 1, "on I");

  // on S without the requester
  converted_at_start = env.ref_model.cov_cu_converted;
  request(0, ReqReadShared, l[1]);
  request(1, ReqReadShared, l[1]);
  request(0, ReqEvict, l[1]);
  request(2, ReqCleanUnique, l[1]);
  void'(expect_state(2, l[1], CsE));
  void'(expect_state(1, l[1], CsI));
  expect_converted(converted_at_start, 1, "on S, requester not a sharer");

  // on E and O owned by another agent with dirty data
  converted_at_start = env.ref_model.cov_cu_converted;
  request(0, ReqReadUnique, l[2]);
  store_line(0, l[2]);
  request(1, ReqCleanUnique, l[2]);
  void'(expect_state(1, l[2], CsM));
  void'(expect_state(0, l[2], CsI));
  env.ag[1].load(l[2]);
  request(0, ReqReadUnique, l[3]);
  store_line(0, l[3]);
  request(1, ReqReadShared, l[3]);
  request(2, ReqCleanUnique, l[3]);
  void'(expect_state(2, l[3], CsM));
  void'(expect_state(0, l[3], CsI));
  void'(expect_state(1, l[3], CsI));
  env.ag[2].load(l[3]);
  expect_converted(converted_at_start, 2, "on E and O owned by another agent");

  // the requester invalidated by an earlier ReadUnique while its CleanUnique was in flight
  note("cu_convert: CleanUnique crossing an invalidation");
  converted_at_start = env.ref_model.cov_cu_converted;
  request(0, ReqReadShared, l[4]);
  request(1, ReqReadShared, l[4]);
  request(0, ReqEvict, l[4]);
  issue_pair(2, ReqReadUnique, 1, ReqCleanUnique, l[4]);
  void'(expect_state(1, l[4], CsE));
  void'(expect_state(2, l[4], CsI));
  expect_converted(converted_at_start, 1, "after an invalidation");

  // recorded precisely on S and O: not converted
  note("cu_convert: CleanUnique recorded precisely");
  converted_at_start = env.ref_model.cov_cu_converted;
  request(0, ReqReadShared, l[5]);
  request(1, ReqReadShared, l[5]);
  request(0, ReqEvict, l[5]);
  request(2, ReqReadShared, l[5]);
  request(1, ReqCleanUnique, l[5]);
  void'(expect_state(1, l[5], CsM));
  void'(expect_state(2, l[5], CsI));
  request(0, ReqReadUnique, l[6]);
  store_line(0, l[6]);
  request(1, ReqReadShared, l[6]);
  request(1, ReqCleanUnique, l[6]);
  void'(expect_state(1, l[6], CsM));
  void'(expect_state(0, l[6], CsI));
  env.ag[1].load(l[6]);
  expect_converted(converted_at_start, 0, "recorded precisely on S and O");

  // a sharer covered only by a coarse group bit
  if (!SfPrecise) begin
    note("cu_convert: CleanUnique from a coarse sharer");
    converted_at_start = env.ref_model.cov_cu_converted;
    request(0, ReqReadShared, l[7]);
    request(8, ReqReadShared, l[7]);
    request(12, ReqReadShared, l[7]);
    request(20, ReqReadShared, l[7]);
    if (!env.ref_model.get_dir(l[7]).coarse) fail("cu_convert: the entry did not go coarse");
    request(8, ReqCleanUnique, l[7]);
    void'(expect_state(8, l[7], CsE));
    void'(expect_state(12, l[7], CsI));
    void'(expect_state(20, l[7], CsI));
    void'(expect_state(0, l[7], CsI));
    if (env.ref_model.get_dir(l[7]).coarse) fail("cu_convert: the entry stayed coarse");
    expect_converted(converted_at_start, 1, "coarse sharer");
  end
endtask

// ------------------------------------------------------------------

task automatic test_rand_init();
  sf_set_t word;
  logic [1023:0] fixed;
  sf_entry_t e;
  sf_victim_t v;
  logic [31:0] value;
  int bad;

  // every set swept free with good check bits
  note($sformatf(
       "rand_init: %0d sets of each slice after reset from random register contents", SfSets));
  for (int s = 0; s < Slices; s++) begin
    bad = 0;
    for (int set = 0; set < SfSets; set++) begin
      word = sf_read(s, set);
      if (secded_decode(1024'(word.lru), LruW, 16'(word.lru_ecc), fixed) != SecNone) bad++;
      for (int w = 0; w < SfWays; w++) begin
        e = sf_entry_t'(word.ways[w].entry);
        if (secded_decode(
                1024'(word.ways[w].entry), EntryW, 16'(word.ways[w].ecc), fixed
            ) != SecNone || e.state != SfI) begin
          if (bad < 4)
            note($sformatf(
                 "rand_init: slice %0d set %0d way %0d reads %s after the sweep",
                 s,
                 set,
                 w,
                 e.state.name()
                 ));
          bad++;
        end
      end
    end
    if (bad != 0)
      fail($sformatf("rand_init: slice %0d has %0d bad fields after the sweep", s, bad));

    // eviction buffer empty
    for (int x = 0; x < NumEvict; x++)
    if (evb_read(s, x, v)) fail($sformatf("rand_init: slice %0d eviction entry %0d valid", s, x));

    // status, log, counters and interrupt cleared
    apb_read(s, RegStatus, value);
    if (value != 0) fail($sformatf("rand_init: slice %0d status 0x%08h after the sweep", s, value));
    apb_read(s, RegErrLogCode, value);
    if (value[31]) fail($sformatf("rand_init: slice %0d error log valid after reset", s));
    apb_read(s, RegIrqStatus, value);
    if (value != 0) fail($sformatf("rand_init: slice %0d interrupt status 0x%0h", s, value));
    for (int c = 1; c <= 9; c++) begin
      apb_read(s, RegErrCount + 4 * c, value);
      if (value[15:0] != 0)
        fail($sformatf("rand_init: slice %0d counter %0d reads %0d", s, c, value[15:0]));
    end
  end
  if (irq) fail("rand_init: interrupt high after reset");

  // traffic on the swept filter
  note("rand_init: random traffic");
  env.cfg.jitter  = 2;
  env.cfg.qos_mix = 4;
  start_traffic((NumCaching > 16) ? 16 : NumCaching, 8, 10);
  for (int i = 0; i < 3; i++) begin
    wait_cycles(2000);
    check_filter_covers(1);
    note($sformatf("rand_init: %0d transactions completed", completed));
  end
endtask

// ------------------------------------------------------------------

task automatic test_reset_first();
  logic [31:0] v;
  line_t a;
  int agents;
  int hop;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  for (int round = 0; round < 3; round++) begin
    a = lines0[round];
    note($sformatf("reset_first: round %0d, traffic then reset", round));
    start_traffic(agents, 6, 10);
    wait_cycles($urandom_range(3000, 300));
    rst_n <= 1'b0;
    wait_cycles($urandom_range(6, 1));
    env = new();

    // Take the fabric hop out until the first REQ, so that the REQ can reach the port in the
    // cycle after the first credit.
    hop = env.cfg.hop;
    env.cfg.hop = 0;
    rst_n <= 1'b1;

    // APB setup phase and a queued REQ in the cycle after the release edge
    repeat (2) @(posedge clk);
    void'(env.ag[0].issue(ReqReadShared, a));
    psel   <= 1'b1;
    pwrite <= 1'b0;
    paddr  <= 15'(RegStatus);
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    v = prdata;
    psel <= 1'b0;
    penable <= 1'b0;
    if (first_psel_at != release_at + 1)
      fail($sformatf(
           "reset_first: APB setup in cycle %0d, release edge in cycle %0d",
           first_psel_at,
           release_at
           ));
    if (!v[StInitBusy]) fail($sformatf("reset_first: first status read 0x%0h, INIT_BUSY clear", v));

    // first credit after the sweep, the REQ in the cycle after it
    wait_ready(SfSets);
    wait_quiet(5000);
    note($sformatf(
         "reset_first: first REQ credit %0d cycles after release, REQ %0d after it",
         first_credit_at - release_at,
         first_req_at - first_credit_at
         ));
    if (first_credit_at - release_at < SfSets / 4)
      fail($sformatf(
           "reset_first: REQ credit %0d cycles after release, converted_at_start the %0d-cycle sweep",
           first_credit_at - release_at,
           SfSets / 4
           ));
    if (first_req_at != first_credit_at + 1)
      fail($sformatf(
           "reset_first: REQ in cycle %0d, first credit in cycle %0d", first_req_at, first_credit_at
           ));
    env.cfg.hop = hop;
    apb_read(0, RegStatus, v);
    if (v[StInitBusy]) fail("reset_first: INIT_BUSY still set once credits came back");
    void'(expect_state(0, a, CsE));
  end
  start_traffic(agents, 6, 10);
  wait_cycles(2000);
endtask

// ------------------------------------------------------------------

task automatic test_random_axi_err();
  logic [31:0] value;
  int agents;
  int rresp;
  int bresp;
  int dropped;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  note(
      "random_axi_err: random traffic over 64 lines, RRESP and BRESP errors on 5% of the transfers");
  env.cfg.jitter = 2;
  env.cfg.qos_mix = 4;
  env.cfg.ro_pct = 5;
  env.cfg.evict_pct = 20;
  env.cfg.rresp_err_pct = 5;
  env.cfg.bresp_err_pct = 5;

  // Drop a line granted with the error flag, because the reference model keeps the last good
  // line and would take R's data written back by an upgrade as a stale read.
  env.cfg.drop_poison = 1;
  start_traffic(agents, 64, 10);
  for (int i = 0; i < 5; i++) begin
    wait_cycles(2000);
    check_filter_covers(1);
    note($sformatf("random_axi_err: %0d transactions completed", completed));
  end

  // drain, then count the logged errors of each slice
  env.stop_traffic();
  wait_quiet(20000);
  env.cfg.rresp_err_pct = 0;
  env.cfg.bresp_err_pct = 0;
  rresp = 0;
  bresp = 0;
  for (int s = 0; s < Slices; s++) begin
    rresp += env.mem[s].rresp_errs;
    bresp += env.mem[s].bresp_errs;
    apb_read(s, RegErrCount + 4 * 3, value);
    if (int'(value[15:0]) != env.mem[s].rresp_errs)
      fail($sformatf(
           "random_axi_err: slice %0d counted %0d RRESP errors, %0d were returned",
           s,
           value[15:0],
           env.mem[s].rresp_errs
           ));
    apb_read(s, RegErrCount + 4 * 4, value);
    if (int'(value[15:0]) != env.mem[s].bresp_errs)
      fail($sformatf(
           "random_axi_err: slice %0d counted %0d BRESP errors, %0d were returned",
           s,
           value[15:0],
           env.mem[s].bresp_errs
           ));
    note($sformatf(
         "random_axi_err: slice %0d returned %0d RRESP and %0d BRESP errors",
         s,
         env.mem[s].rresp_errs,
         env.mem[s].bresp_errs
         ));
  end
  if (rresp == 0 || bresp == 0)
    fail($sformatf("random_axi_err: %0d RRESP and %0d BRESP errors injected", rresp, bresp));

  // count the lines dropped for the error flag
  dropped = 0;
  for (int a = 0; a < agents; a++) dropped += env.ag[a].poison_dropped;
  note($sformatf("random_axi_err: %0d lines granted with the error flag were dropped", dropped));
  if (dropped == 0) fail("random_axi_err: no line was granted with the error flag");
endtask

task automatic run_audit_tests(string name, output bit found);
  found = 1;
  case (name)
    "dr8_grant": test_dr8_grant();
    "dr9_latency": test_dr9_latency();
    "dr11_unexpected": test_dr11_unexpected();
    "cu_convert": test_cu_convert();
    "rand_init": test_rand_init();
    "reset_first": test_reset_first();
    "random_axi_err": test_random_axi_err();
    default: found = 0;
  endcase
endtask
