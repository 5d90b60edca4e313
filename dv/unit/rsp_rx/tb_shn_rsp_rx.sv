// Response receiver unit testbench
module tb_shn_rsp_rx;
  import shn_pkg::*;
  import shn_cfg_pkg::*;

  localparam int NumEntries = NumTrk + NumEvict;
  localparam int EvictBase = 1 << TrkW;
  localparam int CreditBound = 8;
  localparam int CreditLatency = 3;
  localparam int SweepToCredit = 2;
  localparam int FabricHop = 4;
  // The last DAT credit pulse before the hold is seen leaves in the first
  // held cycle h, so its flit reaches the port in h + 2 * FabricHop + 1.
  localparam int HoldStop = 2 * FabricHop + 2;
  localparam int PhaseCycles = 4000;
  localparam int Watchdog = 400_000;
  localparam int PortDat = 0;

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [RspInLanes-1:0] rsp_valid;
  rsp_flit_t [RspInLanes-1:0] rsp_flit;
  logic [RspInLanes-1:0] rsp_credit;
  logic dat_valid;
  dat_flit_t dat_flit;
  logic dat_credit;
  logic dat_hold;
  logic alloc_valid;
  trk_t alloc_trk;
  node_t alloc_src;
  logic [NumTrk-1:0] ack_exp;
  logic [NumTrk-1:0] wdata_exp;
  logic [NumTrk-1:0] opnd_exp;
  logic [NumTrk-1:0] snp_exp_trk;
  logic [NumEvict-1:0] snp_exp_evict;
  logic [RspInLanes-1:0] compack_valid;
  trk_t [RspInLanes-1:0] compack_trk;
  logic wdata_valid;
  trk_t wdata_trk;
  logic [SnpRspPorts-1:0] snp_rsp_valid;
  snp_rsp_t [SnpRspPorts-1:0] snp_rsp;
  logic buf_wr_valid;
  buf_wr_t buf_wr;
  logic opnd_wr_valid;
  logic init_busy;
  logic [SnpRspPorts-1:0] err_valid;
  err_evt_t [SnpRspPorts-1:0] err;

  always #5 clk = ~clk;

  shn_rsp_rx dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rsp_valid_i    (rsp_valid),
      .rsp_flit_i     (rsp_flit),
      .rsp_credit_o   (rsp_credit),
      .dat_valid_i    (dat_valid),
      .dat_flit_i     (dat_flit),
      .dat_credit_o   (dat_credit),
      .dat_hold_i     (dat_hold),
      .alloc_valid_i  (alloc_valid),
      .alloc_trk_i    (alloc_trk),
      .alloc_src_i    (alloc_src),
      .ack_exp_i      (ack_exp),
      .wdata_exp_i    (wdata_exp),
      .opnd_exp_i     (opnd_exp),
      .snp_exp_trk_i  (snp_exp_trk),
      .snp_exp_evict_i(snp_exp_evict),
      .compack_valid_o(compack_valid),
      .compack_trk_o  (compack_trk),
      .wdata_valid_o  (wdata_valid),
      .wdata_trk_o    (wdata_trk),
      .snp_rsp_valid_o(snp_rsp_valid),
      .snp_rsp_o      (snp_rsp),
      .buf_wr_valid_o (buf_wr_valid),
      .buf_wr_o       (buf_wr),
      .opnd_wr_valid_o(opnd_wr_valid),
      .init_busy_i    (init_busy),
      .err_valid_o    (err_valid),
      .err_o          (err)
  );

  // ------------------------------------------------------------------
  // Model state
  // ------------------------------------------------------------------

  typedef struct {
    bit busy;
    node_t requester;
    bit ack;
    bit wdata;
    bit opnd;
    int since;
  } trk_model_t;

  // what one head should produce
  typedef struct {
    bit snp;
    snp_rsp_t rsp;
    bit err;
    logic [PaW-1:0] info;
  } head_out_t;

  int cycle = 0;
  int errors = 0;

  trk_model_t trk[NumTrk];
  int owed[NumEntries];
  int evict_busy[NumEvict];

  // receive buffers as the sender filled them
  rsp_flit_t lane_buf[RspInLanes][$];
  dat_flit_t dat_buf[$];

  // sender credits and the cycles of flits whose credit is still out
  int lane_credits[RspInLanes];
  int dat_credits;
  int lane_returned[RspInLanes];
  int dat_returned;
  int lane_taken_at[RspInLanes][$];
  int dat_taken_at[$];
  bit credits_open;
  int open_at;
  int lane_credit_at[RspInLanes];
  int dat_credit_at;
  bit dat_hold_prev;

  // fabric between the agents and the port, one hop each way
  int hop = 0;
  int lane_credit_due[RspInLanes][$];
  int dat_credit_due[$];
  rsp_flit_t lane_wire[RspInLanes][$];
  int lane_wire_at[RspInLanes][$];
  dat_flit_t dat_wire[$];
  int dat_wire_at[$];

  // registered outputs due next cycle
  head_out_t due[SnpRspPorts];
  bit wdata_due;
  trk_t wdata_trk_due;
  bit buf_wr_due;
  buf_wr_t buf_wr_exp;
  bit opnd_due;
  bit wdata_prev;
  trk_t wdata_prev_trk;

  // allocation in flight: driven this cycle, expected from the next
  bit alloc_plan;
  bit plan_ack;
  bit plan_wdata;
  bit plan_opnd;
  int plan_snoops;
  int alloc_last;
  int activate;
  trk_model_t activate_state;
  int activate_snoops;

  // registered outputs of this cycle, as the model predicted them
  head_out_t now[SnpRspPorts];
  bit wdata_now;
  trk_t wdata_trk_now;

  // directed flits for the next cycle
  bit lane_plan[RspInLanes];
  rsp_flit_t lane_plan_flit[RspInLanes];
  bit dat_plan;
  dat_flit_t dat_plan_flit;

  // knobs
  int lane_pct[RspInLanes];
  int dat_pct = 50;
  int bad_pct = 10;
  int alloc_pct = 30;
  bit random_on = 0;
  bit hold_on = 0;
  int hold_pct = 0;
  bit held_lane[RspInLanes];

  // statistics
  int acks_taken = 0;
  int snp_taken = 0;
  int wdata_taken = 0;
  int drops = 0;
  int two_acks = 0;
  int same_trk_acks = 0;
  int ack_and_last_snp = 0;
  int three_on_entry = 0;
  int dup_on_lane1 = 0;
  int three_drops = 0;
  int second_wdata = 0;
  int full_cycles = 0;
  int lane_sent[RspInLanes];
  int dat_sent;

  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check_eq(input string what, input logic [127:0] got,
                                   input logic [127:0] want);
    if (got !== want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
  endfunction

  // ------------------------------------------------------------------
  // Reference rules
  // ------------------------------------------------------------------

  // entry of a home transaction ID, or -1
  function automatic int entry_of(input txn_t txn);
    if (int'(txn) < NumTrk) return int'(txn);
    if (int'(txn) >= EvictBase && int'(txn) < EvictBase + NumEvict) begin
      return NumTrk + int'(txn) - EvictBase;
    end
    return -1;
  endfunction

  function automatic txn_t txn_of(input int entry);
    if (entry < NumTrk) return txn_t'(entry);
    return txn_t'(EvictBase + entry - NumTrk);
  endfunction

  function automatic logic [PaW-1:0] drop_info(input txn_t txn, input node_t src, input int op,
                                               input bit on_dat, input int lane);
    logic [PaW-1:0] info;
    info = '0;
    info[7:0] = txn;
    info[15:8] = 8'(src);
    info[18:16] = 3'(op);
    info[19] = on_dat;
    info[20] = lane == 1;
    return info;
  endfunction

  function automatic bit ack_ok(input rsp_flit_t flit);
    int t;
    if (flit.op != RspCompAck || int'(flit.txn) >= NumTrk) return 0;
    t = int'(flit.txn);
    return trk[t].ack && trk[t].requester == flit.src;
  endfunction

  function automatic bit snp_ok(input txn_t txn);
    int entry;
    entry = entry_of(txn);
    return entry >= 0 && owed[entry] > 0;
  endfunction

  function automatic void model_reset();
    foreach (trk[t]) begin
      trk[t].busy  = 0;
      trk[t].ack   = 0;
      trk[t].wdata = 0;
      trk[t].opnd  = 0;
    end
    foreach (owed[e]) owed[e] = 0;
    foreach (evict_busy[e]) evict_busy[e] = 0;
    for (int lane = 0; lane < RspInLanes; lane++) begin
      lane_buf[lane].delete();
      lane_credits[lane]  = 0;
      lane_returned[lane] = 0;
      lane_taken_at[lane].delete();
      lane_plan[lane] = 0;
      lane_credit_due[lane].delete();
      lane_wire[lane].delete();
      lane_wire_at[lane].delete();
      lane_credit_at[lane] = -1;
    end
    dat_buf.delete();
    dat_credits  = 0;
    dat_returned = 0;
    dat_taken_at.delete();
    dat_plan = 0;
    dat_credit_due.delete();
    dat_wire.delete();
    dat_wire_at.delete();
    dat_credit_at = -1;
    credits_open  = 0;
    dat_hold_prev = 0;
    foreach (due[p]) begin
      due[p].snp = 0;
      due[p].err = 0;
    end
    wdata_due  = 0;
    buf_wr_due = 0;
    opnd_due   = 0;
    wdata_prev = 0;
    alloc_plan = 0;
    activate   = -1;
  endfunction

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------

  function automatic node_t random_agent();
    return node_t'($urandom_range(NumCaching));
  endfunction

  function automatic rsp_flit_t random_rsp();
    rsp_flit_t flit;
    flit = rsp_flit_t'({$urandom, $urandom});
    return flit;
  endfunction

  function automatic dat_flit_t random_dat();
    dat_flit_t flit;
    flit.hdr = dat_hdr_t'({$urandom, $urandom});
    flit.be  = {$urandom, $urandom};
    for (int w = 0; w < $bits(data_t) / 32; w++) flit.data[w*32+:32] = $urandom;
    return flit;
  endfunction

  function automatic rsp_flit_t compack_of(input int t);
    rsp_flit_t flit;
    flit = random_rsp();
    flit.op = RspCompAck;
    flit.txn = txn_t'(t);
    flit.src = trk[t].requester;
    return flit;
  endfunction

  function automatic rsp_flit_t snp_resp_of(input int entry, input node_t src);
    rsp_flit_t flit;
    flit = random_rsp();
    flit.op = RspSnpResp;
    flit.txn = txn_of(entry);
    flit.src = src;
    return flit;
  endfunction

  function automatic dat_flit_t snp_data_of(input int entry, input node_t src);
    dat_flit_t flit;
    flit = random_dat();
    flit.hdr.op = DatSnpRespData;
    flit.hdr.txn = txn_of(entry);
    flit.hdr.src = src;
    return flit;
  endfunction

  function automatic dat_flit_t wdata_of(input int t);
    dat_flit_t flit;
    flit = random_dat();
    flit.hdr.op = DatWriteData;
    flit.hdr.txn = txn_t'(t);
    flit.hdr.src = trk[t].requester;
    return flit;
  endfunction

  // a busy tracker or eviction entry that still owes snoop responses
  function automatic int owing_entry();
    int start;
    start = $urandom_range(NumEntries - 1);
    for (int k = 0; k < NumEntries; k++) begin
      if (owed[(start+k)%NumEntries] > 0) return (start + k) % NumEntries;
    end
    return -1;
  endfunction

  function automatic int tracker_with(input bit want_ack);
    int start;
    start = $urandom_range(NumTrk - 1);
    for (int k = 0; k < NumTrk; k++) begin
      int t;
      t = (start + k) % NumTrk;
      if (want_ack && trk[t].ack) return t;
      if (!want_ack && trk[t].wdata) return t;
    end
    return -1;
  endfunction

  // pick one RSP flit for the random traffic
  function automatic rsp_flit_t random_lane_flit();
    int pick;
    int entry;
    if ($urandom_range(99) >= bad_pct) begin
      if ($urandom_range(1) == 0) begin
        pick = tracker_with(1);
        if (pick >= 0) return compack_of(pick);
      end
      entry = owing_entry();
      if (entry >= 0) return snp_resp_of(entry, random_agent());
    end
    return random_rsp();
  endfunction

  function automatic dat_flit_t random_dat_flit();
    int pick;
    int entry;
    if ($urandom_range(99) >= bad_pct) begin
      if ($urandom_range(1) == 0) begin
        pick = tracker_with(0);
        if (pick >= 0) return wdata_of(pick);
      end
      entry = owing_entry();
      if (entry >= 0) return snp_data_of(entry, random_agent());
    end
    return random_dat();
  endfunction

  // Allocate a free tracker in this cycle. Its requester and expectations
  // start in the next cycle, as the tracker table's do.
  task automatic allocate(input bit ack, input bit wdata, input bit opnd, input int snoops);
    int start;
    int t;
    t = -1;
    start = $urandom_range(NumTrk - 1);
    for (int k = 0; k < NumTrk; k++) begin
      if (!trk[(start+k)%NumTrk].busy && cycle - trk[(start+k)%NumTrk].since > 2) begin
        t = (start + k) % NumTrk;
        break;
      end
    end
    alloc_last = t;
    if (t < 0) return;
    alloc_valid = 1'b1;
    alloc_trk = trk_t'(t);
    alloc_src = random_agent();
    trk[t].busy = 1;
    activate = t;
    activate_state.busy = 1;
    activate_state.requester = alloc_src;
    activate_state.ack = ack;
    activate_state.wdata = wdata;
    activate_state.opnd = wdata && opnd;
    activate_state.since = cycle;
    activate_snoops = snoops;
  endtask

  // ask for an allocation in the next cycle, and return its tracker
  task automatic allocate_next(output int t, input bit ack, input bit wdata, input bit opnd,
                               input int snoops);
    alloc_plan = 1;
    plan_ack = ack;
    plan_wdata = wdata;
    plan_opnd = opnd;
    plan_snoops = snoops;
    step();
    t = alloc_last;
    if (t < 0) fail("no tracker free");
    step();
  endtask

  task automatic drive();
    int e;

    // tracker table side
    alloc_valid = 1'b0;
    alloc_trk = trk_t'($urandom);
    alloc_src = node_t'($urandom);
    activate = -1;
    if (alloc_plan) begin
      allocate(plan_ack, plan_wdata, plan_opnd, plan_snoops);
      alloc_plan = 0;
    end else if (random_on && $urandom_range(99) < alloc_pct) begin
      allocate($urandom_range(1), $urandom_range(2) == 0, $urandom_range(1), $urandom_range(3));
    end
    if (random_on && $urandom_range(99) < alloc_pct / 3) begin
      e = $urandom_range(NumEvict - 1);
      if (owed[NumTrk+e] == 0) owed[NumTrk+e] = $urandom_range(4, 1);
    end
    for (int i = 0; i < NumTrk; i++) begin
      ack_exp[i] = trk[i].ack;
      wdata_exp[i] = trk[i].wdata;
      opnd_exp[i] = trk[i].opnd;
      snp_exp_trk[i] = owed[i] > 0;
    end
    for (int i = 0; i < NumEvict; i++) snp_exp_evict[i] = owed[NumTrk+i] > 0;

    // data buffer write waiting
    dat_hold = hold_on || (random_on && $urandom_range(99) < hold_pct);

    // credits that have crossed the fabric
    for (int lane = 0; lane < RspInLanes; lane++) begin
      while (lane_credit_due[lane].size() > 0 && lane_credit_due[lane][0] < cycle) begin
        void'(lane_credit_due[lane].pop_front());
        lane_credits[lane]++;
      end
    end
    while (dat_credit_due.size() > 0 && dat_credit_due[0] < cycle) begin
      void'(dat_credit_due.pop_front());
      dat_credits++;
    end

    // agents: directed flits first, then random traffic under credit
    for (int lane = 0; lane < RspInLanes; lane++) begin
      bit send;
      rsp_flit_t flit;
      send = 0;
      flit = random_rsp();
      if (lane_plan[lane]) begin
        if (lane_credits[lane] == 0)
          fail($sformatf("directed flit on lane %0d without credit", lane));
        send = 1;
        flit = lane_plan_flit[lane];
        lane_plan[lane] = 0;
      end else if (random_on && !held_lane[lane] && lane_credits[lane] > 0 && $urandom_range(
              99
          ) < lane_pct[lane]) begin
        send = 1;
        flit = random_lane_flit();
      end
      if (send) begin
        lane_credits[lane]--;
        lane_wire[lane].push_back(flit);
        lane_wire_at[lane].push_back(cycle + hop);
      end
    end
    begin
      bit send;
      dat_flit_t flit;
      send = 0;
      flit = random_dat();
      if (dat_plan) begin
        if (dat_credits == 0) fail("directed DAT flit without credit");
        send = 1;
        flit = dat_plan_flit;
        dat_plan = 0;
      end else if (random_on && dat_credits > 0 && $urandom_range(99) < dat_pct) begin
        send = 1;
        flit = random_dat_flit();
      end
      if (send) begin
        dat_credits--;
        dat_wire.push_back(flit);
        dat_wire_at.push_back(cycle + hop);
      end
    end

    // flits that reach the port in this cycle
    for (int lane = 0; lane < RspInLanes; lane++) begin
      rsp_valid[lane] = 1'b0;
      rsp_flit[lane]  = random_rsp();
      if (lane_wire[lane].size() > 0 && lane_wire_at[lane][0] <= cycle) begin
        rsp_valid[lane] = 1'b1;
        rsp_flit[lane]  = lane_wire[lane].pop_front();
        void'(lane_wire_at[lane].pop_front());
        lane_sent[lane]++;
      end
    end
    dat_valid = 1'b0;
    dat_flit  = random_dat();
    if (dat_wire.size() > 0 && dat_wire_at[0] <= cycle) begin
      dat_valid = 1'b1;
      dat_flit  = dat_wire.pop_front();
      void'(dat_wire_at.pop_front());
      dat_sent++;
    end
  endtask

  // ------------------------------------------------------------------
  // Checks and model update
  // ------------------------------------------------------------------

  task automatic check_registered();
    for (int port = 0; port < SnpRspPorts; port++) begin
      check_eq($sformatf("snp_rsp_valid[%0d]", port), 128'(snp_rsp_valid[port]),
               128'(due[port].snp));
      if (due[port].snp && snp_rsp_valid[port]) begin
        check_eq($sformatf("snp_rsp[%0d]", port), 128'(snp_rsp[port]), 128'(due[port].rsp));
      end
      check_eq($sformatf("err_valid[%0d]", port), 128'(err_valid[port]), 128'(due[port].err));
      if (due[port].err && err_valid[port]) begin
        check_eq($sformatf("err[%0d].code", port), 128'(err[port].code), 128'(ErrRspUnexpected));
        check_eq($sformatf("err[%0d].info", port), 128'(err[port].info), 128'(due[port].info));
      end
    end
    check_eq("wdata_valid", 128'(wdata_valid), 128'(wdata_due));
    if (wdata_due && wdata_valid) check_eq("wdata_trk", 128'(wdata_trk), 128'(wdata_trk_due));
    check_eq("buf_wr_valid", 128'(buf_wr_valid), 128'(buf_wr_due));
    if (buf_wr_due && buf_wr_valid) begin
      check_eq("buf_wr.slot", 128'(buf_wr.slot), 128'(buf_wr_exp.slot));
      check_eq("buf_wr.fill", 128'(buf_wr.fill), 128'(buf_wr_exp.fill));
      check_eq("buf_wr.be", 128'(buf_wr.be), 128'(buf_wr_exp.be));
      if (buf_wr.data !== buf_wr_exp.data) fail("buf_wr.data differs from the flit");
    end
    check_eq("opnd_wr_valid", 128'(opnd_wr_valid), 128'(opnd_due));
  endtask

  // Count one snoop response as the snoop unit would, never below zero.
  function automatic void count_response(input int entry);
    if (owed[entry] > 0) owed[entry]--;
  endfunction

  task automatic check_credits();
    // credits of each lane
    for (int lane = 0; lane < RspInLanes; lane++) begin
      if (rsp_credit[lane] === 1'b1) begin
        if (!credits_open) fail($sformatf("RSP lane %0d credit before the sweep ended", lane));
        if (lane_returned[lane] == 0 && cycle != open_at + SweepToCredit)
          fail($sformatf(
               "RSP lane %0d first credit %0d cycles after the sweep ended", lane, cycle - open_at
               ));
        lane_returned[lane]++;
        lane_credit_due[lane].push_back(cycle + hop);
        lane_credit_at[lane] = cycle;
        if (lane_returned[lane] > RspInDepth) begin
          if (lane_taken_at[lane].size() == 0) begin
            fail($sformatf("RSP lane %0d credit for no flit", lane));
          end else begin
            if (lane_taken_at[lane][0] >= 0 && cycle - lane_taken_at[lane][0] > CreditBound)
              fail($sformatf(
                   "RSP lane %0d credit %0d cycles after its flit left",
                   lane,
                   cycle - lane_taken_at[lane][0]
                   ));
            void'(lane_taken_at[lane].pop_front());
          end
        end
      end else if (rsp_credit[lane] !== 1'b0) begin
        fail($sformatf("RSP lane %0d credit unknown", lane));
      end
      if (lane_taken_at[lane].size() > 0 && lane_taken_at[lane][0] >= 0 &&
          cycle - lane_taken_at[lane][0] > CreditBound)
        fail($sformatf("RSP lane %0d credit overdue", lane));
      if (lane_credits[lane] + lane_credit_due[lane].size() + lane_wire[lane].size() +
              lane_buf[lane].size() > RspInDepth)
        fail($sformatf("RSP lane %0d: more credits than entries", lane));
    end

    // credits of DAT
    if (dat_credit === 1'b1 && dat_hold_prev) fail("DAT credit in the cycle after a hold");
    if (dat_credit === 1'b1) begin
      if (!credits_open) fail("DAT credit before the sweep ended");
      if (dat_returned == 0 && cycle != open_at + SweepToCredit)
        fail($sformatf("DAT first credit %0d cycles after the sweep ended", cycle - open_at));
      dat_returned++;
      dat_credit_due.push_back(cycle + hop);
      dat_credit_at = cycle;
      if (dat_returned > DatInDepth) begin
        if (dat_taken_at.size() == 0) fail("DAT credit for no flit");
        else void'(dat_taken_at.pop_front());
      end
    end
    if (dat_taken_at.size() > 0 && dat_taken_at[0] >= 0 && cycle - dat_taken_at[0] > CreditBound)
      fail("DAT credit overdue");
    if (dat_credits + dat_credit_due.size() + dat_wire.size() + dat_buf.size() > DatInDepth)
      fail("DAT: more credits than entries");

    // A held cycle delays every owed DAT credit by one cycle.
    if (dat_hold) begin
      foreach (dat_taken_at[k]) if (dat_taken_at[k] >= 0) dat_taken_at[k]++;
    end
    dat_hold_prev = dat_hold;
  endtask

  task automatic observe();
    bit lane_head[RspInLanes];
    rsp_flit_t head[RspInLanes];
    bit ack_take[RspInLanes];
    bit snp_take[RspInLanes];
    bit dat_head;
    dat_flit_t dhead;
    int entry;
    int t;
    bit is_wdata;
    bit is_snp;
    int lane_entry[RspInLanes];
    int bad_heads;

    check_registered();
    check_credits();
    now = due;
    wdata_now = wdata_due;
    wdata_trk_now = wdata_trk_due;

    // Classify every head against this cycle's expectations
    bad_heads = 0;
    for (int lane = 0; lane < RspInLanes; lane++) begin
      lane_head[lane] = lane_buf[lane].size() > 0;
      head[lane] = lane_head[lane] ? lane_buf[lane][0] : rsp_flit_t'('0);
      ack_take[lane] = lane_head[lane] && ack_ok(head[lane]);
      for (int lower = 0; lower < lane; lower++) begin
        if (ack_take[lower] && ack_take[lane] && head[lower].txn == head[lane].txn) begin
          ack_take[lane] = 0;
          same_trk_acks++;
        end
      end
      snp_take[lane] = lane_head[lane] && head[lane].op == RspSnpResp && snp_ok(head[lane].txn);
      lane_entry[lane] = entry_of(head[lane].txn);

      due[1+lane].snp = snp_take[lane];
      due[1+lane].rsp = '0;
      due[1+lane].rsp.htxn = htxn_t'(head[lane].txn);
      due[1+lane].rsp.src = head[lane].src;
      due[1+lane].rsp.state = head[lane].state;
      due[1+lane].rsp.fwd = head[lane].fwd;
      due[1+lane].err = lane_head[lane] && !ack_take[lane] && !snp_take[lane];
      due[1+lane].info = drop_info(head[lane].txn, head[lane].src, int'(head[lane].op), 0, lane);
      if (due[1+lane].err) bad_heads++;

      check_eq($sformatf("compack_valid[%0d]", lane), 128'(compack_valid[lane]),
               128'(ack_take[lane]));
      if (ack_take[lane] && compack_valid[lane]) begin
        check_eq($sformatf("compack_trk[%0d]", lane), 128'(compack_trk[lane]),
                 128'(head[lane].txn));
      end
    end

    dat_head = dat_buf.size() > 0;
    dhead = dat_head ? dat_buf[0] : dat_flit_t'('0);
    t = int'(dhead.hdr.txn);
    is_wdata = dat_head && dhead.hdr.op == DatWriteData && t < NumTrk &&
        trk[t].wdata && trk[t].requester == dhead.hdr.src;
    if (is_wdata && wdata_prev && int'(wdata_prev_trk) == t) begin
      is_wdata = 0;
      second_wdata++;
    end
    is_snp = dat_head && dhead.hdr.op == DatSnpRespData && snp_ok(dhead.hdr.txn);
    entry = entry_of(dhead.hdr.txn);

    due[PortDat].snp = is_snp;
    due[PortDat].rsp = '0;
    due[PortDat].rsp.htxn = htxn_t'(dhead.hdr.txn);
    due[PortDat].rsp.src = dhead.hdr.src;
    due[PortDat].rsp.state = dhead.hdr.state;
    due[PortDat].rsp.data = 1'b1;
    due[PortDat].rsp.dirty = dhead.hdr.dirty;
    due[PortDat].err = dat_head && !is_wdata && !is_snp;
    due[PortDat].info = drop_info(dhead.hdr.txn, dhead.hdr.src, int'(dhead.hdr.op), 1, 0);
    if (due[PortDat].err) bad_heads++;

    wdata_due = is_wdata;
    wdata_trk_due = trk_t'(t);
    opnd_due = is_wdata && trk[t].opnd;
    buf_wr_due = (is_wdata && !trk[t].opnd) || is_snp;
    buf_wr_exp.slot = is_wdata ? slot_t'(t) : slot_t'(entry);
    buf_wr_exp.fill = !is_wdata;
    buf_wr_exp.be = is_wdata ? dhead.be : '1;
    buf_wr_exp.data = dhead.data;
    wdata_prev = is_wdata;
    wdata_prev_trk = trk_t'(t);

    // statistics of the cases that matter
    if (ack_take[0] && ack_take[1]) two_acks++;
    for (int lane = 0; lane < RspInLanes; lane++) begin
      if (ack_take[lane] && snp_take[1-lane] && owed[lane_entry[1-lane]] == 1) ack_and_last_snp++;
    end
    if (snp_take[0] && snp_take[1] && is_snp && lane_entry[0] == entry && lane_entry[1] == entry &&
        entry >= NumTrk)
      three_on_entry++;
    if (snp_take[0] && snp_take[1] && lane_entry[0] == lane_entry[1] && owed[lane_entry[0]] == 1)
      dup_on_lane1++;
    if (bad_heads == SnpRspPorts) three_drops++;
    for (int lane = 0; lane < RspInLanes; lane++) begin
      if (ack_take[lane]) acks_taken++;
      if (snp_take[lane]) snp_taken++;
      if (due[1+lane].err) drops++;
    end
    if (is_snp) snp_taken++;
    if (is_wdata) wdata_taken++;
    if (due[PortDat].err) drops++;
    if (lane_head[0] && lane_head[1] && dat_head) full_cycles++;

    // Every head leaves now. Its credit is bound from this cycle once
    // the whole depth has been advertised.
    for (int lane = 0; lane < RspInLanes; lane++) begin
      if (lane_head[lane]) begin
        void'(lane_buf[lane].pop_front());
        lane_taken_at[lane].push_back(lane_returned[lane] >= RspInDepth ? cycle : -1);
      end
    end
    // Owed DAT credits leave one a cycle, so a credit queued behind held
    // ones is due no earlier than one cycle after the credit ahead of it.
    if (dat_head) begin
      int due_from;
      void'(dat_buf.pop_front());
      due_from = cycle;
      if (dat_taken_at.size() > 0 && dat_taken_at[$] >= due_from) due_from = dat_taken_at[$] + 1;
      dat_taken_at.push_back(dat_returned >= DatInDepth ? due_from : -1);
    end

    // Update the tracker table and snoop unit for the next cycle
    for (int lane = 0; lane < RspInLanes; lane++) begin
      if (ack_take[lane]) trk[int'(head[lane].txn)].ack = 0;
    end
    for (int port = 0; port < SnpRspPorts; port++) begin
      if (now[port].snp) count_response(entry_of(txn_t'(now[port].rsp.htxn)));
    end
    if (wdata_now) begin
      trk[int'(wdata_trk_now)].wdata = 0;
      trk[int'(wdata_trk_now)].opnd  = 0;
    end
    for (int i = 0; i < NumTrk; i++) begin
      if (trk[i].busy && i != activate && !trk[i].ack && !trk[i].wdata && owed[i] == 0) begin
        trk[i].busy  = 0;
        trk[i].since = cycle;
      end
    end
    if (activate >= 0) begin
      trk[activate]  = activate_state;
      owed[activate] = activate_snoops;
    end

    // Flits sent this cycle reach their buffers
    for (int lane = 0; lane < RspInLanes; lane++) begin
      if (rsp_valid[lane]) lane_buf[lane].push_back(rsp_flit[lane]);
    end
    if (dat_valid) dat_buf.push_back(dat_flit);
    // The unit saw the sweep end in the cycle before the model does.
    if (init_busy == 1'b0 && !credits_open) begin
      credits_open = 1;
      open_at = cycle - 1;
    end
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > Watchdog) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    #1;
    drive();
    @(negedge clk);
    observe();
  endtask

  // Wait until every flit has left and every credit is back.
  task automatic settle();
    bit quiet;
    bit was_on;
    was_on = random_on;
    random_on = 0;
    for (int c = 0; c < 40; c++) step();
    for (int lane = 0; lane < RspInLanes; lane++) begin
      if (lane_credits[lane] != RspInDepth)
        fail($sformatf(
             "RSP lane %0d holds %0d credits at rest, expected %0d",
             lane,
             lane_credits[lane],
             RspInDepth
             ));
    end
    if (dat_credits != DatInDepth)
      fail($sformatf("DAT holds %0d credits at rest, expected %0d", dat_credits, DatInDepth));
    random_on = was_on;
  endtask

  // Reset in mid-traffic with flits offered on every port, and leave the
  // sweep busy for a while, so no credit and no flit may get through.
  task automatic reset_unit(input int sweep_cycles);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    init_busy = 1'b1;
    random_on = 0;
    hold_on = 0;
    hold_pct = 0;
    dat_hold = 1'b0;
    foreach (held_lane[l]) held_lane[l] = 0;
    model_reset();
    for (int c = 0; c < 3; c++) begin
      rsp_valid = '1;
      rsp_flit  = {random_rsp(), random_rsp()};
      dat_valid = 1'b1;
      dat_flit  = random_dat();
      @(posedge clk);
      #1;
    end
    rsp_valid = '0;
    dat_valid = 1'b0;
    alloc_valid = 1'b0;
    init_busy = sweep_cycles > 0;
    rst_n = 1'b1;
    @(negedge clk);
    if (compack_valid != '0 || snp_rsp_valid != '0 || err_valid != '0 || wdata_valid ||
        buf_wr_valid || opnd_wr_valid || rsp_credit != '0 || dat_credit)
      fail("outputs active after reset");
    for (int c = 0; c < sweep_cycles; c++) step();
    init_busy = 1'b0;
  endtask

  // Send the first flit on both lanes and DAT in the cycle after their
  // first credits arrive.
  task automatic first_flits();
    int t;
    allocate_next(t, 1, 1, 0, 1);
    while (lane_credits[0] == 0 || lane_credits[1] == 0 || dat_credits == 0) step();
    lane_plan[0] = 1;
    lane_plan_flit[0] = compack_of(t);
    lane_plan[1] = 1;
    lane_plan_flit[1] = snp_resp_of(t, random_agent());
    dat_plan = 1;
    dat_plan_flit = wdata_of(t);
    step();
  endtask

  // ------------------------------------------------------------------
  // Directed cases
  // ------------------------------------------------------------------

  task automatic wait_credits();
    while (lane_credits[0] == 0 || lane_credits[1] == 0 || dat_credits == 0) step();
  endtask

  task automatic case_two_acks();
    int a;
    int b;
    allocate_next(a, 1, 0, 0, 0);
    allocate_next(b, 1, 0, 0, 0);
    wait_credits();
    lane_plan[0] = 1;
    lane_plan_flit[0] = compack_of(a);
    lane_plan[1] = 1;
    lane_plan_flit[1] = compack_of(b);
    step();
    repeat (3) step();

    // both lanes ack one tracker
    allocate_next(a, 1, 0, 0, 0);
    wait_credits();
    lane_plan[0] = 1;
    lane_plan_flit[0] = compack_of(a);
    lane_plan[1] = 1;
    lane_plan_flit[1] = compack_of(a);
    step();
    repeat (3) step();
  endtask

  task automatic case_ack_and_last_snp();
    int a;
    int b;
    for (int order = 0; order < 2; order++) begin
      allocate_next(a, 1, 0, 0, 0);
      allocate_next(b, 0, 0, 0, 1);
      wait_credits();
      lane_plan[order] = 1;
      lane_plan_flit[order] = compack_of(a);
      lane_plan[1-order] = 1;
      lane_plan_flit[1-order] = snp_resp_of(b, random_agent());
      step();
      repeat (3) step();
    end
  endtask

  task automatic case_three_on_evict();
    int e;
    wait_credits();
    e = NumTrk + $urandom_range(NumEvict - 1);
    owed[e] = 3;
    step();
    lane_plan[0] = 1;
    lane_plan_flit[0] = snp_resp_of(e, node_t'(0));
    lane_plan[1] = 1;
    lane_plan_flit[1] = snp_resp_of(e, node_t'(1));
    dat_plan = 1;
    dat_plan_flit = snp_data_of(e, node_t'(2));
    step();
    repeat (3) step();
  endtask

  // Both copies leave the receiver on their own ports in one cycle, and
  // the snoop unit keeps one.
  task automatic case_duplicate();
    int t;
    node_t agent;
    allocate_next(t, 0, 0, 0, 1);
    wait_credits();
    agent = random_agent();
    lane_plan[0] = 1;
    lane_plan_flit[0] = snp_resp_of(t, agent);
    lane_plan[1] = 1;
    lane_plan_flit[1] = snp_resp_of(t, agent);
    step();
    repeat (3) step();
  endtask

  task automatic case_three_unexpected();
    wait_credits();
    lane_plan[0] = 1;
    lane_plan_flit[0] = random_rsp();
    lane_plan_flit[0].op = RspComp;
    lane_plan[1] = 1;
    lane_plan_flit[1] = snp_resp_of(NumTrk - 1, node_t'(0));
    lane_plan_flit[1].txn = txn_t'(EvictBase + NumEvict);
    dat_plan = 1;
    dat_plan_flit = random_dat();
    dat_plan_flit.hdr.op = DatCompData;
    step();
    repeat (3) step();
  endtask

  task automatic case_second_wdata();
    int t;
    allocate_next(t, 0, 1, 0, 0);
    while (dat_credits < 2) step();
    dat_plan = 1;
    dat_plan_flit = wdata_of(t);
    step();
    dat_plan = 1;
    dat_plan_flit = wdata_of(t);
    step();
    repeat (3) step();
  endtask

  // Hold one lane's credits while the other lane and DAT run at full rate.
  task automatic run_held(input int lane, input int cycles);
    int sent_before[RspInLanes];
    int dat_before;
    random_on = 1;
    bad_pct = 20;
    lane_pct[0] = 100;
    lane_pct[1] = 100;
    dat_pct = 100;
    held_lane[lane] = 1;
    repeat (20) step();
    foreach (sent_before[l]) sent_before[l] = lane_sent[l];
    dat_before = dat_sent;
    for (int c = 0; c < cycles; c++) step();
    if (lane_sent[lane] != sent_before[lane]) fail("held lane sent a flit");
    if (lane_sent[1-lane] - sent_before[1-lane] != cycles)
      fail($sformatf(
           "lane %0d sent %0d flits in %0d cycles beside a held lane",
           1 - lane,
           lane_sent[1-lane] - sent_before[1-lane],
           cycles
           ));
    if (dat_sent - dat_before != cycles)
      fail($sformatf("DAT sent %0d flits in %0d cycles", dat_sent - dat_before, cycles));
    held_lane[lane] = 0;
    $display("[%0d] lane %0d held: lane %0d and DAT at one flit a cycle for %0d cycles", cycle,
             lane, 1 - lane, cycles);
  endtask

  // Offer a flit on both lanes and DAT in every cycle.
  task automatic run_full(input int cycles);
    int sent_before[RspInLanes];
    int dat_before;
    random_on = 1;
    bad_pct = 15;
    lane_pct[0] = 100;
    lane_pct[1] = 100;
    dat_pct = 100;
    repeat (20) step();
    foreach (sent_before[l]) sent_before[l] = lane_sent[l];
    dat_before = dat_sent;
    for (int c = 0; c < cycles; c++) step();
    for (int lane = 0; lane < RspInLanes; lane++) begin
      if (lane_sent[lane] - sent_before[lane] != cycles)
        fail($sformatf(
             "lane %0d sent %0d flits in %0d cycles",
             lane,
             lane_sent[lane] - sent_before[lane],
             cycles
             ));
    end
    if (dat_sent - dat_before != cycles)
      fail($sformatf("DAT sent %0d flits in %0d cycles", dat_sent - dat_before, cycles));
    $display("[%0d] full rate: both lanes and DAT at one flit a cycle for %0d cycles", cycle,
             cycles);
  endtask

  // Send one dropped flit on each lane and on DAT at rest, and require each
  // credit back exactly CreditLatency cycles after its flit was at the port.
  task automatic case_credit_latency();
    int sent_at;
    bit was_on;
    was_on = random_on;
    random_on = 0;
    repeat (CreditBound) step();
    wait_credits();
    for (int lane = 0; lane < RspInLanes; lane++) begin
      lane_plan[lane] = 1;
      lane_plan_flit[lane] = random_rsp();
      lane_plan_flit[lane].op = RspComp;
    end
    dat_plan = 1;
    dat_plan_flit = random_dat();
    dat_plan_flit.hdr.op = DatCompData;
    step();
    sent_at = cycle;
    repeat (CreditLatency + 1) step();
    for (int lane = 0; lane < RspInLanes; lane++) begin
      if (lane_credit_at[lane] != sent_at + CreditLatency)
        fail($sformatf(
             "RSP lane %0d credit %0d cycles after its flit, expected %0d",
             lane,
             lane_credit_at[lane] - sent_at,
             CreditLatency
             ));
    end
    if (dat_credit_at != sent_at + CreditLatency)
      fail($sformatf(
           "DAT credit %0d cycles after its flit, expected %0d",
           dat_credit_at - sent_at,
           CreditLatency
           ));
    $display("[%0d] credit latency: flit at the port in cycle %0d, credits in cycle %0d", cycle,
             sent_at, dat_credit_at);
    random_on = was_on;
  endtask

  // Put a FabricHop-cycle hop on the flits and on the credits, so a credit
  // pulsed in cycle c is spent in c + FabricHop + 1 and its flit reaches the
  // port FabricHop cycles later. Every link must still carry one flit a cycle.
  task automatic run_looped(input int cycles);
    int sent_before[RspInLanes];
    int dat_before;
    int loop;
    hop = FabricHop;
    loop = CreditLatency + 2 * FabricHop + 1;
    random_on = 1;
    bad_pct = 15;
    lane_pct[0] = 100;
    lane_pct[1] = 100;
    dat_pct = 100;
    repeat (4 * loop) step();
    foreach (sent_before[l]) sent_before[l] = lane_sent[l];
    dat_before = dat_sent;
    for (int c = 0; c < cycles; c++) step();
    for (int lane = 0; lane < RspInLanes; lane++) begin
      $display("[%0d] two %0d-cycle hops: lane %0d carried %0d flits in %0d cycles, %0d credits",
               cycle, FabricHop, lane, lane_sent[lane] - sent_before[lane], cycles, RspInDepth);
      if (lane_sent[lane] - sent_before[lane] != cycles)
        fail($sformatf("lane %0d below one flit a cycle over a %0d-cycle credit loop", lane, loop));
    end
    $display("[%0d] two %0d-cycle hops: DAT carried %0d flits in %0d cycles, %0d credits", cycle,
             FabricHop, dat_sent - dat_before, cycles, DatInDepth);
    if (dat_sent - dat_before != cycles)
      fail($sformatf("DAT below one flit a cycle over a %0d-cycle credit loop", loop));
    settle();
    hop = 0;
  endtask

  // Run DAT at one flit a cycle over the two hops and raise the hold from
  // cycle h to cycle r - 1. Flits already paid for still reach the port up
  // to h + HoldStop - 1, none may arrive from h + HoldStop to
  // r + HoldStop - 1, and DAT must be back at one flit a cycle from then on.
  task automatic run_held_dat(input int held_cycles, input int cycles);
    int rise_at;
    int drop_at;
    int wrong;
    int after_rise;
    int after_drop;
    hop = FabricHop;
    random_on = 1;
    bad_pct = 15;
    lane_pct[0] = 100;
    lane_pct[1] = 100;
    dat_pct = 100;
    repeat (4 * (CreditLatency + 2 * FabricHop + 1)) step();

    // hold, release, and compare every cycle
    wrong = 0;
    after_rise = 0;
    after_drop = 0;
    rise_at = cycle + 1;
    drop_at = rise_at + held_cycles;
    while (cycle < drop_at + HoldStop + cycles - 1) begin
      hold_on = cycle + 1 < drop_at;
      step();
      if (dat_valid && cycle < rise_at + HoldStop) after_rise++;
      if (dat_valid && cycle >= drop_at + HoldStop) after_drop++;
      if (dat_valid != !(cycle >= rise_at + HoldStop && cycle < drop_at + HoldStop)) begin
        wrong++;
        if (wrong <= 4)
          fail($sformatf("DAT valid %b in cycle %0d, held from %0d to %0d", dat_valid, cycle,
                         rise_at, drop_at - 1));
      end
    end
    hold_on = 0;
    $display(
        "[%0d] DAT held for %0d cycles from cycle %0d: %0d flits after the rise, %0d in %0d cycles after the release",
        cycle, held_cycles, rise_at, after_rise, after_drop, cycles);
    if (after_rise > DatInDepth)
      fail($sformatf("%0d DAT flits arrived after the hold rose, more than %0d", after_rise,
                     DatInDepth));
    if (after_drop != cycles)
      fail($sformatf("DAT sent %0d flits in %0d cycles after a hold", after_drop, cycles));
    settle();
    hop = 0;
  endtask

  task automatic run_random(input string name, input int cycles);
    random_on = 1;
    for (int c = 0; c < cycles; c++) step();
    $display("[%0d] %s: %0d CompAcks, %0d snoop responses, %0d WriteData, %0d dropped", cycle,
             name, acks_taken, snp_taken, wdata_taken, drops);
  endtask

  // Assert reset with an edge, because the flops start from random values.
  initial begin
    #1;
    rst_n = 1'b0;
    rsp_valid = '0;
    rsp_flit = '0;
    dat_valid = 1'b0;
    dat_flit = '0;
    dat_hold = 1'b0;
    alloc_valid = 1'b0;
    alloc_trk = '0;
    alloc_src = '0;
    init_busy = 1'b1;
    foreach (lane_sent[l]) lane_sent[l] = 0;
    dat_sent = 0;
    foreach (held_lane[l]) held_lane[l] = 0;
    foreach (trk[t]) trk[t].since = -10;
    $display(
        "rsp_rx: build %s, %0d trackers, %0d eviction entries, %0d RSP lanes of %0d, DAT of %0d",
        BuildName, NumTrk, NumEvict, RspInLanes, RspInDepth, DatInDepth);

    for (int round = 0; round < 3; round++) begin
      reset_unit(round == 1 ? 0 : $urandom_range(30, 5));
      $display("[%0d] reset %0d", cycle, round);
      first_flits();

      // directed cases
      case_two_acks();
      case_ack_and_last_snp();
      case_three_on_evict();
      case_duplicate();
      case_three_unexpected();
      case_second_wdata();
      settle();
      $display(
          "[%0d] directed: %0d double CompAcks, %0d on one tracker, %0d ack beside a last SnpResp",
          cycle, two_acks, same_trk_acks, ack_and_last_snp);

      // random traffic at partial rate
      lane_pct[0] = 60;
      lane_pct[1] = 40;
      dat_pct = 50;
      bad_pct = 10;
      run_random("mixed traffic", PhaseCycles);

      // credits held on one lane, then full rate on all three
      run_held(round % 2, PhaseCycles / 4);
      run_full(PhaseCycles);
      settle();
      case_credit_latency();
      run_looped(PhaseCycles);
      run_held_dat($urandom_range(2 * HoldStop, 4 * HoldStop), PhaseCycles / 4);
      run_held_dat(1, PhaseCycles / 8);
      hold_pct = 20;
      run_random("mixed traffic after rest, DAT held at random", PhaseCycles / 2);
      // Stop in mid-traffic, except in the last round, which drains.
      if (round == 2) settle();
    end

    $display("[%0d] end: %0d CompAcks, %0d snoop responses, %0d WriteData, %0d dropped", cycle,
             acks_taken, snp_taken, wdata_taken, drops);
    $display(
        "[%0d] cases: %0d double CompAcks, %0d same tracker, %0d ack with a last SnpResp, %0d triple on an eviction entry, %0d duplicates, %0d triple drops, %0d second WriteData, %0d full cycles",
        cycle, two_acks, same_trk_acks, ack_and_last_snp, three_on_entry, dup_on_lane1,
        three_drops, second_wdata, full_cycles);
    if (two_acks == 0 || same_trk_acks == 0 || ack_and_last_snp == 0 || three_on_entry == 0 ||
        dup_on_lane1 == 0 || three_drops == 0 || second_wdata == 0 || full_cycles == 0)
      fail("stimulus missed a case");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
