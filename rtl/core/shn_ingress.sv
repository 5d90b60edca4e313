// Request ingress
module shn_ingress
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int NumSlices = 1,
    parameter int SliceId   = 0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // REQ link
    input  logic                         req_valid_i,
    input  req_flit_t                    req_flit_i,
    output logic                         req_credit_o,
    // new tracker
    output logic                         alloc_valid_o,
    output alloc_t                       alloc_o,
    // tracker life
    input  logic        [NumRelease-1:0] trk_free_valid_i,
    input  trk_t        [NumRelease-1:0] trk_free_i,
    input  logic                         trk_grantable_valid_i,
    input  trk_t                         trk_grantable_i,
    // RetryAck and CreditGrant
    output logic                         rsp_valid_o,
    output rsp_flit_t                    rsp_o,
    input  logic                         rsp_ready_i,
    // control
    input  logic                         init_busy_i,
    input  agent_mask_t                  active_i,
    // offboarding
    input  logic                         offb_valid_i,
    input  agent_t                       offb_agent_i,
    output logic                         offb_clear_o,
    output logic                         err_valid_o,
    output err_evt_t                     err_o
);

  `include "shn_assert.svh"

  // Waiters are kept per agent, and the I/O node is agent NumCaching.
  localparam int NumAgents = NumCaching + 1;
  localparam int AgentIdxW = $clog2(NumAgents);
  localparam int ClassW = (NumQos > 1) ? $clog2(NumQos) : 1;
  localparam int BufPtrW = $clog2(ReqBufDepth);
  localparam int BufCountW = $clog2(ReqBufDepth + 1);
  localparam int WaitPtrW = $clog2(NumAgents);
  localparam int WaitCountW = $clog2(NumAgents + 1);
  localparam int RetryCountW = TxnW;
  localparam int RspDepth = IngressRspDepth;
  localparam int RspPtrW = $clog2(RspDepth);
  localparam int RspCountW = $clog2(RspDepth + 1);

  typedef logic [AgentIdxW-1:0] agent_idx_t;
  typedef logic [ClassW-1:0] class_t;
  typedef logic [NumTrk-1:0] trk_mask_t;
  typedef logic [NumQos-1:0] class_mask_t;
  typedef logic [RetryCountW-1:0] retry_count_t;
  typedef logic [WaitPtrW-1:0] wait_ptr_t;

  localparam trk_mask_t ReservedMask = trk_mask_t'((1 << NumQos) - 1);
  localparam trk_mask_t SharedMask = ~ReservedMask;
  localparam int NumShared = NumTrk - NumQos;
  localparam int AvailW = $clog2(NumTrk + 1) + 1;
  localparam int ReleaseCountW = $clog2(NumRelease + 1);

  typedef logic signed [AvailW-1:0] avail_t;

  // receive buffer entry, with its checks already made
  typedef struct packed {
    req_flit_t  flit;
    req_err_e   err;
    class_t     qos_class;
    agent_idx_t agent;
    logic       queueable;
    logic       resend;
    logic       reserved;
  } entry_t;

  function automatic class_t class_of(input qos_t qos);
    if (int'(qos) >= NumQos) return class_t'(NumQos - 1);
    return class_t'(qos);
  endfunction

  function automatic trk_t lowest_trk(input trk_mask_t mask);
    return trk_t'(lowest_index(LowestPad'(mask)));
  endfunction

  function automatic class_t lowest_class(input class_mask_t mask);
    return class_t'(lowest_index(LowestPad'(mask)));
  endfunction

  function automatic class_t highest_class(input class_mask_t mask);
    class_t index;
    index = '0;
    for (int k = 0; k < NumQos; k++) begin
      if (mask[k]) index = class_t'(k);
    end
    return index;
  endfunction

  function automatic logic [BufPtrW-1:0] buf_ptr_next(input logic [BufPtrW-1:0] ptr);
    return (int'(ptr) == ReqBufDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  function automatic wait_ptr_t wait_ptr_add(input wait_ptr_t ptr, input int step);
    int sum;
    sum = int'(ptr) + step;
    if (sum >= NumAgents) sum -= NumAgents;
    return wait_ptr_t'(sum);
  endfunction

  // An over-promised pool turns available one cycle after it gets back to
  // zero, which only delays its next grant or new request.
  function automatic logic avail_ready(input avail_t count, input logic rise);
    return count > 0 || (count == 0 && rise);
  endfunction

  // ------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------

  entry_t head_q;
  entry_t next_q;
  logic next_from_ram_q;
  logic [BufPtrW-1:0] buf_wr_q;
  logic [BufPtrW-1:0] buf_rd_q;
  logic [BufCountW-1:0] buf_count_q;
  logic [BufCountW-1:0] owed_q;
  logic credit_q;

  trk_mask_t free_q;
  trk_mask_t busy_q;
  trk_mask_t grantable_q;
  avail_t avail_shared_q;
  avail_t [NumQos-1:0] avail_reserved_q;
  retry_count_t grant_shared_q[NumQos][NumAgents];
  class_mask_t grant_reserved_q;
  agent_idx_t [NumQos-1:0] reserved_agent_q;
  retry_count_t [NumQos-1:0] shared_ahead_q;
  logic [BufCountW-1:0] resend_count_q[NumAgents];

  agent_idx_t wait_mem_q[NumQos][NumAgents];
  agent_idx_t [NumQos-1:0] wait_head_q;
  wait_ptr_t [NumQos-1:0] wait_rd_q;
  wait_ptr_t [NumQos-1:0] wait_wr_q;
  logic [NumQos-1:0][WaitCountW-1:0] wait_count_q;
  retry_count_t retry_count_q[NumQos][NumAgents];

  rsp_flit_t [RspDepth-1:0] rsp_mem_q;
  logic [RspPtrW-1:0] rsp_rd_q;
  logic [RspPtrW-1:0] rsp_wr_q;
  logic [RspCountW-1:0] rsp_count_q;

  logic err_valid_q;
  err_evt_t err_q;

  // Trackers named by the release register are free in this cycle already.
  // Allocation and the counts read them here rather than waiting for the
  // state flops, so a release costs no cycle of tracker hold.
  trk_mask_t released;
  trk_mask_t free_now;
  trk_mask_t busy_now;

  always_comb begin
    released = '0;
    for (int r = 0; r < NumRelease; r++) begin
      if (trk_free_valid_i[r]) released[trk_free_i[r]] = 1'b1;
    end
    free_now = free_q | released;
    busy_now = busy_q & ~released;
  end

  // Count a tracker into its pool when it is reported grantable, or when it
  // is released without having been reported.
  logic report_shared;
  class_mask_t report_reserved;
  logic [ReleaseCountW-1:0] release_shared;
  class_mask_t release_reserved;
  logic shared_ready;
  class_mask_t reserved_ready;

  always_comb begin
    report_shared = trk_grantable_valid_i && int'(trk_grantable_i) >= NumQos;
    for (int k = 0; k < NumQos; k++) begin
      report_reserved[k] = trk_grantable_valid_i && trk_grantable_i == trk_t'(k);
    end

    release_shared   = '0;
    release_reserved = '0;
    for (int r = 0; r < NumRelease; r++) begin
      if (trk_free_valid_i[r] && !grantable_q[trk_free_i[r]]) begin
        if (int'(trk_free_i[r]) >= NumQos) release_shared = release_shared + 1'b1;
        else release_reserved[class_t'(trk_free_i[r])] = 1'b1;
      end
    end

    // A release counts from the next cycle, which keeps the lookup of the
    // released tracker's report out of the decisions.
    shared_ready = avail_ready(avail_shared_q, report_shared);
    for (int k = 0; k < NumQos; k++) begin
      reserved_ready[k] = avail_ready(avail_reserved_q[k], report_reserved[k]);
    end
  end

  // ------------------------------------------------------------------
  // Input register
  // ------------------------------------------------------------------

  // Register the flit before any check, because the slice hash and the
  // resend match decode it. The active mask is taken with it, so the checks
  // see the cycle of arrival.
  logic in_valid_q;
  req_flit_t in_flit_q;
  agent_mask_t in_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_valid_q <= 1'b0;
    else in_valid_q <= req_valid_i;
  end

  always_ff @(posedge clk_i) begin
    in_flit_q   <= req_flit_i;
    in_active_q <= active_i;
  end

  // ------------------------------------------------------------------
  // Checks on the incoming flit
  // ------------------------------------------------------------------

  logic [SliceW-1:0] in_slice;
  logic in_caching;
  logic in_io;
  logic in_active;
  logic in_op_ok;
  class_t in_class;
  agent_idx_t in_agent;
  logic in_queueable;
  logic in_own;
  logic [NumQos-1:0][NumAgents-1:0] in_shared_hit;
  logic [NumQos-1:0][NumAgents-1:0] in_grant_hit;
  logic in_shared_match;
  logic in_reserved_match;
  logic in_reserved_first;
  logic in_resend;
  entry_t in_entry;

  shn_slice_hash #(
      .NumSlices(NumSlices)
  ) u_slice_hash (
      .line_i (in_flit_q.addr),
      .slice_o(in_slice)
  );

  always_comb begin
    in_caching = is_caching(in_flit_q.src);
    in_io = in_flit_q.src == node_t'(IoNode);
    in_active = in_caching && in_active_q[in_flit_q.src[AgentW-1:0]];
    in_class = class_of(in_flit_q.qos);
    in_agent = in_flit_q.src[AgentIdxW-1:0];
    in_queueable = in_caching || in_io;

    // classify the opcode
    unique case (in_flit_q.op)
      ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqWriteBack, ReqEvict: in_op_ok = !in_io;
      ReqReadOnce: in_op_ok = 1'b1;
      ReqAtomic: in_op_ok = atomic_ok(in_flit_q.aop, in_flit_q.asize, in_flit_q.offset);
      ReqWriteFull, ReqWritePartial: in_op_ok = 1'b1;
      default: in_op_ok = 1'b0;
    endcase

    // match a resend to the oldest unused grant of its agent and class
    in_reserved_match = in_queueable && grant_reserved_q[in_class] &&
                        reserved_agent_q[in_class] == in_agent;

    // Test every shared grant counter in place instead of selecting one,
    // because a select over every class and agent is too slow to gate the
    // counter updates.
    for (int k = 0; k < NumQos; k++) begin
      for (int a = 0; a < NumAgents; a++) begin
        in_own = in_class == class_t'(k) && in_agent == agent_idx_t'(a);
        in_shared_hit[k][a] = in_queueable && in_own && grant_shared_q[k][a] != '0;
        in_grant_hit[k][a] = (in_own && in_reserved_match) || in_shared_hit[k][a];
      end
    end
    in_shared_match = |in_shared_hit;
    in_resend = !in_flit_q.allow_retry && (in_reserved_match || in_shared_match);
    in_reserved_first = in_reserved_match && shared_ahead_q[in_class] == '0;

    // build the entry
    in_entry = '0;
    in_entry.flit = in_flit_q;
    in_entry.qos_class = in_class;
    in_entry.agent = in_agent;
    in_entry.queueable = in_queueable;
    in_entry.resend = in_resend;
    in_entry.reserved = in_reserved_first;
    if (int'(in_slice) != SliceId) in_entry.err = ReqErrSlice;
    else if (!in_op_ok) in_entry.err = ReqErrOpcode;
    else if (!(in_active || in_io) || (!in_flit_q.allow_retry && !in_resend))
      in_entry.err = ReqErrAgent;
    else in_entry.err = ReqOk;
  end

  // ------------------------------------------------------------------
  // Head of the receive buffer
  // ------------------------------------------------------------------

  entry_t head;
  logic head_valid;
  class_mask_t waiting;
  logic any_waiting;
  logic released_shared;
  trk_t released_pick;
  trk_t shared_pick;
  logic any_shared_free;
  logic own_free;
  logic own_ready;
  logic take_shared;
  logic rsp_room_one;
  logic rsp_room_two;
  logic retry;
  logic pop;
  logic head_caching;
  logic head_offb;
  logic head_refused;
  logic head_no_retry;
  logic no_retry_take;
  logic new_take;

  assign head = head_q;

  // Refuse an offboarding agent's reads at the head, because the sequencer
  // counts on no read of that agent taking a tracker after its command.
  // Never retry that agent, an inactive agent or a request sent with
  // allow_retry clear, which has no grant when it reaches this path. Never
  // retry an undefined node either, because no class FIFO can hold it and
  // its retry would never be granted.
  always_comb begin
    head_caching = is_caching(head.flit.src);
    head_offb = head_caching && offb_valid_i && agent_t'(head.flit.src) == offb_agent_i;
    head_refused = head_caching && head.err == ReqOk &&
        (!active_i[agent_t'(head.flit.src)] ||
         (head_offb && head.flit.op inside {ReqReadShared, ReqReadUnique,
                                            ReqCleanUnique, ReqReadOnce, ReqAtomic}));
    head_no_retry = !head.queueable || !head.flit.allow_retry ||
        (head_caching && (head_offb || !active_i[agent_t'(head.flit.src)]));
  end

  always_comb begin
    head_valid = buf_count_q != '0;
    for (int k = 0; k < NumQos; k++) waiting[k] = wait_count_q[k] != '0;
    any_waiting = |waiting;
    // A RetryAck leaves a slot free for a CreditGrant, because a steady stream
    // of retries would otherwise keep every grant out of the queue.
    rsp_room_one = int'(rsp_count_q) <= RspDepth - 1;
    rsp_room_two = int'(rsp_count_q) <= RspDepth - 2;

    // Prefer a shared tracker released in this cycle, so that the search
    // over every tracker starts from the state flops alone.
    released_shared = 1'b0;
    released_pick = '0;
    for (int r = NumRelease - 1; r >= 0; r--) begin
      if (trk_free_valid_i[r] && int'(trk_free_i[r]) >= NumQos) begin
        released_shared = 1'b1;
        released_pick   = trk_free_i[r];
      end
    end
    shared_pick = released_shared ? released_pick : lowest_trk(free_q & SharedMask);
    any_shared_free = released_shared || |(free_q & SharedMask);
    own_free = free_now[trk_t'(head.qos_class)];
    own_ready = reserved_ready[head.qos_class];

    alloc_valid_o = 1'b0;
    alloc_o = '0;
    alloc_o.req = head.flit;
    alloc_o.err = head_refused ? ReqErrAgent : head.err;
    take_shared = 1'b0;
    retry = 1'b0;
    no_retry_take = 1'b0;
    if (head_valid && head.resend) begin
      // take any free tracker of the pool that the grant counted on
      take_shared   = !head.reserved;
      alloc_valid_o = head.reserved ? own_free : any_shared_free;
    end else if (head_valid && head_no_retry) begin
      // Take any free tracker, even one that a grant counts on, because the
      // resends of the waiting classes may be queued behind this request.
      // An available one goes first, so the pools are over-promised only
      // when nothing else is free.
      take_shared   = any_shared_free && (shared_ready || !(own_free && own_ready));
      alloc_valid_o = any_shared_free || own_free;
      no_retry_take = alloc_valid_o;
    end else if (head_valid) begin
      // A waiting class has first claim on every tracker it may use
      take_shared = any_shared_free && shared_ready && !any_waiting;
      alloc_valid_o = take_shared || (own_free && own_ready && !waiting[head.qos_class]);
      retry = !alloc_valid_o && rsp_room_two;
    end
    alloc_o.trk = take_shared ? shared_pick : trk_t'(head.qos_class);
    new_take = alloc_valid_o && !head.resend;
    pop = alloc_valid_o || retry;
  end

  // ------------------------------------------------------------------
  // Grant to a waiting class
  // ------------------------------------------------------------------

  class_mask_t reserved_pick;
  retry_count_t head_count[NumQos];
  class_mask_t head_same;
  logic grant_valid;
  logic grant_shared;
  class_t grant_class;
  agent_idx_t grant_agent;
  logic grant_same;
  retry_count_t retry_old;
  logic retry_push;
  class_mask_t wait_pop;
  class_mask_t wait_requeue;
  class_mask_t wait_push;
  wait_ptr_t retry_slot;

  // A grant takes one available tracker and names none. Every input but the
  // report of this cycle comes from registers.
  always_comb begin
    reserved_pick = waiting & reserved_ready;

    // a shared tracker for the top class, else a reserved one for its own
    grant_valid   = 1'b0;
    grant_shared  = 1'b0;
    grant_class   = '0;
    if (no_retry_take) begin
      grant_valid = 1'b0;
    end else if (rsp_room_one && any_waiting && shared_ready) begin
      grant_valid  = 1'b1;
      grant_shared = 1'b1;
      grant_class  = highest_class(waiting);
    end else if (rsp_room_one && |reserved_pick) begin
      grant_valid = 1'b1;
      grant_class = lowest_class(reserved_pick);
    end
    grant_agent = wait_head_q[grant_class];
  end

  // Prepare the update of every class from registers, so that the grant
  // only enables one of them. A retry of the agent just granted cancels the
  // decrement, and the agent stays queued behind every other waiter.
  always_comb begin
    retry_old  = retry_count_q[head.qos_class][head.agent];
    retry_push = retry && retry_old == '0;
    for (int k = 0; k < NumQos; k++) begin
      head_count[k] = retry_count_q[k][wait_head_q[k]];
      head_same[k] = retry && head.qos_class == class_t'(k) && head.agent == wait_head_q[k];
      wait_pop[k] = grant_valid && grant_class == class_t'(k);
      wait_requeue[k] = wait_pop[k] && (head_same[k] || head_count[k] != retry_count_t'(1));
      wait_push[k] = retry_push && head.qos_class == class_t'(k);
    end
    grant_same = |(wait_pop & head_same);
    retry_slot = wait_ptr_add(wait_wr_q[head.qos_class], int'(wait_requeue[head.qos_class]));
  end

  // ------------------------------------------------------------------
  // Receive buffer and link credits
  // ------------------------------------------------------------------

  logic credit_d;

  assign credit_d = !init_busy_i && (pop || owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_q <= '0;
      buf_rd_q <= '0;
      buf_count_q <= '0;
      owed_q <= BufCountW'(ReqBufDepth);
      credit_q <= 1'b0;
    end else begin
      if (in_valid_q) buf_wr_q <= buf_ptr_next(buf_wr_q);
      if (pop) buf_rd_q <= buf_ptr_next(buf_rd_q);
      buf_count_q <= buf_count_q + BufCountW'(in_valid_q) - BufCountW'(pop);

      // Return the credit of a popped flit in the next cycle, so that the
      // buffer depth covers the 12-cycle loop over two 4-cycle hops. The
      // owed count keeps only the credits that could not go out at once,
      // such as the buffer depth after the sweep.
      credit_q <= credit_d;
      owed_q <= owed_q + BufCountW'(pop) - BufCountW'(credit_d);
    end
  end

  // Keep the flits in a register file, with the head and the entry behind it
  // in flops. The register file is read two ahead of the head, so that its
  // read data feeds only the next-entry register and never the head checks.
  entry_t ram_rdata;
  entry_t next_entry;
  logic   head_takes_next;
  logic   head_takes_new;
  logic   next_takes_new;

  shn_ram_1r1w #(
      .Width($bits(entry_t)),
      .Depth(ReqBufDepth)
  ) u_buf_ram (
      .clk_i  (clk_i),
      .we_i   (in_valid_q),
      .waddr_i(buf_wr_q),
      .wdata_i(in_entry),
      .wmask_i('1),
      .re_i   (int'(buf_count_q) >= 3),
      .raddr_i(buf_ptr_next(buf_ptr_next(buf_rd_q))),
      .rdata_o(ram_rdata)
  );

  // Pick the next head and the entry behind it. Either can be the flit
  // arriving now, and the entry behind the head is the read data in the
  // cycle after a pop from three or more.
  assign next_entry = next_from_ram_q ? ram_rdata : next_q;
  assign head_takes_next = pop && int'(buf_count_q) >= 2;
  assign head_takes_new = in_valid_q && (buf_count_q == '0 || (pop && int'(buf_count_q) == 1));
  assign next_takes_new = in_valid_q && (pop ? int'(buf_count_q) == 2 : int'(buf_count_q) == 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) next_from_ram_q <= 1'b0;
    else next_from_ram_q <= pop && int'(buf_count_q) >= 3;
  end

  // Move the head on a pop or on the first flit. The entry behind it loads
  // in every cycle and is read only while the buffer holds that entry.
  always_ff @(posedge clk_i) begin
    if (head_takes_next) head_q <= next_entry;
    else if (head_takes_new) head_q <= in_entry;
    next_q <= next_takes_new ? in_entry : next_entry;
  end

  assign req_credit_o = credit_q;

  // ------------------------------------------------------------------
  // Tracker states
  // ------------------------------------------------------------------

  // Apply the release first, so that an allocation of the same tracker in
  // this cycle wins.
  trk_mask_t free_d;
  trk_mask_t busy_d;
  trk_mask_t grantable_d;

  always_comb begin
    free_d = free_now;
    busy_d = busy_now;
    grantable_d = grantable_q & ~released;
    if (trk_grantable_valid_i) grantable_d[trk_grantable_i] = 1'b1;
    if (alloc_valid_o) begin
      free_d[alloc_o.trk] = 1'b0;
      busy_d[alloc_o.trk] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      busy_q <= '0;
      grantable_q <= '0;
    end else begin
      free_q <= free_d;
      busy_q <= busy_d;
      grantable_q <= grantable_d;
    end
  end

  // ------------------------------------------------------------------
  // Available trackers and unused grants
  // ------------------------------------------------------------------

  // A resend leaves its pool's count alone, because the tracker it takes
  // was already counted off by its grant.
  logic take_reserved;
  logic claim_valid;
  logic claim_base;
  logic claim_reserved;
  class_mask_t claim_hit;
  retry_count_t [NumQos-1:0] head_shared;
  logic [NumQos-1:0][NumAgents-1:0] claim_shared;
  logic [NumQos-1:0][NumAgents-1:0] grant_up;
  logic [NumAgents-1:0] resend_arrive;
  avail_t avail_shared_d;
  avail_t [NumQos-1:0] avail_reserved_d;

  always_comb begin
    take_reserved = new_take && !take_shared;

    avail_shared_d = avail_shared_q + avail_t'(report_shared) + avail_t'(release_shared) -
                     avail_t'(grant_valid && grant_shared) - avail_t'(new_take && take_shared);
    for (int k = 0; k < NumQos; k++) begin
      avail_reserved_d[k] = avail_reserved_q[k] + avail_t'(report_reserved[k]) +
                            avail_t'(release_reserved[k]) -
                            avail_t'(wait_pop[k] && !grant_shared) -
                            avail_t'(take_reserved && head.qos_class == class_t'(k));
    end

    // use up one grant of the resend's agent and class on arrival
    claim_valid = in_valid_q && in_resend;
    claim_base = in_valid_q && !in_flit_q.allow_retry && !in_reserved_first;
    claim_reserved = in_valid_q && !in_flit_q.allow_retry && in_reserved_first;
    resend_arrive = '0;
    for (int k = 0; k < NumQos; k++) begin
      head_shared[k] = grant_shared_q[k][wait_head_q[k]];
      for (int a = 0; a < NumAgents; a++) begin
        claim_shared[k][a] = claim_base && in_grant_hit[k][a];
        grant_up[k][a] = wait_pop[k] && grant_shared && wait_head_q[k] == agent_idx_t'(a);
        if (in_valid_q && !in_flit_q.allow_retry && in_grant_hit[k][a]) resend_arrive[a] = 1'b1;
      end
      claim_hit[k] = claim_shared[k][wait_head_q[k]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_shared_q <= avail_t'(NumShared);
      for (int k = 0; k < NumQos; k++) avail_reserved_q[k] <= avail_t'(1);
      grant_reserved_q <= '0;
      for (int k = 0; k < NumQos; k++) begin
        for (int a = 0; a < NumAgents; a++) grant_shared_q[k][a] <= '0;
      end
      for (int a = 0; a < NumAgents; a++) resend_count_q[a] <= '0;
    end else begin
      avail_shared_q   <= avail_shared_d;
      avail_reserved_q <= avail_reserved_d;

      // record a grant and let a resend use one up, cancelling on one counter
      for (int k = 0; k < NumQos; k++) begin
        for (int a = 0; a < NumAgents; a++) begin
          if (grant_up[k][a] && !claim_shared[k][a])
            grant_shared_q[k][a] <= grant_shared_q[k][a] + 1'b1;
          else if (claim_shared[k][a] && !grant_up[k][a])
            grant_shared_q[k][a] <= grant_shared_q[k][a] - 1'b1;
        end
        if (wait_pop[k] && !grant_shared) grant_reserved_q[k] <= 1'b1;
      end
      if (claim_reserved) grant_reserved_q[in_class] <= 1'b0;

      // count resends between arrival and allocation
      for (int a = 0; a < NumAgents; a++) begin
        resend_count_q[a] <= resend_count_q[a] + BufCountW'(resend_arrive[a]) -
            BufCountW'(alloc_valid_o && head.resend && head.agent == agent_idx_t'(a));
      end
    end
  end

  // Use an agent's grants in the order they were made, so that a resend
  // never uses up a grant that is still on its way to the agent.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumQos; k++) begin
      if (wait_pop[k] && !grant_shared) begin
        reserved_agent_q[k] <= wait_head_q[k];
        shared_ahead_q[k]   <= head_shared[k] - retry_count_t'(claim_hit[k]);
      end else if (claim_base && in_reserved_match && in_class == class_t'(k)) begin
        shared_ahead_q[k] <= shared_ahead_q[k] - 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Waiters per class
  // ------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_rd_q <= '0;
      wait_wr_q <= '0;
      wait_count_q <= '0;
      for (int k = 0; k < NumQos; k++) begin
        for (int a = 0; a < NumAgents; a++) retry_count_q[k][a] <= '0;
      end
    end else begin
      for (int k = 0; k < NumQos; k++) begin
        if (wait_pop[k]) wait_rd_q[k] <= wait_ptr_add(wait_rd_q[k], 1);
        wait_wr_q[k] <= wait_ptr_add(wait_wr_q[k], int'(wait_requeue[k]) + int'(wait_push[k]));
        wait_count_q[k] <= wait_count_q[k] - WaitCountW'(wait_pop[k]) +
                           WaitCountW'(wait_requeue[k]) + WaitCountW'(wait_push[k]);
      end

      // count retries still owed a grant
      for (int k = 0; k < NumQos; k++) begin
        if (wait_pop[k] && !head_same[k]) retry_count_q[k][wait_head_q[k]] <= head_count[k] - 1'b1;
      end
      if (retry && !grant_same) retry_count_q[head.qos_class][head.agent] <= retry_old + 1'b1;
    end
  end

  // The agent granted goes back in before a new waiter of the same cycle,
  // because the grant was decided on the state before that retry.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumQos; k++) begin
      if (wait_pop[k] && int'(wait_count_q[k]) >= 2) begin
        wait_head_q[k] <= wait_mem_q[k][wait_ptr_add(wait_rd_q[k], 1)];
      end else if (wait_pop[k] || wait_count_q[k] == '0) begin
        if (wait_push[k] && !wait_requeue[k]) wait_head_q[k] <= head.agent;
      end
      if (wait_requeue[k]) wait_mem_q[k][wait_wr_q[k]] <= wait_head_q[k];
    end
    if (retry_push) wait_mem_q[head.qos_class][retry_slot] <= head.agent;
  end

  // ------------------------------------------------------------------
  // RetryAck and CreditGrant queue
  // ------------------------------------------------------------------

  rsp_flit_t grant_flit;
  rsp_flit_t retry_flit;
  logic rsp_pop;

  always_comb begin
    grant_flit = '0;
    grant_flit.op = RspCreditGrant;
    grant_flit.src = home_node(SliceId);
    grant_flit.tgt = node_t'(grant_agent);
    grant_flit.qos = qos_t'(grant_class);

    retry_flit = '0;
    retry_flit.op = RspRetryAck;
    retry_flit.src = home_node(SliceId);
    retry_flit.tgt = head.flit.src;
    retry_flit.txn = head.flit.txn;
    retry_flit.qos = qos_t'(head.qos_class);

    rsp_pop = rsp_valid_o && rsp_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_rd_q <= '0;
      rsp_wr_q <= '0;
      rsp_count_q <= '0;
    end else begin
      if (rsp_pop) rsp_rd_q <= rsp_rd_q + 1'b1;
      rsp_wr_q <= rsp_wr_q + RspPtrW'(grant_valid) + RspPtrW'(retry);
      rsp_count_q <= rsp_count_q + RspCountW'(grant_valid) + RspCountW'(retry) -
                     RspCountW'(rsp_pop);
    end
  end

  // queue a grant ahead of a retry decided in the same cycle
  always_ff @(posedge clk_i) begin
    if (grant_valid) rsp_mem_q[rsp_wr_q] <= grant_flit;
    if (retry) rsp_mem_q[rsp_wr_q+RspPtrW'(grant_valid)] <= retry_flit;
  end

  assign rsp_valid_o = rsp_count_q != '0;
  assign rsp_o = rsp_mem_q[rsp_rd_q];

  // ------------------------------------------------------------------
  // Offboarding agent's retries and grants
  // ------------------------------------------------------------------

  agent_idx_t offb_agent;
  logic offb_retry_any;
  logic offb_grant_any;
  logic offb_clear_q;

  // A grant stays outstanding until its resend has taken a tracker
  always_comb begin
    offb_agent = agent_idx_t'(offb_agent_i);
    offb_retry_any = 1'b0;
    offb_grant_any = resend_count_q[offb_agent] != '0;
    for (int k = 0; k < NumQos; k++) begin
      if (retry_count_q[k][offb_agent] != '0) offb_retry_any = 1'b1;
      if (grant_shared_q[k][offb_agent] != '0) offb_grant_any = 1'b1;
      if (grant_reserved_q[k] && reserved_agent_q[k] == offb_agent) offb_grant_any = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) offb_clear_q <= 1'b0;
    else offb_clear_q <= !offb_retry_any && !offb_grant_any;
  end

  assign offb_clear_o = offb_clear_q;

  // ------------------------------------------------------------------
  // Error report
  // ------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= alloc_valid_o && alloc_o.err != ReqOk;
    end
  end

  // The event is read only with its valid, so it loads without an enable
  always_ff @(posedge clk_i) begin
    unique case (alloc_o.err)
      ReqErrSlice: err_q.code <= ErrReqSlice;
      ReqErrOpcode: err_q.code <= ErrReqOpcode;
      ReqErrAgent: err_q.code <= ErrReqAgent;
      default: err_q.code <= ErrNone;
    endcase
    err_q.info <= '0;
    err_q.info[7:0] <= head.flit.txn;
    err_q.info[15:8] <= 8'(head.flit.src);
    err_q.info[19:16] <= head.flit.op;
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

`ifndef SYNTHESIS
  // Credits held by the sender are counted here only to check the link.
  logic [BufCountW:0] sender_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sender_q <= '0;
    else sender_q <= sender_q + (BufCountW + 1)'(credit_q) - (BufCountW + 1)'(req_valid_i);
  end

  // Count the promises of each pool apart from the available counts, from
  // the grants and the allocations of their resends.
  int promised_shared_q;
  int promised_reserved_q[NumQos];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promised_shared_q <= 0;
      for (int k = 0; k < NumQos; k++) promised_reserved_q[k] <= 0;
    end else begin
      promised_shared_q <= promised_shared_q + int'(grant_valid && grant_shared) -
                           int'(alloc_valid_o && head.resend && take_shared);
      for (int k = 0; k < NumQos; k++) begin
        promised_reserved_q[k] <= promised_reserved_q[k] + int'(wait_pop[k] && !grant_shared) -
            int'(alloc_valid_o && head.resend && !take_shared && head.qos_class == class_t'(k));
      end
    end
  end

  `SHN_ASSERT(req_with_credit_a, req_valid_i |-> sender_q != '0)
  `SHN_ASSERT(credit_bound_a, int'(sender_q) <= ReqBufDepth)
  `SHN_ASSERT(
      credit_conserved_a,
      int'(sender_q) + int'(credit_q) + int'(in_valid_q) + int'(buf_count_q) + int'(owed_q) == ReqBufDepth)
  `SHN_ASSERT(buf_no_overflow_a, !(in_valid_q && int'(buf_count_q) == ReqBufDepth))
  `SHN_ASSERT(alloc_free_a, alloc_valid_o |-> free_now[alloc_o.trk])
  `SHN_ASSERT(reserved_own_class_a,
              alloc_valid_o && ReservedMask[alloc_o.trk] |-> alloc_o.trk == trk_t'(head.qos_class))
  `SHN_ASSERT(resend_own_pool_a,
              alloc_valid_o && head.resend |-> ReservedMask[alloc_o.trk] == head.reserved)
  `SHN_ASSERT(new_take_available_a,
              new_take && !head_no_retry |-> (take_shared ? shared_ready : own_ready))
  `SHN_ASSERT(grant_has_waiter_a,
              grant_valid |-> waiting[grant_class] && head_count[grant_class] != '0)
  `SHN_ASSERT(grant_head_a,
              grant_valid |-> grant_agent == wait_mem_q[grant_class][wait_rd_q[grant_class]])
  `SHN_ASSERT(grant_available_a,
              grant_valid |-> (grant_shared ? shared_ready : reserved_ready[grant_class]))
  `SHN_ASSERT(reserved_grant_alone_a,
              grant_valid && !grant_shared |-> promised_reserved_q[grant_class] == 0)
  `SHN_ASSERT(resend_never_retried_a, !(retry && head.resend))
  `SHN_ASSERT(offb_never_retried_a, !(retry && head_no_retry))
  `SHN_ASSERT(retry_queued_a, retry |-> head.queueable)
  `SHN_ASSERT(retry_held_a, retry |=> retry_count_q[$past(head.qos_class)][$past(head.agent)] != '0)
  `SHN_ASSERT(free_busy_disjoint_a, (free_q & busy_q) == '0 && (free_q | busy_q) == '1)
  `SHN_ASSERT(grantable_busy_a, (grantable_q & ~busy_q) == '0)
  `SHN_ASSERT(avail_shared_a, int'(avail_shared_q) == $countones(free_q & SharedMask) + $countones
              (grantable_q & SharedMask) - promised_shared_q)
  `SHN_ASSERT(release_distinct_a, &trk_free_valid_i |-> trk_free_i[0] != trk_free_i[NumRelease-1])
  `SHN_ASSERT(grantable_when_busy_a,
              trk_grantable_valid_i |-> busy_now[trk_grantable_i] && !grantable_q[trk_grantable_i])
  `SHN_ASSERT(retry_count_bound_a, !(retry && !grant_same && retry_old == '1))
  `SHN_ASSERT(grant_count_bound_a,
              !(grant_valid && grant_shared && grant_shared_q[grant_class][grant_agent] == '1))
  `SHN_ASSERT(resend_count_bound_a, !(claim_valid && int'(resend_count_q[in_agent]) == ReqBufDepth))
  `SHN_ASSERT(rsp_no_overflow_a, int'(rsp_count_q) <= RspDepth)
  `SHN_ASSERT_STABLE(rsp_stable_a, rsp_valid_o, rsp_ready_i, rsp_o)
  `SHN_ASSERT_KNOWN(alloc_valid_known_a, alloc_valid_o)
  `SHN_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_o)

  for (genvar r = 0; r < NumRelease; r++) begin : gen_release_check
    `SHN_ASSERT(free_when_busy_a, trk_free_valid_i[r] |-> busy_q[trk_free_i[r]])
  end

  // A claim never takes a shared grant count below zero
  logic grant_claim_empty;

  always_comb begin
    grant_claim_empty = 1'b0;
    for (int k = 0; k < NumQos; k++) begin
      for (int a = 0; a < NumAgents; a++) begin
        if (claim_shared[k][a] && !grant_up[k][a] && grant_shared_q[k][a] == '0)
          grant_claim_empty = 1'b1;
      end
    end
  end

  `SHN_ASSERT(grant_claim_counted_a, !grant_claim_empty)

  for (genvar k = 0; k < NumQos; k++) begin : gen_class_check
    `SHN_ASSERT(wait_no_overflow_a, int'(wait_count_q[k]) <= NumAgents)
    `SHN_ASSERT(shared_ahead_counted_a,
                grant_reserved_q[k] |-> grant_shared_q[k][reserved_agent_q[k]] >= shared_ahead_q[k])
    `SHN_ASSERT(avail_reserved_a,
                int'(avail_reserved_q[k]) == int'(free_q[k]) + int'(grantable_q[k]) -
                promised_reserved_q[k])
    `SHN_ASSERT(reserved_promise_a, promised_reserved_q[k] <= 1)
  end
`endif

endmodule
