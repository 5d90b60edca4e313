// Snoop unit and response receiver harness
module shn_comp_snoop
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // job choices, one set per source
    input logic     [2:0]      job_try_i,
    input logic     [2:0][2:0] job_entry_i,
    input snp_job_t [2:0]      job_i,

    // snoop link choices
    input logic snp_credit_go_i,

    // answer choices, one set per channel: DAT first, then each RSP lane
    input logic    [SnpRspPorts-1:0]      answer_go_i,
    input logic    [SnpRspPorts-1:0]      answer_agent_i,
    input logic    [SnpRspPorts-1:0][2:0] answer_entry_i,
    input logic    [SnpRspPorts-1:0]      answer_flag_i,
    input cstate_e [SnpRspPorts-1:0]      answer_state_i,

    // other traffic on the same links
    input rsp_flit_t [RspInLanes-1:0] rsp_other_i,
    input dat_flit_t                  dat_other_i,

    // neighbour outputs left free
    input logic                     init_busy_i,
    input agent_mask_t              active_i,
    input logic                     alloc_valid_i,
    input trk_t                     alloc_trk_i,
    input node_t                    alloc_src_i,
    input logic        [NumTrk-1:0] ack_exp_i,
    input logic        [NumTrk-1:0] wdata_exp_i,
    input logic        [NumTrk-1:0] opnd_exp_i
);

  localparam int NumEntries = NumTrk + NumEvict;
  localparam int NumSources = 3;
  localparam int NumPorts = SnpRspPorts;
  localparam int PortDat = 0;
  localparam int MaxSnpCredits = 15;
  localparam int SnpCreditW = $clog2(MaxSnpCredits + 1);
  localparam int CreditW = $clog2(RspInDepth + 1);

  typedef enum logic [1:0] {
    AnsIdle   = 2'd0,
    AnsOwed   = 2'd1,
    AnsFlight = 2'd2
  } answer_e;

  // entry of a home transaction, trackers first
  function automatic int entry_of(input htxn_t htxn);
    if (htxn[HtxnW-1]) return NumTrk + int'(htxn[EvictW-1:0]);
    return int'(htxn[TrkW-1:0]);
  endfunction

  function automatic htxn_t htxn_of(input logic [2:0] entry);
    if (int'(entry) >= NumTrk) return evict_htxn(evict_t'(int'(entry) - NumTrk));
    return trk_htxn(trk_t'(entry));
  endfunction

  // a transaction field that names a tracker or eviction entry exactly
  function automatic logic txn_known(input txn_t txn);
    return entry_of(htxn_t'(txn)) < NumEntries &&
        txn == txn_t'(htxn_of(3'(entry_of(htxn_t'(txn)))));
  endfunction

  // ------------------------------------------------------------------
  // Units under proof
  // ------------------------------------------------------------------

  logic [NumSources-1:0] job_valid;
  snp_job_t [NumSources-1:0] job;
  logic [NumSources-1:0] job_ready;
  logic snp_valid;
  snp_flit_t snp_flit;
  logic snp_credit;
  logic [RspInLanes-1:0] rsp_valid;
  rsp_flit_t [RspInLanes-1:0] rsp_flit;
  logic [RspInLanes-1:0] rsp_credit;
  logic dat_valid;
  dat_flit_t dat_flit;
  logic dat_credit;
  logic [NumPorts-1:0] snp_rsp_valid;
  snp_rsp_t [NumPorts-1:0] snp_rsp;
  logic [NumTrk-1:0] exp_trk;
  logic [NumEvict-1:0] exp_evict;
  logic done_valid;
  snp_done_t done;
  logic [NumPorts-1:0] snoop_err_valid;
  err_evt_t [NumPorts-1:0] snoop_err;
  logic [NumPorts-1:0] rx_err_valid;
  err_evt_t [NumPorts-1:0] rx_err;
  logic unused_rx_outputs;

  shn_snoop u_snoop (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sf_job_valid_i   (job_valid[0]),
      .sf_job_i         (job[0]),
      .sf_job_ready_o   (job_ready[0]),
      .trk_job_valid_i  (job_valid[1]),
      .trk_job_i        (job[1]),
      .trk_job_ready_o  (job_ready[1]),
      .evict_job_valid_i(job_valid[2]),
      .evict_job_i      (job[2]),
      .evict_job_ready_o(job_ready[2]),
      .snp_valid_o      (snp_valid),
      .snp_flit_o       (snp_flit),
      .snp_credit_i     (snp_credit),
      .snp_rsp_valid_i  (snp_rsp_valid),
      .snp_rsp_i        (snp_rsp),
      .exp_trk_o        (exp_trk),
      .exp_evict_o      (exp_evict),
      .done_valid_o     (done_valid),
      .done_o           (done),
      .active_i         (active_i),
      .err_valid_o      (snoop_err_valid),
      .err_o            (snoop_err)
  );

  logic [RspInLanes-1:0] compack_valid;
  trk_t [RspInLanes-1:0] compack_trk;
  logic wdata_valid;
  trk_t wdata_trk;
  logic buf_wr_valid;
  buf_wr_t buf_wr;
  logic opnd_wr_valid;

  shn_rsp_rx u_rsp_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rsp_valid_i    (rsp_valid),
      .rsp_flit_i     (rsp_flit),
      .rsp_credit_o   (rsp_credit),
      .dat_valid_i    (dat_valid),
      .dat_flit_i     (dat_flit),
      .dat_credit_o   (dat_credit),
      .dat_hold_i     (1'b0),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_trk_i    (alloc_trk_i),
      .alloc_src_i    (alloc_src_i),
      .ack_exp_i      (ack_exp_i),
      .wdata_exp_i    (wdata_exp_i),
      .opnd_exp_i     (opnd_exp_i),
      .snp_exp_trk_i  (exp_trk),
      .snp_exp_evict_i(exp_evict),
      .compack_valid_o(compack_valid),
      .compack_trk_o  (compack_trk),
      .wdata_valid_o  (wdata_valid),
      .wdata_trk_o    (wdata_trk),
      .snp_rsp_valid_o(snp_rsp_valid),
      .snp_rsp_o      (snp_rsp),
      .buf_wr_valid_o (buf_wr_valid),
      .buf_wr_o       (buf_wr),
      .opnd_wr_valid_o(opnd_wr_valid),
      .init_busy_i    (init_busy_i),
      .err_valid_o    (rx_err_valid),
      .err_o          (rx_err)
  );

  assign unused_rx_outputs = ^{compack_valid, compack_trk, wdata_valid, wdata_trk, buf_wr_valid,
                               buf_wr, opnd_wr_valid, snoop_err};

  // ------------------------------------------------------------------
  // Job sources
  // ------------------------------------------------------------------

  logic [NumEntries-1:0] open_q;
  logic [NumEntries-1:0] open_now;
  logic [NumEntries-1:0] accept;
  int done_entry;

  assign done_entry = entry_of(done.htxn);

  // Close a job in the cycle its completion is reported
  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      open_now[e] = open_q[e] && !(done_valid && done_entry == e);
    end
  end

  // Offer only jobs of closed transactions with a known entry
  always_comb begin
    accept = '0;
    for (int s = 0; s < NumSources; s++) begin
      job[s] = job_i[s];
      job[s].htxn = htxn_of(job_entry_i[s]);
      job_valid[s] = job_try_i[s] && int'(job_entry_i[s]) < NumEntries && !open_now[job_entry_i[s]];
      if (job_valid[s] && job_ready[s]) accept[job_entry_i[s]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_now | accept;
    end
  end

  // ------------------------------------------------------------------
  // Abstract agents
  // ------------------------------------------------------------------

  answer_e answer_q[NumCaching][NumEntries];
  logic [SnpCreditW-1:0] snp_owed_q;
  logic [SnpCreditW-1:0] snp_depth_q;
  logic snp_credit_grow;
  logic [CreditW-1:0] credit_q[NumPorts];
  logic [NumPorts-1:0] credit_in;
  logic [NumPorts-1:0] answer;
  logic [NumPorts-1:0] other;
  logic [NumPorts-1:0] send;
  int answer_entry[NumPorts];
  int snp_entry;
  logic snp_credit_valid;

  assign snp_entry = entry_of(htxn_t'(snp_flit.txn));

  // Answer a snoop that is owed, once, on the first channel that picks it
  always_comb begin
    for (int c = 0; c < NumPorts; c++) begin
      answer_entry[c] = int'(answer_entry_i[c]);
      answer[c] = answer_go_i[c] && credit_q[c] != '0 && answer_entry[c] < NumEntries &&
          (answer_q[answer_agent_i[c]][answer_entry[c]] == AnsOwed ||
           (snp_valid && snp_flit.tgt == node_t'(answer_agent_i[c]) && snp_entry == answer_entry[c]));
      for (int lower = 0; lower < c; lower++) begin
        if (answer[lower] && answer_agent_i[lower] == answer_agent_i[c] &&
            answer_entry[lower] == answer_entry[c]) begin
          answer[c] = 1'b0;
        end
      end
    end
  end

  // Send other traffic when no answer takes the link
  always_comb begin
    other[PortDat] = !answer_go_i[PortDat] && dat_other_i.hdr.op != DatSnpRespData &&
        credit_q[PortDat] != '0;
    credit_in[PortDat] = dat_credit;
    for (int lane = 0; lane < RspInLanes; lane++) begin
      other[PortDat+1+lane] = !answer_go_i[PortDat+1+lane] && rsp_other_i[lane].op != RspSnpResp &&
          credit_q[PortDat+1+lane] != '0;
      credit_in[PortDat+1+lane] = rsp_credit[lane];
    end
    send = answer | other;
  end

  always_comb begin
    dat_valid = send[PortDat];
    dat_flit  = dat_other_i;
    if (answer[PortDat]) begin
      dat_flit.hdr.op = DatSnpRespData;
      dat_flit.hdr.src = node_t'(answer_agent_i[PortDat]);
      dat_flit.hdr.txn = txn_t'(htxn_of(answer_entry_i[PortDat]));
      dat_flit.hdr.state = answer_state_i[PortDat];
      dat_flit.hdr.dirty = answer_flag_i[PortDat];
    end

    for (int lane = 0; lane < RspInLanes; lane++) begin
      rsp_valid[lane] = send[PortDat+1+lane];
      rsp_flit[lane]  = rsp_other_i[lane];
      if (answer[PortDat+1+lane]) begin
        rsp_flit[lane].op = RspSnpResp;
        rsp_flit[lane].src = node_t'(answer_agent_i[PortDat+1+lane]);
        rsp_flit[lane].txn = txn_t'(htxn_of(answer_entry_i[PortDat+1+lane]));
        rsp_flit[lane].state = answer_state_i[PortDat+1+lane];
        rsp_flit[lane].fwd = answer_flag_i[PortDat+1+lane];
      end
    end
  end

  // Return a credit per snoop, and grow the link to any depth up to 15 at
  // any pace, as an agent may
  assign snp_credit_grow = snp_credit_go_i && snp_owed_q == '0 && int'(snp_depth_q) < MaxSnpCredits;
  assign snp_credit_valid = snp_credit_go_i && (snp_owed_q != '0 || snp_credit_grow);
  assign snp_credit = snp_credit_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_owed_q  <= '0;
      snp_depth_q <= '0;
      for (int c = 0; c < NumPorts; c++) credit_q[c] <= '0;
      for (int a = 0; a < NumCaching; a++) begin
        for (int e = 0; e < NumEntries; e++) answer_q[a][e] <= AnsIdle;
      end
    end else begin
      snp_owed_q  <= snp_owed_q + SnpCreditW'(snp_valid) - SnpCreditW'(snp_credit_valid && !snp_credit_grow);
      snp_depth_q <= snp_depth_q + SnpCreditW'(snp_credit_grow);
      for (int c = 0; c < NumPorts; c++) begin
        credit_q[c] <= credit_q[c] + CreditW'(credit_in[c]) - CreditW'(send[c]);
      end
      for (int a = 0; a < NumCaching; a++) begin
        for (int e = 0; e < NumEntries; e++) begin
          if (snp_valid && int'(snp_flit.tgt) == a && snp_entry == e) answer_q[a][e] <= AnsOwed;
          for (int c = 0; c < NumPorts; c++) begin
            if (answer[c] && int'(answer_agent_i[c]) == a && answer_entry[c] == e) begin
              answer_q[a][e] <= AnsFlight;
            end
          end
          for (int p = 0; p < NumPorts; p++) begin
            if (snp_rsp_valid[p] && int'(snp_rsp[p].src) == a && entry_of(
                    snp_rsp[p].htxn
                ) == e) begin
              answer_q[a][e] <= AnsIdle;
            end
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Fields of each answer and flags of each job
  // ------------------------------------------------------------------

  logic answer_fwd_q[NumCaching][NumEntries];
  logic answer_data_q[NumCaching][NumEntries];
  logic answer_dirty_q[NumCaching][NumEntries];
  logic [NumEntries-1:0] seen_fwd_q;
  logic [NumEntries-1:0] seen_data_q;
  logic [NumEntries-1:0] seen_dirty_q;
  int out_entry[NumPorts];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) out_entry[p] = entry_of(snp_rsp[p].htxn);
  end

  // Record what each answer carries when it is sent
  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumCaching; a++) begin
      for (int e = 0; e < NumEntries; e++) begin
        for (int c = 0; c < NumPorts; c++) begin
          if (answer[c] && int'(answer_agent_i[c]) == a && answer_entry[c] == e) begin
            answer_fwd_q[a][e]   <= c != PortDat && answer_flag_i[c];
            answer_data_q[a][e]  <= c == PortDat;
            answer_dirty_q[a][e] <= c == PortDat && answer_flag_i[c];
          end
        end
      end
    end
  end

  // Collect the flags of the answers handed on for each job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_fwd_q   <= '0;
      seen_data_q  <= '0;
      seen_dirty_q <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        if (accept[e]) begin
          seen_fwd_q[e]   <= 1'b0;
          seen_data_q[e]  <= 1'b0;
          seen_dirty_q[e] <= 1'b0;
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (snp_rsp_valid[p] && out_entry[p] == e) begin
            if (snp_rsp[p].fwd) seen_fwd_q[e] <= 1'b1;
            if (snp_rsp[p].data) seen_data_q[e] <= 1'b1;
            if (snp_rsp[p].dirty) seen_dirty_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------

  logic [NumEntries-1:0] answers_left;
  logic snp_bad;
  logic deliver_bad;
  logic done_bad;
  logic flags_bad;
  logic drop_bad;
  logic credit_bad;
  logic ok_exact;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      answers_left[e] = 1'b0;
      for (int a = 0; a < NumCaching; a++) begin
        if (answer_q[a][e] != AnsIdle) answers_left[e] = 1'b1;
      end
    end
  end

  // Snoop a caching agent once per job, and only for an open job
  assign snp_bad = snp_valid && (!txn_known(
      snp_flit.txn
  ) || !is_caching(
      snp_flit.tgt
  ) || !open_q[snp_entry] || answer_q[agent_t'(snp_flit.tgt)][snp_entry] != AnsIdle);

  // Hand on only answers that the agents sent, once and unchanged
  always_comb begin
    deliver_bad = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (snp_rsp_valid[p]) begin
        if (!txn_known(txn_t'(snp_rsp[p].htxn)) || !is_caching(snp_rsp[p].src)) begin
          deliver_bad = 1'b1;
        end else if (answer_q[agent_t'(snp_rsp[p].src)][out_entry[p]] != AnsFlight ||
                     snp_rsp[p].fwd != answer_fwd_q[agent_t'(snp_rsp[p].src)][out_entry[p]] ||
                     snp_rsp[p].data != answer_data_q[agent_t'(snp_rsp[p].src)][out_entry[p]] ||
                     snp_rsp[p].dirty != answer_dirty_q[agent_t'(snp_rsp[p].src)][out_entry[p]]) begin
          deliver_bad = 1'b1;
        end
        for (int lower = 0; lower < p; lower++) begin
          if (snp_rsp_valid[lower] && snp_rsp[lower].src == snp_rsp[p].src &&
              snp_rsp[lower].htxn == snp_rsp[p].htxn) begin
            deliver_bad = 1'b1;
          end
        end
      end
    end
  end

  // Report each job once, after its last answer
  assign done_bad = done_valid && (!open_q[done_entry] || answers_left[done_entry]);

  assign flags_bad = done_valid && (done.fwd != seen_fwd_q[done_entry] ||
      done.data != seen_data_q[done_entry] || done.dirty != seen_dirty_q[done_entry]);

  // Drop no answer in either unit
  always_comb begin
    drop_bad = snoop_err_valid != '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (rx_err_valid[p] && rx_err[p].info[18:16] ==
          (p == PortDat ? 3'(DatSnpRespData) : 3'(RspSnpResp))) begin
        drop_bad = 1'b1;
      end
    end
  end

  assign credit_bad = snp_owed_q > snp_depth_q;

  assign ok_exact = !snp_bad && !deliver_bad && !done_bad && !flags_bad && !drop_bad && !credit_bad;

  // ------------------------------------------------------------------
  // Strengthening invariants
  // ------------------------------------------------------------------

  localparam int JobDepth = SnpJobDepth;

  // Follow the job FIFO at its ports with a reference queue. The FIFO is
  // then taken to show the queue's head and count, which
  // formal/shn_comp_fifo.sv proves for the same instance parameters, so the
  // harness holds for every depth and storage form.
  snp_job_t [JobDepth-1:0] job_slot;
  logic [$clog2(JobDepth+1)-1:0] job_slot_count;
  logic [JobDepth-1:0] job_slot_valid;
  logic [RspInLanes-1:0] lane_credit_bad;
  logic job_view_bad;
  logic fifo_use_bad;

  shn_comp_queue #(
      .T    (snp_job_t),
      .Depth(JobDepth)
  ) u_job_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (u_snoop.u_job_fifo.push_i),
      .data_i (u_snoop.u_job_fifo.data_i),
      .pop_i  (u_snoop.u_job_fifo.pop_i),
      .slot_o (job_slot),
      .count_o(job_slot_count)
  );

  always_comb begin
    for (int i = 0; i < JobDepth; i++) job_slot_valid[i] = i < int'(job_slot_count);
  end

  assign job_view_bad = u_snoop.u_job_fifo.count_o != job_slot_count ||
      u_snoop.u_job_fifo.empty_o != (job_slot_count == '0) ||
      (job_slot_count != '0 && u_snoop.u_job_fifo.data_o != job_slot[0]);

  // Keep the job FIFO to the push and pop rules of the refinement proof
  assign fifo_use_bad = int'(job_slot_count) > JobDepth ||
      (u_snoop.u_job_fifo.push_i && u_snoop.u_job_fifo.full_o && !u_snoop.u_job_fifo.pop_i) ||
      (u_snoop.u_job_fifo.pop_i && u_snoop.u_job_fifo.empty_o);

  // Stop on another lane count, because the copy count names both lanes
  if (RspInLanes != 2) begin : g_lane_count
    $error("the snoop harness reads exactly two RSP lanes");
  end

  // Read each link's input register as a buffer of one slot, because every
  // flit leaves the register in the cycle after it arrives
  dat_hdr_t dat_slot;
  logic dat_slot_valid;

  assign dat_slot = u_rsp_rx.dat_flit_q.hdr;
  assign dat_slot_valid = u_rsp_rx.dat_valid_q;

  for (genvar lane = 0; lane < RspInLanes; lane++) begin : g_lane_state
    rsp_flit_t slot;
    logic slot_valid;

    assign slot = u_rsp_rx.rsp_flit_q[lane];
    assign slot_valid = u_rsp_rx.rsp_valid_q[lane];

    // Tie each lane's register and credits to the agents' own credit counter
    assign lane_credit_bad[lane] = int'(credit_q[PortDat+1+lane]) +
        int'(u_rsp_rx.rsp_count[lane]) + int'(u_rsp_rx.rsp_owed_q[lane]) +
        int'(u_rsp_rx.rsp_credit_q[lane]) != (u_rsp_rx.started_q ? RspInDepth : 0);
  end

  // Count the copies of each answer between the links and the snoop unit.
  // The counts are wide enough for every slot at once, because a narrower
  // count can wrap in the induction step and hide duplicate answers.
  localparam int CopyW = $clog2(RspInLanes + 1 + SnpRspPorts + 1);
  localparam int JobCopyW = $clog2(JobDepth + 1);

  logic [CopyW-1:0] answer_copies[NumCaching][NumEntries];
  logic [JobCopyW-1:0] job_copies[NumEntries];
  logic [NumEntries-1:0] head_sent_ok;
  logic slot_bad;

  always_comb begin
    slot_bad = 1'b0;
    for (int a = 0; a < NumCaching; a++) begin
      for (int e = 0; e < NumEntries; e++) answer_copies[a][e] = '0;
    end
    for (int e = 0; e < NumEntries; e++) job_copies[e] = '0;

    if (g_lane_state[0].slot_valid && g_lane_state[0].slot.op == RspSnpResp) begin
      if (!is_caching(g_lane_state[0].slot.src) || !txn_known(g_lane_state[0].slot.txn)) begin
        slot_bad = 1'b1;
      end else begin
        answer_copies[agent_t'(g_lane_state[0].slot.src)][entry_of(
            htxn_t'(g_lane_state[0].slot.txn)
        )] += 1;
        if (g_lane_state[0].slot.fwd != answer_fwd_q[agent_t'(g_lane_state[0].slot.src)][entry_of(
                htxn_t'(g_lane_state[0].slot.txn)
            )] || answer_data_q[agent_t'(g_lane_state[0].slot.src)][entry_of(
                htxn_t'(g_lane_state[0].slot.txn)
            )] || answer_dirty_q[agent_t'(g_lane_state[0].slot.src)][entry_of(
                htxn_t'(g_lane_state[0].slot.txn)
            )]) begin
          slot_bad = 1'b1;
        end
      end
    end

    if (g_lane_state[1].slot_valid && g_lane_state[1].slot.op == RspSnpResp) begin
      if (!is_caching(g_lane_state[1].slot.src) || !txn_known(g_lane_state[1].slot.txn)) begin
        slot_bad = 1'b1;
      end else begin
        answer_copies[agent_t'(g_lane_state[1].slot.src)][entry_of(
            htxn_t'(g_lane_state[1].slot.txn)
        )] += 1;
        if (g_lane_state[1].slot.fwd != answer_fwd_q[agent_t'(g_lane_state[1].slot.src)][entry_of(
                htxn_t'(g_lane_state[1].slot.txn)
            )] || answer_data_q[agent_t'(g_lane_state[1].slot.src)][entry_of(
                htxn_t'(g_lane_state[1].slot.txn)
            )] || answer_dirty_q[agent_t'(g_lane_state[1].slot.src)][entry_of(
                htxn_t'(g_lane_state[1].slot.txn)
            )]) begin
          slot_bad = 1'b1;
        end
      end
    end

    if (dat_slot_valid && dat_slot.op == DatSnpRespData) begin
      if (!is_caching(dat_slot.src) || !txn_known(dat_slot.txn)) begin
        slot_bad = 1'b1;
      end else begin
        answer_copies[agent_t'(dat_slot.src)][entry_of(htxn_t'(dat_slot.txn))] += 1;
        if (dat_slot.dirty != answer_dirty_q[agent_t'(dat_slot.src)][entry_of(
                htxn_t'(dat_slot.txn)
            )] || !answer_data_q[agent_t'(dat_slot.src)][entry_of(
                htxn_t'(dat_slot.txn)
            )] || answer_fwd_q[agent_t'(dat_slot.src)][entry_of(
                htxn_t'(dat_slot.txn)
            )]) begin
          slot_bad = 1'b1;
        end
      end
    end

    for (int p = 0; p < NumPorts; p++) begin
      if (snp_rsp_valid[p] && is_caching(snp_rsp[p].src) && out_entry[p] < NumEntries) begin
        answer_copies[agent_t'(snp_rsp[p].src)][out_entry[p]] += 1;
      end
    end

    for (int i = 0; i < JobDepth; i++) begin
      if (job_slot_valid[i]) begin
        if (!txn_known(txn_t'(job_slot[i].htxn))) slot_bad = 1'b1;
        else job_copies[entry_of(job_slot[i].htxn)] += 1;
      end
    end
  end

  // Mark every agent that owes the head job an answer as snooped by it
  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      head_sent_ok[e] = 1'b1;
      for (int a = 0; a < NumCaching; a++) begin
        if (answer_q[a][e] != AnsIdle || (snp_valid && int'(snp_flit.tgt) == a && snp_entry == e))
        begin
          if (!(u_snoop.own_sent_q && int'(u_snoop.head.owner) == a) && !u_snoop.inv_sent_q[a]) begin
            head_sent_ok[e] = 1'b0;
          end
        end
      end
    end
  end

  logic snoop_inv_bad;
  logic rx_inv_bad;
  logic inv_bad;
  logic [NumEntries-1:0] entry_bad;

  // Tie the snoop unit's records to the agents' answers
  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      int owed;
      owed = int'(snp_valid && snp_entry == e);
      for (int a = 0; a < NumCaching; a++) owed += int'(answer_q[a][e] != AnsIdle);
      entry_bad[e] = u_snoop.busy_q[e] != open_now[e] || (u_snoop.fan_q[e] && !u_snoop.busy_q[e]) ||
          int'(u_snoop.owed_q[e]) != owed || int'(job_copies[e]) != int'(u_snoop.fan_q[e]);
      for (int a = 0; a < NumCaching; a++) begin
        entry_bad[e] |= int'(answer_copies[a][e]) != int'(answer_q[a][e] == AnsFlight);
        entry_bad[e] |= answer_q[a][e] == AnsFlight && !open_q[e];
        entry_bad[e] |= answer_q[a][e] == AnsOwed && !open_q[e];
        entry_bad[e] |= !(answer_q[a][e] inside {AnsIdle, AnsOwed, AnsFlight});
      end

      // A queued job behind the head has sent nothing yet
      if (u_snoop.fan_q[e] && !(u_snoop.head_valid && u_snoop.head_idx == 3'(e))) begin
        entry_bad[e] |= owed != 0;
      end
      if (u_snoop.head_valid && u_snoop.head_idx == 3'(e)) entry_bad[e] |= !head_sent_ok[e];

      // A job still collecting answers has flags equal to those handed on
      if (u_snoop.busy_q[e]) begin
        entry_bad[e] |= u_snoop.fwd_q[e] != seen_fwd_q[e] || u_snoop.data_q[e] != seen_data_q[e] ||
            u_snoop.dirty_q[e] != seen_dirty_q[e];
      end
    end
  end

  assign snoop_inv_bad = entry_bad != '0 || slot_bad ||
      int'(u_snoop.credit_q) + int'(snp_owed_q) + int'(snp_valid) != int'(snp_depth_q) ||
      int'(snp_depth_q) > MaxSnpCredits ||
      (u_snoop.job_room_q && int'(u_snoop.u_job_fifo.count_o) >= JobDepth) ||
      (u_snoop.head_empty && (u_snoop.own_sent_q || u_snoop.inv_sent_q != '0)) ||
      (u_snoop.head_valid && u_snoop.own_sent_q && !u_snoop.head.own_valid) ||
      (u_snoop.head_valid && (u_snoop.inv_sent_q & u_snoop.own_mask) != '0) ||
      (done_valid && (!txn_known(
      txn_t'(done.htxn)
  ) || !open_q[done_entry] || done.fwd != seen_fwd_q[done_entry] ||
      done.data != seen_data_q[done_entry] || done.dirty != seen_dirty_q[done_entry]));

  // Tie the DAT register and credits to the agents' own credit counter
  assign rx_inv_bad = lane_credit_bad != '0 ||
      int'(credit_q[PortDat]) + int'(u_rsp_rx.dat_count) + int'(u_rsp_rx.dat_owed_q) +
      int'(u_rsp_rx.dat_credit_q) != (u_rsp_rx.started_q ? DatInDepth : 0);

  assign inv_bad = snoop_inv_bad || rx_inv_bad;

`ifdef FORMAL
  // Start in reset for one cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Take the job FIFO as the reference queue at its ports
  always_comb begin
    if (!init_q) assume (!job_view_bad);
  end

  always_comb begin
    if (!init_q) begin
      p_exact : assert (ok_exact);
      p_exact_inv : assert (!inv_bad);
      p_exact_fifo : assert (!fifo_use_bad);
      c_exact_done : cover (done_valid && seen_fwd_q[done_entry] && seen_data_q[done_entry]);
      c_exact_ports : cover (snp_rsp_valid == '1);
    end
  end
`endif

`ifndef SYNTHESIS
  a_snoop_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_valid |-> !snp_bad)
  else $error("%m: a snoop went to an agent that already owes an answer");

  a_answer_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_rsp_valid != '0 |-> !deliver_bad)
  else $error("%m: an answer was handed on twice or never sent");

  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> !done_bad && !flags_bad)
  else $error("%m: a job completed early, twice or with wrong flags");

  a_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !drop_bad)
  else $error("%m: an owed answer was dropped");

  a_invariants :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inv_bad)
  else $error("%m: a strengthening invariant does not hold");

  a_fifo_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fifo_use_bad)
  else $error("%m: a FIFO was pushed while full or popped while empty");

  a_fifo_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_view_bad)
  else $error("%m: a FIFO differs from its reference queue");

  a_snoop_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !credit_bad)
  else $error("%m: the agents owe more snoop credits than the link holds");
`endif

endmodule
