// Reset edge and same-entry response tests

// outbound transfers and credits of either slice while the home is in reset
bit ports_watch = 1'b0;
int ports_up = 0;
int ports_early = 0;

// cycles in which every inbound link offered a flit to a home in reset, and those after rst_ni rose
int ports_offered = 0;
int ports_offered_high = 0;

// responses of slice 0 that name one tracker in one cycle
int ports_ack_snp = 0;
int ports_data_snp = 0;

always @(posedge clk) begin
  bit in_reset;
  in_reset = !rst_n || ports_up < 2;
  ports_up = !rst_n ? 0 : (ports_up < 2 ? ports_up + 1 : 2);
  if (ports_watch && in_reset && req_valid == '1 && dat_valid == '1 && rsp_valid == '1) begin
    ports_offered++;
    if (rst_n) ports_offered_high++;
  end
  if (ports_watch && in_reset &&
      (snp_valid != '0 || rspo_valid != '0 || dato_valid != '0 || ar_valid != '0 ||
       aw_valid != '0 || w_valid != '0 || req_credit != '0 || rsp_credit != '0 ||
       dat_credit != '0)) begin
    ports_early++;
    if (ports_early == 1)
      fail($sformatf(
           "reset_ports: home drives SNP %b RSP %b DAT %b AR %b AW %b W %b, credits REQ %b RSP %b DAT %b in reset",
           snp_valid,
           rspo_valid,
           dato_valid,
           ar_valid,
           aw_valid,
           w_valid,
           req_credit,
           rsp_credit,
           dat_credit
           ));
  end
end

always @(posedge clk) begin
  if (rst_n && rsp_valid[0] == '1 && rsp_flit[0][0].txn == rsp_flit[0][1].txn) begin
    if ((rsp_flit[0][0].op == RspCompAck && rsp_flit[0][1].op == RspSnpResp) ||
        (rsp_flit[0][0].op == RspSnpResp && rsp_flit[0][1].op == RspCompAck))
      ports_ack_snp++;
    if (rsp_flit[0][0].op == RspSnpResp && rsp_flit[0][1].op == RspSnpResp && dat_valid[0] &&
        dat_flit[0].hdr.op == DatWriteData && dat_flit[0].hdr.txn == rsp_flit[0][0].txn)
      ports_data_snp++;
  end
end

// ------------------------------------------------------------------
// Reset edges
// ------------------------------------------------------------------

// A ReadShared on REQ, a CompAck on each RSP lane and a WriteData on DAT for every slice, each
// of which the home would answer or log if it took it.
function automatic void ports_fill_offer();
  for (int s = 0; s < Slices; s++) begin
    offer_req[s] = '0;
    offer_req[s].op = ReqReadShared;
    offer_req[s].src = node_t'(0);
    offer_req[s].tgt = home_node(s);
    offer_req[s].txn = txn_t'(77);
    offer_req[s].addr = (s == 0) ? lines0[15] : lines1[15];
    offer_req[s].allow_retry = 1'b1;
    for (int l = 0; l < RspInLanes; l++) begin
      offer_rsp[s][l] = '0;
      offer_rsp[s][l].op = RspCompAck;
      offer_rsp[s][l].src = node_t'(0);
      offer_rsp[s][l].tgt = home_node(s);
      offer_rsp[s][l].txn = txn_t'(l);
    end
    offer_dat[s] = '0;
    offer_dat[s].hdr.op = DatWriteData;
    offer_dat[s].hdr.src = node_t'(IoNode);
    offer_dat[s].hdr.tgt = home_node(s);
    offer_dat[s].hdr.txn = txn_t'(2);
    offer_dat[s].be = '1;
    offer_dat[s].data = random_data();
  end
endfunction

// Serve a forwarding read, a miss and an I/O write in one slice while the home holds only the
// outbound credits it was given in the cycle after the release edge.
task automatic ports_first_credits(int s);
  line_t x;
  line_t y;
  int seq;
  data_t wd;
  x = (s == 0) ? lines0[1] : lines1[1];
  y = (s == 0) ? lines0[2] : lines1[2];
  note($sformatf("reset_ports: slice %0d serves requests on the first outbound credits", s));
  request(0, ReqReadShared, x);
  request(1, ReqReadShared, x);
  void'(expect_state(0, x, CsO));
  void'(expect_state(1, x, CsS));
  wd  = random_data();
  seq = env.io.write(ReqWriteFull, y, wd, '1, 0);
  io_wait(seq);
  wait_quiet(5000);
  expect_line(y, wd, "reset_ports: write on the first credits");
endtask

task automatic test_reset_ports();
  logic [31:0] v;
  int agents;
  agents = (NumCaching > 16) ? 16 : NumCaching;
  ports_watch = 1;
  for (int round = 0; round < 2; round++) begin
    note($sformatf("reset_ports: round %0d, traffic with I/O writes and atomics", round));
    io_traffic_knobs();
    env.cfg.io_write_pct  = 20;
    env.cfg.io_atomic_pct = 20;
    start_traffic(agents, 6, 10);
    wait_cycles($urandom_range(3000, 500));
    if (env.quiet()) fail("reset_ports: traffic drained before the reset");

    // Reset with a flit offered on every inbound link until the release edge
    note("reset_ports: reset, with flits offered on REQ, both RSP lanes and DAT");
    ports_offered = 0;
    ports_offered_high = 0;
    ports_fill_offer();
    reset_offer = 1;
    rst_n <= 1'b0;
    wait_cycles($urandom_range(6, 2));
    env = new();
    for (int s = 0; s < Slices; s++) for (int c = 0; c < 3; c++) env.to_return[s][c] = 0;
    credit_first = 1;
    rst_n <= 1'b1;

    // APB setup phase and one credit on every outbound link in the cycle after the release edge
    repeat (2) @(posedge clk);
    psel   <= 1'b1;
    pwrite <= 1'b0;
    paddr  <= 15'(RegStatus);
    @(posedge clk);
    penable <= 1'b1;
    reset_offer  = 0;
    credit_first = 0;
    @(posedge clk);
    while (!pready) @(posedge clk);
    v = prdata;
    psel <= 1'b0;
    penable <= 1'b0;
    if (first_psel_at != release_at + 1)
      fail($sformatf(
           "reset_ports: APB setup in cycle %0d, release edge in cycle %0d",
           first_psel_at,
           release_at
           ));
    if (!v[StInitBusy]) fail($sformatf("reset_ports: first status read 0x%0h, INIT_BUSY clear", v));
    wait_ready(SfSets);
    note($sformatf(
         "reset_ports: flits offered in %0d cycles of reset, %0d of them after rst_ni rose",
         ports_offered,
         ports_offered_high
         ));
    if (ports_offered_high == 0)
      fail("reset_ports: no flit offered between rst_ni and the release edge");

    // Nothing of what was offered in reset was taken
    for (int s = 0; s < Slices; s++) begin
      apb_read(s, RegErrLogCode, v);
      if (v[31])
        fail($sformatf("reset_ports: slice %0d logged error %0d after the reset", s, v[3:0]));
      if (env.credits[s][ChReq] != ReqBufDepth || env.credits[s][ChRsp] != RspInDepth ||
          env.credits[s][ChRspLane1] != RspInDepth || env.credits[s][ChDat] != DatInDepth)
        fail($sformatf(
             "reset_ports: slice %0d returned %0d REQ, %0d and %0d RSP and %0d DAT credits",
             s,
             env.credits[s][ChReq],
             env.credits[s][ChRsp],
             env.credits[s][ChRspLane1],
             env.credits[s][ChDat]
             ));
    end

    // The first outbound credits carry the home's first flits
    for (int s = 0; s < Slices; s++) ports_first_credits(s);
    for (int s = 0; s < Slices; s++)
    for (int c = 0; c < 3; c++) env.to_return[s][c] += OutDepth - 1;
    wait_cycles(20);
    for (int s = 0; s < Slices; s++)
    for (int c = 0; c < 3; c++)
    if (env.granted[s][c] - env.owed[s][c] + env.to_return[s][c] != OutDepth)
      fail($sformatf("reset_ports: slice %0d outbound link %0d lost a credit", s, c));
  end
  ports_watch = 0;
  note("reset_ports: traffic after the last reset");
  io_traffic_knobs();
  start_traffic(agents, 6, 10);
  wait_cycles(2000);
endtask

// ------------------------------------------------------------------
// Responses that name one tracker in one cycle
// ------------------------------------------------------------------

// Hold slice 0's responses until the requester's CompAck and the owner's SnpResp of a forwarded
// read are both queued, then send them in one cycle with the CompAck on the given lane.
task automatic ports_fwd_pair(int requester, int owner, req_op_e op, line_t line, int ack_lane);
  tb_rsp_item_t item;
  int seen;
  note($sformatf(
       "lanes_same_entry: %s by agent %0d from owner %0d, CompAck on lane %0d",
       op.name(),
       requester,
       owner,
       ack_lane
       ));
  seen = ports_ack_snp;
  lanes_hold();
  void'(env.ag[requester].issue(op, line));
  lanes_wait_queued(RspSnpResp, 1, owner, "lanes_same_entry");
  lanes_wait_queued(RspCompAck, 1, requester, "lanes_same_entry");
  void'(lanes_to_front(RspSnpResp, owner, 1 - ack_lane, item));
  void'(lanes_to_front(RspCompAck, requester, ack_lane, item));
  lanes_release(2, 0);
  lanes_flow();
  wait_quiet(3000);
  if (ports_ack_snp == seen)
    fail("lanes_same_entry: CompAck and SnpResp of the tracker did not meet in one cycle");
endtask

// Hold slice 0's responses until the WriteData of an I/O write and both sharers' SnpResps are
// queued, then send all three in one cycle.
task automatic ports_write_three(req_op_e op, line_t line, be_t be);
  tb_rsp_item_t item;
  data_t wd;
  data_t want;
  int seq;
  int seen;
  int n;
  note($sformatf("lanes_same_entry: %s on a line shared by agents 2 and 3", op.name()));
  request(2, ReqReadShared, line);
  request(3, ReqReadShared, line);
  request(2, ReqEvict, line);
  request(2, ReqReadShared, line);
  seen = ports_data_snp;
  wd   = random_data();
  want = env.shadow_of(line);
  for (int b = 0; b < LineBytes; b++) if (be[b]) want[b*8+:8] = wd[b*8+:8];
  lanes_hold();
  seq = env.io.write(op, line, wd, be, 0);
  lanes_wait_queued(RspSnpResp, 2, -1, "lanes_same_entry");
  n = 0;
  while (env.dati_q[0].size() == 0 && n < 3000) begin
    @(posedge clk);
    n++;
  end
  if (env.dati_q[0].size() != 1 || env.dati_q[0][0].f.hdr.op != DatWriteData)
    fail("lanes_same_entry: the WriteData is not the one DAT flit held");
  void'(lanes_to_front(RspSnpResp, 3, 1, item));
  void'(lanes_to_front(RspSnpResp, 2, 0, item));
  lanes_release(2, 1);
  lanes_flow();
  io_wait(seq);
  wait_quiet(3000);
  if (ports_data_snp == seen)
    fail("lanes_same_entry: WriteData and both SnpResps of the tracker did not meet in one cycle");
  void'(expect_state(2, line, CsI));
  void'(expect_state(3, line, CsI));
  expect_line(line, want, "lanes_same_entry: write with its acks in one cycle");
endtask

task automatic test_lanes_same_entry();
  line_t a;
  apb_write(0, RegErrLogCode, '0);
  a = lines0[3];
  note("lanes_same_entry: line A written by agent 1");
  request(1, ReqReadUnique, a);
  store_line(1, a);

  // CompAck and SnpResp of a forwarded read
  ports_fwd_pair(0, 1, ReqReadUnique, a, 1);
  void'(expect_state(0, a, CsM));
  void'(expect_state(1, a, CsI));
  store_line(0, a);
  ports_fwd_pair(2, 0, ReqReadUnique, a, 0);
  void'(expect_state(2, a, CsM));
  void'(expect_state(0, a, CsI));
  ports_fwd_pair(3, 2, ReqReadShared, a, 1);
  void'(expect_state(2, a, CsO));
  void'(expect_state(3, a, CsS));
  env.ag[3].load(a);
  request(4, ReqReadShared, a);
  env.ag[4].load(a);

  // WriteData and invalidation acks of a write
  ports_write_three(ReqWriteFull, lines0[4], '1);
  ports_write_three(ReqWritePartial, lines0[5], be_t'(64'h00ff_0f0f_f0f0_ff00));
  note($sformatf(
       "lanes_same_entry: %0d cycles with a CompAck and a SnpResp of one tracker, %0d with a WriteData and two SnpResps",
       ports_ack_snp,
       ports_data_snp
       ));
  expect_err_exact(8, 0);
  expect_err_exact(9, 0);
endtask

task automatic run_ports_tests(string name, output bit found);
  found = 1;
  case (name)
    "reset_ports": test_reset_ports();
    "lanes_same_entry": test_lanes_same_entry();
    default: found = 0;
  endcase
endtask
