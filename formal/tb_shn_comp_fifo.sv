// Random run of the FIFO refinement harness
module tb_shn_comp_fifo
  import shn_pkg::*;
  import shn_cfg_pkg::*;
;

  localparam int Cycles = 20000;
  localparam int Report = 5000;

  logic clk;
  logic rst_n;
  logic job_push;
  snp_job_t job_data;
  logic job_pop;
  logic rsp_push;
  rsp_flit_t rsp_data;
  logic rsp_pop;
  logic dat_push;
  dat_flit_t dat_data;
  logic dat_pop;

  shn_comp_fifo u_harness (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .job_push_i(job_push),
      .job_data_i(job_data),
      .job_pop_i (job_pop),
      .rsp_push_i(rsp_push),
      .rsp_data_i(rsp_data),
      .rsp_pop_i (rsp_pop),
      .dat_push_i(dat_push),
      .dat_data_i(dat_data),
      .dat_pop_i (dat_pop)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Fill a wide value with random words
  function automatic logic [1023:0] random_bits();
    logic [1023:0] value;
    for (int i = 0; i < 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  // Pick a free value for every choice
  task automatic randomize_choices();
    job_push = 1'($urandom);
    job_data = snp_job_t'(random_bits());
    job_pop  = 1'($urandom);
    rsp_push = 1'($urandom);
    rsp_data = rsp_flit_t'(random_bits());
    rsp_pop  = 1'($urandom);
    dat_push = 1'($urandom);
    dat_data = dat_flit_t'(random_bits());
    dat_pop  = 1'($urandom);
  endtask

  int pops;
  int seed;

  // Count the heads that left a FIFO and were compared on the way
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pops <= 0;
    end else begin
      pops <= pops + int'(u_harness.u_job.pop) + int'(u_harness.u_rsp.pop) +
          int'(u_harness.u_dat.pop);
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
      if (cycle % Report == 0) $display("cycle %0d: %0d heads compared", cycle, pops);
    end

    // Require traffic, so the checks above had work to do
    $display("done: %0d heads compared", pops);
    if (pops < 100) begin
      $display("TEST FAILED: too little traffic");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
