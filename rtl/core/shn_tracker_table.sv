// Transaction tracker table
module shn_tracker_table
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int SliceId = 0
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // new tracker
    input  logic                           alloc_valid_i,
    input  alloc_t                         alloc_i,
    input  logic                           alloc_spec_taken_i,
    input  trk_t                           alloc_spec_trk_i,
    // hazard unit
    input  logic                           hz_res_valid_i,
    input  trk_t                           hz_res_trk_i,
    input  logic                           hz_res_chained_i,
    input  logic                           hz_rereport_valid_i,
    input  trk_t                           hz_rereport_trk_i,
    input  logic                           wake_valid_i,
    input  trk_t                           wake_trk_i,
    input  logic          [    NumTrk-1:0] hz_waiting_i,
    output logic          [NumRelease-1:0] release_valid_o,
    output trk_t          [NumRelease-1:0] release_trk_o,
    // I/O stream order
    output logic                           post_valid_o,
    output trk_t                           post_trk_o,
    output logic                           comp_valid_o,
    output trk_t                           comp_trk_o,
    input  logic          [    NumTrk-1:0] post_hold_i,
    input  logic          [    NumTrk-1:0] comp_hold_i,
    input  logic          [    NumTrk-1:0] release_hold_i,
    // ingress
    output logic                           trk_grantable_valid_o,
    output trk_t                           trk_grantable_o,
    // filter pipeline
    output logic                           replay_valid_o,
    output alloc_t                         replay_o,
    output logic                           replay_repair_o,
    input  logic                           replay_ready_i,
    input  logic                           dec_valid_i,
    input  sf_dec_t                        dec_i,
    input  logic                           evict_free_i,
    // snoop unit
    output logic                           job_valid_o,
    output snp_job_t                       job_o,
    input  logic                           job_ready_i,
    input  logic                           snp_done_valid_i,
    input  snp_done_t                      snp_done_i,
    // AXI master
    output logic                           rd_req_valid_o,
    output rd_req_t                        rd_req_o,
    input  logic                           rd_req_ready_i,
    output logic                           wr_req_valid_o,
    output wr_req_t                        wr_req_o,
    input  logic                           wr_req_ready_i,
    input  logic                           rd_done_valid_i,
    input  rd_done_t                       rd_done_i,
    input  logic                           wr_posted_valid_i,
    input  slot_t                          wr_posted_i,
    input  logic                           rd_take_valid_i,
    input  trk_t                           rd_take_trk_i,
    input  logic                           hdr_req_valid_i,
    input  trk_t                           hdr_req_trk_i,
    output r_hdr_t                         hdr_o,
    // inbound responses
    input  logic          [RspInLanes-1:0] compack_valid_i,
    input  trk_t          [RspInLanes-1:0] compack_trk_i,
    input  logic                           wdata_valid_i,
    input  trk_t                           wdata_trk_i,
    output logic          [    NumTrk-1:0] ack_exp_o,
    output logic          [    NumTrk-1:0] wdata_exp_o,
    output logic          [    NumTrk-1:0] opnd_exp_o,
    // atomic unit
    output logic                           opnd_req_valid_o,
    output trk_t                           opnd_req_trk_o,
    input  logic                           opnd_req_ready_i,
    output logic                           exec_valid_o,
    output trk_t                           exec_trk_o,
    output logic                           exec_discard_o,
    input  logic                           exec_ready_i,
    input  logic                           alu_done_valid_i,
    input  trk_t                           alu_done_trk_i,
    // egress
    output logic                           rsp_valid_o,
    output rsp_flit_t                      rsp_o,
    input  logic                           rsp_ready_i,
    output logic                           dat_valid_o,
    output dat_slot_req_t                  dat_o,
    input  logic                           dat_ready_i,
    // data buffer
    output logic                           buf_clr_valid_o,
    output slot_t                          buf_clr_slot_o,
    // errors
    output logic                           err_valid_o,
    output err_evt_t                       err_o
);
  `include "shn_assert.svh"

  localparam int GroupSize = 16;
  localparam int RspInfoW = $bits(rsp_op_e) + $bits(cstate_e) + 1;
  localparam int DatInfoW = $bits(cstate_e) + 1;

  // per-tracker events
  logic [NumTrk-1:0] alloc_hit;
  logic [NumTrk-1:0] spec_hit;
  logic [NumTrk-1:0] hz_hit;
  logic [NumTrk-1:0] hz_chained;
  logic [NumTrk-1:0] wake_hit;
  logic [NumTrk-1:0] dec_hit;
  logic [NumTrk-1:0] done_hit;
  logic [NumTrk-1:0] rd_done_hit;
  logic [NumTrk-1:0] posted_hit;
  logic [NumTrk-1:0] compack_hit;
  logic [NumTrk-1:0] wdata_hit;
  logic [NumTrk-1:0] alu_done_hit;

  // per-tracker requests and status
  logic [NumTrk-1:0] replay_req;
  logic [NumTrk-1:0][0:0] replay_repair;
  logic [NumTrk-1:0] job_req;
  logic [NumTrk-1:0] job_second;
  logic [NumTrk-1:0] rd_req;
  logic [NumTrk-1:0] rd_fwd_err;
  logic [NumTrk-1:0] wr_req;
  logic [NumTrk-1:0][0:0] wr_fwd_err;
  logic [NumTrk-1:0] rsp_req;
  rsp_op_e [NumTrk-1:0] rsp_op;
  logic [NumTrk-1:0] dat_req;
  cstate_e [NumTrk-1:0] msg_state;
  logic [NumTrk-1:0] msg_err;
  logic [NumTrk-1:0] grantable_req;
  logic [NumTrk-1:0] release_req;
  logic [NumTrk-1:0] opnd_req;
  logic [NumTrk-1:0] exec_req;
  logic [NumTrk-1:0][0:0] exec_discard;
  logic [NumTrk-1:0] ack_release;
  logic [NumTrk-1:0] bypass_grantable;
  logic [NumTrk-1:0] busy;
  logic [NumTrk-1:0] bypass_ok;
  cstate_e [NumTrk-1:0] grant;
  logic [NumTrk-1:0][RspInfoW-1:0] rsp_info;
  logic [NumTrk-1:0][DatInfoW-1:0] dat_info;

  // messages taken at each port
  logic [NumTrk-1:0] replay_sent;
  logic [NumTrk-1:0] job_sent;
  logic [NumTrk-1:0] rd_sent;
  logic [NumTrk-1:0] wr_sent;
  logic [NumTrk-1:0] rsp_sent;
  logic [NumTrk-1:0] dat_sent;
  logic [NumTrk-1:0] grantable_sent;
  logic [NumTrk-1:0] release_sent;
  logic [NumTrk-1:0] opnd_sent;
  logic [NumTrk-1:0] exec_sent;

  // arbiter winners and field reads
  logic replay_field_re;
  trk_t replay_field_trk;
  trk_t replay_trk;
  req_flit_t replay_req_field;
  logic job_field_re;
  trk_t job_field_trk;
  trk_t job_trk;
  logic job_second_out;
  snp_job_t job_field;
  snp_op_e job_snp2_op;
  logic rd_field_re;
  trk_t rd_field_trk;
  trk_t rd_trk;
  logic rd_err_out;
  line_t rd_addr;
  logic wr_field_re;
  trk_t wr_field_trk;
  trk_t wr_trk;
  line_t wr_addr;
  logic rsp_field_re;
  trk_t rsp_field_trk;
  trk_t rsp_trk;
  logic [RspInfoW-1:0] rsp_info_out;
  node_t rsp_src;
  txn_t rsp_txn;
  qos_t rsp_qos;
  logic dat_field_re;
  trk_t dat_field_trk;
  trk_t dat_trk;
  logic [DatInfoW-1:0] dat_info_out;
  node_t dat_src;
  txn_t dat_txn;
  node_t hdr_src;
  txn_t hdr_txn;
  logic [NumTrk-1:0][0:0] no_info;
  logic wr_err_out;
  logic wr_err_pend_q;
  line_t wr_err_addr_q;
  logic unused_grantable_field_re;
  trk_t unused_grantable_field_trk;
  logic unused_grantable_info;
  logic unused_release_field_re;
  trk_t unused_release_field_trk;
  logic unused_release_info;
  logic unused_opnd_field_re;
  trk_t unused_opnd_field_trk;
  logic unused_opnd_info;
  logic unused_exec_field_re;
  trk_t unused_exec_field_trk;
  logic unused_done;

  // CompData header registers
  trk_t hdr_trk_q;
  cstate_e hdr_state_q;
  logic hdr_err_q;
  logic hdr_bypass_q;

  // error event register
  logic err_valid_q;
  line_t err_addr_q;

  // decode events
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      alloc_hit[t] = alloc_valid_i && alloc_i.trk == trk_t'(t);
      spec_hit[t] = alloc_spec_taken_i && alloc_spec_trk_i == trk_t'(t);
      hz_hit[t] = hz_res_valid_i && hz_res_trk_i == trk_t'(t);
      hz_chained[t] = hz_res_chained_i;
      if (hz_rereport_valid_i && hz_rereport_trk_i == trk_t'(t)) begin
        hz_hit[t] = 1'b1;
        hz_chained[t] = 1'b1;
      end
      // Drop a wake that meets a new allocation. It was owed to the tracker
      // released in this cycle, and the new request learns its chain place
      // from its own result.
      wake_hit[t] = wake_valid_i && wake_trk_i == trk_t'(t) && !alloc_hit[t];
      dec_hit[t] = dec_valid_i && dec_i.trk == trk_t'(t);
      done_hit[t] = snp_done_valid_i && snp_done_i.htxn == trk_htxn(trk_t'(t));
      rd_done_hit[t] = rd_done_valid_i && rd_done_i.trk == trk_t'(t);
      posted_hit[t] = wr_posted_valid_i && wr_posted_i == trk_slot(trk_t'(t));
      compack_hit[t] = 1'b0;
      for (int l = 0; l < RspInLanes; l++) begin
        if (compack_valid_i[l] && compack_trk_i[l] == trk_t'(t)) compack_hit[t] = 1'b1;
      end
      wdata_hit[t] = wdata_valid_i && wdata_trk_i == trk_t'(t);
      alu_done_hit[t] = alu_done_valid_i && alu_done_trk_i == trk_t'(t);
    end
  end

  // trackers
  for (genvar t = 0; t < NumTrk; t++) begin : gen_trk
    shn_tracker u_trk (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .alloc_i         (alloc_hit[t]),
        .alloc_op_i      (alloc_i.req.op),
        .alloc_caching_i (is_caching(alloc_i.req.src)),
        .alloc_err_i     (alloc_i.err != ReqOk),
        .spec_i          (spec_hit[t]),
        .hz_res_i        (hz_hit[t]),
        .hz_chained_i    (hz_chained[t]),
        .wake_i          (wake_hit[t]),
        .waiting_i       (hz_waiting_i[t]),
        .dec_i           (dec_hit[t]),
        .dec_retry_i     (dec_i.retry),
        .dec_mem_read_i  (dec_i.mem_read),
        .dec_ar_pushed_i (dec_i.ar_pushed),
        .dec_snp_wait_i  (dec_i.snp_wait),
        .dec_snp_pushed_i(dec_i.snp_pushed),
        .dec_snp2_i      (dec_i.snp2),
        .dec_fwd_i       (dec_i.fwd),
        .dec_owned_i     (dec_i.state == SfO),
        .dec_send_data_i (dec_i.send_data),
        .dec_grant_i     (dec_i.grant),
        .dec_wb_post_i   (dec_i.wb_post),
        .dec_evict_wait_i(dec_i.evict_wait),
        .evict_free_i    (evict_free_i),
        .dec_recall_i    (dec_i.job.own_valid && dec_i.job.own_op == SnpCleanInv),
        .snp_done_i      (done_hit[t]),
        .snp_fwd_i       (snp_done_i.fwd),
        .snp_data_i      (snp_done_i.data),
        .rd_done_i       (rd_done_hit[t]),
        .rd_err_i        (rd_done_i.err),
        .rd_bypassed_i   (rd_done_i.bypassed),
        .wr_posted_i     (posted_hit[t]),
        .compack_i       (compack_hit[t]),
        .wdata_i         (wdata_hit[t]),
        .alu_done_i      (alu_done_hit[t]),
        .post_hold_i     (post_hold_i[t]),
        .comp_hold_i     (comp_hold_i[t]),
        .release_hold_i  (release_hold_i[t]),
        .replay_sent_i   (replay_sent[t]),
        .job_sent_i      (job_sent[t]),
        .rd_sent_i       (rd_sent[t]),
        .wr_sent_i       (wr_sent[t]),
        .rsp_sent_i      (rsp_sent[t]),
        .dat_sent_i      (dat_sent[t]),
        .grantable_sent_i(grantable_sent[t]),
        .release_sent_i  (release_sent[t]),
        .opnd_sent_i     (opnd_sent[t]),
        .exec_sent_i     (exec_sent[t]),
        .replay_req_o    (replay_req[t]),
        .replay_repair_o (replay_repair[t]),
        .job_req_o       (job_req[t]),
        .job_second_o    (job_second[t]),
        .rd_req_o        (rd_req[t]),
        .rd_fwd_err_o    (rd_fwd_err[t]),
        .wr_req_o        (wr_req[t]),
        .wr_fwd_err_o    (wr_fwd_err[t]),
        .rsp_req_o       (rsp_req[t]),
        .rsp_op_o        (rsp_op[t]),
        .dat_req_o       (dat_req[t]),
        .msg_state_o     (msg_state[t]),
        .msg_err_o       (msg_err[t]),
        .grantable_req_o (grantable_req[t]),
        .release_req_o   (release_req[t]),
        .opnd_req_o      (opnd_req[t]),
        .exec_req_o      (exec_req[t]),
        .exec_discard_o  (exec_discard[t]),
        .ack_release_o   (ack_release[t]),
        .bypass_grant_o  (bypass_grantable[t]),
        .busy_o          (busy[t]),
        .ack_exp_o       (ack_exp_o[t]),
        .wdata_exp_o     (wdata_exp_o[t]),
        .opnd_exp_o      (opnd_exp_o[t]),
        .bypass_ok_o     (bypass_ok[t]),
        .grant_o         (grant[t])
    );

    assign rsp_info[t] = {rsp_op[t], msg_state[t], msg_err[t]};
    assign dat_info[t] = {msg_state[t], msg_err[t]};
    assign no_info[t]  = 1'b0;
  end

  // request and job fields
  shn_tracker_fields u_fields (
      .clk_i        (clk_i),
      .alloc_valid_i(alloc_valid_i),
      .alloc_trk_i  (alloc_i.trk),
      .alloc_req_i  (alloc_i.req),
      .dec_valid_i  (dec_valid_i && !dec_i.retry),
      .dec_trk_i    (dec_i.trk),
      .dec_job_i    (dec_i.job),
      .dec_snp2_op_i(dec_i.snp2_op),
      .replay_re_i  (replay_field_re),
      .replay_trk_i (replay_field_trk),
      .replay_req_o (replay_req_field),
      .job_re_i     (job_field_re),
      .job_trk_i    (job_field_trk),
      .job_o        (job_field),
      .job_snp2_op_o(job_snp2_op),
      .rd_re_i      (rd_field_re),
      .rd_trk_i     (rd_field_trk),
      .rd_addr_o    (rd_addr),
      .wr_re_i      (wr_field_re),
      .wr_trk_i     (wr_field_trk),
      .wr_addr_o    (wr_addr),
      .rsp_re_i     (rsp_field_re),
      .rsp_trk_i    (rsp_field_trk),
      .rsp_src_o    (rsp_src),
      .rsp_txn_o    (rsp_txn),
      .rsp_qos_o    (rsp_qos),
      .dat_re_i     (dat_field_re),
      .dat_trk_i    (dat_field_trk),
      .dat_src_o    (dat_src),
      .dat_txn_o    (dat_txn),
      .hdr_re_i     (hdr_req_valid_i),
      .hdr_trk_i    (hdr_req_trk_i),
      .hdr_src_o    (hdr_src),
      .hdr_txn_o    (hdr_txn)
  );

  // replay port
  shn_tracker_arb #(
      .NumReq   (NumTrk),
      .InfoW    (1),
      .GroupSize(GroupSize)
  ) u_replay_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (replay_req),
      .info_i  (replay_repair),
      .rd_en_o (replay_field_re),
      .rd_idx_o(replay_field_trk),
      .valid_o (replay_valid_o),
      .idx_o   (replay_trk),
      .info_o  (replay_repair_o),
      .ready_i (replay_ready_i),
      .sent_o  (replay_sent)
  );

  always_comb begin
    replay_o.trk = replay_trk;
    replay_o.req = replay_req_field;
    replay_o.err = ReqOk;
  end

  // snoop job port
  shn_tracker_arb #(
      .NumReq   (NumTrk),
      .InfoW    (1),
      .GroupSize(GroupSize)
  ) u_job_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (job_req),
      .info_i  (job_second),
      .rd_en_o (job_field_re),
      .rd_idx_o(job_field_trk),
      .valid_o (job_valid_o),
      .idx_o   (job_trk),
      .info_o  (job_second_out),
      .ready_i (job_ready_i),
      .sent_o  (job_sent)
  );

  // send the second job to the owner alone
  always_comb begin
    job_o = job_field;
    job_o.htxn = trk_htxn(job_trk);
    if (job_second_out) begin
      job_o.own_valid = 1'b1;
      job_o.own_op = job_snp2_op;
      job_o.shr_valid = 1'b0;
    end
  end

  // memory read port
  shn_tracker_arb #(
      .NumReq   (NumTrk),
      .InfoW    (1),
      .GroupSize(GroupSize)
  ) u_rd_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (rd_req),
      .info_i  (rd_fwd_err),
      .rd_en_o (rd_field_re),
      .rd_idx_o(rd_field_trk),
      .valid_o (rd_req_valid_o),
      .idx_o   (rd_trk),
      .info_o  (rd_err_out),
      .ready_i (rd_req_ready_i),
      .sent_o  (rd_sent)
  );

  always_comb begin
    rd_req_o.trk  = rd_trk;
    rd_req_o.addr = rd_addr;
  end

  // memory write port
  shn_tracker_arb #(
      .NumReq   (NumTrk),
      .InfoW    (1),
      .GroupSize(GroupSize)
  ) u_wr_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (wr_req),
      .info_i  (wr_fwd_err),
      .rd_en_o (wr_field_re),
      .rd_idx_o(wr_field_trk),
      .valid_o (wr_req_valid_o),
      .idx_o   (wr_trk),
      .info_o  (wr_err_out),
      .ready_i (wr_req_ready_i),
      .sent_o  (wr_sent)
  );

  always_comb begin
    wr_req_o.slot = trk_slot(wr_trk);
    wr_req_o.addr = wr_addr;
  end

  // posting taken, a commit step of a stream write
  assign post_valid_o = wr_req_valid_o && wr_req_ready_i;
  assign post_trk_o   = wr_trk;

  // response port
  shn_tracker_arb #(
      .NumReq   (NumTrk),
      .InfoW    (RspInfoW),
      .GroupSize(GroupSize)
  ) u_rsp_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (rsp_req),
      .info_i  (rsp_info),
      .rd_en_o (rsp_field_re),
      .rd_idx_o(rsp_field_trk),
      .valid_o (rsp_valid_o),
      .idx_o   (rsp_trk),
      .info_o  (rsp_info_out),
      .ready_i (rsp_ready_i),
      .sent_o  (rsp_sent)
  );

  always_comb begin
    rsp_o.op = rsp_op_e'(rsp_info_out[RspInfoW-1-:$bits(rsp_op_e)]);
    rsp_o.src = home_node(SliceId);
    rsp_o.tgt = rsp_src;
    rsp_o.txn = rsp_txn;
    rsp_o.dbid = txn_t'(rsp_trk);
    rsp_o.state = cstate_e'(rsp_info_out[1+:$bits(cstate_e)]);
    rsp_o.fwd = 1'b0;
    rsp_o.err = rsp_info_out[0];
    rsp_o.qos = rsp_qos;
  end

  // Comp taken, a commit step of a stream write
  assign comp_valid_o = rsp_valid_o && rsp_ready_i && rsp_o.op == RspComp;
  assign comp_trk_o   = rsp_trk;

  // data port, egress reads the slot
  shn_tracker_arb #(
      .NumReq   (NumTrk),
      .InfoW    (DatInfoW),
      .GroupSize(GroupSize)
  ) u_dat_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (dat_req),
      .info_i  (dat_info),
      .rd_en_o (dat_field_re),
      .rd_idx_o(dat_field_trk),
      .valid_o (dat_valid_o),
      .idx_o   (dat_trk),
      .info_o  (dat_info_out),
      .ready_i (dat_ready_i),
      .sent_o  (dat_sent)
  );

  always_comb begin
    dat_o.hdr.op = DatCompData;
    dat_o.hdr.src = home_node(SliceId);
    dat_o.hdr.tgt = dat_src;
    dat_o.hdr.txn = dat_txn;
    dat_o.hdr.dbid = txn_t'(dat_trk);
    dat_o.hdr.state = cstate_e'(dat_info_out[1+:$bits(cstate_e)]);
    dat_o.hdr.dirty = 1'b0;
    dat_o.hdr.err = dat_info_out[0];
    dat_o.slot = trk_slot(dat_trk);
  end

  // Report a read grantable while its memory data is in the AXI master's R
  // register, ahead of the arbiter, so that the CreditGrant round trip
  // overlaps the CompAck round trip. The tracker is selected by the ID of the
  // beat entering that register and the report is registered, so that the
  // grant in ingress starts from flops. This select is a timing exception to
  // the rule that port inputs reach only flops. Should the data go through
  // the slot instead, the resend waits at ingress a few cycles longer.
  logic bypass_take;
  logic bypass_grant_q;
  trk_t bypass_trk_q;
  logic [NumTrk-1:0] bypass_ready;
  logic [NumTrk-1:0] arb_grantable_sent;
  logic arb_grantable_valid;
  trk_t arb_grantable_trk;

  assign bypass_ready = bypass_ok & bypass_grantable;
  assign bypass_take  = rd_take_valid_i && bypass_ready[rd_take_trk_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_grant_q <= 1'b0;
      bypass_trk_q   <= '0;
    end else begin
      bypass_grant_q <= bypass_take;
      bypass_trk_q   <= rd_take_trk_i;
    end
  end

  // The arbiter's requests need no mask, because a tracker asks it only
  // once CompData is sent and is bypass-grantable only before.
  always_comb begin
    grantable_sent = arb_grantable_sent;
    if (bypass_take) grantable_sent[rd_take_trk_i] = 1'b1;
  end

  // grantable and release events, one tracker a cycle each
  shn_tracker_arb #(
      .NumReq   (NumTrk),
      .InfoW    (1),
      .GroupSize(GroupSize)
  ) u_grantable_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (grantable_req),
      .info_i  (no_info),
      .rd_en_o(unused_grantable_field_re),
      .rd_idx_o(unused_grantable_field_trk),
      .valid_o (arb_grantable_valid),
      .idx_o   (arb_grantable_trk),
      .info_o(unused_grantable_info),
      .ready_i (!bypass_grant_q),
      .sent_o  (arb_grantable_sent)
  );

  assign trk_grantable_valid_o = bypass_grant_q || arb_grantable_valid;
  assign trk_grantable_o = bypass_grant_q ? bypass_trk_q : arb_grantable_trk;

  // Decide the release of a tracker that waits only for its CompAck in the
  // cycle the CompAck leaves the RSP buffer, ahead of the arbiter, because
  // this hold sets the rate of streaming reads. The arbiter waits while
  // CompAcks take every slot.
  logic [RspInLanes-1:0] ack_release_now;
  logic [NumRelease-1:0] release_valid_d;
  trk_t [NumRelease-1:0] release_trk_d;
  logic [NumRelease-1:0] release_valid_q;
  trk_t [NumRelease-1:0] release_trk_q;
  logic [NumTrk-1:0] arb_release_sent;
  logic arb_release_valid;
  logic arb_release_ready;
  trk_t arb_release_trk;
  int ack_release_count;

  if (NumRelease < RspInLanes) begin : gen_release_slots
    $error("every CompAck lane needs a release slot");
  end

  // Take each CompAck that releases, once per tracker. A faulty agent may
  // send the same CompAck on both lanes.
  always_comb begin
    ack_release_count = 0;
    for (int l = 0; l < RspInLanes; l++) begin
      ack_release_now[l] = compack_valid_i[l] && ack_release[compack_trk_i[l]];
      for (int k = 0; k < l; k++) begin
        if (compack_valid_i[k] && compack_trk_i[k] == compack_trk_i[l]) ack_release_now[l] = 1'b0;
      end
      ack_release_count += int'(ack_release_now[l]);
    end
    arb_release_ready = ack_release_count < NumRelease;
  end

  // Fill the release slots, arbiter first. I/O writes owe no CompAck, so
  // their releases always take slot 0, the only one the stream unit sees.
  always_comb begin
    int slot;
    release_valid_d = '0;
    release_trk_d = '0;
    slot = 0;
    if (arb_release_valid && arb_release_ready) begin
      release_valid_d[0] = 1'b1;
      release_trk_d[0] = arb_release_trk;
      slot = 1;
    end
    for (int l = 0; l < RspInLanes; l++) begin
      if (ack_release_now[l] && slot < NumRelease) begin
        release_valid_d[slot] = 1'b1;
        release_trk_d[slot]   = compack_trk_i[l];
        slot++;
      end
    end
  end

  always_comb begin
    release_sent = arb_release_sent;
    for (int l = 0; l < RspInLanes; l++) begin
      if (ack_release_now[l]) release_sent[compack_trk_i[l]] = 1'b1;
    end
  end

  shn_tracker_arb #(
      .NumReq   (NumTrk),
      .InfoW    (1),
      .GroupSize(GroupSize)
  ) u_release_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (release_req),
      .info_i  (no_info),
      .rd_en_o(unused_release_field_re),
      .rd_idx_o(unused_release_field_trk),
      .valid_o (arb_release_valid),
      .idx_o   (arb_release_trk),
      .info_o(unused_release_info),
      .ready_i (arb_release_ready),
      .sent_o  (arb_release_sent)
  );

  // Register the release. Ingress, the hazard unit and maintenance act on
  // it in the cycle it is shown instead of registering it again, so the
  // tracker hold keeps its length.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= '0;
      release_trk_q   <= '0;
    end else begin
      release_valid_q <= release_valid_d;
      release_trk_q   <= release_trk_d;
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_trk_o   = release_trk_q;

  // atomic operand entries and executions
  shn_tracker_arb #(
      .NumReq   (NumTrk),
      .InfoW    (1),
      .GroupSize(GroupSize)
  ) u_opnd_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (opnd_req),
      .info_i  (no_info),
      .rd_en_o (unused_opnd_field_re),
      .rd_idx_o(unused_opnd_field_trk),
      .valid_o (opnd_req_valid_o),
      .idx_o   (opnd_req_trk_o),
      .info_o  (unused_opnd_info),
      .ready_i (opnd_req_ready_i),
      .sent_o  (opnd_sent)
  );

  shn_tracker_arb #(
      .NumReq   (NumTrk),
      .InfoW    (1),
      .GroupSize(GroupSize)
  ) u_exec_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (exec_req),
      .info_i  (exec_discard),
      .rd_en_o (unused_exec_field_re),
      .rd_idx_o(unused_exec_field_trk),
      .valid_o (exec_valid_o),
      .idx_o   (exec_trk_o),
      .info_o  (exec_discard_o),
      .ready_i (exec_ready_i),
      .sent_o  (exec_sent)
  );
  // CompData header for memory data, one cycle after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_trk_q    <= '0;
      hdr_state_q  <= CsI;
      hdr_err_q    <= 1'b0;
      hdr_bypass_q <= 1'b0;
    end else begin
      hdr_bypass_q <= hdr_req_valid_i && bypass_ok[hdr_req_trk_i];
      if (hdr_req_valid_i) begin
        hdr_trk_q   <= hdr_req_trk_i;
        hdr_state_q <= grant[hdr_req_trk_i];
        hdr_err_q   <= msg_err[hdr_req_trk_i];
      end
    end
  end

  always_comb begin
    hdr_o.hdr.op = DatCompData;
    hdr_o.hdr.src = home_node(SliceId);
    hdr_o.hdr.tgt = hdr_src;
    hdr_o.hdr.txn = hdr_txn;
    hdr_o.hdr.dbid = txn_t'(hdr_trk_q);
    hdr_o.hdr.state = hdr_state_q;
    hdr_o.hdr.dirty = 1'b0;
    hdr_o.hdr.err = hdr_err_q;
    hdr_o.bypass_ok = hdr_bypass_q;
  end

  // Log a forward that brought no data when the issued read leaves, and one
  // answered with data to the home when its write leaves. A write event that
  // meets a read event waits one cycle.
  logic rd_err_evt;
  logic wr_err_evt;

  assign rd_err_evt = rd_req_valid_o && rd_req_ready_i && rd_err_out;
  assign wr_err_evt = wr_req_valid_o && wr_req_ready_i && wr_err_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q   <= 1'b0;
      err_addr_q    <= '0;
      wr_err_pend_q <= 1'b0;
      wr_err_addr_q <= '0;
    end else begin
      err_valid_q <= rd_err_evt || wr_err_pend_q || wr_err_evt;
      if (rd_err_evt) begin
        err_addr_q    <= rd_addr;
        wr_err_pend_q <= wr_err_evt || wr_err_pend_q;
        if (wr_err_evt && !wr_err_pend_q) wr_err_addr_q <= wr_addr;
      end else if (wr_err_pend_q) begin
        err_addr_q    <= wr_err_addr_q;
        wr_err_pend_q <= wr_err_evt;
        if (wr_err_evt) wr_err_addr_q <= wr_addr;
      end else if (wr_err_evt) begin
        err_addr_q <= wr_addr;
      end
    end
  end

  always_comb begin
    err_valid_o = err_valid_q;
    err_o.code  = ErrFwdMissing;
    err_o.info  = {err_addr_q, OffsetW'(0)};
  end

  // snoop data is already in the slot
  assign unused_done = snp_done_i.dirty;

  // clear the slot of a new tracker
  assign buf_clr_valid_o = alloc_valid_i;
  assign buf_clr_slot_o = trk_slot(alloc_i.trk);

  // port checks
  `SHN_ASSERT_KNOWN(replay_valid_known_a, replay_valid_o)
  `SHN_ASSERT_KNOWN(job_valid_known_a, job_valid_o)
  `SHN_ASSERT_KNOWN(rd_valid_known_a, rd_req_valid_o)
  `SHN_ASSERT_KNOWN(wr_valid_known_a, wr_req_valid_o)
  `SHN_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_o)
  `SHN_ASSERT_KNOWN(dat_valid_known_a, dat_valid_o)
  `SHN_ASSERT_KNOWN(release_valid_known_a, release_valid_o)
  `SHN_ASSERT_KNOWN(compack_valid_known_a, compack_valid_i)
  `SHN_ASSERT(replay_payload_known_a, replay_valid_o |-> !$isunknown(replay_o))
  `SHN_ASSERT(job_payload_known_a, job_valid_o |-> !$isunknown(job_o))
  `SHN_ASSERT(rd_payload_known_a, rd_req_valid_o |-> !$isunknown(rd_req_o))
  `SHN_ASSERT(wr_payload_known_a, wr_req_valid_o |-> !$isunknown(wr_req_o))
  `SHN_ASSERT(rsp_payload_known_a, rsp_valid_o |-> !$isunknown(rsp_o))
  `SHN_ASSERT(dat_payload_known_a, dat_valid_o |-> !$isunknown(dat_o))
  `SHN_ASSERT_STABLE(replay_stable_a, replay_valid_o, replay_ready_i, replay_o)
  `SHN_ASSERT_STABLE(job_stable_a, job_valid_o, job_ready_i, job_o)
  `SHN_ASSERT_STABLE(rd_stable_a, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `SHN_ASSERT_STABLE(wr_stable_a, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `SHN_ASSERT_STABLE(rsp_stable_a, rsp_valid_o, rsp_ready_i, rsp_o)
  `SHN_ASSERT_STABLE(dat_stable_a, dat_valid_o, dat_ready_i, dat_o)
  `SHN_ASSERT(ack_exp_busy_a, (ack_exp_o & ~busy) == '0)
  `SHN_ASSERT(wdata_exp_busy_a, (wdata_exp_o & ~busy) == '0)
  `SHN_ASSERT(opnd_exp_wdata_a, (opnd_exp_o & ~wdata_exp_o) == '0)
  `SHN_ASSERT(alu_done_busy_a, alu_done_valid_i |-> busy[alu_done_trk_i])
  `SHN_ASSERT_STABLE(opnd_stable_a, opnd_req_valid_o, opnd_req_ready_i, opnd_req_trk_o)
  `SHN_ASSERT_STABLE(exec_stable_a, exec_valid_o, exec_ready_i, {exec_trk_o, exec_discard_o})
  `SHN_ASSERT(release_busy_a, (release_sent & ~busy) == '0)
  `SHN_ASSERT(release_distinct_a,
              &release_valid_o |-> release_trk_o[0] != release_trk_o[NumRelease-1])
  `SHN_ASSERT(release_in_order_a, |release_valid_o |-> release_valid_o[0])

  for (genvar r = 0; r < NumRelease; r++) begin : gen_release_check
    `SHN_ASSERT(release_idle_a, release_valid_o[r] |-> !busy[release_trk_o[r]])
  end

  for (genvar l = 0; l < RspInLanes; l++) begin : gen_ack_check
    `SHN_ASSERT(ack_release_alone_a,
                ack_release_now[l] |-> !(arb_release_valid && arb_release_trk == compack_trk_i[l]))
  end

  `SHN_ASSERT(bypass_grant_busy_a, bypass_take |-> busy[rd_take_trk_i])
  `SHN_ASSERT(bypass_grant_alone_a,
              bypass_grant_q |-> !(arb_grantable_valid && arb_grantable_trk == bypass_trk_q))
  `SHN_ASSERT(hdr_busy_a, hdr_req_valid_i |-> busy[hdr_req_trk_i])
  `SHN_ASSERT(bypass_grant_apart_a, !bypass_take || !grantable_req[rd_take_trk_i])

endmodule
