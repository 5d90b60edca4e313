// Filter agreement on one set
module shn_comp_sfset
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // agent choices
    input logic    issue_go_i,
    input node_t   issue_src_i,
    input logic    issue_line_i,
    input req_op_e issue_op_i,
    input logic    silent_go_i,
    input agent_t  silent_agent_i,
    input logic    silent_line_i,
    input logic    silent_store_i,

    // tracker table and hazard unit choices
    input logic                   alloc_go_i,
    input trk_t                   alloc_trk_i,
    input node_t                  alloc_src_i,
    input logic                   alloc_line_i,
    input req_flit_t              alloc_req_i,
    input logic                   replay_go_i,
    input trk_t                   replay_trk_i,
    input logic      [NumTrk-1:0] chained_i,
    input logic      [NumTrk-1:0] waiting_i,
    input logic      [NumTrk-1:0] release_i,

    // choices of the other pipeline neighbours
    input logic       ar_ready_i,
    input logic       job_ready_i,
    input wbb_match_t wbb_cmp_i,

    // eviction engine neighbours
    input logic      wake_go_i,
    input evict_t    wake_idx_i,
    input logic      evict_job_ready_i,
    input logic      done_go_i,
    input evict_t    done_idx_i,
    input snp_done_t done_i,
    input logic      wr_ready_i,
    input logic      posted_go_i,
    input evict_t    posted_idx_i
);

  localparam int NumLines = 2;
  localparam int NumSources = NumCaching + 1;
  localparam int NumStages = 4;
  localparam int WqSlots = SfWqDepth + 1;

  // ------------------------------------------------------------------
  // Lines and helpers
  // ------------------------------------------------------------------

  // Place both lines in set 0 of bank 0, with tags 1 and 2
  line_t [NumLines-1:0] line_q;

  assign line_q[0] = line_t'('h4);
  assign line_q[1] = line_t'('h8);

  `include "shn_comp_agree.svh"

  // ------------------------------------------------------------------
  // Registers of the units, by name
  // ------------------------------------------------------------------

  // pipeline control and its input registers
  logic      init_row;
  logic      maint_seen;
  maint_op_t maint_reg;
  logic      alloc_reg_valid;
  alloc_t    alloc_reg_op;
  logic      alloc_reg_spec;
  logic      alloc_reg_repair;
  logic      alloc_reg_maint;
  logic      replay_reg_valid;
  alloc_t    replay_reg_op;
  logic      replay_reg_spec;
  logic      replay_reg_repair;
  logic      replay_reg_maint;

  assign init_row          = u_pipe.init_row_q;
  assign maint_seen        = u_pipe.maint_seen_q;
  assign maint_reg         = u_pipe.maint_q;
  assign alloc_reg_valid   = u_pipe.alloc_valid_q;
  assign alloc_reg_op      = u_pipe.alloc_q.op;
  assign alloc_reg_spec    = u_pipe.alloc_q.spec;
  assign alloc_reg_repair  = u_pipe.alloc_q.repair;
  assign alloc_reg_maint   = u_pipe.alloc_q.maint;
  assign replay_reg_valid  = u_pipe.replay_valid_q;
  assign replay_reg_op     = u_pipe.replay_q.op;
  assign replay_reg_spec   = u_pipe.replay_q.spec;
  assign replay_reg_repair = u_pipe.replay_q.repair;
  assign replay_reg_maint  = u_pipe.replay_q.maint;

  // stages S1 to S4 and their lookups
  logic   [NumStages-1:0] stage_valid;
  alloc_t [NumStages-1:0] stage_op;
  logic   [NumStages-1:0] stage_spec;
  logic   [NumStages-1:0] stage_repair;
  logic   [NumStages-1:0] stage_maint;

  assign stage_valid = {u_pipe.s4_valid_q, u_pipe.s3_valid_q, u_pipe.s2_valid_q, u_pipe.s1_valid_q};
  assign stage_op = {u_pipe.s4_op_q.op, u_pipe.s3_op_q.op, u_pipe.s2_op_q.op, u_pipe.s1_op_q.op};
  assign stage_spec = {
    u_pipe.s4_op_q.spec, u_pipe.s3_op_q.spec, u_pipe.s2_op_q.spec, u_pipe.s1_op_q.spec
  };
  assign stage_repair = {
    u_pipe.s4_op_q.repair, u_pipe.s3_op_q.repair, u_pipe.s2_op_q.repair, u_pipe.s1_op_q.repair
  };
  assign stage_maint = {
    u_pipe.s4_op_q.maint, u_pipe.s3_op_q.maint, u_pipe.s2_op_q.maint, u_pipe.s1_op_q.maint
  };

  // queue reads in S1 and S2, and the S2 set and bank select
  logic                  s1_queued;
  logic                  s2_queued;
  logic    [   SetW-1:0] s2_set;
  logic    [SfBanks-1:0] s2_bank;
  sf_set_t               s2_queue_word;

  assign s1_queued     = u_pipe.s1_queued_q;
  assign s2_queued     = u_pipe.s2_queued_q;
  assign s2_set        = u_pipe.s2_set_q;
  assign s2_bank       = u_pipe.s2_bank_q;
  assign s2_queue_word = u_pipe.wq_read_word;

  // data that S3 to S5 carry
  sf_way_t   [SfWays-1:0] s3_ways;
  logic      [  LruW-1:0] s3_lru;
  logic      [SfWays-1:0] s3_ded;
  sf_way_t   [SfWays-1:0] s4_ways;
  logic      [  LruW-1:0] s4_lru;
  logic                   s4_hit;
  logic      [  WayW-1:0] s4_hit_way;
  sf_state_e              s4_state;
  agent_t                 s4_owner;
  shr_t                   s4_sharers;
  logic                   s4_has_free;
  logic      [  WayW-1:0] s4_free_way;
  logic                   s5_valid;
  logic      [  SetW-1:0] s5_set;
  sf_way_t   [SfWays-1:0] s5_ways;
  logic      [  LruW-1:0] s5_lru;
  logic      [  WayW-1:0] s5_way;
  sf_set_t                s5_word;

  assign s3_ways     = u_pipe.s3_ways_q;
  assign s3_lru      = u_pipe.s3_lru_q;
  assign s3_ded      = u_pipe.s3_ded_q;
  assign s4_ways     = u_pipe.s4_ways_q;
  assign s4_lru      = u_pipe.s4_lru_q;
  assign s4_hit      = u_pipe.s4_hit_q;
  assign s4_hit_way  = u_pipe.s4_hit_way_q;
  assign s4_state    = u_pipe.s4_state_q;
  assign s4_owner    = u_pipe.s4_owner_q;
  assign s4_sharers  = u_pipe.s4_sharers_q;
  assign s4_has_free = u_pipe.s4_has_free_q;
  assign s4_free_way = u_pipe.s4_free_way_q;
  assign s5_valid    = u_pipe.s5_valid_q;
  assign s5_set      = u_pipe.s5_set_q;
  assign s5_ways     = u_pipe.s5_ways_q;
  assign s5_lru      = u_pipe.s5_lru_q;
  assign s5_way      = u_pipe.s5_way_q;
  assign s5_word     = u_pipe.wq_push_word;

  // write queue
  logic    [        WqSlots-1:0] wq_valid;
  logic    [           SetW-1:0] wq_set         [WqSlots];
  logic    [        WqSlots-1:0] wq_older       [WqSlots];
  sf_set_t                       wq_image       [WqSlots];
  logic                          wq_read;
  logic    [$clog2(WqSlots)-1:0] wq_head;
  logic    [$clog2(WqSlots)-1:0] wq_other;
  logic    [$clog2(WqSlots)-1:0] wq_fill;
  logic    [$clog2(WqSlots)-1:0] wq_other_slot;
  logic    [        SfBanks-1:0] wq_other_sel;
  logic                          wq_other_valid;

  assign wq_valid       = u_pipe.u_wq.valid_q;
  assign wq_head        = u_pipe.u_wq.head_q;
  assign wq_other       = u_pipe.u_wq.other_q;
  assign wq_fill        = u_pipe.u_wq.fill_q;
  assign wq_other_slot  = u_pipe.u_wq.other_slot_q;
  assign wq_other_sel   = u_pipe.u_wq.other_sel_q;
  assign wq_other_valid = u_pipe.u_wq.other_valid_q;
  assign wq_read        = u_pipe.u_wq.read_q;

  for (genvar i = 0; i < WqSlots; i++) begin : g_wq_slot
    assign wq_set[i]   = u_pipe.u_wq.set_q[i];
    assign wq_older[i] = u_pipe.u_wq.older_q[i];
    assign wq_image[i] = u_pipe.u_wq.image_q[i];
  end

  // bank 0, its request register and the write data of the cycle after
  logic    bank_req;
  logic    bank_we;
  logic    bank_addr;
  sf_set_t bank_row;
  sf_set_t bank_rdata;
  sf_set_t bank_wdata;

  assign bank_req   = u_pipe.g_bank[0].u_ram.g_flop.req;
  assign bank_we    = u_pipe.g_bank[0].u_ram.g_flop.we;
  assign bank_addr  = u_pipe.g_bank[0].u_ram.g_flop.addr;
  assign bank_row   = u_pipe.g_bank[0].u_ram.mem[0];
  assign bank_rdata = u_pipe.ram_rdata[0];
  assign bank_wdata = u_pipe.g_wdata[0].wdata_q;

  // Follow the write word of bank 0: zero after a sweep cycle, else the
  // head image of the last cycle
  sf_set_t bank_word_q;

  always_ff @(posedge clk_i) begin
    bank_word_q <= init_busy ? '0 : u_pipe.wq_head_word;
  end

  // eviction engine
  logic       [NumEvict-1:0] evict_job_sent;
  logic       [NumEvict-1:0] evict_done;
  logic       [NumEvict-1:0] evict_head;
  logic       [NumEvict-1:0] evict_dirty;
  logic       [NumEvict-1:0] evict_wr_sent;
  logic       [NumEvict-1:0] evict_posted;
  sf_victim_t [NumEvict-1:0] evict_entry;

  assign evict_job_sent = u_evict.job_sent_q;
  assign evict_done     = u_evict.done_q;
  assign evict_head     = u_evict.head_q;
  assign evict_dirty    = u_evict.dirty_q;
  assign evict_wr_sent  = u_evict.wr_sent_q;
  assign evict_posted   = u_evict.posted_q;
  assign evict_entry    = u_evict.entry_q;

  // ------------------------------------------------------------------
  // Newest image of set 0
  // ------------------------------------------------------------------

  // Follow the image that S5 queues. The sweep leaves a zero word, which is
  // also a valid codeword of an empty set.
  sf_set_t image_q;
  sf_set_t newest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) image_q <= '0;
    else if (s5_valid) image_q <= s5_word;
  end

  assign newest = s5_valid ? s5_word : image_q;

  // Encode the image again to check its code bits
  logic [EntryEccW-1:0] image_ecc;
  logic [  LruEccW-1:0] image_lru_ecc;

  shn_secded_enc #(
      .DataW(EntryW)
  ) u_image_enc (
      .data_i(image_q.ways[0].entry),
      .ecc_o (image_ecc)
  );

  shn_secded_enc #(
      .DataW(LruW)
  ) u_image_lru_enc (
      .data_i(image_q.lru),
      .ecc_o (image_lru_ecc)
  );

  // Entry of a line in an image, or an empty one
  function automatic sf_entry_t line_entry(input sf_set_t word, input line_t line);
    sf_entry_t entry;
    entry = word.ways[0].entry;
    if (entry.state == SfI || entry.tag != line[LineW-1:SetW]) entry = '0;
    return entry;
  endfunction

  // Check an entry against the agents' states of its line
  function automatic logic disagrees(input sf_entry_t entry, input cstate_e [NumCaching-1:0] held);
    agent_mask_t mask;
    logic        has_owner;
    logic        has_sharers;
    logic        bad;
    mask        = shr_mask(entry.sharers);
    has_owner   = entry.state == SfE || entry.state == SfO;
    has_sharers = entry.state == SfS || entry.state == SfO;
    bad         = 1'b0;
    for (int a = 0; a < NumCaching; a++) begin
      if (held[a] != CsI && !(has_owner && int'(entry.owner) == a) && !(has_sharers && mask[a]))
        bad = 1'b1;
      if (owned(held[a]) && !(has_owner && int'(entry.owner) == a)) bad = 1'b1;
    end
    return bad;
  endfunction

  // Agents' states of one line
  function automatic cstate_e [NumCaching-1:0] line_states(
      input cstate_e [NumCaching-1:0][NumLines-1:0] states, input int line_index);
    cstate_e [NumCaching-1:0] held;
    for (int a = 0; a < NumCaching; a++) held[a] = states[a][line_index];
    return held;
  endfunction

  function automatic logic is_write(input req_op_e op);
    return op == ReqWriteFull || op == ReqWritePartial;
  endfunction

  // Requests that a source sends in some state
  function automatic logic op_allowed(input node_t src, input req_op_e op);
    if (!is_caching(src)) return op == ReqReadOnce || op == ReqWriteFull || op == ReqWritePartial;
    return op == ReqReadShared || op == ReqReadUnique || op == ReqCleanUnique ||
        op == ReqWriteBack || op == ReqEvict || op == ReqWriteFull || op == ReqWritePartial;
  endfunction

  // ------------------------------------------------------------------
  // Invariants
  // ------------------------------------------------------------------

  // Every lookup and queued image is for set 0, and maintenance stays idle
  logic set_bad;

  always_comb begin
    set_bad = maint_seen || maint_reg != '0 || init_row != 1'b0;
    if (!alloc_reg_spec || alloc_reg_repair || alloc_reg_maint) set_bad = 1'b1;
    if (alloc_reg_valid && alloc_reg_op.req.addr[SetW-1:0] != '0) set_bad = 1'b1;
    if (replay_reg_valid && (replay_reg_op.req.addr[SetW-1:0] != '0 || replay_reg_spec ||
                             replay_reg_maint))
      set_bad = 1'b1;
    for (int k = 0; k < NumStages; k++) begin
      if (stage_valid[k] && (stage_op[k].req.addr[SetW-1:0] != '0 || stage_maint[k]))
        set_bad = 1'b1;
    end
    if (s5_valid && s5_set != '0) set_bad = 1'b1;
    for (int i = 0; i < WqSlots; i++) begin
      if (wq_valid[i] && wq_set[i] != '0) set_bad = 1'b1;
    end
  end

  // Set 0 has one lookup in flight. Its image is in one place besides: the
  // write queue or the bank write in flight. A lookup that read the queued
  // image meets it in the queue at S1 and in the bank write at S2.
  logic stage_bad;
  int   lookups;
  logic queued_any;
  logic bank_write;

  always_comb begin
    lookups = int'(s5_valid);
    for (int k = 0; k < NumStages; k++) lookups += int'(stage_valid[k]);
    queued_any = |wq_valid;
    bank_write = bank_req && bank_we;
    stage_bad  = lookups > 1 || (queued_any && bank_write);
    if (queued_any && lookups != 0 && !(stage_valid[0] && s1_queued)) stage_bad = 1'b1;
    if (bank_write && lookups != 0 && !(stage_valid[1] && s2_queued)) stage_bad = 1'b1;

    // mark only a lookup that read the queue in S1 and S2
    if (s1_queued && !(stage_valid[0] && queued_any)) stage_bad = 1'b1;
    if (s2_queued && !(stage_valid[1] && bank_write)) stage_bad = 1'b1;

    // hold nothing during the sweep, write zeros just after it and the head
    // image from then on
    if (init_busy && (lookups != 0 || queued_any || bank_req || image_q != '0 ||
                      replay_reg_valid || alloc_reg_valid))
      stage_bad = 1'b1;
    if (bank_wdata != bank_word_q) stage_bad = 1'b1;

    // read the bank row in S1 and find it at the bank output or the queue
    // port in S2
    if (bank_req && bank_addr != 1'b0) stage_bad = 1'b1;
    if (stage_valid[0] && !(bank_req && !bank_we)) stage_bad = 1'b1;
    if (stage_valid[1]) begin
      if (s2_set != '0 || s2_bank != (s2_queued ? SfBanks'(0) : SfBanks'(1))) stage_bad = 1'b1;
      if (!s2_queued && bank_rdata != image_q) stage_bad = 1'b1;
      if (s2_queued && s2_queue_word != image_q) stage_bad = 1'b1;
    end

    // carry the corrected image through S3, S4 and S5
    if (stage_valid[2] && (s3_ways != image_q.ways || s3_lru != image_q.lru || s3_ded != '0))
      stage_bad = 1'b1;
    if (stage_valid[3]) begin
      if (s4_ways != image_q.ways || s4_lru != image_q.lru || s4_hit_way != '0 || s4_free_way != '0)
        stage_bad = 1'b1;
      if (s4_state != image_q.ways[0].entry.state || s4_owner != image_q.ways[0].entry.owner ||
          s4_sharers != image_q.ways[0].entry.sharers)
        stage_bad = 1'b1;
      if (s4_has_free != (image_q.ways[0].entry.state == SfI)) stage_bad = 1'b1;
      if (s4_hit != (image_q.ways[0].entry.state != SfI &&
                     image_q.ways[0].entry.tag == stage_op[3].req.addr[LineW-1:SetW]))
        stage_bad = 1'b1;
    end
    if (s5_valid && (s5_ways != image_q.ways || s5_lru != image_q.lru || s5_way != '0))
      stage_bad = 1'b1;
  end

  // The write queue holds at most the one image of set 0, as its head.
  // Every entry is in bank 0, so the other port's entry is the head, no
  // bank takes the other port's image, and a queue read of S1 addresses the
  // head as well.
  logic wq_bad;

  always_comb begin
    int queued;
    queued = 0;
    for (int i = 0; i < WqSlots; i++) queued += int'(wq_valid[i]);
    wq_bad = queued > 1 || wq_other_valid || wq_other != wq_head;
    if (wq_other_slot != wq_head || wq_other_sel != '0) wq_bad = 1'b1;
    if (int'(wq_head) >= WqSlots || int'(wq_fill) >= WqSlots) wq_bad = 1'b1;
    if (wq_valid[wq_fill]) wq_bad = 1'b1;
    if (s1_queued && !wq_valid[wq_head]) wq_bad = 1'b1;
    if (wq_read != s1_queued) wq_bad = 1'b1;

    // Require the S2 flop copy to be zero outside a queue read. It has no
    // reset, and left free it makes the yices induction step run for many
    // minutes.
    if (s2_queue_word != (s2_queued ? image_q : '0)) wq_bad = 1'b1;
    for (int i = 0; i < WqSlots; i++) begin
      if (wq_valid[i]) begin
        if (int'(wq_head) != i || (wq_older[i] & wq_valid) != '0) wq_bad = 1'b1;
        if (wq_image[i] != image_q) wq_bad = 1'b1;
      end
    end
  end

  // The bank row holds the image once every write has drained, and a write
  // in flight carries it
  logic bank_bad;

  always_comb begin
    bank_bad = 1'b0;
    if (!init_busy && !(|wq_valid) && !(bank_req && bank_we) && bank_row != image_q)
      bank_bad = 1'b1;
    if (bank_req && bank_we && bank_wdata != image_q) bank_bad = 1'b1;
  end

  // Each lookup in flight belongs to its busy tracker, with the request of
  // its allocation, and a tracker has at most one
  logic inflight_bad;

  always_comb begin
    inflight_bad = 1'b0;
    if (alloc_reg_valid && !(busy_q[alloc_reg_op.trk] && fresh_q[alloc_reg_op.trk] &&
                             !inflight_q[alloc_reg_op.trk] &&
                             !looked_q[alloc_reg_op.trk] &&
                             alloc_reg_op == trk_req_q[alloc_reg_op.trk]))
      inflight_bad = 1'b1;
    if (replay_reg_valid && !(busy_q[replay_reg_op.trk] &&
                              replay_reg_op == trk_req_q[replay_reg_op.trk] &&
                              replay_reg_repair == looked_q[replay_reg_op.trk] &&
                              (!replay_reg_repair || repair_q[replay_reg_op.trk])))
      inflight_bad = 1'b1;
    for (int k = 0; k < NumStages; k++) begin
      if (stage_valid[k] && !(busy_q[stage_op[k].trk] &&
                              stage_op[k] == trk_req_q[stage_op[k].trk] &&
                              stage_repair[k] == looked_q[stage_op[k].trk] &&
                              (!stage_repair[k] || repair_q[stage_op[k].trk]) &&
                              !(stage_spec[k] && stage_repair[k])))
        inflight_bad = 1'b1;
    end
    for (int t = 0; t < NumTrk; t++) begin
      int count;
      count = int'(replay_reg_valid && int'(replay_reg_op.trk) == t);
      for (int k = 0; k < NumStages; k++)
      count += int'(stage_valid[k] && int'(stage_op[k].trk) == t);
      if (count > 1 || inflight_q[t] != (count == 1)) inflight_bad = 1'b1;
      if (fresh_q[t] && (inflight_q[t] || looked_q[t])) inflight_bad = 1'b1;
    end
  end

  // Every request is one that its source can send, and a write comes from
  // an agent without the line until it is decided
  logic request_bad;

  always_comb begin
    request_bad = 1'b0;
    for (int t = 0; t < NumTrk; t++) begin
      node_t   src;
      req_op_e op;
      logic    allowed;
      logic    writer_holds;
      src = trk_req_q[t].req.src;
      op = trk_req_q[t].req.op;
      allowed = op_allowed(src, op);
      writer_holds = is_caching(src) && is_write(op) &&
          cache_q[src[AgentW-1:0]][trk_line_q[t]] != CsI;
      if (busy_q[t] && (int'(trk_req_q[t].trk) != t || trk_req_q[t].err != ReqOk || !allowed))
        request_bad = 1'b1;
      if (busy_q[t] && !looked_q[t] && writer_holds) request_bad = 1'b1;
    end
    for (int n = 0; n < NumSources; n++) begin
      for (int l = 0; l < NumLines; l++) begin
        logic allowed;
        logic writer_holds;
        allowed = op_allowed(node_t'(n), pending_op_q[n][l]);
        writer_holds = n < NumCaching && is_write(pending_op_q[n][l]) &&
            cache_q[n%NumCaching][l] != CsI;
        if (pending_q[n][l] && (!allowed || writer_holds)) request_bad = 1'b1;
      end
    end
  end

  // The newest image is a valid codeword and agrees with the agents on
  // every line that no eviction entry holds
  logic                code_bad;
  logic                tag_bad;
  logic [NumLines-1:0] holder_bad;
  logic [NumLines-1:0] owner_bad;
  logic [  NumTrk-1:0] repair_bad;
  logic                image_bad;

  assign code_bad = image_q.ways[0].ecc != image_ecc || image_q.lru_ecc != image_lru_ecc;
  assign tag_bad = newest.ways[0].entry.state != SfI &&
      newest.ways[0].entry.tag != line_q[0][LineW-1:SetW] &&
      newest.ways[0].entry.tag != line_q[1][LineW-1:SetW];

  // Mark each line on which a tracker owes a repair pass
  logic [NumLines-1:0] line_repair;

  always_comb begin
    line_repair = '0;
    for (int t = 0; t < NumTrk; t++) begin
      if (busy_q[t] && repair_q[t]) line_repair[trk_line_q[t]] = 1'b1;
    end
  end

  // A recorded owner never holds its line in S
  always_comb begin
    for (int l = 0; l < NumLines; l++) begin
      sf_entry_t entry;
      entry = line_entry(newest, line_q[l]);
      holder_bad[l] = !line_evicting[l] && disagrees(entry, line_states(cache_q, l));
      owner_bad[l] = !line_evicting[l] && (entry.state == SfE || entry.state == SfO) &&
          cache_q[entry.owner][l] == CsS;

      // the owner of an O entry holds O until a repair pass removes it
      if (!line_evicting[l] && entry.state == SfO && cache_q[entry.owner][l] != CsO &&
          !line_repair[l])
        owner_bad[l] = 1'b1;
    end
  end

  // A tracker that owes a repair pass sees its recorded owner without the line
  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      sf_entry_t entry;
      entry = line_entry(newest, line_q[trk_line_q[t]]);
      repair_bad[t] = busy_q[t] && repair_q[t] && (entry.state == SfE || entry.state == SfO) &&
          cache_q[entry.owner][trk_line_q[t]] != CsI;
    end
  end

  // Every agent state is one of the five
  logic state_bad;

  always_comb begin
    state_bad = 1'b0;
    for (int a = 0; a < NumCaching; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        if (cache_q[a][l] > CsM) state_bad = 1'b1;
      end
    end
  end

  assign image_bad = code_bad || tag_bad || state_bad || (|holder_bad) || (|owner_bad) ||
      (|repair_bad);

  // An eviction entry holds one of the lines, which the image no longer
  // records. Until its back-invalidation is taken it agrees with the
  // agents, and after that no agent holds the line.
  logic evict_bad;

  always_comb begin
    evict_bad = 1'b0;
    for (int e = 0; e < NumEvict; e++) begin
      logic      line_index;
      logic      known;
      sf_entry_t entry;
      known         = evict_entry[e].addr == line_q[0] || evict_entry[e].addr == line_q[1];
      line_index    = evict_entry[e].addr == line_q[1];
      entry         = '0;
      entry.tag     = evict_entry[e].addr[LineW-1:SetW];
      entry.state   = evict_entry[e].state;
      entry.owner   = evict_entry[e].owner;
      entry.sharers = evict_entry[e].sharers;
      if (evict_valid[e]) begin
        if (!known || line_entry(newest, evict_entry[e].addr).state != SfI) evict_bad = 1'b1;
        if (evict_done[e] && !evict_job_sent[e]) evict_bad = 1'b1;
        if (open_q[e] != (evict_job_sent[e] && !evict_done[e])) evict_bad = 1'b1;
        if (woken_q[e] != evict_head[e]) evict_bad = 1'b1;
        if (evict_wr_sent[e] && !(evict_done[e] && evict_dirty[e])) evict_bad = 1'b1;
        if (evict_posted[e] && !evict_wr_sent[e]) evict_bad = 1'b1;
        if (writing_q[e] != (evict_wr_sent[e] && !evict_posted[e])) evict_bad = 1'b1;
        if (!evict_job_sent[e] && disagrees(entry, line_states(cache_q, int'(line_index))))
          evict_bad = 1'b1;
        for (int a = 0; a < NumCaching; a++) begin
          if (evict_job_sent[e] && cache_q[a][line_index] != CsI) evict_bad = 1'b1;
        end
      end else if (open_q[e] || woken_q[e] || writing_q[e]) begin
        evict_bad = 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (!init_q) begin
      p_sfset_set : assert (!set_bad);
      p_sfset_stage : assert (!stage_bad);
      p_sfset_wq : assert (!wq_bad);
      p_sfset_bank : assert (!bank_bad);
      p_sfset_inflight : assert (!inflight_bad);
      p_sfset_request : assert (!request_bad);
      p_sfset_image : assert (!image_bad);
      p_sfset_evict : assert (!evict_bad);
      c_sfset_queue_read : cover (s2_queued && bank_write);
    end
  end
`endif

`ifndef SYNTHESIS
  a_sfset_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !set_bad)
  else $error("%m: a lookup or queued image left set 0, or maintenance started");

  a_sfset_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stage_bad)
  else $error("%m: set 0 is in two places, or a stage lost the image");

  a_sfset_wq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wq_bad)
  else $error("%m: the write queue holds a second or a stale image of set 0");

  a_sfset_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bank_bad)
  else $error("%m: the bank row or the write in flight differs from the newest image");

  a_sfset_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inflight_bad)
  else $error("%m: a lookup in flight does not match its tracker");

  a_sfset_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !request_bad)
  else $error("%m: a request is not one its source sends, or a writer holds its line");

  a_sfset_image :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !image_bad)
  else $error("%m: the newest image misses a holder or is not a valid codeword");

  a_sfset_evict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !evict_bad)
  else $error("%m: an eviction entry disagrees with the agents or the image");
`endif

endmodule
