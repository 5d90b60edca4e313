// Data buffer testbench
module tb_shn_databuf;
  import shn_pkg::*;
  import shn_cfg_pkg::*;

  localparam int UsedSlots = 4;
  localparam int PhaseCycles = 20_000;
  localparam longint Watchdog = 200_000;
  localparam int ClearQuiet = 3;
  localparam int StallBound = 64;
  localparam int LongRun = 2_000;
  localparam int GapEvery = 12;

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic clr_valid;
  slot_t clr_slot;
  logic [BufWrPorts-1:0] wr_valid;
  buf_wr_t [BufWrPorts-1:0] wr;
  logic [BufWrPorts-1:0] wr_ready;
  logic wr_wait;
  logic [BufRdPorts-1:0] rd_valid;
  slot_t [BufRdPorts-1:0] rd_slot;
  logic [BufRdPorts-1:0] rd_ready;
  logic [BufRdPorts-1:0] rd_data_valid;
  buf_rd_t [BufRdPorts-1:0] rd_data;

  shn_databuf dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clr_valid_i      (clr_valid),
      .clr_slot_i       (clr_slot),
      .evict_clr_valid_i(1'b0),
      .evict_clr_slot_i ('0),
      .wr_valid_i       (wr_valid),
      .wr_i             (wr),
      .wr_ready_o       (wr_ready),
      .wr_wait_o        (wr_wait),
      .rd_valid_i       (rd_valid),
      .rd_slot_i        (rd_slot),
      .rd_ready_o       (rd_ready),
      .rd_data_valid_o  (rd_data_valid),
      .rd_data_o        (rd_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------

  // Requester data overwrites its bytes and marks them valid. Fill data
  // (recalled or memory) lands only on bytes that are still invalid. A
  // clear empties the mask. A read sees every write accepted before it.
  typedef struct {
    data_t data;
    be_t   be;
  } line_image_t;

  typedef struct {
    longint      at;
    slot_t       slot;
    line_image_t prior;
    line_image_t latest;
    bit          either;
  } rd_expect_t;

  line_image_t image[NumSlots];
  rd_expect_t rd_q[BufRdPorts][$];
  slot_t slots[UsedSlots];
  longint slot_written_at[NumSlots];
  longint stalled_since[BufWrPorts];

  int errors = 0;
  longint cycle = 0;
  longint checks = 0;
  bit wait_expected;
  int seen_wait_cycles;
  int seen_fill_over_valid;
  int seen_back_to_back;
  int seen_same_cycle_read;
  int seen_clear_then_fill;
  int seen_reads[BufRdPorts];
  int seen_writes[BufWrPorts];
  int fill_pct;
  int req_pct;
  int rd_pct;
  int clr_pct;

  `include "shn_tb_fail.svh"

  function automatic line_image_t merge(input line_image_t old, input buf_wr_t w);
    line_image_t next;
    next = old;
    for (int b = 0; b < LineBytes; b++) begin
      if (w.be[b] && (!w.fill || !old.be[b])) begin
        next.data[b*8+:8] = w.data[b*8+:8];
        next.be[b] = 1'b1;
      end
    end
    return next;
  endfunction

  function automatic bit image_match(input buf_rd_t got, input line_image_t exp);
    if (got.be != exp.be) return 1'b0;
    for (int b = 0; b < LineBytes; b++) begin
      if (exp.be[b] && got.data[b*8+:8] != exp.data[b*8+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int first_wrong_byte(input buf_rd_t got, input line_image_t exp);
    for (int b = 0; b < LineBytes; b++) begin
      if (got.be[b] != exp.be[b] || (exp.be[b] && got.data[b*8+:8] != exp.data[b*8+:8])) return b;
    end
    return -1;
  endfunction

  function automatic be_t random_be();
    be_t be;
    unique case ($urandom_range(
        3
    ))
      0: be = '1;
      1: be = '0;
      default: be = {$urandom, $urandom};
    endcase
    return be;
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int w = 0; w < DataW / 32; w++) data[w*32+:32] = $urandom;
    return data;
  endfunction

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------

  task automatic check_reads();
    for (int p = 0; p < BufRdPorts; p++) begin
      if (!rd_data_valid[p]) continue;
      checks++;
      if (rd_q[p].size() == 0) begin
        fail($sformatf("read data on port %0d with no read outstanding", p));
        continue;
      end
      begin
        rd_expect_t e;
        e = rd_q[p].pop_front();
        if (cycle != e.at + BufRdLat) begin
          fail($sformatf(
               "port %0d read of slot %0d returned after %0d cycles", p, e.slot, cycle - e.at));
        end
        if (!image_match(
                rd_data[p], e.prior
            ) && !(e.either && image_match(
                rd_data[p], e.latest
            ))) begin
          fail($sformatf(
               "port %0d read of slot %0d: mask %h, expected %h, first wrong byte %0d",
               p,
               e.slot,
               rd_data[p].be,
               e.prior.be,
               first_wrong_byte(
                   rd_data[p], e.prior
               )
               ));
        end
      end
    end
    for (int p = 0; p < BufRdPorts; p++) begin
      if (rd_q[p].size() > 0 && cycle > rd_q[p][0].at + BufRdLat) begin
        fail($sformatf("port %0d read of slot %0d never returned", p, rd_q[p][0].slot));
        void'(rd_q[p].pop_front());
      end
    end
  endtask

  // The wait flag is high in exactly the cycles that follow a cycle in
  // which a memory or atomic write was refused. Sample before the edge
  // updates the flops, as the receiver does.
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_expected = 1'b0;
    end else begin
      checks++;
      if (wr_wait !== wait_expected)
        fail($sformatf("wr_wait_o %b, expected %b", wr_wait, wait_expected));
      if (wait_expected) seen_wait_cycles++;
      wait_expected = 1'b0;
      for (int p = 0; p < BufWrPorts; p++) begin
        if (p != BufWrRx && wr_valid[p] && !wr_ready[p]) wait_expected = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------

  task automatic idle_inputs();
    clr_valid = 1'b0;
    clr_slot  = '0;
    wr_valid  = '0;
    wr        = '0;
    rd_valid  = '0;
    rd_slot   = '0;
  endtask

  // Hold a write until it is taken, then pick a new one. The receive port
  // is never refused, so it changes every cycle.
  task automatic drive_writes();
    for (int p = 0; p < BufWrPorts; p++) begin
      bit keep;
      keep = wr_valid[p] && !wr_ready[p] && p != BufWrRx;
      if (!keep) begin
        wr_valid[p] = 1'b0;
        if ($urandom_range(99) < ((p == BufWrRx) ? req_pct : fill_pct)) begin
          wr_valid[p] = 1'b1;
          wr[p].slot  = slots[$urandom_range(UsedSlots - 1)];
          wr[p].fill  = (p == BufWrRx) ? ($urandom_range(99) < 30) : 1'b1;
          wr[p].be    = random_be();
          wr[p].data  = random_data();
        end
      end
    end
  endtask

  task automatic drive_reads();
    for (int p = 0; p < BufRdPorts; p++) begin
      bit keep;
      keep = rd_valid[p] && !rd_ready[p];
      if (!keep) begin
        rd_valid[p] = $urandom_range(99) < rd_pct;
        rd_slot[p]  = slots[$urandom_range(UsedSlots-1)];
      end
    end
  endtask

  // Clear a slot only when no write to it is near, as at allocation.
  task automatic drive_clear();
    slot_t s;
    clr_valid = 1'b0;
    if ($urandom_range(99) >= clr_pct) return;
    s = slots[$urandom_range(UsedSlots-1)];
    if (slot_written_at[s] > cycle - ClearQuiet) return;
    for (int p = 0; p < BufWrPorts; p++) begin
      if (wr_valid[p] && wr[p].slot == s) return;
    end
    clr_valid = 1'b1;
    clr_slot  = s;
  endtask

  // Apply what the DUT takes at the coming edge to the model.
  task automatic take();
    line_image_t prior[NumSlots];
    bit written[NumSlots];

    if (clr_valid) begin
      image[clr_slot].be = '0;
      seen_clear_then_fill++;
    end
    for (int s = 0; s < NumSlots; s++) begin
      prior[s]   = image[s];
      written[s] = 1'b0;
    end

    // writes in this cycle
    for (int p = 0; p < BufWrPorts; p++) begin
      if (!wr_valid[p]) begin
        stalled_since[p] = -1;
        continue;
      end
      if (!wr_ready[p]) begin
        // the receive port always wins, so only cycles without it count
        if (wr_valid[BufWrRx]) continue;
        if (stalled_since[p] < 0) stalled_since[p] = cycle;
        else if (cycle > stalled_since[p] + StallBound) begin
          fail($sformatf("write port %0d refused for %0d cycles", p, cycle - stalled_since[p]));
          stalled_since[p] = cycle;
        end
        continue;
      end
      stalled_since[p] = -1;
      seen_writes[p]++;
      if (wr[p].fill && (wr[p].be & image[wr[p].slot].be) != '0) seen_fill_over_valid++;
      if (!wr[p].fill && slot_written_at[wr[p].slot] == cycle - 1) seen_back_to_back++;
      image[wr[p].slot] = merge(image[wr[p].slot], wr[p]);
      written[wr[p].slot] = 1'b1;
      slot_written_at[wr[p].slot] = cycle;
    end

    // reads in this cycle see older writes, and may see this cycle's
    for (int p = 0; p < BufRdPorts; p++) begin
      rd_expect_t e;
      if (!(rd_valid[p] && rd_ready[p])) continue;
      seen_reads[p]++;
      e.at     = cycle;
      e.slot   = rd_slot[p];
      e.prior  = prior[rd_slot[p]];
      e.latest = image[rd_slot[p]];
      e.either = written[rd_slot[p]];
      if (e.either) seen_same_cycle_read++;
      rd_q[p].push_back(e);
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    check_reads();
    drive_writes();
    drive_reads();
    drive_clear();
    #1;
    checks++;
    if (!wr_ready[BufWrRx]) fail("receive write port not ready");
    if ($countones(rd_ready) > 1) fail("more than one read taken in a cycle");
    take();
  endtask

  task automatic run(input int count);
    for (int n = 0; n < count; n++) step();
  endtask

  // Let the last accepted transfers through, then idle until every read
  // has returned.
  task automatic drain();
    for (int n = 0; n < BufRdLat + 2; n++) begin
      @(negedge clk);
      cycle++;
      check_reads();
      wr_valid  = '0;
      rd_valid  = '0;
      clr_valid = 1'b0;
    end
  endtask

  // Offer a memory fill and an atomic result while the receive port writes
  // in every cycle except one in every gap_every (none if zero) for
  // run_cycles. Both must wait exactly for the receive writes, take the
  // first idle cycles in turn, and read back from their slots.
  task automatic rx_run(input int run_cycles, input int gap_every);
    longint offered_at;
    longint taken_at[BufWrPorts];
    longint idle_at[$];
    longint bound;
    int n;
    idle_inputs();
    foreach (taken_at[p]) taken_at[p] = -1;
    offered_at = cycle + 1;
    n = 0;
    while (taken_at[BufWrMem] < 0 || taken_at[BufWrAtomic] < 0) begin
      @(negedge clk);
      cycle++;
      check_reads();

      // Offer both writes only now, because a write valid in the cycle
      // before the loop would be taken without reaching the model.
      if (n == 0) begin
        wr_valid[BufWrMem] = 1'b1;
        wr[BufWrMem] = '{slot: slots[3], fill: 1'b1, be: '1, data: random_data()};
        wr_valid[BufWrAtomic] = 1'b1;
        wr[BufWrAtomic] = '{slot: slots[0], fill: 1'b0, be: random_be(), data: random_data()};
      end

      // receive writes to every used slot, the waiting writers' among them
      wr_valid[BufWrRx] = n < run_cycles && (gap_every == 0 || n % gap_every != gap_every - 1);
      wr[BufWrRx].slot = slots[$urandom_range(UsedSlots-1)];
      wr[BufWrRx].fill = $urandom_range(99) < 50;
      wr[BufWrRx].be = random_be();
      wr[BufWrRx].data = random_data();
      if (!wr_valid[BufWrRx]) idle_at.push_back(cycle);
      for (int p = 0; p < BufWrPorts; p++) begin
        if (p != BufWrRx && taken_at[p] >= 0) wr_valid[p] = 1'b0;
      end
      #1;
      if (!wr_ready[BufWrRx]) fail("receive write port not ready");
      for (int p = 0; p < BufWrPorts; p++) begin
        if (p != BufWrRx && wr_valid[p] && wr_ready[p]) taken_at[p] = cycle;
        if (p != BufWrRx && wr_valid[p] && wr_ready[p] && wr_valid[BufWrRx])
          fail($sformatf("write port %0d taken beside a receive write", p));
      end
      take();
      n++;
      if (n > run_cycles + 4 * GapEvery) begin
        fail("a waiting write was never taken");
        break;
      end
    end

    // Both writers take the first two idle cycles.
    bound = idle_at.size() >= 2 ? idle_at[1] - offered_at : -1;
    for (int p = 0; p < BufWrPorts; p++) begin
      if (p == BufWrRx) continue;
      if (taken_at[p] != idle_at[0] && taken_at[p] != idle_at[1])
        fail($sformatf(
             "write port %0d taken in cycle %0d, not in one of the first two idle cycles %0d and %0d",
             p,
             taken_at[p],
             idle_at[0],
             idle_at[1]
             ));
    end
    $display(
        "[cycle %0d] receive run of %0d cycles, a gap every %0d: memory write waited %0d, atomic write %0d, bound %0d",
        cycle, run_cycles, gap_every, taken_at[BufWrMem] - offered_at,
        taken_at[BufWrAtomic] - offered_at, bound);

    // Read both slots back against the model. The last write stays valid
    // up to the clock edge that takes it.
    for (int k = 0; k < 2; k++) begin
      @(negedge clk);
      cycle++;
      check_reads();
      wr_valid = '0;
      rd_valid = '0;
      rd_valid[BufRdEgress] = 1'b1;
      rd_slot[BufRdEgress] = (k == 0) ? slots[3] : slots[0];
      #1;
      take();
    end
    drain();
  endtask

  initial begin
    rst_n = 1'b0;
    idle_inputs();
    for (int p = 0; p < BufWrPorts; p++) stalled_since[p] = -1;
    for (int p = 0; p < BufRdPorts; p++) seen_reads[p] = 0;
    for (int p = 0; p < BufWrPorts; p++) seen_writes[p] = 0;
    seen_fill_over_valid = 0;
    seen_back_to_back = 0;
    seen_same_cycle_read = 0;
    seen_clear_then_fill = 0;
    seen_wait_cycles = 0;

    // a few slots, the first and the last among them
    slots[0] = '0;
    slots[1] = slot_t'(NumSlots - 1);
    slots[2] = slot_t'(NumTrk);
    slots[3] = slot_t'($urandom_range(1, NumTrk - 1));
    $display("tb_shn_databuf: %s build, %0d slots, slots used %0d %0d %0d %0d", BuildName,
             NumSlots, slots[0], slots[1], slots[2], slots[3]);

    // Every slot starts empty: clear the used ones after reset.
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < UsedSlots; i++) begin
      @(negedge clk);
      cycle++;
      clr_valid = 1'b1;
      clr_slot = slots[i];
      image[slots[i]].be = '0;
      image[slots[i]].data = '0;
      slot_written_at[slots[i]] = -100;
    end
    @(negedge clk);
    cycle++;
    clr_valid = 1'b0;

    $display("[cycle %0d] phase 1: mixed writes and reads", cycle);
    req_pct  = 40;
    fill_pct = 50;
    rd_pct   = 40;
    clr_pct  = 5;
    run(PhaseCycles);
    drain();

    $display("[cycle %0d] phase 2: back-to-back writes, rare clears", cycle);
    req_pct  = 80;
    fill_pct = 90;
    rd_pct   = 60;
    clr_pct  = 1;
    run(PhaseCycles);
    drain();

    $display("[cycle %0d] phase 3: fills first, then requester data", cycle);
    req_pct  = 10;
    fill_pct = 90;
    rd_pct   = 30;
    clr_pct  = 10;
    run(PhaseCycles / 2);
    req_pct  = 90;
    fill_pct = 10;
    run(PhaseCycles / 2);
    drain();

    $display("[cycle %0d] phase 4: memory and atomic writes behind receive runs", cycle);
    rx_run(LongRun, 0);
    rx_run(LongRun, GapEvery);
    rx_run(1, 0);
    for (int k = 0; k < 20; k++) rx_run($urandom_range(4 * GapEvery), $urandom_range(GapEvery));

    $display("[cycle %0d] writes per port %0d %0d %0d, reads per port %0d %0d %0d", cycle,
             seen_writes[0], seen_writes[1], seen_writes[2], seen_reads[0], seen_reads[1],
             seen_reads[2]);
    $display(
        "[cycle %0d] fills over valid bytes %0d, back-to-back requester writes %0d, reads meeting a write %0d, clears %0d",
        cycle, seen_fill_over_valid, seen_back_to_back, seen_same_cycle_read, seen_clear_then_fill);
    $display("[cycle %0d] cycles with a write waiting %0d", cycle, seen_wait_cycles);
    for (int p = 0; p < BufWrPorts; p++) if (seen_writes[p] == 0) fail("a write port never wrote");
    if (seen_wait_cycles == 0) fail("no write ever waited");
    for (int p = 0; p < BufRdPorts; p++) if (seen_reads[p] == 0) fail("a read port never read");
    if (seen_fill_over_valid == 0 || seen_back_to_back == 0 || seen_same_cycle_read == 0
        || seen_clear_then_fill == 0)
      fail("a merge scenario was never reached");

    if (errors == 0) begin
      $display("tb_shn_databuf: %0d checks in %0d cycles", checks, cycle);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired");
  end

endmodule
