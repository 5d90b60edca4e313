// Filter set, eviction entry and inbound rate tests

// ------------------------------------------------------------------
// Port watchers
// ------------------------------------------------------------------

// same-set arrivals at the REQ port of slice 0
bit set_watch = 1'b0;
int set_write_after_write = 0;
int set_read_after_write = 0;
int set_queue_stalls = 0;
int set_queue_reads = 0;
longint set_last_write[int];

// inbound channels of slice 0 taken in consecutive cycles
bit rate_watch = 1'b0;
int rate_r_run = 0;
int rate_r_longest = 0;
int rate_r_pairs = 0;
int rate_dat_run = 0;
int rate_dat_longest = 0;
int rate_dat_pairs = 0;
int rate_both_lanes = 0;
int rate_every_lane = 0;

// A request counts against a WriteBack of its set that reached the port at most 8 cycles
// earlier, which is inside the 7-cycle same-set hold plus the REQ input register.
always @(posedge clk) begin
  int set;
  if (rst_n && set_watch && req_valid[0]) begin
    set = set_of(req_flit[0].addr);
    if (set_last_write.exists(set) && cycle - set_last_write[set] <= 8) begin
      if (req_flit[0].op == ReqWriteBack) set_write_after_write++;
      else if (req_flit[0].op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqReadOnce})
        set_read_after_write++;
    end
    if (req_flit[0].op == ReqWriteBack) set_last_write[set] = cycle;
  end
  if (rst_n && set_watch && u_dut.g_slice[0].u_slice.u_sf_pipe.wq_stall) set_queue_stalls++;
  if (rst_n && set_watch && u_dut.g_slice[0].u_slice.u_sf_pipe.s0_queued) set_queue_reads++;
end

