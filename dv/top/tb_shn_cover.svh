// Cover points seen at the ports

typedef struct {
  int qos;
  bit resend;
  bit reserved;
  bit decided;
  longint arrived;
  longint granted;
} cover_req_t;

longint cover_cycle = 0;
int cover_up_edges = 0;
int cover_credit_edge[Slices];
bit cover_req_seen[Slices];
int cover_waiting[Slices][NumQos];
longint cover_grant_at[Slices][NumCaching+1][NumQos][$];
longint cover_ack_at[Slices][256];
int cover_answered[Slices][256];
cover_req_t cover_reqs[Slices][int];
int cover_ar_ids[Slices][$];
int cover_err_base[Slices][10];

function automatic int cover_key(int node, int txn);
  return node * 256 + txn;
endfunction

function automatic void cover_clear();
  foreach (cover_credit_edge[s]) cover_credit_edge[s] = -1;
  foreach (cover_req_seen[s]) cover_req_seen[s] = 1'b0;
  foreach (cover_waiting[s, q]) cover_waiting[s][q] = 0;
  foreach (cover_grant_at[s, a, q]) cover_grant_at[s][a][q].delete();
  foreach (cover_ack_at[s, k]) cover_ack_at[s][k] = -1;
  foreach (cover_answered[s, k]) cover_answered[s][k] = -1;
  foreach (cover_reqs[s]) cover_reqs[s].delete();
  foreach (cover_ar_ids[s]) cover_ar_ids[s].delete();
  foreach (cover_err_base[s, c]) cover_err_base[s][c] = 0;
endfunction

// A new request may take its class's reserved tracker only while another class has a waiting
// retry and its own class has none. The REQ buffer decides in arrival order, so the condition
// must hold from arrival until this request or a later one is answered.
function automatic bit cover_reserved_only(int s, int qos);
  bit other;
  other = 1'b0;
  for (int q = 0; q < NumQos; q++) if (q != qos && cover_waiting[s][q] > 0) other = 1'b1;
  return other && cover_waiting[s][qos] == 0;
endfunction

function automatic void cover_recheck(int s);
  foreach (cover_reqs[s][k])
  if (!cover_reqs[s][k].decided && !cover_reserved_only(s, cover_reqs[s][k].qos))
    cover_reqs[s][k].reserved = 1'b0;
endfunction

// first answer to a request, which names its tracker
function automatic void cover_answer(int s, int node, int txn, int tracker, bit retried, bit err);
  cover_req_t r;
  int k;
  string cls;
  if (tracker < 256) cover_answered[s][tracker] = node;
  k = cover_key(node, txn);
  if (!cover_reqs[s].exists(k)) return;
  r = cover_reqs[s][k];
  cover_reqs[s].delete(k);
  foreach (cover_reqs[s][i]) if (cover_reqs[s][i].arrived < r.arrived) cover_reqs[s][i].decided = 1'b1;
  if (retried) return;
  cls = $sformatf("retry.%0d.", r.qos);

  // Requests with an error take a tracker ahead of the waiting classes.
  if (!r.resend && r.reserved && !err) cover_hit({cls, "reserved"});
  if (r.resend && tracker < 256 && cover_ack_at[s][tracker] >= 0) begin
    if (r.granted >= 0 && r.granted < cover_ack_at[s][tracker]) cover_hit({cls, "grant_early"});
    if (r.arrived < cover_ack_at[s][tracker]) cover_hit({cls, "resend_waits"});
  end
endfunction

