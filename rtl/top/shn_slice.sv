// Home slice
module shn_slice
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int NumSlices = 1,
    parameter int SliceId = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // fabric, agent to home
    input  logic        req_valid_i,
    input  req_flit_t   req_flit_i,
    output logic        req_credit_o,
    input  logic      [RspInLanes-1:0] rsp_valid_i,
    input  rsp_flit_t [RspInLanes-1:0] rsp_flit_i,
    output logic      [RspInLanes-1:0] rsp_credit_o,
    input  logic        dat_valid_i,
    input  dat_flit_t   dat_flit_i,
    output logic        dat_credit_o,
    // fabric, home to agent
    output logic        snp_valid_o,
    output snp_flit_t   snp_flit_o,
    input  logic        snp_credit_i,
    output logic        rsp_valid_o,
    output rsp_flit_t   rsp_flit_o,
    input  logic        rsp_credit_i,
    output logic        dat_valid_o,
    output dat_flit_t   dat_flit_o,
    input  logic        dat_credit_i,
    // AXI4 master
    output logic        aw_valid_o,
    output axi_ax_t     aw_o,
    input  logic        aw_ready_i,
    output logic        w_valid_o,
    output axi_w_t      w_o,
    input  logic        w_ready_i,
    input  logic        b_valid_i,
    input  axi_b_t      b_i,
    output logic        b_ready_o,
    output logic        ar_valid_o,
    output axi_ax_t     ar_o,
    input  logic        ar_ready_i,
    input  logic        r_valid_i,
    input  axi_r_t      r_i,
    output logic        r_ready_o,
    // APB
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,
    output logic        irq_o
);

  `include "shn_assert.svh"

  // error sources, three each for the receiver and the snoop unit
  localparam int ErrIngress = 0;
  localparam int ErrRspRx = 1;
  localparam int ErrSnoop = ErrRspRx + SnpRspPorts;
  localparam int ErrSfPipe = ErrSnoop + SnpRspPorts;
  localparam int ErrAxi = ErrSfPipe + 1;
  localparam int ErrTracker = ErrAxi + 1;
  localparam int NumErrSrc = ErrTracker + 1;

  // new tracker
  logic alloc_valid;
  alloc_t alloc;
  logic alloc_spec_taken;
  trk_t alloc_spec_trk;

  // hazard
  logic hz_res_valid;
  trk_t hz_res_trk;
  logic hz_res_chained;
  logic hz_rereport_valid;
  trk_t hz_rereport_trk;
  logic [NumTrk-1:0] hz_chained;
  logic [NumTrk-1:0] hz_waiting;
  logic wake_valid;
  trk_t wake_trk;
  logic [NumRelease-1:0] release_valid;
  trk_t [NumRelease-1:0] release_trk;

  // I/O write stream order
  logic post_valid;
  trk_t post_trk;
  logic comp_valid;
  trk_t comp_trk;
  logic [NumTrk-1:0] post_hold;
  logic [NumTrk-1:0] comp_hold;
  logic [NumTrk-1:0] release_hold;

  // tracker life towards ingress
  logic trk_grantable_valid;
  trk_t trk_grantable;

  // filter pipeline
  logic replay_valid;
  alloc_t replay;
  logic replay_repair;
  logic replay_ready;
  logic dec_valid;
  sf_dec_t dec;
  logic sf_ar_valid;
  sf_ar_t sf_ar;
  logic sf_ar_ready;
  logic wbb_cmp_valid;
  line_t wbb_cmp_addr;
  wbb_match_t wbb_cmp;
  logic sf_job_valid;
  snp_job_t sf_job;
  logic sf_job_ready;
  logic init_busy;

  // eviction engine
  logic victim_valid;
  sf_victim_t victim;
  logic evict_free;
  logic evict_ins_valid;
  evict_t evict_ins_idx;
  line_t evict_ins_addr;
  line_t [NumEvict-1:0] evict_addr;
  logic evict_wake_valid;
  evict_t evict_wake_idx;
  logic evict_release_valid;
  evict_t evict_release_idx;
  logic evict_job_valid;
  snp_job_t evict_job;
  logic evict_job_ready;
  logic evict_clr_valid;
  slot_t evict_clr_slot;
  logic evict_wr_valid;
  wr_req_t evict_wr;
  logic evict_wr_ready;


  // snoop
  logic trk_job_valid;
  snp_job_t trk_job;
  logic trk_job_ready;
  logic [SnpRspPorts-1:0] snp_rsp_valid;
  snp_rsp_t [SnpRspPorts-1:0] snp_rsp;
  logic [NumTrk-1:0] snp_exp_trk;
  logic [NumEvict-1:0] snp_exp_evict;
  logic snp_done_valid;
  snp_done_t snp_done;

  // AXI master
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
  logic byp_valid;
  dat_flit_t byp;
  logic byp_ready;

  // inbound responses
  logic [RspInLanes-1:0] compack_valid;
  trk_t [RspInLanes-1:0] compack_trk;
  logic wdata_valid;
  trk_t wdata_trk;
  logic [NumTrk-1:0] ack_exp;
  logic [NumTrk-1:0] wdata_exp;
  logic [NumTrk-1:0] opnd_exp;

  // atomic unit
  logic opnd_req_valid;
  trk_t opnd_req_trk;
  logic opnd_req_ready;
  logic opnd_wr_valid;
  logic exec_valid;
  trk_t exec_trk;
  logic exec_discard;
  logic exec_ready;
  logic alu_done_valid;
  trk_t alu_done_trk;

  // egress
  logic ing_rsp_valid;
  rsp_flit_t ing_rsp;
  logic ing_rsp_ready;
  logic trk_rsp_valid;
  rsp_flit_t trk_rsp;
  logic trk_rsp_ready;
  logic trk_dat_valid;
  dat_slot_req_t trk_dat;
  logic trk_dat_ready;

  // data buffer
  logic buf_clr_valid;
  slot_t buf_clr_slot;
  logic [BufWrPorts-1:0] buf_wr_valid;
  buf_wr_t [BufWrPorts-1:0] buf_wr;
  logic [BufWrPorts-1:0] buf_wr_ready;
  logic buf_wr_wait;
  logic [BufRdPorts-1:0] buf_rd_valid;
  slot_t [BufRdPorts-1:0] buf_rd_slot;
  logic [BufRdPorts-1:0] buf_rd_ready;
  logic [BufRdPorts-1:0] buf_rd_data_valid;
  buf_rd_t [BufRdPorts-1:0] buf_rd_data;

  // maintenance
  logic maint_valid;
  maint_op_t maint_op;
  logic maint_ready;
  logic maint_done_valid;
  maint_done_t maint_done;
  logic [NumEvict-1:0] evict_valid;
  logic offb_valid;
  agent_t offb_agent;
  logic offb_clear;

  // control and errors
  agent_mask_t active;
  logic [NumErrSrc-1:0] err_valid;
  err_evt_t [NumErrSrc-1:0] err;

  shn_ingress #(
      .NumSlices(NumSlices),
      .SliceId  (SliceId)
  ) u_ingress (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .req_valid_i          (req_valid_i),
      .req_flit_i           (req_flit_i),
      .req_credit_o         (req_credit_o),
      .alloc_valid_o        (alloc_valid),
      .alloc_o              (alloc),
      .trk_free_valid_i     (release_valid),
      .trk_free_i           (release_trk),
      .trk_grantable_valid_i(trk_grantable_valid),
      .trk_grantable_i      (trk_grantable),
      .rsp_valid_o          (ing_rsp_valid),
      .rsp_o                (ing_rsp),
      .rsp_ready_i          (ing_rsp_ready),
      .init_busy_i          (init_busy),
      .active_i             (active),
      .offb_valid_i         (offb_valid),
      .offb_agent_i         (offb_agent),
      .offb_clear_o         (offb_clear),
      .err_valid_o          (err_valid[ErrIngress]),
      .err_o                (err[ErrIngress])
  );

  shn_hazard u_hazard (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alloc_valid_i        (alloc_valid),
      .alloc_i              (alloc),
      .lookup_valid_i       (dec_valid && !dec.retry),
      .lookup_trk_i         (dec.trk),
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
      .evict_ins_idx_i      (evict_ins_idx),
      .evict_ins_addr_i     (evict_ins_addr),
      .evict_addr_i         (evict_addr),
      .evict_release_valid_i(evict_release_valid),
      .evict_release_idx_i  (evict_release_idx),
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


  shn_sf_pipe u_sf_pipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid),
      .alloc_i           (alloc),
      .alloc_spec_taken_o(alloc_spec_taken),
      .alloc_spec_trk_o  (alloc_spec_trk),
      .hz_chained_i      (hz_chained),
      .hz_waiting_i      (hz_waiting),
      .replay_valid_i    (replay_valid),
      .replay_i          (replay),
      .replay_repair_i   (replay_repair),
      .replay_ready_o    (replay_ready),
      .maint_valid_i     (maint_valid),
      .maint_i           (maint_op),
      .maint_ready_o     (maint_ready),
      .maint_done_valid_o(maint_done_valid),
      .maint_done_o      (maint_done),
      .victim_valid_o    (victim_valid),
      .victim_o          (victim),
      .evict_free_i      (evict_free),
      .dec_valid_o       (dec_valid),
      .dec_o             (dec),
      .ar_valid_o        (sf_ar_valid),
      .ar_o              (sf_ar),
      .ar_ready_i        (sf_ar_ready),
      .wbb_cmp_valid_o   (wbb_cmp_valid),
      .wbb_cmp_addr_o    (wbb_cmp_addr),
      .wbb_cmp_i         (wbb_cmp),
      .job_valid_o       (sf_job_valid),
      .job_o             (sf_job),
      .job_ready_i       (sf_job_ready),
      .init_busy_o       (init_busy),
      .err_valid_o       (err_valid[ErrSfPipe]),
      .err_o             (err[ErrSfPipe])
  );

  shn_sf_evict #(
      .SliceId(SliceId)
  ) u_sf_evict (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .victim_valid_i   (victim_valid),
      .victim_i         (victim),
      .free_o           (evict_free),
      .valid_o          (evict_valid),
      .ins_valid_o      (evict_ins_valid),
      .ins_idx_o        (evict_ins_idx),
      .ins_addr_o       (evict_ins_addr),
      .addr_o           (evict_addr),
      .wake_valid_i     (evict_wake_valid),
      .wake_idx_i       (evict_wake_idx),
      .release_valid_o  (evict_release_valid),
      .release_idx_o    (evict_release_idx),
      .job_valid_o      (evict_job_valid),
      .job_o            (evict_job),
      .job_ready_i      (evict_job_ready),
      .done_valid_i     (snp_done_valid),
      .done_i           (snp_done),
      .buf_clr_valid_o  (evict_clr_valid),
      .buf_clr_slot_o   (evict_clr_slot),
      .wr_valid_o       (evict_wr_valid),
      .wr_o             (evict_wr),
      .wr_ready_i       (evict_wr_ready),
      .wr_posted_valid_i(wr_posted_valid),
      .wr_posted_i      (wr_posted)
  );

  // the R beat entering the AXI master's input register
  assign rd_take_valid = r_valid_i && r_ready_o;
  assign rd_take_trk   = trk_t'(r_i.id);

  shn_tracker_table #(
      .SliceId(SliceId)
  ) u_tracker_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alloc_valid_i        (alloc_valid),
      .alloc_i              (alloc),
      .alloc_spec_taken_i   (alloc_spec_taken),
      .alloc_spec_trk_i     (alloc_spec_trk),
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
      .replay_ready_i       (replay_ready),
      .dec_valid_i          (dec_valid),
      .dec_i                (dec),
      .evict_free_i         (evict_free),
      .job_valid_o          (trk_job_valid),
      .job_o                (trk_job),
      .job_ready_i          (trk_job_ready),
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
      .opnd_req_ready_i     (opnd_req_ready),
      .exec_valid_o         (exec_valid),
      .exec_trk_o           (exec_trk),
      .exec_discard_o       (exec_discard),
      .exec_ready_i         (exec_ready),
      .alu_done_valid_i     (alu_done_valid),
      .alu_done_trk_i       (alu_done_trk),
      .rsp_valid_o          (trk_rsp_valid),
      .rsp_o                (trk_rsp),
      .rsp_ready_i          (trk_rsp_ready),
      .dat_valid_o          (trk_dat_valid),
      .dat_o                (trk_dat),
      .dat_ready_i          (trk_dat_ready),
      .buf_clr_valid_o      (buf_clr_valid),
      .buf_clr_slot_o       (buf_clr_slot),
      .err_valid_o          (err_valid[ErrTracker]),
      .err_o                (err[ErrTracker])
  );

  shn_snoop #(
      .SliceId(SliceId)
  ) u_snoop (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sf_job_valid_i   (sf_job_valid),
      .sf_job_i         (sf_job),
      .sf_job_ready_o   (sf_job_ready),
      .trk_job_valid_i  (trk_job_valid),
      .trk_job_i        (trk_job),
      .trk_job_ready_o  (trk_job_ready),
      .evict_job_valid_i(evict_job_valid),
      .evict_job_i      (evict_job),
      .evict_job_ready_o(evict_job_ready),
      .snp_valid_o      (snp_valid_o),
      .snp_flit_o       (snp_flit_o),
      .snp_credit_i     (snp_credit_i),
      .snp_rsp_valid_i  (snp_rsp_valid),
      .snp_rsp_i        (snp_rsp),
      .exp_trk_o        (snp_exp_trk),
      .exp_evict_o      (snp_exp_evict),
      .done_valid_o     (snp_done_valid),
      .done_o           (snp_done),
      .active_i         (active),
      .err_valid_o      (err_valid[ErrSnoop+:SnpRspPorts]),
      .err_o            (err[ErrSnoop+:SnpRspPorts])
  );

  shn_rsp_rx u_rsp_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rsp_valid_i    (rsp_valid_i),
      .rsp_flit_i     (rsp_flit_i),
      .rsp_credit_o   (rsp_credit_o),
      .dat_valid_i    (dat_valid_i),
      .dat_flit_i     (dat_flit_i),
      .dat_credit_o   (dat_credit_o),
      .dat_hold_i     (buf_wr_wait),
      .alloc_valid_i  (alloc_valid),
      .alloc_trk_i    (alloc.trk),
      .alloc_src_i    (alloc.req.src),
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
      .buf_wr_valid_o (buf_wr_valid[BufWrRx]),
      .buf_wr_o       (buf_wr[BufWrRx]),
      .opnd_wr_valid_o(opnd_wr_valid),
      .init_busy_i    (init_busy),
      .err_valid_o    (err_valid[ErrRspRx+:SnpRspPorts]),
      .err_o          (err[ErrRspRx+:SnpRspPorts])
  );

  // operand WriteData shares the receive payload
  shn_atomic u_atomic (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_valid_i      (alloc_valid),
      .alloc_i            (alloc),
      .opnd_req_valid_i   (opnd_req_valid),
      .opnd_req_trk_i     (opnd_req_trk),
      .opnd_req_ready_o   (opnd_req_ready),
      .opnd_wr_valid_i    (opnd_wr_valid),
      .opnd_wr_i          (buf_wr[BufWrRx]),
      .exec_valid_i       (exec_valid),
      .exec_trk_i         (exec_trk),
      .exec_discard_i     (exec_discard),
      .exec_ready_o       (exec_ready),
      .done_valid_o       (alu_done_valid),
      .done_trk_o         (alu_done_trk),
      .buf_rd_valid_o     (buf_rd_valid[BufRdAtomic]),
      .buf_rd_slot_o      (buf_rd_slot[BufRdAtomic]),
      .buf_rd_ready_i     (buf_rd_ready[BufRdAtomic]),
      .buf_rd_data_valid_i(buf_rd_data_valid[BufRdAtomic]),
      .buf_rd_data_i      (buf_rd_data[BufRdAtomic]),
      .buf_wr_valid_o     (buf_wr_valid[BufWrAtomic]),
      .buf_wr_o           (buf_wr[BufWrAtomic]),
      .buf_wr_ready_i     (buf_wr_ready[BufWrAtomic])
  );

  shn_databuf u_databuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_valid_i    (buf_clr_valid),
      .clr_slot_i     (buf_clr_slot),
      .evict_clr_valid_i(evict_clr_valid),
      .evict_clr_slot_i (evict_clr_slot),
      .wr_valid_i     (buf_wr_valid),
      .wr_i           (buf_wr),
      .wr_ready_o     (buf_wr_ready),
      .wr_wait_o      (buf_wr_wait),
      .rd_valid_i     (buf_rd_valid),
      .rd_slot_i      (buf_rd_slot),
      .rd_ready_o     (buf_rd_ready),
      .rd_data_valid_o(buf_rd_data_valid),
      .rd_data_o      (buf_rd_data)
  );

  shn_axi_master u_axi_master (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sf_ar_valid_i      (sf_ar_valid),
      .sf_ar_i            (sf_ar),
      .sf_ar_ready_o      (sf_ar_ready),
      .wbb_cmp_valid_i    (wbb_cmp_valid),
      .wbb_cmp_addr_i     (wbb_cmp_addr),
      .wbb_cmp_o          (wbb_cmp),
      .rd_req_valid_i     (rd_req_valid),
      .rd_req_i           (rd_req),
      .rd_req_ready_o     (rd_req_ready),
      .wr_req_valid_i     (wr_req_valid),
      .wr_req_i           (wr_req),
      .wr_req_ready_o     (wr_req_ready),
      .evict_wr_valid_i   (evict_wr_valid),
      .evict_wr_i         (evict_wr),
      .evict_wr_ready_o   (evict_wr_ready),
      .rd_done_valid_o    (rd_done_valid),
      .rd_done_o          (rd_done),
      .wr_posted_valid_o  (wr_posted_valid),
      .wr_posted_o        (wr_posted),
      .rd_arrive_valid_o  (rd_arrive_valid),
      .rd_arrive_trk_o    (rd_arrive_trk),
      .hdr_req_valid_o    (hdr_req_valid),
      .hdr_req_trk_o      (hdr_req_trk),
      .hdr_i              (hdr),
      .byp_valid_o        (byp_valid),
      .byp_o              (byp),
      .byp_ready_i        (byp_ready),
      .buf_wr_valid_o     (buf_wr_valid[BufWrMem]),
      .buf_wr_o           (buf_wr[BufWrMem]),
      .buf_wr_ready_i     (buf_wr_ready[BufWrMem]),
      .buf_rd_valid_o     (buf_rd_valid[BufRdAxi]),
      .buf_rd_slot_o      (buf_rd_slot[BufRdAxi]),
      .buf_rd_ready_i     (buf_rd_ready[BufRdAxi]),
      .buf_rd_data_valid_i(buf_rd_data_valid[BufRdAxi]),
      .buf_rd_data_i      (buf_rd_data[BufRdAxi]),
      .aw_valid_o         (aw_valid_o),
      .aw_o               (aw_o),
      .aw_ready_i         (aw_ready_i),
      .w_valid_o          (w_valid_o),
      .w_o                (w_o),
      .w_ready_i          (w_ready_i),
      .b_valid_i          (b_valid_i),
      .b_i                (b_i),
      .b_ready_o          (b_ready_o),
      .ar_valid_o         (ar_valid_o),
      .ar_o               (ar_o),
      .ar_ready_i         (ar_ready_i),
      .r_valid_i          (r_valid_i),
      .r_i                (r_i),
      .r_ready_o          (r_ready_o),
      .err_valid_o        (err_valid[ErrAxi]),
      .err_o              (err[ErrAxi])
  );

  shn_egress u_egress (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ing_rsp_valid_i    (ing_rsp_valid),
      .ing_rsp_i          (ing_rsp),
      .ing_rsp_ready_o    (ing_rsp_ready),
      .trk_rsp_valid_i    (trk_rsp_valid),
      .trk_rsp_i          (trk_rsp),
      .trk_rsp_ready_o    (trk_rsp_ready),
      .trk_dat_valid_i    (trk_dat_valid),
      .trk_dat_i          (trk_dat),
      .trk_dat_ready_o    (trk_dat_ready),
      .byp_valid_i        (byp_valid),
      .byp_i              (byp),
      .byp_ready_o        (byp_ready),
      .buf_rd_valid_o     (buf_rd_valid[BufRdEgress]),
      .buf_rd_slot_o      (buf_rd_slot[BufRdEgress]),
      .buf_rd_ready_i     (buf_rd_ready[BufRdEgress]),
      .buf_rd_data_valid_i(buf_rd_data_valid[BufRdEgress]),
      .buf_rd_data_i      (buf_rd_data[BufRdEgress]),
      .rsp_valid_o        (rsp_valid_o),
      .rsp_flit_o         (rsp_flit_o),
      .rsp_credit_i       (rsp_credit_i),
      .dat_valid_o        (dat_valid_o),
      .dat_flit_o         (dat_flit_o),
      .dat_credit_i       (dat_credit_i)
  );

  shn_maint #(
      .NumSlices(NumSlices),
      .SliceId  (SliceId),
      .NumErrSrc(NumErrSrc)
  ) u_maint (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .psel_i               (psel_i),
      .penable_i            (penable_i),
      .pwrite_i             (pwrite_i),
      .paddr_i              (paddr_i),
      .pwdata_i             (pwdata_i),
      .prdata_o             (prdata_o),
      .pready_o             (pready_o),
      .pslverr_o            (pslverr_o),
      .err_valid_i          (err_valid),
      .err_i                (err),
      .init_busy_i          (init_busy),
      .active_o             (active),
      .irq_o                (irq_o),
      .maint_valid_o        (maint_valid),
      .maint_op_o           (maint_op),
      .maint_ready_i        (maint_ready),
      .maint_done_valid_i   (maint_done_valid),
      .maint_done_i         (maint_done),
      .alloc_valid_i        (alloc_valid),
      .alloc_trk_i          (alloc.trk),
      .release_valid_i      (release_valid),
      .release_trk_i        (release_trk),
      .evict_valid_i        (evict_valid),
      .snp_exp_trk_i        (snp_exp_trk),
      .snp_exp_evict_i      (snp_exp_evict),
      .offb_valid_o         (offb_valid),
      .offb_agent_o         (offb_agent),
      .offb_clear_i         (offb_clear)
  );

  // The tracker table reports a read grantable from the R beat taken, one
  // cycle before the AXI master announces it, so the two must name one beat.
  `SHN_ASSERT(read_take_arrive_a,
              rd_take_valid |=> rd_arrive_valid && rd_arrive_trk == $past(rd_take_trk))

  `SHN_ASSERT(sweep_no_credit_a,
              !init_busy || !(req_credit_o || rsp_credit_o != '0 || dat_credit_o))
  `SHN_ASSERT(sweep_no_output_a,
              !init_busy || !(snp_valid_o || rsp_valid_o || dat_valid_o ||
                              aw_valid_o || ar_valid_o))

endmodule