always @(posedge clk) begin
  bit r_beat;
  if (rst_n && rate_watch) begin
    r_beat = r_valid[0] && r_ready[0];
    rate_r_run = r_beat ? rate_r_run + 1 : 0;
    if (rate_r_run > rate_r_longest) rate_r_longest = rate_r_run;
    if (rate_r_run >= 2) rate_r_pairs++;
    rate_dat_run = dat_valid[0] ? rate_dat_run + 1 : 0;
    if (rate_dat_run > rate_dat_longest) rate_dat_longest = rate_dat_run;
    if (rate_dat_run >= 2) rate_dat_pairs++;
    if (rsp_valid[0] == '1) rate_both_lanes++;
    if (rsp_valid[0] == '1 && dat_valid[0] && r_beat) rate_every_lane++;
  end
end

// ------------------------------------------------------------------
// Helpers
// ------------------------------------------------------------------

// lines of one slice in one set
function automatic void lines_of_set(int slice, int set, int count, output line_t lines[$]);
  line_t l;
  lines.delete();
  for (longint k = 1; lines.size() < count; k++) begin
    l = line_t'((k << SetW) | set);
    if (home_slice(l) == slice) lines.push_back(l);
  end
endfunction

function automatic int writebacks_done();
  int n;
  n = 0;
  for (int st = 0; st < 4; st++) n += env.ref_model.cov_rows[int'(ReqWriteBack)][st];
  return n;
endfunction

function automatic int evictions_active_in(int slice);
  int n;
  n = 0;
  foreach (env.ref_model.evs[slice][i]) if (!env.ref_model.evs[slice][i].done) n++;
  return n;
endfunction

function automatic bit eviction_live(line_t line);
  int s;
  s = home_slice(line);
  foreach (env.ref_model.evs[s][i])
  if (!env.ref_model.evs[s][i].done && env.ref_model.evs[s][i].line == line) return 1;
  return 0;
endfunction

// ------------------------------------------------------------------
// Filter write ordering
// ------------------------------------------------------------------

// Agents read, store to and write back lines of eight sets of slice 0, two in each bank, with
// more lines per set than ways, so that every bank keeps a write queued while further writes
// and reads of the same sets arrive.
task automatic test_wq_set_order();
  int agents;
  int windows;
  int base;
  line_t group[$];
  line_t all[$];

  agents  = (NumCaching > 16) ? 16 : NumCaching;
  windows = 4;
  void'($value$plusargs("WINDOWS=%d", windows));
  base = SfSets - 24;
  for (int set = base; set < base + 8; set++) begin
    lines_of_set(0, set, 24, group);
    all = {all, group};
    preload_set(0, set, TagW'(32'h0010_0000));
  end
  note($sformatf(
       "wq_set_order: %0d agents over %0d lines of sets %0d to %0d of slice 0, sets preloaded",
       agents,
       all.size(),
       base,
       base + 7
       ));

  // Hold about 256 lines between the agents, so that each set keeps more live lines than ways.
  env.cfg.mem_fixed = 0;
  env.cfg.mem_lat_min = 10;
  env.cfg.mem_lat_max = 40;
  env.cfg.b_lat = 10;
  env.cfg.jitter = 2;
  env.cfg.qos_mix = 4;
  env.cfg.req_pct = 40;
  env.cfg.store_pct = 60;
  env.cfg.evict_pct = 25;
  env.cfg.silent_pct = 20;
  env.cfg.ru_pct = 40;
  env.cfg.ro_pct = 5;
  env.cfg.max_out = 4;
  env.cfg.capacity = 256 / agents;
  env.cfg.lines = all;
  env.cfg.traffic = 1;
  for (int a = 0; a < agents; a++) env.ag[a].enabled = 1;
  env.io.enabled = 1;

  set_watch = 1;

  for (int i = 0; i < windows; i++) begin
    wait_cycles(1500);
    check_filter_covers(1);
    note($sformatf(
         "wq_set_order: window %0d, %0d transactions, %0d writebacks, %0d evictions (%0d dirty), %0d write queue stalls, %0d lookups read from the queue",
         i,
         completed,
         writebacks_done(),
         env.ref_model.ev_count,
         env.ref_model.ev_dirty,
         set_queue_stalls,
         set_queue_reads
         ));
  end

  env.stop_traffic();
  env.io.enabled = 0;
  wait_quiet(30000);
  set_watch = 0;
  check_filter_covers(0);
  note($sformatf(
       "wq_set_order: %0d WriteBacks and %0d reads within 8 cycles of a WriteBack of their set",
       set_write_after_write,
       set_read_after_write
       ));

  // the collisions aimed at took place
  if (writebacks_done() == 0) fail("wq_set_order: no WriteBack completed");
  if (env.ref_model.ev_count == 0 || env.ref_model.ev_dirty == 0)
    fail("wq_set_order: no filter eviction, or none with dirty data");
  if (set_write_after_write == 0)
    fail("wq_set_order: no two WriteBacks of one set met at the port");
  if (set_read_after_write == 0) fail("wq_set_order: no read followed a WriteBack of its set");
  // A lookup of a set with one queued image reads the queue, and only a second image or a
  // full queue holds it back
  if (set_queue_stalls + set_queue_reads == 0)
    fail("wq_set_order: no lookup met a queued image of its set");
endtask

// ------------------------------------------------------------------
// Same-line requests on a live eviction entry
// ------------------------------------------------------------------

// Every agent answers snoops 600 cycles late, so each back-invalidation keeps its eviction
// entry. New lines of one set fill the eviction buffer, and then every other agent asks for the
// lines whose entries are live, while further new lines of the set wait for an entry.
task automatic test_evict_chain_full();
  int agents;
  int rounds;
  int set;
  int next;
  int issued_on_live;
  int issued_full;
  int max_active;
  int txn;
  line_t lines[$];
  line_t hot[$];

  agents = (NumCaching > 16) ? 16 : NumCaching;
  rounds = 3;
  set = SfSets - 5;
  lines_of_set(0, set, 16 + rounds * (NumEvict + 8), lines);
  note($sformatf(
       "evict_chain_full: set %0d of slice 0, %0d agents, %0d eviction entries",
       set,
       agents,
       NumEvict
       ));

  // fill the set, each line owned and dirty
  for (int i = 0; i < 16; i++) begin
    request(i % agents, ReqReadUnique, lines[i]);
    store_line(i % agents, lines[i]);
  end
  next = 16;
  issued_on_live = 0;
  issued_full = 0;
  max_active = 0;

  for (int r = 0; r < rounds; r++) begin
    for (int a = 0; a < agents; a++) env.ag[a].snp_delay = 600;

    // take every eviction entry and more
    for (int i = 0; i < NumEvict + 8; i++) begin
      void'(env.ag[(next+i)%agents].issue(ReqReadShared, lines[next+i]));
      @(posedge clk);
    end
    next += NumEvict + 8;

    // Lookups of one set are at least 7 cycles apart, so the buffer fills well after the last
    // request was sent.
    for (int n = 0; n < 1000 && evictions_active_in(0) < NumEvict; n++) @(posedge clk);

    // the victims still live in the model
    hot.delete();
    for (int i = 0; i < next && hot.size() < 4; i++)
    if (eviction_live(lines[i])) hot.push_back(lines[i]);
    if (hot.size() == 0) fail($sformatf("evict_chain_full: round %0d has no live eviction", r));
    note($sformatf(
         "evict_chain_full: round %0d, %0d evictions live, same-line requests to %0d victims",
         r,
         evictions_active_in(
             0
         ),
         hot.size()
         ));

    // every agent that is free of a victim asks for it
    foreach (hot[h]) begin
      for (int a = 0; a < agents; a++) begin
        if (env.ag[a].busy(hot[h]) || env.ag[a].cache.exists(hot[h])) continue;
        txn = env.ag[a].issue((a + h) % 3 == 0 ? ReqReadUnique : ReqReadShared, hot[h]);
        if (txn < 0) continue;
        if (eviction_live(hot[h])) issued_on_live++;
        if (eviction_live(hot[h]) && evictions_active_in(0) >= NumEvict) issued_full++;
        if (evictions_active_in(0) > max_active) max_active = evictions_active_in(0);
        @(posedge clk);
      end
      void'(env.io.issue(ReqReadOnce, hot[h]));
    end

    // answer new snoops at once, and let the held ones run out
    for (int a = 0; a < agents; a++) env.ag[a].snp_delay = 0;
    for (int n = 0; n < 20000 && !env.quiet(); n++) begin
      @(posedge clk);
      if (evictions_active_in(0) > max_active) max_active = evictions_active_in(0);
    end
    wait_quiet(20000);
    check_filter_covers(0);

    // make the lines held now dirty again for the next round
    for (int a = 0; a < agents; a++)
    foreach (env.ag[a].cache[l]) if (env.ag[a].cache[l].st == CsE) void'(env.ag[a].store(l));
    note($sformatf(
         "evict_chain_full: round %0d done, %0d transactions, %0d evictions (%0d dirty)",
         r,
         completed,
         env.ref_model.ev_count,
         env.ref_model.ev_dirty
         ));
  end

  note($sformatf(
       "evict_chain_full: %0d requests sent to a line with a live eviction, %0d of them with the buffer full, at most %0d live",
       issued_on_live,
       issued_full,
       max_active
       ));
  if (max_active > NumEvict) fail("evict_chain_full: more evictions live than eviction entries");
  if (max_active < NumEvict) fail("evict_chain_full: the eviction buffer never filled");
  if (issued_full == 0)
    fail(
        "evict_chain_full: no same-line request reached a live eviction while the buffer was full");
  if (env.ref_model.ev_dirty == 0) fail("evict_chain_full: no eviction recalled dirty data");
endtask

// ------------------------------------------------------------------
// Inbound channels at full rate
// ------------------------------------------------------------------

// Four agents stream read misses into slice 0 while the others write back and invalidate shared
// lines and the I/O agent writes full and partial lines, first with credits returned at once and
// a reordering memory, then with inbound responses released in bursts, and last with credits
// reaching the senders up to 80 cycles late, outbound credits held back in stretches and a 4-cycle
// memory. DAT has 12 credits, more than this mix spends within the lag, so the last phase also
// queues a backlog of WriteData behind the fabric and lets it go at once.
// Require a third of the fewest burst-phase cycles with every lane taken that the small build
// showed, so that a shift in stimulus timing alone cannot fail the test.
localparam int BurstHitsMin = 10;

task automatic test_inbound_full_rate();
  int agents;
  int streams;
  int prompt_hits;
  int burst_hits;
  int waited;
  line_t write_line;
  line_t mixed[$];

  agents  = (NumCaching > 16) ? 16 : NumCaching;
  streams = 4;
  pick_lines(0, 24, 8192, mixed);
  note($sformatf(
       "inbound_full_rate: %0d streaming agents, %0d agents over %0d lines of slice 0",
       streams,
       agents - streams,
       mixed.size()
       ));
  for (int a = 0; a < streams; a++) begin
    env.ag[a].enabled = 1;
    env.ag[a].stream = 1;
    env.ag[a].drop_fills = 1;
    env.ag[a].stream_slice = 0;
    env.ag[a].stream_max = 8;
  end
  env.cfg.mem_fixed = 0;
  env.cfg.mem_lat_min = 20;
  env.cfg.mem_lat_max = 120;
  env.cfg.store_pct = 80;
  env.cfg.evict_pct = 50;
  env.cfg.silent_pct = 0;
  env.cfg.ru_pct = 50;
  env.cfg.cu_pct = 50;
  env.cfg.req_pct = 60;
  env.cfg.max_out = 6;
  env.cfg.capacity = 4;
  env.cfg.io_write_pct = 50;
  env.cfg.io_partial_pct = 20;
  env.cfg.io_streams = 8;
  env.cfg.lines = mixed;
  env.cfg.traffic = 1;
  for (int a = streams; a < agents; a++) env.ag[a].enabled = 1;
  env.io.enabled = 1;

  rate_watch = 1;
  for (int i = 0; i < 2; i++) begin
    wait_cycles(1000);
    note($sformatf(
         "inbound_full_rate: prompt credits, cycle %0d, %0d transactions, R run %0d, DAT run %0d",
         (i + 1) * 1000,
         completed,
         rate_r_longest,
         rate_dat_longest
         ));
  end
  prompt_hits = rate_every_lane;

  // Hold every RSP and DAT flit of slice 0 in the fabric for 24 cycles out of 40, so that each
  // release finds a backlog on both lanes and on DAT while R keeps returning reads.
  for (int i = 0; i < 2; i++) begin
    for (int burst = 0; burst < 25; burst++) begin
      lanes_hold();
      wait_cycles(24);
      lanes_flow();
      wait_cycles(16);
    end
    note($sformatf(
         "inbound_full_rate: burst release, cycle %0d, %0d transactions, %0d cycles with every lane",
         (i + 1) * 1000,
         completed,
         rate_every_lane - prompt_hits
         ));
  end
  burst_hits = rate_every_lane - prompt_hits;

  // credits late on both sides
  env.cfg.credit_lag = 80;
  env.cfg.credit_bp = 1;
  env.cfg.credit_bp_on = 40;
  env.cfg.credit_bp_off = 120;
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 4;
  env.cfg.b_lat = 4;

  // Hold DAT while agents 4 to 7 each write six lines that nobody holds, then let it go
  env.dat_allow[0] = 0;
  write_line = line_t'(42'h0060_0000);
  for (int i = 0; i < 24; i++) begin
    write_line = env.next_line(0, write_line);
    if (env.ag[streams + i % 4].io_request(ReqWriteFull, write_line, random_data(), '1) < 0)
      fail($sformatf("inbound_full_rate: agent %0d could not send WriteFull %0d", streams + i % 4, i));
    write_line++;
  end
  waited = 0;
  while (env.dati_q[0].size() < 24 && waited < 2000) begin
    wait_cycles(1);
    waited++;
  end
  note($sformatf("inbound_full_rate: %0d DAT flits queued after %0d cycles", env.dati_q[0].size(),
                 waited));
  env.dat_allow[0] = -1;

  for (int i = 0; i < 2; i++) begin
    wait_cycles(1000);
    note($sformatf(
         "inbound_full_rate: late credits, cycle %0d, %0d transactions, paused RSP %0d and %0d, DAT %0d",
         (i + 1) * 1000,
         completed,
         env.in_paused[0][ChRsp],
         env.in_paused[0][ChRspLane1],
         env.in_paused[0][ChDat]
         ));
  end

  env.stop_traffic();
  env.io.enabled = 0;
  for (int a = 0; a < streams; a++) env.ag[a].enabled = 0;
  wait_quiet(30000);
  rate_watch = 0;
  env.cfg.credit_lag = 0;
  env.cfg.credit_bp = 0;
  note($sformatf(
       "inbound_full_rate: R runs up to %0d beats (%0d back-to-back), DAT runs up to %0d (%0d back-to-back)",
       rate_r_longest,
       rate_r_pairs,
       rate_dat_longest,
       rate_dat_pairs
       ));
  note($sformatf(
       "inbound_full_rate: %0d cycles with both RSP lanes, %0d with both lanes, DAT and R",
       rate_both_lanes,
       rate_every_lane
       ));
  note($sformatf(
       "inbound_full_rate: every lane taken in %0d cycles with prompt credits, %0d with burst release, %0d with late credits",
       prompt_hits,
       burst_hits,
       rate_every_lane - prompt_hits - burst_hits
       ));

  // every inbound channel ran back to back
  if (rate_r_longest < 4) fail("inbound_full_rate: R never carried 4 beats back to back");
  if (rate_dat_pairs == 0) fail("inbound_full_rate: DAT never carried two flits back to back");
  if (rate_both_lanes == 0)
    fail("inbound_full_rate: the RSP lanes never carried two flits at once");
  if (rate_every_lane == 0)
    fail("inbound_full_rate: RSP, DAT and R never all carried a flit at once");
  if (burst_hits < BurstHitsMin)
    fail($sformatf(
         "inbound_full_rate: RSP, DAT and R all carried a flit in %0d cycles of burst release, expected at least %0d",
         burst_hits,
         BurstHitsMin
         ));
  if (env.in_paused[0][ChRsp] + env.in_paused[0][ChRspLane1] == 0)
    fail("inbound_full_rate: late credits never held back an RSP lane");
  if (env.in_paused[0][ChDat] == 0) fail("inbound_full_rate: late credits never held back DAT");
endtask

// ------------------------------------------------------------------
// Slot writes under a run of inbound data
// ------------------------------------------------------------------

// DAT flits, R beats and RetryAcks of slice 0 during the run
bit slot_watch = 1'b0;
int slot_dat_flits = 0;
longint slot_dat_first = -1;
longint slot_dat_last = -1;
int slot_r_beats = 0;
int slot_overlap = 0;
int slot_retry_acks[int];

always @(posedge clk) begin
  bit r_beat;
  int key;
  if (rst_n && slot_watch) begin
    r_beat = r_valid[0] && r_ready[0];
    if (dat_valid[0]) begin
      slot_dat_flits++;
      if (slot_dat_first < 0) slot_dat_first = cycle;
      slot_dat_last = cycle;
    end
    if (r_beat) slot_r_beats++;
    if (dat_valid[0] && r_beat) slot_overlap++;
    if (rspo_valid[0] && rspo_flit[0].op == RspRetryAck) begin
      key = int'(rspo_flit[0].tgt) * 256 + int'(rspo_flit[0].txn);
      slot_retry_acks[key] = slot_retry_acks.exists(key) ? slot_retry_acks[key] + 1 : 1;
    end
  end
end

typedef struct {
  string kind;
  int agent;
  int txn;
  int seq;
  line_t line;
  data_t want;
  longint sent;
  longint done;
} slot_req_t;

// transaction ID that the I/O agent gave to an operation
function automatic int io_txn_of(int seq);
  foreach (env.io.ops[t]) if (env.io.ops[t].seq == seq) return t;
  return -1;
endfunction

function automatic bit slot_done(slot_req_t r);
  if (r.agent == IoNode) return env.io.op_done(r.seq);
  return !env.ag[r.agent].reqs.exists(r.txn);
endfunction

// Caching agents send WriteFull to lines that nobody holds while their WriteData is held in the
// fabric, together with Atomics of every kind, WritePartials to owned lines and read misses.
// Memory holds every read. The fabric then lets DAT go at the rate its credits allow and memory
// returns its reads a few cycles later, so memory data, atomic results and merges are written to
// their slots while the WriteData run goes on.
task automatic test_dat_run_slots();
  string what;
  slot_req_t reqs[$];
  slot_req_t r;
  line_t owned[$];
  data_t base[line_t];
  int owners[$];
  int writers[$];
  int per_writer;
  int reads_per_op;
  int dat_expected;
  int retries_at;
  int resends_at;
  int n;
  int left;
  int retried;
  longint released_at;
  longint longest;
  longint after_release;
  int longest_at;
  bit size64;
  int offset;
  logic [63:0] value;
  logic [63:0] compare;
  logic [63:0] old;
  data_t wdata;
  data_t data;
  be_t be;
  atomic_op_e aop;

  what = "dat_run_slots";
  per_writer = 8;
  reads_per_op = (NumTrk >= 128) ? 4 : 2;
  for (int a = 5; a < ((NumCaching > 13) ? 13 : NumCaching); a++) writers.push_back(a);
  if (!$test$plusargs("TIMEOUT")) timeout = 200000;
  note($sformatf(
       "%s: %0d agents send %0d WriteFull each, with 8 Atomics, 2 WritePartials and %0d reads",
       what,
       writers.size(),
       per_writer,
       4 * reads_per_op
       ));

  // give agents 0 and 1 dirty lines, and agent 2 a share of two of them
  for (int i = 0; i < 6; i++) begin
    owned.push_back(fresh_line(0));
    owners.push_back(i % 2);
    base[owned[i]] = random_data();
    set_line(owners[i], owned[i], base[owned[i]], 0);
  end
  request(2, ReqReadShared, owned[3]);
  request(2, ReqReadShared, owned[5]);
  foreach (owned[i])
    if (env.ref_model.get_dir(owned[i]).st != (i == 3 || i == 5 ? SfO : SfE))
      fail($sformatf("%s: owned line %0d is %s", what, i, env.ref_model.get_dir(owned[i]).st.name()
           ));
  note($sformatf("%s: 6 lines owned by agents 0 and 1, two of them shared by agent 2", what));

  // hold every memory read and every inbound DAT flit of slice 0
  retries_at = env.ref_model.retries;
  resends_at = env.ref_model.resends;
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 1000000;
  env.dat_allow[0] = 0;
  foreach (slot_retry_acks[k]) slot_retry_acks.delete(k);

  // send Atomics of every kind, four to owned lines and four to lines nobody holds
  for (int i = 0; i < 8; i++) begin
    r.kind  = "Atomic";
    r.agent = IoNode;
    r.line  = i < 4 ? owned[i] : fresh_line(0);
    if (!base.exists(r.line)) base[r.line] = init_data(r.line);
    aop = atomic_op_e'(i % 7);
    size64 = i % 2;
    offset = $urandom_range(size64 ? 7 : 15, 0) * (size64 ? 8 : 4);
    value = {$urandom, $urandom};
    compare = $urandom_range(1, 0) ?
        get_operand(base[r.line], offset, size64) : {$urandom, $urandom};
    wdata = put_operand(put_operand('0, offset, size64, value), offset ^ 32, size64, compare);
    r.want = atomic_line(base[r.line], aop, size64, offset, wdata, old);
    r.seq = env.io.atomic(r.line, aop, size64, offset, value, compare);
    r.txn = io_txn_of(r.seq);
    r.sent = cycle;
    r.done = -1;
    reqs.push_back(r);
  end

  // send WritePartials to the last two owned lines, one held E and one held O
  for (int i = 4; i < 6; i++) begin
    r.kind = "WritePartial";
    r.agent = IoNode;
    r.line = owned[i];
    data = random_data();
    be = {$urandom, $urandom};
    r.want = merge_bytes(base[r.line], data, be);
    r.seq = env.io.write(ReqWritePartial, r.line, data, be, i - 4);
    r.txn = io_txn_of(r.seq);
    r.sent = cycle;
    r.done = -1;
    reqs.push_back(r);
  end

  // send ReadShared and ReadUnique misses from agents 3 and 4
  for (int i = 0; i < 4 * reads_per_op; i++) begin
    r.kind  = i % 2 ? "ReadUnique" : "ReadShared";
    r.agent = 3 + (i / 2) % 2;
    r.line  = fresh_line(0);
    r.want  = init_data(r.line);
    r.seq   = -1;
    r.txn   = env.ag[r.agent].issue(i % 2 ? ReqReadUnique : ReqReadShared, r.line);
    r.sent  = cycle;
    r.done  = -1;
    reqs.push_back(r);
  end

  // send the WriteFull bursts, one agent after the other
  for (int i = 0; i < per_writer * writers.size(); i++) begin
    r.kind  = "WriteFull";
    r.agent = writers[i%writers.size()];
    r.line  = fresh_line(0);
    r.want  = random_data();
    r.seq   = -1;
    r.txn   = env.ag[r.agent].io_request(ReqWriteFull, r.line, r.want, '1);
    r.sent  = cycle;
    r.done  = -1;
    reqs.push_back(r);
  end

  // wait until every WriteData, operand and recalled line waits in the fabric
  dat_expected = per_writer * writers.size() + 8 + 2 + 4 + 2;
  n = 0;
  while (env.dati_q[0].size() < dat_expected && n < 5000) begin
    @(posedge clk);
    n++;
  end
  if (env.dati_q[0].size() < dat_expected)
    fail($sformatf(
         "%s: %0d DAT flits held in the fabric, expected %0d",
         what,
         env.dati_q[0].size(),
         dat_expected
         ));
  else note($sformatf("%s: %0d DAT flits held after %0d cycles", what, dat_expected, n));
  wait_cycles(20);

  // let DAT go, then memory a few cycles later
  slot_watch = 1;
  env.dat_allow[0] = -1;
  released_at = cycle;
  wait_cycles(6);
  env.cfg.mem_lat = 80;
  release_reads(0);
  note($sformatf("%s: DAT released, memory released 6 cycles later", what));

  // wait for every request
  n = 0;
  do begin
    @(posedge clk);
    n++;
    left = 0;
    foreach (reqs[i]) begin
      if (reqs[i].done < 0) begin
        if (slot_done(reqs[i])) reqs[i].done = cycle;
        else left++;
      end
    end
    if (n % 1000 == 0)
      note($sformatf("%s: %0d of %0d open after %0d cycles", what, left, reqs.size(), n));
  end while (left > 0 && n < 20000);
  slot_watch = 0;
  if (left > 0) fail($sformatf("%s: %0d of %0d requests still open", what, left, reqs.size()));

  // report the run
  note($sformatf(
       "%s: %0d DAT flits in %0d cycles, %0d R beats, %0d cycles with a DAT flit and an R beat",
       what,
       slot_dat_flits,
       slot_dat_last - slot_dat_first + 1,
       slot_r_beats,
       slot_overlap
       ));
  report_figure("DAT use during the run",
                100.0 * slot_dat_flits / (slot_dat_last - slot_dat_first + 1), "%");
  longest = 0;
  longest_at = 0;
  after_release = 0;
  foreach (reqs[i]) begin
    if (reqs[i].done - reqs[i].sent > longest) begin
      longest = reqs[i].done - reqs[i].sent;
      longest_at = i;
    end
    if (reqs[i].done - released_at > after_release) after_release = reqs[i].done - released_at;
  end
  note($sformatf(
       "%s: longest completion %0d cycles from its send, %s to %s, held %0d cycles before the release",
       what,
       longest,
       reqs[longest_at].kind,
       hex_line(
           reqs[longest_at].line
       ),
       released_at - reqs[longest_at].sent
       ));
  report_figure("longest completion time from the send", real'(longest), " cycles");
  report_figure("last completion after the release", real'(after_release), " cycles");
  if (slot_overlap == 0) fail($sformatf("%s: no R beat arrived during the DAT run", what));

  // check that nothing was retried twice and every retry was resent once
  retried = 0;
  foreach (slot_retry_acks[k]) begin
    retried++;
    if (slot_retry_acks[k] > 1)
      fail($sformatf(
           "%s: node %0d txn %0d retried %0d times", what, k / 256, k % 256, slot_retry_acks[k]));
  end
  if (env.ref_model.resends - resends_at != env.ref_model.retries - retries_at)
    fail($sformatf(
         "%s: %0d RetryAck and %0d resends",
         what,
         env.ref_model.retries - retries_at,
         env.ref_model.resends - resends_at
         ));
  note($sformatf("%s: %0d requests retried, none twice", what, retried));

  // check the data and state of every line
  wait_quiet(20000);
  env.cfg.mem_fixed = 0;
  foreach (reqs[i]) begin
    if (reqs[i].kind == "ReadShared" || reqs[i].kind == "ReadUnique") begin
      if (!expect_state(reqs[i].agent, reqs[i].line, CsE)) continue;
      if (env.ag[reqs[i].agent].cache[reqs[i].line].data != reqs[i].want)
        fail($sformatf(
             "%s: %s of %s returned wrong data", what, reqs[i].kind, hex_line(reqs[i].line)));
      continue;
    end
    if (reqs[i].kind == "Atomic" && env.io.result[reqs[i].seq] != base[reqs[i].line])
      fail($sformatf(
           "%s: Atomic on %s did not return the line before it", what, hex_line(reqs[i].line)));
    expect_no_holder(reqs[i].line, what);
    expect_line(reqs[i].line, reqs[i].want, $sformatf("%s %s", what, reqs[i].kind));
  end
  note($sformatf("%s: %0d lines read back", what, reqs.size()));
endtask

task automatic run_stress_tests(string name, output bit found);
  found = 1;
  case (name)
    "wq_set_order": test_wq_set_order();
    "evict_chain_full": test_evict_chain_full();
    "inbound_full_rate": test_inbound_full_rate();
    "dat_run_slots": test_dat_run_slots();
    default: found = 0;
  endcase
endtask
