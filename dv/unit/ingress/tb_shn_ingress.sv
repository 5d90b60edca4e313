// Ingress unit testbench
module tb_shn_ingress;
  import shn_pkg::*;
  import shn_cfg_pkg::*;

  localparam int NumSlices = 3;
  localparam int SliceId = 1;
  localparam int NumAgents = NumCaching + 1;
  localparam longint Watchdog = 3_000_000;
  localparam int Timeout = 20_000;
  localparam int LinkHop = 4;
  localparam int RateWarmup = 100;
  localparam int RateFlits = 200;
  localparam int RateSlack = 2;

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic req_valid;
  req_flit_t req_flit;
  logic req_credit;
  logic alloc_valid;
  alloc_t alloc;
  logic [NumRelease-1:0] trk_free_valid;
  trk_t [NumRelease-1:0] trk_free;
  logic trk_grantable_valid;
  trk_t trk_grantable;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic rsp_ready;
  logic init_busy;
  agent_mask_t active;
  logic err_valid;
  err_evt_t err;

  shn_ingress #(
      .NumSlices(NumSlices),
      .SliceId  (SliceId)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .req_valid_i          (req_valid),
      .req_flit_i           (req_flit),
      .req_credit_o         (req_credit),
      .alloc_valid_o        (alloc_valid),
      .alloc_o              (alloc),
      .trk_free_valid_i     (trk_free_valid),
      .trk_free_i           (trk_free),
      .trk_grantable_valid_i(trk_grantable_valid),
      .trk_grantable_i      (trk_grantable),
      .rsp_valid_o          (rsp_valid),
      .rsp_o                (rsp),
      .rsp_ready_i          (rsp_ready),
      .init_busy_i          (init_busy),
      .active_i             (active),
      .offb_valid_i         (1'b0),
      .offb_agent_i         ('0),
      .offb_clear_o         (),
      .err_valid_o          (err_valid),
      .err_o                (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------
  // Reference rules
  // ------------------------------------------------------------------

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  `include "shn_tb_fail.svh"

  // home slice by the specified hash: XOR-fold to 16 bits, scale, take 18:16
  function automatic int model_slice(input line_t line);
    logic [47:0] padded;
    int fold;
    padded = 48'(line);
    fold   = int'(padded[15:0] ^ padded[31:16] ^ padded[47:32]);
    return (fold * NumSlices) >> 16;
  endfunction

  function automatic line_t line_in_slice(input int slice);
    line_t line;
    do line = line_t'({$urandom, $urandom}); while (model_slice(line) != slice);
    return line;
  endfunction

  function automatic bit op_carried(input req_flit_t flit);
    bit io;
    io = int'(flit.src) == IoNode;
    case (flit.op)
      ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqWriteBack, ReqEvict: return !io;
      ReqReadOnce: return 1'b1;
      // a defined operation on an operand aligned to its 4 or 8 bytes
      ReqAtomic: return int'(flit.aop) <= 6 && int'(flit.offset) % (flit.asize ? 8 : 4) == 0;
      ReqWriteFull, ReqWritePartial: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  agent_mask_t active_model;

  function automatic bit agent_ok(input node_t src);
    if (int'(src) == IoNode) return 1'b1;
    return int'(src) < NumCaching && active_model[int'(src)];
  endfunction

  function automatic req_err_e expected_err(input req_flit_t flit, input bit granted);
    if (model_slice(flit.addr) != SliceId) return ReqErrSlice;
    if (!op_carried(flit)) return ReqErrOpcode;
    if (!agent_ok(flit.src)) return ReqErrAgent;
    if (!flit.allow_retry && !granted) return ReqErrAgent;
    return ReqOk;
  endfunction

  function automatic err_code_e err_code(input req_err_e code);
    case (code)
      ReqErrSlice: return ErrReqSlice;
      ReqErrOpcode: return ErrReqOpcode;
      default: return ErrReqAgent;
    endcase
  endfunction

  // ------------------------------------------------------------------
  // Testbench state
  // ------------------------------------------------------------------

  typedef struct {
    req_flit_t flit;
    req_err_e  err;
    bit        granted;
    bit        retry_seen;
    bit        done;
  } pend_t;

  typedef struct {
    req_flit_t flit;
    longint    due;
  } sched_t;

  typedef struct {
    req_flit_t flit;
    trk_t      trk;
    longint    at;
    req_err_e  err;
  } alloc_rec_t;

  typedef struct {
    rsp_flit_t flit;
    longint    at;
  } rsp_rec_t;

  // requests on the link
  pend_t pending[$];
  req_flit_t send_q[$];
  sched_t resend_q[$];
  int credits = 0;
  int credit_pulses = 0;
  int port_flits = 0;

  // fabric hops: credits on their way to the agent, flits on their way here
  int link_hop = 0;
  longint credit_due[$];
  sched_t link_q[$];

  // agents
  req_flit_t retried[NumAgents][NumQos][$];
  int grants_out[NumAgents][NumQos];
  bit grant_top[NumAgents][NumQos][$];
  txn_t next_txn[NumAgents];

  // grant order reference: per class a FIFO of agents and a count each
  int model_fifo[NumQos][$];
  int model_count[NumQos][NumAgents];

  // tracker table stand-in
  bit trk_busy[NumTrk];
  longint trk_grant_at[NumTrk];
  longint trk_free_at[NumTrk];
  int free_now[$];

  // logs for directed checks
  alloc_rec_t alloc_log[$];
  rsp_rec_t rsp_log[$];
  err_evt_t err_exp[$];

  // statistics
  int alloc_per_class[NumQos] = '{default: 0};
  int retry_per_class[NumQos] = '{default: 0};
  int grant_shared = 0;
  int grant_reserved = 0;
  int grantable_sent = 0;
  int two_frees = 0;
  int err_seen[16] = '{default: 0};
  int injected[7] = '{default: 0};

  // knobs
  bit gen_on;
  bit fresh_only;
  int send_pct;
  int ready_pct;
  bit auto_free;
  int life_min;
  int life_max;
  int grantable_pct;
  int err_pct;
  int resend_delay_min;
  int resend_delay_max;
  int active_flip_pct;

  // ------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------

  function automatic int cls_of(input req_flit_t flit);
    return int'(flit.qos);
  endfunction

  function automatic bit is_agent(input node_t src);
    return int'(src) <= IoNode;
  endfunction

  function automatic int model_top_class();
    int top;
    top = -1;
    for (int k = 0; k < NumQos; k++) if (model_fifo[k].size() != 0) top = k;
    return top;
  endfunction

  function automatic req_flit_t make_req(input int agent, input req_op_e op, input int cls);
    req_flit_t flit;
    flit = '0;
    flit.op = op;
    flit.src = node_t'(agent);
    flit.tgt = home_node(SliceId);
    flit.txn = next_txn[agent];
    next_txn[agent] = next_txn[agent] + 1'b1;
    flit.addr = line_in_slice(SliceId);
    flit.offset = OffsetW'($urandom);
    flit.qos = qos_t'(cls);
    flit.allow_retry = 1'b1;
    flit.stream = stream_t'($urandom);
    return flit;
  endfunction

  function automatic req_op_e random_op(input int agent);
    if (agent == IoNode) return ReqReadOnce;
    case ($urandom_range(
        5
    ))
      0: return ReqReadShared;
      1: return ReqReadUnique;
      2: return ReqCleanUnique;
      3: return ReqReadOnce;
      4: return ReqWriteBack;
      default: return ReqEvict;
    endcase
  endfunction

  // an agent and class with nothing retried, granted or in flight
  function automatic bit agent_quiet(input int agent, input int cls);
    if (model_count[cls][agent] != 0 || grants_out[agent][cls] != 0) return 1'b0;
    if (retried[agent][cls].size() != 0) return 1'b0;
    foreach (pending[i]) begin
      if (int'(pending[i].flit.src) == agent && cls_of(pending[i].flit) == cls) return 1'b0;
    end
    foreach (send_q[i]) begin
      if (int'(send_q[i].src) == agent && cls_of(send_q[i]) == cls) return 1'b0;
    end
    foreach (resend_q[i]) begin
      if (int'(resend_q[i].flit.src) == agent && cls_of(resend_q[i].flit) == cls) return 1'b0;
    end
    return 1'b1;
  endfunction

  // a new request, sometimes with one of the faults the checks must catch
  function automatic req_flit_t random_req();
    req_flit_t flit;
    int agent;
    int cls;
    int kind;
    agent = $urandom_range(NumAgents - 1);
    cls   = $urandom_range(NumQos - 1);
    flit  = make_req(agent, random_op(agent), cls);
    if (int'($urandom_range(99)) >= err_pct) return flit;
    kind = $urandom_range(6);
    case (kind)
      0: flit.addr = line_in_slice((SliceId + 1 + $urandom_range(NumSlices - 2)) % NumSlices);
      1: flit.op = req_op_e'(9 + $urandom_range(6));
      2: flit.op = req_op_e'(6 + $urandom_range(2));
      3: begin
        flit.src = node_t'(IoNode);
        flit.op  = ReqReadUnique;
      end
      4: flit.src = node_t'(IoNode + 1 + $urandom_range((1 << NodeW) - IoNode - 2));
      5: if (agent == IoNode || active_model[agent]) return flit;
      default: begin
        if (!agent_quiet(agent, cls)) return flit;
        flit.allow_retry = 1'b0;
      end
    endcase
    injected[kind]++;
    return flit;
  endfunction

  function automatic void clear_models();
    pending.delete();
    send_q.delete();
    resend_q.delete();
    err_exp.delete();
    free_now.delete();
    credit_due.delete();
    link_q.delete();
    credits = 0;
    for (int a = 0; a < NumAgents; a++) begin
      for (int k = 0; k < NumQos; k++) begin
        retried[a][k].delete();
        grant_top[a][k].delete();
        grants_out[a][k]  = 0;
        model_count[k][a] = 0;
      end
    end
    for (int k = 0; k < NumQos; k++) model_fifo[k].delete();
    for (int t = 0; t < NumTrk; t++) begin
      trk_busy[t] = 1'b0;
      trk_grant_at[t] = -1;
      trk_free_at[t] = -1;
    end
  endfunction

  // life of a new tracker in the tracker table stand-in
  function automatic void schedule_tracker(input int t, input req_flit_t flit);
    longint life;
    trk_grant_at[t] = -1;
    trk_free_at[t]  = -1;
    if (!auto_free) return;
    life = longint'($urandom_range(life_max, life_min));
    trk_free_at[t] = cycle + life;
    // a read turns grantable for the CompAck round trip before it frees
    if (flit.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique} && int'($urandom_range(
            99
        )) < grantable_pct && life > 4)
      trk_grant_at[t] = trk_free_at[t] - longint'($urandom_range(
          int'(life) - 2 < 24 ? int'(life) - 2 : 24, 2
      ));
  endfunction

  // ------------------------------------------------------------------
  // Observation of the DUT outputs
  // ------------------------------------------------------------------

  // resend of a grant: a reserved tracker is its class's own, a shared one
  // went to the highest class waiting when the grant was made
  function automatic void check_grant_kind(input int agent, input int cls, input int t);
    int pick;
    pick = -1;
    foreach (grant_top[agent][cls][i]) begin
      if (t >= NumQos && grant_top[agent][cls][i]) pick = i;
      if (t < NumQos && pick < 0) pick = i;
    end
    if (t < NumQos) begin
      foreach (grant_top[agent][cls][i]) if (!grant_top[agent][cls][i]) pick = i;
    end
    if (pick < 0) begin
      fail($sformatf("shared tracker %0d granted to class %0d below the top class", t, cls));
      return;
    end
    grant_top[agent][cls].delete(pick);
    if (t >= NumQos) grant_shared++;
    else grant_reserved++;
  endfunction

  function automatic void observe_alloc();
    int index;
    int cls;
    int t;
    pend_t entry;
    err_evt_t evt;
    if (!alloc_valid) return;
    t = int'(alloc.trk);
    alloc_log.push_back('{alloc.req, alloc.trk, cycle, alloc.err});

    // match the oldest undecided request; any skipped one must be retried
    index = -1;
    foreach (pending[i]) begin
      if (index < 0 && !pending[i].done && !pending[i].retry_seen) begin
        if (pending[i].flit == alloc.req) begin
          index = i;
        end else begin
          if (pending[i].granted)
            fail($sformatf(
                 "resend of node %0d txn %0d skipped", pending[i].flit.src, pending[i].flit.txn));
          pending[i].retry_seen = 1'b1;
        end
      end
    end
    if (index < 0) begin
      fail($sformatf("allocation of tracker %0d matches no request: %p", t, alloc.req));
      if (pending.size() != 0) $display("  oldest request %p", pending[0].flit);
      return;
    end
    entry = pending[index];
    pending[index].done = 1'b1;
    cls = cls_of(entry.flit);
    checks++;

    // the active bit is checked again when the request leaves the buffer
    if (entry.err == ReqOk && int'(entry.flit.src) < NumCaching && !active[int'(entry.flit.src)])
      entry.err = ReqErrAgent;

    // check the tracker and the error code
    if (alloc.err != entry.err)
      fail($sformatf("tracker %0d: err %s, expected %s", t, alloc.err.name(), entry.err.name()));
    if (trk_busy[t]) fail($sformatf("tracker %0d allocated while busy", t));
    if (t < NumQos && t != cls) fail($sformatf("reserved tracker %0d given to class %0d", t, cls));
    if (entry.granted) check_grant_kind(int'(entry.flit.src), cls, t);
    if (entry.err != ReqOk) begin
      evt.code = err_code(entry.err);
      evt.info = '0;
      evt.info[7:0] = entry.flit.txn;
      evt.info[15:8] = 8'(entry.flit.src);
      evt.info[19:16] = entry.flit.op;
      err_exp.push_back(evt);
    end

    // start the tracker's life
    trk_busy[t] = 1'b1;
    alloc_per_class[cls]++;
    schedule_tracker(t, entry.flit);
    while (pending.size() != 0 && pending[0].done) void'(pending.pop_front());
  endfunction

  function automatic void observe_retry(input rsp_flit_t flit);
    int index;
    int cls;
    int agent;
    req_flit_t again;
    index = -1;
    foreach (pending[i]) if (index < 0 && !pending[i].done) index = i;
    if (index < 0) begin
      fail($sformatf("RetryAck to node %0d txn %0d matches no request", flit.tgt, flit.txn));
      return;
    end
    if (pending[index].flit.src != flit.tgt || pending[index].flit.txn != flit.txn) begin
      fail($sformatf(
           "RetryAck to node %0d txn %0d, expected node %0d txn %0d",
           flit.tgt,
           flit.txn,
           pending[index].flit.src,
           pending[index].flit.txn
           ));
    end
    cls = cls_of(pending[index].flit);
    checks++;
    if (int'(flit.qos) != cls) fail($sformatf("RetryAck class %0d, expected %0d", flit.qos, cls));
    if (pending[index].granted)
      fail($sformatf("resend of node %0d txn %0d retried", flit.tgt, flit.txn));
    else if (!pending[index].flit.allow_retry)
      fail($sformatf(
           "request of node %0d txn %0d sent with allow_retry clear was retried", flit.tgt, flit.txn
           ));
    pending[index].done = 1'b1;
    retry_per_class[cls]++;

    // A retry of an undefined node could never be granted
    if (!is_agent(flit.tgt)) begin
      fail($sformatf("RetryAck to undefined node %0d txn %0d", flit.tgt, flit.txn));
    end else begin
      // the agent keeps the request until a grant arrives
      agent = int'(flit.tgt);
      again = pending[index].flit;
      again.allow_retry = 1'b1;
      retried[agent][cls].push_back(again);
      if (model_count[cls][agent] == 0) model_fifo[cls].push_back(agent);
      model_count[cls][agent]++;
    end
    while (pending.size() != 0 && pending[0].done) void'(pending.pop_front());
  endfunction

  function automatic void observe_grant(input rsp_flit_t flit);
    int cls;
    int agent;
    req_flit_t again;
    cls   = int'(flit.qos);
    agent = int'(flit.tgt);
    if (model_fifo[cls].size() == 0) begin
      fail($sformatf("CreditGrant to node %0d class %0d with no waiter", agent, cls));
      return;
    end
    if (model_fifo[cls][0] != agent) begin
      fail($sformatf(
           "CreditGrant class %0d to node %0d, expected node %0d", cls, agent, model_fifo[cls][0]));
      return;
    end
    checks++;
    grant_top[agent][cls].push_back(model_top_class() == cls);

    // rotate the class queue
    void'(model_fifo[cls].pop_front());
    model_count[cls][agent]--;
    if (model_count[cls][agent] != 0) model_fifo[cls].push_back(agent);

    // the agent resends its oldest retried request of the class
    again = retried[agent][cls].pop_front();
    again.allow_retry = 1'b0;
    grants_out[agent][cls]++;
    resend_q.push_back('{again, cycle + longint'($urandom_range(resend_delay_max, resend_delay_min))
                       });
  endfunction

  function automatic void observe_rsp();
    if (!(rsp_valid && rsp_ready)) return;
    rsp_log.push_back('{rsp, cycle});
    if (rsp.src != home_node(SliceId)) fail($sformatf("response source node %0d", rsp.src));
    case (rsp.op)
      RspRetryAck: observe_retry(rsp);
      RspCreditGrant: observe_grant(rsp);
      default: fail($sformatf("unexpected response opcode %0d", rsp.op));
    endcase
  endfunction

  function automatic void observe_err();
    err_evt_t evt;
    if (!err_valid) return;
    err_seen[err.code]++;
    if (err_exp.size() == 0) begin
      fail($sformatf("error event code %0d not expected", err.code));
      return;
    end
    evt = err_exp.pop_front();
    checks++;
    if (err != evt)
      fail($sformatf("error event %0d/%0h, expected %0d/%0h", err.code, err.info, evt.code, evt.info
           ));
  endfunction

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------

  task automatic drive_req();
    req_flit_t flit;
    pend_t entry;
    int due;
    bit granted;
    req_valid <= 1'b0;

    // deliver credits and flits that have crossed their hop
    while (credit_due.size() != 0 && credit_due[0] <= cycle) begin
      void'(credit_due.pop_front());
      credits++;
    end
    if (link_q.size() != 0 && link_q[0].due <= cycle) begin
      req_valid <= 1'b1;
      req_flit  <= link_q.pop_front().flit;
    end
    if (credits == 0 || int'($urandom_range(99)) >= send_pct) return;

    // resends first, then queued requests, then random traffic
    due = -1;
    foreach (resend_q[i]) if (due < 0 && resend_q[i].due <= cycle) due = i;
    if (due >= 0) begin
      flit = resend_q[due].flit;
      resend_q.delete(due);
    end else if (send_q.size() != 0) begin
      flit = send_q.pop_front();
    end else if (gen_on && !fresh_only) begin
      flit = random_req();
    end else if (gen_on) begin
      flit = make_req($urandom_range(NumAgents - 1), ReqReadUnique, $urandom_range(NumQos - 1));
    end else begin
      return;
    end

    // a resend spends one grant of its agent and class
    granted = 1'b0;
    if (!flit.allow_retry && is_agent(
            flit.src
        ) && grants_out[int'(flit.src)][cls_of(
            flit
        )] != 0) begin
      granted = 1'b1;
      grants_out[int'(flit.src)][cls_of(flit)]--;
    end
    entry.flit = flit;
    entry.err = expected_err(flit, granted);
    entry.granted = granted;
    entry.retry_seen = 1'b0;
    entry.done = 1'b0;
    pending.push_back(entry);
    credits--;
    if (link_hop != 0) begin
      link_q.push_back('{flit, cycle + longint'(link_hop)});
      return;
    end
    req_valid <= 1'b1;
    req_flit  <= flit;
  endtask

  task automatic drive_tracker();
    int grant_pick;
    int free_pick[NumRelease];
    int frees;
    logic [NumRelease-1:0] free_valid;
    trk_t [NumRelease-1:0] free_trk;
    trk_grantable_valid <= 1'b0;
    free_valid = '0;
    free_trk = '0;
    grant_pick = -1;
    frees = 0;

    // one grantable and up to two free reports a cycle, never both for one tracker
    for (int t = 0; t < NumTrk; t++) begin
      if (trk_busy[t] && trk_grant_at[t] >= 0 && trk_grant_at[t] <= cycle && grant_pick < 0)
        grant_pick = t;
    end
    while (free_now.size() != 0 && frees < NumRelease) begin
      free_pick[frees] = free_now.pop_front();
      frees++;
    end
    for (int t = 0; t < NumTrk && frees < NumRelease; t++) begin
      if (trk_busy[t] && trk_free_at[t] >= 0 && trk_free_at[t] <= cycle && t != grant_pick &&
          trk_grant_at[t] < 0 && !(frees > 0 && free_pick[0] == t)) begin
        free_pick[frees] = t;
        frees++;
      end
    end
    if (grant_pick >= 0 && !(frees > 0 && free_pick[0] == grant_pick) &&
        !(frees > 1 && free_pick[1] == grant_pick)) begin
      trk_grant_at[grant_pick] = -1;
      grantable_sent++;
      trk_grantable_valid <= 1'b1;
      trk_grantable <= trk_t'(grant_pick);
    end
    if (frees > 1) two_frees++;
    for (int r = 0; r < frees; r++) begin
      if (!trk_busy[free_pick[r]])
        fail($sformatf("testbench frees idle tracker %0d", free_pick[r]));
      trk_busy[free_pick[r]] = 1'b0;
      trk_free_at[free_pick[r]] = -1;
      trk_grant_at[free_pick[r]] = -1;
      free_valid[r] = 1'b1;
      free_trk[r] = trk_t'(free_pick[r]);
    end
    trk_free_valid <= free_valid;
    trk_free <= free_trk;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (req_credit || alloc_valid || rsp_valid || err_valid) fail("output active in reset");
      clear_models();
      req_valid <= 1'b0;
      trk_free_valid <= '0;
      trk_grantable_valid <= 1'b0;
    end else begin
      cycle++;
      if (int'($urandom_range(999)) < active_flip_pct)
        active_model[$urandom_range(NumCaching-1)] ^= 1'b1;
      observe_alloc();
      observe_rsp();
      observe_err();
      if (req_valid) port_flits++;
      drive_tracker();
      drive_req();

      // A credit pulse reaches the agent one hop later and is spent in the
      // next cycle, and its flit reaches the port one hop after that.
      if (req_credit) begin
        credit_pulses++;
        if (link_hop == 0) credits++;
        else credit_due.push_back(cycle + longint'(link_hop));
      end
      if (credits > ReqBufDepth) fail($sformatf("sender holds %0d credits", credits));
    end
    rsp_ready <= int'($urandom_range(99)) < ready_pct;
    active <= active_model;
  end

  // Count resends that use a shared grant while their agent also holds the
  // reserved grant of the class, and those that arrive with that grant.
  int claim_under_reserved = 0;
  int claim_at_reserved_grant = 0;

  always @(posedge clk) begin
    if (rst_n && dut.in_valid_q && !dut.in_flit_q.allow_retry && dut.in_reserved_match &&
        !dut.in_reserved_first)
      claim_under_reserved++;
    if (rst_n && !dut.grant_shared && |(dut.wait_pop & dut.claim_hit)) claim_at_reserved_grant++;
  end

  // ------------------------------------------------------------------
  // Test steps
  // ------------------------------------------------------------------

  // Test steps resume just after the edge, once the monitor has run.
  task automatic step(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  function automatic void set_quiet();
    gen_on = 1'b0;
    fresh_only = 1'b0;
    send_pct = 100;
    ready_pct = 100;
    auto_free = 1'b0;
    life_min = 4;
    life_max = 40;
    grantable_pct = 0;
    err_pct = 0;
    resend_delay_min = 1;
    resend_delay_max = 6;
    active_flip_pct = 0;
  endfunction

  task automatic do_reset(input int busy_cycles, input bit traffic);
    int waited;
    rst_n <= 1'b0;
    init_busy <= 1'b1;
    step(3);
    rst_n <= 1'b1;
    credit_pulses = 0;
    step(busy_cycles);
    if (credit_pulses != 0) fail("credit returned during the initialization sweep");
    init_busy <= 1'b0;

    // with traffic on, a flit goes out on the first credit
    if (traffic) begin
      gen_on = 1'b1;
      auto_free = 1'b1;
      step(3);
      if (credit_pulses == 0) fail("no credit two cycles after the sweep");
      return;
    end

    // credits come one a cycle once the sweep ends
    waited = 0;
    while (credit_pulses == 0 && waited < 10) begin
      step(1);
      waited++;
    end
    step(ReqBufDepth - 1);
    if (credit_pulses != ReqBufDepth)
      fail($sformatf("%0d credits in the %0d cycles after init", credit_pulses, ReqBufDepth));
    step(4);
    if (credit_pulses != ReqBufDepth) fail($sformatf("%0d credits after init", credit_pulses));
  endtask

  function automatic bit idle();
    if (pending.size() != 0 || send_q.size() != 0 || resend_q.size() != 0) return 1'b0;
    if (credit_due.size() != 0 || link_q.size() != 0) return 1'b0;
    for (int k = 0; k < NumQos; k++) if (model_fifo[k].size() != 0) return 1'b0;
    for (int t = 0; t < NumTrk; t++) if (trk_busy[t]) return 1'b0;
    return !rsp_valid && err_exp.size() == 0;
  endfunction

  // stop new traffic and let every tracker, retry and grant finish
  task automatic drain();
    int waited;
    gen_on = 1'b0;
    auto_free = 1'b1;
    ready_pct = 100;
    life_min = 4;
    life_max = 40;
    for (int t = 0; t < NumTrk; t++) begin
      if (trk_busy[t] && trk_free_at[t] < 0) trk_free_at[t] = cycle + $urandom_range(20, 1);
    end
    waited = 0;
    while (!idle()) begin
      step(1);
      if (++waited > Timeout) begin
        fail($sformatf(
             "drain timeout: %0d pending, %0d resends, %0d to send, %0d errors owed",
             pending.size(),
             resend_q.size(),
             send_q.size(),
             err_exp.size()
             ));
        for (int k = 0; k < NumQos; k++) begin
          if (model_fifo[k].size() != 0) $display("  class %0d waiters %p", k, model_fifo[k]);
        end
        for (int t = 0; t < NumTrk; t++) begin
          if (trk_busy[t])
            $display(
                "  tracker %0d busy, free at %0d, grantable at %0d",
                t,
                trk_free_at[t],
                trk_grant_at[t]
            );
        end
        return;
      end
    end
    step(4);
    if (credits != ReqBufDepth) fail($sformatf("%0d credits after drain", credits));
    $display("[%0d] drained, %0d checks so far", cycle, checks);
    for (int a = 0; a < NumAgents; a++) begin
      for (int k = 0; k < NumQos; k++) begin
        if (retried[a][k].size() != 0 || grants_out[a][k] != 0)
          fail($sformatf("node %0d class %0d still owed a grant", a, k));
      end
    end
  endtask

  task automatic send(input req_flit_t flit);
    send_q.push_back(flit);
  endtask

  task automatic wait_allocs(input int n);
    int waited;
    waited = 0;
    while (alloc_log.size() < n) begin
      step(1);
      if (++waited > Timeout) begin
        fail($sformatf("timeout waiting for %0d allocations", n));
        return;
      end
    end
  endtask

  task automatic wait_rsps(input int n);
    int waited;
    waited = 0;
    while (rsp_log.size() < n) begin
      step(1);
      if (++waited > Timeout) begin
        fail($sformatf("timeout waiting for %0d responses", n));
        return;
      end
    end
  endtask

  function automatic void expect_rsp(input int index, input rsp_op_e op, input int node,
                                     input int cls);
    rsp_flit_t flit;
    if (index >= rsp_log.size()) begin
      fail($sformatf("response %0d missing", index));
      return;
    end
    flit = rsp_log[index].flit;
    checks++;
    if (flit.op != op || int'(flit.tgt) != node || int'(flit.qos) != cls)
      fail($sformatf(
           "response %0d is %s to node %0d class %0d, expected %s to %0d class %0d",
           index,
           flit.op.name(),
           flit.tgt,
           flit.qos,
           op.name(),
           node,
           cls
           ));
  endfunction

  // fill every tracker and check the shared ones go first, then the reserved
  task automatic fill_trackers();
    bit seen[NumTrk];
    int t;
    auto_free = 1'b0;
    alloc_log.delete();
    for (int i = 0; i < NumTrk - NumQos; i++) begin
      send(make_req($urandom_range(NumCaching - 1), ReqReadUnique, $urandom_range(NumQos - 1)));
    end
    for (int k = 0; k < NumQos; k++) send(make_req(k, ReqReadShared, k));
    wait_allocs(NumTrk);
    foreach (alloc_log[i]) begin
      t = int'(alloc_log[i].trk);
      checks++;
      if (seen[t]) fail($sformatf("tracker %0d allocated twice in the fill", t));
      seen[t] = 1'b1;
      if (i < NumTrk - NumQos && t < NumQos)
        fail($sformatf("request %0d took reserved tracker %0d while shared ones were free", i, t));
      if (i >= NumTrk - NumQos && t != i - (NumTrk - NumQos))
        fail($sformatf("class %0d request took tracker %0d", i - (NumTrk - NumQos), t));
    end
  endtask

  // free one tracker now
  task automatic free_one(input int t);
    free_now.push_back(t);
  endtask

  // start a case with quiet knobs, every tracker busy and no response logged
  task automatic start_full();
    set_quiet();
    fill_trackers();
    rsp_log.delete();
  endtask

  // send one request while no tracker of its class is free and expect its RetryAck
  task automatic retry_one(input int agent, input req_op_e op, input int cls);
    int index;
    index = rsp_log.size();
    send(make_req(agent, op, cls));
    wait_rsps(index + 1);
    expect_rsp(index, RspRetryAck, agent, cls);
  endtask

  // ------------------------------------------------------------------
  // Directed cases
  // ------------------------------------------------------------------

  task automatic test_fill_and_retry();
    $display("[%0d] case: shared, then reserved trackers, then RetryAck", cycle);
    start_full();
    retry_one(2, ReqReadShared, 2);
    retry_one(NumCaching, ReqReadOnce, 0);
    drain();
  endtask

  task automatic test_resend_without_grant();
    req_flit_t flit;
    $display("[%0d] case: allow_retry clear without a grant waits for a tracker", cycle);
    start_full();
    alloc_log.delete();
    flit = make_req(2, ReqReadUnique, 1);
    flit.allow_retry = 1'b0;
    send(flit);
    step(40);
    if (rsp_log.size() != 0)
      fail($sformatf("%0d responses while all trackers were busy", rsp_log.size()));
    if (alloc_log.size() != 0) fail("allocated while all trackers were busy");
    free_one(NumQos + 3);
    wait_allocs(1);
    if (alloc_log[0].trk != trk_t'(NumQos + 3))
      fail($sformatf("took tracker %0d, expected the freed %0d", alloc_log[0].trk, NumQos + 3));
    drain();
  endtask

  task automatic test_grant_order();
    int shared_trk;
    int count_then;
    $display("[%0d] case: grant order, own-class reserved trackers, top class for shared", cycle);
    start_full();
    resend_delay_max = 2;

    // queue waiters: class 1 gets agent 2 twice and agent 3 once
    retry_one(2, ReqReadShared, 1);
    retry_one(2, ReqReadUnique, 1);
    retry_one(3, ReqReadShared, 1);
    retry_one(5, ReqReadShared, 3);
    retry_one(1, ReqCleanUnique, 0);
    retry_one(4, ReqReadShared, 2);

    // a shared tracker goes to the top class
    shared_trk = NumQos + 3;
    alloc_log.delete();
    free_one(shared_trk);
    wait_rsps(7);
    expect_rsp(6, RspCreditGrant, 5, 3);
    wait_allocs(1);
    if (int'(alloc_log[0].trk) != shared_trk || int'(alloc_log[0].flit.src) != 5)
      fail($sformatf("resend took tracker %0d", alloc_log[0].trk));

    // reserved trackers go to their own class
    free_one(1);
    wait_rsps(8);
    expect_rsp(7, RspCreditGrant, 2, 1);
    free_one(2);
    wait_rsps(9);
    expect_rsp(8, RspCreditGrant, 4, 2);

    // class 1 rotates between its agents, then class 0 is served
    free_one(NumQos);
    wait_rsps(10);
    expect_rsp(9, RspCreditGrant, 3, 1);
    free_one(NumQos + 1);
    wait_rsps(11);
    expect_rsp(10, RspCreditGrant, 2, 1);
    free_one(NumQos + 2);
    wait_rsps(12);
    expect_rsp(11, RspCreditGrant, 1, 0);
    wait_allocs(6);

    // a reserved tracker with no waiter of its class returns to the free list
    count_then = rsp_log.size();
    free_one(3);
    step(30);
    if (rsp_log.size() != count_then) fail("reserved tracker granted with no waiter of its class");
    alloc_log.delete();
    send(make_req(6, ReqReadShared, 3));
    wait_allocs(1);
    if (int'(alloc_log[0].trk) != 3) fail($sformatf("class 3 took tracker %0d", alloc_log[0].trk));
    drain();
  endtask

  // a new request arriving as a tracker frees must not overtake the waiters
  task automatic test_no_overtake();
    $display("[%0d] case: waiters keep a freed tracker from new requests", cycle);
    start_full();
    resend_delay_max = 2;
    retry_one(2, ReqReadShared, 1);
    retry_one(3, ReqReadUnique, 3);

    // reserved tracker of the waiting class
    alloc_log.delete();
    free_one(1);
    send(make_req(5, ReqReadShared, 1));
    wait_rsps(4);
    expect_rsp(2, RspCreditGrant, 2, 1);
    expect_rsp(3, RspRetryAck, 5, 1);
    wait_allocs(1);
    if (int'(alloc_log[0].trk) != 1 || int'(alloc_log[0].flit.src) != 2)
      fail($sformatf("tracker %0d went to node %0d", alloc_log[0].trk, alloc_log[0].flit.src));

    // shared tracker while another class waits
    alloc_log.delete();
    free_one(NumQos + 7);
    send(make_req(6, ReqReadShared, 0));
    wait_rsps(6);
    expect_rsp(4, RspCreditGrant, 3, 3);
    expect_rsp(5, RspRetryAck, 6, 0);
    wait_allocs(1);
    if (int'(alloc_log[0].trk) != NumQos + 7 || int'(alloc_log[0].flit.src) != 3)
      fail($sformatf("tracker %0d went to node %0d", alloc_log[0].trk, alloc_log[0].flit.src));
    drain();
  endtask

  task automatic test_grantable();
    int shared_trk;
    longint freed_at;
    $display("[%0d] case: grant at trk_grantable, resend waits for the free", cycle);
    start_full();
    resend_delay_max = 3;
    retry_one(4, ReqReadUnique, 2);

    // grant while the tracker still waits for CompAck
    shared_trk = NumQos + 5;
    trk_grant_at[shared_trk] = cycle;
    wait_rsps(2);
    expect_rsp(1, RspCreditGrant, 4, 2);
    if (!trk_busy[shared_trk]) fail("grantable tracker freed too early");

    // the resend waits at the head and blocks the request behind it
    alloc_log.delete();
    step(8);
    send(make_req(6, ReqReadShared, 1));
    step(30);
    if (alloc_log.size() != 0) fail("resend allocated before its tracker was freed");
    if (rsp_log.size() != 2) fail("request behind a waiting resend was answered");
    free_one(shared_trk);
    step(1);
    freed_at = cycle;
    wait_allocs(1);
    if (int'(alloc_log[0].trk) != shared_trk) fail("resend took another tracker");
    // The free input is the tracker table's release register, so the resend
    // must take the tracker in the cycle the free is shown.
    if (alloc_log[0].at != freed_at + 1)
      fail($sformatf("resend allocated %0d cycles after the free", alloc_log[0].at - freed_at));
    wait_rsps(3);
    expect_rsp(2, RspRetryAck, 6, 1);
    drain();
  endtask

  task automatic test_grant_and_release();
    int reported;
    int freed;
    $display("[%0d] case: a grant and a release in the same cycle", cycle);
    start_full();
    resend_delay_min = 20;
    resend_delay_max = 30;
    retry_one(4, ReqReadUnique, 2);
    retry_one(5, ReqReadShared, 2);

    // one tracker turns grantable as another is released
    reported = NumQos + 2;
    freed = NumQos + 9;
    alloc_log.delete();
    trk_grant_at[reported] = cycle;
    free_one(freed);
    wait_rsps(4);
    expect_rsp(2, RspCreditGrant, 4, 2);
    expect_rsp(3, RspCreditGrant, 5, 2);
    if (rsp_log[3].at != rsp_log[2].at + 1)
      fail($sformatf("grants %0d cycles apart", rsp_log[3].at - rsp_log[2].at));

    // the first resend takes the freed tracker, the second waits for the other
    wait_allocs(1);
    if (int'(alloc_log[0].trk) != freed)
      fail($sformatf("first resend took tracker %0d, expected %0d", alloc_log[0].trk, freed));
    step(40);
    if (alloc_log.size() != 1) fail("second resend allocated before a shared tracker was free");
    free_one(reported);
    wait_allocs(2);
    if (int'(alloc_log[1].trk) != reported)
      fail($sformatf("second resend took tracker %0d, expected %0d", alloc_log[1].trk, reported));
    drain();
  endtask

  task automatic test_resend_early();
    int reported;
    int freed;
    longint freed_at;
    $display("[%0d] case: a resend ahead of any free tracker of its pool", cycle);
    start_full();
    resend_delay_max = 3;
    retry_one(3, ReqReadShared, 1);

    // the grant counts on a tracker that still waits for its CompAck
    reported = NumQos + 11;
    trk_grant_at[reported] = cycle;
    wait_rsps(2);
    expect_rsp(1, RspCreditGrant, 3, 1);

    // the resend waits at the head and holds back the request behind it
    alloc_log.delete();
    step(10);
    send(make_req(6, ReqReadShared, 0));
    step(20);
    if (alloc_log.size() != 0) fail("resend allocated while no shared tracker was free");
    if (rsp_log.size() != 2) fail("request behind a waiting resend was answered");

    // another shared tracker frees first and the resend takes it
    freed = NumQos + 1;
    free_one(freed);
    step(1);
    freed_at = cycle;
    wait_allocs(1);
    if (int'(alloc_log[0].trk) != freed || int'(alloc_log[0].flit.src) != 3)
      fail($sformatf("tracker %0d went to node %0d", alloc_log[0].trk, alloc_log[0].flit.src));
    if (alloc_log[0].at != freed_at + 1)
      fail($sformatf("resend allocated %0d cycles after the free", alloc_log[0].at - freed_at));

    // the grantable tracker is available again, so the next waiter is granted at once
    wait_rsps(4);
    expect_rsp(2, RspRetryAck, 6, 0);
    expect_rsp(3, RspCreditGrant, 6, 0);
    free_one(reported);
    wait_allocs(2);
    if (int'(alloc_log[1].trk) != reported)
      fail($sformatf("second resend took tracker %0d, expected %0d", alloc_log[1].trk, reported));
    drain();
  endtask

  task automatic test_no_retry_promised();
    req_flit_t flit;
    int granted_trk;
    int first_report;
    int second_report;
    $display("[%0d] case: a request that is never retried takes a promised tracker", cycle);
    start_full();
    resend_delay_min = 40;
    resend_delay_max = 50;
    retry_one(4, ReqReadUnique, 2);
    retry_one(6, ReqReadShared, 2);

    // the grant counts on a free tracker
    granted_trk = NumQos + 4;
    free_one(granted_trk);
    wait_rsps(3);
    expect_rsp(2, RspCreditGrant, 4, 2);

    // a request sent with allow_retry clear and no grant takes it first
    alloc_log.delete();
    flit = make_req(2, ReqReadShared, 0);
    flit.allow_retry = 1'b0;
    send(flit);
    wait_allocs(1);
    if (int'(alloc_log[0].trk) != granted_trk || int'(alloc_log[0].flit.src) != 2)
      fail($sformatf("tracker %0d went to node %0d", alloc_log[0].trk, alloc_log[0].flit.src));

    // the pool is over-promised, so one more grantable tracker makes no grant
    first_report = NumQos + 6;
    trk_grant_at[first_report] = cycle;
    step(20);
    if (rsp_log.size() != 3) fail("grant made from an over-promised pool");
    second_report = NumQos + 7;
    trk_grant_at[second_report] = cycle;
    wait_rsps(4);
    expect_rsp(3, RspCreditGrant, 6, 2);

    // the resend waits until a tracker of its pool frees
    step(60);
    if (alloc_log.size() != 1) fail("resend allocated while no shared tracker was free");
    free_one(first_report);
    wait_allocs(2);
    if (int'(alloc_log[1].trk) != first_report || int'(alloc_log[1].flit.src) != 4)
      fail($sformatf("tracker %0d went to node %0d", alloc_log[1].trk, alloc_log[1].flit.src));
    step(60);
    if (alloc_log.size() != 2) fail("second resend allocated while no shared tracker was free");
    free_one(second_report);
    wait_allocs(3);
    if (int'(alloc_log[2].trk) != second_report || int'(alloc_log[2].flit.src) != 6)
      fail($sformatf("tracker %0d went to node %0d", alloc_log[2].trk, alloc_log[2].flit.src));
    drain();
  endtask

  task automatic test_reserved_only_free();
    req_flit_t flit;
    $display("[%0d] case: a reserved tracker is the only free one", cycle);
    start_full();
    resend_delay_max = 2;

    // only its own class may take it
    alloc_log.delete();
    free_one(2);
    step(5);
    if (rsp_log.size() != 0) fail("reserved tracker granted with no waiter");
    send(make_req(5, ReqReadShared, 1));
    send(make_req(6, ReqReadShared, 2));
    wait_rsps(1);
    expect_rsp(0, RspRetryAck, 5, 1);
    wait_allocs(1);
    if (int'(alloc_log[0].trk) != 2 || int'(alloc_log[0].flit.src) != 6)
      fail($sformatf("tracker %0d went to node %0d", alloc_log[0].trk, alloc_log[0].flit.src));

    // a request of another class that is never retried leaves it to the grant
    retry_one(4, ReqReadUnique, 2);
    flit = make_req(2, ReqReadShared, 0);
    flit.allow_retry = 1'b0;
    send(flit);
    step(10);
    alloc_log.delete();
    free_one(2);
    wait_rsps(3);
    expect_rsp(2, RspCreditGrant, 4, 2);
    step(30);
    if (alloc_log.size() != 0)
      fail("allocated while only a reserved tracker of another class was free");

    // a shared tracker goes to the waiting request, then the resend behind it takes its own
    free_one(NumQos + 1);
    wait_allocs(2);
    if (int'(alloc_log[0].trk) != NumQos + 1 || int'(alloc_log[0].flit.src) != 2)
      fail($sformatf("tracker %0d went to node %0d", alloc_log[0].trk, alloc_log[0].flit.src));
    if (int'(alloc_log[1].trk) != 2 || int'(alloc_log[1].flit.src) != 4)
      fail($sformatf("tracker %0d went to node %0d", alloc_log[1].trk, alloc_log[1].flit.src));
    if (rsp_log.size() != 3) fail("shared tracker granted in the cycle a request took it");
    drain();
  endtask

  task automatic test_errors();
    req_flit_t flit;
    int seen_then[16];
    $display("[%0d] case: request checks", cycle);
    set_quiet();
    auto_free = 1'b1;
    for (int c = 0; c < 16; c++) seen_then[c] = err_seen[c];
    active_model = '1;
    active_model[3] = 1'b0;
    step(2);

    // wrong slice, undefined opcode, bad atomics, and I/O writes that are
    // carried
    flit = make_req(1, ReqReadShared, 0);
    flit.addr = line_in_slice((SliceId + 1) % NumSlices);
    send(flit);
    flit = make_req(1, ReqReadShared, 1);
    flit.op = req_op_e'(4'd12);
    send(flit);
    send(make_req(NumCaching, ReqWriteFull, 2));
    send(make_req(NumCaching, ReqWritePartial, 2));
    flit = make_req(NumCaching, ReqAtomic, 2);
    flit.asize = 1'b1;
    flit.offset = 6'd20;
    send(flit);
    flit = make_req(1, ReqAtomic, 2);
    flit.aop = atomic_op_e'(3'd7);
    flit.offset = 6'd8;
    send(flit);
    send(make_req(NumCaching, ReqWriteBack, 3));

    // an aligned atomic of each size is carried
    flit = make_req(NumCaching, ReqAtomic, 1);
    flit.aop = AtoSmax;
    flit.asize = 1'b1;
    flit.offset = 6'd56;
    send(flit);
    flit = make_req(2, ReqAtomic, 1);
    flit.aop = AtoCas;
    flit.offset = 6'd36;
    send(flit);

    // inactive agent, unknown node, resend with no grant
    send(make_req(3, ReqReadShared, 0));
    flit = make_req(1, ReqReadShared, 0);
    flit.src = node_t'(IoNode + 1);
    send(flit);
    flit = make_req(2, ReqReadUnique, 1);
    flit.allow_retry = 1'b0;
    send(flit);

    // a correct request is not flagged
    send(make_req(0, ReqReadShared, 0));
    drain();
    if (err_seen[ErrReqSlice] - seen_then[ErrReqSlice] != 1) fail("slice error count");
    if (err_seen[ErrReqOpcode] - seen_then[ErrReqOpcode] != 4) fail("opcode error count");
    if (err_seen[ErrReqAgent] - seen_then[ErrReqAgent] != 3) fail("agent error count");
    active_model = '1;
  endtask

  task automatic test_backpressure();
    $display("[%0d] case: RetryAck held by rsp_ready", cycle);
    start_full();
    ready_pct = 0;
    step(2);
    for (int i = 0; i < 3 * ReqBufDepth; i++)
      send(make_req(i % NumAgents, ReqReadShared, i % NumQos));
    step(60);
    if (rsp_log.size() != 0) fail("response taken while rsp_ready was low");
    if (send_q.size() == 0) fail("sender was not held back by credits");
    ready_pct = 100;
    wait_rsps(3 * ReqBufDepth);
    for (int i = 0; i < 3 * ReqBufDepth; i++) expect_rsp(i, RspRetryAck, i % NumAgents, i % NumQos);
    drain();
  endtask

  task automatic test_undefined_source();
    req_flit_t flit;
    int undefined;
    int freed;
    int agent_errors;
    $display("[%0d] case: a request from an undefined node waits for a tracker", cycle);
    start_full();
    resend_delay_max = 2;
    undefined = IoNode + 1;
    agent_errors = err_seen[ErrReqAgent];

    // queue the undefined node's request ahead of a caching agent's
    alloc_log.delete();
    flit = make_req(2, ReqReadShared, 3);
    flit.src = node_t'(undefined);
    send(flit);
    send(make_req(2, ReqReadShared, 3));
    step(40);
    if (rsp_log.size() != 0)
      fail($sformatf("%0d responses while the undefined node's request waited", rsp_log.size()));
    if (alloc_log.size() != 0) fail("allocated while all trackers were busy");

    // a freed shared tracker takes it with the agent error
    freed = NumQos + 5;
    free_one(freed);
    wait_allocs(1);
    checks++;
    if (int'(alloc_log[0].flit.src) != undefined || int'(alloc_log[0].trk) != freed ||
        alloc_log[0].err != ReqErrAgent)
      fail($sformatf(
           "tracker %0d went to node %0d with %s",
           alloc_log[0].trk,
           alloc_log[0].flit.src,
           alloc_log[0].err.name()
           ));

    // the caching agent behind it is retried as usual
    wait_rsps(1);
    expect_rsp(0, RspRetryAck, 2, 3);
    drain();
    if (err_seen[ErrReqAgent] - agent_errors != 1)
      fail($sformatf("%0d agent errors reported", err_seen[ErrReqAgent] - agent_errors));
  endtask

  // Both hops sit inside the credit loop, and the sender always has a
  // request ready, so every cycle must carry a flit once credits flow.
  task automatic test_link_rate();
    longint start_at;
    longint took;
    int retries_then;
    $display("[%0d] case: REQ link rate with two %0d-cycle hops", cycle, LinkHop);
    set_quiet();
    auto_free = 1'b1;
    life_min = 4;
    life_max = 20;
    link_hop = LinkHop;
    retries_then = retry_per_class.sum();
    for (int i = 0; i < RateWarmup + RateFlits + 4 * ReqBufDepth; i++)
      send(make_req(NumCaching, ReqReadOnce, i % NumQos));

    // time a window of flits after the warm-up
    port_flits = 0;
    while (port_flits < RateWarmup) step(1);
    start_at = cycle;
    while (port_flits < RateWarmup + RateFlits) step(1);
    took = cycle - start_at;
    $display("[%0d]   %0d flits in %0d cycles", cycle, RateFlits, took);
    checks++;
    if (took > RateFlits + RateSlack)
      fail($sformatf("REQ carried %0d flits in %0d cycles", RateFlits, took));
    if (send_q.size() == 0) fail("sender ran dry inside the window");
    if (retry_per_class.sum() != retries_then) fail("requests were retried in the link rate case");
    drain();
    link_hop = 0;
  endtask

  // Sweep the reserved grant across the arrival of a resend that uses an
  // earlier shared grant of the same agent and class.
  task automatic test_claim_race();
    int shared_trk;
    int under_then;
    int same_then;
    $display("[%0d] case: a shared resend meets the reserved grant of its class", cycle);
    under_then = claim_under_reserved;
    same_then  = claim_at_reserved_grant;
    shared_trk = NumQos + 2;
    for (int gap = 0; gap <= 12; gap++) begin
      start_full();
      resend_delay_min = 6;
      resend_delay_max = 6;
      retry_one(2, ReqReadShared, 1);
      retry_one(2, ReqReadUnique, 1);

      // grant a shared tracker, then the reserved one after the gap
      alloc_log.delete();
      free_one(shared_trk);
      wait_rsps(3);
      expect_rsp(2, RspCreditGrant, 2, 1);
      step(gap);
      free_one(1);
      wait_rsps(4);
      expect_rsp(3, RspCreditGrant, 2, 1);

      // each resend takes a tracker of the pool its grant counted on
      wait_allocs(2);
      checks++;
      if (int'(alloc_log[0].trk) != shared_trk || int'(alloc_log[1].trk) != 1)
        fail($sformatf(
             "gap %0d: resends took trackers %0d and %0d", gap, alloc_log[0].trk, alloc_log[1].trk
             ));
      if (alloc_log[0].err != ReqOk || alloc_log[1].err != ReqOk)
        fail($sformatf("gap %0d: a resend was refused", gap));
      drain();
    end
    $display("[%0d]   %0d shared claims under a reserved grant, %0d in the cycle of the grant",
             cycle, claim_under_reserved - under_then, claim_at_reserved_grant - same_then);
    if (claim_under_reserved == under_then) fail("no shared claim met a reserved grant");
    if (claim_at_reserved_grant == same_then)
      fail("no claim fell in the cycle of a reserved grant");
  endtask

  // ------------------------------------------------------------------
  // Random traffic
  // ------------------------------------------------------------------

  task automatic random_phase(input string name, input int cycles, input bit with_reset);
    int reset_at;
    $display("[%0d] phase: %s", cycle, name);
    gen_on = 1'b1;
    auto_free = 1'b1;
    reset_at = with_reset ? $urandom_range(cycles - 100, 100) : -1;
    for (int c = 0; c < cycles; c++) begin
      if (c == reset_at) begin
        $display("[%0d] reset in mid-traffic", cycle);
        do_reset($urandom_range(20, 1), 1'b1);
      end
      step(1);
    end
    drain();
    $display("[%0d] phase done: %0d errors so far", cycle, errors);
  endtask

  task automatic flood_phase();
    int start_alloc[NumQos];
    int start_retry[NumQos];
    int total;
    $display("[%0d] phase: every class floods", cycle);
    set_quiet();
    gen_on = 1'b1;
    fresh_only = 1'b1;
    auto_free = 1'b1;
    life_min = 200;
    life_max = 600;
    grantable_pct = 60;
    ready_pct = 90;
    resend_delay_max = 10;
    for (int k = 0; k < NumQos; k++) begin
      start_alloc[k] = alloc_per_class[k];
      start_retry[k] = retry_per_class[k];
    end
    step(6000);

    // every tracker turns over at least once per longest life
    total = 0;
    for (int k = 0; k < NumQos; k++) total += alloc_per_class[k] - start_alloc[k];
    $display("[%0d]   %0d allocations in the window", cycle, total);
    if (total < NumTrk * 6000 / life_max) fail($sformatf("only %0d allocations", total));

    // count inside the flood window, before the drain
    for (int k = 0; k < NumQos; k++) begin
      $display("[%0d]   class %0d: %0d allocated, %0d retried", cycle, k,
               alloc_per_class[k] - start_alloc[k], retry_per_class[k] - start_retry[k]);
      if (retry_per_class[k] - start_retry[k] == 0) fail($sformatf("class %0d never retried", k));
      if (alloc_per_class[k] - start_alloc[k] < 10) fail($sformatf("class %0d starved", k));
    end
    drain();
  endtask

  // ------------------------------------------------------------------
  // Main
  // ------------------------------------------------------------------

  initial begin
    // give the asynchronous reset a falling edge before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    init_busy = 1'b1;
    req_valid = 1'b0;
    req_flit = '0;
    trk_free_valid = '0;
    trk_free = '0;
    trk_grantable_valid = 1'b0;
    trk_grantable = '0;
    rsp_ready = 1'b0;
    active_model = '1;
    active = '1;
    for (int a = 0; a < NumAgents; a++) next_txn[a] = txn_t'($urandom);
    set_quiet();
    $display("[0] ingress unit test, %s build, %0d trackers, %0d classes", BuildName, NumTrk,
             NumQos);

    $display("[%0d] case: credits after the initialization sweep", cycle);
    do_reset(30, 1'b0);
    test_fill_and_retry();
    test_grant_order();
    test_no_overtake();
    test_grantable();
    test_grant_and_release();
    test_resend_early();
    test_no_retry_promised();
    test_reserved_only_free();
    test_errors();
    test_resend_without_grant();
    test_backpressure();
    test_undefined_source();
    test_link_rate();
    test_claim_race();

    set_quiet();
    send_pct = 70;
    ready_pct = 80;
    life_min = 5;
    life_max = 80;
    grantable_pct = 50;
    err_pct = 6;
    active_flip_pct = 2;
    random_phase("random traffic", 8000, 1'b0);
    fill_trackers();
    drain();

    ready_pct = 50;
    life_min  = 30;
    life_max  = 200;
    random_phase("random traffic with reset", 8000, 1'b1);
    fill_trackers();
    drain();

    flood_phase();
    set_quiet();
    fill_trackers();
    drain();

    // every fault kind was injected at random
    for (int k = 0; k < 7; k++) begin
      if (injected[k] == 0) fail($sformatf("fault kind %0d never injected", k));
    end
    $display("[%0d] grants: %0d shared, %0d reserved, %0d grantable reports", cycle, grant_shared,
             grant_reserved, grantable_sent);
    if (grant_shared == 0 || grant_reserved == 0) fail("a grant kind was never exercised");
    $display("[%0d] cycles with two trackers freed: %0d", cycle, two_frees);
    if (two_frees == 0) fail("two trackers were never freed in one cycle");
    $display("[%0d] %0d checks, %0d errors", cycle, checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

  // stop a hung run
  initial begin
    wait (cycle > Watchdog);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired");
  end

endmodule
