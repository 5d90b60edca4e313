// Top-level testbench classes
package shn_tb_pkg;
  import shn_pkg::*;
  import shn_cfg_pkg::*;

  localparam int TbSlices = 2;
  localparam int OutDepth = 12;
  localparam int GroupSize = SfPrecise ? 1 : NumCaching / CoarseW;
  localparam int MaxOutstanding = 16;

  localparam int ChReq = 0;
  localparam int ChRsp = 1;
  localparam int ChDat = 2;
  localparam int ChSnp = 0;

  // inbound credit counter of the second RSP lane
  localparam int ChRspLane1 = 3;
  localparam int InChannels = 4;

  // run-wide results
  int unsigned errors = 0;
  int unsigned completed = 0;
  longint cycle = 0;

  int unsigned seen_msgs[string];

  // print each distinct message a few times
  function automatic void fail(string msg);
    errors++;
    seen_msgs[msg] = seen_msgs.exists(msg) ? seen_msgs[msg] + 1 : 1;
    if (seen_msgs[msg] <= 2 && seen_msgs.size() <= 60) $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  function automatic void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic data_t init_data(line_t line);
    data_t d;
    for (int w = 0; w < 8; w++) d[w*64+:64] = {16'h5a00 | 16'(w), 48'(line)};
    return d;
  endfunction

  function automatic data_t random_data();
    data_t d;
    for (int w = 0; w < 16; w++) d[w*32+:32] = $urandom;
    return d;
  endfunction

  function automatic int home_slice(line_t line);
    return int'(slice_of(line, TbSlices));
  endfunction

  function automatic int percent(int p);
    return ($urandom_range(99, 0) < p) ? 1 : 0;
  endfunction

  function automatic string hex_line(line_t line);
    return $sformatf("0x%0h", {line, 6'b0});
  endfunction

  function automatic logic is_fwd_snoop(snp_op_e op);
    return op == SnpSharedFwd || op == SnpUniqueFwd || op == SnpOnceFwd;
  endfunction

  function automatic data_t merge_bytes(data_t base, data_t data, be_t be);
    data_t d;
    d = base;
    for (int b = 0; b < LineBytes; b++) if (be[b]) d[b*8+:8] = data[b*8+:8];
    return d;
  endfunction

  // one atomic operation on the operand at offset, from the operand layout of the interface
  function automatic logic [63:0] atomic_result(atomic_op_e aop, bit size64, logic [63:0] old,
                                                logic [63:0] value, logic [63:0] compare);
    logic [63:0] mask;
    logic [63:0] res;
    logic signed [63:0] so;
    logic signed [63:0] sv;
    mask = size64 ? '1 : 64'hffff_ffff;
    old = old & mask;
    value = value & mask;
    compare = compare & mask;
    so = size64 ? $signed(old) : $signed({{32{old[31]}}, old[31:0]});
    sv = size64 ? $signed(value) : $signed({{32{value[31]}}, value[31:0]});
    case (aop)
      AtoAdd: res = old + value;
      AtoSwap: res = value;
      AtoCas: res = (old == compare) ? value : old;
      AtoSmin: res = (sv < so) ? value : old;
      AtoSmax: res = (sv > so) ? value : old;
      AtoUmin: res = (value < old) ? value : old;
      AtoUmax: res = (value > old) ? value : old;
      default: res = old;
    endcase
    return res & mask;
  endfunction

  function automatic data_t atomic_line(data_t line, atomic_op_e aop, bit size64, int offset,
                                        data_t wdata, output logic [63:0] old);
    int n;
    logic [63:0] value;
    logic [63:0] compare;
    logic [63:0] res;
    data_t d;
    n = size64 ? 8 : 4;
    old = '0;
    value = '0;
    compare = '0;
    for (int b = 0; b < n; b++) begin
      old[b*8+:8] = line[(offset+b)*8+:8];
      value[b*8+:8] = wdata[(offset+b)*8+:8];
      compare[b*8+:8] = wdata[((offset^32)+b)*8+:8];
    end
    res = atomic_result(aop, size64, old, value, compare);
    d = line;
    for (int b = 0; b < n; b++) d[(offset+b)*8+:8] = res[b*8+:8];
    return d;
  endfunction

  // ------------------------------------------------------------------
  // Test knobs
  // ------------------------------------------------------------------

  class tb_cfg;
    int hop = 4;
    int jitter = 0;
    int fwd_hop = 8;
    bit mem_fixed = 1'b0;
    int mem_lat = 80;
    int mem_lat_min = 20;
    int mem_lat_max = 120;
    int b_lat = 80;
    int ar_ready_pct = 100;
    int aw_ready_pct = 100;
    int w_ready_pct = 100;
    int r_stall_pct = 0;
    int rresp_err_pct = 0;
    int bresp_err_pct = 0;
    bit credit_bp = 1'b0;
    int credit_bp_on = 200;
    int credit_bp_off = 300;

    // inbound senders pausing in stretches, and home credits reaching them late
    bit in_bp = 1'b0;
    int in_bp_on = 200;
    int in_bp_off = 300;
    int credit_lag = 0;

    // memory side: ready low and R and B held back, in long stretches
    bit axi_bp = 1'b0;
    int axi_bp_on = 400;
    int axi_bp_off = 300;

    // random traffic
    bit traffic = 1'b0;
    int num_active = 4;
    int req_pct = 10;
    int store_pct = 20;
    int load_pct = 20;
    int evict_pct = 5;
    int silent_pct = 50;
    int cu_pct = 50;
    int ru_pct = 30;
    int ro_pct = 0;
    int capacity = 4;
    int snp_rsp_extra = 0;
    int wdata_extra = 0;
    int max_out = 4;
    int qos_mix = 1;
    line_t lines[$];

    // I/O writes and atomics in random traffic
    int io_write_pct = 0;
    int io_partial_pct = 50;
    int io_atomic_pct = 0;
    int io_streams = 4;
    int cache_io_pct = 0;

    // each snoop answered this many cycles after it arrives, without holding up the channel
    int snp_delay = 0;

    // Drop a line granted with the error flag at once. The line then holds what R returned
    // with its error, which the reference model does not follow into later recalls.
    bit drop_poison = 1'b0;
  endclass

  typedef class tb_env;

  // ------------------------------------------------------------------
  // Directory model, written from the transaction table
  // ------------------------------------------------------------------

  class tb_dir;
    sf_state_e st = SfI;
    int owner = -1;
    bit [NumCaching-1:0] shr = '0;
    bit coarse = 1'b0;
    bit [CoarseW-1:0] groups = '0;

    function automatic bit [NumCaching-1:0] holders(bit [NumCaching-1:0] active);
      bit [NumCaching-1:0] m;
      m = '0;
      if (coarse) begin
        for (int a = 0; a < NumCaching; a++) m[a] = groups[a/GroupSize] & active[a];
      end else begin
        m = shr;
      end
      return m;
    endfunction

    function automatic bit precise(int a);
      return !coarse && shr[a];
    endfunction

    function automatic void add(int a);
      if (SfPrecise) begin
        shr[a] = 1'b1;
      end else if (coarse) begin
        groups[a/GroupSize] = 1'b1;
      end else if (!shr[a] && $countones(shr) >= 2) begin
        coarse = 1'b1;
        groups = '0;
        for (int b = 0; b < NumCaching; b++) if (shr[b]) groups[b/GroupSize] = 1'b1;
        groups[a/GroupSize] = 1'b1;
        shr = '0;
      end else begin
        shr[a] = 1'b1;
      end
    endfunction

    function automatic void remove(int a);
      if (!coarse) shr[a] = 1'b0;
    endfunction

    function automatic bit no_sharers();
      return coarse ? groups == '0 : shr == '0;
    endfunction

    function automatic void set_unique(int a);
      st = SfE;
      owner = a;
      shr = '0;
      coarse = 1'b0;
      groups = '0;
    endfunction

    function automatic tb_dir copy();
      tb_dir c;
      c = new();
      c.st = st;
      c.owner = owner;
      c.shr = shr;
      c.coarse = coarse;
      c.groups = groups;
      return c;
    endfunction

    function automatic void clear();
      st = SfI;
      owner = -1;
      shr = '0;
      coarse = 1'b0;
      groups = '0;
    endfunction

    function automatic string show();
      return $sformatf(
          "%s owner %0d %s %0h",
          st.name(),
          owner,
          coarse ? "groups" : "sharers",
          coarse ? NumCaching'(groups) : shr
      );
    endfunction
  endclass

  // ------------------------------------------------------------------
  // One request as seen at a slice REQ port
  // ------------------------------------------------------------------

  localparam int StPending = 0;
  localparam int StAccepted = 1;
  localparam int StRetried = 2;

  class tb_txn;
    int id;
    int slice;
    req_flit_t req;
    line_t line;
    int src;
    int status = StPending;
    bit started = 1'b0;
    bit done = 1'b0;
    bit is_err = 1'b0;
    bit inactive_src = 1'b0;
    int htxn = -1;
    longint t_req;

    // expectation at lookup
    sf_state_e found = SfI;
    int owner = -1;
    snp_op_e exp_snp[int];
    snp_op_e sent_op[int];
    snp_op_e opt_snp[int];
    bit acked[int];
    int phase2 = -1;
    snp_op_e phase2_op;
    int inv_sent = 0;
    int inv_acked = 0;
    int snp_sent = 0;
    int snp_acked = 0;
    bit expect_data = 1'b0;
    bit from_owner = 1'b0;
    bit from_mem = 1'b0;
    cstate_e grant = CsI;
    bit grant_any = 1'b0;
    bit ack_due = 1'b0;
    bit owner_wb = 1'b0;
    bit fwd_missing = 1'b0;
    tb_dir dir_before;

    // progress
    bit got_resp = 1'b0;
    bit got_ack = 1'b0;
    bit allocated = 1'b0;
    bit wdata_seen = 1'b0;
    data_t wdata;
    bit err_seen = 1'b0;

    // the order leaves free whether the request is served or refused with the error flag
    bit err_allowed = 1'b0;

    // I/O writes and atomics
    be_t wbe;
    bit recall_seen = 1'b0;
    data_t recall_data;
    bit applied = 1'b0;
    data_t old_data;
    data_t final_data;
    bit rresp_err = 1'b0;
    bit ar_seen = 1'b0;
    bit mem_written = 1'b0;
    bit b_seen = 1'b0;
    bit posted = 1'b0;
    longint t_accept = -1;
    longint t_snoop = -1;
    longint t_done = -1;

    // cover sampling
    bit cov_busy = 1'b0;
    bit cov_dirty_owner = 1'b0;
    bit cov_ar = 1'b0;

    // snoops still owed, for messages
    function automatic string missing();
      string s;
      s = "";
      foreach (exp_snp[a]) s = {s, $sformatf(" %s to %0d not sent,", exp_snp[a].name(), a)};
      if (inv_acked < inv_sent) s = {s, $sformatf(" %0d of %0d acks in", inv_acked, inv_sent)};
      return s;
    endfunction

    function automatic string name();
      return $sformatf("%s from %0d txn %0d line %s", req.op.name(), src, req.txn, hex_line(line));
    endfunction
  endclass

  // an event held until its line's order is known
  localparam int EvSnp = 0;
  localparam int EvRsp = 1;
  localparam int EvDat = 2;
  localparam int EvAr = 3;
  localparam int EvFwd = 4;

  typedef struct {
    int kind;
    int slice;
    snp_flit_t snp;
    rsp_flit_t rsp;
    dat_flit_t dat;
    line_t line;
    data_t latest;
  } tb_event_t;

  localparam int EvRspIn = 5;
  localparam int EvSnpData = 6;
  localparam int EvMemR = 7;

  typedef struct {
    line_t line;
    tb_txn t;
  } tb_wr_exp_t;

  // ------------------------------------------------------------------
  // One filter eviction as seen at the ports
  // ------------------------------------------------------------------

  class tb_evict;
    int slice;
    int idx;
    line_t line;
    sf_state_e found;
    int owner = -1;
    snp_op_e exp_snp[int];
    bit acked[int];
    int snp_sent = 0;
    int snp_acked = 0;
    bit dirty = 1'b0;
    bit done = 1'b0;
    longint t_first;

    // an offboarding removal snoops only the departing agent
    bit maybe_partial = 1'b0;
    bit optional[int];

    // a SnpCleanInv to an owner that a repair pass had not yet removed when the victim was taken
    bit optional_clean[int];

    function automatic string name();
      return $sformatf("eviction %0d of slice %0d line %s (%s)", idx, slice, hex_line(line),
                       found.name());
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------

  class tb_ref;
    tb_env env;
    tb_dir dir[line_t];
    tb_txn lineq[line_t][$];
    tb_event_t held[line_t][$];
    tb_txn by_key[int];
    tb_txn by_htxn[TbSlices][int];
    tb_wr_exp_t wr_exp[line_t][$];
    int next_id = 0;
    int retry_pending[NumCaching+1][NumQos];
    int grants[NumQos];

    // each slice keeps its own class FIFOs and grants
    int slice_pending[TbSlices][NumCaching+1][NumQos];
    int retry_fifo[TbSlices][NumQos][$];
    int grant_out[TbSlices][NumCaching+1][NumQos];
    longint retry_at[TbSlices][NumCaching+1][NumQos][$];
    int grant_seq[TbSlices][$];
    longint wait_max[NumQos];
    longint wait_sum[NumQos];
    int retries = 0;
    int resends = 0;
    int rerelated = 0;
    bit rresp_err_lines[line_t];
    int snp_data_unexpected = 0;

    // The home removes an owner that forwarded nothing in a second filter pass, but an eviction
    // can take the entry before that pass. Keep the removed owner until the line's next eviction
    // or the end of a later transaction on the line, so that the eviction may still snoop it.
    int repaired_owner[line_t];
    tb_txn repaired_by[line_t];

    // I/O writes and atomics
    tb_txn stream_q[TbSlices][NumStreams][$];
    longint stream_aw[TbSlices][NumStreams];
    tb_txn unacked_wr[line_t][$];
    tb_txn mem_order[line_t][$];
    line_t snp_line[TbSlices][int];
    int cov_io_rows[3][4];
    int cov_aop[7][2];
    int cov_overtake = 0;
    int cov_recall[2];
    int cov_io_nodata = 0;
    int cov_io_caching = 0;
    int cov_atomic_err = 0;
    int io_done_count = 0;
    tb_txn io_txns[$];

    // evictions in flight and their counts
    tb_evict evs[TbSlices][int];
    int ev_count = 0;
    bit behind_eviction[line_t];
    int pushed_back = 0;
    int ev_snoops = 0;
    int ev_dirty = 0;
    int ev_shared = 0;
    int ev_coarse = 0;
    int cov_fwd_data = 0;
    tb_evict ev_log[$];

    // offboarding in progress, and the slices that have reported its end
    int offb_agent = -1;
    longint offb_since = 0;
    bit offb_done[TbSlices];
    longint offb_done_at[TbSlices];

    // the last agent brought back after its offboarding, and the cycle it was
    int back_agent = -1;
    longint back_since = 0;

    // slices whose active bit of the offboarded agent is being set again
    bit back_set[TbSlices];

    // coverage: request type by directory state found
    int cov_rows[9][4];
    int cov_fwd_missing = 0;
    int cov_two_phase = 0;
    int cov_coarse = 0;
    int cov_wb_stale = 0;
    int cov_cu_converted = 0;
    int cov_owner_req[3];
    int cov_fwd[3][2];

    function new(tb_env e);
      env = e;
      foreach (retry_pending[a, q]) retry_pending[a][q] = 0;
      foreach (slice_pending[s, a, q]) slice_pending[s][a][q] = 0;
      foreach (grant_out[s, a, q]) grant_out[s][a][q] = 0;
      foreach (grants[q]) begin
        grants[q] = 0;
        wait_max[q] = 0;
        wait_sum[q] = 0;
      end
      foreach (cov_rows[o, s]) cov_rows[o][s] = 0;
      foreach (cov_owner_req[o]) cov_owner_req[o] = 0;
      foreach (cov_fwd[o, f]) cov_fwd[o][f] = 0;
      foreach (cov_io_rows[o, st]) cov_io_rows[o][st] = 0;
      foreach (cov_aop[o, z]) cov_aop[o][z] = 0;
      foreach (cov_recall[i]) cov_recall[i] = 0;
      foreach (stream_aw[sl, st]) stream_aw[sl][st] = 0;
    endfunction

    function automatic int key(int node, int txn);
      return node * 256 + txn;
    endfunction

    function automatic tb_dir get_dir(line_t line);
      int owner;
      if (!dir.exists(line)) begin
        dir[line] = new();
        owner = preload_owner(line);
        if (owner >= 0) dir[line].set_unique(owner);
      end
      return dir[line];
    endfunction

    // Sets filled through the backdoor: each of the first 16 tags from preload_tag that hash to
    // the slice is recorded E, owned by agent set mod 8. Entries are created only when used.
    bit preload_sets[int];
    int preload_slice = 0;
    longint preload_tag = 0;

    function automatic int preload_owner(line_t line);
      int set;
      int found;
      line_t l;
      set = int'(line[SetW-1:0]);
      if (!preload_sets.exists(set) || longint'(line >> SetW) < preload_tag) return -1;
      found = 0;
      for (longint tag = preload_tag; found < SfWays; tag++) begin
        l = line_t'((tag << SetW) | set);
        if (home_slice(l) != preload_slice) continue;
        if (l == line) return set % 8;
        found++;
      end
      return -1;
    endfunction

    // request presented at a slice
    function automatic void on_req(int slice, req_flit_t f);
      tb_txn t;
      bit [NumCaching-1:0] act;
      t = new();
      t.id = next_id++;
      t.slice = slice;
      t.req = f;
      t.line = f.addr;
      t.src = int'(f.src);
      t.t_req = cycle;
      if (!f.allow_retry) resends++;
      t.is_err = is_error_request(slice, f);
      act = active_in(slice);
      t.inactive_src = is_caching(f.src) && !act[int'(f.src)];
      if (!f.allow_retry && t.src <= NumCaching) begin
        if (grant_out[slice][t.src][f.qos] > 0) grant_out[slice][t.src][f.qos]--;
        else t.is_err = 1'b1;
      end
      if (by_key.exists(
              key(t.src, f.txn)
          ) && !by_key[key(
              t.src, f.txn
          )].done && by_key[key(
              t.src, f.txn
          )].status != StRetried)
        fail($sformatf("agent %0d reused txn %0d while outstanding", t.src, f.txn));
      by_key[key(t.src, f.txn)] = t;
      cover_arrival(this, t);
      if (t.is_err) begin
        t.ack_due = is_caching(f.src) &&
            (f.op == ReqReadShared || f.op == ReqReadUnique || f.op == ReqCleanUnique);
        return;
      end
      lineq[t.line].push_back(t);
    endfunction

    // active mask of one slice, which clears the departing agent when it reports the end
    function automatic bit [NumCaching-1:0] active_in(int slice);
      bit [NumCaching-1:0] m;
      m = env.active;
      if (offb_agent >= 0 && offb_agent < NumCaching && offb_done[slice]) m[offb_agent] = 1'b0;
      if (offb_agent >= 0 && offb_agent < NumCaching && back_set[slice]) m[offb_agent] = 1'b1;
      return m;
    endfunction

    function automatic bit is_error_request(int slice, req_flit_t f);
      bit [NumCaching-1:0] act;
      if (slice != home_slice(f.addr)) return 1'b1;
      if (int'(f.op) > int'(ReqAtomic)) return 1'b1;
      if (io_op_error(f)) return 1'b1;
      if (int'(f.src) == IoNode && !(f.op inside {ReqReadOnce, ReqWriteFull, ReqWritePartial, ReqAtomic}))
        return 1'b1;
      if (int'(f.src) > IoNode) return 1'b1;
      act = active_in(slice);
      if (is_caching(f.src) && !act[int'(f.src)]) return 1'b1;
      if (int'(f.src) == offb_agent &&
          f.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqReadOnce, ReqAtomic})
        return 1'b1;
      return 1'b0;
    endfunction

    // first live entry of a line, or null
    function automatic tb_txn head(line_t line);
      if (!lineq.exists(line)) return null;
      while (lineq[line].size() > 0) begin
        if (lineq[line][0].status == StRetried || lineq[line][0].done)
          void'(lineq[line].pop_front());
        else return lineq[line][0];
      end
      return null;
    endfunction

    function automatic bit blocked(line_t line);
      tb_txn h;
      h = head(line);
      return h != null && h.status == StPending;
    endfunction

    // start the head once it is known to be accepted, then replay held events
    function automatic void advance(line_t line);
      tb_txn h;
      tb_event_t ev;
      forever begin
        h = head(line);
        if (h == null || h.status == StPending) return;
        if (!h.started && (behind_eviction.exists(line) || evicting(line))) return;
        if (!h.started) start(h);
        if (!held.exists(line) || held[line].size() == 0) return;
        ev = held[line].pop_front();
        dispatch(ev);
      end
    endfunction

    function automatic void accept(tb_txn t);
      if (t.status == StPending) begin
        t.status = StAccepted;
        if (!t.is_err) advance(t.line);
      end
    endfunction

    function automatic void bind_htxn(tb_txn t, int htxn);
      tb_txn old;
      if (t.htxn == htxn) return;
      if (t.htxn >= 0) begin
        fail($sformatf("%s: home txn changed from %0d to %0d", t.name(), t.htxn, htxn));
        return;
      end
      if (by_htxn[t.slice].exists(htxn)) begin
        old = by_htxn[t.slice][htxn];
        if (old != t && !old.done)
          fail($sformatf(
               "tracker %0d of slice %0d reused by %s before %s completed",
               htxn,
               t.slice,
               t.name(),
               old.name()
               ));
      end
      t.htxn = htxn;
      by_htxn[t.slice][htxn] = t;
    endfunction

    // expectation from the transaction table, final state written at once
    function automatic void start(tb_txn t);
      tb_dir d;
      bit [NumCaching-1:0] hold;
      bit [NumCaching-1:0] inv;
      int r;
      sf_state_e st;
      int owner;
      bit was_coarse;
      bit [NumCaching-1:0] act;
      t.started = 1'b1;
      d = get_dir(t.line);
      t.dir_before = d.copy();
      was_coarse = d.coarse;
      r = t.src;
      st = d.st;
      owner = d.owner;
      if (st == SfO && d.no_sharers()) st = SfE;
      // Judge by the request's arrival, because the model starts a transaction only once it is
      // known to be accepted, which can be after the slice showed OFFB_DONE.
      act = active_in(t.slice);
      if (is_departing(t.slice, -1, t.t_req)) act[offb_agent] = 1'b1;
      hold = d.holders(act);
      t.found = st;
      cov_rows[int'(t.req.op)][int'(st)]++;
      if (d.coarse) cov_coarse++;
      cover_lookup(this, t, d, st, owner);

      // as if the recorded owner were absent
      if (t.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqAtomic} &&
          owner == r && st inside {SfE, SfO}) begin
        if (t.req.op != ReqAtomic) cov_owner_req[int'(t.req.op)]++;
        st = d.no_sharers() ? SfI : SfS;
        owner = -1;
        d.owner = -1;
        d.st = st;
      end
      t.owner = owner;
      inv = hold;
      if (r < NumCaching) inv[r] = 1'b0;
      if (owner >= 0) inv[owner] = 1'b0;
      for (int a = 0; a < NumCaching; a++) if (!act[a]) inv[a] = 1'b0;

      case (t.req.op)
        ReqReadShared: begin
          t.expect_data = 1'b1;
          t.ack_due = 1'b1;
          if (st == SfI) begin
            t.from_mem = 1'b1;
            t.grant = CsE;
            d.set_unique(r);
          end else if (st == SfS) begin
            t.from_mem = 1'b1;
            t.grant = CsS;
            d.add(r);
          end else begin
            t.exp_snp[owner] = SnpSharedFwd;
            t.from_owner = 1'b1;
            t.grant = CsS;
            d.st = SfO;
            d.add(r);
          end
        end
        ReqReadUnique, ReqCleanUnique: begin
          t.ack_due = 1'b1;
          if (t.req.op == ReqCleanUnique && r < NumCaching && d.precise(r) && st != SfI) begin
            for (int a = 0; a < NumCaching; a++) if (inv[a]) t.exp_snp[a] = SnpInv;
            if (owner >= 0) t.exp_snp[owner] = SnpInv;
            t.grant = CsM;
          end else begin
            if (t.req.op == ReqCleanUnique) cov_cu_converted++;
            t.expect_data = 1'b1;
            t.grant = CsE;
            if (st == SfI) begin
              t.from_mem = 1'b1;
            end else if (st == SfS) begin
              for (int a = 0; a < NumCaching; a++) if (inv[a]) t.exp_snp[a] = SnpInv;
              t.from_mem = 1'b1;
            end else if (st == SfE) begin
              t.exp_snp[owner] = SnpUniqueFwd;
              t.from_owner = 1'b1;
            end else begin
              for (int a = 0; a < NumCaching; a++) if (inv[a]) t.exp_snp[a] = SnpInv;
              if (t.exp_snp.size() > 0) begin
                t.phase2 = owner;
                t.phase2_op = SnpUniqueFwd;
                cov_two_phase++;
              end else begin
                t.exp_snp[owner] = SnpUniqueFwd;
              end
              t.from_owner = 1'b1;
            end
          end
          d.set_unique(r);
        end
        ReqReadOnce: begin
          t.expect_data = 1'b1;
          t.grant = CsI;
          if (st inside {SfE, SfO}) begin
            t.exp_snp[owner] = SnpOnceFwd;
            t.from_owner = 1'b1;
          end else begin
            t.from_mem = 1'b1;
          end
        end
        ReqWriteBack: begin
          if (owner == r && st inside {SfE, SfO}) begin
            t.owner_wb = 1'b1;
            wr_exp[t.line].push_back('{t.line, t});
            unacked_wr[t.line].push_back(t);
            if (st == SfE) d.clear();
            else begin
              d.owner = -1;
              d.st = SfS;
            end
          end else begin
            cov_wb_stale++;
          end
        end
        ReqEvict: begin
          if (owner == r && st inside {SfE, SfO}) begin
            if (st == SfE) d.clear();
            else begin
              d.owner = -1;
              d.st = SfS;
            end
          end else if (r < NumCaching && d.precise(r) && st inside {SfS, SfO}) begin
            d.remove(r);
            if (st == SfS && d.no_sharers()) d.clear();
          end
        end
        ReqWriteFull, ReqWritePartial, ReqAtomic: start_io(t, d, st, owner, inv);
        default: ;
      endcase
      if (d.st == SfS && d.no_sharers()) d.clear();
      if (d.st == SfO && d.no_sharers()) d.st = SfE;
      cover_lookup_end(this, t, d, was_coarse);

      // Each slice clears the departing agent's active bit at its own step 5, which the ports do
      // not show, so a coarse group bit may or may not snoop that agent until the end.
      if (was_coarse && is_departing(t.slice, owner, t.t_req) && t.exp_snp.exists(offb_agent) &&
          t.exp_snp[offb_agent] == SnpInv) begin
        t.opt_snp[offb_agent] = SnpInv;
        t.exp_snp.delete(offb_agent);
      end

      // A request sent before that agent came back may be looked up on either side of its active
      // writes, so a coarse group bit may or may not snoop it.
      if (was_coarse && back_agent >= 0 && owner != back_agent && t.t_req < back_since &&
          t.exp_snp.exists(back_agent) && t.exp_snp[back_agent] == SnpInv) begin
        t.opt_snp[back_agent] = SnpInv;
        t.exp_snp.delete(back_agent);
      end
      if (env.verbose)
        note($sformatf("ref: start %s found %s -> %s", t.name(), t.found.name(), d.show()));
    endfunction

    // ---------------- observed events ----------------

    function automatic void on_rsp_out(int slice, rsp_flit_t f);
      tb_txn t;
      tb_event_t ev;
      int k;
      if (f.op == RspCreditGrant) begin
        on_grant(slice, f);
        return;
      end
      k = key(int'(f.tgt), int'(f.txn));
      if (!by_key.exists(k)) begin
        fail($sformatf(
             "slice %0d sent %s to %0d txn %0d with no request", slice, f.op.name(), f.tgt, f.txn));
        return;
      end
      t = by_key[k];
      if (t.slice != slice) fail($sformatf("%s answered by slice %0d", t.name(), slice));
      if (f.op == RspRetryAck) begin
        if (t.status != StPending)
          fail($sformatf("RetryAck to %s after it was accepted", t.name()));
        if (!t.req.allow_retry) fail($sformatf("resent %s retried again", t.name()));
        if (f.qos != t.req.qos)
          fail($sformatf("RetryAck to %s carries class %0d", t.name(), f.qos));
        if (t.src == offb_agent && t.t_req > offb_since)
          fail($sformatf("RetryAck to %s during its agent's offboarding", t.name()));
        if (t.inactive_src) fail($sformatf("RetryAck to %s from an inactive agent", t.name()));
        t.status = StRetried;
        retries++;
        if (slice_pending[slice][t.src][t.req.qos] == 0)
          retry_fifo[slice][t.req.qos].push_back(t.src);
        slice_pending[slice][t.src][t.req.qos]++;
        retry_pending[t.src][t.req.qos]++;
        retry_at[slice][t.src][t.req.qos].push_back(cycle);
        if (!t.is_err) advance(t.line);
        return;
      end
      if (f.op == RspDataReq) begin
        if (t.is_err) fail($sformatf("DataReq to erroneous %s", t.name()));
        // DataReq comes at allocation, so a WriteBack starts in the model only at its Comp or its
        // memory write, either of which follows its lookup and any eviction ordered before it
        if (t.req.op == ReqWriteBack) t.allocated = 1'b1;
        else accept(t);
        bind_htxn(t, int'(f.dbid));
        if (is_io_op(t.req.op)) io_datareq(t, f);
        else if (t.req.op != ReqWriteBack) fail($sformatf("DataReq for %s", t.name()));
        return;
      end
      if (f.op != RspComp) begin
        fail($sformatf("home sent %s to an agent", f.op.name()));
        return;
      end
      if (t.is_err) begin
        if (t.req.op inside {ReqReadShared, ReqReadUnique, ReqReadOnce, ReqAtomic})
          fail($sformatf("erroneous %s answered by Comp, expected CompData", t.name()));
        if (f.state != CsI)
          fail($sformatf("erroneous %s answered with state %s", t.name(), f.state.name()));
        check_err_resp(t, f.err, int'(f.dbid), slice);
        return;
      end
      accept(t);
      ev.kind  = EvRsp;
      ev.slice = slice;
      ev.rsp   = f;
      ev.line  = t.line;
      route(ev);
    endfunction

    // take a request out of its line's order once the home has refused it
    function automatic void refuse(tb_txn t);
      t.is_err = 1'b1;
      t.ack_due = is_caching(t.req.src) &&
          (t.req.op == ReqReadShared || t.req.op == ReqReadUnique || t.req.op == ReqCleanUnique);
      foreach (lineq[t.line][i])
      if (lineq[t.line][i] == t) begin
        lineq[t.line].delete(i);
        break;
      end
      advance(t.line);
    endfunction

    function automatic void check_err_resp(tb_txn t, logic err, int htxn, int slice);
      if (t.got_resp) fail($sformatf("second response to erroneous %s", t.name()));
      if (!err) fail($sformatf("erroneous %s answered without the error flag", t.name()));
      t.got_resp = 1'b1;
      t.status   = StAccepted;
      t.err_seen = 1'b1;
      bind_htxn(t, htxn);
      try_done(t);
    endfunction

    function automatic void on_grant(int slice, rsp_flit_t f);
      int a;
      int q;
      longint waited;
      a = int'(f.tgt);
      q = int'(f.qos);
      grants[q]++;
      grant_seq[slice].push_back(q);
      if (a > NumCaching || slice_pending[slice][a][q] == 0) begin
        fail($sformatf("slice %0d CreditGrant class %0d to agent %0d without a retried request",
                       slice, q, a));
        return;
      end
      if (retry_fifo[slice][q][0] != a)
        fail($sformatf(
             "slice %0d CreditGrant class %0d to agent %0d, head of the class FIFO is agent %0d",
             slice,
             q,
             a,
             retry_fifo[slice][q][0]
             ));
      foreach (retry_fifo[slice][q][i])
      if (retry_fifo[slice][q][i] == a) begin
        retry_fifo[slice][q].delete(i);
        break;
      end
      slice_pending[slice][a][q]--;
      retry_pending[a][q]--;
      if (slice_pending[slice][a][q] > 0) retry_fifo[slice][q].push_back(a);
      grant_out[slice][a][q]++;

      // wait of the agent's oldest retry in the class
      waited = cycle - retry_at[slice][a][q].pop_front();
      wait_sum[q] += waited;
      if (waited > wait_max[q]) wait_max[q] = waited;
    endfunction

    function automatic void on_dat_out(int slice, dat_flit_t f);
      tb_txn t;
      tb_event_t ev;
      int k;
      k = key(int'(f.hdr.tgt), int'(f.hdr.txn));
      if (f.hdr.op != DatCompData) begin
        fail($sformatf("home sent %s on DAT", f.hdr.op.name()));
        return;
      end
      if (!by_key.exists(k)) begin
        fail($sformatf(
             "slice %0d sent CompData to %0d txn %0d with no request", slice, f.hdr.tgt, f.hdr.txn
             ));
        return;
      end
      t = by_key[k];
      if (!t.is_err && t.err_allowed && !t.started && f.hdr.err && f.hdr.state == CsI) refuse(t);
      if (t.is_err) begin
        if (!(t.req.op inside {ReqReadShared, ReqReadUnique, ReqReadOnce, ReqAtomic}))
          fail($sformatf("erroneous %s answered by CompData, expected Comp", t.name()));
        if (f.hdr.state != CsI || f.data != '0)
          fail($sformatf(
               "erroneous %s answered with state %s and non-zero data", t.name(), f.hdr.state.name()
               ));
        check_err_resp(t, f.hdr.err, int'(f.hdr.dbid), slice);
        return;
      end
      accept(t);
      // Take the latest value as the CompData leaves the home. The event can
      // be held behind an earlier request on the line, and the requester may
      // store to its copy before the event is replayed.
      ev.kind   = EvDat;
      ev.slice  = slice;
      ev.dat    = f;
      ev.line   = t.line;
      ev.latest = env.shadow_of(t.line);
      route(ev);
    endfunction

    // forwarded CompData, agent to agent
    function automatic void on_fwd(dat_flit_t f);
      tb_event_t ev;
      int k;
      k = key(int'(f.hdr.tgt), int'(f.hdr.txn));
      if (!by_key.exists(k)) begin
        fail($sformatf(
             "agent %0d forwarded to %0d txn %0d with no request", f.hdr.src, f.hdr.tgt, f.hdr.txn
             ));
        return;
      end
      ev.kind = EvFwd;
      ev.dat  = f;
      ev.line = by_key[k].line;
      accept(by_key[k]);
      route(ev);
    endfunction

    function automatic void do_fwd(tb_txn t, tb_event_t ev);
      dat_flit_t f;
      f = ev.dat;
      if (!is_head(t, ev, int'(f.hdr.tgt), int'(f.hdr.txn))) return;
      if (!t.from_owner) fail($sformatf("%s served by a forward, expected from memory", t.name()));
      if (int'(f.hdr.src) != t.owner)
        fail($sformatf("%s forwarded by %0d, owner is %0d", t.name(), f.hdr.src, t.owner));
      if (t.got_resp) fail($sformatf("%s got a second response", t.name()));
      if (t.phase2 >= 0 || t.inv_acked < t.inv_sent)
        fail($sformatf("%s forwarded before its invalidations were acknowledged", t.name()));
      t.got_resp = 1'b1;
      try_done(t);
    endfunction

    function automatic void on_snp(int slice, snp_flit_t f);
      tb_event_t ev;
      bit [NumCaching-1:0] act;
      act = active_in(slice);
      ev.kind  = EvSnp;
      ev.slice = slice;
      ev.snp   = f;
      ev.line  = f.addr;
      snp_line[slice][int'(f.txn)] = f.addr;
      if (int'(f.tgt) >= NumCaching) fail($sformatf("snoop %s to node %0d", f.op.name(), f.tgt));
      else if (!act[int'(f.tgt)])
        fail($sformatf("slice %0d snoop to inactive agent %0d", slice, f.tgt));

      if (is_evict_htxn(int'(f.txn))) begin
        evict_snp(slice, f);
        return;
      end

      // a forwarding snoop names its requester, which was therefore accepted
      if (is_fwd_snoop(f.op) && by_key.exists(key(int'(f.fwd_node), int'(f.fwd_txn))))
        accept(by_key[key(int'(f.fwd_node), int'(f.fwd_txn))]);
      route(ev);
    endfunction

    function automatic void on_ar(int slice, line_t line);
      tb_event_t ev;
      ev.kind  = EvAr;
      ev.slice = slice;
      ev.line  = line;
      route(ev);
    endfunction

    function automatic void route(tb_event_t ev);
      if (blocked(ev.line)) held[ev.line].push_back(ev);
      else dispatch(ev);
    endfunction

    function automatic void dispatch(tb_event_t ev);
      tb_txn h;
      h = head(ev.line);
      if (h == null || !h.started) begin
        fail($sformatf(
             "%s on line %s with no transaction in progress", ev_name(ev), hex_line(ev.line)));
        return;
      end
      case (ev.kind)
        EvSnp: do_snp(h, ev);
        EvAr: do_ar(h, ev);
        EvRsp: do_comp(h, ev);
        EvDat: do_compdata(h, ev);
        EvFwd: do_fwd(h, ev);
        EvRspIn: do_rsp_in(h, ev);
        EvSnpData: do_snp_data(h, ev);
        EvMemR: do_mem_r(h, ev);
        default: ;
      endcase
    endfunction

    function automatic string ev_name(tb_event_t ev);
      case (ev.kind)
        EvSnp: return $sformatf("%s to %0d", ev.snp.op.name(), ev.snp.tgt);
        EvAr: return "memory read";
        EvRsp: return $sformatf("%s to %0d txn %0d", ev.rsp.op.name(), ev.rsp.tgt, ev.rsp.txn);
        EvDat: return $sformatf("CompData to %0d txn %0d", ev.dat.hdr.tgt, ev.dat.hdr.txn);
        EvFwd:
        return $sformatf("forwarded CompData from %0d to %0d", ev.dat.hdr.src, ev.dat.hdr.tgt);
        EvRspIn: return $sformatf("%s from %0d", ev.rsp.op.name(), ev.rsp.src);
        EvSnpData: return $sformatf("SnpRespData from %0d", ev.dat.hdr.src);
        EvMemR: return "memory read data";
        default: return "event";
      endcase
    endfunction

    function automatic bit is_head(tb_txn h, tb_event_t ev, int node, int txn);
      if (h.src == node && int'(h.req.txn) == txn) return 1'b1;
      fail($sformatf("%s while %s is in progress on the line", ev_name(ev), h.name()));
      return 1'b0;
    endfunction

    // A request sent before an agent came back that the model started before the return may
    // still be looked up after it, when a coarse group bit also snoops the returning agent.
    function automatic bit returning_coarse(tb_txn h, int a, snp_op_e op);
      return op == SnpInv && a == back_agent && h.t_req < back_since && a != h.src &&
          a != h.owner && h.dir_before != null && h.dir_before.coarse &&
          h.dir_before.groups[a/GroupSize];
    endfunction

    function automatic void do_snp(tb_txn h, tb_event_t ev);
      snp_flit_t f;
      int a;
      f = ev.snp;
      a = int'(f.tgt);
      bind_htxn(h, int'(f.txn));
      if (h.sent_op.exists(a)) begin
        fail($sformatf("%s: second snoop %s to agent %0d", h.name(), f.op.name(), a));
        return;
      end
      if (h.exp_snp.exists(a) && h.exp_snp[a] == f.op) begin
        h.exp_snp.delete(a);
      end else if (h.opt_snp.exists(a) && h.opt_snp[a] == f.op) begin
        h.opt_snp.delete(a);
      end else if (h.phase2 == a && f.op == h.phase2_op && h.exp_snp.size() == 0) begin
        if (h.inv_acked < h.inv_sent)
          fail($sformatf(
               "%s: %s sent before every invalidation was acknowledged", h.name(), f.op.name()));
        h.phase2 = -1;
      end else if (returning_coarse(h, a, f.op)) begin
        if (env.verbose) note($sformatf("ref: %s snoops agent %0d, which came back", h.name(), a));
      end else begin
        fail($sformatf(
             "%s (found %s): unexpected %s to agent %0d", h.name(), h.found.name(), f.op.name(), a
             ));
        return;
      end
      h.sent_op[a] = f.op;
      h.snp_sent++;
      if (h.t_snoop < 0) h.t_snoop = cycle;
      if (f.op == SnpInv) h.inv_sent++;
      if (is_fwd_snoop(f.op) && (int'(f.fwd_node) != h.src || f.fwd_txn != h.req.txn))
        fail($sformatf(
             "%s: %s forwards to %0d txn %0d", h.name(), f.op.name(), f.fwd_node, f.fwd_txn));
    endfunction

    function automatic void do_ar(tb_txn h, tb_event_t ev);
      h.cov_ar = 1'b1;
      io_check_ar(h);
      if (is_io_op(h.req.op)) return;
      if (!(h.from_mem || h.fwd_missing))
        fail($sformatf("%s (found %s): memory read not expected", h.name(), h.found.name()));
    endfunction

    function automatic void do_comp(tb_txn h, tb_event_t ev);
      rsp_flit_t f;
      f = ev.rsp;
      if (!is_head(h, ev, int'(f.tgt), int'(f.txn))) return;
      bind_htxn(h, int'(f.dbid));
      if (h.got_resp) fail($sformatf("%s got a second response", h.name()));
      h.got_resp = 1'b1;
      if (h.expect_data)
        fail($sformatf("%s (found %s) got Comp, expected CompData", h.name(), h.found.name()));
      if (f.err) fail($sformatf("%s: Comp with the error flag", h.name()));
      if (h.req.op == ReqCleanUnique) begin
        if (f.state != h.grant)
          fail($sformatf("%s: Comp grants %s, expected %s", h.name(), f.state.name(), h.grant.name()
               ));
        if (h.exp_snp.size() > 0 || h.inv_acked < h.inv_sent)
          fail($sformatf(
               "%s: unique Comp before every invalidation was acknowledged%s", h.name(), h.missing()
               ));
      end
      if (h.req.op == ReqWriteBack && !h.wdata_seen)
        fail($sformatf("%s: Comp before its WriteData arrived", h.name()));
      if (is_io_op(h.req.op)) io_comp(h, f);
      try_done(h);
    endfunction

    function automatic void do_compdata(tb_txn h, tb_event_t ev);
      dat_flit_t f;
      f = ev.dat;
      if (!is_head(h, ev, int'(f.hdr.tgt), int'(f.hdr.txn))) return;
      bind_htxn(h, int'(f.hdr.dbid));
      if (h.got_resp) fail($sformatf("%s got a second response", h.name()));
      h.got_resp = 1'b1;
      if (h.req.op == ReqAtomic) begin
        io_compdata(h, f);
        try_done(h);
        return;
      end
      if (!h.expect_data) begin
        fail($sformatf("%s (found %s) got CompData, expected Comp", h.name(), h.found.name()));
        return;
      end
      if (!(h.from_mem || h.fwd_missing))
        fail($sformatf(
             "%s (found %s): CompData from home, expected a forward from %0d",
             h.name(),
             h.found.name(),
             h.owner
             ));
      if (h.exp_snp.size() > 0 || h.phase2 >= 0 || h.inv_acked < h.inv_sent)
        fail($sformatf(
             "%s (found %s): CompData before every invalidation was acknowledged%s",
             h.name(),
             h.found.name(),
             h.missing()
             ));
      if (!h.grant_any && f.hdr.state != h.grant)
        fail($sformatf(
             "%s (found %s): CompData grants %s, expected %s",
             h.name(),
             h.found.name(),
             f.hdr.state.name(),
             h.grant.name()
             ));
      if (f.hdr.dirty) fail($sformatf("%s: CompData from home marked dirty", h.name()));
      if (f.hdr.err && !rresp_err_lines.exists(h.line))
        fail($sformatf("%s: CompData with the error flag", h.name()));
      if (!f.hdr.err && f.be != '1) fail($sformatf("%s: CompData with partial bytes", h.name()));
      if (!f.hdr.err && f.data != ev.latest)
        fail($sformatf("%s: CompData from home is stale", h.name()));
      try_done(h);
    endfunction

    // responses from agents, presented at the home; req_key names the request of a CompAck
    function automatic void on_rsp_in(int slice, rsp_flit_t f, line_t line, int req_key);
      tb_event_t ev;
      tb_txn t;
      if (req_key == -2) return;
      if (req_key == -1 && f.op == RspSnpResp && is_evict_htxn(int'(f.txn))) begin
        evict_rsp(slice, int'(f.src), int'(f.txn), 1'b0, '0, 1'b0);
        return;
      end
      if (req_key >= 0 && by_key.exists(req_key) && by_key[req_key].is_err) begin
        t = by_key[req_key];
        if (f.op == RspCompAck && t.ack_due && !t.got_ack) begin
          t.got_ack = 1'b1;
          try_done(t);
        end
        return;
      end
      if (req_key < 0 && f.op == RspCompAck) return;
      if (req_key >= 0 && by_key.exists(req_key)) accept(by_key[req_key]);
      ev.kind  = EvRspIn;
      ev.slice = slice;
      ev.rsp   = f;
      ev.line  = line;
      route(ev);
    endfunction

    function automatic void do_rsp_in(tb_txn t, tb_event_t ev);
      rsp_flit_t f;
      f = ev.rsp;
      if (int'(f.txn) != t.htxn) begin
        fail($sformatf(
             "%s from %0d names home txn %0d, %s holds %0d",
             f.op.name(),
             f.src,
             f.txn,
             t.name(),
             t.htxn
             ));
        return;
      end
      if (f.op == RspCompAck) begin
        if (int'(f.src) != t.src) return;
        t.got_ack = 1'b1;
        try_done(t);
      end else if (f.op == RspSnpResp) begin
        if (!t.sent_op.exists(int'(f.src)) || t.acked.exists(int'(f.src))) return;
        t.acked[int'(f.src)] = 1'b1;
        t.snp_acked++;
        if (t.sent_op[int'(f.src)] == SnpInv) t.inv_acked++;
        if (is_fwd_snoop(t.sent_op[int'(f.src)])) begin
          cov_fwd[int'(t.sent_op[int'(f.src)])][f.fwd]++;
          cover_forward(t, t.sent_op[int'(f.src)], f.fwd ? 0 : 1);
        end
        if (is_fwd_snoop(t.sent_op[int'(f.src)]) && !f.fwd) begin
          t.fwd_missing = 1'b1;
          cov_fwd_missing++;
          // the home removes an owner that no longer holds the line
          if (t.req.op inside {ReqReadShared, ReqReadOnce} && dir.exists(t.line)) begin
            if (dir[t.line].st inside {SfE, SfO} && dir[t.line].owner == int'(f.src)) begin
              repaired_owner[t.line] = int'(f.src);
              repaired_by[t.line] = t;
              dir[t.line].owner = -1;
              if (dir[t.line].st == SfO && dir[t.line].holders('1) != '0) begin
                dir[t.line].st = SfS;
              end else begin
                dir[t.line].st = SfI;
                dir[t.line].shr = '0;
                dir[t.line].coarse = 1'b0;
                dir[t.line].groups = '0;
              end
            end
          end
        end
        if (t.sent_op[int'(f.src)] == SnpCleanInv) io_owner_nodata(t);
        try_done(t);
      end
    endfunction

    function automatic void on_dat_in(int slice, dat_flit_t f);
      tb_txn t;
      int h;
      h = int'(f.hdr.txn);
      if (f.hdr.op == DatSnpRespData && is_evict_htxn(h)) begin
        evict_rsp(slice, int'(f.hdr.src), h, 1'b1, f.data, f.hdr.dirty);
        return;
      end
      if (f.hdr.op == DatSnpRespData) begin
        on_snp_data(slice, f);
        return;
      end
      if (f.hdr.op != DatWriteData || !by_htxn[slice].exists(h)) return;
      t = by_htxn[slice][h];
      if (is_io_op(t.req.op)) begin
        io_wdata(t, f);
        return;
      end
      if (t.req.op != ReqWriteBack) return;
      t.wdata_seen = 1'b1;
      t.wdata = f.data;
      try_done(t);
    endfunction

    // SnpRespData to a forwarding snoop breaks agent rule 2: the home answers the requester from it,
    // writes it to memory and logs ErrFwdMissing
    function automatic void fwd_answered_with_data(tb_txn t, dat_flit_t f);
      tb_txn w;
      int a;
      a = int'(f.hdr.src);
      t.acked[a] = 1'b1;
      t.snp_acked++;
      t.fwd_missing = 1'b1;
      if (t.req.op == ReqReadUnique) t.grant_any = 1'b1;
      cov_fwd_data++;
      cover_forward(t, t.sent_op[a], 2);
      w = new();
      w.line = t.line;
      w.src = a;
      w.req.op = ReqWriteBack;
      w.req.src = node_t'(a);
      w.req.addr = t.line;
      w.wdata_seen = 1'b1;
      w.wdata = f.data;
      wr_exp[t.line].push_back('{t.line, w});
      try_done(t);
    endfunction

    // memory write, in line order
    function automatic void on_mem_write(int slice, line_t line, data_t data, be_t strb);
      tb_wr_exp_t w;
      tb_txn h;
      h = head(line);
      if ((!wr_exp.exists(line) || wr_exp[line].size() == 0) && h != null && !h.started &&
          h.allocated && h.wdata_seen)
        accept(h);
      if (!wr_exp.exists(line) || wr_exp[line].size() == 0) begin
        fail($sformatf(
             "slice %0d wrote memory line %s with no writeback owed", slice, hex_line(line)));
        return;
      end
      w = wr_exp[line].pop_front();
      mem_order[line].push_back(w.t);
      w.t.mem_written = 1'b1;
      if (is_io_op(w.t.req.op)) begin
        io_mem_write(w.t, data, strb);
        return;
      end
      if (!w.t.wdata_seen) fail($sformatf("%s: memory written before its WriteData", w.t.name()));
      else if (data != w.t.wdata || strb != '1)
        fail($sformatf("%s: memory write differs from its WriteData", w.t.name()));
    endfunction

    function automatic void try_done(tb_txn t);
      bit ok;
      if (t.done) return;
      if (t.is_err) ok = t.got_resp && (!t.ack_due || t.got_ack);
      else begin
        ok = t.got_resp && (!t.ack_due || t.got_ack) && t.exp_snp.size() == 0 &&
             t.phase2 < 0 && t.snp_acked == t.snp_sent;
        if (t.req.op == ReqWriteBack || is_io_op(t.req.op)) ok = ok && t.wdata_seen;
      end
      if (!ok) return;
      t.done = 1'b1;
      completed++;
      if (repaired_by.exists(t.line) && repaired_by[t.line] != t) begin
        repaired_owner.delete(t.line);
        repaired_by.delete(t.line);
      end
      cover_done(t);
      if (!t.is_err && is_io_op(t.req.op)) io_done(t);
      if (env.verbose) note($sformatf("ref: done %s", t.name()));
      if (!t.is_err) advance(t.line);
    endfunction


    // ---------------- I/O writes and atomics ----------------

    function automatic bit is_io_op(req_op_e op);
      return op inside {ReqWriteFull, ReqWritePartial, ReqAtomic};
    endfunction

    function automatic bit io_op_error(req_flit_t f);
      if (f.op != ReqAtomic) return 1'b0;
      if (int'(f.aop) > int'(AtoUmax)) return 1'b1;
      return (int'(f.offset) % (f.asize ? 8 : 4)) != 0;
    endfunction

    // snoops and expectations of a write or atomic, final state I
    function automatic void start_io(tb_txn t, tb_dir d, sf_state_e st, int owner,
                                     bit [NumCaching-1:0] inv);
      int row;

      // a caching writer that dropped its line silently is never snooped
      if (owner == t.src) begin
        owner = -1;
        st = (st == SfO && !d.no_sharers()) ? SfS : (st == SfO || st == SfE) ? SfI : st;
      end
      for (int a = 0; a < NumCaching; a++) if (inv[a]) t.exp_snp[a] = SnpInv;
      if (st inside {SfE, SfO} && owner >= 0 && env.active[owner])
        t.exp_snp[owner] = (t.req.op == ReqWriteFull) ? SnpInv : SnpCleanInv;
      t.expect_data = t.req.op == ReqAtomic;
      t.grant = CsI;
      t.from_mem = t.req.op == ReqAtomic && st inside {SfI, SfS};
      wr_exp[t.line].push_back('{t.line, t});
      unacked_wr[t.line].push_back(t);
      io_txns.push_back(t);
      row = int'(t.req.op) - int'(ReqWriteFull);
      cov_io_rows[row][int'(st)]++;
      if (t.req.op == ReqAtomic) cov_aop[int'(t.req.aop)][t.req.asize]++;
      if (t.src < NumCaching) cov_io_caching++;
      d.clear();
    endfunction

    function automatic void io_datareq(tb_txn t, rsp_flit_t f);
      int st;
      if (t.t_accept >= 0) fail($sformatf("%s got a second DataReq", t.name()));
      t.t_accept = cycle;
      if (f.state != CsI) fail($sformatf("%s: DataReq with state %s", t.name(), f.state.name()));
      if (t.req.op == ReqAtomic || t.src != IoNode) return;
      st = int'(t.req.stream);
      stream_q[t.slice][st].push_back(t);
    endfunction

    function automatic void io_wdata(tb_txn t, dat_flit_t f);
      if (t.wdata_seen) fail($sformatf("%s: second WriteData", t.name()));
      if (t.t_accept < 0) fail($sformatf("%s: WriteData before DataReq", t.name()));
      t.wdata_seen = 1'b1;
      t.wdata = f.data;
      t.wbe = f.be;
      try_done(t);
    endfunction

    function automatic void on_snp_data(int slice, dat_flit_t f);
      tb_event_t ev;
      if (!snp_line[slice].exists(int'(f.hdr.txn)) && snp_data_unexpected > 0) begin
        snp_data_unexpected--;
        return;
      end
      if (!snp_line[slice].exists(int'(f.hdr.txn))) begin
        fail($sformatf("SnpRespData from %0d names home txn %0d, never snooped", f.hdr.src,
                       f.hdr.txn));
        return;
      end
      ev.kind  = EvSnpData;
      ev.slice = slice;
      ev.dat   = f;
      ev.line  = snp_line[slice][int'(f.hdr.txn)];
      route(ev);
    endfunction

    function automatic void do_snp_data(tb_txn t, tb_event_t ev);
      dat_flit_t f;
      int a;
      f = ev.dat;
      a = int'(f.hdr.src);
      if (int'(f.hdr.txn) != t.htxn || !t.sent_op.exists(a) || t.acked.exists(a)) begin
        fail($sformatf("SnpRespData from %0d txn %0d matches nothing of %s", a, f.hdr.txn,
                       t.name()));
        return;
      end
      if (is_fwd_snoop(t.sent_op[a])) begin
        fwd_answered_with_data(t, f);
        return;
      end
      if (t.sent_op[a] != SnpCleanInv)
        fail($sformatf("%s: SnpRespData answers %s", t.name(), t.sent_op[a].name()));
      t.acked[a] = 1'b1;
      t.snp_acked++;
      t.recall_seen = 1'b1;
      t.recall_data = f.data;
      cov_recall[f.hdr.dirty]++;
      try_done(t);
    endfunction

    // the owner answered SnpCleanInv without its line
    function automatic void io_owner_nodata(tb_txn t);
      cov_io_nodata++;
      if (t.req.op == ReqAtomic) t.from_mem = 1'b1;
    endfunction

    function automatic void on_mem_r(int slice, line_t line, bit err);
      tb_event_t ev;
      if (!err) return;
      ev.kind  = EvMemR;
      ev.slice = slice;
      ev.line  = line;
      route(ev);
    endfunction

    function automatic void do_mem_r(tb_txn h, tb_event_t ev);
      if (h.req.op == ReqAtomic) h.rresp_err = 1'b1;
    endfunction

    // no read of a line between the posting of a write and its B response
    function automatic void io_check_ar(tb_txn h);
      if (unacked_wr.exists(h.line))
        foreach (unacked_wr[h.line][i])
        if (unacked_wr[h.line][i] != h && (unacked_wr[h.line][i].done ||
                                           unacked_wr[h.line][i].mem_written))
          fail($sformatf("%s: memory read of %s while %s is posted and waits for B", h.name(),
                         hex_line(h.line), unacked_wr[h.line][i].name()));
      if (!is_io_op(h.req.op)) return;
      if (h.ar_seen) fail($sformatf("%s: second memory read", h.name()));
      h.ar_seen = 1'b1;
      if (h.req.op != ReqAtomic || !h.from_mem)
        fail($sformatf("%s (found %s): memory read not expected", h.name(), h.found.name()));
    endfunction

    function automatic void on_mem_b(int slice, line_t line);
      tb_txn t;
      if (!mem_order.exists(line) || mem_order[line].size() == 0) return;
      t = mem_order[line].pop_front();
      t.b_seen = 1'b1;
      drop_unacked(t);
    endfunction

    function automatic void drop_unacked(tb_txn t);
      if (!unacked_wr.exists(t.line)) return;
      foreach (unacked_wr[t.line][i])
      if (unacked_wr[t.line][i] == t) begin
        unacked_wr[t.line].delete(i);
        break;
      end
    endfunction

    // the line after this write or atomic, once its inputs are in
    function automatic bit io_final(tb_txn t, string what);
      data_t base;
      logic [63:0] old;
      if (t.applied) return 1'b1;
      if (!t.wdata_seen || t.exp_snp.size() > 0 || t.snp_acked != t.snp_sent) begin
        fail($sformatf("%s: %s before its WriteData and snoop responses were in%s", t.name(),
                       what, t.missing()));
        return 1'b0;
      end
      base = env.shadow_of(t.line);
      if (t.recall_seen && t.recall_data != base)
        fail($sformatf("%s: recalled line differs from the latest value", t.name()));
      t.old_data = base;
      case (t.req.op)
        ReqWriteFull: t.final_data = t.wdata;
        ReqWritePartial: t.final_data = merge_bytes(base, t.wdata, t.wbe);
        default:
        t.final_data = atomic_line(base, t.req.aop, t.req.asize, int'(t.req.offset), t.wdata, old);
      endcase
      t.applied = 1'b1;
      return 1'b1;
    endfunction

    function automatic void io_mem_write(tb_txn t, data_t data, be_t strb);
      data_t after;
      be_t want;
      bit any_ok;
      if (t.rresp_err) begin
        fail($sformatf("%s wrote memory after its read failed", t.name()));
        return;
      end
      if (!io_final(t, "memory write")) return;
      if (t.src == IoNode && t.req.op != ReqAtomic) begin
        if (stream_aw[t.slice][t.req.stream] > t.t_accept)
          fail($sformatf("stream %0d of slice %0d: %s reached AW ahead of an earlier write",
                         t.req.stream, t.slice, t.name()));
        stream_aw[t.slice][t.req.stream] = t.t_accept;
      end
      want = '1;
      if (t.req.op == ReqWritePartial && !t.recall_seen) want = t.wbe;
      if (strb != want)
        fail($sformatf("%s (found %s%s): WSTRB %0h, expected %0h", t.name(), t.found.name(),
                       t.recall_seen ? ", recalled" : "", strb, want));
      after = merge_bytes(env.mem_of(t.line), data, strb);
      if (t.req.op == ReqWriteFull && t.wbe != '1) begin
        if (merge_bytes(after, t.final_data, t.wbe) != after)
          fail($sformatf("%s: memory write differs from its WriteData", t.name()));
      end else if (after != t.final_data) begin
        fail($sformatf("%s (found %s): memory line after the write is not the expected line",
                       t.name(), t.found.name()));
        if (env.verbose) note($sformatf("  got  %0h\n  want %0h", after, t.final_data));
      end
    endfunction

    function automatic void io_comp(tb_txn h, rsp_flit_t f);
      int st;
      if (f.state != CsI) fail($sformatf("%s: Comp with state %s", h.name(), f.state.name()));
      if (h.exp_snp.size() > 0 || h.snp_acked != h.snp_sent)
        fail($sformatf("%s: Comp before every snoop response%s", h.name(), h.missing()));
      if (!h.wdata_seen) fail($sformatf("%s: Comp before its WriteData arrived", h.name()));
      void'(io_final(h, "Comp"));
      if (h.src != IoNode) return;
      st = int'(h.req.stream);
      if (stream_q[h.slice][st].size() == 0 || stream_q[h.slice][st][0] != h)
        fail($sformatf("stream %0d of slice %0d: %s committed ahead of an earlier write", st,
                       h.slice, h.name()));
      foreach (stream_q[h.slice][st][i])
      if (stream_q[h.slice][st][i] == h) begin
        stream_q[h.slice][st].delete(i);
        break;
      end
      for (int o = 0; o < NumStreams; o++)
      if (o != st && stream_q[h.slice][o].size() > 0 && stream_q[h.slice][o][0].t_accept < h.t_accept)
        cov_overtake++;
    endfunction

    function automatic void io_compdata(tb_txn h, dat_flit_t f);
      if (f.hdr.state != CsI || f.hdr.dirty || f.be != '1)
        fail($sformatf("%s: CompData with state %s dirty %0d be %0h", h.name(),
                       f.hdr.state.name(), f.hdr.dirty, f.be));
      if (h.exp_snp.size() > 0 || h.snp_acked != h.snp_sent)
        fail($sformatf("%s: CompData before every snoop response%s", h.name(), h.missing()));
      if (!h.wdata_seen) fail($sformatf("%s: CompData before its WriteData arrived", h.name()));
      if (h.rresp_err) begin
        cov_atomic_err++;
        if (!f.hdr.err) fail($sformatf("%s: memory read failed, CompData without err", h.name()));
        return;
      end
      if (f.hdr.err) fail($sformatf("%s: CompData with the error flag", h.name()));
      if (!io_final(h, "CompData")) return;
      if (f.data != h.old_data)
        fail($sformatf("%s (found %s): CompData is not the line before the operation", h.name(),
                       h.found.name()));
    endfunction

    // the line takes its new value once the write or atomic completes
    function automatic void io_done(tb_txn t);
      t.t_done = cycle;
      io_done_count++;
      if (t.rresp_err) begin
        foreach (wr_exp[t.line][i])
        if (wr_exp[t.line][i].t == t) begin
          wr_exp[t.line].delete(i);
          break;
        end
        drop_unacked(t);
        return;
      end
      if (!io_final(t, "completion")) return;
      if (env.shadow_of(t.line) != t.old_data)
        fail($sformatf("%s: line changed while the write was in progress", t.name()));
      if (t.req.op == ReqWriteFull && t.wbe != '1)
        env.shadow[t.line] = merge_bytes(t.old_data, t.wdata, t.wbe);
      else env.shadow[t.line] = t.final_data;
    endfunction

    function automatic void report_io_coverage();
      string s;
      s = "cover: io rows";
      for (int o = 0; o < 3; o++)
      for (int st = 0; st < 4; st++)
      if (cov_io_rows[o][st] > 0)
        s = {s, $sformatf(" %s/%s=%0d", req_op_e'(o + int'(ReqWriteFull)), sf_state_e'(st),
                          cov_io_rows[o][st])};
      note(s);
      s = "cover: atomics";
      for (int o = 0; o < 7; o++)
      for (int z = 0; z < 2; z++)
      if (cov_aop[o][z] > 0) s = {s, $sformatf(" %s/%0d=%0d", atomic_op_e'(o), z ? 64 : 32, cov_aop[o][z])};
      note(s);
      note($sformatf(
           "cover: recalled clean/dirty=%0d/%0d owner without data=%0d stream overtakes=%0d caching writers=%0d atomic read errors=%0d",
           cov_recall[0], cov_recall[1], cov_io_nodata, cov_overtake, cov_io_caching,
           cov_atomic_err));
    endfunction

    // everything drained: nothing may be owed
    function automatic void check_drained();
      foreach (lineq[l]) begin
        foreach (lineq[l][i]) begin
          if (!lineq[l][i].done && lineq[l][i].status != StRetried)
            fail($sformatf("%s never completed", lineq[l][i].name()));
        end
      end
      foreach (held[l])
      if (held[l].size() > 0) fail($sformatf("events on line %s unmatched", hex_line(l)));
      foreach (wr_exp[l])
      if (wr_exp[l].size() > 0)
        fail($sformatf("writeback of %s never reached memory", hex_line(l)));
      foreach (by_key[k])
      if (by_key[k].is_err && !by_key[k].done)
        fail($sformatf("%s never answered", by_key[k].name()));
      for (int s = 0; s < TbSlices; s++)
      foreach (evs[s][i])
      if (!evs[s][i].done)
        fail($sformatf("%s never finished:%s", evs[s][i].name(), evict_missing(evs[s][i])));
    endfunction

    // the offboarding agent, still active in the slice at cycle since, and not the recorded owner
    function automatic bit is_departing(int slice, int owner, longint since);
      if (offb_agent < 0 || offb_agent >= NumCaching || owner == offb_agent) return 1'b0;
      if (offb_done[slice]) return since < offb_done_at[slice];
      return env.active[offb_agent];
    endfunction

    // ---------------- filter evictions ----------------

    function automatic bit is_evict_htxn(int txn);
      return txn[TrkW] == 1'b1;
    endfunction

    function automatic string evict_missing(tb_evict e);
      string s;
      s = "";
      foreach (e.exp_snp[a]) s = {s, $sformatf(" %s to %0d not sent,", e.exp_snp[a].name(), a)};
      if (e.snp_acked < e.snp_sent)
        s = {s, $sformatf(" %0d of %0d responses in", e.snp_acked, e.snp_sent)};
      return s;
    endfunction

    // A request that reaches the line while its eviction runs looks up after the eviction, and a
    // write's memory data then follows the eviction's dirty line.
    function automatic bit evicting(line_t line);
      int s;
      s = home_slice(line);
      foreach (evs[s][i]) if (!evs[s][i].done && evs[s][i].line == line) return 1'b1;
      return 1'b0;
    endfunction

    // the ports have shown something of the transaction that only its lookup can cause
    function automatic bit lookup_seen(tb_txn h);
      return h.snp_sent > 0 || h.cov_ar || h.got_resp || h.mem_written || h.posted ||
          h.recall_seen;
    endfunction

    // The model starts a head as soon as it is accepted and alone on its line, but the home may
    // place an eviction ahead of a head that has not looked up yet. Undo that start, and start the
    // head again once the eviction has ended.
    function automatic void push_back(tb_txn h);
      dir[h.line] = h.dir_before;
      h.started = 1'b0;
      h.found = SfI;
      h.owner = -1;
      h.exp_snp.delete();
      h.opt_snp.delete();
      h.phase2 = -1;
      h.expect_data = 1'b0;
      h.from_owner = 1'b0;
      h.from_mem = 1'b0;
      h.grant = CsI;
      h.grant_any = 1'b0;
      h.ack_due = 1'b0;
      h.owner_wb = 1'b0;
      foreach (wr_exp[h.line][i])
        if (wr_exp[h.line][i].t == h) begin
          wr_exp[h.line].delete(i);
          break;
        end
      foreach (unacked_wr[h.line][i])
        if (unacked_wr[h.line][i] == h) begin
          unacked_wr[h.line].delete(i);
          break;
        end
      foreach (io_txns[i])
        if (io_txns[i] == h) begin
          io_txns.delete(i);
          break;
        end
      behind_eviction[h.line] = 1'b1;
      pushed_back++;
      if (env.verbose) note($sformatf("ref: %s pushed back behind an eviction", h.name()));
    endfunction

    // The first snoop of an eviction shows that it has reached the head of its line's chain, after
    // every transaction that looked up before it and ahead of every one still waiting.
    function automatic tb_evict evict_begin(int slice, int idx, line_t line, int first_tgt);
      tb_evict e;
      tb_dir d;
      tb_txn h;
      bit [NumCaching-1:0] hold;
      bit [NumCaching-1:0] act;
      e = new();
      e.slice = slice;
      e.idx = idx;
      e.line = line;
      e.t_first = cycle;
      h = head(line);
      if (h != null && h.started && !h.done && !lookup_seen(h)) push_back(h);
      else if (h != null && h.started && !h.done)
        fail($sformatf("%s snoops while %s is in progress on the line", e.name(), h.name()));
      if (home_slice(line) != slice)
        fail($sformatf("%s: line of another slice", e.name()));
      d = get_dir(line);
      e.found = d.st;

      // take the owner of an entry evicted before its repair pass
      if (repaired_owner.exists(line)) begin
        if (d.st == SfI) begin
          e.found = SfE;
          e.owner = repaired_owner[line];
          e.exp_snp[e.owner] = SnpCleanInv;
          repaired_owner.delete(line);
          repaired_by.delete(line);
          ev_count++;
          ev_log.push_back(e);
          if (env.verbose) note($sformatf("ref: %s begins before its repair pass", e.name()));
          return e;
        end
        e.optional_clean[repaired_owner[line]] = 1'b1;
        repaired_owner.delete(line);
        repaired_by.delete(line);
      end

      if (d.st == SfI) begin
        fail($sformatf("%s: the filter does not record the line", e.name()));
        return e;
      end
      if (d.coarse) ev_coarse++;
      act = active_in(slice);
      hold = d.holders(act);
      if (d.st inside {SfE, SfO} && d.owner >= 0) begin
        e.owner = d.owner;
        hold[d.owner] = 1'b0;
        if (act[d.owner]) e.exp_snp[d.owner] = SnpCleanInv;
      end
      for (int a = 0; a < NumCaching; a++) if (hold[a]) e.exp_snp[a] = SnpInv;
      if (d.st inside {SfS, SfO}) ev_shared++;
      if (d.coarse && is_departing(slice, e.owner, cycle) && e.exp_snp.exists(offb_agent)) begin
        e.optional[offb_agent] = 1'b1;
        e.exp_snp.delete(offb_agent);
      end

      // Offboarding removes the departing agent alone unless a coarse bit covers it. Which of the
      // two it is shows once a snoop goes to another agent or the departing agent answers alone.
      if (offb_agent >= 0 && first_tgt == offb_agent && e.exp_snp.size() > 1 &&
          ((d.owner == offb_agent && d.st inside {SfE, SfO} &&
            !(d.coarse && d.groups[offb_agent/GroupSize])) || d.precise(offb_agent))) begin
        e.maybe_partial = 1'b1;
        ev_count++;
        ev_log.push_back(e);
        return e;
      end
      d.clear();
      ev_count++;
      ev_log.push_back(e);
      if (env.verbose) note($sformatf("ref: %s begins", e.name()));
      return e;
    endfunction

    function automatic void evict_snp(int slice, snp_flit_t f);
      tb_evict e;
      int idx;
      int a;
      idx = int'(f.txn) & ((1 << TrkW) - 1);
      a = int'(f.tgt);
      if (idx >= NumEvict) begin
        fail($sformatf("slice %0d snoop %s names eviction entry %0d", slice, f.op.name(), idx));
        return;
      end
      if (evs[slice].exists(idx) && !evs[slice][idx].done) begin
        e = evs[slice][idx];
        if (e.line != f.addr) begin
          fail($sformatf("%s: snoop for line %s before its responses were in", e.name(),
                         hex_line(f.addr)));
          return;
        end
      end else begin
        e = evict_begin(slice, idx, f.addr, a);
        evs[slice][idx] = e;
      end
      if (e.optional.exists(a) && f.op == SnpInv) begin
        e.optional.delete(a);
        e.exp_snp[a] = SnpInv;
      end
      if (e.optional_clean.exists(a) && f.op == SnpCleanInv && !e.exp_snp.exists(a)) begin
        e.optional_clean.delete(a);
        e.exp_snp[a] = SnpCleanInv;
      end
      if (e.acked.exists(a) || (!e.exp_snp.exists(a) && e.found != SfI)) begin
        fail($sformatf("%s: unexpected %s to agent %0d", e.name(), f.op.name(), a));
        return;
      end
      if (e.exp_snp.exists(a) && e.exp_snp[a] != f.op)
        fail($sformatf("%s: %s to agent %0d, expected %s", e.name(), f.op.name(), a,
                       e.exp_snp[a].name()));
      if (e.maybe_partial && a != offb_agent) begin
        e.maybe_partial = 1'b0;
        get_dir(e.line).clear();
      end
      e.exp_snp.delete(a);
      e.acked[a] = 1'b0;
      e.snp_sent++;
      ev_snoops++;
    endfunction

    // remove the departing agent alone, as the offboarding sweep does
    function automatic void offb_remove(tb_evict e);
      tb_dir d;
      int a;
      a = offb_agent;
      d = get_dir(e.line);
      if (d.owner == a && d.st inside {SfE, SfO}) begin
        if (d.st == SfE) d.clear();
        else begin
          d.owner = -1;
          d.st = SfS;
        end
      end else begin
        d.remove(a);
        if (d.st == SfS && d.no_sharers()) d.clear();
        if (d.st == SfO && d.no_sharers()) d.st = SfE;
      end
      e.exp_snp.delete();
      e.maybe_partial = 1'b0;
      if (env.verbose) note($sformatf("ref: %s removes agent %0d -> %s", e.name(), a, d.show()));
    endfunction

    function automatic void evict_rsp(int slice, int src, int txn, bit with_data, data_t data,
                                      bit dirty);
      tb_evict e;
      tb_txn w;
      int idx;
      idx = txn & ((1 << TrkW) - 1);
      if (!evs[slice].exists(idx) || evs[slice][idx].done || !evs[slice][idx].acked.exists(src) ||
          evs[slice][idx].acked[src]) begin
        fail($sformatf("slice %0d: snoop response from %0d to eviction %0d that did not snoop it",
                       slice, src, idx));
        return;
      end
      e = evs[slice][idx];
      e.acked[src] = 1'b1;
      e.snp_acked++;
      if (e.maybe_partial && src == offb_agent) offb_remove(e);
      if (with_data && src != e.owner)
        fail($sformatf("%s: SnpRespData from %0d, which is not the owner", e.name(), src));
      if (with_data && dirty) begin
        // recalled dirty data is owed to memory
        w = new();
        w.line = e.line;
        w.src = src;
        w.req.op = ReqWriteBack;
        w.req.src = node_t'(src);
        w.req.addr = e.line;
        w.wdata_seen = 1'b1;
        w.wdata = data;
        wr_exp[e.line].push_back('{e.line, w});
        e.dirty = 1'b1;
        ev_dirty++;
      end
      if (e.exp_snp.size() == 0 && e.snp_acked == e.snp_sent) begin
        e.done = 1'b1;
        if (env.verbose) note($sformatf("ref: %s done", e.name()));
        behind_eviction.delete(e.line);
        advance(e.line);
      end
    endfunction

    function automatic void report_coverage();
      string s;
      if (ev_count > 0)
        note($sformatf("cover: evictions=%0d snoops=%0d dirty=%0d shared=%0d coarse=%0d", ev_count,
                       ev_snoops, ev_dirty, ev_shared, ev_coarse));
      s = "cover: rows";
      for (int o = 0; o < 6; o++)
      for (int st = 0; st < 4; st++)
      if (cov_rows[o][st] > 0)
        s = {s, $sformatf(" %s/%s=%0d", req_op_e'(o), sf_state_e'(st), cov_rows[o][st])};
      note(s);
      note($sformatf(
           "cover: retries=%0d resends=%0d grants=%0d/%0d/%0d/%0d two_phase=%0d fwd_missing=%0d stale_wb=%0d cu_converted=%0d coarse=%0d",
           retries,
           resends,
           grants[0],
           grants[1],
           grants[2],
           grants[3],
           cov_two_phase,
           cov_fwd_missing,
           cov_wb_stale,
           cov_cu_converted,
           cov_coarse
           ));
      report_io_coverage();
      note($sformatf(
           "cover: owner requesting RS/RU/CU=%0d/%0d/%0d, forwarded with/without SharedFwd=%0d/%0d UniqueFwd=%0d/%0d OnceFwd=%0d/%0d",
           cov_owner_req[0],
           cov_owner_req[1],
           cov_owner_req[2],
           cov_fwd[0][1],
           cov_fwd[0][0],
           cov_fwd[1][1],
           cov_fwd[1][0],
           cov_fwd[2][1],
           cov_fwd[2][0]
           ));
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Behavioral MOESI caching agent
  // ------------------------------------------------------------------

  typedef struct {
    cstate_e st;
    bit dirty;
    bit poison;
    data_t data;
  } tb_cline_t;

  typedef struct {
    req_op_e op;
    line_t line;
    int slice;
    qos_t qos;
    bit retried;
    bit resent;
    bit expect_err;
    longint issued;
  } tb_oreq_t;

  typedef struct {
    rsp_flit_t flit;
    int slice;
    line_t line;
    int req_key;
    longint due;
  } tb_ack_t;

  typedef struct {
    int seq;
    req_op_e op;
    line_t line;
    int slice;
    int stream;
    data_t data;
    be_t be;
    atomic_op_e aop;
    bit asize;
    int offset;
    bit expect_err;
  } tb_io_op_t;

  class tb_agent;
    tb_env env;
    int id;
    tb_cline_t cache[line_t];
    tb_cline_t wbuf[line_t];
    tb_oreq_t reqs[int];
    int line_txn[line_t];
    int retry_q[TbSlices][NumQos][$];
    int next_txn = 0;
    bit enabled = 1'b0;
    int done_count = 0;
    int sticky_line_pct = 0;
    bit hammer = 1'b0;
    line_t hammer_line;
    bit stream = 1'b0;
    int stream_slice = 0;
    int stream_max = 4;
    qos_t stream_qos = 0;
    line_t stream_next;
    bit drop_fills = 1'b0;
    int poison_dropped = 0;
    longint last_done = 0;
    tb_io_op_t wops[int];
    int io_done = 0;

    // per-agent answer delays
    int snp_delay = 0;
    int wdata_delay = 0;
    int resp_delay = 0;

    // CompAck held in the agent, so that a later CompAck never waits behind it on the link
    int ack_delay = 0;
    tb_ack_t ack_wait[$];

    // break agent rule 2: answer a forwarding snoop with SnpRespData to the home
    bit fwd_as_data = 1'b0;
    snp_flit_t snp_wait[$];
    longint snp_due[$];

    function new(tb_env e, int i);
      env = e;
      id = i;
      // Give each agent its own 64K-line block, which holds 32K consecutive lines of each of two
      // slices, and stagger the starting sets so that no set collects more than 16 lines.
      stream_next = line_t'(42'h100000 + i * 42'h10000 + i * 42'h80);
    endfunction

    function automatic node_t node();
      return node_t'(id);
    endfunction

    function automatic bit busy(line_t line);
      return line_txn.exists(line) || wbuf.exists(line);
    endfunction

    function automatic int alloc_txn();
      for (int i = 0; i < 256; i++) begin
        next_txn = (next_txn + 1) % 256;
        if (!reqs.exists(next_txn)) return next_txn;
      end
      return -1;
    endfunction

    function automatic int outstanding();
      return reqs.size();
    endfunction

    // send a request; WriteBack and Evict move the line to the writeback buffer
    function automatic int issue(req_op_e op, line_t line, qos_t qos = 0, int slice = -1,
                                 bit expect_err = 0);
      tb_oreq_t o;
      req_flit_t f;
      int txn;
      txn = alloc_txn();
      if (txn < 0) return -1;
      o.op = op;
      o.line = line;
      o.slice = slice < 0 ? home_slice(line) : slice;
      o.qos = qos;
      o.retried = 0;
      o.resent = 0;
      o.expect_err = expect_err;
      o.issued = cycle;
      reqs[txn] = o;
      line_txn[line] = txn;
      if (op == ReqWriteBack || op == ReqEvict) begin
        if (!cache.exists(line)) fail($sformatf("agent %0d evicts a line it does not hold", id));
        else begin
          wbuf[line] = cache[line];
          cache.delete(line);
        end
      end
      send_req(txn, 1'b1);
      return txn;
    endfunction

    function automatic void send_req(int txn, bit allow_retry);
      req_flit_t f;
      f = '0;
      f.op = reqs[txn].op;
      f.src = node();
      f.tgt = home_node(reqs[txn].slice);
      f.txn = txn_t'(txn);
      f.addr = reqs[txn].line;
      f.qos = reqs[txn].qos;
      f.allow_retry = allow_retry;
      if (wops.exists(txn)) begin
        f.aop = wops[txn].aop;
        f.asize = wops[txn].asize;
        f.offset = 6'(wops[txn].offset);
      end
      env.send_req(reqs[txn].slice, f);
    endfunction

    function automatic void finish(int txn);
      line_t line;
      line = reqs[txn].line;
      reqs.delete(txn);
      if (line_txn.exists(line) && line_txn[line] == txn) line_txn.delete(line);
      done_count++;
      last_done = cycle;
    endfunction

    // write or atomic to a line this agent does not hold
    function automatic int io_request(req_op_e op, line_t line, data_t data, be_t be,
                                      atomic_op_e aop = AtoAdd, bit size64 = 0, int offset = 0);
      tb_io_op_t o;
      int txn;
      if (cache.exists(line) || busy(line)) return -1;
      txn = alloc_txn();
      if (txn < 0) return -1;
      o.seq = 0;
      o.op = op;
      o.line = line;
      o.slice = home_slice(line);
      o.stream = 0;
      o.data = data;
      o.be = be;
      o.aop = aop;
      o.asize = size64;
      o.offset = offset;
      o.expect_err = 0;
      reqs[txn] = '{op, line, o.slice, 0, 0, 0, 0, cycle};
      line_txn[line] = txn;
      wops[txn] = o;
      send_req(txn, 1'b1);
      return txn;
    endfunction

    function automatic void io_finish(int txn, logic err);
      if (err && !reqs[txn].expect_err && !env.atomic_err_allowed(wops[txn].op, reqs[txn].line))
        fail($sformatf("agent %0d: %s answered with the error flag", id, wops[txn].op.name()));
      io_done++;
      wops.delete(txn);
      finish(txn);
    endfunction

    function automatic void random_io(line_t line);
      be_t be;
      bit size64;
      case ($urandom_range(2, 0))
        0: void'(io_request(ReqWriteFull, line, random_data(), '1));
        1: begin
          be = {$urandom, $urandom};
          void'(io_request(ReqWritePartial, line, random_data(), be));
        end
        default: begin
          size64 = percent(50);
          void'(io_request(ReqAtomic, line, random_data(), '0, atomic_op_e'($urandom_range(6, 0)),
                           size64, $urandom_range(size64 ? 7 : 15, 0) * (size64 ? 8 : 4)));
        end
      endcase
    endfunction

    function automatic void send_ack(int txn, int htxn);
      rsp_flit_t r;
      tb_ack_t w;
      r = '0;
      r.op = RspCompAck;
      r.src = node();
      r.tgt = home_node(reqs[txn].slice);
      r.txn = txn_t'(htxn);
      if (ack_delay > 0) begin
        w.flit = r;
        w.slice = reqs[txn].slice;
        w.line = reqs[txn].line;
        w.req_key = env.ref_model.key(id, txn);
        w.due = cycle + ack_delay;
        ack_wait.push_back(w);
        return;
      end
      env.send_rsp(reqs[txn].slice, r, reqs[txn].line, env.ref_model.key(id, txn));
    endfunction

    function automatic void ack_tick();
      tb_ack_t w;
      while (ack_wait.size() > 0 && ack_wait[0].due <= cycle) begin
        w = ack_wait.pop_front();
        env.send_rsp(w.slice, w.flit, w.line, w.req_key);
      end
    endfunction

    // home responses
    function automatic void on_rsp(rsp_flit_t f);
      int txn;
      int q;
      int s;
      dat_flit_t d;
      txn = int'(f.txn);
      if (f.op == RspCreditGrant) begin
        q = int'(f.qos);
        s = int'(f.src) - int'(home_node(0));
        if (s < 0 || s >= TbSlices || retry_q[s][q].size() == 0) begin
          fail($sformatf("agent %0d got CreditGrant class %0d from node %0d with nothing to resend",
                         id, q, f.src));
          return;
        end
        txn = retry_q[s][q].pop_front();
        reqs[txn].resent = 1'b1;
        send_req(txn, 1'b0);
        return;
      end
      if (!reqs.exists(txn)) begin
        fail($sformatf("agent %0d got %s for idle txn %0d", id, f.op.name(), txn));
        return;
      end
      case (f.op)
        RspRetryAck: begin
          reqs[txn].retried = 1'b1;
          retry_q[reqs[txn].slice][reqs[txn].qos].push_back(txn);
        end
        RspDataReq: begin
          if (wops.exists(txn)) begin
            d = '0;
            d.hdr.op = DatWriteData;
            d.hdr.src = node();
            d.hdr.tgt = home_node(reqs[txn].slice);
            d.hdr.txn = f.dbid;
            d.be = wops[txn].be;
            d.data = wops[txn].data;
            env.send_dat(reqs[txn].slice, d, env.cfg.wdata_extra);
            return;
          end
          if (reqs[txn].op != ReqWriteBack || !wbuf.exists(reqs[txn].line)) begin
            fail($sformatf("agent %0d got DataReq for %s", id, reqs[txn].op.name()));
            return;
          end
          d = '0;
          d.hdr.op = DatWriteData;
          d.hdr.src = node();
          d.hdr.tgt = home_node(reqs[txn].slice);
          d.hdr.txn = f.dbid;
          d.hdr.dirty = 1'b1;
          d.be = '1;
          d.data = wbuf[reqs[txn].line].data;
          env.send_dat(reqs[txn].slice, d, env.cfg.wdata_extra + wdata_delay);
        end
        RspComp: on_comp(txn, f);
        default: fail($sformatf("agent %0d got %s", id, f.op.name()));
      endcase
    endfunction

    function automatic void on_comp(int txn, rsp_flit_t f);
      tb_oreq_t o;
      o = reqs[txn];
      if (wops.exists(txn)) begin
        if (o.op == ReqAtomic) fail($sformatf("agent %0d: Atomic answered by Comp", id));
        io_finish(txn, f.err);
        return;
      end
      case (o.op)
        ReqWriteBack, ReqEvict: begin
          wbuf.delete(o.line);
          finish(txn);
        end
        ReqCleanUnique: begin
          if (!f.err) begin
            if (!cache.exists(o.line)) begin
              fail($sformatf(
                   "agent %0d: Comp for CleanUnique of %s after its copy was invalidated",
                   id,
                   hex_line(
                       o.line
                   )
                   ));
            end else begin
              cache[o.line].st = CsM;
              cache[o.line].dirty = 1'b1;
            end
          end else if (cache.exists(o.line) && !o.expect_err) begin
            fail($sformatf("agent %0d: CleanUnique answered with the error flag", id));
          end
          send_ack(txn, int'(f.dbid));
          finish(txn);
        end
        default: begin
          if (!f.err) fail($sformatf("agent %0d: %s answered by Comp", id, o.op.name()));
          if (o.op inside {ReqReadShared, ReqReadUnique}) send_ack(txn, int'(f.dbid));
          finish(txn);
        end
      endcase
    endfunction

    function automatic void on_dat(dat_flit_t f);
      int txn;
      tb_oreq_t o;
      tb_cline_t c;
      txn = int'(f.hdr.txn);
      if (f.hdr.op != DatCompData || !reqs.exists(txn)) begin
        fail($sformatf("agent %0d got %s for idle txn %0d", id, f.hdr.op.name(), txn));
        return;
      end
      o = reqs[txn];
      if (wops.exists(txn) && o.op == ReqAtomic) begin
        io_finish(txn, f.hdr.err);
        return;
      end
      if (!(o.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique})) begin
        fail($sformatf("agent %0d got CompData for %s", id, o.op.name()));
        return;
      end
      if (!(f.hdr.err && o.expect_err)) begin
        c.st = f.hdr.state;
        c.dirty = f.hdr.dirty || f.hdr.state == CsM;
        c.poison = f.hdr.err;
        c.data = f.data;
        if (f.hdr.state == CsI || f.hdr.state == CsO)
          fail($sformatf("agent %0d granted %s", id, f.hdr.state.name()));
        if (!c.poison && c.data != env.shadow_of(o.line))
          fail($sformatf(
               "agent %0d: CompData for %s of %s is stale", id, o.op.name(), hex_line(o.line)));

        // A line granted with the error flag leaves silently, which agent rule 5 allows for S
        // and E only.
        if (c.poison && cfg_drop_poison()) begin
          if (!(c.st inside {CsS, CsE}))
            fail($sformatf(
                 "agent %0d: %s granted %s with the error flag", id, hex_line(o.line), c.st.name()
                 ));
          poison_dropped++;
        end

        // drop the old copy with the fill, because the home now records the grant
        if (!stream && !drop_fills && !(c.poison && cfg_drop_poison())) cache[o.line] = c;
        else cache.delete(o.line);
      end
      send_ack(txn, int'(f.hdr.dbid));
      finish(txn);
    endfunction

    // take a snoop now, or after the agent's snoop delay
    function automatic void take_snp(snp_flit_t f);
      if (snp_delay == 0 && snp_wait.size() == 0) begin
        on_snp(f);
        return;
      end
      snp_wait.push_back(f);
      snp_due.push_back(cycle + snp_delay);
    endfunction

    function automatic void snp_tick();
      while (snp_wait.size() > 0 && snp_due[0] <= cycle) begin
        void'(snp_due.pop_front());
        on_snp(snp_wait.pop_front());
      end
    endfunction

    // snoops, answered at once from the cache or the writeback buffer
    function automatic void on_snp(snp_flit_t f);
      tb_cline_t c;
      bit was_dirty;
      bit in_wbuf;
      bit held;
      bit owned;
      rsp_flit_t r;
      dat_flit_t d;
      int slice;
      slice = int'(f.src) - HomeBase;
      in_wbuf = wbuf.exists(f.addr);
      cover_snoop(this, f, in_wbuf);
      held = in_wbuf || cache.exists(f.addr);
      if (in_wbuf) c = wbuf[f.addr];
      else if (held) c = cache[f.addr];
      else begin
        c.st = CsI;
        c.dirty = 1'b0;
        c.poison = 1'b0;
        c.data = '0;
      end
      owned = c.st inside {CsE, CsM, CsO};
      r = '0;
      r.op = RspSnpResp;
      r.src = node();
      r.tgt = f.src;
      r.txn = f.txn;
      d = '0;
      d.hdr.src = node();
      d.hdr.tgt = f.fwd_node;
      d.hdr.txn = f.fwd_txn;
      d.hdr.dbid = f.txn;
      d.hdr.err = c.poison;
      d.be = '1;
      d.data = c.data;
      was_dirty = c.dirty || c.st == CsM;
      case (f.op)
        SnpSharedFwd: begin
          if (owned) begin
            d.hdr.op = DatCompData;
            d.hdr.state = CsS;
            if (!fwd_as_data) env.send_fwd(d);
            c.dirty = c.dirty || c.st == CsM;
            c.st = CsO;
            r.fwd = !fwd_as_data;
          end
          r.state = c.st;
        end
        SnpUniqueFwd: begin
          if (owned) begin
            d.hdr.op = DatCompData;
            d.hdr.state = (c.dirty || c.st == CsM) ? CsM : CsE;
            d.hdr.dirty = c.dirty || c.st == CsM;
            if (!fwd_as_data) env.send_fwd(d);
            r.fwd = !fwd_as_data;
          end
          c.st = CsI;
          r.state = CsI;
        end
        SnpOnceFwd: begin
          if (owned) begin
            d.hdr.op = DatCompData;
            d.hdr.state = CsI;
            if (!fwd_as_data) env.send_fwd(d);
            r.fwd = !fwd_as_data;
          end
          r.state = c.st;
        end
        SnpInv: begin
          c.st = CsI;
          r.state = CsI;
        end
        SnpCleanInv: begin
          if (owned) begin
            d.hdr.op = DatSnpRespData;
            d.hdr.tgt = f.src;
            d.hdr.txn = f.txn;
            d.hdr.dirty = c.dirty || c.st == CsM;
            env.snoop_answer_dat(slice, d, resp_delay);
          end
          c.st = CsI;
          r.state = CsI;
        end
        default: fail($sformatf("agent %0d got snoop opcode %0d", id, f.op));
      endcase
      if (is_fwd_snoop(f.op) && owned && fwd_as_data) begin
        d.hdr.op = DatSnpRespData;
        d.hdr.tgt = f.src;
        d.hdr.txn = f.txn;
        d.hdr.dbid = '0;
        d.hdr.state = r.state;
        d.hdr.dirty = was_dirty;
        env.snoop_answer_dat(slice, d, resp_delay);
      end else if (!(f.op == SnpCleanInv && owned)) begin
        env.snoop_answer_rsp(slice, r, f.addr, resp_delay);
      end
      if (in_wbuf) wbuf[f.addr] = c;
      else if (held && c.st == CsI) cache.delete(f.addr);
      else if (held) cache[f.addr] = c;
    endfunction

    function automatic bit cfg_drop_poison();
      return env.cfg.drop_poison;
    endfunction

    // store to a line held E or M
    function automatic bit store(line_t line);
      if (!cache.exists(line) || !(cache[line].st inside {CsE, CsM})) return 0;
      cache[line].data = random_data();
      cache[line].st = CsM;
      cache[line].dirty = 1'b1;
      cache[line].poison = 1'b0;
      env.shadow[line] = cache[line].data;
      return 1;
    endfunction

    function automatic void load(line_t line);
      if (!cache.exists(line) || cache[line].poison) return;
      if (cache[line].data != env.shadow_of(line))
        fail($sformatf(
             "agent %0d: load of %s (%s) returns a stale value",
             id,
             hex_line(
                 line
             ),
             cache[line].st.name()
             ));
    endfunction

    // give a line up: WriteBack when dirty, Evict or silent drop when clean
    function automatic void evict(line_t line, int silent_pct);
      tb_cline_t c;
      c = cache[line];
      if (c.st == CsM || (c.st == CsO && c.dirty)) void'(issue(ReqWriteBack, line));
      else if (c.st == CsO) void'(issue(ReqEvict, line));
      else if (percent(silent_pct)) cache.delete(line);
      else void'(issue(ReqEvict, line));
    endfunction

    function automatic bit pick_cached(output line_t line, input bit idle_only);
      line_t keys[$];
      foreach (cache[l]) if (!idle_only || !busy(l)) keys.push_back(l);
      if (keys.size() == 0) return 0;
      line = keys[$urandom_range(keys.size()-1, 0)];
      return 1;
    endfunction

    // random traffic, one action a cycle at most
    function automatic void step();
      tb_cfg cfg;
      line_t line;
      qos_t  qos;
      cfg = env.cfg;
      if (!enabled) return;
      if (stream) begin
        if (outstanding() < stream_max) begin
          line = env.next_line(stream_slice, stream_next);
          stream_next = line + 1;
          void'(issue(ReqReadShared, line, stream_qos));
        end
        return;
      end
      if (hammer) begin
        if (!busy(hammer_line) && !cache.exists(hammer_line) && outstanding() == 0)
          void'(issue(ReqReadUnique, hammer_line));
        else if (cache.exists(hammer_line)) void'(store(hammer_line));
        return;
      end
      if (percent(cfg.load_pct) && pick_cached(line, 0)) load(line);
      if (!cfg.traffic) return;
      if (percent(cfg.store_pct) && pick_cached(line, 1)) void'(store(line));
      if (!percent(cfg.req_pct) || outstanding() >= cfg.max_out) return;
      if (cfg.cache_io_pct > 0 && cfg.lines.size() > 0 && percent(cfg.cache_io_pct)) begin
        random_io(cfg.lines[$urandom_range(cfg.lines.size()-1, 0)]);
        return;
      end
      qos = qos_t'($urandom_range(cfg.qos_mix - 1, 0));
      if ((cache.size() >= cfg.capacity || percent(cfg.evict_pct)) && pick_cached(line, 1)) begin
        evict(line, cfg.silent_pct);
        return;
      end
      if (cfg.lines.size() == 0) return;
      line = cfg.lines[$urandom_range(cfg.lines.size()-1, 0)];
      if (busy(line)) return;
      if (cache.exists(line)) begin
        if (cache[line].st == CsS && percent(cfg.cu_pct)) void'(issue(ReqCleanUnique, line, qos));
        else if (cache[line].st == CsS && percent(cfg.ru_pct))
          void'(issue(ReqReadUnique, line, qos));
        return;
      end
      if (cache.size() >= cfg.capacity) return;
      if (percent(cfg.ru_pct)) void'(issue(ReqReadUnique, line, qos));
      else void'(issue(ReqReadShared, line, qos));
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Behavioral I/O agent
  // ------------------------------------------------------------------

  class tb_io_agent;
    tb_env env;
    tb_oreq_t reqs[int];
    int line_txn[line_t];
    int retry_q[TbSlices][NumQos][$];
    int next_txn = 0;
    bit enabled = 1'b0;
    int done_count = 0;

    // writes and atomics, by txn while outstanding and by sequence number after
    tb_io_op_t ops[int];
    tb_io_op_t stream_q[NumStreams][$];
    int stream_last[NumStreams];
    int stream_last_slice[NumStreams];
    bit stream_accepted[NumStreams];
    bit stream_done[NumStreams];
    int next_seq = 0;
    longint issued_at[int];
    longint accepted_at[int];
    longint done_at[int];
    data_t result[int];
    bit result_err[int];
    int writes_done = 0;
    int atomics_done = 0;
    data_t last_read[line_t];
    int retried = 0;

    function new(tb_env e);
      env = e;
      foreach (stream_last[s]) begin
        stream_last[s] = -1;
        stream_last_slice[s] = -1;
        stream_accepted[s] = 1'b1;
        stream_done[s] = 1'b1;
      end
    endfunction

    function automatic int issue(req_op_e op, line_t line, qos_t qos = 0, int slice = -1,
                                 bit expect_err = 0);
      tb_oreq_t o;
      int txn;
      txn = -1;
      for (int i = 0; i < 256; i++) begin
        next_txn = (next_txn + 1) % 256;
        if (!reqs.exists(next_txn)) begin
          txn = next_txn;
          break;
        end
      end
      if (txn < 0) return -1;
      o = '{op, line, slice < 0 ? home_slice(line) : slice, qos, 0, 0, expect_err, cycle};
      reqs[txn] = o;
      line_txn[line] = txn;
      send_req(txn, 1'b1);
      return txn;
    endfunction

    function automatic void send_req(int txn, bit allow_retry);
      req_flit_t f;
      f = '0;
      f.op = reqs[txn].op;
      f.src = node_t'(IoNode);
      f.tgt = home_node(reqs[txn].slice);
      f.txn = txn_t'(txn);
      f.addr = reqs[txn].line;
      f.qos = reqs[txn].qos;
      f.allow_retry = allow_retry;
      if (ops.exists(txn)) begin
        f.stream = stream_t'(ops[txn].stream);
        f.aop = ops[txn].aop;
        f.asize = ops[txn].asize;
        f.offset = 6'(ops[txn].offset);
      end
      env.send_req(reqs[txn].slice, f);
    endfunction

    function automatic void on_rsp(rsp_flit_t f);
      int txn;
      int s;
      txn = int'(f.txn);
      if (f.op == RspCreditGrant) begin
        s = int'(f.src) - int'(home_node(0));
        if (s < 0 || s >= TbSlices || retry_q[s][f.qos].size() == 0) begin
          fail("I/O agent got CreditGrant with nothing to resend");
          return;
        end
        txn = retry_q[s][f.qos].pop_front();
        reqs[txn].resent = 1'b1;
        send_req(txn, 1'b0);
        return;
      end
      if (!reqs.exists(txn)) begin
        fail($sformatf("I/O agent got %s for idle txn %0d", f.op.name(), txn));
        return;
      end
      if (f.op == RspRetryAck) begin
        retry_q[reqs[txn].slice][reqs[txn].qos].push_back(txn);
        if (ops.exists(txn)) retried++;
      end else if (ops.exists(txn)) op_rsp(txn, f);
      else if (f.op == RspComp) begin
        if (!f.err) fail("I/O agent: ReadOnce answered by Comp");
        finish(txn);
      end else fail($sformatf("I/O agent got %s", f.op.name()));
    endfunction

    function automatic void finish(int txn);
      line_t line;
      line = reqs[txn].line;
      reqs.delete(txn);
      if (line_txn.exists(line) && line_txn[line] == txn) line_txn.delete(line);
      done_count++;
    endfunction

    function automatic void on_dat(dat_flit_t f);
      int txn;
      txn = int'(f.hdr.txn);
      if (!reqs.exists(txn)) begin
        fail($sformatf("I/O agent got CompData for idle txn %0d", txn));
        return;
      end
      if (ops.exists(txn)) begin
        op_compdata(txn, f);
        return;
      end
      last_read[reqs[txn].line] = f.data;
      finish(txn);
    endfunction

    function automatic void step();
      line_t line;
      pump_streams();
      if (!enabled || !env.cfg.traffic || env.cfg.lines.size() == 0) return;
      if (env.cfg.io_write_pct > 0 || env.cfg.io_atomic_pct > 0) random_op();
      if (!percent(env.cfg.ro_pct) || reqs.size() >= env.cfg.max_out) return;
      line = env.cfg.lines[$urandom_range(env.cfg.lines.size()-1, 0)];
      if (line_txn.exists(line)) return;
      void'(issue(ReqReadOnce, line));
    endfunction

    // ---------------- writes and atomics ----------------

    function automatic int queued();
      int n;
      n = 0;
      foreach (stream_q[s]) n += stream_q[s].size();
      return n;
    endfunction

    // queue a write on a stream; it is sent once the stream allows it
    function automatic int write(req_op_e op, line_t line, data_t data, be_t be, int stream,
                                 int slice = -1, bit expect_err = 0);
      tb_io_op_t o;
      o.seq = next_seq++;
      o.op = op;
      o.line = line;
      o.slice = slice < 0 ? home_slice(line) : slice;
      o.stream = stream;
      o.data = data;
      o.be = be;
      o.aop = AtoAdd;
      o.asize = 0;
      o.offset = 0;
      o.expect_err = expect_err;
      stream_q[stream].push_back(o);
      pump_streams();
      return o.seq;
    endfunction

    // send an atomic at once; value goes to the operand bytes, compare to offset ^ 32
    function automatic int atomic(line_t line, atomic_op_e aop, bit size64, int offset,
                                  logic [63:0] value, logic [63:0] compare = 0,
                                  bit expect_err = 0);
      tb_io_op_t o;
      int n;
      o.seq = next_seq++;
      o.op = ReqAtomic;
      o.line = line;
      o.slice = home_slice(line);
      o.stream = 0;
      o.data = random_data();
      o.be = '0;
      o.aop = aop;
      o.asize = size64;
      o.offset = offset;
      o.expect_err = expect_err;
      n = size64 ? 8 : 4;
      for (int b = 0; b < n; b++) begin
        o.data[((offset+b)%64)*8+:8] = value[b*8+:8];
        o.data[(((offset^32)+b)%64)*8+:8] = compare[b*8+:8];
        o.be[(offset+b)%64] = 1'b1;
      end
      void'(send_op(o));
      return o.seq;
    endfunction

    function automatic int send_op(tb_io_op_t o);
      int txn;
      txn = -1;
      for (int i = 0; i < 256; i++) begin
        next_txn = (next_txn + 1) % 256;
        if (!reqs.exists(next_txn)) begin
          txn = next_txn;
          break;
        end
      end
      if (txn < 0) begin
        fail("I/O agent ran out of transaction IDs");
        return -1;
      end
      reqs[txn] = '{o.op, o.line, o.slice, 0, 0, 0, o.expect_err, cycle};
      ops[txn] = o;
      issued_at[o.seq] = cycle;
      send_req(txn, 1'b1);
      return txn;
    endfunction

    // write N of a stream goes out once N-1 was answered (one slice) or completed (another)
    function automatic void pump_streams();
      tb_io_op_t o;
      int txn;
      foreach (stream_q[s]) begin
        if (stream_q[s].size() == 0) continue;
        o = stream_q[s][0];
        if (!(stream_done[s] || (stream_accepted[s] && stream_last_slice[s] == o.slice)))
          continue;
        txn = send_op(o);
        if (txn < 0) return;
        void'(stream_q[s].pop_front());
        stream_last[s] = txn;
        stream_last_slice[s] = o.slice;
        stream_accepted[s] = 1'b0;
        stream_done[s] = 1'b0;
      end
    endfunction

    function automatic void mark_stream(int txn, bit done);
      int s;
      if (ops[txn].op == ReqAtomic) return;
      s = ops[txn].stream;
      if (stream_last[s] != txn) return;
      stream_accepted[s] = 1'b1;
      if (done) stream_done[s] = 1'b1;
    endfunction

    function automatic void op_rsp(int txn, rsp_flit_t f);
      tb_io_op_t o;
      dat_flit_t d;
      o = ops[txn];
      case (f.op)
        RspDataReq: begin
          accepted_at[o.seq] = cycle;
          mark_stream(txn, 1'b0);
          d = '0;
          d.hdr.op = DatWriteData;
          d.hdr.src = node_t'(IoNode);
          d.hdr.tgt = home_node(o.slice);
          d.hdr.txn = f.dbid;
          d.be = o.be;
          d.data = o.data;
          env.send_dat(o.slice, d, env.cfg.wdata_extra);
        end
        RspComp: begin
          if (o.op == ReqAtomic && !f.err) fail("I/O agent: Atomic answered by Comp");
          if (f.err && !o.expect_err && !env.atomic_err_allowed(o.op, o.line))
            fail($sformatf("I/O agent: %s to %s answered with the error flag", o.op.name(),
                           hex_line(o.line)));
          if (!f.err && o.expect_err)
            fail($sformatf("I/O agent: erroneous %s served", o.op.name()));
          if (!accepted_at.exists(o.seq)) accepted_at[o.seq] = cycle;
          mark_stream(txn, 1'b1);
          result_err[o.seq] = f.err;
          op_finish(txn);
        end
        default: fail($sformatf("I/O agent got %s for %s", f.op.name(), o.op.name()));
      endcase
    endfunction

    function automatic void op_compdata(int txn, dat_flit_t f);
      tb_io_op_t o;
      o = ops[txn];
      if (o.op != ReqAtomic) begin
        fail($sformatf("I/O agent got CompData for %s", o.op.name()));
        return;
      end
      if (f.hdr.err && !o.expect_err && !env.atomic_err_allowed(o.op, o.line))
        fail($sformatf("I/O agent: Atomic to %s answered with the error flag", hex_line(o.line)));
      if (!accepted_at.exists(o.seq)) accepted_at[o.seq] = cycle;
      result[o.seq] = f.data;
      result_err[o.seq] = f.hdr.err;
      op_finish(txn);
    endfunction

    function automatic void op_finish(int txn);
      done_at[ops[txn].seq] = cycle;
      if (ops[txn].op == ReqAtomic) atomics_done++;
      else writes_done++;
      ops.delete(txn);
      finish(txn);
    endfunction

    function automatic bit op_done(int seq);
      return done_at.exists(seq);
    endfunction

    // old operand returned by a finished atomic
    function automatic logic [63:0] old_operand(int seq, int offset, bit size64);
      logic [63:0] v;
      v = '0;
      if (!result.exists(seq)) return v;
      for (int b = 0; b < (size64 ? 8 : 4); b++) v[b*8+:8] = result[seq][(offset+b)*8+:8];
      return v;
    endfunction

    // random writes and atomics over the traffic lines
    function automatic void random_op();
      tb_cfg cfg;
      line_t line;
      be_t be;
      bit size64;
      int offset;
      logic [63:0] compare;
      data_t current;
      cfg = env.cfg;
      if (reqs.size() + queued() >= cfg.max_out) return;
      line = cfg.lines[$urandom_range(cfg.lines.size()-1, 0)];
      if (percent(cfg.io_write_pct)) begin
        if (percent(cfg.io_partial_pct)) begin
          be = {$urandom, $urandom};
          if (percent(30)) be = be & {$urandom, $urandom};
          void'(write(ReqWritePartial, line, random_data(), be,
                      $urandom_range(cfg.io_streams - 1, 0)));
        end else begin
          void'(write(ReqWriteFull, line, random_data(), '1, $urandom_range(cfg.io_streams - 1, 0)));
        end
      end else if (percent(cfg.io_atomic_pct)) begin
        size64 = percent(50);
        offset = $urandom_range(size64 ? 7 : 15, 0) * (size64 ? 8 : 4);
        compare = {$urandom, $urandom};
        current = env.shadow_of(line);
        if (percent(50))
          for (int b = 0; b < (size64 ? 8 : 4); b++) compare[b*8+:8] = current[(offset+b)*8+:8];
        void'(atomic(line, atomic_op_e'($urandom_range(6, 0)), size64, offset, {$urandom, $urandom},
                     compare));
      end
    endfunction
  endclass

  // ------------------------------------------------------------------
  // AXI memory, one per slice
  // ------------------------------------------------------------------

  typedef struct {
    axi_id_t id;
    line_t   line;
    longint  due;
    data_t   data;
  } tb_rd_t;

  typedef struct {
    line_t line;
    longint due;
    logic [1:0] resp;
  } tb_wr_t;

  class tb_mem;
    tb_env env;
    int slice;
    tb_rd_t rds[$];
    data_t err_data[line_t];
    axi_ax_t aws[$];
    axi_w_t ws[$];
    tb_wr_t bq[$];
    int pending_wr[line_t];
    bit id_busy[int];
    bit err_lines[line_t];
    bit berr_lines[line_t];
    longint ar_at[line_t];
    longint b_at[line_t];
    int ar_count[line_t];

    // driven
    logic ar_ready = 0;
    logic aw_ready = 0;
    logic w_ready = 0;
    logic r_valid = 0;
    axi_r_t r = '0;
    logic b_valid = 0;
    axi_b_t b = '0;

    int r_beats = 0;
    int reads = 0;
    int writes = 0;

    // stall stretches of AR, AW, W, R and B, and what the home held back
    bit stall[5];
    longint stall_until[5];
    int stall_cycles[5];
    int r_held = 0;
    int b_held = 0;
    bit ar_wait = 0;
    bit aw_wait = 0;
    bit w_wait = 0;
    axi_ax_t ar_last;
    axi_ax_t aw_last;
    axi_w_t w_last;
    int rresp_errs = 0;
    int bresp_errs = 0;

    function new(tb_env e, int s);
      env   = e;
      slice = s;
    endfunction

    function automatic bit check_ax(axi_ax_t ax, string what);
      line_t line;
      line = ax.addr[PaW-1:OffsetW];
      if (ax.addr[OffsetW-1:0] != 0 || ax.len != 0 || ax.size != 3'd6 || ax.burst != 2'b01 ||
          ax.cache != 4'b0011 || ax.prot != 3'b000) begin
        fail($sformatf(
             "slice %0d %s malformed: addr 0x%0h len %0d size %0d burst %0d",
             slice,
             what,
             ax.addr,
             ax.len,
             ax.size,
             ax.burst
             ));
        return 0;
      end
      if (home_slice(line) != slice)
        fail($sformatf("slice %0d %s to line %s of another slice", slice, what, hex_line(line)));
      return 1;
    endfunction

    function automatic void step(logic ar_valid, axi_ax_t ar, logic aw_valid, axi_ax_t aw,
                                 logic w_valid, axi_w_t w, logic r_ready, logic b_ready);
      tb_cfg cfg;
      tb_rd_t rd;
      tb_wr_t wr;
      axi_ax_t a;
      axi_w_t wd;
      int lat;
      int pick;
      line_t line;
      cfg = env.cfg;

      // check AR, AW and W held stable until ready
      if (ar_wait && (!ar_valid || ar != ar_last))
        fail($sformatf("slice %0d AR dropped or changed before AR ready", slice));
      if (aw_wait && (!aw_valid || aw != aw_last))
        fail($sformatf("slice %0d AW dropped or changed before AW ready", slice));
      if (w_wait && (!w_valid || w != w_last))
        fail($sformatf("slice %0d W dropped or changed before W ready", slice));
      ar_wait = ar_valid && !ar_ready;
      aw_wait = aw_valid && !aw_ready;
      w_wait  = w_valid && !w_ready;
      ar_last = ar;
      aw_last = aw;
      w_last  = w;
      if (r_valid && !r_ready) r_held++;
      if (b_valid && !b_ready) b_held++;

      // toggle the stall stretches
      for (int c = 0; c < 5; c++) begin
        if (cfg.axi_bp && cycle >= stall_until[c]) begin
          stall[c] = !stall[c];
          stall_until[c] = cycle + $urandom_range(stall[c] ? cfg.axi_bp_on : cfg.axi_bp_off, 1);
        end
        if (!cfg.axi_bp) stall[c] = 0;
        if (stall[c]) stall_cycles[c]++;
      end

      // read address
      if (ar_valid && ar_ready) begin
        line = ar.addr[PaW-1:OffsetW];
        void'(check_ax(ar, "AR"));
        if (id_busy.exists(int'(ar.id)))
          fail($sformatf("slice %0d ARID %0d reused while outstanding", slice, ar.id));
        if (pending_wr.exists(line) && pending_wr[line] > 0)
          fail($sformatf("slice %0d read of %s passes an earlier write", slice, hex_line(line)));
        id_busy[int'(ar.id)] = 1'b1;
        ar_at[line] = cycle;
        ar_count[line] = ar_count.exists(line) ? ar_count[line] + 1 : 1;
        lat = cfg.mem_fixed ? cfg.mem_lat : $urandom_range(cfg.mem_lat_max, cfg.mem_lat_min);
        rd.id = ar.id;
        rd.line = line;
        rd.due = cycle + lat;
        rd.data = env.mem_of(line);
        rds.push_back(rd);
        reads++;
        if (env.verbose)
          note($sformatf("slice %0d AR id %0d line %s", slice, ar.id, hex_line(line)));
        env.ref_model.on_ar(slice, line);
        env.on_ar_seen(slice, line);
      end

      // write address and data
      if (aw_valid && aw_ready) begin
        void'(check_ax(aw, "AW"));
        if (aw.id != 0) fail($sformatf("slice %0d AWID %0d", slice, aw.id));
        aws.push_back(aw);
        line = aw.addr[PaW-1:OffsetW];
        pending_wr[line] = pending_wr.exists(line) ? pending_wr[line] + 1 : 1;
      end
      if (w_valid && w_ready) begin
        if (!w.last) fail($sformatf("slice %0d W without WLAST", slice));
        ws.push_back(w);
      end
      while (aws.size() > 0 && ws.size() > 0) begin
        a = aws.pop_front();
        wd = ws.pop_front();
        line = a.addr[PaW-1:OffsetW];
        if (env.verbose) note($sformatf("slice %0d AW line %s", slice, hex_line(line)));
        env.ref_model.on_mem_write(slice, line, wd.data, wd.strb);
        env.write_mem(line, wd.data, wd.strb);
        writes++;
        wr.line = line;
        wr.due  = cycle + cfg.b_lat;
        wr.resp = (berr_lines.exists(line) || percent(cfg.bresp_err_pct)) ? 2'b10 : 2'b00;
        bq.push_back(wr);
      end

      // read data, any due read in any order
      if (r_valid && r_ready) begin
        r_valid = 0;
        r_beats++;
        id_busy.delete(int'(r.id));
      end
      if (!r_valid && !stall[3] && !percent(cfg.r_stall_pct)) begin
        pick = -1;
        foreach (rds[i]) if (rds[i].due <= cycle && (pick < 0 || percent(50))) pick = i;
        if (pick >= 0) begin
          rd = rds[pick];
          rds.delete(pick);
          r_valid = 1;
          r.id = rd.id;
          r.data = rd.data;
          r.last = 1;
          r.resp = 2'b00;
          if (err_lines.exists(rd.line) || percent(cfg.rresp_err_pct)) begin
            r.resp = 2'b10;
            r.data = random_data();
            err_data[rd.line] = r.data;
            rresp_errs++;
            env.ref_model.rresp_err_lines[rd.line] = 1'b1;
            env.ref_model.on_mem_r(slice, rd.line, 1'b1);
          end
        end
      end

      // write responses in order
      if (b_valid && b_ready) begin
        b_valid = 0;
        wr = bq.pop_front();
        pending_wr[wr.line]--;
        b_at[wr.line] = cycle;
        env.ref_model.on_mem_b(slice, wr.line);
        if (wr.resp != 0) bresp_errs++;
      end
      if (!b_valid && !stall[4] && bq.size() > 0 && bq[0].due <= cycle) begin
        b_valid = 1;
        b.id = '0;
        b.resp = bq[0].resp;
      end

      ar_ready = !stall[0] && percent(cfg.ar_ready_pct);
      aw_ready = !stall[1] && percent(cfg.aw_ready_pct);
      w_ready  = !stall[2] && percent(cfg.w_ready_pct);
    endfunction

    function automatic bit idle();
      return rds.size() == 0 && aws.size() == 0 && ws.size() == 0 && bq.size() == 0 && !r_valid &&
             !b_valid;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Fabric and environment
  // ------------------------------------------------------------------

  typedef struct {
    req_flit_t f;
    longint due;
  } tb_req_item_t;
  typedef struct {
    rsp_flit_t f;
    longint due;
    line_t line;
    int req_key;
    int lane;
  } tb_rsp_item_t;
  typedef struct {
    dat_flit_t f;
    longint due;
  } tb_dat_item_t;
  typedef struct {
    snp_flit_t f;
    longint due;
  } tb_snp_item_t;

  // a credit on its way back to a sender, usable once past its hop and any added lag
  typedef struct {
    longint reach;
    longint usable;
  } tb_credit_item_t;
  typedef struct {
    longint at;
    int slice;
    bit is_dat;
    rsp_flit_t rsp;
    dat_flit_t dat;
    line_t line;
  } tb_late_t;

  class tb_env;
    tb_cfg cfg;
    tb_ref ref_model;
    tb_agent ag[NumCaching];
    tb_io_agent io;
    tb_mem mem[TbSlices];
    bit [NumCaching-1:0] active = '1;
    bit verbose = 1'b0;

    data_t shadow[line_t];
    data_t store[line_t];
    line_t stream_line = line_t'(42'h100000);

    // inbound flits waiting at their senders, and credits the home has returned and not yet
    // received a flit for, one counter per RSP lane
    tb_req_item_t req_q[TbSlices][$];
    tb_rsp_item_t rspi_q[TbSlices][$];
    tb_dat_item_t dati_q[TbSlices][$];
    int credits[TbSlices][InChannels];
    longint last_due[TbSlices][3];

    // inbound flits crossing the fabric, and home credits crossing back to the senders
    tb_req_item_t req_wire[TbSlices][$];
    tb_rsp_item_t rsp_wire[TbSlices][RspInLanes][$];
    tb_dat_item_t dat_wire[TbSlices][$];
    longint wire_last[TbSlices][InChannels];
    tb_credit_item_t credit_q[TbSlices][InChannels][$];
    int held[TbSlices][InChannels];

    // Inbound RSP and DAT flits still allowed to leave (negative for no limit), and lanes that
    // the agents leave unused
    int rsp_allow[TbSlices];
    int dat_allow[TbSlices];
    bit lane_held[TbSlices][RspInLanes];

    // RSP lane use: cycles with 0, 1 and 2 flits, and flits per lane
    longint lane_use[TbSlices][RspInLanes+1];
    longint lane_flits[TbSlices][RspInLanes];

    // outbound buffers, flits owed credits, and credits to return
    tb_snp_item_t snp_buf[TbSlices][$];
    tb_rsp_item_t rspo_buf[TbSlices][$];
    tb_dat_item_t dato_buf[TbSlices][$];
    tb_dat_item_t fwd_q[$];
    tb_late_t late_q[$];
    int owed[TbSlices][3];
    longint spent[TbSlices][InChannels][$];
    longint dat_hold_last[TbSlices] = '{default: -1000};
    int init_credits[TbSlices][InChannels];
    int to_return[TbSlices][3];
    longint return_due[TbSlices][3][$];
    int granted[TbSlices][3];
    bit withhold[TbSlices][3];
    longint bp_until[TbSlices][3];
    bit in_hold[TbSlices][InChannels];
    longint in_until[TbSlices][InChannels];
    int in_paused[TbSlices][InChannels];

    // driven to the DUT
    logic [TbSlices-1:0] req_valid;
    req_flit_t req_flit[TbSlices];
    logic [RspInLanes-1:0] rsp_valid[TbSlices];
    rsp_flit_t rsp_flit[TbSlices][RspInLanes];
    logic [TbSlices-1:0] dat_valid;
    dat_flit_t dat_flit[TbSlices];
    logic [TbSlices-1:0] snp_credit;
    logic [TbSlices-1:0] rspo_credit;
    logic [TbSlices-1:0] dato_credit;

    // first-seen times for latency tests
    longint last_req_cycle = -1;
    longint first_ar_cycle = -1;
    longint first_snp_cycle = -1;
    line_t first_ar_line = '0;
    snp_flit_t first_snp = '0;
    int snp_count = 0;
    int retry_seen = 0;
    int link_errors = 0;
    longint last_snp_rsp[NumCaching];

    // answers owed to requests sent from undefined nodes
    int stray_answers = 0;

    // every REQ link held by the test
    bit req_paused = 1'b0;

    function new();
      cfg = new();
      ref_model = new(this);
      for (int a = 0; a < NumCaching; a++) ag[a] = new(this, a);
      io = new(this);
      for (int s = 0; s < TbSlices; s++) mem[s] = new(this, s);
      reset_links();
    endfunction

    function automatic void reset_links();
      for (int s = 0; s < TbSlices; s++) begin
        req_q[s].delete();
        rspi_q[s].delete();
        dati_q[s].delete();
        req_wire[s].delete();
        for (int l = 0; l < RspInLanes; l++) rsp_wire[s][l].delete();
        dat_wire[s].delete();
        snp_buf[s].delete();
        rspo_buf[s].delete();
        dato_buf[s].delete();
        for (int c = 0; c < 3; c++) begin
          last_due[s][c] = 0;
          owed[s][c] = 0;
          to_return[s][c] = OutDepth;
          return_due[s][c].delete();
          granted[s][c] = 0;
          withhold[s][c] = 0;
          bp_until[s][c] = 0;
        end
        for (int c = 0; c < InChannels; c++) begin
          credits[s][c] = 0;
          spent[s][c].delete();
          init_credits[s][c] = 0;
          in_hold[s][c] = 0;
          in_until[s][c] = 0;
          wire_last[s][c] = 0;
          credit_q[s][c].delete();
          held[s][c] = 0;
        end
        rsp_allow[s] = -1;
        dat_allow[s] = -1;
        rsp_valid[s] = '0;
        for (int l = 0; l < RspInLanes; l++) lane_held[s][l] = 0;
      end
      fwd_q.delete();
      req_valid   = '0;
      dat_valid   = '0;
      snp_credit  = '0;
      rspo_credit = '0;
      dato_credit = '0;
    endfunction

    function automatic data_t shadow_of(line_t line);
      if (!shadow.exists(line)) return init_data(line);
      return shadow[line];
    endfunction

    function automatic data_t mem_of(line_t line);
      if (!store.exists(line)) return init_data(line);
      return store[line];
    endfunction

    function automatic void write_mem(line_t line, data_t data, be_t strb);
      data_t d;
      d = mem_of(line);
      for (int b = 0; b < LineBytes; b++) if (strb[b]) d[b*8+:8] = data[b*8+:8];
      store[line] = d;
    endfunction

    // cycle from which a new flit may leave its sender, in order behind the flits before it
    function automatic longint due_of(int s, int c);
      longint due;
      due = cycle;
      if (due < last_due[s][c]) due = last_due[s][c];
      last_due[s][c] = due;
      return due;
    endfunction

    // cycle in which a flit entering the fabric now reaches the home's port, in order on its lane
    function automatic longint arrival(int s, int c);
      longint at;
      at = cycle + cfg.hop + (cfg.jitter > 0 ? $urandom_range(cfg.jitter, 0) : 0);
      if (at <= wire_last[s][c]) at = wire_last[s][c] + 1;
      wire_last[s][c] = at;
      return at;
    endfunction

    function automatic void send_req(int s, req_flit_t f);
      req_q[s].push_back('{f, due_of(s, ChReq)});
    endfunction

    function automatic void send_rsp(int s, rsp_flit_t f, line_t line, int req_key, int extra = 0);
      longint due;
      due = due_of(s, ChRsp) + extra;
      last_due[s][ChRsp] = due;
      rspi_q[s].push_back('{f, due, line, req_key, -1});
    endfunction

    function automatic void send_dat(int s, dat_flit_t f, int extra = 0);
      longint due;
      due = due_of(s, ChDat) + extra;
      last_due[s][ChDat] = due;
      dati_q[s].push_back('{f, due});
    endfunction

    // fresh lines for streaming, never reused in a run
    function automatic line_t next_line(int slice, line_t from);
      line_t l;
      l = from;
      while (home_slice(l) != slice) l++;
      return l;
    endfunction

    // snoop answers, late by the channel or each by its own delay
    function automatic void snoop_answer_rsp(int s, rsp_flit_t f, line_t line, int extra = 0);
      tb_late_t l;
      if (cfg.snp_delay == 0) begin
        send_rsp(s, f, line, -1, cfg.snp_rsp_extra + extra);
        return;
      end
      l.at = cycle + cfg.snp_delay + extra;
      l.slice = s;
      l.is_dat = 0;
      l.rsp = f;
      l.dat = '0;
      l.line = line;
      late_q.push_back(l);
    endfunction

    function automatic void snoop_answer_dat(int s, dat_flit_t f, int extra = 0);
      tb_late_t l;
      if (cfg.snp_delay == 0) begin
        send_dat(s, f, cfg.snp_rsp_extra + extra);
        return;
      end
      l.at = cycle + cfg.snp_delay + extra;
      l.slice = s;
      l.is_dat = 1;
      l.rsp = '0;
      l.dat = f;
      l.line = '0;
      late_q.push_back(l);
    endfunction

    function automatic void release_late();
      tb_late_t l;
      while (late_q.size() > 0 && late_q[0].at <= cycle) begin
        l = late_q.pop_front();
        if (l.is_dat) send_dat(l.slice, l.dat);
        else send_rsp(l.slice, l.rsp, l.line, -1);
      end
    endfunction

    function automatic void send_fwd(dat_flit_t f);
      fwd_q.push_back('{f, cycle + cfg.fwd_hop});
      ref_model.on_fwd(f);
    endfunction

    function automatic void on_ar_seen(int s, line_t line);
      if (first_ar_cycle >= 0) return;
      first_ar_cycle = cycle;
      first_ar_line  = line;
    endfunction

    function automatic void deliver_rsp(rsp_flit_t f);
      int n;
      n = int'(f.tgt);
      if (n < NumCaching) ag[n].on_rsp(f);
      else if (n == IoNode) io.on_rsp(f);
      else if (stray_answers > 0) stray_answers--;
      else fail($sformatf("RSP to node %0d", n));
    endfunction

    function automatic void deliver_dat(dat_flit_t f);
      int n;
      n = int'(f.hdr.tgt);
      if (n < NumCaching) ag[n].on_dat(f);
      else if (n == IoNode) io.on_dat(f);
      else if (stray_answers > 0) stray_answers--;
      else fail($sformatf("DAT to node %0d", n));
    endfunction

    // outbound flit from the home: it must hold a credit
    function automatic void take_out(int s, int c, string what);
      if (granted[s][c] - owed[s][c] <= 0) begin
        fail($sformatf("slice %0d sent %s without a credit", s, what));
        link_errors++;
      end
      owed[s][c]++;
    endfunction

    // one cycle, sampled at the falling edge
    function automatic void step(logic [TbSlices-1:0] in_ready, logic [TbSlices-1:0] req_credit,
                                 logic [TbSlices-1:0][RspInLanes-1:0] rspi_credit,
                                 logic [TbSlices-1:0] dati_credit,
                                 logic [TbSlices-1:0] snp_valid, snp_flit_t snp[TbSlices],
                                 logic [TbSlices-1:0] rspo_valid, rsp_flit_t rspo[TbSlices],
                                 logic [TbSlices-1:0] dato_valid, dat_flit_t dato[TbSlices]);
      tb_dat_item_t fi;
      tb_rsp_item_t ri;
      for (int s = 0; s < TbSlices; s++) begin
        // credits returned by the home
        if (req_credit[s]) credit_back(s, ChReq);
        for (int l = 0; l < RspInLanes; l++) if (rspi_credit[s][l]) credit_back(s, rsp_channel(l));
        if (dati_credit[s]) credit_back(s, ChDat);
        // A DAT credit may come late while the home holds its DAT credits, and
        // the credits held then drain one a cycle, so skip the bound near a hold.
        for (int c = ChRsp; c < InChannels; c++)
        if (init_credits[s][c] == (c == ChDat ? DatInDepth : RspInDepth) &&
            spent[s][c].size() > 0 && cycle - spent[s][c][0] == 10 &&
            !(c == ChDat && dat_hold_last[s] >= spent[s][c][0] - DatInDepth - 4))
          fail($sformatf(
               "slice %0d held an inbound %s credit for more than 8 cycles",
               s,
               c == ChDat ? "DAT" : $sformatf("RSP lane %0d", c == ChRsp ? 0 : 1)
               ));
        if (credits[s][ChReq] > ReqBufDepth)
          fail($sformatf("slice %0d REQ credits exceed its buffer", s));
        for (int l = 0; l < RspInLanes; l++)
        if (credits[s][rsp_channel(l)] > RspInDepth)
          fail($sformatf("slice %0d RSP lane %0d credits exceed its buffer", s, l));
        if (credits[s][ChDat] > DatInDepth)
          fail($sformatf("slice %0d DAT credits exceed its buffer", s));

        // flits from the home
        if (verbose) trace(s, snp_valid[s], snp[s], rspo_valid[s], rspo[s], dato_valid[s], dato[s]);
        if (snp_valid[s]) begin
          take_out(s, ChSnp, "SNP");
          snp_buf[s].push_back('{snp[s], cycle + cfg.hop});
          snp_count++;
          if (first_snp_cycle < 0) begin
            first_snp_cycle = cycle;
            first_snp = snp[s];
          end
          ref_model.on_snp(s, snp[s]);
        end
        if (rspo_valid[s]) begin
          take_out(s, ChRsp, "RSP");
          rspo_buf[s].push_back('{rspo[s], cycle + cfg.hop, '0, -1, -1});
          if (rspo[s].op == RspRetryAck) retry_seen++;
          ref_model.on_rsp_out(s, rspo[s]);
        end
        if (dato_valid[s]) begin
          take_out(s, ChDat, "DAT");
          dato_buf[s].push_back('{dato[s], cycle + cfg.hop});
          ref_model.on_dat_out(s, dato[s]);
        end
      end

      // deliver to agents, freeing buffer entries
      for (int s = 0; s < TbSlices; s++) begin
        while (snp_buf[s].size() > 0 && snp_buf[s][0].due <= cycle) begin
          if (int'(snp_buf[s][0].f.tgt) < NumCaching)
            ag[int'(snp_buf[s][0].f.tgt)].take_snp(snp_buf[s][0].f);
          void'(snp_buf[s].pop_front());
          free_out(s, ChSnp);
        end
        while (rspo_buf[s].size() > 0 && rspo_buf[s][0].due <= cycle) begin
          deliver_rsp(rspo_buf[s][0].f);
          void'(rspo_buf[s].pop_front());
          free_out(s, ChRsp);
        end
        while (dato_buf[s].size() > 0 && dato_buf[s][0].due <= cycle) begin
          deliver_dat(dato_buf[s][0].f);
          void'(dato_buf[s].pop_front());
          free_out(s, ChDat);
        end
      end
      while (fwd_q.size() > 0 && fwd_q[0].due <= cycle) begin
        fi = fwd_q.pop_front();
        deliver_dat(fi.f);
      end

      // agents act
      release_late();
      for (int a = 0; a < NumCaching; a++) ag[a].snp_tick();
      for (int a = 0; a < NumCaching; a++) ag[a].ack_tick();
      for (int a = 0; a < NumCaching; a++) ag[a].step();
      io.step();

      // drive inbound flits and outbound credits
      for (int s = 0; s < TbSlices; s++) begin
        tb_req_item_t qi;
        tb_dat_item_t di;
        req_valid[s] = 0;
        rsp_valid[s] = '0;
        dat_valid[s] = 0;

        // spend a credit as each flit enters the fabric
        if (req_q[s].size() > 0 && req_q[s][0].due <= cycle && can_send(s, ChReq)) begin
          qi = req_q[s].pop_front();
          held[s][ChReq]--;
          qi.due = arrival(s, ChReq);
          req_wire[s].push_back(qi);
        end
        enter_rsp_lanes(s);
        if (dat_allow[s] != 0 && dati_q[s].size() > 0 && dati_q[s][0].due <= cycle &&
            can_send(s, ChDat)) begin
          if (dat_allow[s] > 0) dat_allow[s]--;
          di = dati_q[s].pop_front();
          held[s][ChDat]--;
          di.due = arrival(s, ChDat);
          dat_wire[s].push_back(di);
        end

        // present the flits that reach the port
        if (in_ready[s] && !req_paused && req_wire[s].size() > 0 && req_wire[s][0].due <= cycle)
        begin
          req_valid[s] = 1;
          req_flit[s]  = req_wire[s].pop_front().f;
          credits[s][ChReq]--;
          spent[s][ChReq].push_back(cycle);
          last_req_cycle = cycle;
          if (verbose)
            note($sformatf(
                 "slice %0d REQ %s from %0d txn %0d line %s retry %0d",
                 s,
                 req_flit[s].op.name(),
                 req_flit[s].src,
                 req_flit[s].txn,
                 hex_line(
                     req_flit[s].addr
                 ),
                 req_flit[s].allow_retry
                 ));
          ref_model.on_req(s, req_flit[s]);
        end
        if (in_ready[s]) deliver_rsp_lanes(s);
        if (in_ready[s] && dat_wire[s].size() > 0 && dat_wire[s][0].due <= cycle) begin
          dat_valid[s] = 1;
          dat_flit[s]  = dat_wire[s].pop_front().f;
          if (dat_flit[s].hdr.op == DatSnpRespData && int'(dat_flit[s].hdr.src) < NumCaching)
            last_snp_rsp[int'(dat_flit[s].hdr.src)] = cycle;
          credits[s][ChDat]--;
          spent[s][ChDat].push_back(cycle);
          ref_model.on_dat_in(s, dat_flit[s]);
        end

        // return outbound credits
        for (int c = 0; c < 3; c++) begin
          if (cfg.credit_bp && cycle >= bp_until[s][c]) begin
            withhold[s][c] = !withhold[s][c];
            bp_until[s][c] = cycle +
                $urandom_range(withhold[s][c] ? cfg.credit_bp_on : cfg.credit_bp_off, 1);
          end
          if (!cfg.credit_bp) withhold[s][c] = 0;
        end
        snp_credit[s]  = return_credit(s, ChSnp, in_ready[s]);
        rspo_credit[s] = return_credit(s, ChRsp, in_ready[s]);
        dato_credit[s] = return_credit(s, ChDat, in_ready[s]);
      end
    endfunction

    function automatic int rsp_channel(int lane);
      return lane == 0 ? ChRsp : ChRspLane1;
    endfunction

    // Put the due RSP flits on the lanes, each on a lane chosen at random among those that can
    // send, so that two flits go out together whenever two are due and both lanes hold a credit.
    function automatic void enter_rsp_lanes(int s);
      bit ready[RspInLanes];
      int open_lanes[$];
      int lane;
      tb_rsp_item_t ri;

      // find the lanes that may send
      if (rsp_allow[s] == 0 || rspi_q[s].size() == 0 || rspi_q[s][0].due > cycle) return;
      for (int l = 0; l < RspInLanes; l++)
        ready[l] = !lane_held[s][l] && can_send(s, rsp_channel(l));

      // send up to one flit a lane
      while (rspi_q[s].size() > 0 && rspi_q[s][0].due <= cycle && rsp_allow[s] != 0) begin
        open_lanes.delete();
        for (int l = 0; l < RspInLanes; l++)
        if (ready[l] && (rspi_q[s][0].lane < 0 || rspi_q[s][0].lane == l)) open_lanes.push_back(l);
        if (open_lanes.size() == 0) break;
        lane = open_lanes.size() == 1 ? open_lanes[0] :
            open_lanes[$urandom_range(open_lanes.size() - 1, 0)];
        ready[lane] = 0;
        if (rsp_allow[s] > 0) rsp_allow[s]--;
        ri = rspi_q[s].pop_front();
        held[s][rsp_channel(lane)]--;
        ri.lane = lane;
        ri.due = arrival(s, rsp_channel(lane));
        rsp_wire[s][lane].push_back(ri);
      end
    endfunction

    // present the RSP flits that reach the port, and count the lanes in use
    function automatic void deliver_rsp_lanes(int s);
      int sent;
      tb_rsp_item_t ri;
      sent = 0;
      for (int lane = 0; lane < RspInLanes; lane++) begin
        if (rsp_wire[s][lane].size() == 0 || rsp_wire[s][lane][0].due > cycle) continue;
        ri = rsp_wire[s][lane].pop_front();
        rsp_valid[s][lane] = 1;
        rsp_flit[s][lane] = ri.f;
        credits[s][rsp_channel(lane)]--;
        spent[s][rsp_channel(lane)].push_back(cycle);
        lane_flits[s][lane]++;
        sent++;
        if (verbose)
          note($sformatf(
               "slice %0d RSP in lane %0d %s from %0d txn %0d",
               s,
               lane,
               ri.f.op.name(),
               ri.f.src,
               ri.f.txn
               ));
        if (ri.f.op == RspSnpResp && int'(ri.f.src) < NumCaching)
          last_snp_rsp[int'(ri.f.src)] = cycle;
        ref_model.on_rsp_in(s, ri.f, ri.line, ri.req_key);
      end
      lane_use[s][sent]++;
    endfunction

    function automatic void clear_lane_use();
      for (int s = 0; s < TbSlices; s++) begin
        for (int n = 0; n <= RspInLanes; n++) lane_use[s][n] = 0;
        for (int l = 0; l < RspInLanes; l++) lane_flits[s][l] = 0;
      end
    endfunction

    function automatic void trace(int s, logic sv, snp_flit_t sf, logic rv, rsp_flit_t rf, logic dv,
                                  dat_flit_t df);
      if (sv)
        note($sformatf(
             "slice %0d SNP %s to %0d txn %0d line %s fwd %0d/%0d",
             s,
             sf.op.name(),
             sf.tgt,
             sf.txn,
             hex_line(
                 sf.addr
             ),
             sf.fwd_node,
             sf.fwd_txn
             ));
      if (rv)
        note($sformatf(
             "slice %0d RSP %s to %0d txn %0d dbid %0d state %s err %0d qos %0d",
             s,
             rf.op.name(),
             rf.tgt,
             rf.txn,
             rf.dbid,
             rf.state.name(),
             rf.err,
             rf.qos
             ));
      if (dv)
        note($sformatf(
             "slice %0d DAT %s to %0d txn %0d dbid %0d state %s err %0d",
             s,
             df.hdr.op.name(),
             df.hdr.tgt,
             df.hdr.txn,
             df.hdr.dbid,
             df.hdr.state.name(),
             df.hdr.err
             ));
    endfunction

    // a sender spends a credit only once it has reached it, and not while it pauses
    function automatic bit can_send(int s, int c);
      int reached;
      if (cfg.in_bp && cycle >= in_until[s][c]) begin
        in_hold[s][c] = !in_hold[s][c];
        in_until[s][c] = cycle + $urandom_range(in_hold[s][c] ? cfg.in_bp_on : cfg.in_bp_off, 1);
      end
      if (!cfg.in_bp) in_hold[s][c] = 0;

      // take the credits that are past their hop and lag
      while (credit_q[s][c].size() > 0 && credit_q[s][c][0].usable <= cycle) begin
        void'(credit_q[s][c].pop_front());
        held[s][c]++;
      end

      // count a pause only for credits past their hop
      reached = held[s][c];
      foreach (credit_q[s][c][i]) if (credit_q[s][c][i].reach <= cycle) reached++;
      if (reached > 0 && (in_hold[s][c] || held[s][c] == 0)) in_paused[s][c]++;
      return !in_hold[s][c] && held[s][c] > 0;
    endfunction

    // A credit pulse sampled in this cycle left the home in the cycle before, so it can be spent
    // in this cycle plus one hop.
    function automatic void credit_back(int s, int c);
      tb_credit_item_t item;
      credits[s][c]++;
      item.reach  = cycle + cfg.hop;
      item.usable = item.reach + (cfg.credit_lag > 0 ? $urandom_range(cfg.credit_lag, 1) : 0);
      if (credit_q[s][c].size() > 0 && item.usable < credit_q[s][c][$].usable)
        item.usable = credit_q[s][c][$].usable;
      credit_q[s][c].push_back(item);
      if (verbose)
        note($sformatf("slice %0d credit on channel %0d, %0d held", s, c, credits[s][c]));
      // A flit sent before the receiver has returned its whole buffer gets its credit back among
      // the initial ones, so its 8-cycle bound runs from the last initial credit.
      if (init_credits[s][c] < (c == ChReq ? ReqBufDepth : c == ChDat ? DatInDepth : RspInDepth)) begin
        init_credits[s][c]++;
        if (init_credits[s][c] == (c == ChReq ? ReqBufDepth : c == ChDat ? DatInDepth : RspInDepth))
          foreach (spent[s][c][i]) if (spent[s][c][i] < cycle) spent[s][c][i] = cycle;
      end else if (spent[s][c].size() > 0) void'(spent[s][c].pop_front());
      else fail($sformatf("slice %0d returned a credit on channel %0d that was never spent", s, c));
    endfunction

    // an outbound buffer entry freed at the agent, whose credit reaches the home one hop later
    function automatic void free_out(int s, int c);
      to_return[s][c]++;
      return_due[s][c].push_back(cycle + cfg.hop);
    endfunction

    // Credits still crossing the fabric are counted in to_return, so a test that adds to it
    // returns its extra credits at once.
    function automatic logic return_credit(int s, int c, logic up);
      while (return_due[s][c].size() > 0 && return_due[s][c][0] <= cycle)
        void'(return_due[s][c].pop_front());
      if (!up || withhold[s][c] || to_return[s][c] - return_due[s][c].size() <= 0) return 0;
      to_return[s][c]--;
      granted[s][c]++;
      return 1;
    endfunction

    function automatic bit quiet();
      for (int s = 0; s < TbSlices; s++) begin
        if (req_q[s].size() > 0 || rspi_q[s].size() > 0 || dati_q[s].size() > 0) return 0;
        if (req_wire[s].size() > 0 || dat_wire[s].size() > 0) return 0;
        for (int l = 0; l < RspInLanes; l++) if (rsp_wire[s][l].size() > 0) return 0;
        if (snp_buf[s].size() > 0 || rspo_buf[s].size() > 0 || dato_buf[s].size() > 0) return 0;
        if (!mem[s].idle()) return 0;
      end
      if (fwd_q.size() > 0 || late_q.size() > 0) return 0;
      for (int a = 0; a < NumCaching; a++)
      if (ag[a].outstanding() > 0 || ag[a].snp_wait.size() > 0 || ag[a].ack_wait.size() > 0)
        return 0;
      if (io.reqs.size() > 0 || io.queued() > 0) return 0;
      return 1;
    endfunction

    function automatic void report_pending();
      for (int s = 0; s < TbSlices; s++)
      note($sformatf(
           "pending: slice %0d REQ %0d RSP %0d DAT %0d queued, credits %0d/%0d+%0d/%0d, memory %0d reads %0d writes %0d B",
           s,
           req_q[s].size(),
           rspi_q[s].size(),
           dati_q[s].size(),
           credits[s][ChReq],
           credits[s][ChRsp],
           credits[s][ChRspLane1],
           credits[s][ChDat],
           mem[s].rds.size(),
           mem[s].aws.size(),
           mem[s].bq.size()
           ));
      for (int a = 0; a < NumCaching; a++)
      foreach (ag[a].reqs[t])
      note($sformatf(
           "pending: agent %0d txn %0d %s %s%s",
           a,
           t,
           ag[a].reqs[t].op.name(),
           hex_line(
               ag[a].reqs[t].line
           ),
           ag[a].reqs[t].retried ? " retried" : ""
           ));
      foreach (io.reqs[t])
      note($sformatf(
           "pending: I/O txn %0d %s %s", t, io.reqs[t].op.name(), hex_line(io.reqs[t].line)));
    endfunction

    // An Atomic whose memory read may have failed can carry the error flag, and the reference
    // model checks whether it must.
    function automatic bit atomic_err_allowed(req_op_e op, line_t line);
      return op == ReqAtomic && ref_model.rresp_err_lines.exists(line);
    endfunction

    function automatic void stop_traffic();
      cfg.traffic = 0;
      for (int a = 0; a < NumCaching; a++) begin
        ag[a].hammer = 0;
        ag[a].stream = 0;
      end
    endfunction

    // single writer or several readers, sampled every cycle
    function automatic void check_swmr();
      // Count both kinds of holder in one map, readers in the low half and writers in the high
      // half, because this check runs in every cycle and the map dominates its cost.
      int holders[line_t];
      int writers;
      int readers;
      for (int a = 0; a < NumCaching; a++) begin
        foreach (ag[a].cache[l]) begin
          holders[l] += (ag[a].cache[l].st inside {CsE, CsM}) ? 32'h1_0000 : 1;
        end
      end
      foreach (holders[l]) begin
        writers = holders[l] >> 16;
        readers = holders[l] & 16'hffff;
        if (writers > 1 || (writers == 1 && readers > 0))
          fail($sformatf("line %s: %0d writers and %0d readers", hex_line(l), writers, readers));
      end
    endfunction
  endclass

`include "tb_shn_cover_pkg.svh"

endpackage
