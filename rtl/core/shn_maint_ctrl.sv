// Flush and offboarding sequencer
module shn_maint_ctrl
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // commands, already checked; the fields hold while busy
    input  logic                         flush_start_i,
    input  logic        [      SetW-1:0] flush_set_i,
    input  logic        [      WayW-1:0] flush_way_i,
    input  logic                         offb_start_i,
    input  agent_t                       offb_agent_i,
    // progress
    output logic                         flush_busy_o,
    output logic                         flush_end_o,
    output logic                         offb_busy_o,
    output logic        [           2:0] offb_step_o,
    output logic                         offb_end_o,
    output logic                         offb_deactivate_o,
    // filter pipeline
    output logic                         maint_valid_o,
    output maint_op_t                    maint_op_o,
    input  logic                         maint_ready_i,
    input  logic                         maint_done_valid_i,
    input  maint_done_t                  maint_done_i,
    // trackers and eviction entries
    input  logic                         alloc_valid_i,
    input  trk_t                         alloc_trk_i,
    input  logic        [NumRelease-1:0] release_valid_i,
    input  trk_t        [NumRelease-1:0] release_trk_i,
    input  logic        [  NumEvict-1:0] evict_valid_i,
    // snoop responses owed per home transaction
    input  logic        [    NumTrk-1:0] snp_exp_trk_i,
    input  logic        [  NumEvict-1:0] snp_exp_evict_i,
    // ingress
    output logic                         ing_offb_valid_o,
    input  logic                         ing_offb_clear_i
);

  `include "shn_assert.svh"

  localparam int SweepCountW = $clog2(SweepDepth + 1);
  localparam int SweepPtrW = SetW + 1;

  typedef logic [SetW-1:0] set_t;

  // ------------------------------------------------------------------
  // Busy trackers
  // ------------------------------------------------------------------

  logic [NumTrk-1:0] trk_busy_q;
  logic [NumTrk-1:0] trk_busy_d;
  logic [NumTrk-1:0] trk_release;

  always_comb begin
    trk_release = '0;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_valid_i[r]) trk_release[release_trk_i[r]] = 1'b1;
    end
    trk_busy_d = trk_busy_q & ~trk_release;
    if (alloc_valid_i) trk_busy_d[alloc_trk_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) trk_busy_q <= '0;
    else trk_busy_q <= trk_busy_d;
  end

  // ------------------------------------------------------------------
  // Sweep issue
  // ------------------------------------------------------------------

  maint_state_e state_q;
  maint_state_e state_d;
  logic [SweepPtrW-1:0] sweep_next_q;
  logic offer_valid_q;
  set_t offer_set_q;
  logic offer_take;
  logic offer_load;
  logic sweep_all_issued;
  logic sweep_room;
  logic sweep_result;
  logic sweep_redo;
  logic sweep_end;
  set_t flight_head;
  logic flight_empty;
  logic [SweepCountW-1:0] flight_count;
  logic unused_flight_full;
  set_t redo_head;
  logic redo_empty;
  logic [SweepCountW-1:0] redo_count;
  logic unused_redo_full;

  // The offered set waits in a register until S0 takes it. Sets that need
  // another look go ahead of new sets, and the offer, the pipeline and the
  // redo queue together never hold more than SweepDepth sets.
  assign sweep_all_issued = int'(sweep_next_q) == SfSets;
  assign sweep_room = int'(flight_count) + int'(redo_count) + int'(offer_valid_q) < SweepDepth;
  assign offer_take = offer_valid_q && maint_ready_i && state_q == MaintOffbSweep;
  assign offer_load = state_q == MaintOffbSweep && (!offer_valid_q || offer_take) &&
      (!redo_empty || (!sweep_all_issued && sweep_room));
  assign sweep_result = maint_done_valid_i && state_q == MaintOffbSweep;
  assign sweep_redo = sweep_result && (maint_done_i.full || maint_done_i.more);
  assign sweep_end = state_q == MaintOffbSweep && sweep_all_issued && !offer_valid_q &&
      flight_empty && redo_empty;

  shn_fifo #(
      .T    (set_t),
      .Depth(SweepDepth)
  ) u_flight (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (offer_take),
      .data_i (offer_set_q),
      .pop_i  (sweep_result),
      .data_o (flight_head),
      .empty_o(flight_empty),
      .full_o (unused_flight_full),
      .count_o(flight_count)
  );

  shn_fifo #(
      .T    (set_t),
      .Depth(SweepDepth)
  ) u_redo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (sweep_redo),
      .data_i (flight_head),
      .pop_i  (offer_load && !redo_empty),
      .data_o (redo_head),
      .empty_o(redo_empty),
      .full_o (unused_redo_full),
      .count_o(redo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_next_q  <= '0;
      offer_valid_q <= 1'b0;
      offer_set_q   <= '0;
    end else begin
      if (state_q == MaintOffbDrain) sweep_next_q <= '0;
      else if (offer_load && redo_empty) sweep_next_q <= sweep_next_q + 1'b1;

      if (offer_load) begin
        offer_valid_q <= 1'b1;
        offer_set_q   <= redo_empty ? set_t'(sweep_next_q) : redo_head;
      end else if (offer_take) begin
        offer_valid_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------

  logic [  NumTrk-1:0] trk_wait_q;
  logic [  NumTrk-1:0] trk_wait_d;
  logic [NumEvict-1:0] evict_wait_q;
  logic [NumEvict-1:0] evict_wait_d;
  logic                wait_empty;

  assign wait_empty = trk_wait_q == '0 && evict_wait_q == '0;

  always_comb begin
    state_d = state_q;
    trk_wait_d = trk_wait_q & ~trk_release;
    evict_wait_d = evict_wait_q & evict_valid_i;
    flush_end_o = 1'b0;
    offb_end_o = 1'b0;
    offb_deactivate_o = 1'b0;

    unique case (state_q)
      MaintIdle: begin
        if (flush_start_i) state_d = MaintFlushIssue;
        else if (offb_start_i) state_d = MaintOffbStart;
      end

      // Look the way up until the eviction buffer takes it
      MaintFlushIssue: if (maint_ready_i) state_d = MaintFlushWait;
      MaintFlushWait: begin
        if (maint_done_valid_i) begin
          if (maint_done_i.full) begin
            state_d = MaintFlushIssue;
          end else if (maint_done_i.evicted) begin
            state_d = MaintFlushTaken;
            evict_wait_d = ~evict_valid_i;
          end else begin
            state_d = MaintIdle;
            flush_end_o = 1'b1;
          end
        end
      end

      // The flush's own entry is the only one that was free at the result
      // and is valid now, because S4 moves at most one victim a cycle and the
      // entry shows in the valid vector one cycle after it is taken.
      MaintFlushTaken: begin
        state_d = MaintFlushEvict;
        trk_wait_d = '0;
      end
      MaintFlushEvict: begin
        if (wait_empty) begin
          state_d = MaintIdle;
          flush_end_o = 1'b1;
        end
      end

      // Wait for every tracker active when reads were first refused
      MaintOffbStart: begin
        state_d = MaintOffbDrain;
        trk_wait_d = trk_busy_d;
        evict_wait_d = '0;
      end
      MaintOffbDrain: if (wait_empty && ing_offb_clear_i) state_d = MaintOffbSweep;

      // Sweep, then wait for everything active at its end
      MaintOffbSweep: begin
        if (sweep_end) begin
          state_d = MaintOffbQuiet;
          trk_wait_d = trk_busy_d;
          evict_wait_d = evict_valid_i;
        end
      end
      MaintOffbQuiet: if (wait_empty) state_d = MaintOffbClear;

      // Snoops sent up to the clear are the last ones the agent gets.
      MaintOffbClear: begin
        state_d = MaintOffbSnoop;
        offb_deactivate_o = 1'b1;
        trk_wait_d = snp_exp_trk_i;
        evict_wait_d = snp_exp_evict_i;
      end
      MaintOffbSnoop: begin
        trk_wait_d   = trk_wait_q & snp_exp_trk_i;
        evict_wait_d = evict_wait_q & snp_exp_evict_i;
        if (wait_empty) begin
          state_d = MaintIdle;
          offb_end_o = 1'b1;
        end
      end

      default: state_d = MaintIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= MaintIdle;
      trk_wait_q   <= '0;
      evict_wait_q <= '0;
    end else begin
      state_q      <= state_d;
      trk_wait_q   <= trk_wait_d;
      evict_wait_q <= evict_wait_d;
    end
  end

  // ------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------

  always_comb begin
    maint_op_o = '0;
    if (state_q == MaintFlushIssue) begin
      maint_valid_o  = 1'b1;
      maint_op_o.op  = MaintFlushWay;
      maint_op_o.set = flush_set_i;
      maint_op_o.way = flush_way_i;
    end else begin
      maint_valid_o = offer_valid_q && state_q == MaintOffbSweep;
      maint_op_o.op = MaintSweepAgent;
      maint_op_o.set = offer_set_q;
      maint_op_o.agent = offb_agent_i;
    end
  end

  always_comb begin
    unique case (state_q)
      MaintOffbStart, MaintOffbDrain: offb_step_o = 3'd1;
      MaintOffbSweep: offb_step_o = 3'd2;
      MaintOffbQuiet: offb_step_o = 3'd3;
      MaintOffbClear, MaintOffbSnoop: offb_step_o = 3'd4;
      default: offb_step_o = 3'd0;
    endcase
  end

  assign flush_busy_o = state_q == MaintFlushIssue || state_q == MaintFlushWait ||
      state_q == MaintFlushTaken || state_q == MaintFlushEvict;
  assign offb_busy_o = offb_step_o != 3'd0;
  assign ing_offb_valid_o = offb_busy_o;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `SHN_ASSERT(start_when_idle_a, (flush_start_i || offb_start_i) |-> state_q == MaintIdle)
  `SHN_ASSERT(one_start_a, !(flush_start_i && offb_start_i))
  `SHN_ASSERT(
      done_expected_a,
      maint_done_valid_i |-> state_q == MaintFlushWait || (state_q == MaintOffbSweep && !flight_empty))
  `SHN_ASSERT(done_one_kind_a, maint_done_valid_i |-> !(maint_done_i.full && maint_done_i.evicted))
  `SHN_ASSERT(sweep_bound_a,
              int'(flight_count) + int'(redo_count) + int'(offer_valid_q) <= SweepDepth)
  `SHN_ASSERT(evicted_shown_a, maint_done_valid_i && maint_done_i.evicted |=> evict_valid_i != '0)
  `SHN_ASSERT(flush_one_entry_a, state_q == MaintFlushTaken |-> $onehot(evict_wait_d))
  `SHN_ASSERT(alloc_free_a, alloc_valid_i |-> !trk_busy_q[alloc_trk_i] || trk_release[alloc_trk_i])

  for (genvar r = 0; r < NumRelease; r++) begin : gen_release_check
    `SHN_ASSERT(release_busy_a, release_valid_i[r] |-> trk_busy_q[release_trk_i[r]])
  end

  `SHN_ASSERT_STABLE(maint_op_stable_a, maint_valid_o, maint_ready_i, maint_op_o)
  `SHN_ASSERT_KNOWN(maint_valid_known_a, maint_valid_o)
  `SHN_ASSERT_KNOWN(progress_known_a, {flush_end_o, offb_end_o, offb_deactivate_o})

endmodule
