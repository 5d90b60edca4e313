// Home node shared definitions
package shn_pkg;

  import shn_cfg_pkg::*;

  // secded check bits for k data bits, extended Hamming
  function automatic int secded_bits(input int k);
    int r;
    r = 1;
    while ((1 << r) < k + r + 1) r++;
    return r + 1;
  endfunction

  // address and data
  localparam int PaW = 48;
  localparam int OffsetW = 6;
  localparam int LineW = PaW - OffsetW;
  localparam int LineBytes = 64;
  localparam int DataW = 512;
  localparam int MaxSlices = 8;
  localparam int SliceW = 3;

  // agents and nodes
  localparam int AgentW = (NumCaching > 1) ? $clog2(NumCaching) : 1;
  localparam int NodeW = $clog2(NumCaching + 1 + MaxSlices);
  localparam int IoNode = NumCaching;
  localparam int HomeBase = (1 << NodeW) - MaxSlices;

  // transaction identifiers and resources
  localparam int TxnW = 8;
  localparam int TrkW = $clog2(NumTrk);
  localparam int EvictW = $clog2(NumEvict);
  localparam int HtxnW = TrkW + 1;
  localparam int NumSlots = NumTrk + NumEvict;
  localparam int SlotW = $clog2(NumSlots);
  localparam int WbbW = $clog2(NumWbb);
  localparam int QosW = 2;
  localparam int StreamW = 4;
  localparam int AxiIdW = 8;

  // snoop filter geometry
  localparam int SfBanks = 4;
  localparam int BankW = 2;
  localparam int SetW = $clog2(SfSets);
  localparam int BankSets = SfSets / SfBanks;
  localparam int BankSetW = SetW - BankW;
  localparam int TagW = LineW - SetW;
  localparam int WayW = (SfWays > 1) ? $clog2(SfWays) : 1;
  localparam int LruW = (SfWays > 1) ? SfWays * (SfWays - 1) / 2 : 1;

  // sharer field: precise vector, or mode bit over two pointers or a coarse vector
  localparam int CoarseW = 16;
  localparam int CoarseGroup = SfPrecise ? 1 : NumCaching / CoarseW;
  localparam int CoarseShift = $clog2(CoarseGroup);
  localparam int PtrW = AgentW + 1;
  localparam int ShrW = SfPrecise ? NumCaching : 1 + ((CoarseW > 2 * PtrW) ? CoarseW : 2 * PtrW);

  // agent-to-home RSP lanes, each with its own buffer and credits
  localparam int RspInLanes = 2;

  // snoop response ports, the DAT response first and then the RSP lanes
  localparam int SnpRspPorts = RspInLanes + 1;
  // tracker releases a cycle, from the release register
  localparam int NumRelease = 2;

  // data buffer read latency, request to data
  localparam int BufRdLat = 2;

  typedef logic [LineW-1:0] line_t;
  typedef logic [NodeW-1:0] node_t;
  typedef logic [AgentW-1:0] agent_t;
  typedef logic [TxnW-1:0] txn_t;
  typedef logic [QosW-1:0] qos_t;
  typedef logic [StreamW-1:0] stream_t;
  typedef logic [TrkW-1:0] trk_t;
  typedef logic [EvictW-1:0] evict_t;
  typedef logic [HtxnW-1:0] htxn_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [WbbW-1:0] wbb_t;
  typedef logic [AxiIdW-1:0] axi_id_t;
  typedef logic [DataW-1:0] data_t;
  typedef logic [LineBytes-1:0] be_t;
  typedef logic [ShrW-1:0] shr_t;
  typedef logic [NumCaching-1:0] agent_mask_t;

  // ------------------------------------------------------------------
  // Opcodes and states
  // ------------------------------------------------------------------

  typedef enum logic [3:0] {
    ReqReadShared   = 4'd0,
    ReqReadUnique   = 4'd1,
    ReqCleanUnique  = 4'd2,
    ReqReadOnce     = 4'd3,
    ReqWriteBack    = 4'd4,
    ReqEvict        = 4'd5,
    ReqWriteFull    = 4'd6,
    ReqWritePartial = 4'd7,
    ReqAtomic       = 4'd8
  } req_op_e;

  typedef enum logic [2:0] {
    SnpSharedFwd = 3'd0,
    SnpUniqueFwd = 3'd1,
    SnpOnceFwd   = 3'd2,
    SnpInv       = 3'd3,
    SnpCleanInv  = 3'd4
  } snp_op_e;

  typedef enum logic [2:0] {
    RspRetryAck    = 3'd0,
    RspCreditGrant = 3'd1,
    RspDataReq     = 3'd2,
    RspComp        = 3'd3,
    RspSnpResp     = 3'd4,
    RspCompAck     = 3'd5
  } rsp_op_e;

  typedef enum logic [1:0] {
    DatCompData    = 2'd0,
    DatWriteData   = 2'd1,
    DatSnpRespData = 2'd2
  } dat_op_e;

  typedef enum logic [2:0] {
    AtoAdd  = 3'd0,
    AtoSwap = 3'd1,
    AtoCas  = 3'd2,
    AtoSmin = 3'd3,
    AtoSmax = 3'd4,
    AtoUmin = 3'd5,
    AtoUmax = 3'd6
  } atomic_op_e;

  // agent cache state, as granted or as reported in a snoop response
  typedef enum logic [2:0] {
    CsI = 3'd0,
    CsS = 3'd1,
    CsE = 3'd2,
    CsO = 3'd3,
    CsM = 3'd4
  } cstate_e;

  // directory state
  typedef enum logic [1:0] {
    SfI = 2'd0,
    SfS = 2'd1,
    SfE = 2'd2,
    SfO = 2'd3
  } sf_state_e;

  typedef enum logic [1:0] {
    ReqOk        = 2'd0,
    ReqErrSlice  = 2'd1,
    ReqErrOpcode = 2'd2,
    ReqErrAgent  = 2'd3
  } req_err_e;

  typedef enum logic [3:0] {
    ErrNone          = 4'd0,
    ErrSfSec         = 4'd1,
    ErrSfDed         = 4'd2,
    ErrAxiRresp      = 4'd3,
    ErrAxiBresp      = 4'd4,
    ErrReqSlice      = 4'd5,
    ErrReqOpcode     = 4'd6,
    ErrReqAgent      = 4'd7,
    ErrRspUnexpected = 4'd8,
    ErrFwdMissing    = 4'd9
  } err_code_e;

  // ------------------------------------------------------------------
  // Fabric flits
  // ------------------------------------------------------------------

  typedef struct packed {
    req_op_e op;
    node_t src;
    node_t tgt;
    txn_t txn;
    line_t addr;
    logic [OffsetW-1:0] offset;
    qos_t qos;
    logic allow_retry;
    stream_t stream;
    atomic_op_e aop;
    logic asize;
  } req_flit_t;

  typedef struct packed {
    snp_op_e op;
    node_t src;
    node_t tgt;
    txn_t txn;
    line_t addr;
    node_t fwd_node;
    txn_t fwd_txn;
  } snp_flit_t;

  typedef struct packed {
    rsp_op_e op;
    node_t src;
    node_t tgt;
    txn_t txn;
    txn_t dbid;
    cstate_e state;
    logic fwd;
    logic err;
    qos_t qos;
  } rsp_flit_t;

  typedef struct packed {
    dat_op_e op;
    node_t src;
    node_t tgt;
    txn_t txn;
    txn_t dbid;
    cstate_e state;
    logic dirty;
    logic err;
  } dat_hdr_t;

  typedef struct packed {
    dat_hdr_t hdr;
    be_t be;
    data_t data;
  } dat_flit_t;

  // ------------------------------------------------------------------
  // AXI4 master, one 512-bit beat per line
  // ------------------------------------------------------------------

  typedef struct packed {
    axi_id_t id;
    logic [PaW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ax_t;

  typedef struct packed {
    data_t data;
    be_t strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t id;
    data_t data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  // ------------------------------------------------------------------
  // Snoop-filter entry and set word
  // ------------------------------------------------------------------

  typedef struct packed {
    logic [TagW-1:0] tag;
    sf_state_e state;
    agent_t owner;
    shr_t sharers;
  } sf_entry_t;

  localparam int EntryW = $bits(sf_entry_t);
  localparam int EntryEccW = secded_bits(EntryW);
  localparam int LruEccW = secded_bits(LruW);

  typedef struct packed {
    logic [EntryEccW-1:0] ecc;
    sf_entry_t entry;
  } sf_way_t;

  typedef struct packed {
    logic [LruEccW-1:0] lru_ecc;
    logic [LruW-1:0] lru;
    sf_way_t [SfWays-1:0] ways;
  } sf_set_t;

  localparam int SetWordW = $bits(sf_set_t);

  // ------------------------------------------------------------------
  // Between units
  // ------------------------------------------------------------------

  // new tracker, ingress to tracker table, hazard and filter pipeline
  typedef struct packed {
    trk_t trk;
    req_flit_t req;
    req_err_e err;
  } alloc_t;

  // snoop job: one snoop to the owner and SnpInv to the sharers
  typedef struct packed {
    htxn_t htxn;
    line_t addr;
    logic own_valid;
    snp_op_e own_op;
    logic has_owner;
    agent_t owner;
    logic shr_valid;
    shr_t sharers;
    node_t requester;
    txn_t req_txn;
  } snp_job_t;

  // snoop response, one per snooped agent
  typedef struct packed {
    htxn_t htxn;
    node_t src;
    cstate_e state;
    logic fwd;
    logic data;
    logic dirty;
  } snp_rsp_t;

  // every response of a job has arrived
  typedef struct packed {
    htxn_t htxn;
    logic fwd;
    logic data;
    logic dirty;
  } snp_done_t;

  // filter decision at S4
  typedef struct packed {
    trk_t trk;
    logic retry;
    sf_state_e state;
    logic mem_read;
    logic ar_pushed;
    logic snp_wait;
    logic snp_pushed;
    snp_job_t job;
    logic snp2;
    snp_op_e snp2_op;
    logic fwd;
    logic send_data;
    cstate_e grant;
    logic wb_post;
    logic evict_wait;
  } sf_dec_t;

  // writeback-buffer match of a line, resolved in S3
  typedef struct packed {
    logic hit;
    logic full;
    wbb_t idx;
  } wbb_match_t;

  typedef struct packed {
    trk_t trk;
    line_t addr;
    wbb_match_t wbb;
  } sf_ar_t;

  typedef struct packed {
    trk_t trk;
    line_t addr;
  } rd_req_t;

  typedef struct packed {
    slot_t slot;
    line_t addr;
  } wr_req_t;

  typedef struct packed {
    trk_t trk;
    logic err;
    logic bypassed;
  } rd_done_t;

  // CompData header of a tracker, for memory data sent straight to the requester
  typedef struct packed {
    dat_hdr_t hdr;
    logic bypass_ok;
  } r_hdr_t;

  typedef struct packed {
    dat_hdr_t hdr;
    slot_t slot;
  } dat_slot_req_t;

  // data buffer write; fill writes only bytes whose valid bit is clear
  typedef struct packed {
    slot_t slot;
    logic fill;
    be_t be;
    data_t data;
  } buf_wr_t;

  typedef struct packed {
    data_t data;
    be_t be;
  } buf_rd_t;

  localparam int BufWrRx = 0;
  localparam int BufWrAtomic = 1;
  localparam int BufWrMem = 2;
  localparam int BufWrPorts = 3;
  localparam int BufRdEgress = 0;
  localparam int BufRdAxi = 1;
  localparam int BufRdAtomic = 2;
  localparam int BufRdPorts = 3;

  typedef struct packed {
    err_code_e code;
    logic [PaW-1:0] info;
  } err_evt_t;

  // ------------------------------------------------------------------
  // Snoop-filter eviction
  // ------------------------------------------------------------------

  // entry moved from the array to the eviction buffer
  typedef struct packed {
    line_t addr;
    sf_state_e state;
    agent_t owner;
    shr_t sharers;
  } sf_victim_t;

  // ------------------------------------------------------------------
  // Maintenance
  // ------------------------------------------------------------------

  typedef enum logic {
    MaintFlushWay   = 1'b0,
    MaintSweepAgent = 1'b1
  } maint_op_e;

  // filter pipeline operation of the lowest priority
  typedef struct packed {
    maint_op_e op;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    agent_t agent;
  } maint_op_t;

  // S4 answer; full changed nothing, more asks for the set again
  typedef struct packed {
    logic evicted;
    logic full;
    logic more;
  } maint_done_t;

  // sequencer state; the offboarding step shown in SHN_STATUS follows it
  typedef enum logic [3:0] {
    MaintIdle       = 4'd0,
    MaintFlushIssue = 4'd1,
    MaintFlushWait  = 4'd2,
    MaintFlushEvict = 4'd3,
    MaintOffbStart  = 4'd4,
    MaintOffbDrain  = 4'd5,
    MaintOffbSweep  = 4'd6,
    MaintOffbQuiet  = 4'd7,
    MaintOffbClear  = 4'd8,
    MaintOffbSnoop  = 4'd9,
    MaintFlushTaken = 4'd10
  } maint_state_e;

  // ------------------------------------------------------------------
  // Atomic unit
  // ------------------------------------------------------------------

  localparam int AtomicW = (NumAtomic > 1) ? $clog2(NumAtomic) : 1;
  localparam int AtomicDataW = 64;

  typedef logic [AtomicW-1:0] atomic_idx_t;
  typedef logic [AtomicDataW-1:0] atomic_data_t;

  // operation fields of an Atomic request
  typedef struct packed {
    atomic_op_e aop;
    logic asize;
    logic [OffsetW-1:0] offset;
  } atomic_req_t;

  // one Atomic through the arithmetic pipeline
  typedef struct packed {
    trk_t trk;
    atomic_req_t req;
    atomic_data_t value;
    atomic_data_t compare;
  } atomic_job_t;

  // new operand bytes for the slot
  typedef struct packed {
    trk_t trk;
    atomic_req_t req;
    atomic_data_t result;
  } atomic_wr_t;

  // a defined operation on a naturally aligned operand
  function automatic logic atomic_ok(input atomic_op_e aop, input logic asize,
                                     input logic [OffsetW-1:0] offset);
    logic aligned;
    aligned = asize ? offset[2:0] == 3'd0 : offset[1:0] == 2'd0;
    return aligned && aop inside {AtoAdd, AtoSwap, AtoCas, AtoSmin, AtoSmax, AtoUmin, AtoUmax};
  endfunction

  // ------------------------------------------------------------------
  // Node and identifier helpers
  // ------------------------------------------------------------------

  function automatic node_t home_node(input int slice);
    return node_t'(HomeBase + slice);
  endfunction

  function automatic logic is_caching(input node_t node);
    return int'(node) < NumCaching;
  endfunction

  function automatic htxn_t trk_htxn(input trk_t trk);
    return {1'b0, trk};
  endfunction

  function automatic htxn_t evict_htxn(input evict_t idx);
    return {1'b1, {(TrkW - EvictW) {1'b0}}, idx};
  endfunction

  function automatic slot_t trk_slot(input trk_t trk);
    return slot_t'(trk);
  endfunction

  function automatic slot_t evict_slot(input evict_t idx);
    return slot_t'(NumTrk + int'(idx));
  endfunction

  // ------------------------------------------------------------------
  // Sharer field
  // ------------------------------------------------------------------

  // Every build's field is handled in a wide form, so that the pointer and
  // coarse branches still elaborate in a precise build.
  localparam int ShrWideW = 2 * PtrW + CoarseW + NumCaching + 1;
  typedef logic [ShrWideW-1:0] shr_wide_t;

  function automatic shr_wide_t shr_widen(input shr_t shr);
    return shr_wide_t'(shr);
  endfunction

  // pointer p of a pointer-mode field: {valid, agent}
  function automatic logic [PtrW-1:0] shr_ptr(input shr_t shr, input int p);
    shr_wide_t wide;
    wide = shr_widen(shr);
    return wide[p*PtrW+:PtrW];
  endfunction

  function automatic logic shr_coarse(input shr_t shr);
    if (SfPrecise) return 1'b0;
    return shr[ShrW-1];
  endfunction

  function automatic logic shr_empty(input shr_t shr);
    return shr == '0;
  endfunction

  // every agent that may hold the line
  function automatic agent_mask_t shr_mask(input shr_t shr);
    agent_mask_t mask;
    shr_wide_t wide;
    logic [PtrW-1:0] ptr;
    wide = shr_widen(shr);
    mask = '0;
    if (SfPrecise) begin
      mask = agent_mask_t'(wide);
    end else if (shr_coarse(shr)) begin
      for (int a = 0; a < NumCaching; a++) mask[a] = wide[a>>CoarseShift];
    end else begin
      for (int p = 0; p < 2; p++) begin
        ptr = shr_ptr(shr, p);
        if (ptr[PtrW-1]) mask[ptr[AgentW-1:0]] = 1'b1;
      end
    end
    return mask;
  endfunction

  // agent recorded precisely: a precise bit or a pointer, never a coarse bit
  function automatic logic shr_precise(input shr_t shr, input agent_t agent);
    logic [PtrW-1:0] ptr;
    agent_mask_t vec;
    logic hit;
    vec = agent_mask_t'(shr_widen(shr));
    hit = 1'b0;
    if (SfPrecise) begin
      hit = vec[agent];
    end else if (!shr_coarse(shr)) begin
      for (int p = 0; p < 2; p++) begin
        ptr = shr_ptr(shr, p);
        if (ptr[PtrW-1] && ptr[AgentW-1:0] == agent) hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // add an agent; a third pointer switches the field to the coarse vector
  function automatic shr_t shr_add(input shr_t shr, input agent_t agent);
    shr_wide_t next;
    agent_mask_t vec;
    logic [PtrW-1:0] ptr0;
    logic [PtrW-1:0] ptr1;
    next = shr_widen(shr);
    if (SfPrecise) begin
      vec = agent_mask_t'(next);
      vec[agent] = 1'b1;
      next = shr_wide_t'(vec);
    end else if (shr_coarse(shr)) begin
      next[int'(agent)>>CoarseShift] = 1'b1;
    end else begin
      ptr0 = shr_ptr(shr, 0);
      ptr1 = shr_ptr(shr, 1);
      if (shr_precise(shr, agent)) begin
        next = shr_widen(shr);
      end else if (!ptr0[PtrW-1]) begin
        next[0+:PtrW] = {1'b1, agent};
      end else if (!ptr1[PtrW-1]) begin
        next[PtrW+:PtrW] = {1'b1, agent};
      end else begin
        next = '0;
        next[ShrW-1] = 1'b1;
        next[int'(ptr0[AgentW-1:0])>>CoarseShift] = 1'b1;
        next[int'(ptr1[AgentW-1:0])>>CoarseShift] = 1'b1;
        next[int'(agent)>>CoarseShift] = 1'b1;
      end
    end
    return shr_t'(next);
  endfunction

  // remove an agent recorded precisely; a coarse field is left alone
  function automatic shr_t shr_remove(input shr_t shr, input agent_t agent);
    shr_wide_t next;
    agent_mask_t vec;
    logic [PtrW-1:0] ptr;
    next = shr_widen(shr);
    if (SfPrecise) begin
      vec = agent_mask_t'(next);
      vec[agent] = 1'b0;
      next = shr_wide_t'(vec);
    end else if (!shr_coarse(shr)) begin
      for (int p = 0; p < 2; p++) begin
        ptr = shr_ptr(shr, p);
        if (ptr[PtrW-1] && ptr[AgentW-1:0] == agent) next[p*PtrW+:PtrW] = '0;
      end
    end
    return shr_t'(next);
  endfunction

  // a field naming exactly one agent, in pointer mode
  function automatic shr_t shr_single(input agent_t agent);
    return shr_add(shr_t'(0), agent);
  endfunction

  // ------------------------------------------------------------------
  // Round-robin pick over trackers or eviction entries
  // ------------------------------------------------------------------

  localparam int PickW = (NumTrk > NumEvict) ? NumTrk : NumEvict;

  // Pick the lowest set bit above the last pick, else the lowest set bit
  function automatic int rr_pick(input logic [PickW-1:0] candidates, input int last);
    int   first;
    int   next;
    logic above;
    first = 0;
    next  = 0;
    above = 1'b0;
    for (int i = PickW - 1; i >= 0; i--) begin
      if (candidates[i]) first = i;
      if (candidates[i] && i > last) begin
        next  = i;
        above = 1'b1;
      end
    end
    return above ? next : first;
  endfunction

  // ------------------------------------------------------------------
  // Lowest set bit over trackers, agents or classes
  // ------------------------------------------------------------------

  localparam int LowestIdxW = (TrkW > AgentW) ? TrkW : AgentW;
  localparam int LowestPad = 1 << LowestIdxW;

  typedef struct packed {
    logic found;
    logic several;
    logic [LowestIdxW-1:0] index;
  } lowest_t;

  // Search by halves of the vector, so that the depth grows with the log of
  // its width. A search in bit order maps to one gate per bit in series and
  // misses the clock in the large build. A narrower vector is zero-extended
  // by the caller, and the part of the tree above it folds away.
  function automatic lowest_t lowest_set(input logic [LowestPad-1:0] mask);
    logic [LowestPad-1:0] found;
    logic [LowestPad-1:0] several;
    logic [LowestIdxW-1:0] index[LowestPad];
    lowest_t result;
    found   = mask;
    several = '0;
    for (int i = 0; i < LowestPad; i++) index[i] = LowestIdxW'(i);

    // merge neighbour groups, keeping the lower one when it has a set bit
    for (int step = 1; step < LowestPad; step = step * 2) begin
      for (int i = 0; i < LowestPad; i = i + 2 * step) begin
        if (!found[i] && found[i+step]) index[i] = index[i+step];
        several[i] = several[i] || several[i+step] || (found[i] && found[i+step]);
        found[i]   = found[i] || found[i+step];
      end
    end

    result.found   = found[0];
    result.several = several[0];
    result.index   = index[0];
    return result;
  endfunction

  function automatic logic [LowestIdxW-1:0] lowest_index(input logic [LowestPad-1:0] mask);
    lowest_t result;
    result = lowest_set(mask);
    return result.index;
  endfunction

  // ------------------------------------------------------------------
  // Slice hash: XOR-fold the line address to 16 bits, then scale by the
  // slice count with a multiply, so any count from 1 to 8 needs no divider
  // ------------------------------------------------------------------

  function automatic logic [SliceW-1:0] slice_of(input line_t line, input int num_slices);
    logic [15:0] fold;
    logic [18:0] scaled;
    logic [47:0] padded;
    padded = 48'(line);
    fold = padded[15:0] ^ padded[31:16] ^ padded[47:32];
    scaled = 19'(fold) * 19'(num_slices);
    return scaled[18:16];
  endfunction

endpackage
