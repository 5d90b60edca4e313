// Far atomic unit
module shn_atomic
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    // new tracker
    input  logic    alloc_valid_i,
    input  alloc_t  alloc_i,
    // operand entry reservation
    input  logic    opnd_req_valid_i,
    input  trk_t    opnd_req_trk_i,
    output logic    opnd_req_ready_o,
    // operand WriteData, never refused
    input  logic    opnd_wr_valid_i,
    input  buf_wr_t opnd_wr_i,
    // execution
    input  logic    exec_valid_i,
    input  trk_t    exec_trk_i,
    input  logic    exec_discard_i,
    output logic    exec_ready_o,
    output logic    done_valid_o,
    output trk_t    done_trk_o,
    // data buffer
    output logic    buf_rd_valid_o,
    output slot_t   buf_rd_slot_o,
    input  logic    buf_rd_ready_i,
    input  logic    buf_rd_data_valid_i,
    input  buf_rd_t buf_rd_data_i,
    output logic    buf_wr_valid_o,
    output buf_wr_t buf_wr_o,
    input  logic    buf_wr_ready_i
);

  `include "shn_assert.svh"

  localparam int WordBytes = AtomicDataW / 8;
  localparam int WordSelW = $clog2(LineBytes / WordBytes);
  localparam int HalfLineW = DataW / 2;
  localparam int WrQueueDepth = AtomicWqDepth;
  localparam int InflightW = $clog2(WrQueueDepth + 1);

  typedef logic [NumAtomic-1:0] entry_mask_t;
  typedef logic [InflightW-1:0] inflight_t;

  typedef logic [WordSelW-1:0] word_sel_t;
  typedef logic [WordSelW-2:0] half_sel_t;

  typedef struct packed {
    atomic_data_t value;
    atomic_data_t compare;
  } opnd_pair_t;

  // an Atomic waiting for its slot data and operands
  typedef struct packed {
    trk_t        trk;
    atomic_req_t req;
    atomic_idx_t idx;
  } x_stage_t;

  function automatic atomic_data_t half_word(input logic [HalfLineW-1:0] half,
                                             input half_sel_t sel);
    return half[sel*AtomicDataW+:AtomicDataW];
  endfunction

  function automatic atomic_idx_t lowest(input entry_mask_t mask);
    atomic_idx_t idx;
    idx = '0;
    for (int e = NumAtomic - 1; e >= 0; e--) begin
      if (mask[e]) idx = atomic_idx_t'(e);
    end
    return idx;
  endfunction

  // ------------------------------------------------------------------
  // Request fields, written at allocation
  // ------------------------------------------------------------------

  logic reserve;
  atomic_req_t req_rdata;

  // Map the fields to a register file even in the small build, where the
  // 480 flops took 3,318 cells with their read mux.
  shn_ram_1r1w #(
      .Width      ($bits(atomic_req_t)),
      .Depth      (NumTrk),
      .MaxFlopBits(0)
  ) u_req_ram (
      .clk_i  (clk_i),
      .we_i   (alloc_valid_i && alloc_i.req.op == ReqAtomic),
      .waddr_i(alloc_i.trk),
      .wdata_i({alloc_i.req.aop, alloc_i.req.asize, alloc_i.req.offset}),
      .wmask_i('1),
      .re_i   (reserve),
      .raddr_i(opnd_req_trk_i),
      .rdata_o(req_rdata)
  );

  // ------------------------------------------------------------------
  // Operand entries
  // ------------------------------------------------------------------

  entry_mask_t valid_q;
  entry_mask_t fields_q;
  entry_mask_t opnd_in_q;
  trk_t [NumAtomic-1:0] trk_q;
  atomic_req_t [NumAtomic-1:0] req_q;

  entry_mask_t free;
  atomic_idx_t reserve_idx;
  logic fill_valid_q;
  atomic_idx_t fill_idx_q;
  trk_t opnd_trk;
  entry_mask_t opnd_hit;
  atomic_idx_t opnd_idx;
  word_sel_t opnd_word;
  entry_mask_t exec_hit;
  atomic_idx_t exec_idx;
  logic exec_take;
  logic exec_issue;

  assign free = ~valid_q;
  assign reserve_idx = lowest(free);
  assign opnd_req_ready_o = |free;
  assign reserve = opnd_req_valid_i && opnd_req_ready_o;

  // find the entry of a tracker
  assign opnd_trk = trk_t'(opnd_wr_i.slot);
  always_comb begin
    for (int e = 0; e < NumAtomic; e++) begin
      opnd_hit[e] = valid_q[e] && trk_q[e] == opnd_trk;
      exec_hit[e] = valid_q[e] && trk_q[e] == exec_trk_i;
    end
  end

  assign opnd_idx  = lowest(opnd_hit);
  assign exec_idx  = lowest(exec_hit);
  assign opnd_word = req_q[opnd_idx].offset[OffsetW-1-:WordSelW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      fields_q     <= '0;
      opnd_in_q    <= '0;
      trk_q        <= '0;
      fill_valid_q <= 1'b0;
      fill_idx_q   <= '0;
    end else begin
      // reserve, then copy the request fields a cycle later
      fill_valid_q <= reserve;
      if (reserve) begin
        valid_q[reserve_idx]   <= 1'b1;
        fields_q[reserve_idx]  <= 1'b0;
        opnd_in_q[reserve_idx] <= 1'b0;
        trk_q[reserve_idx]     <= opnd_req_trk_i;
        fill_idx_q             <= reserve_idx;
      end
      if (fill_valid_q) fields_q[fill_idx_q] <= 1'b1;

      if (opnd_wr_valid_i) opnd_in_q[opnd_idx] <= 1'b1;

      // free as the operands leave for the pipeline
      if (exec_take) valid_q[exec_idx] <= 1'b0;
    end
  end

  // entry payload needs no reset
  always_ff @(posedge clk_i) begin
    if (fill_valid_q) req_q[fill_idx_q] <= req_rdata;
  end

  // Keep the operand words in a register file, read in X1 for the ALU in
  // X2. An entry freed at X0 cannot take new operands before X3, because
  // its request fields are copied a cycle after the next reservation.
  opnd_pair_t opnd_wdata;
  opnd_pair_t opnd_rdata;
  half_sel_t opnd_half_word;
  atomic_data_t opnd_low;
  atomic_data_t opnd_high;

  // Select the word at the offset within each half of the line, then swap
  // the two by the half bit. The operand and its compare value then share
  // one four-way selection instead of two eight-way ones.
  assign opnd_half_word = opnd_word[WordSelW-2:0];
  assign opnd_low = half_word(opnd_wr_i.data[HalfLineW-1:0], opnd_half_word);
  assign opnd_high = half_word(opnd_wr_i.data[DataW-1:HalfLineW], opnd_half_word);
  assign opnd_wdata = opnd_word[WordSelW-1] ? '{value: opnd_high, compare: opnd_low} :
                                              '{value: opnd_low, compare: opnd_high};

  // ------------------------------------------------------------------
  // X0: take an execution and read the slot
  // ------------------------------------------------------------------

  // Count Atomics from X0 to the write port. The slot read cannot be held
  // once issued, so X0 waits while the write queue could overflow.
  inflight_t inflight_q;
  logic credit_ok;
  logic wr_take;

  assign credit_ok = int'(inflight_q) < WrQueueDepth;
  assign buf_rd_valid_o = exec_valid_i && !exec_discard_i && credit_ok;
  assign buf_rd_slot_o = trk_slot(exec_trk_i);
  assign exec_ready_o = exec_discard_i || (credit_ok && buf_rd_ready_i);
  assign exec_take = exec_valid_i && exec_ready_o;
  assign exec_issue = exec_take && !exec_discard_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + inflight_t'(exec_issue) - inflight_t'(wr_take);
    end
  end

  // ------------------------------------------------------------------
  // X1: slot read in flight
  // ------------------------------------------------------------------

  logic x1_valid_q;
  x_stage_t x1_q;
  logic x2_valid_q;
  trk_t x2_trk_q;
  atomic_req_t x2_req_q;
  atomic_job_t x2_job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x1_valid_q <= 1'b0;
      x2_valid_q <= 1'b0;
    end else begin
      x1_valid_q <= exec_issue;
      x2_valid_q <= x1_valid_q;
    end
  end

  // The stages never stall and carry a valid bit, so they load every cycle
  always_ff @(posedge clk_i) begin
    x1_q <= '{trk: exec_trk_i, req: req_q[exec_idx], idx: exec_idx};
    x2_trk_q <= x1_q.trk;
    x2_req_q <= x1_q.req;
  end

  shn_ram_1r1w #(
      .Width($bits(opnd_pair_t)),
      .Depth(NumAtomic)
  ) u_opnd_ram (
      .clk_i  (clk_i),
      .we_i   (opnd_wr_valid_i),
      .waddr_i(opnd_idx),
      .wdata_i(opnd_wdata),
      .wmask_i('1),
      .re_i   (x1_valid_q),
      .raddr_i(x1_q.idx),
      .rdata_o(opnd_rdata)
  );

  assign x2_job = '{
          trk: x2_trk_q,
          req: x2_req_q,
          value: opnd_rdata.value,
          compare: opnd_rdata.compare
      };

  // ------------------------------------------------------------------
  // X2 to X4: arithmetic
  // ------------------------------------------------------------------

  logic alu_valid;
  atomic_wr_t alu_out;

  shn_atomic_alu u_alu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (x2_valid_q),
      .in_i       (x2_job),
      .line_i     (buf_rd_data_i.data),
      .out_valid_o(alu_valid),
      .out_o      (alu_out)
  );

  // ------------------------------------------------------------------
  // Write queue to the slot
  // ------------------------------------------------------------------

  logic wq_empty;
  logic wq_full;
  logic [$clog2(WrQueueDepth+1)-1:0] wq_count;
  atomic_wr_t wq_head;
  word_sel_t head_word;
  be_t head_be;
  data_t head_data;
  logic done_valid_q;
  trk_t done_trk_q;

  shn_fifo #(
      .T    (atomic_wr_t),
      .Depth(WrQueueDepth)
  ) u_wr_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (alu_valid),
      .data_i (alu_out),
      .pop_i  (wr_take),
      .data_o (wq_head),
      .empty_o(wq_empty),
      .full_o (wq_full),
      .count_o(wq_count)
  );

  // place the new operand at its offset
  assign head_word = wq_head.req.offset[OffsetW-1-:WordSelW];
  always_comb begin
    head_be = '0;
    if (wq_head.req.asize) begin
      head_be[head_word*WordBytes+:WordBytes] = '1;
      head_data = {(LineBytes / WordBytes) {wq_head.result}};
    end else begin
      head_be[wq_head.req.offset[OffsetW-1:2]*(WordBytes/2)+:(WordBytes/2)] = '1;
      head_data = {(2 * LineBytes / WordBytes) {wq_head.result[AtomicDataW/2-1:0]}};
    end
  end

  assign buf_wr_valid_o = !wq_empty;
  assign buf_wr_o = '{slot: trk_slot(wq_head.trk), fill: 1'b0, be: head_be, data: head_data};
  assign wr_take = buf_wr_valid_o && buf_wr_ready_i;

  // tell the tracker once the slot holds the new line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_trk_q   <= '0;
    end else begin
      done_valid_q <= wr_take;
      if (wr_take) done_trk_q <= wq_head.trk;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_trk_o   = done_trk_q;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  entry_mask_t reserve_hit;
  logic unused_rd_be;
  logic unused_opnd_fields;
  logic unused_alloc_err;

  // no entry may name a tracker that reserves one
  always_comb begin
    for (int e = 0; e < NumAtomic; e++) reserve_hit[e] = valid_q[e] && trk_q[e] == opnd_req_trk_i;
  end
  assign unused_rd_be = ^buf_rd_data_i.be;
  assign unused_opnd_fields = ^{opnd_wr_i.fill, opnd_wr_i.be};
  assign unused_alloc_err = ^alloc_i.err;

  `SHN_ASSERT(reserve_new_trk_a, reserve |-> reserve_hit == '0)
  `SHN_ASSERT(opnd_one_entry_a, opnd_wr_valid_i |-> $onehot(opnd_hit))
  `SHN_ASSERT(opnd_fields_in_a, opnd_wr_valid_i |-> fields_q[opnd_idx] && !opnd_in_q[opnd_idx])
  `SHN_ASSERT(exec_one_entry_a, exec_valid_i |-> $onehot(exec_hit))
  `SHN_ASSERT(exec_opnd_in_a, exec_valid_i |-> opnd_in_q[exec_idx])
  `SHN_ASSERT(slot_data_on_time_a, buf_rd_data_valid_i == x2_valid_q)
  `SHN_ASSERT(opnd_read_clear_a, x1_valid_q |-> !(opnd_wr_valid_i && opnd_idx == x1_q.idx))
  `SHN_ASSERT(inflight_bound_a, int'(inflight_q) <= WrQueueDepth)
  `SHN_ASSERT(queue_room_a, !(alu_valid && wq_full))
  `SHN_ASSERT(queue_count_a, int'(wq_count) <= int'(inflight_q))
  `SHN_ASSERT_STABLE(wr_stable_a, buf_wr_valid_o, buf_wr_ready_i, buf_wr_o)
  `SHN_ASSERT_KNOWN(valid_known_a, {opnd_req_valid_i, opnd_wr_valid_i, exec_valid_i,
                                    buf_rd_valid_o, buf_wr_valid_o, done_valid_o})

endmodule
