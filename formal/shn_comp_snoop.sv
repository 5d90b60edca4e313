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

    // answer choices, one set on the RSP lane and one on the DAT channel
    input logic          rsp_go_i,
    input logic          rsp_agent_i,
    input logic    [2:0] rsp_entry_i,
    input logic          rsp_fwd_i,
    input cstate_e       rsp_state_i,
    input logic          dat_go_i,
    input logic          dat_agent_i,
    input logic    [2:0] dat_entry_i,
    input logic          dat_dirty_i,
    input cstate_e       dat_state_i,

    // other traffic on the same links
    input rsp_flit_t rsp_other_i,
    input dat_flit_t dat_other_i,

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
  localparam int SnpDepth = 2;
  localparam int RspCreditW = $clog2(RspInDepth + 1);
  localparam int DatCreditW = $clog2(DatInDepth + 1);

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
  logic rsp_valid;
  rsp_flit_t rsp_flit;
  logic rsp_credit;
  logic dat_valid;
  dat_flit_t dat_flit;
  logic dat_credit;
  logic snp_rsp_valid;
  snp_rsp_t snp_rsp;
  logic [NumTrk-1:0] exp_trk;
  logic [NumEvict-1:0] exp_evict;
  logic done_valid;
  snp_done_t done;
  logic snoop_err_valid;
  err_evt_t snoop_err;
  logic rx_err_valid;
  err_evt_t rx_err;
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

  logic compack_valid;
  trk_t compack_trk;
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
                               buf_wr, opnd_wr_valid};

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
  logic [1:0] snp_owed_q;
  logic [RspCreditW-1:0] rsp_credit_q;
  logic [DatCreditW-1:0] dat_credit_q;
  logic rsp_answer;
  logic dat_answer;
  logic rsp_other;
  logic dat_other;
  int snp_entry;
  int rsp_entry;
  int dat_entry;
  logic snp_credit_valid;

  assign snp_entry = entry_of(htxn_t'(snp_flit.txn));
  assign rsp_entry = int'(rsp_entry_i);
  assign dat_entry = int'(dat_entry_i);

  // Answer a snoop that is owed, once, on either channel under credit
  assign rsp_answer = rsp_go_i && rsp_credit_q != '0 && rsp_entry < NumEntries &&
      answer_q[rsp_agent_i][rsp_entry] == AnsOwed;
  assign dat_answer = dat_go_i && dat_credit_q != '0 && dat_entry < NumEntries &&
      answer_q[dat_agent_i][dat_entry] == AnsOwed &&
      !(rsp_answer && rsp_agent_i == dat_agent_i && rsp_entry == dat_entry);

  // Send other traffic when no answer takes the link
  assign rsp_other = !rsp_go_i && rsp_other_i.op != RspSnpResp && rsp_credit_q != '0;
  assign dat_other = !dat_go_i && dat_other_i.hdr.op != DatSnpRespData && dat_credit_q != '0;

  always_comb begin
    rsp_valid = rsp_answer || rsp_other;
    rsp_flit  = rsp_other_i;
    if (rsp_answer) begin
      rsp_flit.op = RspSnpResp;
      rsp_flit.src = node_t'(rsp_agent_i);
      rsp_flit.txn = txn_t'(htxn_of(rsp_entry_i));
      rsp_flit.state = rsp_state_i;
      rsp_flit.fwd = rsp_fwd_i;
    end

    dat_valid = dat_answer || dat_other;
    dat_flit  = dat_other_i;
    if (dat_answer) begin
      dat_flit.hdr.op = DatSnpRespData;
      dat_flit.hdr.src = node_t'(dat_agent_i);
      dat_flit.hdr.txn = txn_t'(htxn_of(dat_entry_i));
      dat_flit.hdr.state = dat_state_i;
      dat_flit.hdr.dirty = dat_dirty_i;
    end
  end

  // Return snoop credits, two after reset and then one per snoop
  assign snp_credit_valid = snp_credit_go_i && snp_owed_q != '0;
  assign snp_credit = snp_credit_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_owed_q   <= 2'(SnpDepth);
      rsp_credit_q <= '0;
      dat_credit_q <= '0;
      for (int a = 0; a < NumCaching; a++) begin
        for (int e = 0; e < NumEntries; e++) answer_q[a][e] <= AnsIdle;
      end
    end else begin
      snp_owed_q   <= snp_owed_q + 2'(snp_valid) - 2'(snp_credit_valid);
      rsp_credit_q <= rsp_credit_q + RspCreditW'(rsp_credit) - RspCreditW'(rsp_valid);
      dat_credit_q <= dat_credit_q + DatCreditW'(dat_credit) - DatCreditW'(dat_valid);
      for (int a = 0; a < NumCaching; a++) begin
        for (int e = 0; e < NumEntries; e++) begin
          if (snp_valid && int'(snp_flit.tgt) == a && snp_entry == e) answer_q[a][e] <= AnsOwed;
          if (rsp_answer && int'(rsp_agent_i) == a && rsp_entry == e) answer_q[a][e] <= AnsFlight;
          if (dat_answer && int'(dat_agent_i) == a && dat_entry == e) answer_q[a][e] <= AnsFlight;
          if (snp_rsp_valid && int'(snp_rsp.src) == a && entry_of(snp_rsp.htxn) == e) begin
            answer_q[a][e] <= AnsIdle;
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
  int rsp_out_entry;

  assign rsp_out_entry = entry_of(snp_rsp.htxn);

  // Record what each answer carries when it is sent
  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumCaching; a++) begin
      for (int e = 0; e < NumEntries; e++) begin
        if (rsp_answer && int'(rsp_agent_i) == a && rsp_entry == e) begin
          answer_fwd_q[a][e]   <= rsp_fwd_i;
          answer_data_q[a][e]  <= 1'b0;
          answer_dirty_q[a][e] <= 1'b0;
        end
        if (dat_answer && int'(dat_agent_i) == a && dat_entry == e) begin
          answer_fwd_q[a][e]   <= 1'b0;
          answer_data_q[a][e]  <= 1'b1;
          answer_dirty_q[a][e] <= dat_dirty_i;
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
        if (snp_rsp_valid && rsp_out_entry == e) begin
          if (snp_rsp.fwd) seen_fwd_q[e] <= 1'b1;
          if (snp_rsp.data) seen_data_q[e] <= 1'b1;
          if (snp_rsp.dirty) seen_dirty_q[e] <= 1'b1;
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
  assign deliver_bad = snp_rsp_valid && (!txn_known(
      txn_t'(snp_rsp.htxn)
  ) || !is_caching(
      snp_rsp.src
  ) || answer_q[agent_t'(snp_rsp.src)][rsp_out_entry] != AnsFlight ||
      snp_rsp.fwd != answer_fwd_q[agent_t'(snp_rsp.src)][rsp_out_entry] ||
      snp_rsp.data != answer_data_q[agent_t'(snp_rsp.src)][rsp_out_entry] ||
      snp_rsp.dirty != answer_dirty_q[agent_t'(snp_rsp.src)][rsp_out_entry]);

  // Report each job once, after its last answer
  assign done_bad = done_valid && (!open_q[done_entry] || answers_left[done_entry]);

  assign flags_bad = done_valid && (done.fwd != seen_fwd_q[done_entry] ||
      done.data != seen_data_q[done_entry] || done.dirty != seen_dirty_q[done_entry]);

  // Drop no answer in either unit
  assign drop_bad = snoop_err_valid || (rx_err_valid &&
      (rx_err.info[19] ? rx_err.info[18:16] == 3'(DatSnpRespData) :
                         rx_err.info[18:16] == 3'(RspSnpResp)));

  assign credit_bad = snp_owed_q > 2'(SnpDepth);

  assign ok_exact = !snp_bad && !deliver_bad && !done_bad && !flags_bad && !drop_bad && !credit_bad;

  // ------------------------------------------------------------------
  // Strengthening invariants
  // ------------------------------------------------------------------

  localparam int JobDepth = 8;

  // Read the job and receive FIFOs slot by slot, head first. Each keeps its
  // head in the bypass register or the held RAM read data, and the entries
  // behind it in the RAM from the read pointer on.
  snp_job_t job_slot[JobDepth];
  rsp_flit_t rsp_slot[RspInDepth];
  dat_hdr_t dat_slot[DatInDepth];
  logic [JobDepth-1:0] job_slot_valid;
  logic [RspInDepth-1:0] rsp_slot_valid;
  logic [DatInDepth-1:0] dat_slot_valid;

  always_comb begin
    for (int i = 0; i < JobDepth; i++) begin
      int index;
      index = int'(u_snoop.u_job_fifo.rd_ptr_q) + i - 1;
      if (index >= JobDepth) index -= JobDepth;
      job_slot_valid[i] = i < int'(u_snoop.u_job_fifo.count_q);
      if (i == 0) begin
        job_slot[i] = u_snoop.u_job_fifo.g_ram.bypass_q ? u_snoop.u_job_fifo.g_ram.bypass_data_q :
            snp_job_t'(u_snoop.u_job_fifo.g_ram.u_ram.rdata_o);
      end else begin
        job_slot[i] = snp_job_t'(u_snoop.u_job_fifo.g_ram.u_ram.mem[index]);
      end
    end

    for (int i = 0; i < RspInDepth; i++) begin
      int index;
      index = int'(u_rsp_rx.u_rsp_fifo.rd_ptr_q) + i - 1;
      if (index >= RspInDepth) index -= RspInDepth;
      rsp_slot_valid[i] = i < int'(u_rsp_rx.u_rsp_fifo.count_q);
      if (i == 0) begin
        rsp_slot[i] = u_rsp_rx.u_rsp_fifo.g_ram.bypass_q ? u_rsp_rx.u_rsp_fifo.g_ram.bypass_data_q :
            rsp_flit_t'(u_rsp_rx.u_rsp_fifo.g_ram.u_ram.rdata_o);
      end else begin
        rsp_slot[i] = rsp_flit_t'(u_rsp_rx.u_rsp_fifo.g_ram.u_ram.mem[index]);
      end
    end

    for (int i = 0; i < DatInDepth; i++) begin
      dat_flit_t flit;
      int index;
      index = int'(u_rsp_rx.u_dat_fifo.rd_ptr_q) + i - 1;
      if (index >= DatInDepth) index -= DatInDepth;
      dat_slot_valid[i] = i < int'(u_rsp_rx.u_dat_fifo.count_q);
      if (i == 0) begin
        flit = u_rsp_rx.u_dat_fifo.g_ram.bypass_q ? u_rsp_rx.u_dat_fifo.g_ram.bypass_data_q :
            dat_flit_t'(u_rsp_rx.u_dat_fifo.g_ram.u_ram.rdata_o);
      end else begin
        flit = dat_flit_t'(u_rsp_rx.u_dat_fifo.g_ram.u_ram.mem[index]);
      end
      dat_slot[i] = flit.hdr;
    end
  end

  // Count the copies of each answer between the link and the snoop unit
  logic [3:0] answer_copies[NumCaching][NumEntries];
  logic [3:0] job_copies[NumEntries];
  logic [NumEntries-1:0] head_sent_ok;
  logic slot_bad;

  always_comb begin
    slot_bad = 1'b0;
    for (int a = 0; a < NumCaching; a++) begin
      for (int e = 0; e < NumEntries; e++) answer_copies[a][e] = '0;
    end
    for (int e = 0; e < NumEntries; e++) job_copies[e] = '0;

    for (int i = 0; i < RspInDepth; i++) begin
      if (rsp_slot_valid[i] && rsp_slot[i].op == RspSnpResp) begin
        if (!is_caching(rsp_slot[i].src) || !txn_known(rsp_slot[i].txn)) begin
          slot_bad = 1'b1;
        end else begin
          answer_copies[agent_t'(rsp_slot[i].src)][entry_of(htxn_t'(rsp_slot[i].txn))] += 1;
          if (rsp_slot[i].fwd != answer_fwd_q[agent_t'(rsp_slot[i].src)][entry_of(
                  htxn_t'(rsp_slot[i].txn)
              )] || answer_data_q[agent_t'(rsp_slot[i].src)][entry_of(
                  htxn_t'(rsp_slot[i].txn)
              )] || answer_dirty_q[agent_t'(rsp_slot[i].src)][entry_of(
                  htxn_t'(rsp_slot[i].txn)
              )]) begin
            slot_bad = 1'b1;
          end
        end
      end
    end

    for (int i = 0; i < DatInDepth; i++) begin
      if (dat_slot_valid[i] && dat_slot[i].op == DatSnpRespData) begin
        if (!is_caching(dat_slot[i].src) || !txn_known(dat_slot[i].txn)) begin
          slot_bad = 1'b1;
        end else begin
          answer_copies[agent_t'(dat_slot[i].src)][entry_of(htxn_t'(dat_slot[i].txn))] += 1;
          if (dat_slot[i].dirty != answer_dirty_q[agent_t'(dat_slot[i].src)][entry_of(
                  htxn_t'(dat_slot[i].txn)
              )] || !answer_data_q[agent_t'(dat_slot[i].src)][entry_of(
                  htxn_t'(dat_slot[i].txn)
              )] || answer_fwd_q[agent_t'(dat_slot[i].src)][entry_of(
                  htxn_t'(dat_slot[i].txn)
              )]) begin
            slot_bad = 1'b1;
          end
        end
      end
    end

    if (snp_rsp_valid && is_caching(snp_rsp.src) && rsp_out_entry < NumEntries) begin
      answer_copies[agent_t'(snp_rsp.src)][rsp_out_entry] += 1;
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
      int'(u_snoop.credit_q) + int'(snp_owed_q) + int'(snp_valid) != SnpDepth ||
      (u_snoop.job_room_q && int'(u_snoop.u_job_fifo.count_q) >= JobDepth) ||
      (u_snoop.head_empty && (u_snoop.own_sent_q || u_snoop.inv_sent_q != '0)) ||
      (u_snoop.head_valid && u_snoop.own_sent_q && !u_snoop.head.own_valid) ||
      (u_snoop.head_valid && (u_snoop.inv_sent_q & u_snoop.own_mask) != '0) ||
      (done_valid && (!txn_known(
      txn_t'(done.htxn)
  ) || !open_q[done_entry] || done.fwd != seen_fwd_q[done_entry] ||
      done.data != seen_data_q[done_entry] || done.dirty != seen_dirty_q[done_entry]));

  // Tie the receive FIFOs and credits to the agents' own credit counters
  assign rx_inv_bad =
      int'(rsp_credit_q) + int'(u_rsp_rx.rsp_count) + int'(u_rsp_rx.rsp_owed_q) +
      int'(u_rsp_rx.rsp_credit_q) != (u_rsp_rx.started_q ? RspInDepth : 0) ||
      int'(dat_credit_q) + int'(u_rsp_rx.dat_count) + int'(u_rsp_rx.dat_owed_q) +
      int'(u_rsp_rx.dat_credit_q) != (u_rsp_rx.started_q ? DatInDepth : 0);

  // Keep each FIFO's RAM count and pointers in step with its count
  logic fifo_bad;

  // Check a FIFO's count, RAM count and pointers, with one wrap at most
  function automatic logic fifo_state_bad(input int count, input int ram_count, input int rd_ptr,
                                          input int wr_ptr, input int depth);
    int next_wr;
    next_wr = rd_ptr + ram_count;
    if (next_wr >= depth) next_wr -= depth;
    return ram_count + int'(count != 0) != count || count > depth || rd_ptr >= depth ||
        next_wr != wr_ptr;
  endfunction

  assign fifo_bad = fifo_state_bad(
      int'(u_snoop.u_job_fifo.count_q),
      int'(u_snoop.u_job_fifo.g_ram.ram_count_q),
      int'(u_snoop.u_job_fifo.rd_ptr_q),
      int'(u_snoop.u_job_fifo.wr_ptr_q),
      JobDepth
  ) || fifo_state_bad(
      int'(u_rsp_rx.u_rsp_fifo.count_q),
      int'(u_rsp_rx.u_rsp_fifo.g_ram.ram_count_q),
      int'(u_rsp_rx.u_rsp_fifo.rd_ptr_q),
      int'(u_rsp_rx.u_rsp_fifo.wr_ptr_q),
      RspInDepth
  ) || fifo_state_bad(
      int'(u_rsp_rx.u_dat_fifo.count_q),
      int'(u_rsp_rx.u_dat_fifo.g_ram.ram_count_q),
      int'(u_rsp_rx.u_dat_fifo.rd_ptr_q),
      int'(u_rsp_rx.u_dat_fifo.wr_ptr_q),
      DatInDepth
  );

  assign inv_bad = snoop_inv_bad || rx_inv_bad || fifo_bad;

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

  always_comb begin
    if (!init_q) begin
      p_exact : assert (ok_exact);
      p_exact_inv : assert (!inv_bad);
      c_exact_done : cover (done_valid && seen_fwd_q[done_entry] && seen_data_q[done_entry]);
    end
  end
`endif

`ifndef SYNTHESIS
  a_snoop_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_valid |-> !snp_bad)
  else $error("%m: a snoop went to an agent that already owes an answer");

  a_answer_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_rsp_valid |-> !deliver_bad)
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

  a_snoop_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !credit_bad)
  else $error("%m: the agents owe more snoop credits than the link holds");
`endif

endmodule
