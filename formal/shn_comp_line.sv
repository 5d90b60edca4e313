// Ingress, hazard unit and tracker table harness
module shn_comp_line
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // agent choices on the REQ link and the RetryAck queue
    input logic        req_go_i,
    input req_flit_t   req_flit_i,
    input logic        rsp_ready_i,
    input logic        init_busy_i,
    input agent_mask_t active_i,
    input logic        offb_valid_i,
    input agent_t      offb_agent_i,

    // eviction engine choices
    input logic                  evict_ins_go_i,
    input evict_t                evict_ins_idx_i,
    input line_t                 evict_ins_addr_i,
    input line_t  [NumEvict-1:0] evict_free_addr_i,
    input logic                  evict_release_go_i,
    input evict_t                evict_release_idx_i,

    // filter pipeline choices
    input logic    spec_go_i,
    input logic    replay_ready_i,
    input logic    dec_go_i,
    input sf_dec_t dec_i,
    input logic    evict_free_i,

    // choices of the other neighbours
    input logic                       job_ready_i,
    input logic                       snp_done_valid_i,
    input snp_done_t                  snp_done_i,
    input logic                       rd_req_ready_i,
    input logic                       wr_req_ready_i,
    input logic                       rd_done_go_i,
    input rd_done_t                   rd_done_i,
    input logic                       wr_posted_valid_i,
    input slot_t                      wr_posted_i,
    input logic                       rd_take_go_i,
    input trk_t                       rd_take_trk_i,
    input logic                       hdr_req_valid_i,
    input trk_t                       hdr_req_trk_i,
    input logic      [RspInLanes-1:0] compack_valid_i,
    input trk_t      [RspInLanes-1:0] compack_trk_i,
    input logic                       wdata_valid_i,
    input trk_t                       wdata_trk_i,
    input logic                       opnd_req_ready_i,
    input logic                       exec_ready_i,
    input logic                       alu_done_valid_i,
    input trk_t                       alu_done_trk_i,
    input logic                       trk_rsp_ready_i,
    input logic                       trk_dat_ready_i
);

  localparam int NumEntries = NumTrk + NumEvict;
  localparam int ReqCreditW = $clog2(ReqBufDepth + 1);

  // ------------------------------------------------------------------
  // Units under proof
  // ------------------------------------------------------------------

  logic req_valid;
  logic req_credit;
  logic alloc_valid;
  alloc_t alloc;
  logic [NumRelease-1:0] release_valid;
  trk_t [NumRelease-1:0] release_trk;
  logic trk_grantable_valid;
  trk_t trk_grantable;
  logic ing_rsp_valid;
  rsp_flit_t ing_rsp;
  logic offb_clear;
  logic ing_err_valid;
  err_evt_t ing_err;

  shn_ingress u_ingress (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .req_valid_i          (req_valid),
      .req_flit_i           (req_flit_i),
      .req_credit_o         (req_credit),
      .alloc_valid_o        (alloc_valid),
      .alloc_o              (alloc),
      .trk_free_valid_i     (release_valid),
      .trk_free_i           (release_trk),
      .trk_grantable_valid_i(trk_grantable_valid),
      .trk_grantable_i      (trk_grantable),
      .rsp_valid_o          (ing_rsp_valid),
      .rsp_o                (ing_rsp),
      .rsp_ready_i          (rsp_ready_i),
      .init_busy_i          (init_busy_i),
      .active_i             (active_i),
      .offb_valid_i         (offb_valid_i),
      .offb_agent_i         (offb_agent_i),
      .offb_clear_o         (offb_clear),
      .err_valid_o          (ing_err_valid),
      .err_o                (ing_err)
  );

  logic hz_res_valid;
  trk_t hz_res_trk;
  logic hz_res_chained;
  logic hz_rereport_valid;
  trk_t hz_rereport_trk;
  logic [NumTrk-1:0] hz_chained;
  logic [NumTrk-1:0] hz_waiting;
  logic wake_valid;
  trk_t wake_trk;
  logic evict_ins_valid;
  logic evict_release_valid;
  logic evict_wake_valid;
  evict_t evict_wake_idx;
  logic post_valid;
  trk_t post_trk;
  logic comp_valid;
  trk_t comp_trk;
  logic [NumTrk-1:0] post_hold;
  logic [NumTrk-1:0] comp_hold;
  logic [NumTrk-1:0] release_hold;
  logic dec_valid;
  logic lookup_valid;

  assign lookup_valid = dec_valid && !dec_i.retry;

  line_t [NumEvict-1:0] evict_addr;

  shn_hazard u_hazard (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alloc_valid_i        (alloc_valid),
      .alloc_i              (alloc),
      .lookup_valid_i       (lookup_valid),
      .lookup_trk_i         (dec_i.trk),
      .release_valid_i      (release_valid),
      .release_trk_i        (release_trk),
      .hz_res_valid_o       (hz_res_valid),
      .hz_res_trk_o         (hz_res_trk),
      .hz_res_chained_o     (hz_res_chained),
      .hz_rereport_valid_o  (hz_rereport_valid),
      .hz_rereport_trk_o    (hz_rereport_trk),
      .hz_chained_o         (hz_chained),
      .hz_waiting_o         (hz_waiting),
      .wake_valid_o         (wake_valid),
      .wake_trk_o           (wake_trk),
      .evict_ins_valid_i    (evict_ins_valid),
      .evict_ins_idx_i      (evict_ins_idx_i),
      .evict_ins_addr_i     (evict_ins_addr_i),
      .evict_addr_i         (evict_addr),
      .evict_release_valid_i(evict_release_valid),
      .evict_release_idx_i  (evict_release_idx_i),
      .evict_wake_valid_o   (evict_wake_valid),
      .evict_wake_idx_o     (evict_wake_idx),
      .post_valid_i         (post_valid),
      .post_trk_i           (post_trk),
      .comp_valid_i         (comp_valid),
      .comp_trk_i           (comp_trk),
      .post_hold_o          (post_hold),
      .comp_hold_o          (comp_hold),
      .release_hold_o       (release_hold)
  );

  logic spec_taken;
  trk_t spec_trk;
  logic replay_valid;
  alloc_t replay;
  logic replay_repair;
  logic job_valid;
  snp_job_t job;
  logic rd_req_valid;
  rd_req_t rd_req;
  logic rd_done_valid;
  logic rd_take_valid;
  logic rd_arrive_valid_q;
  trk_t rd_arrive_trk_q;
  logic done_trk;
  trk_t done_trk_idx;
  logic snp_done_valid;
  logic wdata_valid;
  rd_done_t rd_done;
  logic wr_req_valid;
  wr_req_t wr_req;
  r_hdr_t hdr;
  logic [NumTrk-1:0] ack_exp;
  logic [NumTrk-1:0] wdata_exp;
  logic [NumTrk-1:0] opnd_exp;
  logic opnd_req_valid;
  trk_t opnd_req_trk;
  logic exec_valid;
  trk_t exec_trk;
  logic exec_discard;
  logic trk_rsp_valid;
  rsp_flit_t trk_rsp;
  logic trk_dat_valid;
  dat_slot_req_t trk_dat;
  logic buf_clr_valid;
  slot_t buf_clr_slot;
  logic trk_err_valid;
  err_evt_t trk_err;

  shn_tracker_table u_tracker_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alloc_valid_i        (alloc_valid),
      .alloc_i              (alloc),
      .alloc_spec_taken_i   (spec_taken),
      .alloc_spec_trk_i     (spec_trk),
      .hz_res_valid_i       (hz_res_valid),
      .hz_res_trk_i         (hz_res_trk),
      .hz_res_chained_i     (hz_res_chained),
      .hz_rereport_valid_i  (hz_rereport_valid),
      .hz_rereport_trk_i    (hz_rereport_trk),
      .wake_valid_i         (wake_valid),
      .wake_trk_i           (wake_trk),
      .hz_waiting_i         (hz_waiting),
      .release_valid_o      (release_valid),
      .release_trk_o        (release_trk),
      .post_valid_o         (post_valid),
      .post_trk_o           (post_trk),
      .comp_valid_o         (comp_valid),
      .comp_trk_o           (comp_trk),
      .post_hold_i          (post_hold),
      .comp_hold_i          (comp_hold),
      .release_hold_i       (release_hold),
      .trk_grantable_valid_o(trk_grantable_valid),
      .trk_grantable_o      (trk_grantable),
      .replay_valid_o       (replay_valid),
      .replay_o             (replay),
      .replay_repair_o      (replay_repair),
      .replay_ready_i       (replay_ready_i),
      .dec_valid_i          (dec_valid),
      .dec_i                (dec_i),
      .evict_free_i         (evict_free_i),
      .job_valid_o          (job_valid),
      .job_o                (job),
      .job_ready_i          (job_ready_i),
      .snp_done_valid_i     (snp_done_valid),
      .snp_done_i           (snp_done_i),
      .rd_req_valid_o       (rd_req_valid),
      .rd_req_o             (rd_req),
      .rd_req_ready_i       (rd_req_ready_i),
      .wr_req_valid_o       (wr_req_valid),
      .wr_req_o             (wr_req),
      .wr_req_ready_i       (wr_req_ready_i),
      .rd_done_valid_i      (rd_done_valid),
      .rd_done_i            (rd_done),
      .wr_posted_valid_i    (wr_posted_valid_i),
      .wr_posted_i          (wr_posted_i),
      .rd_take_valid_i      (rd_take_valid),
      .rd_take_trk_i        (rd_take_trk_i),
      .hdr_req_valid_i      (hdr_req_valid_i),
      .hdr_req_trk_i        (hdr_req_trk_i),
      .hdr_o                (hdr),
      .compack_valid_i      (compack_valid_i),
      .compack_trk_i        (compack_trk_i),
      .wdata_valid_i        (wdata_valid),
      .wdata_trk_i          (wdata_trk_i),
      .ack_exp_o            (ack_exp),
      .wdata_exp_o          (wdata_exp),
      .opnd_exp_o           (opnd_exp),
      .opnd_req_valid_o     (opnd_req_valid),
      .opnd_req_trk_o       (opnd_req_trk),
      .opnd_req_ready_i     (opnd_req_ready_i),
      .exec_valid_o         (exec_valid),
      .exec_trk_o           (exec_trk),
      .exec_discard_o       (exec_discard),
      .exec_ready_i         (exec_ready_i),
      .alu_done_valid_i     (alu_done_valid_i),
      .alu_done_trk_i       (alu_done_trk_i),
      .rsp_valid_o          (trk_rsp_valid),
      .rsp_o                (trk_rsp),
      .rsp_ready_i          (trk_rsp_ready_i),
      .dat_valid_o          (trk_dat_valid),
      .dat_o                (trk_dat),
      .dat_ready_i          (trk_dat_ready_i),
      .buf_clr_valid_o      (buf_clr_valid),
      .buf_clr_slot_o       (buf_clr_slot),
      .err_valid_o          (trk_err_valid),
      .err_o                (trk_err)
  );

  logic unused_outputs;
  assign unused_outputs = ^{ing_rsp_valid, ing_rsp, offb_clear, ing_err_valid, ing_err,
                            replay_repair, job, hdr, ack_exp, wdata_exp, opnd_exp,
                            opnd_req_valid, opnd_req_trk, exec_valid, exec_trk, exec_discard,
                            trk_rsp_valid, trk_rsp, trk_dat_valid, trk_dat, buf_clr_valid,
                            buf_clr_slot, trk_err_valid, trk_err, wr_req};

  // ------------------------------------------------------------------
  // Shadow trackers and eviction entries
  // ------------------------------------------------------------------

  logic [NumTrk-1:0] released;
  logic [NumTrk-1:0] busy_q;
  logic [NumTrk-1:0] active_q;
  logic [NumTrk-1:0] looked_q;
  logic [NumTrk-1:0] pending_q;
  logic [NumTrk-1:0] spec_op_q;
  logic [NumTrk-1:0] stale_q;
  logic [NumTrk-1:0] rd_open_q;
  logic [NumTrk-1:0] rd_arrived_q;
  logic [NumTrk-1:0] job_open_q;
  line_t [NumTrk-1:0] addr_q;
  logic spec_ok_q;
  trk_t spec_trk_q;
  logic [NumEvict-1:0] evict_valid_q;
  logic [NumEvict-1:0] evict_head_q;
  line_t [NumEvict-1:0] evict_addr_q;
  logic evict_ins_last_q;
  line_t evict_ins_last_addr_q;
  logic [ReqCreditW-1:0] req_credits_q;

  always_comb begin
    released = '0;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_valid[r]) released[release_trk[r]] = 1'b1;
    end
  end

  // Send a request only under a credit that ingress has given
  assign req_valid = req_go_i && req_credits_q != '0;

  // Insert a victim into a free eviction entry, never on the line inserted
  // in the cycle before, and release an entry only once it heads its line
  assign evict_ins_valid = evict_ins_go_i && int'(evict_ins_idx_i) < NumEvict &&
      !evict_valid_q[evict_ins_idx_i] &&
      !(evict_ins_last_q && evict_ins_last_addr_q == evict_ins_addr_i);
  // Show each entry's line as the eviction engine does, which holds it from
  // before the insert until the entry frees. A free entry shows any line.
  always_comb begin
    for (int e = 0; e < NumEvict; e++) begin
      evict_addr[e] = evict_valid_q[e] ? evict_addr_q[e] : evict_free_addr_i[e];
      if (evict_ins_valid && evict_ins_idx_i == evict_t'(e)) evict_addr[e] = evict_ins_addr_i;
    end
  end

  assign evict_release_valid = evict_release_go_i && int'(evict_release_idx_i) < NumEvict &&
      evict_valid_q[evict_release_idx_i] && evict_head_q[evict_release_idx_i];

  // Take the speculative lookup of the allocation made in the cycle before
  assign spec_taken = spec_go_i && spec_ok_q;
  assign spec_trk = spec_trk_q;

  // Decide only a tracker with a lookup in flight. Act on a speculative
  // lookup only while the tracker is not chained, and on a replay only while
  // the tracker has not waited since it was handed over. Never act on the
  // line of an eviction in the hazard unit's insert stage, because the victim
  // left the same set at most two cycles before.
  assign dec_valid = dec_go_i && pending_q[dec_i.trk] &&
      (dec_i.retry || ((spec_op_q[dec_i.trk] ? !hz_chained[dec_i.trk] :
                        !stale_q[dec_i.trk] && !hz_waiting[dec_i.trk]) &&
                       !(evict_ins_last_q && evict_ins_last_addr_q == u_hazard.trk_addr_q[dec_i.trk])));

  // Complete only a memory read that the tracker has sent, never in the
  // cycle its R beat is announced, and pass its data straight to the
  // requester only where the tracker allows it
  assign rd_done_valid = rd_done_go_i && rd_open_q[rd_done_i.trk] &&
      !(rd_arrive_valid_q && rd_arrive_trk_q == rd_done_i.trk);

  // Take the R beat of an open read at most once, before the read ends, and
  // announce it in the next cycle
  assign rd_take_valid = rd_take_go_i && rd_open_q[rd_take_trk_i] &&
      !rd_arrived_q[rd_take_trk_i] && !(rd_done_valid && rd_done_i.trk == rd_take_trk_i);

  always_comb begin
    rd_done = rd_done_i;
    rd_done.bypassed = rd_done_i.bypassed && u_tracker_table.bypass_ok[rd_done_i.trk];
  end

  // Deliver WriteData only to a tracker that expects it
  assign wdata_valid = wdata_valid_i && wdata_exp[wdata_trk_i];

  // End only a snoop job that the snoop unit has accepted, and leave the
  // jobs of eviction entries free
  assign done_trk = !snp_done_i.htxn[HtxnW-1];
  assign done_trk_idx = trk_t'(snp_done_i.htxn);
  assign snp_done_valid = snp_done_valid_i && (!done_trk || job_open_q[done_trk_idx]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q                <= '0;
      active_q              <= '0;
      looked_q              <= '0;
      pending_q             <= '0;
      spec_op_q             <= '0;
      stale_q               <= '0;
      rd_open_q             <= '0;
      rd_arrived_q          <= '0;
      rd_arrive_valid_q     <= 1'b0;
      rd_arrive_trk_q       <= '0;
      job_open_q            <= '0;
      addr_q                <= '0;
      spec_ok_q             <= 1'b0;
      spec_trk_q            <= '0;
      evict_valid_q         <= '0;
      evict_head_q          <= '0;
      evict_addr_q          <= '0;
      evict_ins_last_q      <= 1'b0;
      evict_ins_last_addr_q <= '0;
      req_credits_q         <= '0;
    end else begin
      busy_q    <= busy_q & ~released;
      active_q  <= active_q & ~released;
      looked_q  <= looked_q & ~released;
      pending_q <= pending_q & ~released;
      rd_open_q <= rd_open_q & ~released;
      job_open_q <= job_open_q & ~released;

      stale_q <= stale_q | (pending_q & hz_waiting);
      if (spec_taken) begin
        pending_q[spec_trk] <= 1'b1;
        spec_op_q[spec_trk] <= 1'b1;
        stale_q[spec_trk]   <= 1'b0;
      end
      if (replay_valid && replay_ready_i) begin
        pending_q[replay.trk] <= 1'b1;
        spec_op_q[replay.trk] <= 1'b0;
        stale_q[replay.trk]   <= 1'b0;
      end
      if (rd_req_valid && rd_req_ready_i) rd_open_q[rd_req.trk] <= 1'b1;
      if (rd_done_valid) rd_open_q[rd_done_i.trk] <= 1'b0;
      if (rd_take_valid) rd_arrived_q[rd_take_trk_i] <= 1'b1;
      rd_arrive_valid_q <= rd_take_valid;
      rd_arrive_trk_q   <= rd_take_trk_i;
      if (job_valid && job_ready_i) job_open_q[trk_t'(job.htxn)] <= 1'b1;
      if (snp_done_valid && done_trk) job_open_q[done_trk_idx] <= 1'b0;
      if (dec_valid) begin
        pending_q[dec_i.trk] <= 1'b0;
        if (!dec_i.retry) looked_q[dec_i.trk] <= 1'b1;
        if (!dec_i.retry && !looked_q[dec_i.trk] && dec_i.mem_read && dec_i.ar_pushed) begin
          rd_open_q[dec_i.trk] <= 1'b1;
        end
        if (!dec_i.retry && !looked_q[dec_i.trk] && dec_i.snp_wait && dec_i.snp_pushed) begin
          job_open_q[dec_i.trk] <= 1'b1;
        end
      end

      if (alloc_valid) begin
        busy_q[alloc.trk]    <= 1'b1;
        active_q[alloc.trk]  <= alloc.err == ReqOk;
        looked_q[alloc.trk]  <= 1'b0;
        pending_q[alloc.trk] <= 1'b0;
        rd_open_q[alloc.trk] <= 1'b0;
        rd_arrived_q[alloc.trk] <= 1'b0;
        job_open_q[alloc.trk] <= 1'b0;
        addr_q[alloc.trk]    <= alloc.req.addr;
      end
      spec_ok_q  <= alloc_valid && alloc.err == ReqOk;
      spec_trk_q <= alloc.trk;

      if (evict_wake_valid) evict_head_q[evict_wake_idx] <= 1'b1;
      if (evict_release_valid) begin
        evict_valid_q[evict_release_idx_i] <= 1'b0;
        evict_head_q[evict_release_idx_i]  <= 1'b0;
      end
      if (evict_ins_valid) begin
        evict_valid_q[evict_ins_idx_i] <= 1'b1;
        evict_head_q[evict_ins_idx_i]  <= 1'b0;
        evict_addr_q[evict_ins_idx_i]  <= evict_ins_addr_i;
      end
      evict_ins_last_q      <= evict_ins_valid;
      evict_ins_last_addr_q <= evict_ins_addr_i;

      req_credits_q         <= req_credits_q + ReqCreditW'(req_credit) - ReqCreditW'(req_valid);
    end
  end

  // ------------------------------------------------------------------
  // Property
  // ------------------------------------------------------------------

  // Offer a tracker's snoop job only while no job of it is open
  logic job_bad;

  assign job_bad = job_valid && job_open_q[trk_t'(job.htxn)];

  // No two trackers past their lookup hold one line, and none holds a line
  // whose eviction entry heads the chain
  logic line_bad;

  always_comb begin
    line_bad = 1'b0;
    for (int t = 0; t < NumTrk; t++) begin
      if (active_q[t] && looked_q[t]) begin
        for (int u = t + 1; u < NumTrk; u++) begin
          if (active_q[u] && looked_q[u] && addr_q[u] == addr_q[t]) line_bad = 1'b1;
        end
        for (int e = 0; e < NumEvict; e++) begin
          if (evict_valid_q[e] && evict_head_q[e] && evict_addr_q[e] == addr_q[t]) begin
            line_bad = 1'b1;
          end
        end
      end
    end
    for (int e = 0; e < NumEvict; e++) begin
      for (int f = e + 1; f < NumEvict; f++) begin
        if (evict_valid_q[e] && evict_head_q[e] && evict_valid_q[f] && evict_head_q[f] &&
            evict_addr_q[f] == evict_addr_q[e]) begin
          line_bad = 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Strengthening invariants
  // ------------------------------------------------------------------

  // Find the storage index of a receive buffer slot
  function automatic int buf_index(input int index);
    return index >= ReqBufDepth ? index - ReqBufDepth : index;
  endfunction

  // Receive buffer, tracker states and pool counts of ingress
  logic ingress_bad;

  always_comb begin
    ingress_bad = int'(req_credits_q) + int'(u_ingress.credit_q) + int'(u_ingress.owed_q) +
        int'(u_ingress.in_valid_q) + int'(u_ingress.buf_count_q) != ReqBufDepth ||
        int'(u_ingress.buf_count_q) > ReqBufDepth ||
        int'(u_ingress.buf_wr_q) !=
        buf_index(int'(u_ingress.buf_rd_q) + int'(u_ingress.buf_count_q)) ||
        int'(u_ingress.buf_rd_q) >= ReqBufDepth || u_ingress.busy_q != busy_q || u_ingress.free_q !=
        ~u_ingress.busy_q || (u_ingress.grantable_q & ~u_ingress.busy_q) != '0 ||
        u_ingress.avail_shared_q > u_ingress.NumShared;
    for (int k = 0; k < NumQos; k++) begin
      if (u_ingress.avail_reserved_q[k] > 1) ingress_bad = 1'b1;
    end
  end

  // Entries of the hazard unit against the shadow
  typedef logic [$clog2(NumEntries)-1:0] entry_idx_t;

  logic [NumEntries-1:0] settled;
  logic [NumEntries-1:0] evict_pending;
  entry_idx_t alloc_entry;
  entry_idx_t evict_entry;
  logic [11:0] hazard_terms;
  logic hazard_bad;

  assign alloc_entry = entry_idx_t'(u_hazard.alloc_ins_trk_q);
  assign evict_entry = entry_idx_t'(NumTrk) + entry_idx_t'(u_hazard.evict_ins_idx_q);

  always_comb begin
    settled = u_hazard.valid_q;
    if (u_hazard.alloc_ins_valid_q) settled[alloc_entry] = 1'b0;
    evict_pending = '0;
    if (u_hazard.evict_ins_valid_q) evict_pending[evict_entry] = 1'b1;
  end

  always_comb begin
    hazard_terms = '0;
    hazard_terms[0] = (active_q & ~busy_q) != '0 || (rd_open_q & ~busy_q) != '0 ||
        (job_open_q & ~busy_q) != '0 ||
        u_hazard.valid_q[NumTrk-1:0] != active_q || u_hazard.looked_q != looked_q ||
        (looked_q & ~active_q) != '0 || (looked_q & u_hazard.waiting_q[NumTrk-1:0]) != '0;
    hazard_terms[1] = (u_hazard.wake_pending_q & ~active_q) != '0 ||
        (u_hazard.rereport_pending_q & ~active_q) != '0 ||
        (hz_res_valid && !active_q[hz_res_trk]) ||
        (hz_rereport_valid && !active_q[hz_rereport_trk]) || (wake_valid && !active_q[wake_trk]) ||
        (u_hazard.rereport_pending_q & looked_q) != '0 ||
        (u_hazard.wake_pending_q & u_hazard.waiting_q[NumTrk-1:0]) != '0 ||
        (hz_res_valid && looked_q[hz_res_trk]) ||
        (hz_rereport_valid && looked_q[hz_rereport_trk]) ||
        (wake_valid && u_hazard.waiting_q[wake_trk]) ||
        (u_hazard.waiting_q & ~u_hazard.valid_q) != '0 ||
        (u_hazard.tail_q & ~u_hazard.valid_q) != '0 ||
        (u_hazard.waiting_q[NumTrk-1:0] & ~u_hazard.chained_q) != '0;
    hazard_terms[2] = u_hazard.alloc_ins_valid_q != spec_ok_q ||
        (spec_ok_q && u_hazard.alloc_ins_trk_q != spec_trk_q) ||
        u_hazard.evict_ins_valid_q != evict_ins_last_q ||
        (evict_ins_last_q && u_hazard.addr[NumTrk+int'(u_hazard.evict_ins_idx_q)] !=
         evict_ins_last_addr_q);
    for (int t = 0; t < NumTrk; t++) begin
      if (active_q[t] && u_hazard.trk_addr_q[t] != addr_q[t]) hazard_terms[3] = 1'b1;
    end
    for (int e = 0; e < NumEvict; e++) begin
      if ((u_hazard.valid_q[NumTrk+e] || evict_pending[NumTrk+e]) != evict_valid_q[e] ||
          (u_hazard.valid_q[NumTrk+e] && evict_pending[NumTrk+e]) ||
          (evict_valid_q[e] && u_hazard.addr[NumTrk+e] != evict_addr_q[e])) begin
        hazard_terms[4] = 1'b1;
      end
      if (evict_head_q[e] && (!u_hazard.valid_q[NumTrk+e] || u_hazard.waiting_q[NumTrk+e] ||
                              u_hazard.evict_wake_pending_q[e] ||
                              (u_hazard.evict_wake_valid_q && u_hazard.evict_wake_idx_q == e))) begin
        hazard_terms[5] = 1'b1;
      end
      if ((u_hazard.evict_wake_pending_q[e] ||
           (u_hazard.evict_wake_valid_q && u_hazard.evict_wake_idx_q == e)) &&
          (!u_hazard.valid_q[NumTrk+e] || u_hazard.waiting_q[NumTrk+e])) begin
        hazard_terms[6] = 1'b1;
      end
    end

    // Re-reports, each for a tracker that waits on a new eviction entry
    // whose wake has not yet left
    if ((u_hazard.rereport_pending_q & (u_hazard.rereport_pending_q - 1'b1)) != '0)
      hazard_terms[11] = 1'b1;
    for (int t = 0; t < NumTrk; t++) begin
      if (u_hazard.rereport_pending_q[t] || (hz_rereport_valid && hz_rereport_trk == trk_t'(t)))
      begin
        if (!u_hazard.waiting_q[t] || int'(u_hazard.waits_on_q[t]) < NumTrk ||
            int'(u_hazard.waits_on_q[t]) >= NumEntries ||
            evict_head_q[int'(u_hazard.waits_on_q[t])-NumTrk]) begin
          hazard_terms[11] = 1'b1;
        end
        if (u_hazard.rereport_pending_q[t] && u_hazard.evict_wake_valid_q &&
            int'(u_hazard.evict_wake_idx_q) + NumTrk == int'(u_hazard.waits_on_q[t])) begin
          hazard_terms[11] = 1'b1;
        end
      end
    end

    // Allocation in its insert stage, with its compare result
    if (u_hazard.alloc_ins_valid_q) begin
      hazard_terms[7] = !active_q[alloc_entry] || looked_q[alloc_entry] ||
          u_hazard.waiting_q[alloc_entry] || !u_hazard.tail_q[alloc_entry] ||
          u_hazard.alloc_ins_match_q[alloc_entry];
      for (int i = 0; i < NumEntries; i++) begin
        if (i != int'(alloc_entry) && u_hazard.alloc_ins_match_q[i] !=
            (u_hazard.addr[i] == u_hazard.addr[alloc_entry] &&
             (u_hazard.valid_q[i] || evict_pending[i]))) begin
          hazard_terms[8] = 1'b1;
        end
      end
    end

    // Eviction in its insert stage, with its compare result
    if (u_hazard.evict_ins_valid_q) begin
      hazard_terms[9] = evict_head_q[u_hazard.evict_ins_idx_q];
      for (int i = 0; i < NumEntries; i++) begin
        if (u_hazard.evict_ins_match_q[i] != (u_hazard.valid_q[i] && settled[i] &&
                                              u_hazard.addr[i] == u_hazard.addr[evict_entry])) begin
          hazard_terms[10] = 1'b1;
        end
      end
    end
  end

  assign hazard_bad = hazard_terms != '0;

  // Each line's settled entries form one chain from its tail to its head.
  // The walk is unrolled to the entry count, so a cycle or a second chain on
  // the line leaves entries that the walk does not count.
  logic chain_bad;

  always_comb begin
    chain_bad = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      if (settled[i] && u_hazard.waiting_q[i]) begin
        if (int'(u_hazard.waits_on_q[i]) >= NumEntries || u_hazard.waits_on_q[i] == entry_idx_t'(i))
        begin
          chain_bad = 1'b1;
        end else if (!settled[u_hazard.waits_on_q[i]] ||
                     u_hazard.addr[u_hazard.waits_on_q[i]] != u_hazard.addr[i]) begin
          chain_bad = 1'b1;
        end
        for (int j = i + 1; j < NumEntries; j++) begin
          if (settled[j] && u_hazard.waiting_q[j] &&
              u_hazard.waits_on_q[j] == u_hazard.waits_on_q[i]) begin
            chain_bad = 1'b1;
          end
        end
      end
    end

    for (int i = 0; i < NumEntries; i++) begin
      if (settled[i]) begin
        int   on_line;
        int   heads;
        int   tails;
        int   steps;
        int   current;
        logic done;
        on_line = 0;
        heads   = 0;
        tails   = 0;
        for (int j = 0; j < NumEntries; j++) begin
          if (settled[j] && u_hazard.addr[j] == u_hazard.addr[i]) begin
            on_line++;
            heads += int'(!u_hazard.waiting_q[j]);
            tails += int'(u_hazard.tail_q[j]);
          end
        end
        if (heads != 1 || tails != 1) chain_bad = 1'b1;
        if (u_hazard.tail_q[i]) begin
          steps = 0;
          current = i;
          done = 1'b0;
          for (int k = 0; k < NumEntries; k++) begin
            if (!done) begin
              steps++;
              if (!u_hazard.waiting_q[current]) done = 1'b1;
              else
                current = int'(u_hazard.waits_on_q[current]) < NumEntries ?
                  int'(u_hazard.waits_on_q[current]) : current;
            end
          end
          if (!done || steps != on_line) chain_bad = 1'b1;
        end
      end
    end
  end

  // Tracker states and the arbiters that can complete a tracker
  `include "shn_comp_table.svh"

  logic [NumTrk-1:0] release_named;
  logic table_bad;

  always_comb begin
    release_named = '0;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_valid[r]) release_named[release_trk[r]] = 1'b1;
    end
  end

  logic [7:0] table_terms;

  always_comb begin
    table_terms[0] = (state_busy & ~busy_q) != '0 || (busy_q & ~state_busy) != release_named ||
        (release_named & state_busy) != '0;
    table_terms[1] = (state_busy & (state_err ^ ~active_q)) != '0;
    table_terms[2] = (state_busy & ~state_err & (state_looked ^ looked_q)) != '0 ||
        (release_named & active_q & ~looked_q) != '0;
    table_terms[3] = pending_q != (state_busy & state_pending) || (pending_q & ~active_q) != '0;
    table_terms[4] = (state_busy & state_final & ~state_looked & ~state_err) != '0 ||
        (state_busy & state_early) != '0;
    table_terms[6] = rd_open_q != (state_busy & state_read_open) ||
        job_open_q != (state_busy & state_job_open);
    table_terms[7] = state_job_bad != '0;
    table_terms[5] = 1'b0;
    for (int r = 0; r < NumRelease; r++) begin
      for (int q = r + 1; q < NumRelease; q++) begin
        if (release_valid[r] && release_valid[q] && release_trk[r] == release_trk[q]) begin
          table_terms[5] = 1'b1;
        end
      end
    end
  end

  assign table_bad = table_terms != '0 || arbiter_terms != '0;

  logic inv_bad;
  assign inv_bad = ingress_bad || hazard_bad || chain_bad || table_bad;

  // Record the line of the first tracker released after its lookup, and
  // see a second such release on that line
  logic  first_done_q;
  line_t first_line_q;
  logic  done_again;

  always_comb begin
    done_again = 1'b0;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_valid[r] && active_q[release_trk[r]] && looked_q[release_trk[r]] &&
          first_done_q && addr_q[release_trk[r]] == first_line_q) begin
        done_again = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_done_q <= 1'b0;
      first_line_q <= '0;
    end else if (!first_done_q) begin
      for (int r = 0; r < NumRelease; r++) begin
        if (release_valid[r] && active_q[release_trk[r]] && looked_q[release_trk[r]]) begin
          first_done_q <= 1'b1;
          first_line_q <= addr_q[release_trk[r]];
        end
      end
    end
  end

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
      p_line : assert (!line_bad);
      p_line_inv : assert (!inv_bad);
      p_line_job : assert (!job_bad);
      c_line_two :
      cover (active_q[0] && looked_q[0] && active_q[1] && busy_q[1] &&
                          addr_q[0] == addr_q[1] && hz_waiting[1]);
      c_line_next : cover (evict_valid_q != '0 && looked_q != '0 && released != '0);
`ifdef SHN_LINE_AGAIN
      c_line_again : cover (done_again);
`endif
    end
  end
`endif

`ifndef SYNTHESIS
  a_line_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_bad)
  else $error("%m: two trackers past their lookup hold one line");

  a_line_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_bad)
  else $error("%m: a tracker offered a snoop job while one is open");

  a_line_invariants :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inv_bad)
  else $error("%m: a strengthening invariant does not hold");
`endif

endmodule
