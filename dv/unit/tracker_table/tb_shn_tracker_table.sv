// Tracker table testbench
module tb_shn_tracker_table;
  import shn_pkg::*;
  import shn_cfg_pkg::*;

  localparam int PhaseCycles = 15_000;
  localparam int DrainCycles = 20_000;
  localparam longint Watchdog = 300_000;
  localparam int TxnBound = 4_000;
  localparam int HzLatency = 2;
  localparam int LookupLatency = 5;
  localparam int ErrLatency = 3;

  typedef enum int {
    ScMem,
    ScSnpMem,
    ScFwd,
    ScFwdMiss,
    ScEvict,
    ScWbPost,
    ScWbDrop,
    ScFwdRepair,
    ScFwdData,
    ScSnp2,
    ScCleanUnique,
    ScWrite,
    ScReqErr,
    NumScenarios
  } scenario_e;

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic alloc_valid;
  alloc_t alloc;
  logic alloc_spec_taken;
  trk_t alloc_spec_trk;
  logic hz_res_valid;
  trk_t hz_res_trk;
  logic hz_res_chained;
  logic wake_valid;
  trk_t wake_trk;
  logic [NumTrk-1:0] hz_waiting;
  logic [NumRelease-1:0] release_valid;
  trk_t [NumRelease-1:0] release_trk;
  logic post_valid;
  trk_t post_trk;
  logic comp_valid;
  trk_t comp_trk;
  logic trk_grantable_valid;
  trk_t trk_grantable;
  logic replay_valid;
  alloc_t replay;
  logic replay_repair;
  logic replay_ready;
  logic dec_valid;
  sf_dec_t dec;
  logic job_valid;
  snp_job_t job;
  logic job_ready;
  logic snp_done_valid;
  snp_done_t snp_done;
  logic rd_req_valid;
  rd_req_t rd_req;
  logic rd_req_ready;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_req_ready;
  logic rd_done_valid;
  rd_done_t rd_done;
  logic wr_posted_valid;
  slot_t wr_posted;
  logic rd_take_valid;
  trk_t rd_take_trk;
  logic rd_arrive_valid;
  trk_t rd_arrive_trk;
  logic hdr_req_valid;
  trk_t hdr_req_trk;
  r_hdr_t hdr;
  logic [RspInLanes-1:0] compack_valid;
  trk_t [RspInLanes-1:0] compack_trk;
  logic wdata_valid;
  trk_t wdata_trk;
  logic [NumTrk-1:0] ack_exp;
  logic [NumTrk-1:0] wdata_exp;
  logic [NumTrk-1:0] opnd_exp;
  logic opnd_req_valid;
  trk_t opnd_req_trk;
  logic exec_valid;
  trk_t exec_trk;
  logic exec_discard;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic rsp_ready;
  logic dat_valid;
  dat_slot_req_t dat;
  logic dat_ready;
  logic buf_clr_valid;
  slot_t buf_clr_slot;
  logic err_valid;
  err_evt_t err;

  shn_tracker_table #(
      .SliceId(0)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .alloc_valid_i        (alloc_valid),
      .alloc_i              (alloc),
      .alloc_spec_taken_i   (alloc_spec_taken),
      .alloc_spec_trk_i     (alloc_spec_trk),
      .hz_res_valid_i       (hz_res_valid),
      .hz_res_trk_i         (hz_res_trk),
      .hz_res_chained_i     (hz_res_chained),
      .hz_rereport_valid_i  (1'b0),
      .hz_rereport_trk_i    ('0),
      .wake_valid_i         (wake_valid),
      .wake_trk_i           (wake_trk),
      .hz_waiting_i         (hz_waiting),
      .release_valid_o      (release_valid),
      .release_trk_o        (release_trk),
      .post_valid_o         (post_valid),
      .post_trk_o           (post_trk),
      .comp_valid_o         (comp_valid),
      .comp_trk_o           (comp_trk),
      .post_hold_i          ('0),
      .comp_hold_i          ('0),
      .release_hold_i       ('0),
      .trk_grantable_valid_o(trk_grantable_valid),
      .trk_grantable_o      (trk_grantable),
      .replay_valid_o       (replay_valid),
      .replay_o             (replay),
      .replay_repair_o      (replay_repair),
      .replay_ready_i       (replay_ready),
      .dec_valid_i          (dec_valid),
      .dec_i                (dec),
      .evict_free_i         (1'b1),
      .job_valid_o          (job_valid),
      .job_o                (job),
      .job_ready_i          (job_ready),
      .snp_done_valid_i     (snp_done_valid),
      .snp_done_i           (snp_done),
      .rd_req_valid_o       (rd_req_valid),
      .rd_req_o             (rd_req),
      .rd_req_ready_i       (rd_req_ready),
      .wr_req_valid_o       (wr_req_valid),
      .wr_req_o             (wr_req),
      .wr_req_ready_i       (wr_req_ready),
      .rd_done_valid_i      (rd_done_valid),
      .rd_done_i            (rd_done),
      .wr_posted_valid_i    (wr_posted_valid),
      .wr_posted_i          (wr_posted),
      .rd_take_valid_i      (rd_take_valid),
      .rd_take_trk_i        (rd_take_trk),
      .hdr_req_valid_i      (hdr_req_valid),
      .hdr_req_trk_i        (hdr_req_trk),
      .hdr_o                (hdr),
      .compack_valid_i      (compack_valid),
      .compack_trk_i        (compack_trk),
      .wdata_valid_i        (wdata_valid),
      .wdata_trk_i          (wdata_trk),
      .ack_exp_o            (ack_exp),
      .wdata_exp_o          (wdata_exp),
      .opnd_exp_o           (opnd_exp),
      .opnd_req_valid_o     (opnd_req_valid),
      .opnd_req_trk_o       (opnd_req_trk),
      .opnd_req_ready_i     (1'b1),
      .exec_valid_o         (exec_valid),
      .exec_trk_o           (exec_trk),
      .exec_discard_o       (exec_discard),
      .exec_ready_i         (1'b1),
      .alu_done_valid_i     (1'b0),
      .alu_done_trk_i       ('0),
      .rsp_valid_o          (rsp_valid),
      .rsp_o                (rsp),
      .rsp_ready_i          (rsp_ready),
      .dat_valid_o          (dat_valid),
      .dat_o                (dat),
      .dat_ready_i          (dat_ready),
      .buf_clr_valid_o      (buf_clr_valid),
      .buf_clr_slot_o       (buf_clr_slot),
      .err_valid_o          (err_valid),
      .err_o                (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------

  // One record per tracker, written from the decision rules: what the
  // lookup owes, which message answers the requester, and what must be in
  // before the tracker may be released.
  typedef struct {
    bit        busy;
    int        scenario;
    req_flit_t req;
    longint    alloc_at;
    bit        head;
    bit        lookup_pending;
    bit        decided;
    sf_dec_t   dec;
    bit        req_err;
    int        jobs_owed;
    int        jobs_out;
    int        dones;
    bit        done_in;
    bit        slot_data;
    bit        wr_owed;
    bit        repair_owed;
    bit        repair_pending;
    bit        repair_done;
    bit        rd_owed;
    bit        rd_out;
    bit        rd_in;
    bit        rd_err;
    bit        bypass_offered;
    bit        arrive_grant;
    bit        datareq_sent;
    bit        wdata_in;
    bit        wr_taken;
    bit        posted;
    bit        final_sent;
    bit        ack_in;
    bit        grantable;
  } trk_model_t;

  typedef struct {
    trk_t   trk;
    longint due;
    bit     flag;
    bit     flag2;
  } event_t;

  typedef struct {
    trk_t   trk;
    line_t  addr;
    longint due;
  } err_expect_t;

  trk_model_t model[NumTrk];
  longint released_at[NumTrk];
  longint ack_release_at[NumTrk];
  bit only_ack[NumTrk];

  // pending inputs, each port one event a cycle
  event_t hz_q[$];
  event_t wake_q[$];
  event_t spec_q[$];
  event_t dec_q[$];
  event_t done_q[$];
  event_t mem_q[$];
  event_t posted_q[$];
  event_t ack_q[$];
  event_t wdata_q[$];
  err_expect_t err_q[$];

  // the memory read whose header was asked last cycle
  bit hdr_asked;
  trk_t hdr_asked_trk;
  bit taken;
  trk_t taken_trk;
  bit rd_done_next;
  rd_done_t rd_done_pending;

  int errors = 0;
  longint cycle = 0;
  longint checks = 0;
  bit traffic_on;

  int alloc_pct;
  int late_wake_pct;
  int seen_late_wake;
  int ready_pct;
  int chain_pct;
  int retry_pct;
  int spec_pct;
  int rerr_pct;
  int bypass_pct;
  int delay_max;
  int scenario_weight[NumScenarios];

  int seen_scenario[NumScenarios];
  int seen_chained;
  int seen_retry;
  int seen_spec;
  int seen_bypass;
  int seen_arrive_grant;
  int seen_rd_port;
  int seen_job_port;
  int seen_early_ack;
  int seen_rerr;
  int seen_releases;
  int seen_two_acks;
  int seen_two_releases;
  int seen_ack_release;
  int seen_realloc;
  int seen_repair;
  int seen_second_job;
  int seen_fwd_err;

  `include "shn_tb_fail.svh"

  function automatic bit chance(input int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic longint later();
    return cycle + $urandom_range(1, delay_max);
  endfunction

  function automatic bit ack_owed(input trk_t t);
    return is_caching(model[t].req.src) &&
        model[t].req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique};
  endfunction

  function automatic bit is_write(input trk_t t);
    return !model[t].req_err
        && model[t].req.op inside {ReqWriteBack, ReqWriteFull, ReqWritePartial};
  endfunction

  function automatic bit data_answer(input trk_t t);
    return model[t].req.op inside {ReqReadShared, ReqReadUnique, ReqReadOnce};
  endfunction

  // every job, read, post and second pass owed is done
  function automatic bit settled(input trk_t t);
    return (model[t].decided || model[t].req_err) && model[t].done_in
        && (!model[t].rd_owed || model[t].rd_in) && (!model[t].wr_owed || model[t].posted)
        && (!is_write(t) || model[t].wdata_in) && (!model[t].repair_owed || model[t].repair_done);
  endfunction

  function automatic cstate_e answer_state(input trk_t t);
    return model[t].req_err ? CsI : model[t].dec.grant;
  endfunction

  // Take the first event that is due
  function automatic bit pop_due(ref event_t queue[$], output event_t e);
    for (int i = 0; i < queue.size(); i++) begin
      if (queue[i].due <= cycle) begin
        e = queue[i];
        queue.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic scenario_e pick_scenario();
    int total;
    int pick;
    total = 0;
    for (int s = 0; s < NumScenarios; s++) total += scenario_weight[s];
    pick = $urandom_range(total - 1);
    for (int s = 0; s < NumScenarios; s++) begin
      if (pick < scenario_weight[s]) return scenario_e'(s);
      pick -= scenario_weight[s];
    end
    return ScMem;
  endfunction

  // The decision a filter lookup makes for the scenario drawn at allocation
  function automatic sf_dec_t make_decision(input trk_t t);
    sf_dec_t d;
    req_op_e op;
    op = model[t].req.op;
    d = '0;
    d.trk = t;
    d.grant = CsI;
    d.job.htxn = trk_htxn(t);
    d.job.addr = model[t].req.addr;
    d.job.requester = model[t].req.src;
    d.job.req_txn = model[t].req.txn;
    unique case (model[t].scenario)
      ScMem: begin
        d.state = chance(50) ? SfI : SfS;
        d.mem_read = 1'b1;
        d.ar_pushed = chance(50);
        d.send_data = 1'b1;
        if (op == ReqReadOnce) d.grant = CsI;
        else if (op == ReqReadShared && d.state == SfS) d.grant = CsS;
        else d.grant = CsE;
      end
      ScSnpMem: begin
        d.state = SfS;
        d.mem_read = 1'b1;
        d.ar_pushed = chance(50);
        d.snp_wait = 1'b1;
        d.snp_pushed = chance(50);
        d.job.shr_valid = 1'b1;
        d.job.sharers = shr_t'({$urandom, $urandom});
        d.send_data = 1'b1;
        d.grant = CsE;
      end
      ScFwd, ScFwdMiss, ScFwdRepair, ScFwdData: begin
        d.state = (model[t].scenario == ScFwd || model[t].scenario == ScFwdMiss || chance(50)) ?
            SfE : SfO;
        d.snp_wait = 1'b1;
        d.snp_pushed = chance(50);
        d.job.own_valid = 1'b1;
        d.job.has_owner = 1'b1;
        d.job.owner = agent_t'($urandom_range(NumCaching - 1));
        d.fwd = 1'b1;
        d.send_data = 1'b1;
        if (op == ReqReadShared) begin
          d.job.own_op = SnpSharedFwd;
          d.grant = CsS;
        end else if (op == ReqReadUnique) begin
          d.job.own_op = SnpUniqueFwd;
          d.grant = CsE;
        end else begin
          d.job.own_op = SnpOnceFwd;
          d.grant = CsI;
        end
      end
      ScSnp2: begin
        d.state = SfO;
        d.snp_wait = 1'b1;
        d.snp_pushed = chance(50);
        d.job.has_owner = 1'b1;
        d.job.owner = agent_t'($urandom_range(NumCaching - 1));
        d.job.shr_valid = 1'b1;
        d.job.sharers = shr_t'({$urandom, $urandom});
        d.snp2 = 1'b1;
        d.snp2_op = SnpUniqueFwd;
        d.fwd = 1'b1;
        d.send_data = 1'b1;
        d.grant = CsE;
      end
      ScCleanUnique: begin
        d.state = SfS;
        d.snp_wait = 1'b1;
        d.snp_pushed = chance(50);
        d.job.shr_valid = 1'b1;
        d.job.sharers = shr_t'({$urandom, $urandom});
        d.grant = CsM;
      end
      ScWrite: begin
        d.state = chance(50) ? SfI : SfS;
        d.snp_wait = d.state == SfS;
        d.snp_pushed = chance(50);
        d.job.shr_valid = d.snp_wait;
        d.job.sharers = d.snp_wait ? shr_t'({$urandom, $urandom}) : '0;
        d.wb_post = 1'b1;
      end
      ScWbPost: begin
        d.state   = SfE;
        d.wb_post = 1'b1;
      end
      default: begin
        d.state = SfS;
      end
    endcase
    return d;
  endfunction

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------

  task automatic start_txn(input trk_t t);
    scenario_e s;
    req_flit_t req;
    s = pick_scenario();
    req = '0;
    req.src = node_t'($urandom_range(NumCaching - 1));
    req.tgt = home_node(0);
    req.txn = txn_t'($urandom);
    req.addr = line_t'({$urandom, $urandom});
    req.qos = qos_t'($urandom);
    unique case (s)
      ScMem: begin
        unique case ($urandom_range(
            2
        ))
          0: req.op = ReqReadShared;
          1: req.op = ReqReadUnique;
          default: req.op = ReqReadOnce;
        endcase
      end
      ScSnpMem: req.op = ReqReadUnique;
      ScFwd: begin
        unique case ($urandom_range(
            2
        ))
          0: req.op = ReqReadShared;
          1: req.op = ReqReadUnique;
          default: req.op = ReqReadOnce;
        endcase
      end
      ScFwdMiss: req.op = ReqReadUnique;
      ScFwdRepair: req.op = chance(50) ? ReqReadShared : ReqReadOnce;
      ScFwdData: begin
        unique case ($urandom_range(
            2
        ))
          0: req.op = ReqReadShared;
          1: req.op = ReqReadUnique;
          default: req.op = ReqReadOnce;
        endcase
      end
      ScSnp2: req.op = ReqReadUnique;
      ScCleanUnique: req.op = ReqCleanUnique;
      ScWrite: begin
        req.op = chance(50) ? ReqWriteFull : ReqWritePartial;
        if (chance(50)) req.src = node_t'(IoNode);
      end
      ScReqErr: req.op = req_op_e'($urandom_range(int'(ReqWritePartial)));
      ScEvict: req.op = ReqEvict;
      default: req.op = ReqWriteBack;
    endcase
    model[t] = '{busy: 1'b1, scenario: s, req: req, alloc_at: cycle, default: '0};
    model[t].req_err = s == ScReqErr;
    model[t].done_in = 1'b1;
    model[t].wr_owed = s inside {ScWbPost, ScWrite};
    alloc_valid = 1'b1;
    alloc = '{
        trk: t,
        req: req,
        err: model[t].req_err ? req_err_e'($urandom_range(1, 3)) : ReqOk
    };
    seen_scenario[s]++;

    // The hazard unit and the filter pipeline ignore a request with an error.
    if (model[t].req_err) return;

    // hazard result, possibly chained and woken later
    hz_q.push_back('{trk: t, due: cycle + $urandom_range(1, HzLatency), flag: chance(chain_pct),
                   flag2: 1'b0});

    // speculative lookup taken in the next cycle
    if (chance(spec_pct)) spec_q.push_back('{trk: t, due: cycle + 1, flag: 1'b0, flag2: 1'b0});
  endtask

  task automatic drive_inputs();
    event_t e;

    // releases reported by the register, before this cycle's arrivals
    take_releases();

    // allocate any idle tracker, even one released in this cycle
    alloc_valid = 1'b0;
    alloc = '0;
    if (traffic_on && chance(alloc_pct)) begin
      int start;
      start = $urandom_range(NumTrk - 1);
      for (int i = 0; i < NumTrk; i++) begin
        int t;
        t = (start + i) % NumTrk;
        if (!model[t].busy) begin
          if (released_at[t] == cycle) seen_realloc++;
          start_txn(trk_t'(t));
          break;
        end
      end
    end

    alloc_spec_taken = 1'b0;
    alloc_spec_trk   = '0;
    if (pop_due(spec_q, e)) begin
      alloc_spec_taken = 1'b1;
      alloc_spec_trk = e.trk;
      model[e.trk].lookup_pending = 1'b1;
      dec_q.push_back('{trk: e.trk, due: cycle + LookupLatency, flag: 1'b1, flag2: 1'b0});
      seen_spec++;
    end

    hz_res_valid = 1'b0;
    hz_res_trk = '0;
    hz_res_chained = 1'b0;
    if (pop_due(hz_q, e)) begin
      hz_res_valid = 1'b1;
      hz_res_trk = e.trk;
      hz_res_chained = e.flag;
      model[e.trk].head = !e.flag;
      if (e.flag) begin
        wake_q.push_back('{trk: e.trk, due: later() + 20, flag: 1'b0, flag2: 1'b0});
        seen_chained++;
      end
    end

    wake_valid = 1'b0;
    wake_trk   = '0;
    if (pop_due(wake_q, e)) begin
      wake_valid = 1'b1;
      wake_trk = e.trk;
      model[e.trk].head = 1'b1;
    end else if (alloc_valid && released_at[alloc.trk] == cycle && chance(late_wake_pct)) begin
      // Send a wake owed to the tracker released in this cycle, which the
      // new request on the same tracker must ignore
      wake_valid = 1'b1;
      wake_trk   = alloc.trk;
      seen_late_wake++;
    end

    dec_valid = 1'b0;
    dec = '0;
    if (pop_due(dec_q, e)) begin
      trk_t t;
      t = e.trk;
      dec_valid = 1'b1;
      model[t].lookup_pending = 1'b0;

      // A speculative lookup of a chained tracker is cancelled, and any
      // lookup may be retried.
      if (e.flag2 && !chance(retry_pct)) begin
        dec = '0;
        dec.trk = t;
        model[t].repair_pending = 1'b0;
        model[t].repair_done = 1'b1;
        seen_repair++;
      end else if (e.flag2) begin
        dec = '0;
        dec.trk = t;
        dec.retry = 1'b1;
        model[t].repair_pending = 1'b0;
        seen_retry++;
      end else if ((e.flag && !model[t].head) || chance(retry_pct)) begin
        dec = '0;
        dec.trk = t;
        dec.retry = 1'b1;
        seen_retry++;
      end else begin
        dec = make_decision(t);
        model[t].decided = 1'b1;
        model[t].dec = dec;
        model[t].rd_owed = dec.mem_read;
        model[t].rd_out = dec.mem_read && dec.ar_pushed;
        model[t].jobs_owed = int'(dec.snp_wait) + int'(dec.snp2);
        model[t].jobs_out = int'(dec.snp_wait && dec.snp_pushed);
        model[t].done_in = model[t].jobs_owed == 0;
        if (model[t].rd_out) mem_q.push_back('{trk: t, due: later(), flag: 1'b0, flag2: 1'b0});
        if (model[t].jobs_out > 0)
          done_q.push_back('{trk: t, due: later(), flag: 1'b0, flag2: 1'b0});

        // the requester of a forwarded line may acknowledge before the owner's response arrives
        if ((model[t].scenario == ScFwd || model[t].scenario == ScSnp2) && ack_owed(
                t
            ) && chance(
                30
            )) begin
          ack_q.push_back('{trk: t, due: later(), flag: 1'b1, flag2: 1'b0});
          seen_early_ack++;
        end
      end
    end

    snp_done_valid = 1'b0;
    snp_done = '0;
    if (pop_due(done_q, e)) begin
      trk_t t;
      t = e.trk;
      model[t].dones++;
      model[t].done_in = model[t].dones == model[t].jobs_owed;
      snp_done_valid = 1'b1;
      snp_done.htxn = trk_htxn(t);
      snp_done.fwd = 1'b0;
      snp_done.data = 1'b0;
      snp_done.dirty = 1'b0;

      // settle the forwarding snoop by its outcome
      if (model[t].done_in && model[t].dec.fwd) begin
        unique case (model[t].scenario)
          ScFwd, ScSnp2: begin
            snp_done.fwd = 1'b1;
            model[t].final_sent = 1'b1;
            if (ack_owed(t) && !model[t].ack_in && !ack_pending(t))
              ack_q.push_back('{trk: t, due: later(), flag: 1'b0, flag2: 1'b0});
          end
          ScFwdData: begin
            snp_done.data = 1'b1;
            snp_done.dirty = chance(50);
            model[t].slot_data = 1'b1;
            model[t].wr_owed = 1'b1;
          end
          default: begin
            model[t].rd_owed = 1'b1;
            model[t].repair_owed = model[t].scenario == ScFwdRepair;
          end
        endcase
      end
    end

    // memory data: take it into the R register, announce it and ask for the
    // header in the next cycle, then report the read done
    rd_take_valid = 1'b0;
    rd_take_trk = '0;
    rd_arrive_valid = 1'b0;
    rd_arrive_trk = '0;
    hdr_req_valid = 1'b0;
    hdr_req_trk = '0;
    rd_done_valid = 1'b0;
    rd_done = '0;
    if (rd_done_next) begin
      rd_done_valid = 1'b1;
      rd_done = rd_done_pending;
      rd_done_next = 1'b0;
    end else if (taken) begin
      hdr_req_valid = 1'b1;
      hdr_req_trk = taken_trk;
      rd_arrive_valid = 1'b1;
      rd_arrive_trk = taken_trk;
      taken = 1'b0;
    end else if (!hdr_asked && pop_due(mem_q, e)) begin
      rd_take_valid = 1'b1;
      rd_take_trk = e.trk;
      taken = 1'b1;
      taken_trk = e.trk;
    end

    wr_posted_valid = 1'b0;
    wr_posted = '0;
    if (pop_due(posted_q, e)) begin
      wr_posted_valid = 1'b1;
      wr_posted = trk_slot(e.trk);
      model[e.trk].posted = 1'b1;
    end

    // one CompAck a lane
    compack_valid = '0;
    compack_trk   = '0;
    for (int l = 0; l < RspInLanes; l++) begin
      if (pop_due(ack_q, e)) begin
        compack_valid[l] = 1'b1;
        compack_trk[l]   = e.trk;
      end
    end
    if (&compack_valid) seen_two_acks++;

    wdata_valid = 1'b0;
    wdata_trk   = '0;
    if (pop_due(wdata_q, e)) begin
      wdata_valid = 1'b1;
      wdata_trk   = e.trk;
    end

    replay_ready = chance(ready_pct);
    job_ready = chance(ready_pct);
    rd_req_ready = chance(ready_pct);
    wr_req_ready = chance(ready_pct);
    rsp_ready = chance(ready_pct);
    dat_ready = chance(ready_pct);
  endtask

  function automatic bit ack_pending(input trk_t t);
    foreach (ack_q[i]) if (ack_q[i].trk == t) return 1'b1;
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------

  task automatic take_outputs();
    checks++;

    // data buffer clear at allocation
    if (buf_clr_valid != alloc_valid || (alloc_valid && buf_clr_slot != trk_slot(alloc.trk)))
      fail("slot clear does not follow allocation");

    // expectation flags against the model, before this cycle's arrivals
    for (int t = 0; t < NumTrk; t++) begin
      bit exp_wdata;
      exp_wdata = model[t].busy && is_write(trk_t'(t)) && model[t].datareq_sent &&
          !model[t].wdata_in;
      if (ack_exp[t] && !(model[t].busy && ack_owed(trk_t'(t)) && !model[t].ack_in))
        fail($sformatf("ack_exp of tracker %0d high with no CompAck owed", t));
      if (exp_wdata != wdata_exp[t])
        fail($sformatf("wdata_exp of tracker %0d is %0d, expected %0d", t, wdata_exp[t], exp_wdata
             ));
    end

    // A CompAck to a tracker that owes nothing else must release it in
    // the next cycle, because the tracker hold of a streaming read sets its
    // rate.
    for (int l = 0; l < RspInLanes; l++) begin
      if (compack_valid[l]) begin
        trk_t t;
        t = compack_trk[l];
        if (!ack_exp[t]) fail($sformatf("CompAck for tracker %0d not expected", t));
        if (only_ack[t]) ack_release_at[t] = cycle;
        model[t].ack_in = 1'b1;
      end
    end
    if (wdata_valid) begin
      if (!wdata_exp[wdata_trk])
        fail($sformatf("WriteData for tracker %0d not expected", wdata_trk));
      model[wdata_trk].wdata_in = 1'b1;
    end
    if (opnd_exp != '0 || opnd_req_valid || exec_valid)
      fail("atomic port active without an Atomic");

    // replay
    if (replay_valid) begin
      trk_t t;
      t = replay.trk;
      checks++;
      if (!model[t].busy || model[t].req_err || !model[t].head || model[t].lookup_pending
          || (model[t].decided && !(model[t].repair_owed && !model[t].repair_done)))
        fail($sformatf(
             "replay of tracker %0d, head %0d pending %0d decided %0d",
             t,
             model[t].head,
             model[t].lookup_pending,
             model[t].decided
             ));
      if (replay.req != model[t].req || replay.err != ReqOk || replay_repair != model[t].decided)
        fail($sformatf("replay of tracker %0d carries another request", t));
      if (replay_ready) begin
        model[t].lookup_pending = 1'b1;
        model[t].repair_pending = model[t].decided;
        dec_q.push_back('{trk: t, due: cycle + LookupLatency, flag: 1'b0,
                        flag2: model[t].decided});
      end
    end

    // snoop job
    if (job_valid) begin
      trk_t t;
      t = trk_t'(job.htxn);
      checks++;
      if (job.htxn != trk_htxn(
              t
          ) || !model[t].busy || !model[t].decided || model[t].jobs_out != model[t].dones ||
              model[t].jobs_out >= model[t].jobs_owed) begin
        fail($sformatf("snoop job for %h with none owed", job.htxn));
      end else begin
        snp_job_t exp_job;
        exp_job = model[t].dec.job;

        // the second job goes to the owner alone
        if (model[t].jobs_out == 1) begin
          exp_job.own_valid = 1'b1;
          exp_job.own_op = model[t].dec.snp2_op;
          exp_job.shr_valid = 1'b0;
        end
        if (job != exp_job)
          fail($sformatf("snoop job %0d of tracker %0d differs", model[t].jobs_out, t));
        if (job_ready) begin
          if (model[t].jobs_out == 1) seen_second_job++;
          model[t].jobs_out++;
          done_q.push_back('{trk: t, due: later(), flag: 1'b0, flag2: 1'b0});
          seen_job_port++;
        end
      end
    end

    // memory read
    if (rd_req_valid) begin
      trk_t t;
      t = rd_req.trk;
      checks++;
      if (!model[t].busy || !model[t].rd_owed || model[t].rd_out) begin
        fail($sformatf("memory read of tracker %0d with none owed", t));
      end else begin
        if (rd_req.addr != model[t].req.addr)
          fail($sformatf("memory read of tracker %0d to %h", t, rd_req.addr));
        if (rd_req_ready) begin
          model[t].rd_out = 1'b1;
          mem_q.push_back('{trk: t, due: later(), flag: 1'b0, flag2: 1'b0});
          seen_rd_port++;

          // an owner recorded in O lost its line
          if (model[t].dec.fwd && model[t].dec.state == SfO) begin
            err_q.push_back('{trk: t, addr: model[t].req.addr, due: cycle + ErrLatency});
            seen_fwd_err++;
          end
        end
      end
    end

    // header of the memory read asked last cycle
    if (hdr_asked) begin
      trk_t t;
      bit   bypass;
      t = hdr_asked_trk;
      checks++;
      if (hdr.hdr.op != DatCompData || hdr.hdr.src != home_node(
              0
          ) || hdr.hdr.tgt != model[t].req.src || hdr.hdr.txn != model[t].req.txn || hdr.hdr.dbid !=
              txn_t'(t) || hdr.hdr.state != model[t].dec.grant || hdr.hdr.dirty || hdr.hdr.err)
        fail($sformatf("CompData header of tracker %0d is %p", t, hdr.hdr));
      if (hdr.bypass_ok && model[t].dec.snp_wait && !model[t].done_in)
        fail($sformatf("bypass allowed for tracker %0d before its snoops are done", t));
      if (model[t].arrive_grant && !hdr.bypass_ok)
        fail($sformatf("tracker %0d reported grantable at its memory data without bypass_ok", t));
      bypass = hdr.bypass_ok && chance(bypass_pct);
      model[t].bypass_offered = hdr.bypass_ok;
      rd_done_next = 1'b1;
      rd_done_pending = '{trk: t, err: chance(rerr_pct), bypassed: bypass};
    end
    hdr_asked = hdr_req_valid;
    hdr_asked_trk = hdr_req_trk;

    if (rd_done_valid) begin
      trk_t t;
      t = rd_done.trk;
      model[t].rd_in = 1'b1;
      model[t].rd_err = rd_done.err;
      if (rd_done.err) seen_rerr++;
      if (rd_done.bypassed) begin
        model[t].final_sent = 1'b1;
        seen_bypass++;
        if (ack_owed(t)) ack_q.push_back('{trk: t, due: later(), flag: 1'b0, flag2: 1'b0});
      end
    end

    // memory write
    checks++;
    if (post_valid != (wr_req_valid && wr_req_ready)
        || (post_valid && post_trk != trk_t'(wr_req.slot)))
      fail("post event does not follow the write port");
    if (wr_req_valid) begin
      trk_t t;
      t = trk_t'(wr_req.slot);
      checks++;
      if (int'(wr_req.slot) >= NumTrk || !model[t].busy || !model[t].wr_owed || model[t].wr_taken
          || !model[t].decided || !model[t].done_in || (is_write(
              t
          ) && !model[t].wdata_in)) begin
        fail($sformatf("post of slot %0d with none owed", wr_req.slot));
      end else begin
        if (wr_req.addr != model[t].req.addr)
          fail($sformatf("post of tracker %0d to %h", t, wr_req.addr));
        if (wr_req_ready) begin
          model[t].wr_taken = 1'b1;
          posted_q.push_back('{trk: t, due: later(), flag: 1'b0, flag2: 1'b0});

          // the owner sent its line to the home instead of forwarding it
          if (model[t].slot_data) begin
            err_q.push_back('{trk: t, addr: model[t].req.addr, due: cycle + ErrLatency});
            seen_fwd_err++;
          end
        end
      end
    end

    // responses: DataReq, then Comp
    checks++;
    if (comp_valid != (rsp_valid && rsp_ready && rsp.op == RspComp)
        || (comp_valid && comp_trk != trk_t'(rsp.dbid)))
      fail("Comp event does not follow the response port");
    if (rsp_valid) begin
      trk_t t;
      t = trk_t'(rsp.dbid);
      checks++;
      if (!model[t].busy) begin
        fail($sformatf("response %0d for idle tracker %0d", rsp.op, t));
      end else if (rsp.op == RspDataReq) begin
        if (!is_write(t) || model[t].datareq_sent)
          fail($sformatf("DataReq for tracker %0d not owed", t));
        if (rsp.src != home_node(
                0
            ) || rsp.tgt != model[t].req.src || rsp.txn != model[t].req.txn ||
                rsp.qos != model[t].req.qos || rsp.fwd || rsp.err || rsp.state != CsI)
          fail($sformatf("DataReq of tracker %0d is %p", t, rsp));
        if (rsp_ready) begin
          model[t].datareq_sent = 1'b1;
          wdata_q.push_back('{trk: t, due: later(), flag: 1'b0, flag2: 1'b0});
        end
      end else if (rsp.op == RspComp) begin
        if (model[t].final_sent || data_answer(t) || !(model[t].req_err || settled(t)))
          fail($sformatf("Comp for tracker %0d not due", t));
        if (rsp.src != home_node(
                0
            ) || rsp.tgt != model[t].req.src || rsp.txn != model[t].req.txn || rsp.qos != model[
                t].req.qos || rsp.fwd || rsp.err != model[t].req_err || rsp.state != answer_state(
                t
            ))
          fail($sformatf("Comp of tracker %0d is %p", t, rsp));
        if (rsp_ready) begin
          model[t].final_sent = 1'b1;
          if (ack_owed(t)) ack_q.push_back('{trk: t, due: later(), flag: 1'b0, flag2: 1'b0});
        end
      end else begin
        fail($sformatf("response opcode %0d from a tracker", rsp.op));
      end
    end

    // CompData from the slot
    if (dat_valid) begin
      trk_t t;
      t = trk_t'(dat.hdr.dbid);
      checks++;
      if (!model[t].busy || !data_answer(
              t
          ) || model[t].final_sent ||
              !(model[t].req_err || (model[t].decided && model[t].done_in &&
                                     (model[t].rd_in || model[t].slot_data)))) begin
        fail($sformatf("CompData of tracker %0d not due", t));
      end else begin
        if (dat.hdr.op != DatCompData || dat.hdr.src != home_node(
                0
            ) || dat.hdr.tgt != model[t].req.src || dat.hdr.txn != model[t].req.txn ||
                dat.hdr.state != answer_state(
                t
            ) || dat.hdr.dirty || dat.hdr.err != (model[t].req_err || model[t].rd_err) ||
                dat.slot != trk_slot(
                t
            ))
          fail($sformatf("CompData of tracker %0d is %p", t, dat));
        if (dat_ready) begin
          model[t].final_sent = 1'b1;
          if (ack_owed(t)) ack_q.push_back('{trk: t, due: later(), flag: 1'b0, flag2: 1'b0});
        end
      end
    end

    // grantable
    if (trk_grantable_valid) begin
      trk_t t;
      t = trk_grantable;
      checks++;
      if (!model[t].busy || !ack_owed(t) || model[t].grantable) begin
        fail($sformatf("tracker %0d reported grantable twice or with no CompAck owed", t));
      end else if (rd_arrive_valid && rd_arrive_trk == t && !model[t].final_sent) begin
        model[t].arrive_grant = 1'b1;
        seen_arrive_grant++;
      end else if (!(model[t].final_sent && settled(t)) && !model[t].bypass_offered) begin
        fail($sformatf("tracker %0d reported grantable before its last data", t));
      end
      if (model[t].repair_owed && !model[t].repair_done)
        fail($sformatf("tracker %0d reported grantable ahead of its second pass", t));
      model[t].grantable = 1'b1;
    end

    // forwards that brought no line
    if (err_valid) begin
      err_expect_t e;
      if (err_q.size() == 0) begin
        fail($sformatf("error %0d logged for %h with none expected", err.code, err.info));
      end else begin
        e = err_q.pop_front();
        if (err.code != ErrFwdMissing || err.info != {e.addr, OffsetW'(0)})
          fail($sformatf(
               "error %0d logged for %h, expected ErrFwdMissing for %h", err.code, err.info, e.addr
               ));
      end
    end
    if (err_q.size() > 0 && cycle > err_q[0].due) begin
      fail($sformatf("ErrFwdMissing of tracker %0d never logged", err_q[0].trk));
      void'(err_q.pop_front());
    end
  endtask

  task automatic take_releases();
    if (&release_valid) seen_two_releases++;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_valid[r]) begin
        trk_t t;
        t = release_trk[r];
        checks++;
        if (!model[t].busy) begin
          fail($sformatf("release of idle tracker %0d", t));
        end else begin
          if (!model[t].final_sent || !settled(t) || (ack_owed(t) && !model[t].ack_in))
            fail($sformatf("release of tracker %0d before it is done", t));
          if (ack_owed(t) && !model[t].grantable)
            fail($sformatf("release of tracker %0d before it was reported grantable", t));
          if (ack_release_at[t] == cycle - 1) seen_ack_release++;
          model[t].busy = 1'b0;
          released_at[t] = cycle;
          ack_release_at[t] = -1;
          seen_releases++;
        end
      end
    end
    for (int t = 0; t < NumTrk; t++) begin
      if (ack_release_at[t] >= 0 && ack_release_at[t] < cycle) begin
        fail($sformatf("tracker %0d not released in the cycle after its CompAck", t));
        ack_release_at[t] = -1;
      end
    end
  endtask

  task automatic check_bounds();
    for (int t = 0; t < NumTrk; t++) begin
      if (model[t].busy && cycle > model[t].alloc_at + TxnBound) begin
        fail($sformatf(
             "tracker %0d (scenario %0d) not released after %0d cycles",
             t,
             model[t].scenario,
             TxnBound
             ));
        model[t].alloc_at = cycle;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Cycle loop
  // ------------------------------------------------------------------

  task automatic step();
    @(negedge clk);
    cycle++;
    drive_inputs();
    #1;
    take_outputs();
    check_bounds();

    // trackers that owe nothing but CompAck from the next cycle on
    for (int t = 0; t < NumTrk; t++) begin
      only_ack[t] = model[t].busy && ack_owed(trk_t'(t)) && model[t].final_sent &&
          settled(trk_t'(t)) && model[t].grantable && !model[t].ack_in;
    end
  endtask

  task automatic run(input int count);
    for (int n = 0; n < count; n++) step();
  endtask

  function automatic int busy_count();
    int count;
    count = 0;
    for (int t = 0; t < NumTrk; t++) count += model[t].busy;
    return count;
  endfunction

  task automatic drain(input string phase);
    traffic_on = 1'b0;
    for (int n = 0; n < DrainCycles && busy_count() > 0; n++) step();
    if (busy_count() > 0) fail($sformatf("%s: %0d trackers never released", phase, busy_count()));
    else $display("[cycle %0d] %s: drained, %0d checks so far", cycle, phase, checks);
    traffic_on = 1'b1;
  endtask

  task automatic set_weights(input int weights[NumScenarios]);
    for (int i = 0; i < NumScenarios; i++) scenario_weight[i] = weights[i];
  endtask

  initial begin
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    alloc = '0;
    alloc_spec_taken = 1'b0;
    alloc_spec_trk = '0;
    hz_res_valid = 1'b0;
    hz_res_trk = '0;
    hz_res_chained = 1'b0;
    wake_valid = 1'b0;
    wake_trk = '0;
    hz_waiting = '0;
    replay_ready = 1'b0;
    dec_valid = 1'b0;
    dec = '0;
    job_ready = 1'b0;
    snp_done_valid = 1'b0;
    snp_done = '0;
    rd_req_ready = 1'b0;
    wr_req_ready = 1'b0;
    rd_done_valid = 1'b0;
    rd_done = '0;
    wr_posted_valid = 1'b0;
    wr_posted = '0;
    rd_take_valid = 1'b0;
    rd_take_trk = '0;
    rd_arrive_valid = 1'b0;
    rd_arrive_trk = '0;
    hdr_req_valid = 1'b0;
    hdr_req_trk = '0;
    compack_valid = 1'b0;
    compack_trk = '0;
    wdata_valid = 1'b0;
    wdata_trk = '0;
    rsp_ready = 1'b0;
    dat_ready = 1'b0;
    hdr_asked = 1'b0;
    hdr_asked_trk = '0;
    taken = 1'b0;
    taken_trk = '0;
    rd_done_next = 1'b0;
    rd_done_pending = '0;
    traffic_on = 1'b1;
    for (int t = 0; t < NumTrk; t++) begin
      model[t] = '{default: '0};
      released_at[t] = -1;
      ack_release_at[t] = -1;
      only_ack[t] = 1'b0;
    end
    for (int s = 0; s < NumScenarios; s++) seen_scenario[s] = 0;
    seen_chained = 0;
    seen_retry = 0;
    seen_spec = 0;
    seen_bypass = 0;
    seen_arrive_grant = 0;
    seen_rd_port = 0;
    seen_job_port = 0;
    seen_early_ack = 0;
    seen_rerr = 0;
    seen_releases = 0;
    seen_two_acks = 0;
    seen_two_releases = 0;
    seen_ack_release = 0;
    seen_realloc = 0;
    late_wake_pct = 0;
    seen_late_wake = 0;
    seen_repair = 0;
    seen_second_job = 0;
    seen_fwd_err = 0;

    $display("tb_shn_tracker_table: %s build, %0d trackers", BuildName, NumTrk);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    $display("[cycle %0d] phase 1: every scenario, moderate load", cycle);
    alloc_pct  = 30;
    ready_pct  = 70;
    chain_pct  = 15;
    retry_pct  = 10;
    spec_pct   = 30;
    rerr_pct   = 5;
    bypass_pct = 70;
    delay_max  = 30;
    set_weights('{20, 10, 15, 5, 8, 8, 6, 6, 4, 6, 6, 10, 4});
    run(PhaseCycles);
    drain("phase 1");

    $display("[cycle %0d] phase 2: every tracker busy, ports stalled", cycle);
    alloc_pct = 90;
    ready_pct = 30;
    delay_max = 80;
    run(PhaseCycles);
    drain("phase 2");

    $display("[cycle %0d] phase 3: reads at full rate, ports always ready", cycle);
    alloc_pct = 100;
    ready_pct = 100;
    chain_pct = 5;
    retry_pct = 2;
    delay_max = 6;
    set_weights('{70, 5, 15, 0, 5, 5, 0, 0, 0, 2, 2, 3, 1});
    run(PhaseCycles);
    drain("phase 3");

    $display("[cycle %0d] phase 4: writes and evictions", cycle);
    alloc_pct = 60;
    ready_pct = 60;
    delay_max = 40;
    set_weights('{5, 5, 5, 5, 20, 20, 15, 5, 5, 5, 5, 25, 5});
    run(PhaseCycles);
    drain("phase 4");

    $display("[cycle %0d] phase 5: late wakes on reused trackers", cycle);
    alloc_pct = 100;
    ready_pct = 100;
    chain_pct = 50;
    delay_max = 6;
    late_wake_pct = 50;
    set_weights('{70, 5, 15, 0, 5, 5, 0, 0, 0, 2, 2, 3, 1});
    run(PhaseCycles / 3);
    drain("phase 5");
    late_wake_pct = 0;
    $display("[cycle %0d] phase 5: %0d wakes met a new allocation", cycle, seen_late_wake);
    if (seen_late_wake == 0) fail("no wake met a new allocation");

    $display(
        "[cycle %0d] scenarios: memory %0d, snoop and memory %0d, forward %0d, forward missing %0d",
        cycle, seen_scenario[ScMem], seen_scenario[ScSnpMem], seen_scenario[ScFwd],
        seen_scenario[ScFwdMiss]);
    $display("[cycle %0d] scenarios: Evict %0d, WriteBack posted %0d, WriteBack dropped %0d",
             cycle, seen_scenario[ScEvict], seen_scenario[ScWbPost], seen_scenario[ScWbDrop]);
    $display(
        "[cycle %0d] chained %0d, retries %0d, speculative %0d, bypassed %0d, RRESP errors %0d",
        cycle, seen_chained, seen_retry, seen_spec, seen_bypass, seen_rerr);
    $display("[cycle %0d] grantable at memory data arrival %0d", cycle, seen_arrive_grant);
    $display("[cycle %0d] reads by port %0d, jobs by port %0d, early CompAck %0d, releases %0d",
             cycle, seen_rd_port, seen_job_port, seen_early_ack, seen_releases);
    $display("[cycle %0d] scenarios: forward with repair %0d, forward with data %0d, two jobs %0d",
             cycle, seen_scenario[ScFwdRepair], seen_scenario[ScFwdData], seen_scenario[ScSnp2]);
    $display(
        "[cycle %0d] scenarios: CleanUnique %0d, WriteFull or WritePartial %0d, request errors %0d",
        cycle, seen_scenario[ScCleanUnique], seen_scenario[ScWrite], seen_scenario[ScReqErr]);
    $display("[cycle %0d] second passes %0d, second jobs by port %0d, ErrFwdMissing %0d", cycle,
             seen_repair, seen_second_job, seen_fwd_err);
    $display(
        "[cycle %0d] CompAcks on both lanes %0d, two releases %0d, CompAck releases %0d, reused at once %0d",
        cycle, seen_two_acks, seen_two_releases, seen_ack_release, seen_realloc);
    for (int s = 0; s < NumScenarios; s++)
    if (seen_scenario[s] == 0) fail("a scenario was never drawn");
    if (seen_chained == 0 || seen_retry == 0 || seen_spec == 0 || seen_bypass == 0
        || seen_arrive_grant == 0 || seen_rd_port == 0 || seen_job_port == 0
        || seen_early_ack == 0 || seen_rerr == 0
        || seen_repair == 0 || seen_second_job == 0 || seen_fwd_err == 0 || seen_two_acks == 0
        || seen_two_releases == 0 || seen_ack_release == 0 || seen_realloc == 0)
      fail("a case was never reached");

    if (errors == 0) begin
      $display("tb_shn_tracker_table: %0d checks in %0d cycles", checks, cycle);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired");
  end

endmodule
