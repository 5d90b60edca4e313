// Eviction engine testbench
module tb_shn_sf_evict;
  import shn_pkg::*;
  import shn_cfg_pkg::*;

  localparam int MaxCycles = 40000;
  localparam int Victims = 8000;
  localparam int SliceId = 1;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      victim_valid;
  sf_victim_t                victim;
  logic                      free;
  logic       [NumEvict-1:0] valid;
  logic                      ins_valid;
  evict_t                    ins_idx;
  line_t                     ins_addr;
  line_t      [NumEvict-1:0] addr;
  logic                      wake_valid;
  evict_t                    wake_idx;
  logic                      release_valid;
  evict_t                    release_idx;
  logic                      job_valid;
  snp_job_t                  job;
  logic                      job_ready;
  logic                      done_valid;
  snp_done_t                 done;
  logic                      clr_valid;
  slot_t                     clr_slot;
  logic                      wr_valid;
  wr_req_t                   wr;
  logic                      wr_ready;
  logic                      posted_valid;
  slot_t                     posted;

  always #5 clk = ~clk;

  shn_sf_evict #(
      .SliceId(SliceId)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .victim_valid_i   (victim_valid),
      .victim_i         (victim),
      .free_o           (free),
      .valid_o          (valid),
      .ins_valid_o      (ins_valid),
      .ins_idx_o        (ins_idx),
      .ins_addr_o       (ins_addr),
      .addr_o           (addr),
      .wake_valid_i     (wake_valid),
      .wake_idx_i       (wake_idx),
      .release_valid_o  (release_valid),
      .release_idx_o    (release_idx),
      .job_valid_o      (job_valid),
      .job_o            (job),
      .job_ready_i      (job_ready),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .buf_clr_valid_o  (clr_valid),
      .buf_clr_slot_o   (clr_slot),
      .wr_valid_o       (wr_valid),
      .wr_o             (wr),
      .wr_ready_i       (wr_ready),
      .wr_posted_valid_i(posted_valid),
      .wr_posted_i      (posted)
  );

  // ------------------------------------------------------------------
  // Model of the eviction buffer
  // ------------------------------------------------------------------

  typedef enum int {
    PhInsert,
    PhWait,
    PhHead,
    PhSnoop,
    PhDone,
    PhWrite,
    PhPosted
  } phase_e;

  typedef struct {
    bit valid;
    sf_victim_t v;
    phase_e ph;
    int alloc_at;
    int event_at;
    bit dirty;
  } ent_t;

  ent_t ent[NumEvict];
  int cycle = 0;
  int errors = 0;
  int allocated = 0;
  int released = 0;
  int writes = 0;
  int snoops = 0;
  int hold_sum = 0;
  int hold_max = 0;
  int pending_ins = -1;
  int job_last = 0;
  int wr_last = 0;
  int job_ready_pct = 70;
  int wr_ready_pct = 70;
  int victim_pct = 50;
  bit drive_victim;

  `include "shn_tb_fail.svh"

  task automatic check_eq(string what, logic [127:0] got, logic [127:0] want);
    if (got !== want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
  endtask

  function automatic int count_valid();
    int n;
    n = 0;
    foreach (ent[e]) if (ent[e].valid) n++;
    return n;
  endfunction

  // round-robin choice among the waiting entries, after the last one served
  function automatic int round_robin(bit waiting[NumEvict], int last);
    int first;
    first = -1;
    for (int k = 0; k < NumEvict; k++) begin
      if (waiting[k] && k > last) return k;
      if (waiting[k] && first < 0) first = k;
    end
    return first;
  endfunction

  function automatic int lowest_free();
    foreach (ent[e]) if (!ent[e].valid) return e;
    return -1;
  endfunction

  function automatic sf_victim_t random_victim();
    sf_victim_t v;
    v = sf_victim_t'({$urandom, $urandom, $urandom, $urandom});
    v.state = sf_state_e'($urandom_range(3, 1));
    if (v.state == SfE) v.sharers = '0;
    return v;
  endfunction

  // ------------------------------------------------------------------
  // One cycle: drive after the edge, check before the next
  // ------------------------------------------------------------------

  // inputs for the cycle, from the model alone
  task automatic drive();
    int e;
    drive_victim = free && allocated < Victims && $urandom_range(99) < victim_pct;
    victim_valid = drive_victim;
    victim = random_victim();

    // the hazard unit wakes one entry a cycle, some time after its insert
    wake_valid = 1'b0;
    wake_idx = evict_t'($urandom);
    e = $urandom_range(NumEvict - 1);
    for (int i = 0; i < NumEvict; i++) begin
      int k;
      k = (e + i) % NumEvict;
      if (!wake_valid && ent[k].valid && ent[k].ph == PhWait && ent[k].event_at <= cycle) begin
        wake_valid = 1'b1;
        wake_idx   = evict_t'(k);
      end
    end

    // the snoop unit reports one finished job a cycle
    done_valid = 1'b0;
    done = snp_done_t'($urandom);
    for (int i = 0; i < NumEvict; i++) begin
      int k;
      k = (e + i) % NumEvict;
      if (!done_valid && ent[k].valid && ent[k].ph == PhSnoop && ent[k].event_at <= cycle) begin
        done_valid = 1'b1;
        done.htxn  = evict_htxn(evict_t'(k));
        done.fwd   = 1'b0;
        done.data  = $urandom_range(2) != 0;
        done.dirty = done.data && ($urandom_range(1) != 0);
        // a tracker's done passes by now and then
        if ($urandom_range(9) == 0) begin
          done.htxn  = trk_htxn(trk_t'($urandom_range(NumTrk - 1)));
          done.data  = 1'b1;
          done.dirty = 1'b1;
        end
      end
    end

    // the writeback buffer posts one slot a cycle, trackers' too
    posted_valid = 1'b0;
    posted = slot_t'($urandom_range(NumTrk - 1));
    for (int i = 0; i < NumEvict; i++) begin
      int k;
      k = (e + i) % NumEvict;
      if (!posted_valid && ent[k].valid && ent[k].ph == PhWrite && ent[k].event_at <= cycle) begin
        posted_valid = 1'b1;
        posted = evict_slot(evict_t'(k));
      end
    end
    if (!posted_valid && $urandom_range(7) == 0) posted_valid = 1'b1;

    job_ready = $urandom_range(99) < job_ready_pct;
    wr_ready  = $urandom_range(99) < wr_ready_pct;
  endtask

  task automatic observe();
    int e;
    int n;
    int alloc_e;
    bit waiting[NumEvict];

    // a victim goes to the lowest entry free at the start of the cycle
    alloc_e = lowest_free();

    // an entry is free exactly when the model holds fewer than NumEvict
    check_eq("free", 128'(free), 128'(count_valid() < NumEvict));
    foreach (ent[k]) check_eq($sformatf("valid[%0d]", k), 128'(valid[k]), 128'(ent[k].valid));

    // every held entry shows its line to the hazard CAM
    foreach (ent[k]) begin
      if (ent[k].valid) check_eq($sformatf("addr[%0d]", k), 128'(addr[k]), 128'(ent[k].v.addr));
    end

    // insert in the cycle after the victim was taken
    check_eq("ins_valid", 128'(ins_valid), 128'(pending_ins >= 0));
    if (pending_ins >= 0 && ins_valid) begin
      check_eq("ins_idx", 128'(ins_idx), 128'(pending_ins));
      check_eq("ins_addr", 128'(ins_addr), 128'(ent[pending_ins].v.addr));
      ent[pending_ins].ph = PhWait;
      ent[pending_ins].event_at = cycle + $urandom_range(12);
    end
    pending_ins = -1;

    // back-invalidation of an entry that heads its chain, in round-robin order
    if (job_valid) begin
      e = int'(job.htxn[EvictW-1:0]);
      check_eq("job.htxn", 128'(job.htxn), 128'(evict_htxn(evict_t'(e))));
      foreach (ent[k]) waiting[k] = ent[k].valid && ent[k].ph == PhHead;
      check_eq("job entry order", 128'(e), 128'(round_robin(waiting, job_last)));
      if (job_ready) job_last = e;
      if (!ent[e].valid || ent[e].ph != PhHead) begin
        fail($sformatf("job for entry %0d, which does not head its chain", e));
      end else begin
        check_eq("job.addr", 128'(job.addr), 128'(ent[e].v.addr));
        check_eq("job.own_valid", 128'(job.own_valid), 128'(ent[e].v.state inside {SfE, SfO}));
        check_eq("job.has_owner", 128'(job.has_owner), 128'(ent[e].v.state inside {SfE, SfO}));
        if (ent[e].v.state inside {SfE, SfO}) begin
          check_eq("job.own_op", 128'(job.own_op), 128'(SnpCleanInv));
          check_eq("job.owner", 128'(job.owner), 128'(ent[e].v.owner));
        end
        check_eq("job.shr_valid", 128'(job.shr_valid), 128'(ent[e].v.state inside {SfS, SfO}));
        if (ent[e].v.state inside {SfS, SfO})
          check_eq("job.sharers", 128'(job.sharers), 128'(ent[e].v.sharers));
        check_eq("job.requester", 128'(job.requester), 128'(home_node(SliceId)));
        if (job_ready) begin
          ent[e].ph = PhSnoop;
          ent[e].event_at = cycle + 1 + $urandom_range(20);
          snoops++;
        end
      end
    end else begin
      foreach (ent[k]) begin
        if (ent[k].valid && ent[k].ph == PhHead)
          fail($sformatf("entry %0d heads its chain but sends no job", k));
      end
    end

    // dirty data to memory, in round-robin order
    if (wr_valid) begin
      e = int'(wr.slot) - NumTrk;
      foreach (ent[k]) waiting[k] = ent[k].valid && ent[k].ph == PhDone && ent[k].dirty;
      check_eq("write entry order", 128'(e), 128'(round_robin(waiting, wr_last)));
      if (wr_ready) wr_last = e;
      if (e < 0 || e >= NumEvict || !ent[e].valid || ent[e].ph != PhDone || !ent[e].dirty) begin
        fail($sformatf("write of slot %0d not owed", wr.slot));
      end else begin
        check_eq("wr.addr", 128'(wr.addr), 128'(ent[e].v.addr));
        if (wr_ready) begin
          ent[e].ph = PhWrite;
          ent[e].event_at = cycle + 1 + $urandom_range(8);
          writes++;
        end
      end
    end

    // release once every response is in and a dirty line is posted
    n = 0;
    foreach (ent[k]) begin
      if (ent[k].valid && ((ent[k].ph == PhDone && !ent[k].dirty) || ent[k].ph == PhPosted)) n++;
    end
    check_eq("release_valid", 128'(release_valid), 128'(n > 0));
    if (release_valid) begin
      e = int'(release_idx);
      if (!ent[e].valid || !((ent[e].ph == PhDone && !ent[e].dirty) || ent[e].ph == PhPosted)) begin
        fail($sformatf("release of entry %0d, which still owes something", e));
      end else begin
        hold_sum += cycle - ent[e].alloc_at;
        if (cycle - ent[e].alloc_at > hold_max) hold_max = cycle - ent[e].alloc_at;
        ent[e].valid = 0;
        released++;
      end
    end

    // state changes seen by the unit at the end of this cycle
    if (wake_valid && ent[wake_idx].valid && ent[wake_idx].ph == PhWait) ent[wake_idx].ph = PhHead;

    if (done_valid && done.htxn[HtxnW-1]) begin
      e = int'(done.htxn[EvictW-1:0]);
      ent[e].ph = PhDone;
      ent[e].dirty = done.data && done.dirty;
    end

    if (posted_valid && int'(posted) >= NumTrk) ent[int'(posted)-NumTrk].ph = PhPosted;

    // take a victim into the lowest free entry and clear its slot
    check_eq("buf_clr_valid", 128'(clr_valid), 128'(drive_victim));
    if (drive_victim) begin
      e = alloc_e;
      if (e < 0) begin
        fail("victim offered with no free entry");
      end else begin
        check_eq("buf_clr_slot", 128'(clr_slot), 128'(NumTrk + e));
        ent[e].valid = 1;
        ent[e].v = victim;
        ent[e].ph = PhInsert;
        ent[e].alloc_at = cycle;
        ent[e].dirty = 0;
        pending_ins = e;
        allocated++;
      end
    end
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > MaxCycles) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    #1;
    drive();
    @(negedge clk);
    observe();
  endtask

  initial begin
    victim_valid = 1'b0;
    victim = '0;
    wake_valid = 1'b0;
    wake_idx = '0;
    job_ready = 1'b0;
    done_valid = 1'b0;
    done = '0;
    wr_ready = 1'b0;
    posted_valid = 1'b0;
    posted = '0;
    $display("sf_evict: build %s, %0d eviction entries", BuildName, NumEvict);
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    @(negedge clk);
    if (!free) fail("no free entry after reset");
    if (release_valid || job_valid || wr_valid || ins_valid) fail("activity after reset");

    // phases: a steady flow, a burst that fills the buffer, slow outputs
    for (int phase = 0; phase < 3; phase++) begin
      victim_pct = (phase == 1) ? 100 : 40;
      job_ready_pct = (phase == 2) ? 20 : 80;
      wr_ready_pct = (phase == 2) ? 20 : 80;
      for (int c = 0; c < 3000 && allocated < Victims; c++) step();
      $display("[%0d] phase %0d: %0d victims taken, %0d released, %0d snoop jobs, %0d writes",
               cycle, phase, allocated, released, snoops, writes);
    end

    // drain
    victim_pct = 0;
    job_ready_pct = 100;
    wr_ready_pct = 100;
    while (count_valid() > 0 && cycle < MaxCycles - 10) step();
    repeat (4) step();
    if (count_valid() != 0) fail("entries never freed");
    check_eq("released", 128'(released), 128'(allocated));
    if (writes == 0) fail("no dirty line was written");
    if (allocated < NumEvict * 4) fail("too few victims taken");
    $display("[%0d] drain: %0d victims, holds %0d cycles on average, %0d at most", cycle,
             allocated, hold_sum / (released > 0 ? released : 1), hold_max);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
