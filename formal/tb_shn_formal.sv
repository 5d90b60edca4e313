// Random run of the formal harness
module tb_shn_formal
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int CompleteBound = 160
);

  localparam int Cycles = 20000;
  localparam int Watchdog = Cycles + 100;

  logic clk;
  logic rst_n;
  logic req_try;
  logic [1:0] req_agent;
  logic req_line;
  logic [2:0] req_kind;
  logic req_qos;
  logic req_atomic;
  logic [2:0] atomic_op;
  logic atomic_size;
  logic [3:0] atomic_slot;
  logic drop_try;
  logic drop_agent;
  logic drop_line;
  logic store_try;
  logic [RspInLanes-1:0] rsp_hold;
  logic [RspInLanes-1:0][2:0] rsp_start;
  logic dat_hold;
  logic [3:0] dat_start;
  logic [2:0] credit_hold;
  logic ar_go;
  logic r_go;
  logic [1:0] r_pick;
  logic aw_go;
  logic w_go;
  logic b_go;
  logic apb_go;
  logic apb_write;
  logic [2:0] apb_reg;
  logic [3:0] apb_value;
  logic flush_done_q;
  logic offb_done_q;
  data_t data;

  shn_formal_top #(
      .CompleteBound(CompleteBound)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_try_i    (req_try),
      .req_agent_i  (req_agent),
      .req_line_i   (req_line),
      .req_kind_i   (req_kind),
      .req_qos_i    (req_qos),
      .req_atomic_i (req_atomic),
      .atomic_op_i  (atomic_op),
      .atomic_size_i(atomic_size),
      .atomic_slot_i(atomic_slot),
      .drop_try_i   (drop_try),
      .drop_agent_i (drop_agent),
      .drop_line_i  (drop_line),
      .store_try_i  (store_try),
      .rsp_hold_i   (rsp_hold),
      .rsp_start_i  (rsp_start),
      .dat_hold_i   (dat_hold),
      .dat_start_i  (dat_start),
      .credit_hold_i(credit_hold),
      .ar_go_i      (ar_go),
      .r_go_i       (r_go),
      .r_pick_i     (r_pick),
      .aw_go_i      (aw_go),
      .w_go_i       (w_go),
      .b_go_i       (b_go),
      .apb_go_i     (apb_go),
      .apb_write_i  (apb_write),
      .apb_reg_i    (apb_reg),
      .apb_value_i  (apb_value),
      .data_i       (data)
  );

  bind shn_formal_top shn_formal_sva #(
      .CompleteBound(CompleteBound),
      .CountW       (CountW)
  ) u_sva (.*);

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Take every choice at its fastest with +fast, to find the earliest snoop
  bit fast;

  bit fast_atomic;
  bit fast_offboard;

  initial fast = $test$plusargs("fast");
  initial fast_atomic = $test$plusargs("atomic");
  initial fast_offboard = $test$plusargs("offboard");

  // Drive fresh choices away from the clock edge
  always @(negedge clk) begin
    logic [1:0] pick_agent;
    logic [2:0] pick_reg;
    logic hold_back;

    // Make offboarding rare, and let a barred agent go quiet so that it
    // can be made active again
    pick_agent = 2'($urandom_range(2));
    pick_reg   = 3'($urandom_range(6));
    if (pick_reg >= 3'd2) pick_reg = pick_reg + 3'd1;
    if ($urandom_range(31) == 0) pick_reg = 3'd2;
    hold_back = int'(pick_agent) < NumCaching && dut.barred[pick_agent[0]] &&
        $urandom_range(15) != 0;

    if (fast) begin
      req_try     <= 1'b1;
      req_agent   <= 2'(cycle % 2);
      req_line    <= 1'b0;
      req_kind    <= 3'd0;
      req_qos     <= 1'b0;
      req_atomic  <= fast_atomic;
      atomic_op   <= '0;
      atomic_size <= 1'b0;
      atomic_slot <= '0;
      drop_try    <= 1'b0;
      drop_agent  <= 1'b0;
      drop_line   <= 1'b0;
      store_try   <= 1'b0;
      rsp_hold    <= '0;
      rsp_start   <= {3'(cycle + 4), 3'(cycle)};
      dat_hold    <= 1'b0;
      dat_start   <= 4'(cycle);
      credit_hold <= 3'd0;
      ar_go       <= 1'b1;
      r_go        <= 1'b1;
      r_pick      <= 2'd0;
      aw_go       <= 1'b1;
      w_go        <= 1'b1;
      b_go        <= 1'b1;
      apb_go      <= fast_offboard;
      apb_write   <= 1'b1;
      apb_reg     <= 3'd2;
      apb_value   <= '0;
      data        <= '0;
    end else begin
      req_agent   <= pick_agent;
      req_try     <= $urandom_range(3) != 0 && !hold_back;
      req_line    <= 1'($urandom);
      req_kind    <= 3'($urandom);
      req_qos     <= 1'($urandom);
      req_atomic  <= $urandom_range(11) == 0;
      atomic_op   <= 3'($urandom);
      atomic_size <= 1'($urandom);
      atomic_slot <= 4'($urandom);
      drop_try    <= $urandom_range(15) == 0;
      drop_agent  <= 1'($urandom);
      drop_line   <= 1'($urandom);
      store_try   <= $urandom_range(3) == 0;
      rsp_hold    <= RspInLanes'($urandom);
      rsp_start   <= {3'($urandom), 3'($urandom)};
      dat_hold    <= 1'($urandom);
      dat_start   <= 4'($urandom);
      credit_hold <= 3'($urandom);
      ar_go       <= 1'($urandom);
      r_go        <= 1'($urandom);
      r_pick      <= 2'($urandom);
      aw_go       <= 1'($urandom);
      w_go        <= 1'($urandom);
      b_go        <= 1'($urandom);
      apb_go      <= $urandom_range(7) == 0;
      apb_write   <= 1'($urandom);
      apb_reg     <= pick_reg;
      apb_value   <= 4'($urandom);
      for (int i = 0; i < DataW / 32; i++) data[i*32+:32] <= $urandom;
    end
  end

  // Check the immediate forms every cycle
  int cycle;
  int failures;
  int answers;
  int snoops;
  int retries;
  int grants;
  int evictions;
  int writes;
  int longest;
  int oldest;
  int lane_flits[RspInLanes];
  int quiet_holders;
  int first_snoop;
  int atomics;
  int refusals;
  int flushes;
  int offboards;
  int first_atomic;
  int first_offboard;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (!dut.ok_tracker) begin
        $display("FAIL cycle %0d: tracker per line", cycle);
        failures <= failures + 1;
      end
      if (!dut.ok_credit) begin
        $display("FAIL cycle %0d: credit conservation", cycle);
        failures <= failures + 1;
      end
      if (!dut.ok_grant) begin
        $display("FAIL cycle %0d: retry and grant credits", cycle);
        failures <= failures + 1;
      end
      if (!dut.ok_snoop) begin
        $display("FAIL cycle %0d: exact-once snoop responses", cycle);
        failures <= failures + 1;
      end
      if (!dut.ok_filter) begin
        $display("FAIL cycle %0d: filter and agent agreement", cycle);
        failures <= failures + 1;
      end
      if (!dut.ok_complete) begin
        $display("FAIL cycle %0d: answer within %0d cycles", cycle, dut.CompleteBound);
        failures <= failures + 1;
      end
      if (!dut.ok_conform) begin
        $display("FAIL cycle %0d: message conformance", cycle);
        failures <= failures + 1;
      end
      if (!dut.ok_apb) begin
        $display("FAIL cycle %0d: APB accesses", cycle);
        failures <= failures + 1;
      end

      // Count atomics, refusals and the ends of maintenance operations
      if (dut.atomic_done) atomics <= atomics + 1;
      if (dut.atomic_done && first_atomic == 0) first_atomic <= cycle + 1;
      if ((dut.rsp_out_valid && dut.rsp_out_flit.err) ||
          (dut.dat_out_valid && dut.dat_out_flit.hdr.err))
        refusals <= refusals + 1;
      flush_done_q <= dut.u_slice.u_maint.flush_done_q;
      offb_done_q  <= dut.u_slice.u_maint.offb_done_q;
      if (dut.u_slice.u_maint.flush_done_q && !flush_done_q) flushes <= flushes + 1;
      if (dut.u_slice.u_maint.offb_done_q && !offb_done_q) offboards <= offboards + 1;
      if (dut.u_slice.u_maint.offb_done_q && first_offboard == 0) first_offboard <= cycle + 1;
      for (int a = 0; a < NumCaching + 1; a++) begin
        for (int l = 0; l < 2; l++) begin
          if (int'(dut.wait_count_q[a][l]) > longest) longest <= int'(dut.wait_count_q[a][l]);
        end
      end
      for (int t = 0; t < NumTrk; t++) begin
        if (int'(dut.trk_age_q[t]) > oldest) oldest <= int'(dut.trk_age_q[t]);
      end
      for (int lane = 0; lane < RspInLanes; lane++) begin
        if (dut.rsp_in_valid[lane]) lane_flits[lane] <= lane_flits[lane] + 1;
      end
      for (int a = 0; a < NumCaching; a++) begin
        for (int l = 0; l < 2; l++) begin
          if (!dut.line_busy[l] && dut.cache[a][l] != CsI) quiet_holders <= quiet_holders + 1;
        end
      end
      answers <= answers + $countones(dut.answer);
      if (dut.snp_valid) snoops <= snoops + 1;
      if (dut.evict_ins_valid) evictions <= evictions + 1;
      if (dut.rsp_out_valid && dut.rsp_out_flit.op == RspDataReq &&
          dut.rsp_out_flit.tgt == node_t'(IoNode))
        writes <= writes + 1;
      if (dut.snp_valid && first_snoop == 0) first_snoop <= cycle + 1;
      if (dut.rsp_out_valid && dut.rsp_out_flit.op == RspRetryAck) retries <= retries + 1;
      if (dut.rsp_out_valid && dut.rsp_out_flit.op == RspCreditGrant) grants <= grants + 1;
      if (fast && cycle < 60) begin
        $display(
            "cycle %0d: req %0b alloc %0b dec %0b rel %0b wake %0b replay %0b rspin %0b snp %0b rsp %0b dat %0b ar %0b r %0b",
            cycle + 1, dut.req_valid, dut.alloc_valid, dut.dec_valid, dut.release_valid,
            dut.u_slice.wake_valid, dut.u_slice.replay_valid, |dut.rsp_in_valid, dut.snp_valid,
            dut.rsp_out_valid, dut.dat_out_valid, dut.ar_valid, dut.r_valid);
      end
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: %0d answers, %0d snoops, %0d retries, %0d grants", cycle, answers,
                 snoops, retries, grants);
      end
    end
  end

  initial begin
    cycle = 0;
    failures = 0;
    answers = 0;
    snoops = 0;
    retries = 0;
    grants = 0;
    evictions = 0;
    writes = 0;
    longest = 0;
    oldest = 0;
    lane_flits = '{default: 0};
    quiet_holders = 0;
    first_snoop = 0;
    atomics = 0;
    refusals = 0;
    flushes = 0;
    offboards = 0;
    first_atomic = 0;
    first_offboard = 0;
    flush_done_q = 1'b0;
    offb_done_q = 1'b0;
    rst_n = 1'b0;
    $display("formal harness: random run of %0d cycles", Cycles);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == Cycles);
    $display("done: %0d answers, %0d snoops, %0d retries, %0d grants, longest wait %0d cycles",
             answers, snoops, retries, grants, longest);
    $display(
        "done: %0d holder checks on lines not busy, %0d filter evictions, %0d I/O writes given DataReq",
        quiet_holders, evictions, writes);
    $display("done: first snoop in cycle %0d after reset", first_snoop);
    $display("done: oldest tracker %0d cycles, %0d RSP flits on lane 0 and %0d on lane 1", oldest,
             lane_flits[0], lane_flits[1]);
    if (dut.Extended) begin
      $display("done: first atomic answered in cycle %0d, first offboarding ended in cycle %0d",
               first_atomic, first_offboard);
    end
    $display("done: %0d atomics answered, %0d flushes and %0d offboardings ended, %0d refusals",
             atomics, flushes, offboards, refusals);
    if (failures == 0 && answers > 100 && snoops > 10 && retries > 0 && grants > 0 &&
        quiet_holders > 100 && evictions > 10 && writes > 10 &&
        (!dut.Extended || (atomics > 10 && flushes > 10 && offboards > 2))) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d failed checks", failures);
    end
  end

  // Record the choices of every edge as start states for the formal checks
  string record_name;
  int record_file;
  int record_cycles;

  initial begin
    record_file   = 0;
    record_cycles = 0;
    if ($value$plusargs("record=%s", record_name)) record_file = $fopen(record_name, "w");
    void'($value$plusargs("record_cycles=%d", record_cycles));
  end

  always @(posedge clk) begin
    if (rst_n && record_file != 0) begin
      $fwrite(record_file,
              "%0d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
              cycle + 1, req_try, req_agent, req_line, req_kind, req_qos, drop_try, drop_agent,
              drop_line, store_try, rsp_hold, rsp_start, dat_hold, dat_start, credit_hold, ar_go,
              r_go, r_pick, aw_go, w_go, b_go, req_atomic, atomic_op, atomic_size, atomic_slot,
              apb_go, apb_write, apb_reg, apb_value, data);
      if (dut.snp_valid) begin
        $display("record: cycle %0d, %s to node %0d for line %h", cycle + 1,
                 dut.snp_flit.op.name(), dut.snp_flit.tgt, dut.snp_flit.addr);
      end
      if (cycle + 1 == record_cycles) begin
        $display("record: cycle %0d, %0d snoops, trackers %b looked up %b, evictions %b",
                 cycle + 1, snoops, dut.trk_active_q, dut.trk_looked_q, dut.evict_valid_q);
        $display("record: caches %h, snoops owed %b, answers awaited %b", dut.cache, dut.snp_owed,
                 dut.wait_answer);
        $fclose(record_file);
        $finish;
      end
    end
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
