// Random run of the snoop harness
module tb_shn_comp_snoop
  import shn_pkg::*;
  import shn_cfg_pkg::*;
;

  localparam int Cycles = 20000;
  localparam int Report = 5000;

  logic clk;
  logic rst_n;
  logic [2:0] job_try;
  logic [2:0][2:0] job_entry;
  snp_job_t [2:0] job;
  logic snp_credit_go;
  logic [SnpRspPorts-1:0] answer_go;
  logic [SnpRspPorts-1:0] answer_agent;
  logic [SnpRspPorts-1:0][2:0] answer_entry;
  logic [SnpRspPorts-1:0] answer_flag;
  cstate_e [SnpRspPorts-1:0] answer_state;
  rsp_flit_t [RspInLanes-1:0] rsp_other;
  dat_flit_t dat_other;
  logic init_busy;
  agent_mask_t active;
  logic alloc_valid;
  trk_t alloc_trk;
  node_t alloc_src;
  logic [NumTrk-1:0] ack_exp;
  logic [NumTrk-1:0] wdata_exp;
  logic [NumTrk-1:0] opnd_exp;

  shn_comp_snoop u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_try_i      (job_try),
      .job_entry_i    (job_entry),
      .job_i          (job),
      .snp_credit_go_i(snp_credit_go),
      .answer_go_i    (answer_go),
      .answer_agent_i (answer_agent),
      .answer_entry_i (answer_entry),
      .answer_flag_i  (answer_flag),
      .answer_state_i (answer_state),
      .rsp_other_i    (rsp_other),
      .dat_other_i    (dat_other),
      .init_busy_i    (init_busy),
      .active_i       (active),
      .alloc_valid_i  (alloc_valid),
      .alloc_trk_i    (alloc_trk),
      .alloc_src_i    (alloc_src),
      .ack_exp_i      (ack_exp),
      .wdata_exp_i    (wdata_exp),
      .opnd_exp_i     (opnd_exp)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Pick a free value for every choice
  task automatic randomize_choices();
    for (int s = 0; s < 3; s++) begin
      job_try[s] = ($urandom % 4) == 0;
      job_entry[s] = 3'($urandom % 7);
      job[s] = {$urandom, $urandom, $urandom};
    end
    snp_credit_go = ($urandom % 3) != 0;
    for (int c = 0; c < SnpRspPorts; c++) begin
      answer_go[c] = ($urandom % 3) == 0;
      answer_agent[c] = 1'($urandom);
      answer_entry[c] = 3'($urandom % 7);
      answer_flag[c] = 1'($urandom);
      answer_state[c] = cstate_e'($urandom % 5);
    end
    for (int lane = 0; lane < RspInLanes; lane++) begin
      rsp_other[lane] = {$urandom, $urandom};
      if (($urandom % 4) != 0) rsp_other[lane].op = rsp_op_e'(3'($urandom % 8));
      else rsp_other[lane].op = RspSnpResp;
    end
    dat_other = '0;
    dat_other.hdr = {$urandom, $urandom};
    dat_other.be = {2{$urandom}};
    init_busy = ($urandom % 8) == 0;
    active = ($urandom % 16) == 0 ? agent_mask_t'($urandom) : '1;
    alloc_valid = 1'($urandom);
    alloc_trk = trk_t'($urandom);
    alloc_src = node_t'($urandom % 3);
    ack_exp = NumTrk'($urandom);
    wdata_exp = NumTrk'($urandom);
    opnd_exp = NumTrk'($urandom);
  endtask

  int snoops;
  int answers;
  int dones;
  int seed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoops  <= 0;
      answers <= 0;
      dones   <= 0;
    end else begin
      snoops  <= snoops + int'(u_harness.snp_valid);
      answers <= answers + $countones(u_harness.snp_rsp_valid);
      dones   <= dones + int'(u_harness.done_valid);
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
        $display("cycle %0d: %0d snoops, %0d answers, %0d jobs done", cycle, snoops, answers,
                 dones);
      end
    end

    // Require traffic, so the checks above had work to do
    $display("done: %0d snoops, %0d answers, %0d jobs done", snoops, answers, dones);
    if (snoops < 100 || answers < 100 || dones < 100) begin
      $display("TEST FAILED: too little traffic");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
