// Random run of the tracker completion harness
module tb_shn_comp_complete
  import shn_pkg::*;
  import shn_cfg_pkg::*;
;

  localparam int Cycles = 20000;
  localparam int Report = 5000;

  logic clk;
  logic rst_n;
  logic alloc_go;
  alloc_t alloc;
  logic spec_go;
  logic chained;
  logic rereport_go;
  trk_t rereport_trk;
  logic wake_go;
  trk_t wake_trk;
  logic [NumTrk-1:0] post_hold;
  logic [NumTrk-1:0] comp_hold;
  logic [NumTrk-1:0] release_hold;
  logic replay_ready;
  logic dec_go;
  sf_dec_t dec;
  logic evict_free;
  logic job_ready;
  logic done_go;
  trk_t done_trk;
  snp_done_t done;
  logic rd_ready;
  logic wr_ready;
  logic rd_done_go;
  rd_done_t rd_done;
  logic posted_go;
  trk_t posted_trk;
  logic take_go;
  trk_t take_trk;
  logic hdr_go;
  trk_t hdr_trk;
  logic [RspInLanes-1:0] ack_go;
  trk_t [RspInLanes-1:0] ack_trk;
  logic wdata_go;
  trk_t wdata_trk;
  logic opnd_ready;
  logic exec_ready;
  logic alu_go;
  trk_t alu_trk;
  logic rsp_ready;
  logic dat_ready;
  int seed;
  int allocs;
  int releases;
  int lookups;
  int oldest;
  int failures;

  shn_comp_complete u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alloc_go_i    (alloc_go),
      .alloc_i       (alloc),
      .spec_go_i     (spec_go),
      .chained_i     (chained),
      .rereport_go_i (rereport_go),
      .rereport_trk_i(rereport_trk),
      .wake_go_i     (wake_go),
      .wake_trk_i    (wake_trk),
      .post_hold_i   (post_hold),
      .comp_hold_i   (comp_hold),
      .release_hold_i(release_hold),
      .replay_ready_i(replay_ready),
      .dec_go_i      (dec_go),
      .dec_i         (dec),
      .evict_free_i  (evict_free),
      .job_ready_i   (job_ready),
      .done_go_i     (done_go),
      .done_trk_i    (done_trk),
      .done_i        (done),
      .rd_ready_i    (rd_ready),
      .wr_ready_i    (wr_ready),
      .rd_done_go_i  (rd_done_go),
      .rd_done_i     (rd_done),
      .posted_go_i   (posted_go),
      .posted_trk_i  (posted_trk),
      .take_go_i     (take_go),
      .take_trk_i    (take_trk),
      .hdr_go_i      (hdr_go),
      .hdr_trk_i     (hdr_trk),
      .ack_go_i      (ack_go),
      .ack_trk_i     (ack_trk),
      .wdata_go_i    (wdata_go),
      .wdata_trk_i   (wdata_trk),
      .opnd_ready_i  (opnd_ready),
      .exec_ready_i  (exec_ready),
      .alu_go_i      (alu_go),
      .alu_trk_i     (alu_trk),
      .rsp_ready_i   (rsp_ready),
      .dat_ready_i   (dat_ready)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Pick the open tracker that has waited longest, or a random one
  function automatic trk_t pick(input logic [NumTrk-1:0] open, input logic [NumTrk-1:0][4:0] timer,
                                output logic due, input int bound);
    trk_t best;
    int   most;
    best = trk_t'($urandom);
    most = -1;
    for (int t = 0; t < NumTrk; t++) begin
      if (open[t] && int'(timer[t]) > most) begin
        best = trk_t'(t);
        most = int'(timer[t]);
      end
    end
    due = most >= bound - 2;
    return best;
  endfunction

  // Draw every choice at random each cycle, and give each owed event
  // before its bound runs out
  task automatic randomize_choices();
    logic due;
    logic [NumTrk-1:0] open;
    logic [NumTrk-1:0][4:0] timer;
    trk_t trk;

    alloc_go = ($urandom % 4) == 0;
    alloc = alloc_t'({$urandom, $urandom, $urandom, $urandom});
    alloc.trk = trk_t'($urandom);
    alloc.req.op = req_op_e'($urandom % 9);
    alloc.req.src = node_t'($urandom % (NumCaching + 1));
    alloc.err = ($urandom % 8) == 0 ? req_err_e'(1 + $urandom % 3) : ReqOk;
    spec_go = ($urandom % 2) == 0;
    chained = ($urandom % 3) == 0;
    rereport_go = ($urandom % 16) == 0;
    rereport_trk = trk_t'($urandom);
    post_hold = NumTrk'($urandom % 16 == 0 ? $urandom : 0);
    comp_hold = NumTrk'($urandom % 16 == 0 ? $urandom : 0);
    release_hold = NumTrk'($urandom % 16 == 0 ? $urandom : 0);

    // Chain wakes
    for (int t = 0; t < NumTrk; t++) begin
      open[t] = u_harness.waiting_q[t] && u_harness.busy[t] &&
          !(u_harness.rereport_valid_q && u_harness.rereport_trk_q == trk_t'(t));
      timer[t] = u_harness.wake_q[t];
    end
    wake_trk = pick(open, timer, due, u_harness.WakeBound);
    wake_go = due || ($urandom % 3) == 0;

    // Filter decisions
    open = u_harness.pending & u_harness.busy;
    for (int t = 0; t < NumTrk; t++) timer[t] = u_harness.decide_q[t];
    trk = pick(open, timer, due, u_harness.DecideBound);
    dec_go = due || ($urandom % 3) == 0;
    dec = sf_dec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    dec.trk = trk;
    dec.retry = u_harness.cancel[trk] || (!u_harness.looked[trk] && ($urandom % 4) == 0 &&
                                          u_harness.retries_q[trk] < 2'(u_harness.RetryBudget));
    if (dec.mem_read) dec.fwd = 1'b0;
    if (!dec.snp_wait) begin
      dec.snp2 = 1'b0;
      dec.fwd  = 1'b0;
    end
    if (!(u_harness.view[trk].op inside {ReqReadShared, ReqReadUnique, ReqReadOnce}))
      dec.fwd = 1'b0;
    if (!(u_harness.view[trk].op inside {ReqReadShared, ReqReadUnique, ReqReadOnce, ReqAtomic})) begin
      dec.send_data = 1'b0;
    end
    if (!(u_harness.view[trk].op inside {ReqWriteBack, ReqWriteFull, ReqWritePartial, ReqAtomic})) begin
      dec.wb_post = 1'b0;
    end
    evict_free = ($urandom % 3) == 0 ||
        int'(u_harness.evict_free_q) >= u_harness.EvictFreeBound - 2;

    // Snoop ends, memory answers, WriteData, CompAcks and atomic results
    open = u_harness.job_open;
    timer = u_harness.snoop_q;
    done_trk = pick(open, timer, due, u_harness.SnoopBound);
    done_go = due || ($urandom % 3) == 0;
    done = snp_done_t'($urandom);

    // A read never ends in the cycle its R beat is announced
    open = u_harness.read_open;
    if (u_harness.arrive_valid_q) open[u_harness.arrive_trk_q] = 1'b0;
    timer = u_harness.read_q;
    rd_done.trk = pick(open, timer, due, u_harness.ReadBound);
    rd_done_go = due || ($urandom % 3) == 0;
    rd_done.err = ($urandom % 8) == 0;
    rd_done.bypassed = ($urandom % 2) == 0 && u_harness.bypass_ok[rd_done.trk];

    open = u_harness.post_open;
    timer = u_harness.post_q;
    posted_trk = pick(open, timer, due, u_harness.PostBound);
    posted_go = due || ($urandom % 3) == 0;

    open = u_harness.wdata_exp;
    timer = u_harness.wdata_q;
    wdata_trk = pick(open, timer, due, u_harness.WriteDataBound);
    wdata_go = due || ($urandom % 2) == 0;

    open = u_harness.alu_open;
    timer = u_harness.alu_q;
    alu_trk = pick(open, timer, due, u_harness.AluBound);
    alu_go = due || ($urandom % 2) == 0;

    open = u_harness.ack_exp;
    timer = u_harness.ack_q;
    ack_trk[0] = pick(open, timer, due, u_harness.AckBound);
    ack_go[0] = due || ($urandom % 2) == 0;
    open[ack_trk[0]] = 1'b0;
    ack_trk[1] = pick(open, timer, due, u_harness.AckBound);
    ack_go[1] = due || ($urandom % 2) == 0;

    // Aim most R beats at a read that is still open
    take_go = ($urandom % 2) == 0;
    take_trk = trk_t'($urandom);
    for (int k = 0; k < 4 && !u_harness.read_open[take_trk]; k++) take_trk = trk_t'($urandom);
    hdr_go = ($urandom % 3) == 0;
    hdr_trk = trk_t'($urandom);

    // Port readies, in the harness's port order
    replay_ready = ($urandom % 2) == 0 || u_harness.stall_q[0] != '0;
    job_ready = ($urandom % 2) == 0 || u_harness.stall_q[1] != '0;
    rd_ready = ($urandom % 2) == 0 || u_harness.stall_q[2] != '0;
    wr_ready = ($urandom % 2) == 0 || u_harness.stall_q[3] != '0;
    rsp_ready = ($urandom % 2) == 0 || u_harness.stall_q[4] != '0;
    dat_ready = ($urandom % 2) == 0 || u_harness.stall_q[5] != '0;
    opnd_ready = ($urandom % 2) == 0 || u_harness.stall_q[6] != '0;
    exec_ready = ($urandom % 2) == 0 || u_harness.stall_q[7] != '0;
  endtask

  // Count allocations, lookups and releases, and the oldest tracker
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.alloc_valid) allocs++;
      if (u_harness.dec_valid && !u_harness.dec.retry) lookups++;
      releases += $countones(u_harness.release_sent & u_harness.busy);
      for (int t = 0; t < NumTrk; t++) begin
        if (u_harness.busy[t] && int'(u_harness.age_q[t]) > oldest)
          oldest = int'(u_harness.age_q[t]);
      end
      if (u_harness.age_bad != '0 || u_harness.rank_bad != '0 || u_harness.timer_bad != '0 ||
          u_harness.place_bad != '0 || u_harness.arb_bad != '0 || u_harness.order_bad != '0 ||
          u_harness.stall_bad) begin
        failures++;
      end
    end
  end

  // Follow one tracker's remaining time with +follow=<tracker>
  int follow = -1;

  always @(negedge clk) begin
    if (rst_n && follow >= 0 && u_harness.busy[follow]) begin
      $display(
          "follow: %0t, age %0d, place %0d, job %0d, memory %0d, write %0d, answer %0d, close %0d, hold %0d, state %h",
          $time, u_harness.age_q[follow], u_harness.place_left[follow], u_harness.job_left[follow],
          u_harness.memory_left[follow], u_harness.write_left[follow],
          u_harness.answer_left[follow], u_harness.close_left[follow], u_harness.hold_left[follow],
          u_harness.view[follow]);
    end
  end

  // Report each failing check before its assertion stops the run
  always @(negedge clk) begin
    if (rst_n && (u_harness.age_bad != '0 || u_harness.rank_bad != '0 ||
                  u_harness.timer_bad != '0 || u_harness.place_bad != '0 ||
                  u_harness.arb_bad != '0 || u_harness.order_bad != '0 || u_harness.stall_bad)) begin
      $display("check: %0t, age %b, rank %b, timer %b, place %b, arbiter %b, order %b, stall %b",
               $time, u_harness.age_bad, u_harness.rank_bad, u_harness.timer_bad,
               u_harness.place_bad, u_harness.arb_bad, u_harness.order_bad, u_harness.stall_bad);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("follow=%d", follow));
    void'($urandom(seed));
    allocs = 0;
    releases = 0;
    lookups = 0;
    oldest = 0;
    failures = 0;
    rst_n = 1'b0;
    randomize_choices();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int c = 1; c <= Cycles; c++) begin
      @(negedge clk);
      randomize_choices();
      if (c % Report == 0) begin
        $display("progress: cycle %0d, %0d allocations, %0d lookups, %0d releases", c, allocs,
                 lookups, releases);
      end
    end
    @(posedge clk);
    $display("done: %0d allocations, %0d lookups, %0d releases, oldest tracker %0d cycles", allocs,
             lookups, releases, oldest);
    if (failures == 0 && releases >= 100 && lookups >= 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d failing cycles", failures);
    end
    $finish;
  end

endmodule
