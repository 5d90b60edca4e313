// Formal harness of one slice
module shn_formal_top
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int CompleteBound = 160
) (
    input logic clk_i,
    input logic rst_ni,

    // agent choices
    input logic       req_try_i,
    input logic [1:0] req_agent_i,
    input logic       req_line_i,
    input logic [2:0] req_kind_i,
    input logic       req_qos_i,
    input logic       req_atomic_i,
    input logic [2:0] atomic_op_i,
    input logic       atomic_size_i,
    input logic [3:0] atomic_slot_i,
    input logic       drop_try_i,
    input logic       drop_agent_i,
    input logic       drop_line_i,
    input logic       store_try_i,
    input logic [RspInLanes-1:0]      rsp_hold_i,
    input logic [RspInLanes-1:0][2:0] rsp_start_i,
    input logic       dat_hold_i,
    input logic [3:0] dat_start_i,
    input logic [2:0] credit_hold_i,

    // memory choices
    input logic       ar_go_i,
    input logic       r_go_i,
    input logic [1:0] r_pick_i,
    input logic       aw_go_i,
    input logic       w_go_i,
    input logic       b_go_i,

    // APB choices
    input logic       apb_go_i,
    input logic       apb_write_i,
    input logic [2:0] apb_reg_i,
    input logic [3:0] apb_value_i,

    input data_t data_i
);

  localparam int NumAgents = NumCaching + 1;
  localparam int NumLines = 2;
  localparam line_t Line0 = line_t'(4);
  localparam line_t Line1 = line_t'(8);
  localparam int OutDepth = 2;
  localparam int WqSlots = SfWqDepth + 1;

  // Match the error sources of the slice, a group of ports each for the
  // receiver and the snoop unit
  localparam int NumErrSrc = 4 + 2 * SnpRspPorts;
  localparam int CountW = $clog2(CompleteBound + 2);

  // Atomics and APB accesses widen every proof, so only the extended
  // harness drives them
`ifdef SHN_FORMAL_EXT
  localparam bit Extended = 1'b1;
`else
  localparam bit Extended = 1'b0;
