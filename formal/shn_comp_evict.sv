// Eviction engine job harness
module shn_comp_evict
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // filter pipeline and hazard unit choices
    input logic       victim_valid_i,
    input sf_victim_t victim_i,
    input logic       wake_valid_i,
    input evict_t     wake_idx_i,

    // snoop unit choices
    input logic            job_ready_i,
    input logic            done_go_i,
    input logic      [2:0] done_entry_i,
    input snp_done_t       done_i,

    // AXI master choices
    input logic  wr_ready_i,
    input logic  wr_posted_valid_i,
    input slot_t wr_posted_i
);

  localparam int NumEntries = NumTrk + NumEvict;

  // ------------------------------------------------------------------
  // Unit under proof
  // ------------------------------------------------------------------

  logic free;
  logic [NumEvict-1:0] valid;
  logic ins_valid;
  evict_t ins_idx;
  line_t ins_addr;
  logic release_valid;
  evict_t release_idx;
  logic job_valid;
  snp_job_t job;
  logic done_valid;
  snp_done_t done;
  logic buf_clr_valid;
  slot_t buf_clr_slot;
  logic wr_valid;
  wr_req_t wr;
  line_t [NumEvict-1:0] addr;
  logic unused_outputs;

  shn_sf_evict u_evict (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .victim_valid_i   (victim_valid_i),
      .victim_i         (victim_i),
      .free_o           (free),
      .valid_o          (valid),
      .ins_valid_o      (ins_valid),
      .ins_idx_o        (ins_idx),
      .ins_addr_o       (ins_addr),
      .addr_o           (addr),
      .wake_valid_i     (wake_valid_i),
      .wake_idx_i       (wake_idx_i),
      .release_valid_o  (release_valid),
      .release_idx_o    (release_idx),
      .job_valid_o      (job_valid),
      .job_o            (job),
      .job_ready_i      (job_ready_i),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .buf_clr_valid_o  (buf_clr_valid),
      .buf_clr_slot_o   (buf_clr_slot),
      .wr_valid_o       (wr_valid),
      .wr_o             (wr),
      .wr_ready_i       (wr_ready_i),
      .wr_posted_valid_i(wr_posted_valid_i),
      .wr_posted_i      (wr_posted_i)
  );

  assign unused_outputs = ^{free, valid, ins_valid, ins_idx, ins_addr, addr, release_valid, release_idx,
                            buf_clr_valid, buf_clr_slot, wr_valid, wr};

  // ------------------------------------------------------------------
  // Snoop unit
  // ------------------------------------------------------------------

  // Report completion only for an open job of an eviction entry, which the
  // snoop harness proves, and for any tracker
  logic [NumEvict-1:0] open_q;
  logic done_evict;
  evict_t done_idx;

  assign done_evict = int'(done_entry_i) >= NumTrk && int'(done_entry_i) < NumEntries;
  assign done_idx   = evict_t'(int'(done_entry_i) - NumTrk);

  always_comb begin
    done = done_i;
    if (done_evict) done.htxn = evict_htxn(done_idx);
    else done.htxn = trk_htxn(trk_t'(done_entry_i));
    done_valid = done_go_i && int'(done_entry_i) < NumEntries && (!done_evict || open_q[done_idx]);
  end

  // Note which entries have had a job, to show that an entry is reused
  logic [NumEvict-1:0] taken_q;
  logic reused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      taken_q  <= '0;
      reused_q <= 1'b0;
    end else begin
      for (int i = 0; i < NumEvict; i++) begin
        if (done_valid && done_evict && int'(done_idx) == i) open_q[i] <= 1'b0;
        if (job_valid && job_ready_i && job.htxn == evict_htxn(evict_t'(i))) begin
          open_q[i]  <= 1'b1;
          taken_q[i] <= 1'b1;
          if (taken_q[i]) reused_q <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------

  logic job_bad;
  logic inv_bad;

  // Offer a job only for an eviction entry whose last job has completed
  assign job_bad = job_valid && (!job.htxn[HtxnW-1] || job.htxn != evict_htxn(
      evict_t'(job.htxn[EvictW-1:0])
  ) || open_q[evict_t'(job.htxn[EvictW-1:0])]);

  // Tie open jobs to the entries that sent a job and wait for its end
  always_comb begin
    inv_bad = 1'b0;
    for (int i = 0; i < NumEvict; i++) begin
      if (open_q[i] != (u_evict.valid_q[i] && u_evict.job_sent_q[i] && !u_evict.done_q[i])) begin
        inv_bad = 1'b1;
      end
      if (u_evict.done_q[i] && !u_evict.job_sent_q[i]) inv_bad = 1'b1;
    end
  end

`ifdef FORMAL
  // Start in reset for one cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  always_comb begin
    if (!init_q) begin
      p_evict_job : assert (!job_bad);
      p_evict_inv : assert (!inv_bad);
      c_evict_again : cover (reused_q);
    end
  end
`endif

`ifndef SYNTHESIS
  a_evict_job_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid |-> !job_bad)
  else $error("%m: a job was offered for an eviction entry whose last job is open");

  a_evict_invariant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inv_bad)
  else $error("%m: the open jobs differ from the entries that wait for an end");
`endif

endmodule
