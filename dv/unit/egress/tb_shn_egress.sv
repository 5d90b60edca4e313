// Egress unit testbench
module tb_shn_egress;
  import shn_pkg::*;
  import shn_cfg_pkg::*;

  localparam int PhaseCycles = 5000;
  localparam int Watchdog = 200_000;

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ing_rsp_valid;
  rsp_flit_t ing_rsp;
  logic ing_rsp_ready;
  logic trk_rsp_valid;
  rsp_flit_t trk_rsp;
  logic trk_rsp_ready;
  logic trk_dat_valid;
  dat_slot_req_t trk_dat;
  logic trk_dat_ready;
  logic byp_valid;
  dat_flit_t byp;
  logic byp_ready;
  logic buf_rd_valid;
  slot_t buf_rd_slot;
  logic buf_rd_ready;
  logic buf_rd_data_valid;
  buf_rd_t buf_rd_data;
  logic rsp_valid;
  rsp_flit_t rsp_flit;
  logic rsp_credit;
  logic dat_valid;
  dat_flit_t dat_flit;
  logic dat_credit;

  always #5 clk = ~clk;

  shn_egress dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ing_rsp_valid_i    (ing_rsp_valid),
      .ing_rsp_i          (ing_rsp),
      .ing_rsp_ready_o    (ing_rsp_ready),
      .trk_rsp_valid_i    (trk_rsp_valid),
      .trk_rsp_i          (trk_rsp),
      .trk_rsp_ready_o    (trk_rsp_ready),
      .trk_dat_valid_i    (trk_dat_valid),
      .trk_dat_i          (trk_dat),
      .trk_dat_ready_o    (trk_dat_ready),
      .byp_valid_i        (byp_valid),
      .byp_i              (byp),
      .byp_ready_o        (byp_ready),
      .buf_rd_valid_o     (buf_rd_valid),
      .buf_rd_slot_o      (buf_rd_slot),
      .buf_rd_ready_i     (buf_rd_ready),
      .buf_rd_data_valid_i(buf_rd_data_valid),
      .buf_rd_data_i      (buf_rd_data),
      .rsp_valid_o        (rsp_valid),
      .rsp_flit_o         (rsp_flit),
      .rsp_credit_i       (rsp_credit),
      .dat_valid_o        (dat_valid),
      .dat_flit_o         (dat_flit),
      .dat_credit_i       (dat_credit)
  );

  // ------------------------------------------------------------------
  // Model state
  // ------------------------------------------------------------------

  typedef struct {
    int due;
    dat_hdr_t hdr;
  } slot_read_t;

  // link partner credit state
  typedef struct {
    int initial_credits;
    int given;
    int due[$];
  } partner_t;

  int cycle = 0;
  int errors = 0;

  int rsp_credits;
  int dat_credits;
  bit ing_first;
  slot_read_t reads[$];
  bit out_valid;
  dat_flit_t out_flit;
  bit out_next_valid;
  dat_flit_t out_next_flit;
  int rsp_balance;
  int dat_balance;

  // stimulus state
  rsp_flit_t ing_queue[$];
  rsp_flit_t trk_queue[$];
  dat_slot_req_t dat_queue[$];
  partner_t rsp_partner;
  partner_t dat_partner;

  // knobs
  int ing_pct = 30;
  int trk_pct = 30;
  int dat_pct = 30;
  int byp_pct = 20;
  int rd_ready_pct = 80;
  int credit_delay_max = 4;
  bit traffic_on = 1;

  // statistics
  int rsp_ing_sent = 0;
  int rsp_trk_sent = 0;
  int dat_slot_sent = 0;
  int dat_byp_sent = 0;
  int byp_refused = 0;
  int both_rsp_waiting = 0;
  int both_dat_taken = 0;

  `include "shn_tb_fail.svh"

  function automatic void check_eq(input string what, input logic [127:0] got,
                                   input logic [127:0] want);
    if (got !== want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
  endfunction

  function automatic void check_dat(input string what, input dat_flit_t got, input dat_flit_t want);
    check_eq({what, " header"}, 128'(got.hdr), 128'(want.hdr));
    check_eq({what, " be"}, 128'(got.be), 128'(want.be));
    if (got.data !== want.data)
      fail($sformatf("%s data: got %0h, expected %0h", what, got.data, want.data));
  endfunction

  function automatic void partner_reset(ref partner_t partner);
    partner.initial_credits = $urandom_range(15, 1);
    partner.given = 0;
    partner.due.delete();
  endfunction

  // return the depth, then per flit
  function automatic logic partner_credit(ref partner_t partner);
    if (partner.given < partner.initial_credits) begin
      partner.given++;
      return 1'b1;
    end
    if (partner.due.size() > 0 && partner.due[0] <= cycle) begin
      void'(partner.due.pop_front());
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void model_reset();
    rsp_credits = 0;
    dat_credits = 0;
    ing_first   = 1;
    reads.delete();
    out_valid = 0;
    out_next_valid = 0;
    rsp_balance = 0;
    dat_balance = 0;
    ing_queue.delete();
    trk_queue.delete();
    dat_queue.delete();
    partner_reset(rsp_partner);
    partner_reset(dat_partner);
  endfunction

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------

  function automatic rsp_flit_t random_rsp();
    return rsp_flit_t'({$urandom, $urandom});
  endfunction

  function automatic dat_slot_req_t random_slot_req();
    dat_slot_req_t req;
    req = dat_slot_req_t'({$urandom, $urandom});
    req.slot = slot_t'($urandom_range(NumSlots - 1));
    return req;
  endfunction

  function automatic dat_flit_t random_dat();
    dat_flit_t flit;
    flit.hdr = dat_hdr_t'({$urandom, $urandom});
    flit.be  = '1;
    for (int w = 0; w < DataW / 32; w++) flit.data[w*32+:32] = $urandom;
    return flit;
  endfunction

  // make a line, sometimes partly valid
  function automatic buf_rd_t random_line();
    buf_rd_t line;
    int kind;
    kind = $urandom_range(3);
    for (int w = 0; w < DataW / 32; w++) line.data[w*32+:32] = $urandom;
    case (kind)
      0: line.be = '0;
      1: line.be = {$urandom, $urandom};
      default: line.be = '1;
    endcase
    return line;
  endfunction

  function automatic data_t valid_bytes(input buf_rd_t line);
    data_t data;
    for (int i = 0; i < LineBytes; i++) data[i*8+:8] = line.be[i] ? line.data[i*8+:8] : 8'h00;
    return data;
  endfunction

  task automatic drive();
    // hold each flit until taken
    if (traffic_on && ing_queue.size() < 4 && $urandom_range(99) < ing_pct)
      ing_queue.push_back(random_rsp());
    if (traffic_on && trk_queue.size() < 4 && $urandom_range(99) < trk_pct)
      trk_queue.push_back(random_rsp());
    if (traffic_on && dat_queue.size() < 4 && $urandom_range(99) < dat_pct)
      dat_queue.push_back(random_slot_req());
    ing_rsp_valid = ing_queue.size() > 0;
    ing_rsp = ing_rsp_valid ? ing_queue[0] : random_rsp();
    trk_rsp_valid = trk_queue.size() > 0;
    trk_rsp = trk_rsp_valid ? trk_queue[0] : random_rsp();
    trk_dat_valid = dat_queue.size() > 0;
    trk_dat = trk_dat_valid ? dat_queue[0] : random_slot_req();

    // offer a bypass for one cycle
    byp_valid = traffic_on && $urandom_range(99) < byp_pct;
    byp = random_dat();

    // answer reads after the fixed latency
    buf_rd_ready = $urandom_range(99) < rd_ready_pct;
    buf_rd_data_valid = reads.size() > 0 && reads[0].due == cycle;
    buf_rd_data = random_line();

    rsp_credit = partner_credit(rsp_partner);
    dat_credit = partner_credit(dat_partner);
  endtask

  // ------------------------------------------------------------------
  // Checks and model update
  // ------------------------------------------------------------------

  task automatic observe();
    bit rsp_send;
    bit pick_ing;
    bit byp_ok;
    bit byp_take;
    bit rd_ok;
    bit slot_take;

    // arbitrate RSP round-robin
    rsp_send = rsp_credits > 0 && (ing_rsp_valid || trk_rsp_valid);
    pick_ing = ing_rsp_valid && (!trk_rsp_valid || ing_first);
    if (ing_rsp_valid && trk_rsp_valid && rsp_credits > 0) both_rsp_waiting++;
    check_eq("rsp_valid", 128'(rsp_valid), 128'(rsp_send));
    check_eq("ing_rsp_ready", 128'(ing_rsp_ready), 128'(rsp_send && pick_ing));
    check_eq("trk_rsp_ready", 128'(trk_rsp_ready), 128'(rsp_send && !pick_ing));
    if (rsp_send && rsp_valid) begin
      check_eq(pick_ing ? "rsp flit (ingress)" : "rsp flit (tracker)", 128'(rsp_flit),
               128'(pick_ing ? ing_rsp : trk_rsp));
    end

    // bypass unless a slot flit is out
    byp_ok   = dat_credits > 0 && !out_valid;
    byp_take = byp_valid && byp_ok;
    check_eq("byp_ready", 128'(byp_ready), 128'(byp_ok));
    if (byp_valid && !byp_ok) byp_refused++;

    // read a slot with a spare credit
    rd_ok = trk_dat_valid && dat_credits > int'(byp_take);
    check_eq("buf_rd_valid", 128'(buf_rd_valid), 128'(rd_ok));
    if (rd_ok) check_eq("buf_rd_slot", 128'(buf_rd_slot), 128'(trk_dat.slot));
    slot_take = rd_ok && buf_rd_ready;
    check_eq("trk_dat_ready", 128'(trk_dat_ready), 128'(slot_take));
    if (byp_take && slot_take) both_dat_taken++;

    check_eq("dat_valid", 128'(dat_valid), 128'(out_valid || byp_take));
    if (dat_valid && out_valid) check_dat("dat flit (slot)", dat_flit, out_flit);
    else if (dat_valid && byp_take) check_dat("dat flit (bypass)", dat_flit, byp);

    // check credits at the pins
    if (rsp_valid && rsp_balance <= 0) fail("RSP flit without a credit");
    if (dat_valid && dat_balance <= 0) fail("DAT flit without a credit");

    // load the slot flit
    out_next_valid = 0;
    if (reads.size() > 0 && reads[0].due == cycle) begin
      out_next_valid = 1;
      out_next_flit.hdr = reads[0].hdr;
      out_next_flit.be = '1;
      out_next_flit.data = valid_bytes(buf_rd_data);
      void'(reads.pop_front());
    end

    // update the model
    rsp_credits += int'(rsp_credit) - int'(rsp_send);
    dat_credits += int'(dat_credit) - int'(byp_take) - int'(slot_take);
    rsp_balance += int'(rsp_credit) - int'(rsp_valid);
    dat_balance += int'(dat_credit) - int'(dat_valid);
    if (rsp_send) ing_first = !pick_ing;
    if (rsp_send && pick_ing) begin
      void'(ing_queue.pop_front());
      rsp_ing_sent++;
    end
    if (rsp_send && !pick_ing) begin
      void'(trk_queue.pop_front());
      rsp_trk_sent++;
    end
    if (slot_take) begin
      reads.push_back('{due: cycle + BufRdLat, hdr: trk_dat.hdr});
      void'(dat_queue.pop_front());
    end
    if (rsp_valid) rsp_partner.due.push_back(cycle + $urandom_range(credit_delay_max, 1));
    if (dat_valid) dat_partner.due.push_back(cycle + $urandom_range(credit_delay_max, 1));
    if (out_valid && dat_valid) dat_slot_sent++;
    if (byp_take) dat_byp_sent++;
    out_valid = out_next_valid;
    out_flit  = out_next_flit;
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > Watchdog) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    #1;
    drive();
    @(negedge clk);
    observe();
  endtask

  // Leave reset with both RSP sources waiting, so the first turn is seen
  task automatic reset_unit();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    ing_rsp_valid = 1'b0;
    trk_rsp_valid = 1'b0;
    trk_dat_valid = 1'b0;
    byp_valid = 1'b0;
    buf_rd_data_valid = 1'b0;
    rsp_credit = 1'b0;
    dat_credit = 1'b0;
    model_reset();
    ing_queue.push_back(random_rsp());
    trk_queue.push_back(random_rsp());
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(negedge clk);
    if (rsp_valid || dat_valid || buf_rd_valid || byp_ready) fail("outputs active after reset");
  endtask

  task automatic run_phase(input string name, input int cycles);
    for (int c = 0; c < cycles; c++) step();
    $display("[%0d] %s: RSP %0d from ingress and %0d from trackers", cycle, name, rsp_ing_sent,
             rsp_trk_sent);
    $display("[%0d] %s: DAT %0d from slots and %0d bypassed, %0d bypasses refused", cycle, name,
             dat_slot_sent, dat_byp_sent, byp_refused);
  endtask

  task automatic drain();
    traffic_on = 0;
    rd_ready_pct = 100;
    credit_delay_max = 2;
    while ((ing_queue.size() > 0 || trk_queue.size() > 0 || dat_queue.size() > 0 ||
            reads.size() > 0 || out_valid) && cycle < Watchdog - 100)
      step();
    repeat (4) step();
    if (ing_queue.size() > 0 || trk_queue.size() > 0 || dat_queue.size() > 0)
      fail("flits never sent");
    traffic_on = 1;
  endtask

  initial begin
    ing_rsp_valid = 1'b0;
    ing_rsp = '0;
    trk_rsp_valid = 1'b0;
    trk_rsp = '0;
    trk_dat_valid = 1'b0;
    trk_dat = '0;
    byp_valid = 1'b0;
    byp = '0;
    buf_rd_ready = 1'b0;
    buf_rd_data_valid = 1'b0;
    buf_rd_data = '0;
    rsp_credit = 1'b0;
    dat_credit = 1'b0;
    $display("egress: build %s, %0d data buffer slots, read latency %0d", BuildName, NumSlots,
             BufRdLat);

    for (int round = 0; round < 3; round++) begin
      reset_unit();
      $display("[%0d] reset %0d: %0d RSP and %0d DAT credits", cycle, round,
               rsp_partner.initial_credits, dat_partner.initial_credits);

      // run steady traffic
      ing_pct = 30;
      trk_pct = 30;
      dat_pct = 30;
      byp_pct = 20;
      rd_ready_pct = 80;
      credit_delay_max = 4;
      run_phase("steady", PhaseCycles);

      // load every source, slow credits
      ing_pct = 90;
      trk_pct = 90;
      dat_pct = 90;
      byp_pct = 60;
      credit_delay_max = 24;
      run_phase("slow links", PhaseCycles);

      // bypass mostly, busy read port
      dat_pct = 50;
      byp_pct = 80;
      rd_ready_pct = 30;
      credit_delay_max = 3;
      run_phase("bypass and busy read port", PhaseCycles);

      if (round == 2) drain();
    end

    $display("[%0d] end: both RSP sources waiting in %0d cycles", cycle, both_rsp_waiting);
    $display("[%0d] end: bypass and slot read taken together in %0d cycles", cycle, both_dat_taken);
    if (both_rsp_waiting == 0 || both_dat_taken == 0 || byp_refused == 0)
      fail("stimulus missed a case");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
