// Inbound response and data receive
module shn_rsp_rx
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // RSP and DAT links
    input  logic                     rsp_valid_i,
    input  rsp_flit_t                rsp_flit_i,
    output logic                     rsp_credit_o,
    input  logic                     dat_valid_i,
    input  dat_flit_t                dat_flit_i,
    output logic                     dat_credit_o,
    // new trackers
    input  logic                     alloc_valid_i,
    input  trk_t                     alloc_trk_i,
    input  node_t                    alloc_src_i,
    // what each tracker and job expects
    input  logic      [  NumTrk-1:0] ack_exp_i,
    input  logic      [  NumTrk-1:0] wdata_exp_i,
    input  logic      [  NumTrk-1:0] opnd_exp_i,
    input  logic      [  NumTrk-1:0] snp_exp_trk_i,
    input  logic      [NumEvict-1:0] snp_exp_evict_i,
    // dispatch
    output logic                     compack_valid_o,
    output trk_t                     compack_trk_o,
    output logic                     wdata_valid_o,
    output trk_t                     wdata_trk_o,
    output logic                     snp_rsp_valid_o,
    output snp_rsp_t                 snp_rsp_o,
    output logic                     buf_wr_valid_o,
    output buf_wr_t                  buf_wr_o,
    output logic                     opnd_wr_valid_o,
    // control
    input  logic                     init_busy_i,
    output logic                     err_valid_o,
    output err_evt_t                 err_o
);

  `include "shn_assert.svh"

  localparam int RspCountW = $clog2(RspInDepth + 1);
  localparam int DatCountW = $clog2(DatInDepth + 1);

  typedef logic [RspCountW-1:0] rsp_count_t;
  typedef logic [DatCountW-1:0] dat_count_t;

  // tracker named by the txn field of a CompAck or WriteData
  function automatic logic trk_txn_ok(input txn_t txn);
    return int'(txn) < NumTrk;
  endfunction

  // tracker or eviction entry named by the txn field of a snoop response
  function automatic logic htxn_txn_ok(input txn_t txn);
    logic [TxnW-1:0] upper;
    if (txn[HtxnW-1]) begin
      upper = txn >> EvictW;
      upper[HtxnW-1-EvictW] = 1'b0;
      return upper == '0;
    end
    return int'(txn) < NumTrk;
  endfunction

  function automatic logic snp_expected(input txn_t txn, input logic [NumTrk-1:0] exp_trk,
                                        input logic [NumEvict-1:0] exp_evict);
    if (txn[HtxnW-1]) return exp_evict[evict_t'(txn)];
    return exp_trk[trk_t'(txn)];
  endfunction

  function automatic slot_t htxn_slot(input txn_t txn);
    if (txn[HtxnW-1]) return evict_slot(evict_t'(txn));
    return trk_slot(trk_t'(txn));
  endfunction

  // ------------------------------------------------------------------
  // Receive buffers
  // ------------------------------------------------------------------

  logic rsp_pop;
  logic rsp_empty;
  logic rsp_full;
  rsp_count_t rsp_count;
  rsp_flit_t rsp_head;
  logic dat_pop;
  logic dat_empty;
  logic dat_full;
  dat_count_t dat_count;
  dat_flit_t dat_head;

  // Keep the RSP buffer in a register file although it is below the usual
  // size, because its 444 flops took 2,247 cells with the read mux.
  shn_fifo #(
      .T          (rsp_flit_t),
      .Depth      (RspInDepth),
      .MaxFlopBits(0)
  ) u_rsp_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rsp_valid_i),
      .data_i (rsp_flit_i),
      .pop_i  (rsp_pop),
      .data_o (rsp_head),
      .empty_o(rsp_empty),
      .full_o (rsp_full),
      .count_o(rsp_count)
  );

  shn_fifo #(
      .T    (dat_flit_t),
      .Depth(DatInDepth)
  ) u_dat_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dat_valid_i),
      .data_i (dat_flit_i),
      .pop_i  (dat_pop),
      .data_o (dat_head),
      .empty_o(dat_empty),
      .full_o (dat_full),
      .count_o(dat_count)
  );

  // ------------------------------------------------------------------
  // Link credits
  // ------------------------------------------------------------------

  // Advertise the whole buffer, one credit a cycle, once the filter sweep
  // has ended, and then one credit for every flit taken out.
  logic started_q;
  logic start;
  rsp_count_t rsp_owed_q;
  rsp_count_t rsp_owed_d;
  dat_count_t dat_owed_q;
  dat_count_t dat_owed_d;
  logic rsp_credit_q;
  logic dat_credit_q;

  assign start = !started_q && !init_busy_i;

  always_comb begin
    rsp_owed_d = rsp_owed_q;
    dat_owed_d = dat_owed_q;
    if (start) begin
      rsp_owed_d = rsp_count_t'(RspInDepth);
      dat_owed_d = dat_count_t'(DatInDepth);
    end
    if (rsp_pop) rsp_owed_d = rsp_owed_d + 1'b1;
    if (dat_pop) dat_owed_d = dat_owed_d + 1'b1;
    if (rsp_owed_q != '0) rsp_owed_d = rsp_owed_d - 1'b1;
    if (dat_owed_q != '0) dat_owed_d = dat_owed_d - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q    <= 1'b0;
      rsp_owed_q   <= '0;
      dat_owed_q   <= '0;
      rsp_credit_q <= 1'b0;
      dat_credit_q <= 1'b0;
    end else begin
      if (start) started_q <= 1'b1;
      rsp_owed_q   <= rsp_owed_d;
      dat_owed_q   <= dat_owed_d;
      rsp_credit_q <= rsp_owed_q != '0;
      dat_credit_q <= dat_owed_q != '0;
    end
  end

  assign rsp_credit_o = rsp_credit_q;
  assign dat_credit_o = dat_credit_q;

  // ------------------------------------------------------------------
  // Requester of each tracker
  // ------------------------------------------------------------------

  // Keep the requester in flops, because a CompAck is matched in the cycle
  // it reaches the buffer head, and a register file would need its address
  // a cycle earlier.
  node_t [NumTrk-1:0] requester_q;

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) requester_q[alloc_trk_i] <= alloc_src_i;
  end

  // ------------------------------------------------------------------
  // Classify the buffer heads
  // ------------------------------------------------------------------

  // Drop a second WriteData for a tracker whose first one is still in the
  // output register, because its expectation bit clears only in the next
  // cycle. A CompAck leaves straight from the buffer head, and the tracker
  // clears its expectation in that cycle.
  logic wdata_valid_q;
  trk_t wdata_trk_q;

  logic rsp_is_ack;
  logic rsp_is_snp;
  logic rsp_bad;
  logic dat_is_wdata;
  logic dat_is_opnd;
  logic dat_is_snp;
  logic dat_bad;

  always_comb begin
    rsp_is_ack = 1'b0;
    rsp_is_snp = 1'b0;
    if (!rsp_empty) begin
      case (rsp_head.op)
        RspCompAck: begin
          rsp_is_ack = trk_txn_ok(rsp_head.txn) && ack_exp_i[trk_t'(rsp_head.txn)] &&
              requester_q[trk_t'(rsp_head.txn)] == rsp_head.src;
        end
        RspSnpResp: begin
          rsp_is_snp = htxn_txn_ok(rsp_head.txn) &&
              snp_expected(rsp_head.txn, snp_exp_trk_i, snp_exp_evict_i);
        end
        default: ;
      endcase
    end
    rsp_bad = !rsp_empty && !rsp_is_ack && !rsp_is_snp;
  end

  always_comb begin
    dat_is_wdata = 1'b0;
    dat_is_snp   = 1'b0;
    if (!dat_empty) begin
      case (dat_head.hdr.op)
        DatWriteData: begin
          dat_is_wdata = trk_txn_ok(dat_head.hdr.txn) && wdata_exp_i[trk_t'(dat_head.hdr.txn)] &&
              requester_q[trk_t'(dat_head.hdr.txn)] == dat_head.hdr.src &&
              !(wdata_valid_q && wdata_trk_q == trk_t'(dat_head.hdr.txn));
        end
        DatSnpRespData: begin
          dat_is_snp = htxn_txn_ok(dat_head.hdr.txn) &&
              snp_expected(dat_head.hdr.txn, snp_exp_trk_i, snp_exp_evict_i);
        end
        default: ;
      endcase
    end
    dat_bad = !dat_empty && !dat_is_wdata && !dat_is_snp;
    // an Atomic's operands go to the atomic unit, never to the slot
    dat_is_opnd = dat_is_wdata && opnd_exp_i[trk_t'(dat_head.hdr.txn)];
  end

  // ------------------------------------------------------------------
  // Dispatch
  // ------------------------------------------------------------------

  // The snoop response port and the error port take one flit a cycle. When
  // both heads want the same port, the channels take turns, so no head
  // waits more than one cycle.
  logic dat_first_q;
  logic clash;
  logic rsp_go;
  logic dat_go;

  assign clash   = (rsp_is_snp && dat_is_snp) || (rsp_bad && dat_bad);
  assign rsp_go  = !rsp_empty && !(clash && dat_first_q);
  assign dat_go  = !dat_empty && !(clash && !dat_first_q);

  assign rsp_pop = rsp_go;
  assign dat_pop = dat_go;

  logic snp_rsp_valid_q;
  snp_rsp_t snp_rsp_q;
  logic buf_wr_valid_q;
  logic opnd_wr_valid_q;
  buf_wr_t buf_wr_q;
  logic err_valid_q;
  err_evt_t err_q;
  snp_rsp_t rsp_snp;
  snp_rsp_t dat_snp;
  err_evt_t rsp_err;
  err_evt_t dat_err;

  always_comb begin
    rsp_snp = '0;
    rsp_snp.htxn = htxn_t'(rsp_head.txn);
    rsp_snp.src = rsp_head.src;
    rsp_snp.state = rsp_head.state;
    rsp_snp.fwd = rsp_head.fwd;

    dat_snp = '0;
    dat_snp.htxn = htxn_t'(dat_head.hdr.txn);
    dat_snp.src = dat_head.hdr.src;
    dat_snp.state = dat_head.hdr.state;
    dat_snp.data = 1'b1;
    dat_snp.dirty = dat_head.hdr.dirty;

    rsp_err = '0;
    rsp_err.code = ErrRspUnexpected;
    rsp_err.info[7:0] = 8'(rsp_head.txn);
    rsp_err.info[15:8] = 8'(rsp_head.src);
    rsp_err.info[18:16] = 3'(rsp_head.op);

    dat_err = '0;
    dat_err.code = ErrRspUnexpected;
    dat_err.info[7:0] = 8'(dat_head.hdr.txn);
    dat_err.info[15:8] = 8'(dat_head.hdr.src);
    dat_err.info[18:16] = 3'(dat_head.hdr.op);
    dat_err.info[19] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_first_q     <= 1'b0;
      wdata_valid_q   <= 1'b0;
      wdata_trk_q     <= '0;
      snp_rsp_valid_q <= 1'b0;
      snp_rsp_q       <= '0;
      buf_wr_valid_q  <= 1'b0;
      opnd_wr_valid_q <= 1'b0;
      err_valid_q     <= 1'b0;
      err_q           <= '0;
    end else begin
      if (clash) dat_first_q <= !dat_first_q;

      // requester data
      wdata_valid_q <= dat_go && dat_is_wdata;
      if (dat_go && dat_is_wdata) wdata_trk_q <= trk_t'(dat_head.hdr.txn);

      // snoop responses, one a cycle
      snp_rsp_valid_q <= (rsp_go && rsp_is_snp) || (dat_go && dat_is_snp);
      if (dat_go && dat_is_snp) snp_rsp_q <= dat_snp;
      else if (rsp_go && rsp_is_snp) snp_rsp_q <= rsp_snp;

      // slot writes come from the DAT channel alone
      buf_wr_valid_q <= dat_go && ((dat_is_wdata && !dat_is_opnd) || dat_is_snp);
      opnd_wr_valid_q <= dat_go && dat_is_opnd;

      // drops, one logged a cycle
      err_valid_q <= (rsp_go && rsp_bad) || (dat_go && dat_bad);
      if (dat_go && dat_bad) err_q <= dat_err;
      else if (rsp_go && rsp_bad) err_q <= rsp_err;
    end
  end

  // Load the slot write in every cycle, because it is read only in the
  // cycle after a take and an enable on 600 flops costs as much as the flops.
  always_ff @(posedge clk_i) begin
    buf_wr_q.slot <= dat_is_wdata ? trk_slot(
        trk_t'(dat_head.hdr.txn)
    ) : htxn_slot(
        dat_head.hdr.txn
    );
    buf_wr_q.fill <= !dat_is_wdata;
    buf_wr_q.be <= dat_is_wdata ? dat_head.be : '1;
    buf_wr_q.data <= dat_head.data;
  end

  // routing and flow-control fields that the home does not check
  logic unused_rsp_fields;
  assign unused_rsp_fields = ^{rsp_head.tgt, rsp_head.dbid, rsp_head.err, rsp_head.qos};

  assign compack_valid_o   = rsp_go && rsp_is_ack;
  assign compack_trk_o     = trk_t'(rsp_head.txn);
  assign wdata_valid_o     = wdata_valid_q;
  assign wdata_trk_o       = wdata_trk_q;
  assign snp_rsp_valid_o   = snp_rsp_valid_q;
  assign snp_rsp_o         = snp_rsp_q;
  assign buf_wr_valid_o    = buf_wr_valid_q;
  assign buf_wr_o          = buf_wr_q;
  assign opnd_wr_valid_o   = opnd_wr_valid_q;
  assign err_valid_o       = err_valid_q;
  assign err_o             = err_q;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  // A flit needs a credit that the sender still holds.
  `SHN_ASSERT(
      rsp_credit_held_a,
      rsp_valid_i |-> started_q && int'(rsp_count) + int'(rsp_owed_q) + int'(rsp_credit_q) < RspInDepth)
  `SHN_ASSERT(
      dat_credit_held_a,
      dat_valid_i |-> started_q && int'(dat_count) + int'(dat_owed_q) + int'(dat_credit_q) < DatInDepth)
  `SHN_ASSERT(rsp_no_overflow_a, !(rsp_valid_i && rsp_full && !rsp_pop))
  `SHN_ASSERT(dat_no_overflow_a, !(dat_valid_i && dat_full && !dat_pop))
  `SHN_ASSERT(one_data_dest_a, !(buf_wr_valid_o && opnd_wr_valid_o))
  `SHN_ASSERT(one_snp_rsp_a, !(rsp_go && rsp_is_snp && dat_go && dat_is_snp))
  `SHN_ASSERT(one_err_a, !(rsp_go && rsp_bad && dat_go && dat_bad))
  `SHN_ASSERT(head_moves_a, !rsp_empty || !dat_empty |-> rsp_go || dat_go)
  `SHN_ASSERT_KNOWN(valid_known_a, {rsp_credit_o, dat_credit_o, compack_valid_o, wdata_valid_o,
                                    snp_rsp_valid_o, buf_wr_valid_o, opnd_wr_valid_o, err_valid_o})
  `SHN_ASSERT_KNOWN(buf_wr_known_a, buf_wr_valid_o ? buf_wr_o.slot : '0)

endmodule
