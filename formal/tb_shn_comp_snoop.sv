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
  logic rsp_go;
  logic rsp_agent;
  logic [2:0] rsp_entry;
  logic rsp_fwd;
  cstate_e rsp_state;
  logic dat_go;
  logic dat_agent;
  logic [2:0] dat_entry;
  logic dat_dirty;
  cstate_e dat_state;
  rsp_flit_t rsp_other;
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
      .rsp_go_i       (rsp_go),
      .rsp_agent_i    (rsp_agent),
      .rsp_entry_i    (rsp_entry),
      .rsp_fwd_i      (rsp_fwd),
      .rsp_state_i    (rsp_state),
      .dat_go_i       (dat_go),
      .dat_agent_i    (dat_agent),
      .dat_entry_i    (dat_entry),
      .dat_dirty_i    (dat_dirty),
      .dat_state_i    (dat_state),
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
    rsp_go = ($urandom % 2) == 0;
    rsp_agent = 1'($urandom);
    rsp_entry = 3'($urandom % 7);
    rsp_fwd = 1'($urandom);
    rsp_state = cstate_e'($urandom % 5);
    dat_go = ($urandom % 3) == 0;
    dat_agent = 1'($urandom);
    dat_entry = 3'($urandom % 7);
    dat_dirty = 1'($urandom);
    dat_state = cstate_e'($urandom % 5);
    rsp_other = {$urandom, $urandom};
    if (($urandom % 4) != 0) rsp_other.op = rsp_op_e'(3'($urandom % 8));
    else rsp_other.op = RspSnpResp;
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
    if (rst_n) begin
      snoops  <= snoops + int'(u_harness.snp_valid);
      answers <= answers + int'(u_harness.snp_rsp_valid);
      dones   <= dones + int'(u_harness.done_valid);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    snoops  = 0;
    answers = 0;
    dones   = 0;
    rst_n   = 1'b0;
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
