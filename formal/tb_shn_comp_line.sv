// Random run of the line harness
module tb_shn_comp_line
  import shn_pkg::*;
  import shn_cfg_pkg::*;
;

  localparam int Cycles = 20000;
  localparam int Report = 5000;

  logic clk;
  logic rst_n;
  logic req_go;
  req_flit_t req_flit;
  logic rsp_ready;
  logic init_busy;
  agent_mask_t active;
  logic offb_valid;
  agent_t offb_agent;
  logic evict_ins_go;
  evict_t evict_ins_idx;
  line_t evict_ins_addr;
  line_t [NumEvict-1:0] evict_free_addr;
  logic evict_release_go;
  evict_t evict_release_idx;
  logic spec_go;
  logic replay_ready;
  logic dec_go;
  sf_dec_t dec;
  logic evict_free;
  logic job_ready;
  logic snp_done_valid;
  snp_done_t snp_done;
  logic rd_req_ready;
  logic wr_req_ready;
  logic rd_done_go;
  rd_done_t rd_done;
  logic wr_posted_valid;
  slot_t wr_posted;
  logic rd_take_go;
  trk_t rd_take_trk;
  logic hdr_req_valid;
  trk_t hdr_req_trk;
  logic [RspInLanes-1:0] compack_valid;
  trk_t [RspInLanes-1:0] compack_trk;
  logic wdata_valid;
  trk_t wdata_trk;
  logic opnd_req_ready;
  logic exec_ready;
  logic alu_done_valid;
  trk_t alu_done_trk;
  logic trk_rsp_ready;
  logic trk_dat_ready;

  shn_comp_line u_harness (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .req_go_i           (req_go),
      .req_flit_i         (req_flit),
      .rsp_ready_i        (rsp_ready),
      .init_busy_i        (init_busy),
      .active_i           (active),
      .offb_valid_i       (offb_valid),
      .offb_agent_i       (offb_agent),
      .evict_ins_go_i     (evict_ins_go),
      .evict_ins_idx_i    (evict_ins_idx),
      .evict_ins_addr_i   (evict_ins_addr),
      .evict_free_addr_i  (evict_free_addr),
      .evict_release_go_i (evict_release_go),
      .evict_release_idx_i(evict_release_idx),
      .spec_go_i          (spec_go),
      .replay_ready_i     (replay_ready),
      .dec_go_i           (dec_go),
      .dec_i              (dec),
      .evict_free_i       (evict_free),
      .job_ready_i        (job_ready),
      .snp_done_valid_i   (snp_done_valid),
      .snp_done_i         (snp_done),
      .rd_req_ready_i     (rd_req_ready),
      .wr_req_ready_i     (wr_req_ready),
      .rd_done_go_i       (rd_done_go),
      .rd_done_i          (rd_done),
      .wr_posted_valid_i  (wr_posted_valid),
      .wr_posted_i        (wr_posted),
      .rd_take_go_i       (rd_take_go),
      .rd_take_trk_i      (rd_take_trk),
      .hdr_req_valid_i    (hdr_req_valid),
      .hdr_req_trk_i      (hdr_req_trk),
      .compack_valid_i    (compack_valid),
      .compack_trk_i      (compack_trk),
      .wdata_valid_i      (wdata_valid),
      .wdata_trk_i        (wdata_trk),
      .opnd_req_ready_i   (opnd_req_ready),
      .exec_ready_i       (exec_ready),
      .alu_done_valid_i   (alu_done_valid),
      .alu_done_trk_i     (alu_done_trk),
      .trk_rsp_ready_i    (trk_rsp_ready),
      .trk_dat_ready_i    (trk_dat_ready)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Draw one of the two lines of the proofs
  function automatic line_t pick_line();
    return ($urandom % 2) == 0 ? line_t'('h4) : line_t'('h8);
  endfunction

  // Draw the free eviction lines and the R beats from a generator of their
  // own, so that each seed keeps the draws of every other choice
  int unsigned side_state;

  function automatic int unsigned side_draw();
    side_state ^= side_state << 13;
    side_state ^= side_state >> 17;
    side_state ^= side_state << 5;
    return side_state;
  endfunction

  // Pick a free value for every choice, with the lines and agents of the
  // proofs so that requests meet on a line. The choices keep to the rules
  // that the units check in simulation, which the proof does not need.
  task automatic randomize_choices();
    logic [NumTrk-1:0] ack_expected;
    req_go = ($urandom % 2) == 0;
    req_flit = '0;
    req_flit.op = req_op_e'($urandom % 8);
    req_flit.src = node_t'($urandom % (NumCaching + 1));
    req_flit.txn = txn_t'($urandom);
    req_flit.addr = pick_line();
    req_flit.qos = qos_t'($urandom);
    req_flit.allow_retry = 1'b1;

    // Hold new requests of an agent with retries owed, and resend once granted
    if (retries[req_flit.src][0] + retries[req_flit.src][1] != 0) begin
      req_go = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (grants[req_flit.src][k] != 0) begin
          req_go = 1'b1;
          req_flit.qos = qos_t'(k);
          req_flit.allow_retry = 1'b0;
        end
      end
    end
    req_flit.stream = stream_t'($urandom);
    rsp_ready = ($urandom % 4) != 0;
    active = ($urandom % 32) == 0 ? agent_mask_t'($urandom) : '1;
    offb_valid = ($urandom % 64) == 0;
    offb_agent = agent_t'($urandom);
    evict_ins_go = ($urandom % 16) == 0;
    evict_ins_idx = evict_t'($urandom);
    evict_ins_addr = pick_line();
    for (int e = 0; e < NumEvict; e++) begin
      evict_free_addr[e] = side_draw() % 2 == 0 ? line_t'('h4) : line_t'('h8);
    end
    evict_release_go = ($urandom % 8) == 0;
    evict_release_idx = evict_t'($urandom);
    spec_go = ($urandom % 4) != 0;
    replay_ready = ($urandom % 2) == 0;
    dec_go = ($urandom % 2) == 0;
    dec = sf_dec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    dec.trk = trk_t'($urandom);
    dec.retry = ($urandom % 4) == 0;
    dec.snp2 = 1'b0;
    dec.fwd = 1'b0;
    dec.wb_post = 1'b0;
    dec.job.own_valid = 1'b0;

    // Decide a write as the filter pipeline does. An I/O write that answered
    // with CompData or skipped its memory write would never pass the Comp and
    // post steps of its stream, and every later write of the stream would wait.
    if (op_q[dec.trk] inside {ReqWriteFull, ReqWritePartial}) begin
      dec.wb_post   = 1'b1;
      dec.send_data = 1'b0;
      dec.mem_read  = 1'b0;
    end
    evict_free = ($urandom % 2) == 0;
    job_ready = ($urandom % 2) == 0;
    snp_done_valid = ($urandom % 4) == 0;
    snp_done = snp_done_t'($urandom);
    rd_req_ready = ($urandom % 2) == 0;
    wr_req_ready = ($urandom % 2) == 0;
    rd_done_go = ($urandom % 2) == 0;
    rd_done = rd_done_t'($urandom);
    rd_done.err = ($urandom % 16) == 0;
    rd_done.bypassed = 1'b0;
    wr_posted_valid = write_sent_q;
    wr_posted = write_slot_q;
    rd_take_go = side_draw() % 2 == 0;
    rd_take_trk = trk_t'(side_draw());
    hdr_req_trk = trk_t'($urandom);
    hdr_req_valid = 1'($urandom) && u_harness.state_busy[hdr_req_trk];
    ack_expected = u_harness.ack_exp;
    for (int l = 0; l < RspInLanes; l++) begin
      compack_trk[l]   = trk_t'($urandom);
      compack_valid[l] = ($urandom % 3) == 0;
      if (!ack_expected[compack_trk[l]]) compack_valid[l] = 1'b0;
      ack_expected[compack_trk[l]] = 1'b0;
    end
    wdata_trk   = trk_t'($urandom);
    wdata_valid = ($urandom % 3) == 0;
    if (!u_harness.wdata_exp[wdata_trk]) wdata_valid = 1'b0;
    opnd_req_ready = 1'($urandom);
    exec_ready = 1'($urandom);
    alu_done_valid = 1'b0;
    alu_done_trk = '0;
    trk_rsp_ready = ($urandom % 4) != 0;
    trk_dat_ready = ($urandom % 4) != 0;
  endtask

  // Record the operation of each allocated tracker
  req_op_e op_q[NumTrk];

  always_ff @(posedge clk) begin
    if (u_harness.alloc_valid) op_q[u_harness.alloc.trk] <= u_harness.alloc.req.op;
  end

  // Post every memory write in the cycle after it is taken
  logic  write_sent_q;
  slot_t write_slot_q;

  always_ff @(posedge clk) begin
    write_sent_q <= rst_n && u_harness.wr_req_valid && wr_req_ready;
    write_slot_q <= u_harness.wr_req.slot;
  end

  // Count the retries and grants of each agent per class. A resend spends
  // one of each.
  int grants[NumCaching+1][2];
  int retries[NumCaching+1][2];
  logic grant_seen;
  logic retry_seen;
  logic resend_sent;

  assign grant_seen = u_harness.ing_rsp_valid && rsp_ready &&
      u_harness.ing_rsp.op == RspCreditGrant;
  assign retry_seen = u_harness.ing_rsp_valid && rsp_ready && u_harness.ing_rsp.op == RspRetryAck;
  assign resend_sent = u_harness.req_valid && !req_flit.allow_retry;

  always_ff @(posedge clk) begin
    for (int a = 0; a <= NumCaching; a++) begin
      for (int k = 0; k < 2; k++) begin
        if (!rst_n) begin
          grants[a][k]  <= 0;
          retries[a][k] <= 0;
        end else begin
          grants[a][k] <= grants[a][k] +
              int'(grant_seen && int'(u_harness.ing_rsp.tgt) == a &&
                   int'(u_harness.ing_rsp.qos) == k) -
              int'(resend_sent && int'(req_flit.src) == a && int'(req_flit.qos) == k);
          retries[a][k] <= retries[a][k] +
              int'(retry_seen && int'(u_harness.ing_rsp.tgt) == a &&
                   int'(u_harness.ing_rsp.qos) == k) -
              int'(resend_sent && int'(req_flit.src) == a && int'(req_flit.qos) == k);
        end
      end
    end
  end

  int allocs;
  int lookups;
  int releases;
  int seed;

  // Count allocations, lookups and releases that passed the checks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocs   <= 0;
      lookups  <= 0;
      releases <= 0;
    end else begin
      allocs   <= allocs + int'(u_harness.alloc_valid);
      lookups  <= lookups + int'(u_harness.lookup_valid);
      releases <= releases + $countones(u_harness.release_valid);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    side_state = 32'h9e37_79b9 ^ seed;
    rst_n = 1'b0;
    init_busy = 1'b1;
    randomize_choices();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Run with fresh choices every cycle, after a short initialization sweep
    for (int cycle = 1; cycle <= Cycles; cycle++) begin
      @(negedge clk);
      randomize_choices();
      init_busy = cycle < 4;
      if (cycle % Report == 0) begin
        $display("cycle %0d: %0d allocations, %0d lookups, %0d releases", cycle, allocs, lookups,
                 releases);
      end
    end

    // Require traffic, so the checks above had work to do
    $display("done: %0d allocations, %0d lookups, %0d releases", allocs, lookups, releases);
    if (allocs < 100 || lookups < 100 || releases < 100) begin
      $display("TEST FAILED: too little traffic");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