// RSP lanes and the DAT channel in one cycle
function automatic void cover_lanes(int s);
  int flits;
  int acks;
  int named[int];
  flits = 0;
  acks = 0;
  for (int l = 0; l < RspInLanes; l++) begin
    if (!rsp_valid[s][l]) continue;
    flits++;
    if (rsp_flit[s][l].op == RspCompAck) begin
      acks++;
      if (l == 1) cover_hit("lanes.compack_lane1");
    end
    named[int'(rsp_flit[s][l].txn)] = named.exists(int'(rsp_flit[s][l].txn)) ?
        named[int'(rsp_flit[s][l].txn)] + 1 : 1;
  end
  if (flits == RspInLanes) cover_hit("lanes.both");
  if (acks == RspInLanes) cover_hit("lanes.two_compacks");

  // count a SnpRespData or WriteData with the responses it shares a cycle with
  if (dat_valid[s] && dat_flit[s].hdr.op != DatCompData &&
      named.exists(int'(dat_flit[s].hdr.txn)) && named[int'(dat_flit[s].hdr.txn)] == RspInLanes)
    cover_hit("lanes.three_to_one");
endfunction

initial cover_clear();

always @(posedge clk) begin
  int slice;
  int code;
  int k;
  req_flit_t f;
  cover_req_t entry;
  cover_cycle++;

  // reset in traffic, and the first APB access and REQ flit after it
  if (!rst_n) begin
    if (cover_up_edges > 2 && env != null && !env.quiet()) cover_hit("reset.mid_traffic");
    cover_up_edges = 0;
    cover_clear();
  end else if (cover_up_edges < 1000000) begin
    cover_up_edges++;
  end
  if (rst_n && cover_up_edges == 3 && psel && !penable) cover_hit("reset.first_apb");

  for (int s = 0; s < Slices; s++) begin
    if (!rst_n) continue;
    if (req_credit[s] && cover_credit_edge[s] < 0) cover_credit_edge[s] = cover_up_edges;
    if (req_valid[s] && !cover_req_seen[s]) begin
      cover_req_seen[s] = 1'b1;
      if (cover_credit_edge[s] >= 0 && cover_up_edges == cover_credit_edge[s] + 1)
        cover_hit("reset.first_req");
    end

    // requests and CompAcks reaching the home
    if (req_valid[s]) begin
      f = req_flit[s];
      entry.qos = int'(f.qos);
      entry.resend = !f.allow_retry;
      entry.reserved = f.allow_retry && cover_reserved_only(s, int'(f.qos));
      entry.decided = 1'b0;
      entry.arrived = cover_cycle;
      entry.granted = -1;
      if (entry.resend && int'(f.src) <= NumCaching &&
          cover_grant_at[s][int'(f.src)][entry.qos].size() > 0)
        entry.granted = cover_grant_at[s][int'(f.src)][entry.qos].pop_front();
      cover_reqs[s][cover_key(int'(f.src), int'(f.txn))] = entry;
    end
    // Take a CompAck only from the agent that its tracker answered, because tests send stray ones.
    for (int l = 0; l < RspInLanes; l++)
    if (rsp_valid[s][l] && rsp_flit[s][l].op == RspCompAck &&
        cover_answered[s][int'(rsp_flit[s][l].txn)] == int'(rsp_flit[s][l].src))
      cover_ack_at[s][int'(rsp_flit[s][l].txn)] = cover_cycle;
    cover_lanes(s);

    // answers, retries and grants from the home
    if (rspo_valid[s]) begin
      case (rspo_flit[s].op)
        RspRetryAck: begin
          cover_hit($sformatf("retry.%0d.retryack", rspo_flit[s].qos));
          cover_answer(s, int'(rspo_flit[s].tgt), int'(rspo_flit[s].txn), 256, 1'b1, 1'b0);
          cover_waiting[s][rspo_flit[s].qos]++;
          cover_recheck(s);
        end
        RspCreditGrant: begin
          cover_hit($sformatf("retry.%0d.creditgrant", rspo_flit[s].qos));
          if (int'(rspo_flit[s].tgt) <= NumCaching)
            cover_grant_at[s][int'(rspo_flit[s].tgt)][rspo_flit[s].qos].push_back(cover_cycle);
          if (cover_waiting[s][rspo_flit[s].qos] > 0) cover_waiting[s][rspo_flit[s].qos]--;
          cover_recheck(s);
        end
        default: begin
          if (rspo_flit[s].op == RspComp && rspo_flit[s].err) cover_hit("err.comp");
          cover_answer(s, int'(rspo_flit[s].tgt), int'(rspo_flit[s].txn),
                       int'(rspo_flit[s].dbid), 1'b0, rspo_flit[s].err);
        end
      endcase
    end
    if (dato_valid[s]) begin
      if (dato_flit[s].hdr.op == DatCompData && dato_flit[s].hdr.err) cover_hit("err.compdata");
      cover_answer(s, int'(dato_flit[s].hdr.tgt), int'(dato_flit[s].hdr.txn),
                   int'(dato_flit[s].hdr.dbid), 1'b0, dato_flit[s].hdr.err);
    end
    if (snp_valid[s] && is_fwd_snoop(snp_flit[s].op))
      cover_answer(s, int'(snp_flit[s].fwd_node), int'(snp_flit[s].fwd_txn),
                   int'(snp_flit[s].txn), 1'b0, 1'b0);

    // memory side
    if (ar_valid[s] && ar_ready[s]) cover_ar_ids[s].push_back(int'(ar[s].id));
    if (r_valid[s] && r_ready[s]) begin
      if (r[s].resp != 2'b00) cover_hit("mem.rresp_error");
      k = -1;
      foreach (cover_ar_ids[s][i]) if (k < 0 && cover_ar_ids[s][i] == int'(r[s].id)) k = i;
      if (k > 0) cover_hit("mem.r_out_of_order");
      if (k >= 0) cover_ar_ids[s].delete(k);
    end
    if (b_valid[s] && b_ready[s] && b[s].resp != 2'b00) cover_hit("mem.bresp_error");
  end

  // Take the event counts from the counter reads, less what was read before the last clear.
  if (rst_n && psel && penable && pready && !pslverr) begin
    slice = int'(paddr[14:12]);
    code  = (int'(paddr[11:0]) - 'h40) / 4;
    if (slice < Slices && paddr[11:0] >= 12'h044 && paddr[11:0] <= 12'h064 && paddr[1:0] == 0) begin
      if (pwrite) begin
        cover_err_base[slice][code] = 0;
      end else if (int'(prdata[15:0]) > cover_err_base[slice][code]) begin
        cover_hit($sformatf("err.code.%0d", code), int'(prdata[15:0]) - cover_err_base[slice][code]);
        cover_err_base[slice][code] = int'(prdata[15:0]);
      end
    end
  end
end

// read every event counter once the test has drained
task automatic cover_read_counters();
  logic [31:0] v;
  for (int s = 0; s < Slices; s++)
  for (int code = 1; code <= 9; code++) apb_read(s, 'h40 + 4 * code, v);
endtask
