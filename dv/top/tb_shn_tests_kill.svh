// Top-level tests for surviving mutants

// outbound RSP flits of slice 0 seen while watched
bit rsp_watch = 1'b0;
rsp_op_e rsp_order[$];

always @(posedge clk) begin
  if (rsp_watch && rst_n && rspo_valid[0]) rsp_order.push_back(rspo_flit[0].op);
end

// hold or return the outbound credits of one channel of one slice
function automatic void hold_credits(int s, int c, bit hold);
  env.cfg.credit_bp = 1;
  for (int x = 0; x < Slices; x++) begin
    for (int y = 0; y < 3; y++) begin
      env.bp_until[x][y] = 64'h7fff_ffff_ffff;
      if (x == s && y == c) env.withhold[x][y] = hold;
    end
  end
endfunction

task automatic test_rsp_round_robin();
  line_t lines[$];
  int agents;
  int per_agent;
  int release_at;
  int first_ingress;
  int ingress;
  int comps;

  // Fill the caches with clean lines of slice 0
  agents = (NumCaching > 8) ? 8 : NumCaching;
  per_agent = (NumTrk + 16 + agents - 1) / agents;
  pick_lines(0, agents * per_agent, 4096, lines);
  note($sformatf("rsp_round_robin: %0d agents read %0d lines each", agents, per_agent));
  for (int a = 0; a < agents; a++) begin
    for (int i = 0; i < per_agent; i++) void'(env.ag[a].issue(ReqReadShared, lines[a*per_agent+i]));
    wait_quiet(20000);
  end

  // Queue more Evicts than trackers behind a closed RSP channel
  rsp_order.delete();
  rsp_watch = 1'b1;
  hold_credits(0, ChRsp, 1);
  wait_cycles(50);
  note("rsp_round_robin: outbound RSP credits held, every line evicted");
  for (int a = 0; a < agents; a++)
    for (int i = 0; i < per_agent; i++) void'(env.ag[a].issue(ReqEvict, lines[a*per_agent+i]));
  wait_cycles(1000);

  // Return one credit every eight cycles, so that both sides wait at every credit
  release_at = rsp_order.size();
  for (int i = 0; i < 16; i++) begin
    hold_credits(0, ChRsp, 0);
    wait_cycles(1);
    hold_credits(0, ChRsp, 1);
    wait_cycles(7);
  end
  hold_credits(0, ChRsp, 0);
  wait_quiet(40000);
  rsp_watch = 1'b0;

  // Check that ingress got every other flit while credits were scarce
  first_ingress = -1;
  ingress = 0;
  comps = 0;
  foreach (rsp_order[i]) begin
    if (rsp_order[i] == RspComp) comps++;
    if (i < release_at || !(rsp_order[i] inside {RspRetryAck, RspCreditGrant})) continue;
    if (first_ingress < 0) first_ingress = i - release_at;
    if (i < release_at + 12) ingress++;
  end
  note($sformatf(
       "rsp_round_robin: %0d RSP flits before the release and %0d after, first from ingress at %0d",
       release_at, rsp_order.size() - release_at, first_ingress));
  for (int i = release_at; i < release_at + 12 && i < rsp_order.size(); i++)
    note($sformatf("rsp_round_robin: flit %0d after the release is %s", i - release_at,
                   rsp_order[i].name()));
  if (env.retry_seen == 0) fail("no request was retried");
  else if (first_ingress < 0 || first_ingress > 1 || ingress < 5)
    fail($sformatf("ingress sent %0d of the first 12 flits after the release, expected round-robin",
                   ingress));
  if (comps != agents * per_agent)
    fail($sformatf("%0d Evicts got %0d Comp", agents * per_agent, comps));
  env.cfg.credit_bp = 0;
endtask

task automatic run_kill_tests(string name, output bit found);
  found = 1;
  case (name)
    "rsp_round_robin": test_rsp_round_robin();
    default: found = 0;
  endcase
endtask
