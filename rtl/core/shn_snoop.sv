// Snoop fan-out and response collection
module shn_snoop
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int SliceId = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // jobs, highest priority first
    input  logic                          sf_job_valid_i,
    input  snp_job_t                      sf_job_i,
    output logic                          sf_job_ready_o,
    input  logic                          trk_job_valid_i,
    input  snp_job_t                      trk_job_i,
    output logic                          trk_job_ready_o,
    input  logic                          evict_job_valid_i,
    input  snp_job_t                      evict_job_i,
    output logic                          evict_job_ready_o,
    // SNP link
    output logic                          snp_valid_o,
    output snp_flit_t                     snp_flit_o,
    input  logic                          snp_credit_i,
    // responses
    input  logic        [SnpRspPorts-1:0] snp_rsp_valid_i,
    input  snp_rsp_t    [SnpRspPorts-1:0] snp_rsp_i,
    output logic        [     NumTrk-1:0] exp_trk_o,
    output logic        [   NumEvict-1:0] exp_evict_o,
    output logic                          done_valid_o,
    output snp_done_t                     done_o,
    // control
    input  agent_mask_t                   active_i,
    output logic        [SnpRspPorts-1:0] err_valid_o,
    output err_evt_t    [SnpRspPorts-1:0] err_o
);

  `include "shn_assert.svh"

  localparam int JobDepth = SnpJobDepth;
  localparam int JobCountW = $clog2(JobDepth + 1);
  localparam int NumEntries = NumTrk + NumEvict;
  localparam int EntryIdxW = $clog2(NumEntries);
  localparam int OwedW = $clog2(NumCaching + 1);
  localparam int CreditW = 8;

  typedef logic [EntryIdxW-1:0] entry_idx_t;
  typedef logic [OwedW-1:0] owed_t;

  // tracker or eviction entry of a home transaction
  function automatic entry_idx_t entry_of(input htxn_t htxn);
    if (htxn[HtxnW-1]) return entry_idx_t'(NumTrk) + entry_idx_t'(htxn[EvictW-1:0]);
    return entry_idx_t'(htxn[TrkW-1:0]);
  endfunction

  function automatic logic htxn_known(input htxn_t htxn);
    if (htxn[HtxnW-1]) return (htxn[TrkW-1:0] >> EvictW) == '0;
    return int'(htxn[TrkW-1:0]) < NumTrk;
  endfunction

  function automatic htxn_t htxn_of(input entry_idx_t idx);
    if (int'(idx) >= NumTrk) return evict_htxn(evict_t'(int'(idx) - NumTrk));
    return trk_htxn(trk_t'(idx));
  endfunction

  // ------------------------------------------------------------------
  // Job queue
  // ------------------------------------------------------------------

  logic job_room_q;
  logic evict_turn_q;
  logic push;
  snp_job_t push_job;
  logic pop;
  snp_job_t head;
  logic head_empty;
  logic [JobCountW-1:0] job_count;
  logic [JobCountW:0] job_count_next;
  logic unused_job_full;

  // Take the filter pipeline's job unconditionally while room was promised,
  // then alternate between the tracker table and the eviction engine.
  assign sf_job_ready_o = job_room_q;
  assign trk_job_ready_o = job_room_q && !sf_job_valid_i && (!evict_job_valid_i || !evict_turn_q);
  assign evict_job_ready_o = job_room_q && !sf_job_valid_i && (!trk_job_valid_i || evict_turn_q);

  always_comb begin
    push = 1'b0;
    push_job = sf_job_i;
    if (sf_job_valid_i && sf_job_ready_o) begin
      push = 1'b1;
    end else if (trk_job_valid_i && trk_job_ready_o) begin
      push = 1'b1;
      push_job = trk_job_i;
    end else if (evict_job_valid_i && evict_job_ready_o) begin
      push = 1'b1;
      push_job = evict_job_i;
    end
  end

  shn_fifo #(
      .T    (snp_job_t),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (push_job),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(head_empty),
      .full_o (unused_job_full),
      .count_o(job_count)
  );

  assign job_count_next = (JobCountW + 1)'(job_count) + (JobCountW + 1)'(push)
                        - (JobCountW + 1)'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_room_q   <= 1'b0;
      evict_turn_q <= 1'b0;
    end else begin
      job_room_q <= int'(job_count_next) < JobDepth;
      if (trk_job_valid_i && trk_job_ready_o) evict_turn_q <= 1'b1;
      else if (evict_job_valid_i && evict_job_ready_o) evict_turn_q <= 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // Fan-out of the head job
  // ------------------------------------------------------------------

  logic head_valid;
  logic own_sent_q;
  agent_mask_t inv_sent_q;
  logic [CreditW-1:0] credit_q;
  logic req_is_agent;
  agent_t req_agent;
  agent_mask_t req_mask;
  agent_mask_t own_mask;
  logic own_pending;
  agent_mask_t inv_left;
  agent_t inv_pick;
  agent_mask_t inv_pick_mask;
  logic can_send;
  logic send_own;
  logic send_inv;
  logic send;
  logic own_after;
  logic inv_more;
  logic inv_done;
  logic snp_valid_q;
  snp_flit_t snp_flit_q;

  assign head_valid = !head_empty;

  // Decode the requester, which may be the I/O agent
  assign req_is_agent = is_caching(head.requester);
  assign req_agent = agent_t'(head.requester);
  assign req_mask = req_is_agent ? agent_mask_t'(1) << req_agent : '0;

  // Keep the recorded owner out of the SnpInv set
  assign own_mask = (head.own_valid || head.has_owner) ? agent_mask_t'(1) << head.owner : '0;

  // Remove the requester, the owner and inactive agents
  assign own_pending = head.own_valid && !own_sent_q && active_i[head.owner]
                     && !(req_is_agent && req_agent == head.owner);
  assign inv_left = head.shr_valid ? shr_mask(
      head.sharers
  ) & active_i & ~req_mask & ~own_mask & ~inv_sent_q : '0;

  // Pick the lowest remaining sharer and see whether a second one is left.
  // The second is found in the same search, so that the dequeue does not
  // wait for the pick.
  lowest_t inv_lowest;

  assign inv_lowest = lowest_set(LowestPad'(inv_left));
  assign inv_pick = agent_t'(inv_lowest.index);
  assign inv_more = inv_lowest.several;

  assign inv_pick_mask = agent_mask_t'(1) << inv_pick;

  // Send the owner snoop first, one flit a cycle under credit
  assign can_send = head_valid && credit_q != '0;
  assign send_own = can_send && own_pending;
  assign send_inv = can_send && !own_pending && inv_left != '0;
  assign send = send_own || send_inv;

  // Dequeue once nothing is left to send. A SnpInv sent now leaves nothing
  // only when it was the last sharer, which is tested without the pick.
  assign own_after = own_pending && !send_own;
  assign inv_done = !inv_lowest.found || (send_inv && !inv_more);
  assign pop = head_valid && !own_after && inv_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_sent_q  <= 1'b0;
      inv_sent_q  <= '0;
      credit_q    <= '0;
      snp_valid_q <= 1'b0;
    end else begin
      if (pop) begin
        own_sent_q <= 1'b0;
        inv_sent_q <= '0;
      end else begin
        if (send_own) own_sent_q <= 1'b1;
        if (send_inv) inv_sent_q <= inv_sent_q | inv_pick_mask;
      end

      credit_q <= credit_q + CreditW'(snp_credit_i) - CreditW'(send);

      snp_valid_q <= send;
    end
  end

  // The flit is read only while its valid bit is set, so it loads every cycle
  always_ff @(posedge clk_i) begin
    snp_flit_q.op       <= send_own ? head.own_op : SnpInv;
    snp_flit_q.src      <= home_node(SliceId);
    snp_flit_q.tgt      <= send_own ? node_t'(head.owner) : node_t'(inv_pick);
    snp_flit_q.txn      <= txn_t'(head.htxn);
    snp_flit_q.addr     <= head.addr;
    snp_flit_q.fwd_node <= head.requester;
    snp_flit_q.fwd_txn  <= head.req_txn;
  end

  assign snp_valid_o = snp_valid_q;
  assign snp_flit_o  = snp_flit_q;

  // ------------------------------------------------------------------
  // Response counting per home transaction
  // ------------------------------------------------------------------

  logic [NumEntries-1:0] busy_q;
  logic [NumEntries-1:0] fan_q;
  logic [NumEntries-1:0] fwd_q;
  logic [NumEntries-1:0] data_q;
  logic [NumEntries-1:0] dirty_q;
  owed_t owed_q[NumEntries];
  logic [NumEntries-1:0] owed_zero;
  logic [NumEntries-1:0] owed_above[SnpRspPorts];
  owed_t owed_taken[NumEntries];
  logic [NumEntries-1:0] done_pend;
  entry_idx_t push_idx;
  entry_idx_t head_idx;
  entry_idx_t rsp_idx[SnpRspPorts];
  entry_idx_t done_idx;
  entry_idx_t done_last_q;
  logic [NumEntries-1:0] done_above;
  logic [SnpRspPorts-1:0] rsp_known;
  logic [SnpRspPorts-1:0] rsp_take;
  logic [SnpRspPorts-1:0] rsp_drop;
  logic done_take;
  logic done_valid_q;
  snp_done_t done_q;
  logic [SnpRspPorts-1:0] err_valid_q;
  err_evt_t [SnpRspPorts-1:0] err_q;
  logic [NumEntries-1:0] exp_all;

  assign push_idx = entry_of(push_job.htxn);
  assign head_idx = entry_of(head.htxn);

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      owed_zero[i] = owed_q[i] == '0;
      done_pend[i] = busy_q[i] && !fan_q[i] && owed_zero[i];
      for (int k = 0; k < SnpRspPorts; k++) owed_above[k][i] = int'(owed_q[i]) > k;
    end
  end

  // Keep a response only while its entry still owes one after the earlier
  // ports of the cycle. A port whose earlier twin was dropped is dropped
  // too, so counting the known twins alone is enough.
  always_comb begin
    int earlier;
    for (int port = 0; port < SnpRspPorts; port++) begin
      rsp_idx[port]   = entry_of(snp_rsp_i[port].htxn);
      rsp_known[port] = htxn_known(snp_rsp_i[port].htxn);
    end
    for (int port = 0; port < SnpRspPorts; port++) begin
      earlier = 0;
      for (int other = 0; other < port; other++) begin
        if (snp_rsp_valid_i[other] && rsp_known[other] && rsp_idx[other] == rsp_idx[port]) begin
          earlier++;
        end
      end
      rsp_take[port] = snp_rsp_valid_i[port] && rsp_known[port] &&
          owed_above[earlier][rsp_idx[port]];
    end
    rsp_drop = snp_rsp_valid_i & ~rsp_take;
  end

  // Add up the responses each entry takes this cycle
  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      owed_taken[entry] = '0;
      for (int port = 0; port < SnpRspPorts; port++) begin
        owed_taken[entry] = owed_taken[entry] +
            owed_t'(rsp_take[port] && rsp_idx[port] == entry_idx_t'(entry));
      end
    end
  end

  // Pick one finished job a cycle, round-robin after the last one reported
  always_comb begin
    done_above = '0;
    for (int i = 0; i < NumEntries; i++) done_above[i] = done_pend[i] && i > int'(done_last_q);
    done_idx = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (done_pend[i]) done_idx = entry_idx_t'(i);
    end
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (done_above[i]) done_idx = entry_idx_t'(i);
    end
  end

  assign done_take = done_pend != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      fan_q   <= '0;
      fwd_q   <= '0;
      data_q  <= '0;
      dirty_q <= '0;
      for (int i = 0; i < NumEntries; i++) owed_q[i] <= '0;
    end else begin
      for (int i = 0; i < NumEntries; i++) begin
        owed_q[i] <= owed_q[i] + owed_t'(send && head_idx == entry_idx_t'(i)) - owed_taken[i];
      end

      for (int port = 0; port < SnpRspPorts; port++) begin
        if (rsp_take[port]) begin
          if (snp_rsp_i[port].fwd) fwd_q[rsp_idx[port]] <= 1'b1;
          if (snp_rsp_i[port].data) data_q[rsp_idx[port]] <= 1'b1;
          if (snp_rsp_i[port].data && snp_rsp_i[port].dirty) dirty_q[rsp_idx[port]] <= 1'b1;
        end
      end

      if (pop) fan_q[head_idx] <= 1'b0;
      if (done_take) busy_q[done_idx] <= 1'b0;

      if (push) begin
        busy_q[push_idx]  <= 1'b1;
        fan_q[push_idx]   <= 1'b1;
        fwd_q[push_idx]   <= 1'b0;
        data_q[push_idx]  <= 1'b0;
        dirty_q[push_idx] <= 1'b0;
      end
    end
  end

  // Report completion and drop unexpected responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_last_q  <= '0;
      err_valid_q  <= '0;
    end else begin
      done_valid_q <= done_take;
      if (done_take) done_last_q <= done_idx;
      err_valid_q <= rsp_drop;
    end
  end

  // load the report payloads every cycle, read only under their valid bits
  always_ff @(posedge clk_i) begin
    done_q.htxn  <= htxn_of(done_idx);
    done_q.fwd   <= fwd_q[done_idx];
    done_q.data  <= data_q[done_idx];
    done_q.dirty <= dirty_q[done_idx];

    for (int port = 0; port < SnpRspPorts; port++) begin
      err_q[port].code        <= ErrRspUnexpected;
      err_q[port].info        <= '0;
      err_q[port].info[7:0]   <= 8'(snp_rsp_i[port].htxn);
      err_q[port].info[15:8]  <= 8'(snp_rsp_i[port].src);
      err_q[port].info[18:16] <= snp_rsp_i[port].data ? 3'(DatSnpRespData) : 3'(RspSnpResp);
      err_q[port].info[19]    <= snp_rsp_i[port].data;
      err_q[port].info[20]    <= port == SnpRspPorts - 1;
    end
  end

  // Expect responses from acceptance until the last one
  assign exp_all = fan_q | ~owed_zero;
  assign exp_trk_o = exp_all[NumTrk-1:0];
  assign exp_evict_o = exp_all[NumEntries-1:NumTrk];

  logic unused_rsp_state;
  always_comb begin
    unused_rsp_state = 1'b0;
    for (int port = 0; port < SnpRspPorts; port++) unused_rsp_state ^= ^snp_rsp_i[port].state;
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `SHN_ASSERT(job_txn_known_a, !push || htxn_known(push_job.htxn))
  `SHN_ASSERT(one_job_per_txn_a, !push || !busy_q[push_idx])
  `SHN_ASSERT(head_busy_a, !head_valid || (busy_q[head_idx] && fan_q[head_idx]))
  `SHN_ASSERT(send_with_credit_a, !send || credit_q != '0)
  `SHN_ASSERT(credit_no_wrap_a, !(snp_credit_i && !send && credit_q == '1))
  `SHN_ASSERT(owed_no_wrap_a, !send || owed_q[head_idx] != '1)
  `SHN_ASSERT(take_owed_a, (rsp_take & ~snp_rsp_valid_i) == '0)
  `SHN_ASSERT(done_busy_a, !done_valid_q || !busy_q[entry_of(done_q.htxn)])
  `SHN_ASSERT_KNOWN(snp_valid_known_a, snp_valid_o)
  `SHN_ASSERT_KNOWN(done_valid_known_a, done_valid_o)
  `SHN_ASSERT_KNOWN(exp_known_a, {exp_trk_o, exp_evict_o})

endmodule