`endif

  // ------------------------------------------------------------------
  // Slice, agents and memory
  // ------------------------------------------------------------------

  logic req_valid;
  req_flit_t req_flit;
  logic req_credit;
  logic [RspInLanes-1:0] rsp_in_valid;
  rsp_flit_t [RspInLanes-1:0] rsp_in_flit;
  logic [RspInLanes-1:0] rsp_in_credit;
  logic dat_in_valid;
  dat_flit_t dat_in_flit;
  logic dat_in_credit;
  logic snp_valid;
  snp_flit_t snp_flit;
  logic snp_credit;
  logic rsp_out_valid;
  rsp_flit_t rsp_out_flit;
  logic rsp_out_credit;
  logic dat_out_valid;
  dat_flit_t dat_out_flit;
  logic dat_out_credit;
  logic aw_valid;
  axi_ax_t aw;
  logic aw_ready;
  logic w_valid;
  axi_w_t w;
  logic w_ready;
  logic b_valid;
  axi_b_t b;
  logic b_ready;
  logic ar_valid;
  axi_ax_t ar;
  logic ar_ready;
  logic r_valid;
  axi_r_t r;
  logic r_ready;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  shn_slice #(
      .NumSlices(1),
      .SliceId  (0)
  ) u_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid),
      .req_flit_i  (req_flit),
      .req_credit_o(req_credit),
      .rsp_valid_i (rsp_in_valid),
      .rsp_flit_i  (rsp_in_flit),
      .rsp_credit_o(rsp_in_credit),
      .dat_valid_i (dat_in_valid),
      .dat_flit_i  (dat_in_flit),
      .dat_credit_o(dat_in_credit),
      .snp_valid_o (snp_valid),
      .snp_flit_o  (snp_flit),
      .snp_credit_i(snp_credit),
      .rsp_valid_o (rsp_out_valid),
      .rsp_flit_o  (rsp_out_flit),
      .rsp_credit_i(rsp_out_credit),
      .dat_valid_o (dat_out_valid),
      .dat_flit_o  (dat_out_flit),
      .dat_credit_i(dat_out_credit),
      .aw_valid_o  (aw_valid),
      .aw_o        (aw),
      .aw_ready_i  (aw_ready),
      .w_valid_o   (w_valid),
      .w_o         (w),
      .w_ready_i   (w_ready),
      .b_valid_i   (b_valid),
      .b_i         (b),
      .b_ready_o   (b_ready),
      .ar_valid_o  (ar_valid),
      .ar_o        (ar),
      .ar_ready_i  (ar_ready),
      .r_valid_i   (r_valid),
      .r_i         (r),
      .r_ready_o   (r_ready),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       ()
  );

  cstate_e [NumAgents-1:0][NumLines-1:0] cache;
  logic [NumAgents-1:0][NumLines-1:0] wb_held;
  cstate_e [NumAgents-1:0][NumLines-1:0] wb_state;
  logic [NumAgents-1:0][NumLines-1:0] wait_answer;
  logic [NumAgents-1:0][NumLines-1:0] ack_owed;
  logic [NumAgents-1:0][NumLines-1:0] snp_owed;
  txn_t [NumAgents-1:0][NumLines-1:0] snp_txn;
  logic [NumAgents-1:0][NumLines-1:0] answer;
  logic [4:0] in_credit_req;
  logic [RspInLanes-1:0][4:0] in_credit_rsp;
  logic [4:0] in_credit_dat;
  logic [2:0][3:0] out_owed;
  logic [2:0][3:0] out_init;
  logic viol_retry;
  logic viol_grant;
  logic viol_err;
  logic viol_unexpected;
  logic viol_snp_dup;
  logic viol_snp_ack;
  logic viol_snp_bad;
  logic [NumAgents-1:0] agent_idle;
  logic atomic_done;
  logic [NumCaching-1:0] barred;
  logic [NumCaching-1:0] pause;

  shn_formal_agents #(
      .Line0   (Line0),
      .Line1   (Line1),
      .OutDepth(OutDepth),
      .Extended(Extended)
  ) u_agents (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_try_i        (req_try_i),
      .req_agent_i      (req_agent_i),
      .req_line_i       (req_line_i),
      .req_kind_i       (req_kind_i),
      .req_qos_i        (req_qos_i),
      .req_atomic_i     (req_atomic_i),
      .atomic_op_i      (atomic_op_i),
      .atomic_size_i    (atomic_size_i),
      .atomic_slot_i    (atomic_slot_i),
      .drop_try_i       (drop_try_i),
      .drop_agent_i     (drop_agent_i),
      .drop_line_i      (drop_line_i),
      .store_try_i      (store_try_i),
      .rsp_hold_i       (rsp_hold_i),
      .rsp_start_i      (rsp_start_i),
      .dat_hold_i       (dat_hold_i),
      .dat_start_i      (dat_start_i),
      .credit_hold_i    (credit_hold_i),
      .data_i           (data_i),
      .barred_i         (barred),
      .pause_i          (pause),
      .req_valid_o      (req_valid),
      .req_flit_o       (req_flit),
      .req_credit_i     (req_credit),
      .rsp_valid_o      (rsp_in_valid),
      .rsp_flit_o       (rsp_in_flit),
      .rsp_credit_i     (rsp_in_credit),
      .dat_valid_o      (dat_in_valid),
      .dat_flit_o       (dat_in_flit),
      .dat_credit_i     (dat_in_credit),
      .snp_valid_i      (snp_valid),
      .snp_flit_i       (snp_flit),
      .snp_credit_o     (snp_credit),
      .rsp_valid_i      (rsp_out_valid),
      .rsp_flit_i       (rsp_out_flit),
      .rsp_credit_o     (rsp_out_credit),
      .dat_valid_i      (dat_out_valid),
      .dat_flit_i       (dat_out_flit),
      .dat_credit_o     (dat_out_credit),
      .cache_o          (cache),
      .wb_held_o        (wb_held),
      .wb_state_o       (wb_state),
      .wait_answer_o    (wait_answer),
      .ack_owed_o       (ack_owed),
      .snp_owed_o       (snp_owed),
      .snp_txn_o        (snp_txn),
      .answer_o         (answer),
      .idle_o           (agent_idle),
      .atomic_done_o    (atomic_done),
      .in_credit_req_o  (in_credit_req),
      .in_credit_rsp_o  (in_credit_rsp),
      .in_credit_dat_o  (in_credit_dat),
      .out_owed_o       (out_owed),
      .out_init_o       (out_init),
      .viol_retry_o     (viol_retry),
      .viol_grant_o     (viol_grant),
      .viol_err_o       (viol_err),
      .viol_unexpected_o(viol_unexpected),
      .viol_snp_dup_o   (viol_snp_dup),
      .viol_snp_ack_o   (viol_snp_ack),
      .viol_snp_bad_o   (viol_snp_bad)
  );

  shn_formal_mem u_mem (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ar_go_i   (ar_go_i),
      .r_go_i    (r_go_i),
      .r_pick_i  (r_pick_i),
      .aw_go_i   (aw_go_i),
      .w_go_i    (w_go_i),
      .b_go_i    (b_go_i),
      .data_i    (data_i),
      .aw_valid_i(aw_valid),
      .aw_i      (aw),
      .aw_ready_o(aw_ready),
      .w_valid_i (w_valid),
      .w_i       (w),
      .w_ready_o (w_ready),
      .b_valid_o (b_valid),
      .b_o       (b),
      .b_ready_i (b_ready),
      .ar_valid_i(ar_valid),
      .ar_i      (ar),
      .ar_ready_o(ar_ready),
      .r_valid_o (r_valid),
      .r_o       (r),
      .r_ready_i (r_ready)
  );

  logic flush_done;
  logic offb_started;
  logic offb_done;
  logic viol_apb_wait;
  logic viol_apb_slverr;
  logic viol_apb_data;

  if (Extended) begin : g_apb
    shn_formal_apb u_apb (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .go_i          (apb_go_i),
        .write_i       (apb_write_i),
        .reg_i         (apb_reg_i),
        .value_i       (apb_value_i),
        .idle_i        (agent_idle[NumCaching-1:0]),
        .psel_o        (psel),
        .penable_o     (penable),
        .pwrite_o      (pwrite),
        .paddr_o       (paddr),
        .pwdata_o      (pwdata),
        .prdata_i      (prdata),
        .pready_i      (pready),
        .pslverr_i     (pslverr),
        .barred_o      (barred),
        .pause_o       (pause),
        .flush_done_o  (flush_done),
        .offb_started_o(offb_started),
        .viol_wait_o   (viol_apb_wait),
        .viol_slverr_o (viol_apb_slverr),
        .viol_data_o   (viol_apb_data)
    );
  end else begin : g_no_apb
    assign psel = 1'b0;
    assign penable = 1'b0;
    assign pwrite = 1'b0;
    assign paddr = '0;
    assign pwdata = '0;
    assign barred = '0;
    assign pause = '0;
    assign flush_done = 1'b0;
    assign offb_started = 1'b0;
    assign viol_apb_wait = 1'b0;
    assign viol_apb_slverr = 1'b0;
    assign viol_apb_data = 1'b0;
  end

  // ------------------------------------------------------------------
  // Slice internals observed
  // ------------------------------------------------------------------

  logic alloc_valid;
  alloc_t alloc;
  logic dec_valid;
  sf_dec_t dec;
  logic [NumRelease-1:0] release_valid;
  trk_t [NumRelease-1:0] release_trk;
  logic [NumTrk-1:0] trk_released;
  logic evict_ins_valid;
  evict_t evict_ins_idx;
  line_t evict_ins_addr;
  logic evict_wake_valid;
  evict_t evict_wake_idx;
  logic evict_release_valid;
  evict_t evict_release_idx;
  logic [NumErrSrc-1:0] err_valid;
  err_evt_t [NumErrSrc-1:0] err;
  logic [7:0] snp_sender_credit;
  logic [7:0] rsp_sender_credit;
  logic [7:0] dat_sender_credit;
  logic [WqSlots-1:0] wq_valid;
  logic [SetW-1:0] wq_set[WqSlots];
  sf_set_t wq_word[WqSlots];
  sf_set_t ram_word;
  logic bank_write;
  sf_set_t bank_wdata;

  assign alloc_valid = u_slice.alloc_valid;
  assign alloc = u_slice.alloc;
  assign dec_valid = u_slice.dec_valid;
  assign dec = u_slice.dec;
  assign release_valid = u_slice.release_valid;
  assign release_trk = u_slice.release_trk;

  always_comb begin
    trk_released = '0;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_valid[r]) trk_released[release_trk[r]] = 1'b1;
    end
  end
  assign evict_ins_valid = u_slice.evict_ins_valid;
  assign evict_ins_idx = u_slice.evict_ins_idx;
  assign evict_ins_addr = u_slice.evict_ins_addr;
  assign evict_wake_valid = u_slice.evict_wake_valid;
  assign evict_wake_idx = u_slice.evict_wake_idx;
  assign evict_release_valid = u_slice.evict_release_valid;
  assign evict_release_idx = u_slice.evict_release_idx;
  assign err_valid = u_slice.err_valid;
  assign offb_done = u_slice.u_maint.offb_done_q;
  assign err = u_slice.err;
  assign snp_sender_credit = 8'(u_slice.u_snoop.credit_q);
  // Take off a credit spent in this cycle, because RSP flits and bypassed
  // DAT lines leave in the cycle egress takes them
  assign rsp_sender_credit = 8'(u_slice.u_egress.rsp_credit_q) - 8'(u_slice.u_egress.rsp_send);
  assign dat_sender_credit = 8'(u_slice.u_egress.dat_credit_q) - 8'(u_slice.u_egress.byp_take);
  assign wq_valid = u_slice.u_sf_pipe.u_wq.valid_q;
  assign ram_word = u_slice.u_sf_pipe.g_bank[0].u_ram.mem[0];
  assign bank_write = u_slice.u_sf_pipe.g_bank[0].u_ram.g_flop.req &&
      u_slice.u_sf_pipe.g_bank[0].u_ram.g_flop.we;
  assign bank_wdata = u_slice.u_sf_pipe.g_bank[0].u_ram.g_flop.wdata;

  for (genvar i = 0; i < WqSlots; i++) begin : g_wq
    assign wq_set[i]  = u_slice.u_sf_pipe.u_wq.set_q[i];
    assign wq_word[i] = u_slice.u_sf_pipe.u_wq.image_q[i];
  end

  // ------------------------------------------------------------------
  // Shadow trackers: allocation, lookup and release
  // ------------------------------------------------------------------

  logic [NumTrk-1:0] trk_active_q;
  logic [NumTrk-1:0] trk_looked_q;
  line_t trk_addr_q[NumTrk];
  logic dec_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_active_q <= '0;
      trk_looked_q <= '0;
      dec_idle_q   <= 1'b0;
      for (int t = 0; t < NumTrk; t++) trk_addr_q[t] <= '0;
    end else begin
      dec_idle_q <= dec_valid && !dec.retry && !trk_active_q[dec.trk];
      trk_active_q <= trk_active_q & ~trk_released;
      trk_looked_q <= trk_looked_q & ~trk_released;
      if (dec_valid && !dec.retry) trk_looked_q[dec.trk] <= 1'b1;
      if (alloc_valid && alloc.err == ReqOk) begin
        trk_active_q[alloc.trk] <= 1'b1;
        trk_looked_q[alloc.trk] <= 1'b0;
        trk_addr_q[alloc.trk]   <= alloc.req.addr;
      end
    end
  end

  // Note an Atomic's lookup for the cover point of the extended harness
  logic [NumTrk-1:0] trk_atomic_q;
  logic atomic_lookup_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_atomic_q <= '0;
      atomic_lookup_q <= 1'b0;
    end else begin
      atomic_lookup_q <= dec_valid && !dec.retry && trk_atomic_q[dec.trk];
      if (alloc_valid && alloc.err == ReqOk) trk_atomic_q[alloc.trk] <= alloc.req.op == ReqAtomic;
    end
  end

  // ------------------------------------------------------------------
  // Shadow eviction entries: insertion, head of chain and release
  // ------------------------------------------------------------------

  logic [NumEvict-1:0] evict_valid_q;
  logic [NumEvict-1:0] evict_head_q;
  line_t evict_addr_q[NumEvict];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_valid_q <= '0;
      evict_head_q  <= '0;
      for (int e = 0; e < NumEvict; e++) evict_addr_q[e] <= '0;
    end else begin
      if (evict_wake_valid) evict_head_q[evict_wake_idx] <= 1'b1;
      if (evict_release_valid) begin
        evict_valid_q[evict_release_idx] <= 1'b0;
        evict_head_q[evict_release_idx]  <= 1'b0;
      end
      if (evict_ins_valid) begin
        evict_valid_q[evict_ins_idx] <= 1'b1;
        evict_head_q[evict_ins_idx]  <= 1'b0;
        evict_addr_q[evict_ins_idx]  <= evict_ins_addr;
      end
    end
  end

  // Lines held by a tracker past its lookup or by an eviction at the head
  // of its chain, and lines with any eviction entry
  logic [NumLines-1:0] line_busy;
  logic [NumLines-1:0] line_evicting;
  logic trk_overlap;

  always_comb begin
    line_busy     = '0;
    line_evicting = '0;
    trk_overlap   = 1'b0;
    for (int t = 0; t < NumTrk; t++) begin
      if (trk_active_q[t] && trk_looked_q[t]) begin
        if (trk_addr_q[t] == Line0) line_busy[0] = 1'b1;
        if (trk_addr_q[t] == Line1) line_busy[1] = 1'b1;
        for (int u = t + 1; u < NumTrk; u++) begin
          if (trk_active_q[u] && trk_looked_q[u] && trk_addr_q[u] == trk_addr_q[t])
            trk_overlap = 1'b1;
        end
        for (int e = 0; e < NumEvict; e++) begin
          if (evict_head_q[e] && evict_addr_q[e] == trk_addr_q[t]) trk_overlap = 1'b1;
        end
      end
    end
    for (int e = 0; e < NumEvict; e++) begin
      if (evict_valid_q[e]) begin
        if (evict_addr_q[e] == Line0) line_evicting[0] = 1'b1;
        if (evict_addr_q[e] == Line1) line_evicting[1] = 1'b1;
        for (int f = e + 1; f < NumEvict; f++) begin
          if (evict_head_q[e] && evict_head_q[f] && evict_addr_q[f] == evict_addr_q[e])
            trk_overlap = 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Credits seen at the ports
  // ------------------------------------------------------------------

  logic [2:0] out_valid;
  logic [2:0] out_credit;
  logic [2:0][4:0] home_held_q;
  logic [2:0][7:0] sender_credit;
  logic [2:0][1:0] pipe_flits;
  logic [2:0] send_no_credit_q;
  logic [2:0] credit_sum_bad;

  assign out_valid = {dat_out_valid, rsp_out_valid, snp_valid};
  assign out_credit = {dat_out_credit, rsp_out_credit, snp_credit};
  assign sender_credit = {dat_sender_credit, rsp_sender_credit, snp_sender_credit};

  // Count slot reads that hold a DAT credit before their flit leaves
  assign pipe_flits[0] = '0;
  assign pipe_flits[1] = '0;
  assign pipe_flits[2] = 2'($countones(u_slice.u_egress.slot_valid_q));

  for (genvar c = 0; c < 3; c++) begin : g_credit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        home_held_q[c] <= '0;
        send_no_credit_q[c] <= 1'b0;
      end else begin
        home_held_q[c] <= home_held_q[c] + 5'(out_credit[c]) - 5'(out_valid[c]);
        send_no_credit_q[c] <= out_valid[c] && home_held_q[c] == '0;
      end
    end

    assign credit_sum_bad[c] = 8'(sender_credit[c]) + 8'(pipe_flits[c]) + 8'(out_valid[c]) +
                               8'(out_owed[c]) + 8'(out_init[c]) != 8'(OutDepth) ||
                               8'(home_held_q[c]) != 8'(sender_credit[c]) + 8'(pipe_flits[c]) +
                               8'(out_valid[c]);
  end

  // Inbound credits: the agent counter, the credit on the wire, the
  // buffered flits and the credits the home still owes add up to the depth
  logic req_in_sum_bad;
  logic [RspInLanes-1:0] rsp_in_sum_bad;
  logic dat_in_sum_bad;
  logic rsp_rx_started;

  assign rsp_rx_started = u_slice.u_rsp_rx.started_q;

  assign req_in_sum_bad = 8'(in_credit_req) + 8'(u_slice.u_ingress.credit_q) +
                          8'(u_slice.u_ingress.in_valid_q) + 8'(u_slice.u_ingress.buf_count_q) +
                          8'(u_slice.u_ingress.owed_q) != 8'(ReqBufDepth);
  for (genvar lane = 0; lane < RspInLanes; lane++) begin : g_rsp_in_sum
    assign rsp_in_sum_bad[lane] = 8'(in_credit_rsp[lane]) +
        8'(u_slice.u_rsp_rx.rsp_credit_q[lane]) + 8'(u_slice.u_rsp_rx.rsp_count[lane]) +
        8'(u_slice.u_rsp_rx.rsp_owed_q[lane]) != (rsp_rx_started ? 8'(RspInDepth) : 8'd0);
  end
  assign dat_in_sum_bad = 8'(in_credit_dat) + 8'(u_slice.u_rsp_rx.dat_credit_q) +
                          8'(u_slice.u_rsp_rx.dat_count) + 8'(u_slice.u_rsp_rx.dat_owed_q) !=
                          (rsp_rx_started ? 8'(DatInDepth) : 8'd0);

  // ------------------------------------------------------------------
  // Tracker pools: busy and grantable trackers, grants and retries
  // ------------------------------------------------------------------

  localparam int ClassW = (NumQos > 1) ? $clog2(NumQos) : 1;
  localparam int WaitW = 4;
  localparam int PoolW = $clog2(NumTrk + 1) + WaitW + 1;
  localparam logic [NumTrk-1:0] ReservedMask = NumTrk'((1 << NumQos) - 1);

  typedef logic [ClassW-1:0] class_t;
  typedef logic signed [PoolW-1:0] pool_count_t;

  function automatic class_t class_of(input qos_t qos);
    if (int'(qos) >= NumQos) return class_t'(NumQos - 1);
    return class_t'(qos);
  endfunction

  // The retry and grant decisions are taken where the home makes them,
  // because RetryAck and CreditGrant reach the port a queue later.
  logic   home_retry;
  class_t home_retry_class;
  logic   home_grant;
  logic   home_grant_shared;
  class_t home_grant_class;
  node_t  home_grant_agent;
  class_t alloc_class;
  logic   alloc_resend;

  assign home_retry = u_slice.u_ingress.retry && u_slice.u_ingress.head.queueable;
  assign home_retry_class = class_t'(u_slice.u_ingress.head.qos_class);
  assign home_grant = u_slice.u_ingress.grant_valid;
  assign home_grant_shared = u_slice.u_ingress.grant_shared;
  assign home_grant_class = class_t'(u_slice.u_ingress.grant_class);
  assign home_grant_agent = node_t'(u_slice.u_ingress.grant_agent);
  assign alloc_class = class_of(alloc.req.qos);

  // The agents clear allow_retry only on a resend
  assign alloc_resend = !alloc.req.allow_retry;

  logic [NumTrk-1:0] trk_busy_q;
  logic [NumTrk-1:0] trk_grantable_q;
  logic [NumQos-1:0][WaitW-1:0] class_wait_q;
  logic [WaitW-1:0] shared_grants_q[NumQos][NumAgents];
  logic [WaitW-1:0] reserved_grants_q[NumQos][NumAgents];
  logic [NumTrk-1:0] trk_reported;

  always_comb begin
    trk_reported = '0;
    if (u_slice.trk_grantable_valid) trk_reported[u_slice.trk_grantable] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_busy_q      <= '0;
      trk_grantable_q <= '0;
      class_wait_q    <= '0;
      for (int k = 0; k < NumQos; k++) begin
        for (int n = 0; n < NumAgents; n++) begin
          shared_grants_q[k][n]   <= '0;
          reserved_grants_q[k][n] <= '0;
        end
      end
    end else begin
      trk_busy_q      <= trk_busy_q & ~trk_released;
      trk_grantable_q <= (trk_grantable_q & ~trk_released) | trk_reported;
      if (alloc_valid) trk_busy_q[alloc.trk] <= 1'b1;

      // count each grant against its pool until its resend takes a tracker
      for (int k = 0; k < NumQos; k++) begin
        for (int n = 0; n < NumAgents; n++) begin
          shared_grants_q[k][n] <= shared_grants_q[k][n] +
              WaitW'(home_grant && home_grant_shared && home_grant_class == class_t'(k) &&
                     home_grant_agent == node_t'(n)) -
              WaitW'(alloc_valid && alloc_resend && !ReservedMask[alloc.trk] &&
                     alloc_class == class_t'(k) && alloc.req.src == node_t'(n));
          reserved_grants_q[k][n] <= reserved_grants_q[k][n] +
              WaitW'(home_grant && !home_grant_shared && home_grant_class == class_t'(k) &&
                     home_grant_agent == node_t'(n)) -
              WaitW'(alloc_valid && alloc_resend && ReservedMask[alloc.trk] &&
                     alloc_class == class_t'(k) && alloc.req.src == node_t'(n));
        end
        class_wait_q[k] <= class_wait_q[k] +
            WaitW'(home_retry && home_retry_class == class_t'(k)) -
            WaitW'(home_grant && home_grant_class == class_t'(k));
      end
    end
  end

  // Count the available trackers of each pool: free or reported grantable,
  // less the grants that count on the pool. A report counts in its own
  // cycle and a release from the next, as ingress does, so a pool that a
  // request that is never retried has over-promised turns available again
  // only one cycle after its count is back at zero.
  logic [NumTrk-1:0] trk_free;
  logic [NumTrk-1:0] trk_counted;
  pool_count_t shared_count;
  pool_count_t reserved_count[NumQos];
  logic shared_ready;
  logic [NumQos-1:0] reserved_ready;

  always_comb begin
    trk_free    = ~(trk_busy_q & ~trk_released);
    trk_counted = ~trk_busy_q | trk_grantable_q;
    shared_count = '0;
    for (int t = NumQos; t < NumTrk; t++) shared_count += pool_count_t'(trk_counted[t]);
    for (int k = 0; k < NumQos; k++) begin
      reserved_count[k] = pool_count_t'(trk_counted[k]);
      for (int n = 0; n < NumAgents; n++) begin
        shared_count      -= pool_count_t'(shared_grants_q[k][n]);
        reserved_count[k] -= pool_count_t'(reserved_grants_q[k][n]);
      end
      reserved_ready[k] = reserved_count[k] > 0 || (reserved_count[k] == 0 && trk_reported[k]);
    end
    shared_ready = shared_count > 0 ||
        (shared_count == 0 && (trk_reported & ~ReservedMask) != '0);
  end

  logic [NumQos-1:0] class_waiting;
  logic grant_pool_ok;
  logic alloc_grant_ok;
  logic alloc_never_retried;
  logic reserved_bad;
  logic reserved_bad_q;

  always_comb begin
    for (int k = 0; k < NumQos; k++) class_waiting[k] = class_wait_q[k] != '0;
    reserved_bad = 1'b0;

    // A grant takes an available tracker of its pool, and a resend takes a
    // tracker of a pool that a grant to its agent and class counted on
    grant_pool_ok = home_grant_shared ? shared_ready : reserved_ready[home_grant_class];
    alloc_grant_ok = ReservedMask[alloc.trk] ?
        reserved_grants_q[alloc_class][alloc.req.src] != '0 :
        shared_grants_q[alloc_class][alloc.req.src] != '0;

    // A barred agent's request is never retried and waits for any free
    // tracker instead
    alloc_never_retried = is_caching(alloc.req.src) && barred[alloc.req.src[AgentW-1:0]];

    // Reserved trackers serve their own class only
    if (alloc_valid && ReservedMask[alloc.trk] && alloc.trk != trk_t'(alloc_class))
      reserved_bad = 1'b1;

    // Allocate a free tracker, to a resend only from its grant's pool
    if (alloc_valid && !trk_free[alloc.trk]) reserved_bad = 1'b1;
    if (alloc_valid && alloc_resend && !alloc_grant_ok) reserved_bad = 1'b1;
    if (home_grant && !grant_pool_ok) reserved_bad = 1'b1;

    // New requests keep off the trackers that the waiting classes may use,
    // and take only available ones
    if (alloc_valid && alloc.req.allow_retry && !alloc_never_retried &&
        !ReservedMask[alloc.trk] && (|class_waiting || !shared_ready))
      reserved_bad = 1'b1;
    if (alloc_valid && alloc.req.allow_retry && !alloc_never_retried &&
        ReservedMask[alloc.trk] && (class_waiting[alloc_class] || !reserved_ready[alloc_class]))
      reserved_bad = 1'b1;

    // Retry only when no available tracker that the request may take is free
    if (home_retry && trk_free[home_retry_class] && reserved_ready[home_retry_class] &&
        !class_waiting[home_retry_class])
      reserved_bad = 1'b1;
    if (home_retry && |(trk_free & ~ReservedMask) && shared_ready && !(|class_waiting))
      reserved_bad = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reserved_bad_q <= 1'b0;
    else reserved_bad_q <= reserved_bad;
  end

  // ------------------------------------------------------------------
  // Snoops owed at release, and unexpected responses
  // ------------------------------------------------------------------

  logic release_snp_owed;
  logic rsp_unexpected_q;

  always_comb begin
    release_snp_owed = 1'b0;
    for (int a = 0; a < NumCaching; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        for (int r = 0; r < NumRelease; r++) begin
          if (release_valid[r] && snp_owed[a][l] && snp_txn[a][l] == txn_t'(trk_htxn(release_trk[r])))
            release_snp_owed = 1'b1;
        end
        if (evict_release_valid && snp_owed[a][l] && snp_txn[a][l] == txn_t'(evict_htxn(
                evict_release_idx
            )))
          release_snp_owed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_unexpected_q <= 1'b0;
    end else begin
      rsp_unexpected_q <= 1'b0;
      for (int k = 0; k < NumErrSrc; k++) begin
        if (err_valid[k] && err[k].code == ErrRspUnexpected) rsp_unexpected_q <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Filter image of the set that holds both lines: the queued write, else
  // the write at the bank request register, else the RAM row
  // ------------------------------------------------------------------

  sf_set_t set_word;
  logic [NumAgents-1:0][NumLines-1:0] recorded;
  logic [NumAgents-1:0][NumLines-1:0] recorded_owner;

  // Take the newest queued image, because a lookup that read the queue can
  // leave two images of the set there
  logic [WqSlots-1:0] wq_older[WqSlots];
  for (genvar i = 0; i < WqSlots; i++) begin : g_wq_older
    assign wq_older[i] = u_slice.u_sf_pipe.u_wq.older_q[i];
  end

  always_comb begin
    logic [WqSlots-1:0] match;
    logic newer;
    set_word = bank_write ? bank_wdata : ram_word;
    for (int i = 0; i < WqSlots; i++) match[i] = wq_valid[i] && wq_set[i] == SetW'(Line0);
    for (int i = 0; i < WqSlots; i++) begin
      newer = 1'b0;
      for (int j = 0; j < WqSlots; j++) if (match[j] && wq_older[j][i]) newer = 1'b1;
      if (match[i] && !newer) set_word = wq_word[i];
    end
  end

  always_comb begin
    sf_entry_t entry;
    line_t addr;
    agent_mask_t sharers;
    recorded = '0;
    recorded_owner = '0;
    for (int l = 0; l < NumLines; l++) begin
      addr = l == 0 ? Line0 : Line1;
      for (int way = 0; way < SfWays; way++) begin
        entry   = set_word.ways[way].entry;
        sharers = shr_mask(entry.sharers);
        if (entry.state != SfI && entry.tag == addr[LineW-1:SetW]) begin
          for (int a = 0; a < NumCaching; a++) begin
            if ((entry.state == SfE || entry.state == SfO) && int'(entry.owner) == a) begin
              recorded[a][l] = 1'b1;
              recorded_owner[a][l] = 1'b1;
            end
            if ((entry.state == SfS || entry.state == SfO) && sharers[a]) recorded[a][l] = 1'b1;
          end
        end
      end
    end
  end

  function automatic logic owned(input cstate_e state);
    return state == CsE || state == CsM || state == CsO;
  endfunction

  logic filter_miss;
  logic filter_owner;
  logic swmr_bad;

  always_comb begin
    logic holds;
    logic owns;
    filter_miss  = 1'b0;
    filter_owner = 1'b0;
    swmr_bad     = 1'b0;
    for (int l = 0; l < NumLines; l++) begin
      for (int a = 0; a < NumCaching; a++) begin
        holds = cache[a][l] != CsI || (wb_held[a][l] && wb_state[a][l] != CsI);
        owns  = owned(cache[a][l]) || (wb_held[a][l] && owned(wb_state[a][l]));
        if (!line_busy[l] && !line_evicting[l] && holds && !recorded[a][l]) filter_miss = 1'b1;
        if (!line_busy[l] && !line_evicting[l] && owns && !recorded_owner[a][l])
          filter_owner = 1'b1;
        for (int other = 0; other < NumCaching; other++) begin
          if (a != other && (cache[a][l] == CsE || cache[a][l] == CsM) && cache[other][l] != CsI)
            swmr_bad = 1'b1;
          if (a != other && owned(cache[a][l]) && owned(cache[other][l])) swmr_bad = 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Time waiting for an answer
  // ------------------------------------------------------------------

  logic [NumAgents-1:0][NumLines-1:0][CountW-1:0] wait_count_q;
  logic late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
    end else begin
      for (int a = 0; a < NumAgents; a++) begin
        for (int l = 0; l < NumLines; l++) begin
          if (!wait_answer[a][l] || answer[a][l]) wait_count_q[a][l] <= '0;
          else if (int'(wait_count_q[a][l]) <= CompleteBound)
            wait_count_q[a][l] <= wait_count_q[a][l] + 1'b1;
        end
      end
    end
  end

  // Count each tracker's age from allocation to release
  logic [NumTrk-1:0][CountW-1:0] trk_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_age_q <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        if (!trk_active_q[t] || trk_released[t]) trk_age_q[t] <= '0;
        else if (int'(trk_age_q[t]) <= CompleteBound) trk_age_q[t] <= trk_age_q[t] + 1'b1;
      end
    end
  end

  always_comb begin
    late = 1'b0;
    for (int a = 0; a < NumAgents; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        if (int'(wait_count_q[a][l]) >= CompleteBound) late = 1'b1;
      end
    end
    for (int t = 0; t < NumTrk; t++) begin
      if (int'(trk_age_q[t]) >= CompleteBound) late = 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Checks, one group per property
  // ------------------------------------------------------------------

  logic ok_tracker;
  logic ok_credit;
  logic ok_grant;
  logic ok_snoop;
  logic ok_filter;
  logic ok_complete;
  logic ok_conform;
  logic ok_apb;

  assign ok_tracker = !trk_overlap && !dec_idle_q;
  assign ok_credit = send_no_credit_q == '0 && credit_sum_bad == '0 && !req_in_sum_bad &&
                     rsp_in_sum_bad == '0 && !dat_in_sum_bad;
  assign ok_grant = !viol_retry && !viol_grant && !reserved_bad_q;
  assign ok_snoop = !viol_snp_dup && !viol_snp_ack && !viol_snp_bad && !release_snp_owed &&
                    !rsp_unexpected_q;
  assign ok_filter = !filter_miss && !filter_owner && !swmr_bad;
  assign ok_complete = !late;
  assign ok_conform = !viol_err && !viol_unexpected;
  assign ok_apb = !viol_apb_wait && !viol_apb_slverr && !viol_apb_data;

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
`ifdef SHN_FP_TRACKER
      p_tracker : assert (ok_tracker);
`endif
`ifdef SHN_FP_CREDIT
      p_credit : assert (ok_credit);
`endif
`ifdef SHN_FP_GRANT
      p_grant : assert (ok_grant);
`endif
`ifdef SHN_FP_SNOOP
      p_snoop : assert (ok_snoop);
      c_snoop : cover (snp_valid || snp_owed != '0);
`endif
`ifdef SHN_FP_FILTER
      p_filter : assert (ok_filter);
`endif
`ifdef SHN_FP_COMPLETE
      p_complete : assert (ok_complete);
`endif
`ifdef SHN_FP_CONFORM
      p_conform : assert (ok_conform);
`endif
`ifdef SHN_FP_APB
      p_apb : assert (ok_apb);
`endif
`ifdef SHN_FORMAL_EXT
      c_ext_atomic : cover (atomic_lookup_q);
      c_ext_flush : cover (flush_done);
      c_ext_offboard : cover (offb_started);
      c_ext_atomic_end : cover (atomic_done);
      c_ext_offboard_end : cover (offb_done);
`endif
    end
  end

`endif

endmodule
