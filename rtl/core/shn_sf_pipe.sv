// Snoop-filter pipeline
module shn_sf_pipe
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // new request, looked up speculatively
    input  logic                     alloc_valid_i,
    input  alloc_t                   alloc_i,
    output logic                     alloc_spec_taken_o,
    output trk_t                     alloc_spec_trk_o,
    input  logic        [NumTrk-1:0] hz_chained_i,
    input  logic        [NumTrk-1:0] hz_waiting_i,
    // replay from the tracker table
    input  logic                     replay_valid_i,
    input  alloc_t                   replay_i,
    input  logic                     replay_repair_i,
    output logic                     replay_ready_o,
    // maintenance operation, lowest priority, driven from registers
    input  logic                     maint_valid_i,
    input  maint_op_t                maint_i,
    output logic                     maint_ready_o,
    output logic                     maint_done_valid_o,
    output maint_done_t              maint_done_o,
    // victim to the eviction buffer
    output logic                     victim_valid_o,
    output sf_victim_t               victim_o,
    input  logic                     evict_free_i,
    // decision at S4
    output logic                     dec_valid_o,
    output sf_dec_t                  dec_o,
    // first memory read
    output logic                     ar_valid_o,
    output sf_ar_t                   ar_o,
    input  logic                     ar_ready_i,
    // writeback-buffer compare, S1 request and S3 result
    output logic                     wbb_cmp_valid_o,
    output line_t                    wbb_cmp_addr_o,
    input  wbb_match_t               wbb_cmp_i,
    // first snoop job
    output logic                     job_valid_o,
    output snp_job_t                 job_o,
    input  logic                     job_ready_i,
    // status and errors
    output logic                     init_busy_o,
    output logic                     err_valid_o,
    output err_evt_t                 err_o
);

  `include "shn_assert.svh"

  localparam int RowW = (BankSetW > 0) ? BankSetW : 1;
  localparam int HoldStages = 5;
  localparam int WqDepth = SfWqDepth;
  localparam int WqSlots = WqDepth + 1;

  // Lookup carried down the pipeline
  typedef struct packed {
    alloc_t    op;
    logic      spec;
    logic      stale;
    logic      repair;
    logic      maint;
    maint_op_t mop;
  } sf_op_t;

  function automatic logic [RowW-1:0] row_of(input logic [SetW-1:0] set);
    return RowW'({{RowW{1'b0}}, set} >> BankW);
  endfunction

  function automatic logic several(input logic [WqSlots-1:0] slots);
    return |(slots & (slots - 1'b1));
  endfunction

  function automatic logic is_read(input req_op_e op);
    return op == ReqReadShared || op == ReqReadUnique || op == ReqCleanUnique ||
        op == ReqReadOnce || op == ReqAtomic;
  endfunction

  // Run the initialization sweep
  logic            init_busy_q;
  logic [RowW-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      if (int'(init_row_q) == BankSets - 1) init_busy_q <= 1'b0;
      else init_row_q <= init_row_q + 1'b1;
    end
  end

  assign init_busy_o = init_busy_q;

  // Declare the stage registers
  logic                    s1_valid_q;
  sf_op_t                  s1_op_q;
  logic                    s2_valid_q;
  sf_op_t                  s2_op_q;
  logic                    s3_valid_q;
  sf_op_t                  s3_op_q;
  sf_way_t    [SfWays-1:0] s3_ways_q;
  logic       [  LruW-1:0] s3_lru_q;
  logic       [SfWays-1:0] s3_ded_q;
  logic                    s4_valid_q;
  sf_op_t                  s4_op_q;
  sf_way_t    [SfWays-1:0] s4_ways_q;
  logic       [  LruW-1:0] s4_lru_q;
  logic                    s4_hit_q;
  logic       [  WayW-1:0] s4_hit_way_q;
  sf_state_e               s4_state_q;
  agent_t                  s4_owner_q;
  shr_t                    s4_sharers_q;
  logic                    s4_has_free_q;
  logic       [  WayW-1:0] s4_free_way_q;
  wbb_match_t              s4_wbb_q;
  logic                    s5_valid_q;
  logic       [  SetW-1:0] s5_set_q;
  sf_way_t    [SfWays-1:0] s5_ways_q;
  logic       [  LruW-1:0] s5_lru_q;
  logic                    s5_place_q;
  logic                    s5_touch_q;
  logic       [  WayW-1:0] s4_maint_way_q;
  logic                    s4_maint_found_q;
  logic                    s4_maint_more_q;
  sf_entry_t               s4_maint_victim_q;
  sf_entry_t               s4_maint_next_q;
  logic       [  WayW-1:0] s5_way_q;
  sf_entry_t               s5_entry_q;
  logic                    err_valid_q;
  err_evt_t                err_q;
  logic       [  SetW-1:0] s1_set;
  logic       [  SetW-1:0] s2_set;
  logic       [  SetW-1:0] s3_set;
  logic       [  SetW-1:0] s4_set;

  // Extract the set of each lookup in flight
  assign s1_set = s1_op_q.op.req.addr[SetW-1:0];

  // Keep the S2 set in flops of this unit. The AXI master registers the S1
  // address for its compare, and synthesis may merge that register with the
  // address of S2 and drive the hold and the S2 select from across the slice.
  logic [SetW-1:0] s2_set_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    s2_set_q <= s1_set;
  end

  assign s2_set = s2_set_q;
  assign s3_set = s3_op_q.op.req.addr[SetW-1:0];
  assign s4_set = s4_op_q.op.req.addr[SetW-1:0];

  // S0: arbitrate between the input registers
  logic                    wq_full;
  logic   [   SfBanks-1:0] wq_bank_held;
  logic   [   WqSlots-1:0] wq_valid;
  logic   [      SetW-1:0] wq_set         [   WqSlots];
  logic   [HoldStages-1:0] hold_valid;
  logic   [      SetW-1:0] hold_set       [HoldStages];
  logic                    replay_valid_q;
  sf_op_t                  replay_q;
  logic                    alloc_valid_q;
  sf_op_t                  alloc_q;
  logic   [      SetW-1:0] replay_set;
  logic   [      SetW-1:0] alloc_set;
  logic                    replay_held;
  logic                    alloc_held;
  logic                    maint_held;
  logic                    replay_queued;
  logic                    alloc_queued;
  logic                    maint_queued;
  logic   [   WqSlots-1:0] replay_image;
  logic   [   WqSlots-1:0] alloc_image;
  logic   [   WqSlots-1:0] maint_image;
  logic                    replay_ok;
  logic                    alloc_ok;
  logic                    wq_stall;
  logic                    maint_ok;
  logic                    replay_take;
  logic                    alloc_take;
  sf_op_t                  maint_op;
  logic                    s0_valid;
  sf_op_t                  s0_op;
  logic   [      SetW-1:0] s0_set;
  logic   [   WqSlots-1:0] s0_image;
  logic                    s0_queued;

  // Collect the sets held by S1 to S5
  assign hold_valid  = {s5_valid_q, s4_valid_q, s3_valid_q, s2_valid_q, s1_valid_q};
  assign hold_set[0] = s1_set;
  assign hold_set[1] = s2_set;
  assign hold_set[2] = s3_set;
  assign hold_set[3] = s4_set;
  assign hold_set[4] = s5_set_q;

  assign replay_set  = replay_q.op.req.addr[SetW-1:0];
  assign alloc_set   = alloc_q.op.req.addr[SetW-1:0];

  // Take a maintenance operation from a register of its own, from its second
  // cycle on. The operation holds until S0 takes it, so the register then
  // matches the port and the set compares start at flops. Each operation
  // waits one cycle more for it.
  logic      maint_seen_q;
  maint_op_t maint_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) maint_seen_q <= 1'b0;
    else maint_seen_q <= maint_valid_i && !maint_ready_o;
  end

  always_ff @(posedge clk_i) begin
    maint_q <= maint_i;
  end

  // Give a waiting maintenance operation S0 ahead of replays and new
  // requests in its third cycle, so that a stream of requests cannot hold
  // off a flush or an offboarding. The urgency comes from registers, so it
  // adds no compare to the S0 choice. A new request it passes is replayed.
  localparam int MaintWaitMax = 2;

  logic [1:0] maint_wait_q;
  logic       maint_urgent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) maint_wait_q <= '0;
    else if (!maint_valid_i || maint_ready_o) maint_wait_q <= '0;
    else if (maint_seen_q && maint_wait_q != 2'(MaintWaitMax)) maint_wait_q <= maint_wait_q + 1'b1;
  end

  assign maint_urgent = maint_seen_q && maint_wait_q == 2'(MaintWaitMax);

  // Hold a set that is in flight
  always_comb begin
    replay_held = 1'b0;
    alloc_held  = 1'b0;
    maint_held  = 1'b0;
    for (int i = 0; i < HoldStages; i++) begin
      if (hold_valid[i] && hold_set[i] == replay_set) replay_held = 1'b1;
      if (hold_valid[i] && hold_set[i] == alloc_set) alloc_held = 1'b1;
      if (hold_valid[i] && hold_set[i] == maint_q.set) maint_held = 1'b1;
    end
  end

  // Find the images of each candidate's set in the write queue
  always_comb begin
    for (int i = 0; i < WqSlots; i++) begin
      replay_image[i] = wq_valid[i] && wq_set[i] == replay_set;
      alloc_image[i]  = wq_valid[i] && wq_set[i] == alloc_set;
      maint_image[i]  = wq_valid[i] && wq_set[i] == maint_q.set;
    end
  end

  // Hold a set with two images in the write queue, and every bank a full
  // queue holds. A set with one image is read from the queue instead,
  // because the bank may not have it yet.
  assign replay_queued = (wq_full && wq_bank_held[replay_set[BankW-1:0]]) || several(replay_image);
  assign alloc_queued  = (wq_full && wq_bank_held[alloc_set[BankW-1:0]]) || several(alloc_image);
  assign maint_queued  = (wq_full && wq_bank_held[maint_q.set[BankW-1:0]]) || several(maint_image);

  // Carry a maintenance operation with its set in the address field
  always_comb begin
    maint_op                       = '0;
    maint_op.op.req.op             = ReqWriteBack;
    maint_op.op.req.addr[SetW-1:0] = maint_q.set;
    maint_op.maint                 = 1'b1;
    maint_op.repair                = 1'b0;
    maint_op.mop                   = maint_q;
  end

  assign replay_ok = replay_valid_q && !replay_held && !replay_queued;
  assign alloc_ok = alloc_valid_q && !alloc_held && !alloc_queued;
  assign maint_ok = maint_seen_q && !init_busy_q && !maint_held && !maint_queued;

  // Flag a candidate that only the write queue holds back. The stream tests
  // count this probe, so keep its name.
  assign wq_stall = (replay_valid_q && !replay_held && replay_queued) ||
      (alloc_valid_q && !alloc_held && alloc_queued) ||
      (maint_seen_q && !init_busy_q && !maint_held && maint_queued);

  // Take replays first, then the new request, then maintenance, unless
  // maintenance is urgent. An urgent operation that its set holds back
  // leaves S0 idle for that cycle.
  assign replay_take = replay_ok && !maint_urgent;
  assign alloc_take = alloc_ok && !replay_ok && !maint_urgent;
  assign alloc_spec_taken_o = alloc_take;
  assign alloc_spec_trk_o = alloc_q.op.trk;
  assign maint_ready_o = maint_ok && !replay_take && !alloc_take;
  assign s0_valid = replay_take || alloc_take || maint_ready_o;

  always_comb begin
    if (replay_take) begin
      s0_op    = replay_q;
      s0_image = replay_image;
    end else if (alloc_take) begin
      s0_op    = alloc_q;
      s0_image = alloc_image;
    end else begin
      s0_op    = maint_op;
      s0_image = maint_image;
    end
  end

  assign s0_set    = s0_op.op.req.addr[SetW-1:0];
  assign s0_queued = s0_valid && |s0_image;

  // Register what S0 takes in, so that neither the tracker field RAM nor
  // ingress reaches the bank enables. A replay waits in its register until
  // S0 takes it, and a new request is looked up in the next cycle or not at all.
  assign replay_ready_o = !init_busy_q && (!replay_valid_q || replay_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
      alloc_valid_q  <= 1'b0;
    end else begin
      if (replay_ready_o) replay_valid_q <= replay_valid_i;
      alloc_valid_q <= alloc_valid_i && alloc_i.err == ReqOk && !init_busy_q;
    end
  end

  // A replay whose tracker is pushed back in its chain is marked stale.
  always_ff @(posedge clk_i) begin
    if (replay_ready_o) begin
      replay_q.op    <= replay_i;
      replay_q.spec  <= 1'b0;
      replay_q.stale <= 1'b0;
      replay_q.repair <= replay_repair_i;
      replay_q.maint <= 1'b0;
      replay_q.mop   <= '0;
    end else if (hz_waiting_i[replay_q.op.trk]) begin
      replay_q.stale <= 1'b1;
    end
    alloc_q.op    <= alloc_i;
    alloc_q.spec  <= 1'b1;
    alloc_q.stale <= 1'b0;
    alloc_q.repair <= 1'b0;
    alloc_q.maint <= 1'b0;
    alloc_q.mop   <= '0;
  end

  // Connect the banks and the write queue
  logic                  wq_push;
  sf_set_t               wq_push_word;
  logic                  wq_wr_valid;
  logic    [   SetW-1:0] wq_wr_set;
  logic                  wq_second_valid;
  logic    [   SetW-1:0] wq_second_set;
  sf_set_t               wq_head_word;
  sf_set_t               wq_other_word;
  logic    [SfBanks-1:0] wq_other_sel;
  sf_set_t               wq_read_word;
  logic    [SfBanks-1:0] ram_req;
  logic    [SfBanks-1:0] ram_we;
  logic    [   RowW-1:0] ram_addr        [SfBanks];
  sf_set_t               ram_wdata       [SfBanks];
  sf_set_t               ram_rdata       [SfBanks];

  shn_sf_wq #(
      .Depth(WqDepth)
  ) u_wq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (wq_push),
      .push_set_i       (s5_set_q),
      .push_word_i      (wq_push_word),
      .entry_valid_o    (wq_valid),
      .entry_set_o      (wq_set),
      .rd_valid_i       (s0_valid),
      .rd_bank_i        (s0_set[BankW-1:0]),
      .rd_queued_i      (s0_queued),
      .rd_slot_i        (s0_image),
      .wr_valid_o       (wq_wr_valid),
      .wr_set_o         (wq_wr_set),
      .wr_second_valid_o(wq_second_valid),
      .wr_second_set_o  (wq_second_set),
      .head_word_o      (wq_head_word),
      .other_word_o     (wq_other_word),
      .other_sel_o      (wq_other_sel),
      .read_word_o      (wq_read_word),
      .full_o           (wq_full),
      .bank_held_o      (wq_bank_held)
  );

  // Drive each bank: sweep, else the S0 read, else a queued write
  always_comb begin
    for (int b = 0; b < SfBanks; b++) begin
      ram_req[b]  = 1'b0;
      ram_we[b]   = 1'b0;
      ram_addr[b] = row_of(s0_set);
      if (init_busy_q) begin
        ram_req[b]  = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = init_row_q;
      end else if (s0_valid && int'(s0_set[BankW-1:0]) == b) begin
        ram_req[b] = 1'b1;
      end else if (wq_wr_valid && int'(wq_wr_set[BankW-1:0]) == b) begin
        ram_req[b]  = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = row_of(wq_wr_set);
      end else if (wq_second_valid && int'(wq_second_set[BankW-1:0]) == b) begin
        ram_req[b]  = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = row_of(wq_second_set);
      end
    end
  end

  // Register each bank's write word in the cycle of its request, and zero
  // during the sweep. The select is the registered bank of the other entry,
  // which never shares a bank with the head, so the S0 choice stays out of
  // the write data.
  for (genvar b = 0; b < SfBanks; b++) begin : g_wdata
    sf_set_t wdata_q;

    always_ff @(posedge clk_i) begin
      if (init_busy_q) wdata_q <= '0;
      else if (wq_other_sel[b]) wdata_q <= wq_other_word;
      else wdata_q <= wq_head_word;
    end

    assign ram_wdata[b] = wdata_q;
  end

  for (genvar b = 0; b < SfBanks; b++) begin : g_bank
    shn_ram_1p #(
        .Width     (SetWordW),
        .Depth     (BankSets),
        .RequestReg(1'b1),
        .LateWdata (1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(ram_wdata[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  // Send the writeback-buffer compare from S1. The AXI master registers it
  // and compares in S2, so no path crosses between the two units and back
  // within one cycle.
  assign wbb_cmp_valid_o = s1_valid_q && !s1_op_q.maint && !s1_op_q.repair && is_read(
      s1_op_q.op.req.op
  );
  assign wbb_cmp_addr_o = s1_op_q.op.req.addr;

  // Mark a lookup that reads its set from the write queue
  logic s1_queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_queued_q <= 1'b0;
    end else begin
      s1_queued_q <= s0_queued;
    end
  end

  // Select the S2 word with one-hot flops of this unit, for the same reason
  // as the S2 set
  logic [SfBanks-1:0] s2_bank_q;
  logic               s2_queued_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_bank_q   <= '0;
      s2_queued_q <= 1'b0;
    end else begin
      s2_bank_q   <= s1_queued_q ? '0 : SfBanks'(1) << s1_set[BankW-1:0];
      s2_queued_q <= s1_queued_q;
    end
  end

  // S2: check and correct the set as it leaves the bank or the queue. S1 is
  // the cycle in which the bank request registers present the read to the
  // macros and the queue registers its image.
  sf_set_t s2_word;

  always_comb begin
    s2_word = wq_read_word & {SetWordW{s2_queued_q}};
    for (int b = 0; b < SfBanks; b++) s2_word |= ram_rdata[b] & {SetWordW{s2_bank_q[b]}};
  end

  sf_way_t   [SfWays-1:0] s2_ways;
  logic      [  LruW-1:0] s2_lru;
  logic      [SfWays-1:0] s2_ded;
  logic                   s2_err_valid;
  err_code_e              s2_err_code;
  logic      [       7:0] s2_err_way;

  shn_sf_check u_check (
      .word_i     (s2_word),
      .ways_o     (s2_ways),
      .lru_o      (s2_lru),
      .ded_o      (s2_ded),
      .err_valid_o(s2_err_valid),
      .err_code_o (s2_err_code),
      .err_way_o  (s2_err_way)
  );

  // S3: match the tag and select a way
  logic [SfWays-1:0] s3_match;
  logic [SfWays-1:0] s3_free;
  logic [  WayW-1:0] s3_hit_way;
  logic [  WayW-1:0] s3_victim;

  always_comb begin
    s3_hit_way = '0;
    for (int w = 0; w < SfWays; w++) begin
      s3_free[w]  = s3_ded_q[w] || s3_ways_q[w].entry.state == SfI;
      s3_match[w] = !s3_free[w] && s3_ways_q[w].entry.tag == s3_op_q.op.req.addr[LineW-1:SetW];
      if (s3_match[w]) s3_hit_way = WayW'(w);
    end
  end

  // Pick the least recently used free way, or any way when none is free
  shn_sf_victim u_victim (
      .lru_i (s3_lru_q),
      .cand_i((|s3_free) ? s3_free : '1),
      .way_o (s3_victim)
  );

  // Decide a maintenance operation: the way, what leaves and what stays
  logic      [WayW-1:0] s3_maint_way;
  logic                 s3_maint_found;
  logic                 s3_maint_more;
  sf_entry_t            s3_maint_victim;
  sf_entry_t            s3_maint_next;

  shn_sf_maint u_maint (
      .kind_i  (s3_op_q.mop.op),
      .way_i   (s3_op_q.mop.way),
      .agent_i (s3_op_q.mop.agent),
      .ways_i  (s3_ways_q),
      .ded_i   (s3_ded_q),
      .evict_o (s3_maint_found),
      .way_o   (s3_maint_way),
      .victim_o(s3_maint_victim),
      .next_o  (s3_maint_next),
      .more_o  (s3_maint_more)
  );

  // S4: decide
  logic      s4_need_victim;
  logic      s4_cancel;
  sf_dec_t   s4_dec;
  logic      s4_place;
  logic      s4_use_free;
  sf_entry_t s4_next;
  logic      s4_retry;

  // A repair pass removes the recorded owner as an Evict from it would, and
  // leaves an entry without owner alone.
  req_op_e   s4_dec_op;
  node_t     s4_dec_src;
  logic      s4_owned;

  assign s4_owned = s4_hit_q && (s4_state_q == SfE || s4_state_q == SfO);

  always_comb begin
    s4_dec_op  = s4_op_q.op.req.op;
    s4_dec_src = s4_op_q.op.req.src;
    if (s4_op_q.repair) begin
      s4_dec_op  = s4_owned ? ReqEvict : ReqWriteBack;
      s4_dec_src = s4_owned ? node_t'(s4_owner_q) : node_t'(IoNode);
    end
  end

  shn_sf_decide u_decide (
      .trk_i     (s4_op_q.op.trk),
      .op_i      (s4_dec_op),
      .src_i     (s4_dec_src),
      .txn_i     (s4_op_q.op.req.txn),
      .addr_i    (s4_op_q.op.req.addr),
      .hit_i     (s4_hit_q),
      .state_i   (s4_state_q),
      .owner_i   (s4_owner_q),
      .sharers_i (s4_sharers_q),
      .has_free_i(s4_has_free_q),
      .victim_o  (s4_need_victim),
      .dec_o     (s4_dec),
      .place_o   (s4_place),
      .use_free_o(s4_use_free),
      .next_o    (s4_next)
  );

  // A speculative lookup of a chained tracker is cancelled and writes nothing,
  // and so is a replay whose tracker was pushed back behind an eviction.
  assign s4_cancel = !s4_op_q.maint && (s4_op_q.spec ? hz_chained_i[s4_op_q.op.trk] :
      (s4_op_q.stale || hz_waiting_i[s4_op_q.op.trk]));

  // Move the victim to the eviction buffer, or cancel when the buffer is full
  logic                 s4_victim_req;
  logic      [WayW-1:0] s4_victim_way;
  sf_entry_t            s4_victim;
  logic                 s4_full;
  logic                 s4_evict;

  // The operation's fields were used up at S3.
  logic                 unused_s4_mop;

  assign unused_s4_mop        = ^s4_op_q.mop;
  assign s4_victim_req        = s4_op_q.maint ? s4_maint_found_q : s4_need_victim;
  assign s4_victim_way        = s4_op_q.maint ? s4_maint_way_q : s4_free_way_q;
  assign s4_victim            = s4_op_q.maint ? s4_maint_victim_q : s4_ways_q[s4_victim_way].entry;
  assign s4_full              = s4_victim_req && !evict_free_i;
  assign s4_evict             = s4_valid_q && s4_victim_req && evict_free_i && !s4_cancel;
  assign s4_retry             = !s4_op_q.maint && (s4_cancel || s4_full);

  assign victim_valid_o       = s4_evict;
  assign victim_o.addr        = {s4_victim.tag, s4_set};
  assign victim_o.state       = s4_victim.state;
  assign victim_o.owner       = s4_victim.owner;
  assign victim_o.sharers     = s4_victim.sharers;

  assign maint_done_valid_o   = s4_valid_q && s4_op_q.maint;
  assign maint_done_o.evicted = s4_evict;
  assign maint_done_o.full    = s4_full;
  assign maint_done_o.more    = s4_maint_more_q;

  always_comb begin
    dec_o = s4_dec;
    if (s4_retry) begin
      dec_o            = '0;
      dec_o.trk        = s4_dec.trk;
      dec_o.state      = s4_dec.state;
      dec_o.retry      = 1'b1;
      dec_o.evict_wait = s4_full && !s4_cancel;
    end else begin
      dec_o.ar_pushed  = s4_dec.mem_read && ar_ready_i;
      dec_o.snp_pushed = s4_dec.snp_wait && job_ready_i;
    end
  end

  assign dec_valid_o = s4_valid_q && !s4_op_q.maint;

  // Push the first memory read and the first snoop job
  assign ar_valid_o  = dec_valid_o && !s4_retry && s4_dec.mem_read && ar_ready_i;
  assign ar_o.trk    = s4_op_q.op.trk;
  assign ar_o.addr   = s4_op_q.op.req.addr;
  assign ar_o.wbb    = s4_wbb_q;
  assign job_valid_o = dec_valid_o && !s4_retry && s4_dec.snp_wait && job_ready_i;
  assign job_o       = s4_dec.job;

  // S5: place, encode and queue. Every other way is written back as the
  // corrected codeword from S2, and an uncorrectable way as it was stored, so
  // that its error stays visible.
  sf_set_t                 s5_placed;
  logic    [     LruW-1:0] s5_lru;
  logic    [EntryEccW-1:0] s5_entry_ecc;

  shn_secded_enc #(
      .DataW(EntryW)
  ) u_enc (
      .data_i(s5_entry_q),
      .ecc_o (s5_entry_ecc)
  );

  for (genvar w = 0; w < SfWays; w++) begin : g_place
    logic placed;

    assign placed = s5_place_q && int'(s5_way_q) == w;
    assign s5_placed.ways[w].entry = placed ? s5_entry_q : s5_ways_q[w].entry;
    assign s5_placed.ways[w].ecc = placed ? s5_entry_ecc : s5_ways_q[w].ecc;
  end

  shn_sf_lru u_lru (
      .lru_i  (s5_lru_q),
      .touch_i(s5_touch_q),
      .way_i  (s5_way_q),
      .lru_o  (s5_lru)
  );

  assign s5_placed.lru = s5_lru;

  shn_secded_enc #(
      .DataW(LruW)
  ) u_lru_enc (
      .data_i(s5_lru),
      .ecc_o (s5_placed.lru_ecc)
  );

  assign wq_push      = s5_valid_q;
  assign wq_push_word = s5_placed;

  // Advance the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      s4_valid_q  <= 1'b0;
      s5_valid_q  <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      s1_valid_q  <= s0_valid;
      s2_valid_q  <= s1_valid_q;
      s3_valid_q  <= s2_valid_q;
      s4_valid_q  <= s3_valid_q;
      s5_valid_q  <= s4_valid_q && !s4_retry;
      err_valid_q <= s2_valid_q && s2_err_valid;
    end
  end

  // Move the payload, which has no reset
  always_ff @(posedge clk_i) begin
    s1_op_q <= s0_op;
    s2_op_q <= s1_op_q;
    s3_op_q <= s2_op_q;
    s3_ways_q <= s2_ways;
    s3_lru_q <= s2_lru;
    s3_ded_q <= s2_ded;
    s4_op_q <= s3_op_q;
    s4_ways_q <= s3_ways_q;
    s4_lru_q <= s3_lru_q;
    s4_hit_q <= |s3_match;
    s4_hit_way_q <= s3_hit_way;
    s4_state_q <= s3_ways_q[s3_hit_way].entry.state;
    s4_owner_q <= s3_ways_q[s3_hit_way].entry.owner;
    s4_sharers_q <= s3_ways_q[s3_hit_way].entry.sharers;
    s4_has_free_q <= |s3_free;
    s4_free_way_q <= s3_victim;
    s4_wbb_q <= wbb_cmp_i;
    s5_set_q <= s4_set;
    s5_ways_q <= s4_ways_q;
    s5_lru_q <= s4_lru_q;
    s4_maint_way_q <= s3_maint_way;
    s4_maint_found_q <= s3_maint_found;
    s4_maint_more_q <= s3_maint_more;
    s4_maint_victim_q <= s3_maint_victim;
    s4_maint_next_q <= s3_maint_next;
    s5_place_q <= s4_op_q.maint ? s4_evict : s4_place;
    s5_touch_q <= !s4_op_q.maint && s4_place;
    s5_way_q <= s4_op_q.maint ? s4_maint_way_q : (s4_use_free ? s4_free_way_q : s4_hit_way_q);
    s5_entry_q <= s4_op_q.maint ? s4_maint_next_q : s4_next;
    err_q.code <= s2_err_code;
    err_q.info <= {(PaW - 32)'(0), 24'(s2_set), s2_err_way};

    // mark a replay whose tracker waits again in its chain
    s1_op_q.stale <= s0_op.stale || hz_waiting_i[s0_op.op.trk];
    s2_op_q.stale <= s1_op_q.stale || hz_waiting_i[s1_op_q.op.trk];
    s3_op_q.stale <= s2_op_q.stale || hz_waiting_i[s2_op_q.op.trk];
    s4_op_q.stale <= s3_op_q.stale || hz_waiting_i[s3_op_q.op.trk];
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // Check the invariants
  logic set_twice;

  // Find the queued images of the set that S0 reads
  logic [WqSlots-1:0] queued_match;

  for (genvar i = 0; i < WqSlots; i++) begin : g_queued_match
    assign queued_match[i] = wq_set[i] == s0_set;
  end

  // Flag a read of a set that drains now
  logic drained_match;

  assign drained_match = (wq_wr_valid && wq_wr_set == s0_set) ||
      (wq_second_valid && wq_second_set == s0_set);

  // Flag two lookups of one set in S1 to S5
  always_comb begin
    set_twice = 1'b0;
    for (int i = 0; i < HoldStages; i++) begin
      for (int j = i + 1; j < HoldStages; j++) begin
        if (hold_valid[i] && hold_valid[j] && hold_set[i] == hold_set[j]) set_twice = 1'b1;
      end
    end
  end

  `SHN_ASSERT(one_lookup_per_set_a, !set_twice)
  `SHN_ASSERT(queued_set_read_a, !s0_valid || (wq_valid & queued_match) == s0_image)
  `SHN_ASSERT(queued_one_image_a, !s0_queued || $onehot(s0_image))
  `SHN_ASSERT(no_drained_set_read_a, !s0_valid || !drained_match)
  `SHN_ASSERT(maint_held_a, !maint_seen_q || (maint_valid_i && maint_i == maint_q))
  `SHN_ASSERT(one_taker_a, !(replay_ok && alloc_spec_taken_o))
  `SHN_ASSERT(spec_only_ok_a, !alloc_spec_taken_o || alloc_q.op.err == ReqOk)
  `SHN_ASSERT(ar_push_ready_a, !ar_valid_o || ar_ready_i)
  `SHN_ASSERT(job_push_ready_a, !job_valid_o || job_ready_i)
  `SHN_ASSERT(sweep_no_write_a, !init_busy_q || (wq_bank_held == '0 && !s0_valid))
  `SHN_ASSERT(no_retry_leak_a,
              !(dec_valid_o && dec_o.retry) || !(ar_valid_o || job_valid_o || victim_valid_o))
  `SHN_ASSERT(victim_held_a, !victim_valid_o || victim_o.state != SfI)
  `SHN_ASSERT(
      repair_no_push_a,
      !(s4_valid_q && s4_op_q.repair) || !(ar_valid_o || job_valid_o || victim_valid_o || dec_o.retry))
  `SHN_ASSERT(maint_victim_only_a, !maint_done_valid_o || !(ar_valid_o || job_valid_o))
  `SHN_ASSERT_ONEHOT0(match_onehot_a, s3_valid_q ? s3_match : '0)
  `SHN_ASSERT(wq_stall_candidate_a, !wq_stall || replay_valid_q || alloc_valid_q || maint_seen_q)
  `SHN_ASSERT_KNOWN(wq_stall_known_a, wq_stall)
  `SHN_ASSERT_KNOWN(dec_valid_known_a, dec_valid_o)
  `SHN_ASSERT_KNOWN(ar_valid_known_a, ar_valid_o)
  `SHN_ASSERT_KNOWN(job_valid_known_a, job_valid_o)
  `SHN_ASSERT_KNOWN(take_known_a, {replay_ready_o, alloc_spec_taken_o, init_busy_o, err_valid_o})
  `SHN_ASSERT_KNOWN(victim_known_a, {victim_valid_o, maint_ready_o, maint_done_valid_o})
  `SHN_ASSERT_KNOWN(dec_known_a, dec_valid_o ? dec_o : '0)

endmodule
