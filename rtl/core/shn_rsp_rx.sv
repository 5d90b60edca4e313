// Inbound response and data receive
module shn_rsp_rx
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // RSP lanes and DAT link
    input  logic      [ RspInLanes-1:0] rsp_valid_i,
    input  rsp_flit_t [ RspInLanes-1:0] rsp_flit_i,
    output logic      [ RspInLanes-1:0] rsp_credit_o,
    input  logic                        dat_valid_i,
    input  dat_flit_t                   dat_flit_i,
    output logic                        dat_credit_o,
    input  logic                        dat_hold_i,
    // new trackers
    input  logic                        alloc_valid_i,
    input  trk_t                        alloc_trk_i,
    input  node_t                       alloc_src_i,
    // what each tracker and job expects
    input  logic      [     NumTrk-1:0] ack_exp_i,
    input  logic      [     NumTrk-1:0] wdata_exp_i,
    input  logic      [     NumTrk-1:0] opnd_exp_i,
    input  logic      [     NumTrk-1:0] snp_exp_trk_i,
    input  logic      [   NumEvict-1:0] snp_exp_evict_i,
    // dispatch
    output logic      [ RspInLanes-1:0] compack_valid_o,
    output trk_t      [ RspInLanes-1:0] compack_trk_o,
    output logic                        wdata_valid_o,
    output trk_t                        wdata_trk_o,
    output logic      [SnpRspPorts-1:0] snp_rsp_valid_o,
    output snp_rsp_t  [SnpRspPorts-1:0] snp_rsp_o,
    output logic                        buf_wr_valid_o,
    output buf_wr_t                     buf_wr_o,
    output logic                        opnd_wr_valid_o,
    // control
    input  logic                        init_busy_i,
    output logic      [SnpRspPorts-1:0] err_valid_o,
    output err_evt_t  [SnpRspPorts-1:0] err_o
);

  `include "shn_assert.svh"

  localparam int RspCountW = $clog2(RspInDepth + 1);
  localparam int DatCountW = $clog2(DatInDepth + 1);

  typedef logic [RspCountW-1:0] rsp_count_t;
  typedef logic [DatCountW-1:0] dat_count_t;

  // snoop response and error port of each head
  localparam int PortDat = 0;
  localparam int PortLane0 = 1;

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
  // Input registers
  // ------------------------------------------------------------------

  // Register every flit before it is classified. Each head leaves in the
  // cycle it is seen, so the input register is the whole receive buffer and
  // never holds more than one flit. The depth advertised as credits covers
  // the credit loop of the link, not storage. The flit registers load in
  // every cycle, so the valid inputs reach one flop each.
  logic [RspInLanes-1:0] rsp_valid_q;
  rsp_flit_t [RspInLanes-1:0] rsp_flit_q;
  logic dat_valid_q;
  dat_flit_t dat_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      dat_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_i;
      dat_valid_q <= dat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_flit_q <= rsp_flit_i;
    dat_flit_q <= dat_flit_i;
  end

  // head of each link
  logic [RspInLanes-1:0] rsp_pop;
  logic [RspInLanes-1:0] rsp_empty;
  rsp_count_t [RspInLanes-1:0] rsp_count;
  rsp_flit_t [RspInLanes-1:0] rsp_head;
  logic dat_pop;
  logic dat_empty;
  dat_count_t dat_count;
  dat_flit_t dat_head;

  for (genvar lane = 0; lane < RspInLanes; lane++) begin : g_lane
    assign rsp_count[lane] = rsp_count_t'(rsp_valid_q[lane]);
  end

  assign rsp_head  = rsp_flit_q;
  assign rsp_empty = ~rsp_valid_q;
  assign rsp_pop   = rsp_valid_q;
  assign dat_head  = dat_flit_q;
  assign dat_empty = !dat_valid_q;
  assign dat_pop   = dat_valid_q;
  assign dat_count = dat_count_t'(dat_valid_q);

  // ------------------------------------------------------------------
  // Link credits
  // ------------------------------------------------------------------

  // Advertise each whole buffer, one credit a cycle, once the filter sweep
  // has ended, and then one credit for every flit taken out.
  logic started_q;
  logic start;
  rsp_count_t [RspInLanes-1:0] rsp_owed_q;
  rsp_count_t [RspInLanes-1:0] rsp_owed_d;
  dat_count_t dat_owed_q;
  dat_count_t dat_owed_d;
  logic [RspInLanes-1:0] rsp_credit_q;
  logic dat_credit_q;
  logic dat_send;

  assign start = !started_q && !init_busy_i;

  // Keep DAT credits in the owed count while a data buffer write waits.
  // The agents then run out of credits and leave the buffer an idle cycle.
  assign dat_send = dat_owed_q != '0 && !dat_hold_i;

  always_comb begin
    for (int lane = 0; lane < RspInLanes; lane++) begin
      rsp_owed_d[lane] = rsp_owed_q[lane];
      if (start) rsp_owed_d[lane] = rsp_count_t'(RspInDepth);
      if (rsp_pop[lane]) rsp_owed_d[lane] = rsp_owed_d[lane] + 1'b1;
      if (rsp_owed_q[lane] != '0) rsp_owed_d[lane] = rsp_owed_d[lane] - 1'b1;
    end

    dat_owed_d = dat_owed_q;
    if (start) dat_owed_d = dat_count_t'(DatInDepth);
    if (dat_pop) dat_owed_d = dat_owed_d + 1'b1;
    if (dat_send) dat_owed_d = dat_owed_d - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q    <= 1'b0;
      rsp_owed_q   <= '0;
      dat_owed_q   <= '0;
      rsp_credit_q <= '0;
      dat_credit_q <= 1'b0;
    end else begin
      if (start) started_q <= 1'b1;
      rsp_owed_q <= rsp_owed_d;
      dat_owed_q <= dat_owed_d;
      for (int lane = 0; lane < RspInLanes; lane++) begin
        rsp_credit_q[lane] <= rsp_owed_q[lane] != '0;
      end
      dat_credit_q <= dat_send;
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

  logic [RspInLanes-1:0] rsp_ack_match;
  logic [RspInLanes-1:0] rsp_is_ack;
  logic [RspInLanes-1:0] rsp_is_snp;
  logic [RspInLanes-1:0] rsp_bad;
  logic dat_is_wdata;
  logic dat_is_opnd;
  logic dat_is_snp;
  logic dat_bad;

  always_comb begin
    for (int lane = 0; lane < RspInLanes; lane++) begin
      rsp_ack_match[lane] = 1'b0;
      rsp_is_snp[lane] = 1'b0;
      if (!rsp_empty[lane]) begin
        case (rsp_head[lane].op)
          RspCompAck: begin
            rsp_ack_match[lane] = trk_txn_ok(rsp_head[lane].txn) &&
                ack_exp_i[trk_t'(rsp_head[lane].txn)] &&
                requester_q[trk_t'(rsp_head[lane].txn)] == rsp_head[lane].src;
          end
          RspSnpResp: begin
            rsp_is_snp[lane] = htxn_txn_ok(rsp_head[lane].txn) &&
                snp_expected(rsp_head[lane].txn, snp_exp_trk_i, snp_exp_evict_i);
          end
          default: ;
        endcase
      end
    end
  end

  // Keep lane 0 when both lanes ack one tracker, because the tracker owes
  // one CompAck and the second would complete nothing.
  always_comb begin
    rsp_is_ack = rsp_ack_match;
    for (int lane = 1; lane < RspInLanes; lane++) begin
      for (int lower = 0; lower < lane; lower++) begin
        if (rsp_ack_match[lower] && rsp_head[lower].txn == rsp_head[lane].txn) begin
          rsp_is_ack[lane] = 1'b0;
        end
      end
    end
    rsp_bad = ~rsp_empty & ~rsp_is_ack & ~rsp_is_snp;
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

  // Every head has its own snoop response port and error port, so the
  // heads never wait for each other. The snoop unit resolves responses
  // that name one entry in the same cycle.
  logic [SnpRspPorts-1:0] snp_valid_d;
  snp_rsp_t [SnpRspPorts-1:0] snp_d;
  logic [SnpRspPorts-1:0] err_valid_d;
  err_evt_t [SnpRspPorts-1:0] err_d;

  logic [SnpRspPorts-1:0] snp_rsp_valid_q;
  snp_rsp_t [SnpRspPorts-1:0] snp_rsp_q;
  logic buf_wr_valid_q;
  logic opnd_wr_valid_q;
  buf_wr_t buf_wr_q;
  logic [SnpRspPorts-1:0] err_valid_q;
  err_evt_t [SnpRspPorts-1:0] err_q;

  always_comb begin
    // DAT head on port 0
    snp_valid_d[PortDat] = dat_is_snp;
    snp_d[PortDat] = '0;
    snp_d[PortDat].htxn = htxn_t'(dat_head.hdr.txn);
    snp_d[PortDat].src = dat_head.hdr.src;
    snp_d[PortDat].state = dat_head.hdr.state;
    snp_d[PortDat].data = 1'b1;
    snp_d[PortDat].dirty = dat_head.hdr.dirty;

    err_valid_d[PortDat] = dat_bad;
    err_d[PortDat] = '0;
    err_d[PortDat].code = ErrRspUnexpected;
    err_d[PortDat].info[7:0] = 8'(dat_head.hdr.txn);
    err_d[PortDat].info[15:8] = 8'(dat_head.hdr.src);
    err_d[PortDat].info[18:16] = 3'(dat_head.hdr.op);
    err_d[PortDat].info[19] = 1'b1;

    // RSP lanes on the ports after it
    for (int lane = 0; lane < RspInLanes; lane++) begin
      snp_valid_d[PortLane0+lane] = rsp_is_snp[lane];
      snp_d[PortLane0+lane] = '0;
      snp_d[PortLane0+lane].htxn = htxn_t'(rsp_head[lane].txn);
      snp_d[PortLane0+lane].src = rsp_head[lane].src;
      snp_d[PortLane0+lane].state = rsp_head[lane].state;
      snp_d[PortLane0+lane].fwd = rsp_head[lane].fwd;

      err_valid_d[PortLane0+lane] = rsp_bad[lane];
      err_d[PortLane0+lane] = '0;
      err_d[PortLane0+lane].code = ErrRspUnexpected;
      err_d[PortLane0+lane].info[7:0] = 8'(rsp_head[lane].txn);
      err_d[PortLane0+lane].info[15:8] = 8'(rsp_head[lane].src);
      err_d[PortLane0+lane].info[18:16] = 3'(rsp_head[lane].op);
      err_d[PortLane0+lane].info[20] = lane[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_valid_q   <= 1'b0;
      snp_rsp_valid_q <= '0;
      buf_wr_valid_q  <= 1'b0;
      opnd_wr_valid_q <= 1'b0;
      err_valid_q     <= '0;
    end else begin
      // requester data
      wdata_valid_q <= dat_is_wdata;

      // snoop responses, one port per head
      snp_rsp_valid_q <= snp_valid_d;

      // slot writes come from the DAT channel alone
      buf_wr_valid_q <= (dat_is_wdata && !dat_is_opnd) || dat_is_snp;
      opnd_wr_valid_q <= dat_is_opnd;

      // drops, one event port per head
      err_valid_q <= err_valid_d;
    end
  end

  // Load every payload in every cycle, because each is read only in the
  // cycle after a take and an enable on 600 flops costs as much as the flops.
  always_ff @(posedge clk_i) begin
    wdata_trk_q <= trk_t'(dat_head.hdr.txn);
    snp_rsp_q   <= snp_d;
    err_q       <= err_d;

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
  always_comb begin
    unused_rsp_fields = 1'b0;
    for (int lane = 0; lane < RspInLanes; lane++) begin
      unused_rsp_fields ^= ^{rsp_head[lane].tgt, rsp_head[lane].dbid, rsp_head[lane].err,
                             rsp_head[lane].qos};
    end
  end

  for (genvar lane = 0; lane < RspInLanes; lane++) begin : g_compack
    assign compack_valid_o[lane] = rsp_is_ack[lane];
    assign compack_trk_o[lane]   = trk_t'(rsp_head[lane].txn);
  end

  assign wdata_valid_o   = wdata_valid_q;
  assign wdata_trk_o     = wdata_trk_q;
  assign snp_rsp_valid_o = snp_rsp_valid_q;
  assign snp_rsp_o       = snp_rsp_q;
  assign buf_wr_valid_o  = buf_wr_valid_q;
  assign buf_wr_o        = buf_wr_q;
  assign opnd_wr_valid_o = opnd_wr_valid_q;
  assign err_valid_o     = err_valid_q;
  assign err_o           = err_q;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  // A flit needs a credit that the sender still holds.
  for (genvar lane = 0; lane < RspInLanes; lane++) begin : g_lane_check
    `SHN_ASSERT(rsp_credit_held_a,
                rsp_valid_i[lane] |-> started_q && int'(rsp_count[lane]) + int'(rsp_owed_q[lane]) + int'(rsp_credit_q[lane]) < RspInDepth)
  end
  `SHN_ASSERT(
      dat_credit_held_a,
      dat_valid_i |-> started_q && int'(dat_count) + int'(dat_owed_q) + int'(dat_credit_q) < DatInDepth)
  `SHN_ASSERT(dat_hold_credit_a, dat_hold_i |=> !dat_credit_o)
  `SHN_ASSERT(one_data_dest_a, !(buf_wr_valid_o && opnd_wr_valid_o))
  `SHN_ASSERT(one_use_per_head_a, (snp_valid_d & err_valid_d) == '0)
  `SHN_ASSERT(one_compack_per_trk_a,
              !(compack_valid_o[0] && compack_valid_o[1] && compack_trk_o[0] == compack_trk_o[1]))
  `SHN_ASSERT_KNOWN(dat_hold_known_a, dat_hold_i)
  `SHN_ASSERT_KNOWN(valid_known_a, {rsp_credit_o, dat_credit_o, compack_valid_o, wdata_valid_o,
                                    snp_rsp_valid_o, buf_wr_valid_o, opnd_wr_valid_o, err_valid_o})
  `SHN_ASSERT_KNOWN(buf_wr_known_a, buf_wr_valid_o ? buf_wr_o.slot : '0)

endmodule
