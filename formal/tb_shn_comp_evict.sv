// Random run of the eviction engine harness
module tb_shn_comp_evict
  import shn_pkg::*;
  import shn_cfg_pkg::*;
;

  localparam int Cycles = 20000;
  localparam int Report = 5000;

  logic clk;
  logic rst_n;
  logic victim_valid;
  sf_victim_t victim;
  logic wake_valid;
  evict_t wake_idx;
  logic job_ready;
  logic done_go;
  logic [2:0] done_entry;
  snp_done_t done;
  logic wr_ready;
  logic wr_posted_valid;
  slot_t wr_posted;

  shn_comp_evict u_harness (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .victim_valid_i   (victim_valid),
      .victim_i         (victim),
      .wake_valid_i     (wake_valid),
      .wake_idx_i       (wake_idx),
      .job_ready_i      (job_ready),
      .done_go_i        (done_go),
      .done_entry_i     (done_entry),
      .done_i           (done),
      .wr_ready_i       (wr_ready),
      .wr_posted_valid_i(wr_posted_valid),
      .wr_posted_i      (wr_posted)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Pick a free value for every choice, keeping the neighbours' own rules
  task automatic randomize_choices();
    victim_valid = ($urandom % 3) == 0 && u_harness.free;
    victim = {$urandom, $urandom};
    victim.state = sf_state_e'(1 + $urandom % 3);
    wake_valid = ($urandom % 2) == 0;
    wake_idx = evict_t'($urandom);
    wake_valid = wake_valid && u_harness.u_evict.valid_q[wake_idx] &&
        !u_harness.u_evict.head_q[wake_idx];
    job_ready = ($urandom % 2) == 0;
    done_go = ($urandom % 3) == 0;
    done_entry = 3'($urandom % 7);
    done = snp_done_t'($urandom);
    wr_ready = ($urandom % 2) == 0;
    wr_posted = slot_t'(NumTrk + $urandom % NumEvict);
    wr_posted_valid = ($urandom % 2) == 0 && u_harness.u_evict.valid_q[wr_posted - NumTrk] &&
        u_harness.u_evict.wr_sent_q[wr_posted - NumTrk] && !u_harness.u_evict.posted_q[wr_posted - NumTrk];
  endtask

  int jobs;
  int dones;
  int victims;
  int seed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs <= 0;
      dones <= 0;
      victims <= 0;
    end else begin
      jobs <= jobs + int'(u_harness.job_valid && job_ready);
      dones <= dones + int'(u_harness.done_valid && u_harness.done_evict);
      victims <= victims + int'(victim_valid);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    randomize_choices();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Run with fresh choices every cycle
    for (int cycle = 1; cycle <= Cycles; cycle++) begin
      @(negedge clk);
      randomize_choices();
      if (cycle % Report == 0) begin
        $display("cycle %0d: %0d victims, %0d jobs taken, %0d jobs done", cycle, victims, jobs,
                 dones);
      end
    end

    // Require traffic, so the checks above had work to do
    $display("done: %0d victims, %0d jobs taken, %0d jobs done", victims, jobs, dones);
    if (victims < 100 || jobs < 100 || dones < 100) begin
      $display("TEST FAILED: too little traffic");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
