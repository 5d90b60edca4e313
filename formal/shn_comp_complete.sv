// Tracker completion harness
module shn_comp_complete
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ingress choices
    input logic   alloc_go_i,
    input alloc_t alloc_i,
    input logic   spec_go_i,

    // hazard unit choices
    input logic chained_i,
    input logic rereport_go_i,
    input trk_t rereport_trk_i,
    input logic wake_go_i,
    input trk_t wake_trk_i,
    input logic [NumTrk-1:0] post_hold_i,
    input logic [NumTrk-1:0] comp_hold_i,
    input logic [NumTrk-1:0] release_hold_i,

    // filter pipeline choices
    input logic    replay_ready_i,
    input logic    dec_go_i,
    input sf_dec_t dec_i,
    input logic    evict_free_i,

    // snoop unit choices
    input logic      job_ready_i,
    input logic      done_go_i,
    input trk_t      done_trk_i,
    input snp_done_t done_i,

    // AXI master choices
    input logic     rd_ready_i,
    input logic     wr_ready_i,
    input logic     rd_done_go_i,
    input rd_done_t rd_done_i,
    input logic     posted_go_i,
    input trk_t     posted_trk_i,
    input logic     take_go_i,
    input trk_t     take_trk_i,
    input logic     hdr_go_i,
    input trk_t     hdr_trk_i,

    // agent choices
    input logic [RspInLanes-1:0] ack_go_i,
    input trk_t [RspInLanes-1:0] ack_trk_i,
    input logic                  wdata_go_i,
    input trk_t                  wdata_trk_i,

    // atomic unit and egress choices
    input logic opnd_ready_i,
    input logic exec_ready_i,
    input logic alu_go_i,
    input trk_t alu_trk_i,
    input logic rsp_ready_i,
    input logic dat_ready_i
);

  // Environment bounds, in cycles
  localparam int ResultDelay = 2;
  localparam int ReadyBound = 2;
  localparam int DecideBound = 6;
  localparam int SnoopBound = 6;
  localparam int ReadBound = 6;
  localparam int PostBound = 6;
  localparam int WriteDataBound = 4;
  localparam int AckBound = 4;
  localparam int AluBound = 4;
  localparam int WakeBound = 8;
  localparam int EvictFreeBound = 8;
  localparam int HoldBudget = 2;
  localparam int RetryBudget = 1;
  localparam int RereportBudget = 1;
  localparam int CancelBudget = 1 + RereportBudget;

  // Arbiter service bounds for a taker that stalls at most 1, 2 or 3
  // cycles, proved by the arbiter harness
  localparam int ServiceBound = 10;
  localparam int ReleaseServiceBound = 15;
  localparam int GrantableServiceBound = 20;

  localparam int TimerW = 5;
  localparam int AgeW = 9;

  // ------------------------------------------------------------------
  // Unit under proof
  // ------------------------------------------------------------------

  logic hz_res_valid;
  trk_t hz_res_trk;
  logic hz_res_chained;
  logic hz_rereport_valid;
  trk_t hz_rereport_trk;
  logic wake_valid;
  trk_t wake_trk;
  logic [NumTrk-1:0] hz_waiting;
  logic [NumRelease-1:0] release_valid;
  trk_t [NumRelease-1:0] release_trk;
  logic post_valid;
  trk_t post_trk;
  logic comp_valid;
  trk_t comp_trk;
  logic [NumTrk-1:0] post_hold;
  logic [NumTrk-1:0] comp_hold;
  logic [NumTrk-1:0] release_hold;
  logic grantable_valid;
  trk_t grantable_trk;
  logic replay_valid;
  alloc_t replay;
  logic replay_repair;
  logic dec_valid;
  sf_dec_t dec;
  logic job_valid;
  snp_job_t job;
  logic snp_done_valid;
  snp_done_t snp_done;
  logic rd_valid;
  rd_req_t rd_req;
  logic wr_valid;
  wr_req_t wr_req;
  logic rd_done_valid;
  logic wr_posted_valid;
  slot_t wr_posted;
  r_hdr_t hdr;
  logic [RspInLanes-1:0] compack_valid;
  logic wdata_valid;
  logic [NumTrk-1:0] ack_exp;
  logic [NumTrk-1:0] wdata_exp;
  logic [NumTrk-1:0] opnd_exp;
  logic opnd_valid;
  trk_t opnd_trk;
  logic exec_valid;
  trk_t exec_trk;
  logic exec_discard;
  logic alu_done_valid;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic dat_valid;
  dat_slot_req_t dat;
  logic buf_clr_valid;
  slot_t buf_clr_slot;
  logic err_valid;
  err_evt_t err;
  logic unused_outputs;

  logic alloc_valid;
  logic take_valid;
  logic arrive_valid_q;
  trk_t arrive_trk_q;
  logic hdr_valid;
  logic spec_taken;
  trk_t spec_trk;

  shn_tracker_table u_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alloc_valid_i        (alloc_valid),
      .alloc_i              (alloc_i),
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
      .trk_grantable_valid_o(grantable_valid),
      .trk_grantable_o      (grantable_trk),
      .replay_valid_o       (replay_valid),
      .replay_o             (replay),
      .replay_repair_o      (replay_repair),
      .replay_ready_i       (replay_ready_i),
      .dec_valid_i          (dec_valid),
      .dec_i                (dec),
      .evict_free_i         (evict_free_i),
      .job_valid_o          (job_valid),
      .job_o                (job),
      .job_ready_i          (job_ready_i),
      .snp_done_valid_i     (snp_done_valid),
      .snp_done_i           (snp_done),
      .rd_req_valid_o       (rd_valid),
      .rd_req_o             (rd_req),
      .rd_req_ready_i       (rd_ready_i),
      .wr_req_valid_o       (wr_valid),
      .wr_req_o             (wr_req),
      .wr_req_ready_i       (wr_ready_i),
      .rd_done_valid_i      (rd_done_valid),
      .rd_done_i            (rd_done_i),
      .wr_posted_valid_i    (wr_posted_valid),
      .wr_posted_i          (wr_posted),
      .rd_take_valid_i      (take_valid),
      .rd_take_trk_i        (take_trk_i),
      .hdr_req_valid_i      (hdr_valid),
      .hdr_req_trk_i        (hdr_trk_i),
      .hdr_o                (hdr),
      .compack_valid_i      (compack_valid),
      .compack_trk_i        (ack_trk_i),
      .wdata_valid_i        (wdata_valid),
      .wdata_trk_i          (wdata_trk_i),
      .ack_exp_o            (ack_exp),
      .wdata_exp_o          (wdata_exp),
      .opnd_exp_o           (opnd_exp),
      .opnd_req_valid_o     (opnd_valid),
      .opnd_req_trk_o       (opnd_trk),
      .opnd_req_ready_i     (opnd_ready_i),
      .exec_valid_o         (exec_valid),
      .exec_trk_o           (exec_trk),
      .exec_discard_o       (exec_discard),
      .exec_ready_i         (exec_ready_i),
      .alu_done_valid_i     (alu_done_valid),
      .alu_done_trk_i       (alu_trk_i),
      .rsp_valid_o          (rsp_valid),
      .rsp_o                (rsp),
      .rsp_ready_i          (rsp_ready_i),
      .dat_valid_o          (dat_valid),
      .dat_o                (dat),
      .dat_ready_i          (dat_ready_i),
      .buf_clr_valid_o      (buf_clr_valid),
      .buf_clr_slot_o       (buf_clr_slot),
      .err_valid_o          (err_valid),
      .err_o                (err)
  );

  assign unused_outputs = ^{post_valid, post_trk, comp_valid, comp_trk, grantable_valid,
                            grantable_trk, replay, replay_repair, job, rd_req, wr_req, hdr,
                            opnd_exp, opnd_trk, exec_trk, exec_discard, rsp, dat, buf_clr_valid,
                            buf_clr_slot, err_valid, err, wdata_exp};

  // ------------------------------------------------------------------
  // Tracker state as seen by the environment
  // ------------------------------------------------------------------

  typedef struct packed {
    req_op_e op;
    logic busy;
    logic err;
    logic head;
    logic lookup_pending;
    logic lookup_done;
    logic evict_wait;
    logic snp_wait;
    logic snp2;
    logic first_sent;
    logic first_done;
    logic second_sent;
    logic second_done;
    logic fwd;
    logic fwd_data;
    logic repair;
    logic repair_done;
    logic rd_need;
    logic rd_sent;
    logic rd_in;
    logic rd_err;
    logic send_data;
    logic wb_post;
    logic wr_sent;
    logic posted;
    logic datareq_sent;
    logic wdata_in;
    logic final_sent;
    logic ack_in;
    logic grantable_sent;
    logic opnd_held;
    logic exec_sent;
    logic alu_done;
  } trk_state_view_t;

  trk_state_view_t [NumTrk-1:0] view;
  logic [NumTrk-1:0] busy;
  logic [NumTrk-1:0] err_trk;
  logic [NumTrk-1:0] head;
  logic [NumTrk-1:0] pending;
  logic [NumTrk-1:0] looked;
  logic [NumTrk-1:0] evict_wait;
  logic [NumTrk-1:0] job_open;
  logic [NumTrk-1:0] read_open;
  logic [NumTrk-1:0] post_open;
  logic [NumTrk-1:0] ack_open;
  logic [NumTrk-1:0] alu_open;
  logic [NumTrk-1:0] bypass_ok;
  logic [NumTrk-1:0] ack_owed;
  logic [NumTrk-1:0] datareq_owed;
  logic [NumTrk-1:0] atomic;
  logic [NumTrk-1:0] comp_req;
  logic [NumTrk-1:0] datareq_req;
  logic [NumTrk-1:0] datareq_ok;
  logic [NumTrk-1:0] final_req;
  logic [NumTrk-1:0] jobs_done;
  logic [NumTrk-1:0] exec_done;
  logic [NumTrk-1:0] settled;
  logic [NumTrk-1:0] memory_done;
  logic [NumTrk-1:0] wdata_done;
  logic [NumTrk-1:0] release_sent;

  for (genvar t = 0; t < NumTrk; t++) begin : gen_view
    assign view[t].op = u_table.gen_trk[t].u_trk.state_q.op;
    assign view[t].busy = u_table.gen_trk[t].u_trk.state_q.busy;
    assign view[t].err = u_table.gen_trk[t].u_trk.state_q.err;
    assign view[t].head = u_table.gen_trk[t].u_trk.state_q.head;
    assign view[t].lookup_pending = u_table.gen_trk[t].u_trk.state_q.lookup_pending;
    assign view[t].lookup_done = u_table.gen_trk[t].u_trk.state_q.lookup_done;
    assign view[t].evict_wait = u_table.gen_trk[t].u_trk.state_q.evict_wait;
    assign view[t].snp_wait = u_table.gen_trk[t].u_trk.state_q.snp_wait;
    assign view[t].snp2 = u_table.gen_trk[t].u_trk.state_q.snp2;
    assign view[t].first_sent = u_table.gen_trk[t].u_trk.state_q.first_sent;
    assign view[t].first_done = u_table.gen_trk[t].u_trk.state_q.first_done;
    assign view[t].second_sent = u_table.gen_trk[t].u_trk.state_q.second_sent;
    assign view[t].second_done = u_table.gen_trk[t].u_trk.state_q.second_done;
    assign view[t].fwd = u_table.gen_trk[t].u_trk.state_q.fwd;
    assign view[t].fwd_data = u_table.gen_trk[t].u_trk.state_q.fwd_data;
    assign view[t].repair = u_table.gen_trk[t].u_trk.state_q.repair;
    assign view[t].repair_done = u_table.gen_trk[t].u_trk.state_q.repair_done;
    assign view[t].rd_need = u_table.gen_trk[t].u_trk.state_q.rd_need;
    assign view[t].rd_sent = u_table.gen_trk[t].u_trk.state_q.rd_sent;
    assign view[t].rd_in = u_table.gen_trk[t].u_trk.state_q.rd_in;
    assign view[t].rd_err = u_table.gen_trk[t].u_trk.state_q.rd_err;
    assign view[t].send_data = u_table.gen_trk[t].u_trk.state_q.send_data;
    assign view[t].wb_post = u_table.gen_trk[t].u_trk.state_q.wb_post;
    assign view[t].wr_sent = u_table.gen_trk[t].u_trk.state_q.wr_sent;
    assign view[t].posted = u_table.gen_trk[t].u_trk.state_q.posted;
    assign view[t].datareq_sent = u_table.gen_trk[t].u_trk.state_q.datareq_sent;
    assign view[t].wdata_in = u_table.gen_trk[t].u_trk.state_q.wdata_in;
    assign view[t].final_sent = u_table.gen_trk[t].u_trk.state_q.final_sent;
    assign view[t].ack_in = u_table.gen_trk[t].u_trk.state_q.ack_in;
    assign view[t].grantable_sent = u_table.gen_trk[t].u_trk.state_q.grantable_sent;
    assign view[t].opnd_held = u_table.gen_trk[t].u_trk.state_q.opnd_held;
    assign view[t].exec_sent = u_table.gen_trk[t].u_trk.state_q.exec_sent;
    assign view[t].alu_done = u_table.gen_trk[t].u_trk.state_q.alu_done;

    assign busy[t] = view[t].busy;
    assign err_trk[t] = view[t].err;
    assign head[t] = view[t].head;
    assign pending[t] = view[t].lookup_pending;
    assign looked[t] = view[t].lookup_done;
    assign evict_wait[t] = view[t].evict_wait;
    assign job_open[t] = busy[t] && ((view[t].first_sent && !view[t].first_done) ||
                                     (view[t].second_sent && !view[t].second_done));
    assign read_open[t] = busy[t] && view[t].rd_sent && !view[t].rd_in;
    assign post_open[t] = busy[t] && view[t].wr_sent && !view[t].posted;
    assign ack_open[t] = ack_exp[t] && view[t].final_sent;
    assign alu_open[t] = busy[t] && view[t].exec_sent && !view[t].alu_done && !view[t].rd_err;
    assign bypass_ok[t] = u_table.gen_trk[t].u_trk.bypass_ok_o;
    assign ack_owed[t] = u_table.gen_trk[t].u_trk.ack_owed;
    assign datareq_owed[t] = u_table.gen_trk[t].u_trk.datareq_owed;
    assign atomic[t] = u_table.gen_trk[t].u_trk.atomic;
    assign comp_req[t] = u_table.gen_trk[t].u_trk.comp_req;
    assign datareq_req[t] = u_table.gen_trk[t].u_trk.datareq_req;
    assign datareq_ok[t] = u_table.gen_trk[t].u_trk.datareq_ok;
    assign final_req[t] = u_table.gen_trk[t].u_trk.final_req;
    assign jobs_done[t] = u_table.gen_trk[t].u_trk.jobs_done;
    assign exec_done[t] = u_table.gen_trk[t].u_trk.exec_done;
    assign settled[t] = u_table.gen_trk[t].u_trk.settled;
    assign memory_done[t] = u_table.gen_trk[t].u_trk.memory_done;
    assign wdata_done[t] = u_table.gen_trk[t].u_trk.wdata_done;
    assign release_sent[t] = u_table.release_sent[t];
  end

  // ------------------------------------------------------------------
  // Ingress
  // ------------------------------------------------------------------

  // Allocate only a free tracker, and offer its speculative lookup in the
  // next cycle
  logic alloc_last_q;
  trk_t alloc_last_trk_q;
  logic alloc_last_ok_q;

  assign alloc_valid = alloc_go_i && !busy[alloc_i.trk];
  assign spec_taken  = spec_go_i && alloc_last_q && alloc_last_ok_q;
  assign spec_trk    = alloc_last_trk_q;

  // ------------------------------------------------------------------
  // Hazard unit
  // ------------------------------------------------------------------

  // Report the chain place of each allocation without an error two cycles
  // after it
  logic [ResultDelay-1:0] result_due_q;
  trk_t [ResultDelay-1:0] result_trk_q;
  logic [NumTrk-1:0][1:0] result_left;

  assign hz_res_valid   = result_due_q[ResultDelay-1];
  assign hz_res_trk     = result_trk_q[ResultDelay-1];
  assign hz_res_chained = chained_i;

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      result_left[t] = '0;
      for (int d = 0; d < ResultDelay; d++) begin
        if (result_due_q[d] && result_trk_q[d] == trk_t'(t)) result_left[t] = 2'(ResultDelay - d);
      end
    end
  end

  // Chained and waiting trackers, re-reports and wakes
  logic [NumTrk-1:0] chained_q;
  logic [NumTrk-1:0] waiting_q;
  logic [NumTrk-1:0] spec_q;
  logic [NumTrk-1:0] arrived_q;
  logic [NumTrk-1:0] hdr_seen_q;
  logic rereport_valid_q;
  trk_t rereport_trk_q;
  logic rereport_ok;
  logic [NumTrk-1:0][1:0] rereports_q;
  logic [NumTrk-1:0][1:0] retries_q;
  logic [NumTrk-1:0][1:0] cancels_q;
  logic [NumTrk-1:0] cancel;
  logic [NumTrk-1:0][1:0] holds_q;

  assign rereport_ok = rereport_go_i && !rereport_valid_q && busy[rereport_trk_i] &&
      !err_trk[rereport_trk_i] && head[rereport_trk_i] && !looked[rereport_trk_i] &&
      !waiting_q[rereport_trk_i] && result_left[rereport_trk_i] == '0 &&
      rereports_q[rereport_trk_i] < 2'(RereportBudget) &&
      !(dec_valid && !dec.retry && dec.trk == rereport_trk_i);
  assign hz_rereport_valid = rereport_valid_q;
  assign hz_rereport_trk = rereport_trk_q;
  assign hz_waiting = waiting_q;

  assign wake_valid = wake_go_i && waiting_q[wake_trk_i] && busy[wake_trk_i] &&
      !(rereport_valid_q && rereport_trk_q == wake_trk_i);
  assign wake_trk = wake_trk_i;

  // Hold an I/O write for a few cycles of its life at most
  for (genvar t = 0; t < NumTrk; t++) begin : gen_hold
    logic budget;
    assign budget = busy[t] && holds_q[t] < 2'(HoldBudget);
    assign post_hold[t] = post_hold_i[t] && budget;
    assign comp_hold[t] = comp_hold_i[t] && budget;
    assign release_hold[t] = release_hold_i[t] && budget;
  end

  // ------------------------------------------------------------------
  // Filter pipeline, snoop unit, AXI master, agents and atomic unit
  // ------------------------------------------------------------------

  logic dec_ok;

  // A lookup must be cancelled while its tracker waits in its chain, and a
  // speculative one when the tracker was chained
  assign cancel = waiting_q | (spec_q & chained_q);

  always_comb begin
    dec = dec_i;
    dec_ok = busy[dec_i.trk] && pending[dec_i.trk];
    if (!dec_i.retry) begin
      dec.evict_wait = 1'b0;
      // Act on a lookup only for a head whose place is known and current
      dec_ok = dec_ok && !cancel[dec_i.trk] && result_left[dec_i.trk] == '0 &&
          !(dec_i.mem_read && dec_i.fwd) &&
          (dec_i.snp_wait || (!dec_i.snp2 && !dec_i.fwd)) &&
          (!dec_i.fwd || view[dec_i.trk].op inside {ReqReadShared, ReqReadUnique, ReqReadOnce}) &&
          (!dec_i.send_data ||
           view[dec_i.trk].op inside {ReqReadShared, ReqReadUnique, ReqReadOnce, ReqAtomic}) &&
          (!dec_i.wb_post ||
           view[dec_i.trk].op inside {ReqWriteBack, ReqWriteFull, ReqWritePartial, ReqAtomic});
    end else begin
      // Retry a lookup that is not cancelled on a full eviction buffer only.
      // A repair pass is never retried.
      dec.evict_wait = !cancel[dec_i.trk];
      dec_ok = dec_ok && !looked[dec_i.trk] &&
          (cancel[dec_i.trk] ? cancels_q[dec_i.trk] < 2'(CancelBudget) :
                               retries_q[dec_i.trk] < 2'(RetryBudget));
    end
  end

  assign dec_valid = dec_go_i && dec_ok;

  always_comb begin
    snp_done = done_i;
    snp_done.htxn = trk_htxn(done_trk_i);
  end

  assign snp_done_valid = done_go_i && job_open[done_trk_i];
  assign rd_done_valid = rd_done_go_i && read_open[rd_done_i.trk] &&
      !(arrive_valid_q && arrive_trk_q == rd_done_i.trk) &&
      (!rd_done_i.bypassed || bypass_ok[rd_done_i.trk]);
  assign wr_posted_valid = posted_go_i && post_open[posted_trk_i];
  assign wr_posted = trk_slot(posted_trk_i);
  assign wdata_valid = wdata_go_i && wdata_exp[wdata_trk_i];
  assign alu_done_valid = alu_go_i && alu_open[alu_trk_i];

  // Ask for the header of a read once, while its data is due, never in the
  // cycle its R beat is announced
  assign hdr_valid = hdr_go_i && read_open[hdr_trk_i] && !hdr_seen_q[hdr_trk_i] &&
      !(arrive_valid_q && arrive_trk_q == hdr_trk_i);

  // An agent sends each CompAck once, on one lane
  always_comb begin
    for (int l = 0; l < RspInLanes; l++) begin
      compack_valid[l] = ack_go_i[l] && ack_exp[ack_trk_i[l]];
      for (int k = 0; k < l; k++) begin
        if (ack_go_i[k] && ack_trk_i[k] == ack_trk_i[l]) compack_valid[l] = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Harness registers
  // ------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_last_q     <= 1'b0;
      alloc_last_trk_q <= '0;
      alloc_last_ok_q  <= 1'b0;
      result_due_q     <= '0;
      result_trk_q     <= '0;
      chained_q        <= '0;
      waiting_q        <= '0;
      spec_q           <= '0;
      arrived_q        <= '0;
      hdr_seen_q       <= '0;
      arrive_valid_q   <= 1'b0;
      arrive_trk_q     <= '0;
      rereport_valid_q <= 1'b0;
      rereport_trk_q   <= '0;
      rereports_q      <= '0;
      retries_q        <= '0;
      cancels_q        <= '0;
      holds_q          <= '0;
    end else begin
      alloc_last_q     <= alloc_valid;
      alloc_last_trk_q <= alloc_i.trk;
      alloc_last_ok_q  <= alloc_i.err == ReqOk;
      result_due_q     <= {result_due_q[ResultDelay-2:0], alloc_valid && alloc_i.err == ReqOk};
      result_trk_q     <= {result_trk_q[ResultDelay-2:0], alloc_i.trk};
      rereport_valid_q <= rereport_ok;
      if (rereport_ok) rereport_trk_q <= rereport_trk_i;
      arrive_valid_q <= take_valid;
      arrive_trk_q   <= take_trk_i;

      for (int t = 0; t < NumTrk; t++) begin
        if (alloc_valid && alloc_i.trk == trk_t'(t)) begin
          chained_q[t]   <= 1'b0;
          waiting_q[t]   <= 1'b0;
          spec_q[t]      <= 1'b0;
          arrived_q[t]   <= 1'b0;
          hdr_seen_q[t]  <= 1'b0;
          rereports_q[t] <= '0;
          retries_q[t]   <= '0;
          cancels_q[t]   <= '0;
          holds_q[t]     <= '0;
        end else begin
          if (hz_res_valid && hz_res_trk == trk_t'(t) && hz_res_chained) begin
            chained_q[t] <= 1'b1;
            waiting_q[t] <= 1'b1;
          end
          if (rereport_ok && rereport_trk_i == trk_t'(t)) begin
            chained_q[t]   <= 1'b1;
            waiting_q[t]   <= 1'b1;
            rereports_q[t] <= rereports_q[t] + 2'd1;
          end
          if (wake_valid && wake_trk == trk_t'(t)) waiting_q[t] <= 1'b0;
          if (spec_taken && spec_trk == trk_t'(t)) spec_q[t] <= 1'b1;
          if (u_table.replay_sent[t]) spec_q[t] <= 1'b0;
          if (dec_valid && dec.trk == trk_t'(t)) begin
            spec_q[t] <= 1'b0;
            if (dec.retry && cancel[t]) cancels_q[t] <= cancels_q[t] + 2'd1;
            if (dec.retry && !cancel[t]) retries_q[t] <= retries_q[t] + 2'd1;
          end
          if (take_valid && take_trk_i == trk_t'(t)) arrived_q[t] <= 1'b1;
          if (hdr_valid && hdr_trk_i == trk_t'(t)) hdr_seen_q[t] <= 1'b1;
          if (post_hold[t] || comp_hold[t] || release_hold[t]) holds_q[t] <= holds_q[t] + 2'd1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Environment and arbiter timers
  // ------------------------------------------------------------------

  // Count the cycles each owed event and each arbiter request has waited
  typedef enum int {
    PortReplay,
    PortJob,
    PortRead,
    PortWrite,
    PortRsp,
    PortDat,
    PortOperand,
    PortExec,
    PortGrantable,
    PortRelease,
    NumPorts
  } port_e;

  logic [NumTrk-1:0][TimerW-1:0] decide_q;
  logic [NumTrk-1:0][TimerW-1:0] snoop_q;
  logic [NumTrk-1:0][TimerW-1:0] read_q;
  logic [NumTrk-1:0][TimerW-1:0] post_q;
  logic [NumTrk-1:0][TimerW-1:0] wdata_q;
  logic [NumTrk-1:0][TimerW-1:0] ack_q;
  logic [NumTrk-1:0][TimerW-1:0] alu_q;
  logic [NumTrk-1:0][TimerW-1:0] wake_q;
  logic [TimerW-1:0] evict_free_q;
  logic [NumPorts-1:0][NumTrk-1:0] port_req;
  logic [NumPorts-1:0][NumTrk-1:0] port_sent;
  logic [NumPorts-1:0][NumTrk-1:0][TimerW-1:0] port_wait_q;
  logic [NumPorts-1:0][TimerW-1:0] port_bound;
  logic [NumPorts-1:0] port_valid;
  logic [NumPorts-1:0] port_ready;
  logic [NumPorts-1:0][TimerW-1:0] stall_q;
  logic [NumTrk-1:0][AgeW-1:0] age_q;

  // Take the R beat of a read at most once, while its data is due and
  // before its header is asked for or its read ends, and announce it in the
  // next cycle. The read ends neither in that cycle nor in the next, so the
  // beat is taken at the latest two cycles before the read's bound. A read
  // served from the write buffer has no R beat and is never taken.
  assign take_valid = take_go_i && read_open[take_trk_i] && !arrived_q[take_trk_i] &&
      read_q[take_trk_i] < TimerW'(ReadBound - 2) &&
      !hdr_seen_q[take_trk_i] && !(hdr_valid && hdr_trk_i == take_trk_i) &&
      !(rd_done_valid && rd_done_i.trk == take_trk_i);

  assign port_req[PortReplay] = u_table.replay_req;
  assign port_req[PortJob] = u_table.job_req;
  assign port_req[PortRead] = u_table.rd_req;
  assign port_req[PortWrite] = u_table.wr_req;
  assign port_req[PortRsp] = u_table.rsp_req;
  assign port_req[PortDat] = u_table.dat_req;
  assign port_req[PortOperand] = u_table.opnd_req;
  assign port_req[PortExec] = u_table.exec_req;
  assign port_req[PortGrantable] = u_table.grantable_req;
  assign port_req[PortRelease] = u_table.release_req;

  assign port_sent[PortReplay] = u_table.replay_sent;
  assign port_sent[PortJob] = u_table.job_sent;
  assign port_sent[PortRead] = u_table.rd_sent;
  assign port_sent[PortWrite] = u_table.wr_sent;
  assign port_sent[PortRsp] = u_table.rsp_sent;
  assign port_sent[PortDat] = u_table.dat_sent;
  assign port_sent[PortOperand] = u_table.opnd_sent;
  assign port_sent[PortExec] = u_table.exec_sent;
  assign port_sent[PortGrantable] = u_table.arb_grantable_sent;
  assign port_sent[PortRelease] = u_table.arb_release_sent;

  assign port_valid = {
    u_table.arb_release_valid,
    u_table.arb_grantable_valid,
    exec_valid,
    opnd_valid,
    dat_valid,
    rsp_valid,
    wr_valid,
    rd_valid,
    job_valid,
    replay_valid
  };
  assign port_ready = {
    u_table.arb_release_ready,
    !u_table.bypass_grant_q,
    exec_ready_i,
    opnd_ready_i,
    dat_ready_i,
    rsp_ready_i,
    wr_ready_i,
    rd_ready_i,
    job_ready_i,
    replay_ready_i
  };

  always_comb begin
    for (int p = 0; p < NumPorts; p++) port_bound[p] = TimerW'(ServiceBound);
    port_bound[PortGrantable] = TimerW'(GrantableServiceBound);
    port_bound[PortRelease]   = TimerW'(ReleaseServiceBound);
  end

  function automatic logic [TimerW-1:0] step(input logic open, input logic [TimerW-1:0] timer);
    return open ? timer + TimerW'(1) : '0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q     <= '0;
      snoop_q      <= '0;
      read_q       <= '0;
      post_q       <= '0;
      wdata_q      <= '0;
      ack_q        <= '0;
      alu_q        <= '0;
      wake_q       <= '0;
      evict_free_q <= '0;
      port_wait_q  <= '0;
      stall_q      <= '0;
      age_q        <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        decide_q[t] <= step(pending[t] && !(dec_valid && dec.trk == trk_t'(t)), decide_q[t]);
        snoop_q[t] <= step(job_open[t] && !(snp_done_valid && done_trk_i == trk_t'(t)), snoop_q[t]);
        read_q[t] <= step(
            read_open[t] && !(rd_done_valid && rd_done_i.trk == trk_t'(t)), read_q[t]
        );
        post_q[t] <= step(
            post_open[t] && !(wr_posted_valid && posted_trk_i == trk_t'(t)), post_q[t]
        );
        wdata_q[t] <= step(wdata_exp[t] && !(wdata_valid && wdata_trk_i == trk_t'(t)), wdata_q[t]);
        ack_q[t] <= step(ack_open[t] && !u_table.compack_hit[t], ack_q[t]);
        alu_q[t] <= step(alu_open[t] && !(alu_done_valid && alu_trk_i == trk_t'(t)), alu_q[t]);
        wake_q[t] <= step(
            waiting_q[t] && busy[t] && !(wake_valid && wake_trk == trk_t'(t)), wake_q[t]
        );
        age_q[t] <= busy[t] && !release_sent[t] ? age_q[t] + AgeW'(1) : '0;
        for (int p = 0; p < NumPorts; p++) begin
          port_wait_q[p][t] <= step(port_req[p][t] && !port_sent[p][t], port_wait_q[p][t]);
        end
      end
      evict_free_q <= step((|(evict_wait & busy)) && !evict_free_i, evict_free_q);
      for (int p = 0; p < NumPorts; p++) begin
        stall_q[p] <= step(port_valid[p] && !port_ready[p], stall_q[p]);
      end
    end
  end

  // ------------------------------------------------------------------
  // Remaining time of each tracker
  // ------------------------------------------------------------------

  // Charge every step a tracker may still take at its bound, less the
  // cycles it has already waited, and every step that may still be added
  // (a retry, a re-report, a hold or a step after a forwarding snoop) at
  // more than it can add. The sum then falls in every busy cycle.
  localparam int LookupCost = ServiceBound + DecideBound;
  localparam int RetryCost = EvictFreeBound + LookupCost + 1;
  localparam int CancelCost = LookupCost + 1;
  localparam int RereportCost = WakeBound + ServiceBound + 1;
  localparam int HoldCost = GrantableServiceBound + 1;
  localparam int JobCost = ServiceBound + SnoopBound;
  localparam int ReadCost = ServiceBound + ReadBound;
  localparam int AfterSnoopCost = ReadCost + LookupCost + 2;
  localparam int WriteDataCost = 2 * ServiceBound + WriteDataBound;
  localparam int PostCost = ServiceBound + PostBound;
  localparam int ExecCost = ServiceBound + AluBound;
  localparam int WorkMax = 2 * JobCost + AfterSnoopCost + ReadCost + LookupCost + WriteDataCost +
      PostCost + ExecCost + ServiceBound + GrantableServiceBound + AckBound + ReleaseServiceBound;
  localparam int PlaceMax = ResultDelay + WakeBound + LookupCost + RetryBudget * RetryCost +
      CancelBudget * CancelCost + RereportBudget * RereportCost;
  localparam int HoldMax = HoldBudget * HoldCost;
  localparam int RemainMax = PlaceMax + WorkMax + HoldMax;

  // Sum the remaining time in 11 bits, which hold twice RemainMax. A term
  // that wraps needs a timer past its bound, which the timer check rejects.
  localparam int CycleW = 11;
  typedef logic [CycleW-1:0] cycles_t;

  cycles_t [NumTrk-1:0] place_left;
  cycles_t [NumTrk-1:0] job_left;
  cycles_t [NumTrk-1:0] memory_left;
  cycles_t [NumTrk-1:0] write_left;
  cycles_t [NumTrk-1:0] answer_left;
  cycles_t [NumTrk-1:0] close_left;
  cycles_t [NumTrk-1:0] hold_left;
  cycles_t [NumTrk-1:0] remain;

  function automatic cycles_t service(input int port, input int t, input int bound);
    return port_req[port][t] ? cycles_t'(bound) - cycles_t'(port_wait_q[port][t]) : cycles_t'(bound);
  endfunction

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      // Lookup until the first decision that is not retried
      place_left[t] = 0;
      if (result_left[t] != '0) place_left[t] += int'(result_left[t]) + WakeBound;
      else if (waiting_q[t]) place_left[t] += WakeBound - int'(wake_q[t]);
      if (pending[t]) place_left[t] += DecideBound - int'(decide_q[t]);
      else place_left[t] += service(PortReplay, t, ServiceBound) + DecideBound;
      if (evict_wait[t]) place_left[t] += EvictFreeBound - int'(evict_free_q);
      place_left[t] += (RetryBudget - int'(retries_q[t])) * RetryCost;
      place_left[t] += (CancelBudget - int'(cancels_q[t])) * CancelCost;
      place_left[t] += (RereportBudget - int'(rereports_q[t])) * RereportCost;

      // Snoop jobs and what may follow them
      job_left[t] = 0;
      if (view[t].snp_wait && !view[t].first_done) begin
        if (view[t].first_sent) job_left[t] += SnoopBound - int'(snoop_q[t]);
        else job_left[t] += service(PortJob, t, ServiceBound) + SnoopBound;
      end
      if (view[t].snp2 && !view[t].second_done) begin
        if (view[t].second_sent) job_left[t] += SnoopBound - int'(snoop_q[t]);
        else if (view[t].first_done) job_left[t] += service(PortJob, t, ServiceBound) + SnoopBound;
        else job_left[t] += JobCost;
      end
      // A snoop end can add a read, and the last end of a forwarding job a
      // repair pass or a write instead
      if ((view[t].snp_wait && !view[t].first_done) || (view[t].snp2 && !view[t].second_done)) begin
        if (!view[t].rd_need) job_left[t] += ReadCost;
        if (view[t].fwd) job_left[t] += LookupCost;
        job_left[t] += 2;
      end

      // Memory read and repair pass
      memory_left[t] = 0;
      if (view[t].rd_need && !view[t].rd_in) begin
        if (view[t].rd_sent) memory_left[t] += ReadBound - int'(read_q[t]);
        else memory_left[t] += service(PortRead, t, ServiceBound) + ReadBound;
      end
      if (view[t].repair && !view[t].repair_done) begin
        if (pending[t]) memory_left[t] += DecideBound - int'(decide_q[t]);
        else memory_left[t] += service(PortReplay, t, ServiceBound) + DecideBound;
      end

      // DataReq, WriteData, the memory write and the atomic execution
      write_left[t] = 0;
      if (datareq_owed[t] && !view[t].wdata_in) begin
        if (view[t].datareq_sent) begin
          write_left[t] += WriteDataBound - int'(wdata_q[t]);
        end else begin
          if (atomic[t] && !view[t].opnd_held)
            write_left[t] += service(PortOperand, t, ServiceBound);
          if (datareq_req[t]) write_left[t] += service(PortRsp, t, ServiceBound);
          else write_left[t] += ServiceBound;
          write_left[t] += WriteDataBound;
        end
      end
      if ((view[t].wb_post || view[t].fwd_data) && !view[t].posted) begin
        if (view[t].wr_sent) write_left[t] += PostBound - int'(post_q[t]);
        else write_left[t] += service(PortWrite, t, ServiceBound) + PostBound;
      end
      if (atomic[t] && looked[t] && !view[t].exec_sent) begin
        write_left[t] += service(PortExec, t, ServiceBound) + AluBound;
      end
      if (alu_open[t]) write_left[t] += AluBound - int'(alu_q[t]);

      // Answer, grantable report, CompAck and release
      answer_left[t] = 0;
      if (!view[t].final_sent) begin
        if (comp_req[t]) answer_left[t] += service(PortRsp, t, ServiceBound);
        else answer_left[t] += service(PortDat, t, ServiceBound);
      end
      close_left[t] = 0;
      if (ack_owed[t] && !view[t].grantable_sent) begin
        close_left[t] += service(PortGrantable, t, GrantableServiceBound);
      end
      if (ack_owed[t] && !view[t].ack_in) begin
        if (view[t].final_sent) close_left[t] += AckBound - int'(ack_q[t]);
        else close_left[t] += AckBound;
      end
      close_left[t] += service(PortRelease, t, ReleaseServiceBound);

      // Charge a hold in the cycle it drops a request
      hold_left[t] = (HoldBudget - int'(holds_q[t]) -
                      int'(post_hold[t] || comp_hold[t] || release_hold[t])) * HoldCost;
      if (!looked[t] && !err_trk[t]) remain[t] = place_left[t] + WorkMax + hold_left[t];
      else begin
        remain[t] = job_left[t] + memory_left[t] + write_left[t] + answer_left[t] +
            close_left[t] + hold_left[t];
      end
    end
  end

  // Note the release of a tracker that snooped after its lookup, for the
  // cover point
  logic snooped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) snooped_q <= 1'b0;
    else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (release_sent[t] && busy[t] && looked[t] && view[t].snp_wait) snooped_q <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------

  logic [NumTrk-1:0] age_bad;
  logic [NumTrk-1:0] rank_bad;
  logic [NumTrk-1:0] timer_bad;
  logic [NumTrk-1:0] place_bad;
  logic stall_bad;

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      age_bad[t] = busy[t] && age_q[t] >= AgeW'(RemainMax);
    end
  end

  // Tie the remaining time to the age
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      rank_bad[t] = (busy[t] && cycles_t'(age_q[t]) + remain[t] > cycles_t'(RemainMax)) ||
          (!busy[t] && age_q[t] != '0);
    end
  end

  // Keep each timer and budget within its bound
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      timer_bad[t] = decide_q[t] >= TimerW'(DecideBound) || snoop_q[t] >= TimerW'(SnoopBound) ||
          read_q[t] >= TimerW'(ReadBound) || post_q[t] >= TimerW'(PostBound) ||
          wdata_q[t] >= TimerW'(WriteDataBound) || ack_q[t] >= TimerW'(AckBound) ||
          alu_q[t] >= TimerW'(AluBound) || wake_q[t] >= TimerW'(WakeBound) ||
          evict_free_q >= TimerW'(EvictFreeBound) || retries_q[t] > 2'(RetryBudget) ||
          cancels_q[t] > 2'(CancelBudget) ||
          rereports_q[t] > 2'(RereportBudget) || holds_q[t] > 2'(HoldBudget);
      for (int p = 0; p < NumPorts; p++) begin
        if (port_wait_q[p][t] >= port_bound[p]) timer_bad[t] = 1'b1;
      end
    end
  end

  // Keep every request an arbiter holds owed by a busy tracker
  logic [NumPorts-1:0][NumTrk-1:0] arb_pending;
  logic [NumPorts-1:0][NumTrk-1:0] arb_owed;
  logic [NumTrk-1:0] arb_bad;

  logic [NumPorts-1:0] arb_group_valid;
  logic [NumPorts-1:0] arb_out_valid;
  trk_t [NumPorts-1:0] arb_group;
  trk_t [NumPorts-1:0] arb_out;

  `define SHN_COMP_ARB_VIEW(port, inst) \
  assign arb_pending[port] = u_table.inst.in_pipe; \
  assign arb_group_valid[port] = u_table.inst.group_valid_q[0]; \
  assign arb_group[port] = u_table.inst.group_local_q[0]; \
  assign arb_out_valid[port] = u_table.inst.out_valid_q; \
  assign arb_out[port] = u_table.inst.out_idx_q;

  `SHN_COMP_ARB_VIEW(PortReplay, u_replay_arb)
  `SHN_COMP_ARB_VIEW(PortJob, u_job_arb)
  `SHN_COMP_ARB_VIEW(PortRead, u_rd_arb)
  `SHN_COMP_ARB_VIEW(PortWrite, u_wr_arb)
  `SHN_COMP_ARB_VIEW(PortRsp, u_rsp_arb)
  `SHN_COMP_ARB_VIEW(PortDat, u_dat_arb)
  `SHN_COMP_ARB_VIEW(PortOperand, u_opnd_arb)
  `SHN_COMP_ARB_VIEW(PortExec, u_exec_arb)
  `SHN_COMP_ARB_VIEW(PortGrantable, u_grantable_arb)
  `SHN_COMP_ARB_VIEW(PortRelease, u_release_arb)
  `undef SHN_COMP_ARB_VIEW


  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      arb_owed[PortReplay][t] = !pending[t] && !err_trk[t] && !evict_wait[t] &&
          (!looked[t] || (view[t].repair && !view[t].repair_done));
      arb_owed[PortJob][t] = looked[t] && ((view[t].snp_wait && !view[t].first_sent) ||
                                           (view[t].snp2 && view[t].first_done &&
                                            !view[t].second_sent));
      arb_owed[PortRead][t] = view[t].rd_need && !view[t].rd_sent;
      arb_owed[PortWrite][t] = looked[t] && jobs_done[t] && exec_done[t] && !view[t].wr_sent &&
          ((view[t].wb_post && view[t].wdata_in) || view[t].fwd_data);
      arb_owed[PortRsp][t] = (datareq_owed[t] && datareq_ok[t] && !view[t].datareq_sent) ||
          (final_req[t] && !view[t].send_data);
      arb_owed[PortDat][t] = final_req[t] && view[t].send_data;
      arb_owed[PortOperand][t] = atomic[t] && looked[t] && !view[t].opnd_held;
      arb_owed[PortExec][t] = atomic[t] && looked[t] && view[t].final_sent && view[t].wdata_in &&
          !view[t].exec_sent;
      arb_owed[PortGrantable][t] = ack_owed[t] && view[t].final_sent && settled[t] &&
          !view[t].grantable_sent;
      arb_owed[PortRelease][t] = view[t].final_sent && settled[t] &&
          (!ack_owed[t] || (view[t].ack_in && view[t].grantable_sent));
      arb_bad[t] = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (arb_pending[p][t] && !(busy[t] && arb_owed[p][t])) arb_bad[t] = 1'b1;
        if (arb_pending[p][t] != ((arb_group_valid[p] && arb_group[p] == trk_t'(t)) ||
                                  (arb_out_valid[p] && arb_out[p] == trk_t'(t)))) begin
          arb_bad[t] = 1'b1;
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (arb_group_valid[p] && arb_out_valid[p] && arb_group[p] == arb_out[p]) arb_bad = '1;
    end
  end

  // Keep the progress bits of each tracker in the order it sets them
  logic [NumTrk-1:0] order_bad;
  logic [NumTrk-1:0][38:0] order_rule;

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      trk_state_view_t v;
      logic work;
      v = view[t];
      work = v.lookup_done || v.err;
      order_rule[t] = '0;
      order_rule[t][0] = v.busy && (v.lookup_pending && v.err);
      order_rule[t][1] = v.busy && (v.lookup_pending && v.lookup_done && !(v.repair && !v.repair_done));
      order_rule[t][2] = v.busy && (v.lookup_done && v.err);
      order_rule[t][3] = v.busy && (v.evict_wait && (v.lookup_done || v.err || v.lookup_pending));
      order_rule[t][4] = v.busy && (spec_q[t] && (!v.lookup_pending || v.lookup_done));
      order_rule[t][5] = v.busy && (v.first_sent && !v.snp_wait);
      order_rule[t][6] = v.busy && (v.first_done && !v.first_sent);
      order_rule[t][7] = v.busy && (v.snp2 && !v.snp_wait);
      order_rule[t][8] = v.busy && (v.fwd && !v.snp_wait);
      order_rule[t][9] = v.busy && (v.second_sent && !(v.snp2 && v.first_done));
      order_rule[t][10] = v.busy && (v.second_done && !v.second_sent);
      order_rule[t][11] = v.busy && (v.rd_sent && !v.rd_need);
      order_rule[t][12] = v.busy && (v.rd_in && !v.rd_sent);
      order_rule[t][13] = v.busy && (v.wr_sent && !(v.wb_post || v.fwd_data));
      order_rule[t][14] = v.busy && (v.posted && !v.wr_sent);
      order_rule[t][15] = v.busy && (v.datareq_sent && !datareq_owed[t]);
      order_rule[t][16] = v.busy && (v.wdata_in && !v.datareq_sent);
      order_rule[t][17] = v.busy && (v.final_sent && !work);
      order_rule[t][18] = v.busy && (v.ack_in && !(ack_owed[t] && work));
      order_rule[t][19] = v.busy && (v.grantable_sent && !(ack_owed[t] && work));
      order_rule[t][20] = v.busy && (v.opnd_held && !(atomic[t] && v.lookup_done));
      order_rule[t][21] = v.busy && (v.exec_sent && !(atomic[t] && v.lookup_done && v.final_sent && v.wdata_in));
      order_rule[t][22] = v.busy && (v.alu_done && !v.exec_sent);
      order_rule[t][23] = v.busy && (v.repair_done && !v.repair);
      order_rule[t][24] = v.busy && (v.repair && !(v.fwd && jobs_done[t]));
      order_rule[t][25] = v.busy && (v.fwd_data && !(v.fwd && jobs_done[t]));
      order_rule[t][26] = v.busy && (!work && (v.snp_wait || v.rd_need || v.wb_post || v.fwd_data || v.repair || v.final_sent || v.exec_sent));
      order_rule[t][27] = v.busy && v.final_sent && !(memory_done[t] && jobs_done[t] && wdata_done[t]);
      order_rule[t][28] = v.busy && v.wr_sent && !(jobs_done[t] && exec_done[t]);
      order_rule[t][29] = v.busy && v.exec_sent && !memory_done[t];
      order_rule[t][30] = v.busy && v.err && (v.snp_wait || v.rd_need || v.wb_post || v.fwd ||
          v.datareq_sent || v.opnd_held || v.exec_sent || v.evict_wait);
      order_rule[t][31] = v.busy && v.fwd && v.rd_need && !jobs_done[t];
      order_rule[t][32] = v.busy && v.fwd && !(v.op inside {ReqReadShared, ReqReadUnique, ReqReadOnce});
      order_rule[t][33] = v.busy && v.send_data &&
          !(v.op inside {ReqReadShared, ReqReadUnique, ReqReadOnce, ReqAtomic});
      order_rule[t][34] = v.busy && v.repair && v.fwd_data;
      order_rule[t][35] = v.busy && atomic[t] && v.datareq_sent && !(v.opnd_held && v.lookup_done);
      order_rule[t][36] = v.busy && v.wb_post &&
          !(v.op inside {ReqWriteBack, ReqWriteFull, ReqWritePartial, ReqAtomic});
      order_rule[t][37] = v.busy && v.rd_err && !v.rd_in;
      order_rule[t][38] = v.busy && v.exec_sent && v.rd_err && !v.alu_done;
      order_bad[t] = |order_rule[t];
    end
  end

  // Give a tracker its chain place before its lookup, and keep a
  // looked-up tracker at the head
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      place_bad[t] = 1'b0;
      if (busy[t] && !err_trk[t] && !looked[t] && result_left[t] == '0 && !head[t] &&
          !waiting_q[t]) begin
        place_bad[t] = 1'b1;
      end
      if (busy[t] && !err_trk[t] && looked[t] && (!head[t] || waiting_q[t])) place_bad[t] = 1'b1;
      if (waiting_q[t] && busy[t] && (looked[t] || err_trk[t])) place_bad[t] = 1'b1;
      if (result_left[t] != '0 && (!busy[t] || head[t] || waiting_q[t] || looked[t] ||
                                   view[t].final_sent)) begin
        place_bad[t] = 1'b1;
      end
    end
  end

  // The grantable and release arbiters stall at most 3 and 2 cycles. A
  // grantable report bypasses the arbiter at most once for each R beat, and
  // is decided when the beat is taken.
  logic bypass_bad;

  assign stall_bad = stall_q[PortGrantable] >= TimerW'(4) || stall_q[PortRelease] >= TimerW'(3);
  assign bypass_bad = u_table.bypass_take && !(busy[take_trk_i] && read_open[take_trk_i] &&
      ack_owed[take_trk_i] && !view[take_trk_i].grantable_sent);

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

  // Give every owed event within its bound
  always_comb begin
    if (!init_q) begin
      for (int t = 0; t < NumTrk; t++) begin
        if (pending[t] && decide_q[t] >= TimerW'(DecideBound - 1)) begin
          assume (dec_valid && dec.trk == trk_t'(t));
        end
        if (job_open[t] && snoop_q[t] >= TimerW'(SnoopBound - 1)) begin
          assume (snp_done_valid && done_trk_i == trk_t'(t));
        end
        if (read_open[t] && read_q[t] >= TimerW'(ReadBound - 1)) begin
          assume (rd_done_valid && rd_done_i.trk == trk_t'(t));
        end
        if (post_open[t] && post_q[t] >= TimerW'(PostBound - 1)) begin
          assume (wr_posted_valid && posted_trk_i == trk_t'(t));
        end
        if (wdata_exp[t] && wdata_q[t] >= TimerW'(WriteDataBound - 1)) begin
          assume (wdata_valid && wdata_trk_i == trk_t'(t));
        end
        if (ack_open[t] && ack_q[t] >= TimerW'(AckBound - 1)) begin
          assume (u_table.compack_hit[t]);
        end
        if (alu_open[t] && alu_q[t] >= TimerW'(AluBound - 1)) begin
          assume (alu_done_valid && alu_trk_i == trk_t'(t));
        end
        if (waiting_q[t] && busy[t] && wake_q[t] >= TimerW'(WakeBound - 1)) begin
          assume (wake_valid && wake_trk == trk_t'(t));
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (port_req[p][t] && port_wait_q[p][t] >= port_bound[p] - TimerW'(1)) begin
            assume (port_sent[p][t]);
          end
        end
      end
      if ((|(evict_wait & busy)) && evict_free_q >= TimerW'(EvictFreeBound - 1)) begin
        assume (evict_free_i);
      end
      for (int p = 0; p < PortGrantable; p++) begin
        if (port_valid[p] && stall_q[p] >= TimerW'(ReadyBound - 1)) assume (port_ready[p]);
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      p_complete_age : assert (age_bad == '0);
      p_complete_rank : assert (rank_bad == '0);
      p_complete_timer : assert (timer_bad == '0);
      p_complete_place : assert (place_bad == '0);
      p_complete_arbiter : assert (arb_bad == '0);
      p_complete_order : assert (order_bad == '0);
      p_complete_stall : assert (!stall_bad);
      p_complete_bypass : assert (!bypass_bad);
      c_complete_snooped : cover (snooped_q);
    end
  end
`endif

`ifndef SYNTHESIS
  a_complete_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_bad == '0)
  else $error("%m: a tracker stayed busy past the completion bound");

  a_complete_invariant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rank_bad == '0 && timer_bad == '0 && place_bad == '0 && arb_bad == '0 &&
                   order_bad == '0 &&
                   !stall_bad && !bypass_bad)
  else $error("%m: a tracker's remaining time or a timer left its bound");
`endif

endmodule
