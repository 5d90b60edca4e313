// Atomic unit testbench
module tb_shn_atomic;
  import shn_pkg::*;
  import shn_cfg_pkg::*;

  localparam int NumOps = 7;
  localparam int RandomOps = 6000;
  localparam int AfterResetOps = 1500;
  localparam longint Watchdog = 400_000;
  localparam int ReadLatency = 2;

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic alloc_valid;
  alloc_t alloc;
  logic opnd_req_valid;
  trk_t opnd_req_trk;
  logic opnd_req_ready;
  logic opnd_wr_valid;
  buf_wr_t opnd_wr;
  logic exec_valid;
  trk_t exec_trk;
  logic exec_discard;
  logic exec_ready;
  logic done_valid;
  trk_t done_trk;
  logic buf_rd_valid;
  slot_t buf_rd_slot;
  logic buf_rd_ready;
  logic buf_rd_data_valid;
  buf_rd_t buf_rd_data;
  logic buf_wr_valid;
  buf_wr_t buf_wr;
  logic buf_wr_ready;

  shn_atomic dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .alloc_valid_i      (alloc_valid),
      .alloc_i            (alloc),
      .opnd_req_valid_i   (opnd_req_valid),
      .opnd_req_trk_i     (opnd_req_trk),
      .opnd_req_ready_o   (opnd_req_ready),
      .opnd_wr_valid_i    (opnd_wr_valid),
      .opnd_wr_i          (opnd_wr),
      .exec_valid_i       (exec_valid),
      .exec_trk_i         (exec_trk),
      .exec_discard_i     (exec_discard),
      .exec_ready_o       (exec_ready),
      .done_valid_o       (done_valid),
      .done_trk_o         (done_trk),
      .buf_rd_valid_o     (buf_rd_valid),
      .buf_rd_slot_o      (buf_rd_slot),
      .buf_rd_ready_i     (buf_rd_ready),
      .buf_rd_data_valid_i(buf_rd_data_valid),
      .buf_rd_data_i      (buf_rd_data),
      .buf_wr_valid_o     (buf_wr_valid),
      .buf_wr_o           (buf_wr),
      .buf_wr_ready_i     (buf_wr_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------
  // Reference computation, on bytes of the line
  // ------------------------------------------------------------------

  typedef byte unsigned line_bytes_t[LineBytes];

  function automatic line_bytes_t to_bytes(input data_t line);
    line_bytes_t b;
    for (int i = 0; i < LineBytes; i++) b[i] = line[8*i+:8];
    return b;
  endfunction

  function automatic data_t from_bytes(input line_bytes_t b);
    data_t line;
    for (int i = 0; i < LineBytes; i++) line[8*i+:8] = b[i];
    return line;
  endfunction

  // little-endian value of n bytes from byte position pos
  function automatic longint unsigned get_le(input line_bytes_t b, input int pos, input int n);
    longint unsigned v;
    v = 0;
    for (int i = n - 1; i >= 0; i--) v = (v << 8) | longint'(b[pos+i]);
    return v;
  endfunction

  function automatic void put_le(inout line_bytes_t b, input int pos, input int n,
                                 input longint unsigned v);
    for (int i = 0; i < n; i++) b[pos+i] = byte'(v >> (8 * i));
  endfunction

  // New line after the operation; WriteData holds the operand at the
  // offset and a compare value in the other half of the line.
  function automatic data_t reference(input data_t old_line, input data_t wdata, input int aop,
                                      input int size, input int offset);
    line_bytes_t line;
    line_bytes_t opnds;
    longint unsigned old_value;
    longint unsigned value;
    longint unsigned compare;
    longint unsigned result;
    longint unsigned mask;
    logic old_less;
    line = to_bytes(old_line);
    opnds = to_bytes(wdata);
    old_value = get_le(line, offset, size);
    value = get_le(opnds, offset, size);
    compare = get_le(opnds, offset ^ 32, size);
    mask = (size == 8) ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0000_0000_FFFF_FFFF;

    // order for minimum and maximum
    if (aop == 3 || aop == 4) begin
      if (size == 8) old_less = $signed(old_value) < $signed(value);
      else old_less = int'(old_value[31:0]) < int'(value[31:0]);
    end else begin
      old_less = old_value < value;
    end

    case (aop)
      0: result = (old_value + value) & mask;
      1: result = value;
      2: result = (old_value == compare) ? value : old_value;
      3, 5: result = old_less ? old_value : value;
      4, 6: result = old_less ? value : old_value;
      default: result = old_value;
    endcase
    put_le(line, offset, size, result);
    return from_bytes(line);
  endfunction

  // ------------------------------------------------------------------
  // Test jobs
  // ------------------------------------------------------------------

  typedef struct {
    int aop;
    int size;
    int offset;
    longint unsigned old_value;
    longint unsigned value;
    longint unsigned compare;
    string name;
  } job_t;

  job_t directed[$];

  function automatic void add_case(input string name, input int aop, input int size,
                                   input int offset, input longint unsigned old_value,
                                   input longint unsigned value,
                                   input longint unsigned compare = 0);
    job_t j;
    j = '{aop, size, offset, old_value, value, compare, name};
    directed.push_back(j);
  endfunction

  initial begin
    // add, wrapping and carrying
    add_case("add32 wrap low half", 0, 4, 0, 32'hFFFF_FFFF, 1);
    add_case("add32 wrap high half", 0, 4, 4, 32'hFFFF_FFFF, 2);
    add_case("add32 to sign", 0, 4, 20, 32'h7FFF_FFFF, 1);
    add_case("add32 of zero", 0, 4, 60, 32'h1234_5678, 0);
    add_case("add64 wrap", 0, 8, 0, 64'hFFFF_FFFF_FFFF_FFFF, 2);
    add_case("add64 carry into high half", 0, 8, 56, 64'h0000_0000_FFFF_FFFF, 1);
    add_case("add64 to sign", 0, 8, 32, 64'h7FFF_FFFF_FFFF_FFFF, 1);
    // swap
    add_case("swap32 low half", 1, 4, 8, 32'hDEAD_BEEF, 32'h0BAD_F00D);
    add_case("swap32 high half", 1, 4, 12, 32'h0000_0001, 32'hFFFF_FFFF);
    add_case("swap64", 1, 8, 40, 64'h0123_4567_89AB_CDEF, 64'hFEDC_BA98_7654_3210);
    add_case("swap64 same value", 1, 8, 16, 64'h5555_AAAA_5555_AAAA, 64'h5555_AAAA_5555_AAAA);
    // compare-and-swap
    add_case("cas32 match", 2, 4, 0, 32'h8000_0001, 32'h1111_2222, 32'h8000_0001);
    add_case("cas32 mismatch in bit 31", 2, 4, 4, 32'h8000_0001, 32'h1111_2222, 32'h0000_0001);
    add_case("cas32 match high half", 2, 4, 44, 32'hFFFF_FFFF, 0, 32'hFFFF_FFFF);
    add_case("cas32 mismatch in bit 0", 2, 4, 28, 32'h0000_0000, 5, 32'h0000_0001);
    add_case("cas64 match", 2, 8, 8, 64'hCAFE_0000_0000_BABE, 64'h1, 64'hCAFE_0000_0000_BABE);
    add_case("cas64 mismatch in high half", 2, 8, 48, 64'h0000_0001_0000_0000, 64'h7,
             64'h0000_0000_0000_0000);
    add_case("cas64 mismatch in bit 63", 2, 8, 24, 64'h8000_0000_0000_0000, 64'h9, 0);
    add_case("cas64 mismatch in bit 0", 2, 8, 32, 64'h1, 64'h9, 64'h0);
    // signed minimum and maximum
    add_case("smin32 boundary", 3, 4, 0, 32'h7FFF_FFFF, 32'h8000_0000);
    add_case("smin32 minus one", 3, 4, 4, 32'hFFFF_FFFF, 32'h0000_0000);
    add_case("smin32 equal", 3, 4, 8, 32'h8000_0000, 32'h8000_0000);
    add_case("smax32 boundary", 4, 4, 12, 32'h8000_0000, 32'h7FFF_FFFF);
    add_case("smax32 minus one", 4, 4, 16, 32'h0000_0000, 32'hFFFF_FFFF);
    add_case("smax32 equal", 4, 4, 52, 32'h7FFF_FFFF, 32'h7FFF_FFFF);
    add_case("smin64 boundary", 3, 8, 0, 64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000);
    add_case("smin64 high half only", 3, 8, 8, 64'h0000_0001_0000_0000, 64'hFFFF_FFFF_0000_0000);
    add_case("smin64 equal", 3, 8, 16, 64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF);
    add_case("smax64 boundary", 4, 8, 24, 64'h8000_0000_0000_0000, 64'h7FFF_FFFF_FFFF_FFFF);
    add_case("smax64 minus one", 4, 8, 56, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0);
    // unsigned minimum and maximum
    add_case("umin32 boundary", 5, 4, 0, 32'h7FFF_FFFF, 32'h8000_0000);
    add_case("umin32 all ones", 5, 4, 36, 32'hFFFF_FFFF, 32'h0000_0000);
    add_case("umin32 equal", 5, 4, 40, 32'h0000_0007, 32'h0000_0007);
    add_case("umax32 boundary", 6, 4, 4, 32'h8000_0000, 32'h7FFF_FFFF);
    add_case("umax32 all ones", 6, 4, 44, 32'h0000_0000, 32'hFFFF_FFFF);
    add_case("umin64 boundary", 5, 8, 0, 64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000);
    add_case("umin64 low half only", 5, 8, 16, 64'h0000_0000_8000_0000, 64'h0000_0000_7FFF_FFFF);
    add_case("umax64 all ones", 6, 8, 32, 64'hFFFF_FFFF_FFFF_FFFF, 64'h1);
    add_case("umax64 equal", 6, 8, 48, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000);
  end

  // values that sit on the boundaries, and some random ones
  function automatic longint unsigned pick_value(input int size);
    longint unsigned v;
    case ($urandom_range(
        0, 9
    ))
      0: v = 0;
      1: v = 1;
      2: v = 64'hFFFF_FFFF_FFFF_FFFF;
      3: v = (size == 8) ? 64'h7FFF_FFFF_FFFF_FFFF : 64'h7FFF_FFFF;
      4: v = (size == 8) ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
      5: v = 64'h0000_0000_FFFF_FFFF;
      default: v = {$urandom, $urandom};
    endcase
    if (size == 4) v &= 64'hFFFF_FFFF;
    return v;
  endfunction

  function automatic job_t random_job();
    job_t j;
    j.aop = $urandom_range(0, NumOps - 1);
    j.size = $urandom_range(0, 1) ? 8 : 4;
    j.offset = $urandom_range(0, LineBytes / j.size - 1) * j.size;
    j.old_value = pick_value(j.size);
    j.value = pick_value(j.size);
    // a compare that matches about half the time
    j.compare = $urandom_range(0, 1) ? j.old_value : pick_value(j.size);
    j.name = "random";
    return j;
  endfunction

  function automatic data_t random_line();
    data_t line;
    for (int w = 0; w < DataW / 32; w++) line[32*w+:32] = $urandom;
    return line;
  endfunction

  // ------------------------------------------------------------------
  // Tracker and data buffer model
  // ------------------------------------------------------------------

  typedef enum {
    TrkIdle,
    TrkAlloc,
    TrkWantEntry,
    TrkHeld,
    TrkOpndIn,
    TrkWantExec,
    TrkExec
  } trk_state_e;

  trk_state_e state[NumTrk];
  int delay[NumTrk];
  job_t job[NumTrk];
  data_t wdata[NumTrk];
  data_t expected[NumTrk];
  logic discard[NumTrk];
  logic written[NumTrk];
  data_t slot[NumTrk];

  int held;
  int errors;
  int checks;
  longint cycle;
  int executed[NumOps][2];
  int cas_match;
  int cas_miss;
  int upper_half;
  int lower_half;
  int discards;
  int full_seen;
  int credit_stall;
  int started;
  int finished;
  int directed_done;
  logic traffic_on;
  logic opnd_req_taken;
  logic exec_taken;
  int rd_pipe_trk[ReadLatency];
  logic rd_pipe_valid[ReadLatency];

  `include "shn_tb_fail.svh"

  function automatic void clear_model();
    for (int t = 0; t < NumTrk; t++) begin
      state[t]   = TrkIdle;
      delay[t]   = 0;
      written[t] = 1'b0;
    end
    for (int s = 0; s < ReadLatency; s++) rd_pipe_valid[s] = 1'b0;
    held = 0;
  endfunction

  function automatic int pick_in(input trk_state_e want);
    int found[$];
    for (int t = 0; t < NumTrk; t++) begin
      if (state[t] == want && delay[t] == 0) found.push_back(t);
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(0, found.size()-1)];
  endfunction

  // start a new Atomic on a free tracker
  task automatic start_job(input int t, input job_t j);
    line_bytes_t line;
    line_bytes_t opnds;
    job[t] = j;
    line   = to_bytes(random_line());
    put_le(line, j.offset, j.size, j.old_value);
    slot[t] = from_bytes(line);
    opnds   = to_bytes(random_line());
    put_le(opnds, j.offset, j.size, j.value);
    if (j.aop == 2) put_le(opnds, j.offset ^ 32, j.size, j.compare);
    wdata[t] = from_bytes(opnds);
    discard[t] = j.name == "random" && $urandom_range(0, 19) == 0;
    written[t] = 1'b0;
    state[t] = TrkAlloc;
    delay[t] = $urandom_range(1, 6);
    alloc_valid = 1'b1;
    alloc = '0;
    alloc.trk = trk_t'(t);
    alloc.req.op = ReqAtomic;
    alloc.req.aop = atomic_op_e'(j.aop);
    alloc.req.asize = j.size == 8;
    alloc.req.offset = OffsetW'(j.offset);
    alloc.err = ReqOk;
    started++;
  endtask

  // ------------------------------------------------------------------
  // Stimulus and checks, one step per cycle at the falling edge
  // ------------------------------------------------------------------

  int pending_ops;

  // check that no completion is reported while the unit is in reset, once
  // a clock edge has applied the reset
  bit reset_applied = 1'b0;

  always @(posedge clk) reset_applied <= reset_applied || !rst_n;

  always @(negedge clk) begin
    if (!rst_n && reset_applied && done_valid) fail("done valid during reset");
  end

  always @(negedge clk) begin
    int t;
    if (rst_n) begin
      cycle++;

      // data buffer read data, due two cycles after the request
      buf_rd_data_valid = rd_pipe_valid[ReadLatency-1];
      buf_rd_data = '0;
      if (rd_pipe_valid[ReadLatency-1]) begin
        buf_rd_data.data = slot[rd_pipe_trk[ReadLatency-1]];
        buf_rd_data.be   = '1;
      end
      for (int s = ReadLatency - 1; s > 0; s--) begin
        rd_pipe_valid[s] = rd_pipe_valid[s-1];
        rd_pipe_trk[s]   = rd_pipe_trk[s-1];
      end
      rd_pipe_valid[0] = 1'b0;

      for (int k = 0; k < NumTrk; k++) if (delay[k] > 0) delay[k]--;

      // drop requests taken at the last edge
      if (opnd_req_taken) opnd_req_valid = 1'b0;
      if (exec_taken) exec_valid = 1'b0;
      opnd_req_taken = 1'b0;
      exec_taken = 1'b0;

      // new Atomics, directed ones first
      alloc_valid = 1'b0;
      if (traffic_on && pending_ops > 0 && $urandom_range(0, 1) == 0) begin
        t = pick_in(TrkIdle);
        if (t >= 0) begin
          if (directed_done < directed.size()) begin
            start_job(t, directed[directed_done]);
            directed_done++;
          end else begin
            start_job(t, random_job());
          end
          pending_ops--;
        end
      end
      for (int k = 0; k < NumTrk; k++) begin
        if (state[k] == TrkAlloc && delay[k] == 0 && !(alloc_valid && int'(alloc.trk) == k))
          state[k] = TrkWantEntry;
      end

      // entry request, held until taken
      if (!opnd_req_valid) begin
        t = pick_in(TrkWantEntry);
        if (t >= 0) begin
          opnd_req_valid = 1'b1;
          opnd_req_trk   = trk_t'(t);
        end
      end

      // WriteData no sooner than two cycles after the reservation
      opnd_wr_valid = 1'b0;
      t = pick_in(TrkHeld);
      if (t >= 0 && $urandom_range(0, 1) == 0) begin
        opnd_wr_valid = 1'b1;
        opnd_wr = '{slot: trk_slot(trk_t'(t)), fill: 1'b0, be: $urandom, data: wdata[t]};
        state[t] = TrkOpndIn;
        delay[t] = $urandom_range(0, 8);
      end
      for (int k = 0; k < NumTrk; k++) begin
        if (state[k] == TrkOpndIn && delay[k] == 0 && !(opnd_wr_valid && k == t))
          state[k] = TrkWantExec;
      end

      // execution request, held until taken; withheld now and then so that
      // the operand buffer fills
      if (!exec_valid && cycle % 400 >= 60) begin
        t = pick_in(TrkWantExec);
        if (t >= 0) begin
          exec_valid = 1'b1;
          exec_trk = trk_t'(t);
          exec_discard = discard[t];
        end
      end

      // stall slot writes now and then so that the write queue fills
      buf_rd_ready = $urandom_range(0, 3) != 0;
      buf_wr_ready = $urandom_range(0, 3) != 0 && cycle % 700 >= 40;
      if (!dut.credit_ok) credit_stall++;

      // evaluate the handshakes of the coming edge
      #1;
      if (opnd_req_ready != (held < NumAtomic))
        fail($sformatf("entry ready %0d with %0d entries held", opnd_req_ready, held));
      if (opnd_req_valid && !opnd_req_ready) full_seen++;
      if (opnd_req_valid && opnd_req_ready) begin
        t = int'(opnd_req_trk);
        held++;
        state[t] = TrkHeld;
        delay[t] = $urandom_range(2, 10);
        opnd_req_taken = 1'b1;
      end

      if (buf_rd_valid && buf_rd_ready) begin
        if (!(exec_valid && !exec_discard && buf_rd_slot == trk_slot(exec_trk)))
          fail($sformatf("slot %0d read without an execution", buf_rd_slot));
        rd_pipe_valid[0] = 1'b1;
        rd_pipe_trk[0]   = int'(buf_rd_slot);
      end

      if (exec_valid && exec_ready) begin
        t = int'(exec_trk);
        held--;
        exec_taken = 1'b1;
        if (discard[t]) begin
          if (buf_rd_valid && buf_rd_ready) fail("discarded execution read the slot");
          discards++;
          state[t] = TrkIdle;
          finished++;
        end else begin
          if (!(buf_rd_valid && buf_rd_ready)) fail("execution taken without its slot read");
          expected[t] = reference(slot[t], wdata[t], job[t].aop, job[t].size, job[t].offset);
          state[t] = TrkExec;
        end
      end

      if (buf_wr_valid && buf_wr_ready) begin
        t = int'(buf_wr.slot);
        if (t >= NumTrk || state[t] != TrkExec || written[t]) begin
          fail($sformatf("unexpected slot write to %0d", t));
        end else begin
          be_t want_be;
          want_be = '0;
          for (int b = 0; b < job[t].size; b++) want_be[job[t].offset+b] = 1'b1;
          if (buf_wr.fill) fail("operand write marked as fill");
          if (buf_wr.be != want_be)
            fail($sformatf("trk %0d byte mask %h, expected %h", t, buf_wr.be, want_be));
          for (int b = 0; b < LineBytes; b++) begin
            if (buf_wr.be[b]) slot[t][8*b+:8] = buf_wr.data[8*b+:8];
          end
          written[t] = 1'b1;
        end
      end

      if (done_valid) begin
        t = int'(done_trk);
        if (state[t] != TrkExec || !written[t]) begin
          fail($sformatf("done for trk %0d without its write", t));
        end else begin
          checks++;
          if (slot[t] !== expected[t]) begin
            fail($sformatf(
                 "%s aop %0d size %0d offset %0d: line %h, expected %h",
                 job[t].name,
                 job[t].aop,
                 job[t].size,
                 job[t].offset,
                 slot[t],
                 expected[t]
                 ));
          end
          executed[job[t].aop][job[t].size==8]++;
          if (job[t].aop == 2) begin
            if (job[t].old_value == job[t].compare) cas_match++;
            else cas_miss++;
          end
          if (job[t].size == 4) begin
            if (job[t].offset % 8 == 4) upper_half++;
            else lower_half++;
          end
          state[t]   = TrkIdle;
          written[t] = 1'b0;
          finished++;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 50) begin
      @(posedge clk);
      if (started == finished) quiet++;
      else quiet = 0;
      if (cycle > Watchdog) begin
        fail("watchdog: Atomics did not finish");
        $display("TEST FAILED");
        $finish;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    alloc = '0;
    opnd_req_valid = 1'b0;
    opnd_req_trk = '0;
    opnd_wr_valid = 1'b0;
    opnd_wr = '0;
    exec_valid = 1'b0;
    exec_trk = '0;
    exec_discard = 1'b0;
    buf_rd_ready = 1'b0;
    buf_rd_data_valid = 1'b0;
    buf_rd_data = '0;
    buf_wr_ready = 1'b0;
    traffic_on = 1'b0;
    opnd_req_taken = 1'b0;
    exec_taken = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    clear_model();
    $display("tb_shn_atomic: %s build, %0d trackers, %0d operand entries", BuildName, NumTrk,
             NumAtomic);

    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    $display("[cycle %0d] phase 1: %0d directed cases, then %0d random Atomics", cycle,
             directed.size(), RandomOps);
    pending_ops = directed.size() + RandomOps;
    traffic_on  = 1'b1;
    while (pending_ops > 0) @(posedge clk);
    drain();
    $display("[cycle %0d] phase 1: %0d results checked", cycle, checks);

    $display("[cycle %0d] phase 2: reset in mid-traffic", cycle);
    pending_ops = 400;
    while (pending_ops > 0) @(posedge clk);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    opnd_req_valid = 1'b0;
    opnd_wr_valid = 1'b0;
    exec_valid = 1'b0;
    opnd_req_taken = 1'b0;
    exec_taken = 1'b0;
    buf_rd_data_valid = 1'b0;
    $display("[cycle %0d] reset with %0d Atomics in flight, %0d entries held", cycle,
             started - finished, held);
    clear_model();
    started  = 0;
    finished = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    pending_ops = AfterResetOps;
    while (pending_ops > 0) @(posedge clk);
    drain();
    $display("[cycle %0d] phase 2: %0d results checked in all", cycle, checks);

    // every operation and size, and each boundary, must have been seen
    for (int a = 0; a < NumOps; a++) begin
      for (int s = 0; s < 2; s++) begin
        if (executed[a][s] < 20)
          fail($sformatf("aop %0d size %0d ran %0d times", a, s, executed[a][s]));
      end
    end
    if (directed_done != directed.size()) fail("directed cases not all run");
    if (cas_match == 0 || cas_miss == 0) fail("compare-and-swap match or mismatch not seen");
    if (upper_half == 0 || lower_half == 0) fail("32-bit operand not seen in both halves");
    if (discards == 0) fail("no discarded execution");
    if (full_seen == 0) fail("operand buffer never full");
    if (credit_stall == 0) fail("write queue never held execution back");
    if (held != 0) fail($sformatf("%0d entries still held", held));

    $display("[cycle %0d] %0d results, %0d CAS matches, %0d mismatches, %0d discards", cycle,
             checks, cas_match, cas_miss, discards);
    $display("[cycle %0d] 32-bit operands: %0d low half, %0d high half; full buffer %0d cycles",
             cycle, lower_half, upper_half, full_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
