// Abstract fabric agents
module shn_formal_agents
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter line_t Line0 = line_t'(4),
    parameter line_t Line1 = line_t'(8),
    parameter int OutDepth = 2,
    parameter int MaxHold = 2,
    parameter bit Extended = 1'b0,
    localparam int NumAgents = NumCaching + 1,
    localparam int NumLines = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices
    input logic        req_try_i,
    input logic  [1:0] req_agent_i,
    input logic        req_line_i,
    input logic  [2:0] req_kind_i,
    input logic        req_qos_i,
    input logic        req_atomic_i,
    input logic  [2:0] atomic_op_i,
    input logic        atomic_size_i,
    input logic  [3:0] atomic_slot_i,
    input logic        drop_try_i,
    input logic        drop_agent_i,
    input logic        drop_line_i,
    input logic        store_try_i,
    input logic  [RspInLanes-1:0]       rsp_hold_i,
    input logic  [RspInLanes-1:0][ 2:0] rsp_start_i,
    input logic        dat_hold_i,
    input logic  [3:0] dat_start_i,
    input logic  [2:0] credit_hold_i,
    input data_t       data_i,

    // agents whose requests the home may refuse, and agents held back
    input logic [NumCaching-1:0] barred_i,
    input logic [NumCaching-1:0] pause_i,

    // agent to home
    output logic      req_valid_o,
    output req_flit_t req_flit_o,
    input  logic      req_credit_i,
    output logic      [RspInLanes-1:0] rsp_valid_o,
    output rsp_flit_t [RspInLanes-1:0] rsp_flit_o,
    input  logic      [RspInLanes-1:0] rsp_credit_i,
    output logic      dat_valid_o,
    output dat_flit_t dat_flit_o,
    input  logic      dat_credit_i,

    // home to agent
    input  logic      snp_valid_i,
    input  snp_flit_t snp_flit_i,
    output logic      snp_credit_o,
    input  logic      rsp_valid_i,
    input  rsp_flit_t rsp_flit_i,
    output logic      rsp_credit_o,
    input  logic      dat_valid_i,
    input  dat_flit_t dat_flit_i,
    output logic      dat_credit_o,

    // observed state
    output cstate_e [NumAgents-1:0][NumLines-1:0] cache_o,
    output logic    [NumAgents-1:0][NumLines-1:0] wb_held_o,
    output cstate_e [NumAgents-1:0][NumLines-1:0] wb_state_o,
    output logic    [NumAgents-1:0][NumLines-1:0] wait_answer_o,
    output logic    [NumAgents-1:0][NumLines-1:0] ack_owed_o,
    output logic    [NumAgents-1:0][NumLines-1:0] snp_owed_o,
    output txn_t    [NumAgents-1:0][NumLines-1:0] snp_txn_o,
    output logic    [NumAgents-1:0][NumLines-1:0] answer_o,
    output logic    [NumAgents-1:0]               idle_o,
    output logic                                  atomic_done_o,
    output logic    [          4:0]               in_credit_req_o,
    output logic    [RspInLanes-1:0][         4:0] in_credit_rsp_o,
    output logic    [          4:0]               in_credit_dat_o,
    output logic    [          2:0][         3:0] out_owed_o,
    output logic    [          2:0][         3:0] out_init_o,
    output logic                                  viol_retry_o,
    output logic                                  viol_grant_o,
    output logic                                  viol_err_o,
    output logic                                  viol_unexpected_o,
    output logic                                  viol_snp_dup_o,
    output logic                                  viol_snp_ack_o,
    output logic                                  viol_snp_bad_o
);

  localparam int ChSnp = 0;
  localparam int ChRsp = 1;
  localparam int ChDat = 2;
  localparam int NumHolders = NumCaching * NumLines;

  typedef enum logic [2:0] {
    RqIdle,
    RqSent,
    RqRetried,
    RqGranted,
    RqAck
  } rq_phase_e;

  typedef struct packed {
    rq_phase_e phase;
    req_op_e op;
    logic qos;
    logic resend;
    logic barred;
    atomic_op_e aop;
    logic asize;
    logic [OffsetW-1:0] offset;
    cstate_e wb_state;
    logic data_req;
    logic wdata_owed;
    txn_t dbid;
  } rq_t;

  typedef struct packed {
    logic valid;
    txn_t txn;
    cstate_e state;
    logic fwd;
    logic data;
    logic dirty;
  } snp_slot_t;

  function automatic logic line_index(input line_t addr, output logic index);
    index = addr == Line1;
    return addr == Line0 || addr == Line1;
  endfunction

  function automatic line_t line_addr(input logic index);
    return index ? Line1 : Line0;
  endfunction

  function automatic logic owned(input cstate_e state);
    return state == CsE || state == CsM || state == CsO;
  endfunction

  function automatic logic is_write(input req_op_e op);
    return op == ReqWriteFull || op == ReqWritePartial;
  endfunction

  // requests that take no line and expect DataReq
  function automatic logic sends_data(input req_op_e op);
    return op == ReqWriteBack || is_write(op);
  endfunction

  // Only the extended harness sends atomics, and the default harness must
  // not carry their checks
  function automatic logic is_atomic(input req_op_e op);
    return Extended && op == ReqAtomic;
  endfunction

  // requests that an offboarding agent gets refused
  function automatic logic refused_op(input req_op_e op);
    return op == ReqReadShared || op == ReqReadUnique || op == ReqCleanUnique ||
        op == ReqReadOnce || is_atomic(op);
  endfunction

  // bytes of an atomic operand, the compare value included
  function automatic be_t operand_be(input atomic_op_e aop, input logic asize,
                                     input logic [OffsetW-1:0] offset);
    be_t mask;
    mask = be_t'(asize ? 64'hff : 64'hf) << offset;
    if (aop == AtoCas) mask = mask | (mask << 32) | (mask >> 32);
    return mask;
  endfunction

  // ------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------

  cstate_e [NumAgents-1:0][NumLines-1:0] cache_q;
  cstate_e [NumAgents-1:0][NumLines-1:0] cache_d;
  rq_t [NumAgents-1:0][NumLines-1:0] rq_q;
  rq_t [NumAgents-1:0][NumLines-1:0] rq_d;
  snp_slot_t [NumCaching-1:0][NumLines-1:0] snp_q;
  snp_slot_t [NumCaching-1:0][NumLines-1:0] snp_d;
  logic [4:0] req_credit_q;
  logic [RspInLanes-1:0][4:0] rsp_credit_q;
  logic [4:0] dat_credit_q;
  logic [RspInLanes-1:0][2:0] rsp_wait_q;
  logic [2:0] dat_wait_q;
  logic [2:0][3:0] out_owed_q;
  logic [2:0][3:0] out_init_q;
  logic [2:0][2:0] out_wait_q;

  logic viol_retry;
  logic viol_grant;
  logic viol_err;
  logic viol_unexpected;
  logic viol_snp_dup;
  logic viol_snp_ack;
  logic viol_snp_bad;
  logic atomic_done;

  // ------------------------------------------------------------------
  // Request choice: a granted resend goes first
  // ------------------------------------------------------------------

  logic resend_found;
  logic [1:0] resend_agent;
  logic resend_line;
  logic new_legal;
  req_op_e new_op;
  atomic_op_e new_aop;
  logic [OffsetW-1:0] new_offset;
  logic req_send;
  logic [1:0] send_agent;
  logic send_line;
  req_op_e send_op;
  logic send_qos;
  logic send_resend;

  always_comb begin
    resend_found = 1'b0;
    resend_agent = '0;
    resend_line  = 1'b0;
    for (int a = NumAgents - 1; a >= 0; a--) begin
      for (int l = NumLines - 1; l >= 0; l--) begin
        if (rq_q[a][l].phase == RqGranted) begin
          resend_found = 1'b1;
          resend_agent = 2'(a);
          resend_line  = l[0];
        end
      end
    end
  end

  // Check the chosen request against the agent rules
  always_comb begin
    cstate_e state;
    new_legal = 1'b0;
    new_op = ReqReadShared;
    state = CsI;
    if (int'(req_agent_i) < NumAgents) begin
      state = cache_q[req_agent_i][req_line_i];
      if (rq_q[req_agent_i][req_line_i].phase == RqIdle) begin
        if (Extended && req_atomic_i) begin
          new_op = ReqAtomic;
          new_legal = state == CsI;
        end else if (int'(req_agent_i) == IoNode) begin
          case (req_kind_i)
            3'd1: new_op = ReqWriteFull;
            3'd2: new_op = ReqWritePartial;
            default: new_op = ReqReadOnce;
          endcase
          new_legal = 1'b1;
        end else begin
          case (req_kind_i)
            3'd0: begin
              new_op = ReqReadShared;
              new_legal = state == CsI;
            end
            3'd1: begin
              new_op = ReqReadUnique;
              new_legal = state == CsI || state == CsS;
            end
            3'd2: begin
              new_op = ReqCleanUnique;
              new_legal = state == CsS;
            end
            3'd3: begin
              new_op = ReqWriteBack;
              new_legal = state == CsM || state == CsO;
            end
            3'd4: begin
              new_op = ReqEvict;
              new_legal = state == CsE || state == CsS;
            end
            3'd5: begin
              new_op = ReqReadOnce;
              new_legal = state == CsI;
            end
            3'd6: begin
              new_op = ReqWriteFull;
              new_legal = state == CsI;
            end
            3'd7: begin
              new_op = ReqWritePartial;
              new_legal = state == CsI;
            end
            default: new_legal = 1'b0;
          endcase
        end
      end
    end
  end

  assign req_send = req_credit_q != '0 &&
      (resend_found || (req_try_i && new_legal &&
                        !(int'(req_agent_i) < NumCaching && pause_i[req_agent_i[0]])));
  assign send_agent = resend_found ? resend_agent : req_agent_i;
  assign send_line = resend_found ? resend_line : req_line_i;
  assign send_op = resend_found ? rq_q[resend_agent][resend_line].op : new_op;
  assign send_qos = resend_found ? rq_q[resend_agent][resend_line].qos : req_qos_i;
  assign send_resend = resend_found;

  // Keep the operation defined and the operand aligned to its size
  assign new_aop = atomic_op_i == 3'd7 ? AtoAdd : atomic_op_e'(atomic_op_i);
  assign new_offset = {atomic_slot_i[3:1], atomic_slot_i[0] && !atomic_size_i, 2'b00};

  always_comb begin
    req_flit_o             = '0;
    req_flit_o.op          = send_op;
    req_flit_o.src         = node_t'(send_agent);
    req_flit_o.tgt         = home_node(0);
    req_flit_o.txn         = txn_t'(send_line);
    req_flit_o.addr        = line_addr(send_line);
    req_flit_o.qos         = qos_t'(send_qos);
    req_flit_o.allow_retry = !send_resend;
    if (is_atomic(send_op)) begin
      req_flit_o.aop    = resend_found ? rq_q[resend_agent][resend_line].aop : new_aop;
      req_flit_o.asize  = resend_found ? rq_q[resend_agent][resend_line].asize : atomic_size_i;
      req_flit_o.offset = resend_found ? rq_q[resend_agent][resend_line].offset : new_offset;
    end

    // Give each line its own I/O stream, so a stream never has two writes
    if (int'(send_agent) == IoNode && is_write(send_op)) req_flit_o.stream = stream_t'(send_line);
  end

  assign req_valid_o = req_send;

  // ------------------------------------------------------------------
  // Outbound responses: snoop answers and CompAck on RSP, snoop data and
  // WriteData on DAT, each from a rotating start under a bounded hold
  // ------------------------------------------------------------------

  // A DAT item is indexed {WriteData, agent, line}, so the I/O agent's
  // WriteData has slots of its own.
  logic [2*NumHolders-1:0] rsp_pend;
  logic [15:0] dat_pend;
  logic [RspInLanes-1:0] rsp_send;
  logic dat_send;
  logic [RspInLanes-1:0][2:0] rsp_pick;
  logic [RspInLanes-1:0][2*NumHolders-1:0] rsp_lane_pend;
  logic [3:0] dat_pick;

  always_comb begin
    dat_pend = '0;
    for (int a = 0; a < NumCaching; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        rsp_pend[a*NumLines+l] = snp_q[a][l].valid && !snp_q[a][l].data;
        rsp_pend[NumHolders+a*NumLines+l] = rq_q[a][l].phase == RqAck;
        dat_pend[{1'b0, 2'(a), l[0]}] = snp_q[a][l].valid && snp_q[a][l].data;
      end
    end
    for (int a = 0; a < NumAgents; a++) begin
      for (int l = 0; l < NumLines; l++) dat_pend[{1'b1, 2'(a), l[0]}] = rq_q[a][l].wdata_owed;
    end
  end

  // Offer lane 1 what lane 0 does not send in this cycle
  always_comb begin
    rsp_lane_pend[0] = rsp_pend;
    rsp_lane_pend[1] = rsp_pend;
    if (rsp_send[0]) rsp_lane_pend[1][rsp_pick[0]] = 1'b0;
  end

  // Pick the first pending item at or after the start
  always_comb begin
    int k;
    dat_pick = dat_start_i;
    for (int lane = 0; lane < RspInLanes; lane++) begin
      rsp_pick[lane] = rsp_start_i[lane];
      for (int i = 2 * NumHolders - 1; i >= 0; i--) begin
        k = (int'(rsp_start_i[lane]) + i) % (2 * NumHolders);
        if (rsp_lane_pend[lane][k]) rsp_pick[lane] = 3'(k);
      end
    end
    for (int i = 15; i >= 0; i--) begin
      k = (int'(dat_start_i) + i) % 16;
      if (dat_pend[k]) dat_pick = 4'(k);
    end
  end

  for (genvar lane = 0; lane < RspInLanes; lane++) begin : g_rsp_send
    assign rsp_send[lane] = rsp_lane_pend[lane] != '0 && rsp_credit_q[lane] != '0 &&
                            (!rsp_hold_i[lane] || int'(rsp_wait_q[lane]) >= MaxHold);
  end
  assign dat_send = dat_pend != '0 && dat_credit_q != '0 &&
                    (!dat_hold_i || int'(dat_wait_q) >= MaxHold);

  always_comb begin
    logic [1:0] agent;
    logic line;
    for (int lane = 0; lane < RspInLanes; lane++) begin
      agent = 2'(rsp_pick[lane][1]);
      line = rsp_pick[lane][0];
      rsp_flit_o[lane] = '0;
      rsp_flit_o[lane].src = node_t'(agent);
      rsp_flit_o[lane].tgt = home_node(0);
      if (rsp_pick[lane][2] == 1'b0) begin
        rsp_flit_o[lane].op = RspSnpResp;
        rsp_flit_o[lane].txn = snp_q[agent][line].txn;
        rsp_flit_o[lane].state = snp_q[agent][line].state;
        rsp_flit_o[lane].fwd = snp_q[agent][line].fwd;
      end else begin
        rsp_flit_o[lane].op  = RspCompAck;
        rsp_flit_o[lane].txn = rq_q[agent][line].dbid;
      end
    end
  end

  always_comb begin
    logic [1:0] agent;
    logic line;
    agent = dat_pick[2:1];
    line = dat_pick[0];
    dat_flit_o = '0;
    dat_flit_o.hdr.src = node_t'(agent);
    dat_flit_o.hdr.tgt = home_node(0);
    dat_flit_o.be = '1;
    dat_flit_o.data = data_i;
    if (dat_pick[3] == 1'b0) begin
      dat_flit_o.hdr.op = DatSnpRespData;
      dat_flit_o.hdr.txn = snp_q[agent][line].txn;
      dat_flit_o.hdr.state = snp_q[agent][line].state;
      dat_flit_o.hdr.dirty = snp_q[agent][line].dirty;
    end else begin
      dat_flit_o.hdr.op  = DatWriteData;
      dat_flit_o.hdr.txn = rq_q[agent][line].dbid;
      if (rq_q[agent][line].op == ReqWritePartial) dat_flit_o.be = be_t'(data_i);
      if (is_atomic(rq_q[agent][line].op)) begin
        dat_flit_o.be =
            operand_be(rq_q[agent][line].aop, rq_q[agent][line].asize, rq_q[agent][line].offset);
      end
    end
  end

  assign rsp_valid_o = rsp_send;
  assign dat_valid_o = dat_send;

  // ------------------------------------------------------------------
  // Next state
  // ------------------------------------------------------------------

  always_comb begin
    logic [1:0] agent;
    logic line;
    logic line_ok;
    logic wb_pending;
    cstate_e held;
    cstate_e after;
    logic fwd;
    cstate_e fwd_state;
    logic found;
    logic err_ok;
    node_t requester;

    agent = '0;
    line = 1'b0;
    line_ok = 1'b0;
    wb_pending = 1'b0;
    held = CsI;
    after = CsI;
    fwd = 1'b0;
    fwd_state = CsI;
    found = 1'b0;
    err_ok = 1'b0;
    requester = '0;
    atomic_done = 1'b0;
    cache_d = cache_q;
    rq_d = rq_q;
    snp_d = snp_q;
    viol_retry = 1'b0;
    viol_grant = 1'b0;
    viol_err = 1'b0;
    viol_unexpected = 1'b0;
    viol_snp_dup = 1'b0;
    viol_snp_ack = 1'b0;
    viol_snp_bad = 1'b0;

    // Retire what was sent
    for (int lane = 0; lane < RspInLanes; lane++) begin
      if (rsp_send[lane]) begin
        agent = 2'(rsp_pick[lane][1]);
        line  = rsp_pick[lane][0];
        if (rsp_pick[lane][2] == 1'b0) snp_d[agent[0]][line].valid = 1'b0;
        else rq_d[agent][line] = '0;
      end
    end
    if (dat_send) begin
      agent = dat_pick[2:1];
      line  = dat_pick[0];
      if (dat_pick[3] == 1'b0) snp_d[agent[0]][line].valid = 1'b0;
      else rq_d[agent][line].wdata_owed = 1'b0;
    end

    // Issue a request; an evicted line is kept for snoops until Comp
    if (req_send) begin
      rq_d[send_agent][send_line].phase = RqSent;
      rq_d[send_agent][send_line].resend = send_resend;
      rq_d[send_agent][send_line].barred = int'(send_agent) < NumCaching && barred_i[send_agent[0]];
      if (!send_resend) begin
        rq_d[send_agent][send_line].op     = send_op;
        rq_d[send_agent][send_line].qos    = send_qos;
        rq_d[send_agent][send_line].aop    = req_flit_o.aop;
        rq_d[send_agent][send_line].asize  = req_flit_o.asize;
        rq_d[send_agent][send_line].offset = req_flit_o.offset;
        if (send_op == ReqWriteBack || send_op == ReqEvict) begin
          rq_d[send_agent][send_line].wb_state = cache_d[send_agent][send_line];
          cache_d[send_agent][send_line] = CsI;
        end
      end
    end

    // Take a home response
    if (rsp_valid_i) begin
      agent  = 2'(rsp_flit_i.tgt);
      line   = rsp_flit_i.txn[0];
      err_ok = int'(agent) < NumCaching && barred_i[agent[0]];
      if (int'(rsp_flit_i.tgt) >= NumAgents || rsp_flit_i.txn[TxnW-1:1] != '0) begin
        if (rsp_flit_i.op != RspCreditGrant || int'(rsp_flit_i.tgt) >= NumAgents)
          viol_unexpected = 1'b1;
      end
      if (int'(rsp_flit_i.tgt) < NumAgents) begin
        case (rsp_flit_i.op)
          RspRetryAck: begin
            if (rq_d[agent][line].phase != RqSent) viol_unexpected = 1'b1;
            else if (rq_d[agent][line].resend) viol_retry = 1'b1;
            else if (rq_d[agent][line].barred) viol_unexpected = 1'b1;
            else if (rsp_flit_i.qos != qos_t'(rq_d[agent][line].qos)) viol_unexpected = 1'b1;
            else rq_d[agent][line].phase = RqRetried;
          end
          RspCreditGrant: begin
            found = 1'b0;
            for (int l = 0; l < NumLines; l++) begin
              if (!found && rq_d[agent][l].phase == RqRetried &&
                  rsp_flit_i.qos == qos_t'(rq_d[agent][l].qos)) begin
                found = 1'b1;
                rq_d[agent][l].phase = RqGranted;
              end
            end
            if (!found) viol_grant = 1'b1;
          end
          RspDataReq: begin
            if (rq_d[agent][line].phase != RqSent || !(sends_data(
                    rq_d[agent][line].op
                ) || is_atomic(
                    rq_d[agent][line].op
                )) || rq_d[agent][line].data_req || (rq_d[agent][line].barred && refused_op(
                    rq_d[agent][line].op
                ))) begin
              viol_unexpected = 1'b1;
            end else begin
              rq_d[agent][line].data_req = 1'b1;
              rq_d[agent][line].wdata_owed = 1'b1;
              rq_d[agent][line].dbid = rsp_flit_i.dbid;
            end
          end
          RspComp: begin
            if (rsp_flit_i.err && !err_ok) viol_err = 1'b1;
            if (rq_d[agent][line].phase != RqSent) begin
              viol_unexpected = 1'b1;
            end else if (sends_data(rq_d[agent][line].op)) begin
              // A refused write gets Comp with err and no DataReq
              if (Extended && rsp_flit_i.err ? rq_d[agent][line].data_req :
                  !rq_d[agent][line].data_req || rq_d[agent][line].wdata_owed)
                viol_unexpected = 1'b1;
              rq_d[agent][line] = '0;
            end else if (rq_d[agent][line].op == ReqEvict) begin
              rq_d[agent][line] = '0;
            end else if (rq_d[agent][line].op == ReqCleanUnique) begin
              if (rq_d[agent][line].barred && !rsp_flit_i.err) viol_unexpected = 1'b1;
              cache_d[agent][line] = rsp_flit_i.err ? CsI : rsp_flit_i.state;
              rq_d[agent][line].phase = RqAck;
              rq_d[agent][line].dbid = rsp_flit_i.dbid;
            end else begin
              viol_unexpected = 1'b1;
            end
          end
          default: viol_unexpected = 1'b1;
        endcase
      end
    end

    // Take home data
    if (dat_valid_i) begin
      agent  = 2'(dat_flit_i.hdr.tgt);
      line   = dat_flit_i.hdr.txn[0];
      err_ok = int'(agent) < NumCaching && barred_i[agent[0]];
      if (dat_flit_i.hdr.err && !err_ok) viol_err = 1'b1;
      if (int'(dat_flit_i.hdr.tgt) >= NumAgents || dat_flit_i.hdr.txn[TxnW-1:1] != '0 ||
          dat_flit_i.hdr.op != DatCompData) begin
        viol_unexpected = 1'b1;
      end else if (rq_d[agent][line].phase != RqSent || sends_data(
              rq_d[agent][line].op
          ) || rq_d[agent][line].op == ReqEvict) begin
        viol_unexpected = 1'b1;
      end else if (rq_d[agent][line].barred && !dat_flit_i.hdr.err) begin
        viol_unexpected = 1'b1;
      end else if (is_atomic(rq_d[agent][line].op)) begin
        // An Atomic is answered after its WriteData, or refused before DataReq
        if (dat_flit_i.hdr.err ? rq_d[agent][line].data_req :
            !rq_d[agent][line].data_req || rq_d[agent][line].wdata_owed ||
            dat_flit_i.hdr.state != CsI)
          viol_unexpected = 1'b1;
        atomic_done = !dat_flit_i.hdr.err;
        rq_d[agent][line] = '0;
      end else if (int'(agent) == IoNode || rq_d[agent][line].op == ReqReadOnce) begin
        rq_d[agent][line] = '0;
      end else begin
        cache_d[agent][line] = dat_flit_i.hdr.err ? CsI : dat_flit_i.hdr.state;
        rq_d[agent][line].phase = RqAck;
        rq_d[agent][line].dbid = dat_flit_i.hdr.dbid;
      end
    end

    // Answer a snoop from the cache, or from the writeback buffer
    if (snp_valid_i) begin
      agent   = 2'(snp_flit_i.tgt);
      line_ok = line_index(snp_flit_i.addr, line);
      if (!is_caching(snp_flit_i.tgt) || !line_ok) begin
        viol_snp_bad = 1'b1;
      end else begin
        if (snp_d[agent[0]][line].valid) viol_snp_dup = 1'b1;
        if (rq_d[agent][line].phase == RqAck) viol_snp_ack = 1'b1;
        wb_pending = rq_d[agent][line].phase != RqIdle &&
                     (rq_d[agent][line].op == ReqWriteBack || rq_d[agent][line].op == ReqEvict);
        held = wb_pending ? rq_d[agent][line].wb_state : cache_d[agent][line];
        after = held;
        fwd = 1'b0;
        fwd_state = CsI;
        snp_d[agent[0]][line] = '0;
        snp_d[agent[0]][line].valid = 1'b1;
        snp_d[agent[0]][line].txn = snp_flit_i.txn;
        case (snp_flit_i.op)
          SnpSharedFwd: begin
            if (owned(held)) begin
              after = CsO;
              fwd = 1'b1;
              fwd_state = CsS;
            end
          end
          SnpUniqueFwd: begin
            after = CsI;
            if (owned(held)) begin
              fwd = 1'b1;
              fwd_state = held == CsE ? CsE : CsM;
            end
          end
          SnpOnceFwd: begin
            if (owned(held)) begin
              fwd = 1'b1;
              fwd_state = CsI;
            end
          end
          SnpInv:  after = CsI;
          SnpCleanInv: begin
            after = CsI;
            if (owned(held)) begin
              snp_d[agent[0]][line].data  = 1'b1;
              snp_d[agent[0]][line].dirty = held != CsE;
            end
          end
          default: viol_snp_bad = 1'b1;
        endcase
        snp_d[agent[0]][line].state = after;
        snp_d[agent[0]][line].fwd   = fwd;
        if (wb_pending) rq_d[agent][line].wb_state = after;
        else cache_d[agent][line] = after;

        // Deliver forwarded data straight to the requester
        if (fwd) begin
          requester = snp_flit_i.fwd_node;
          if (int'(requester) >= NumAgents || snp_flit_i.fwd_txn != txn_t'(line) ||
              rq_d[requester[1:0]][line].phase != RqSent ||
              sends_data(
                  rq_d[requester[1:0]][line].op
              ) || rq_d[requester[1:0]][line].op == ReqEvict || is_atomic(
                  rq_d[requester[1:0]][line].op
              ) || rq_d[requester[1:0]][line].barred) begin
            viol_snp_bad = 1'b1;
          end else if (int'(requester) == IoNode ||
                       rq_d[requester[1:0]][line].op == ReqReadOnce) begin
            rq_d[requester[1:0]][line] = '0;
          end else begin
            cache_d[requester[1:0]][line] = fwd_state;
            rq_d[requester[1:0]][line].phase = RqAck;
            rq_d[requester[1:0]][line].dbid = snp_flit_i.txn;
          end
        end
      end
    end

    // Drop a clean line, or write an E line, silently
    if (rq_d[drop_agent_i][drop_line_i].phase == RqIdle &&
        rq_q[drop_agent_i][drop_line_i].phase == RqIdle) begin
      if (drop_try_i && (cache_d[drop_agent_i][drop_line_i] == CsS ||
                         cache_d[drop_agent_i][drop_line_i] == CsE)) begin
        cache_d[drop_agent_i][drop_line_i] = CsI;
      end else if (store_try_i && cache_d[drop_agent_i][drop_line_i] == CsE) begin
        cache_d[drop_agent_i][drop_line_i] = CsM;
      end
    end

    // Tie off the atomic and barring fields in the default harness, so that
    // the proofs drop their registers
    if (!Extended) begin
      for (int a = 0; a < NumAgents; a++) begin
        for (int l = 0; l < NumLines; l++) begin
          rq_d[a][l].barred = 1'b0;
          rq_d[a][l].aop    = AtoAdd;
          rq_d[a][l].asize  = 1'b0;
          rq_d[a][l].offset = '0;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_q <= '0;
      rq_q <= '0;
      snp_q <= '0;
    end else begin
      cache_q <= cache_d;
      rq_q <= rq_d;
      snp_q <= snp_d;
    end
  end

  // Count inbound credits and bounded holds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credit_q <= '0;
      rsp_credit_q <= '0;
      dat_credit_q <= '0;
      rsp_wait_q   <= '0;
      dat_wait_q   <= '0;
    end else begin
      req_credit_q <= req_credit_q + 5'(req_credit_i) - 5'(req_send);
      for (int lane = 0; lane < RspInLanes; lane++) begin
        rsp_credit_q[lane] <= rsp_credit_q[lane] + 5'(rsp_credit_i[lane]) - 5'(rsp_send[lane]);
        rsp_wait_q[lane] <= (rsp_lane_pend[lane] != '0 && !rsp_send[lane] && rsp_credit_q[lane] != '0) ?
            rsp_wait_q[lane] + 3'd1 : '0;
      end
      dat_credit_q <= dat_credit_q + 5'(dat_credit_i) - 5'(dat_send);
      dat_wait_q   <= (dat_pend != '0 && !dat_send && dat_credit_q != '0) ? dat_wait_q + 3'd1 : '0;
    end
  end

  // Return outbound credits: the whole depth after reset, then one per flit
  logic [2:0] out_flit;
  logic [2:0] out_credit;

  assign out_flit = {dat_valid_i, rsp_valid_i, snp_valid_i};

  for (genvar c = 0; c < 3; c++) begin : g_out
    assign out_credit[c] = out_init_q[c] != '0 ||
        (out_owed_q[c] != '0 && (!credit_hold_i[c] || int'(out_wait_q[c]) >= MaxHold));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_init_q[c] <= 4'(OutDepth);
        out_owed_q[c] <= '0;
        out_wait_q[c] <= '0;
      end else begin
        if (out_init_q[c] != '0) out_init_q[c] <= out_init_q[c] - 4'd1;
        out_owed_q[c] <= out_owed_q[c] + 4'(out_flit[c]) - 4'(out_credit[c] && out_init_q[c] == '0);
        out_wait_q[c] <= (out_owed_q[c] != '0 && !out_credit[c]) ? out_wait_q[c] + 3'd1 : '0;
      end
    end
  end

  assign snp_credit_o = out_credit[ChSnp];
  assign rsp_credit_o = out_credit[ChRsp];
  assign dat_credit_o = out_credit[ChDat];

  // Register the violations so that checks see registered state
  logic [6:0] viol_q;
  logic atomic_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      viol_q   <= '0;
      atomic_q <= '0;
    end else begin
      atomic_q <= atomic_done;
      viol_q <= {
        viol_snp_bad, viol_snp_ack, viol_snp_dup, viol_unexpected, viol_err, viol_grant, viol_retry
      };
    end
  end

  assign {viol_snp_bad_o, viol_snp_ack_o, viol_snp_dup_o, viol_unexpected_o, viol_err_o,
          viol_grant_o, viol_retry_o} = viol_q;
  assign atomic_done_o = atomic_q;

  // ------------------------------------------------------------------
  // Observation
  // ------------------------------------------------------------------

  always_comb begin
    for (int a = 0; a < NumAgents; a++) begin
      idle_o[a] = 1'b1;
      for (int l = 0; l < NumLines; l++) begin
        if (cache_q[a][l] != CsI || rq_q[a][l].phase != RqIdle) idle_o[a] = 1'b0;
        if (a < NumCaching && snp_q[a][l].valid) idle_o[a] = 1'b0;
        cache_o[a][l] = cache_q[a][l];
        wb_held_o[a][l] = rq_q[a][l].phase != RqIdle &&
                          (rq_q[a][l].op == ReqWriteBack || rq_q[a][l].op == ReqEvict);
        wb_state_o[a][l] = rq_q[a][l].wb_state;
        wait_answer_o[a][l] = rq_q[a][l].phase == RqSent;
        ack_owed_o[a][l] = rq_q[a][l].phase == RqAck;
        answer_o[a][l] = rq_q[a][l].phase == RqSent && rq_d[a][l].phase != RqSent &&
                         rq_d[a][l].phase != RqRetried;
        snp_owed_o[a][l] = 1'b0;
        snp_txn_o[a][l] = '0;
        if (a < NumCaching) begin
          snp_owed_o[a][l] = snp_q[a][l].valid;
          snp_txn_o[a][l]  = snp_q[a][l].txn;
        end
      end
    end
  end

  assign in_credit_req_o = req_credit_q;
  assign in_credit_rsp_o = rsp_credit_q;
  assign in_credit_dat_o = dat_credit_q;
  assign out_owed_o = out_owed_q;
  assign out_init_o = out_init_q;

endmodule
