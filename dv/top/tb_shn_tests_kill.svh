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

localparam int RegId = 'h000;
localparam int RegConfig = 'h004;
localparam int RegErrLogCode = 'h030;
localparam int RegErrCount = 'h040;

// APB read that reports PSLVERR instead of failing on it
task automatic apb_read_err(int slice, int offset, output logic [31:0] data, output logic err);
  @(posedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= 15'((slice << 12) | offset);
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  while (!pready) @(posedge clk);
  data = prdata;
  err = pslverr;
  psel <= 1'b0;
  penable <= 1'b0;
endtask

task automatic expect_reg(int slice, int offset, logic [31:0] want, string what);
  logic [31:0] data;
  apb_read(slice, offset, data);
  if (data !== want)
    fail($sformatf("slice %0d %s reads 0x%08h, expected 0x%08h", slice, what, data, want));
endtask

task automatic test_apb_regs();
  logic [31:0] config_word;
  logic [63:0] active;
  logic [31:0] data;
  logic err;
  bit large_build;

  // Expected values from the register tables of the two product builds
  large_build = (BuildName == "large");
  config_word = large_build ? 32'h000d_8040 : 32'h100a_3008;
  config_word[27:24] = 4'(Slices);
  active = large_build ? '1 : 64'hff;

  // Check every register after reset
  for (int s = 0; s < Slices; s++) begin
    note($sformatf("apb_regs: reset values of slice %0d", s));
    expect_reg(s, RegId, {16'h5348, 8'h01, 8'(s)}, "SHN_ID");
    expect_reg(s, RegConfig, config_word, "SHN_CONFIG");
    expect_reg(s, RegStatus, '0, "SHN_STATUS");
    expect_reg(s, RegActiveLo, active[31:0], "SHN_ACTIVE_LO");
    expect_reg(s, RegActiveHi, active[63:32], "SHN_ACTIVE_HI");
    expect_reg(s, RegIrqStatus, '0, "SHN_IRQ_STATUS");
    expect_reg(s, RegIrqEnable, 32'h3fc, "SHN_IRQ_ENABLE");
    expect_reg(s, RegErrLogCode, '0, "SHN_ERR_LOG_CODE");
    for (int code = 1; code <= 9; code++)
      expect_reg(s, RegErrCount + 4 * code, '0, $sformatf("SHN_ERR_COUNT(%0d)", code));
    expect_reg(s, 'h00c, '0, "unlisted offset 0x00c");
    expect_reg(s, 'hffc, '0, "unlisted offset 0xffc");
  end

  // Write read-only, reserved and absent bits
  for (int s = 0; s < Slices; s++) begin
    note($sformatf("apb_regs: writes to fixed bits of slice %0d", s));
    apb_write(s, RegId, '0);
    apb_write(s, RegConfig, '0);
    apb_write(s, 'h00c, '1);
    expect_reg(s, RegId, {16'h5348, 8'h01, 8'(s)}, "SHN_ID after a write");
    expect_reg(s, RegConfig, config_word, "SHN_CONFIG after a write");
    expect_reg(s, 'h00c, '0, "unlisted offset 0x00c after a write");
    apb_write(s, RegIrqEnable, '1);
    expect_reg(s, RegIrqEnable, 32'hffe, "SHN_IRQ_ENABLE with every bit written");
    apb_write(s, RegIrqEnable, 32'h3fc);
    apb_write(s, RegActiveHi, '1);
    apb_write(s, RegActiveLo, '1);
    expect_reg(s, RegActiveLo, active[31:0], "SHN_ACTIVE_LO with every bit written");
    expect_reg(s, RegActiveHi, active[63:32], "SHN_ACTIVE_HI with every bit written");
  end

  // Access slices that are not built
  for (int s = Slices; s < 8; s++) begin
    apb_read_err(s, RegId, data, err);
    if (!err || data != '0)
      fail($sformatf("read of absent slice %0d: PSLVERR %0d, data 0x%08h", s, err, data));
    apb_write_expect(s, RegActiveLo, '0, 1'b1);
  end
  note($sformatf("apb_regs: slices %0d to 7 answer with PSLVERR", Slices));

  // Run traffic to show that the active mask still holds every agent
  request(0, ReqReadShared, lines0[0]);
  request(1, ReqReadUnique, lines1[0]);
endtask

localparam int RegErrLogInfoLo = 'h034;

task automatic test_err_events();
  line_t a;
  dat_flit_t d;
  sf_set_t word;
  logic [31:0] code;
  logic [31:0] info;
  a = lines0[2];
  apb_write(0, RegErrLogCode, '0);

  // Send WriteData that names an idle tracker
  note("err_events: WriteData to an idle tracker");
  d = '0;
  d.hdr.op = DatWriteData;
  d.hdr.src = env.ag[1].node();
  d.hdr.tgt = home_node(0);
  d.hdr.txn = 8'd7;
  d.be = '1;
  env.send_dat(0, d);
  wait_quiet(3000);
  expect_err_exact(8, 1);
  apb_read(0, RegErrLogCode, code);
  apb_read(0, RegErrLogInfoLo, info);
  if (!code[31] || code[3:0] != 4'd8 || info[7:0] != 8'd7 ||
      info[15:8] != 8'(env.ag[1].node()) || !info[19])
    fail($sformatf("unexpected DAT logged as code 0x%08h info 0x%08h", code, info));
  expect_irq(8);
  request(1, ReqReadShared, a);

  // Flip two bits of the LRU field of a set in use
  note("err_events: double-bit error in the LRU field");
  apb_write(0, RegErrLogCode, '0);
  word = sf_read(0, set_of(a));
  word.lru[7] ^= 1'b1;
  word.lru[2] ^= 1'b1;
  sf_write(0, set_of(a), word);
  request(2, ReqReadShared, a);
  wait_cycles(20);
  expect_err_exact(2, 1);
  apb_read(0, RegErrLogCode, code);
  apb_read(0, RegErrLogInfoLo, info);
  if (code[3:0] != 4'd2 || info[7:0] != 8'hff || info[31:8] != 24'(set_of(a)))
    fail($sformatf("LRU double-bit error logged as code %0d way 0x%0h set %0d", code[3:0],
                   info[7:0], info[31:8]));
  expect_irq(2);
endtask

task automatic test_fwd_miss_burst();
  line_t lines[$];
  int count;
  int agents;
  int reader;

  // Give each line an owner in E, which then drops it silently
  count = 24;
  agents = (NumCaching > 8) ? 8 : NumCaching;
  pick_lines(0, count, 8192, lines);
  note($sformatf("fwd_miss_burst: %0d lines owned in E and dropped", count));
  foreach (lines[i]) void'(env.ag[i % agents].issue(ReqReadShared, lines[i]));
  wait_quiet(20000);
  foreach (lines[i]) drop(i % agents, lines[i]);

  // Read every line from another agent while AR is held low
  note("fwd_miss_burst: every line read by another agent with AR held low");
  env.cfg.ar_ready_pct = 0;
  foreach (lines[i]) void'(env.ag[(i + 1) % agents].issue(ReqReadShared, lines[i]));
  wait_cycles(600);

  // Let memory run and check that every read completes
  env.cfg.ar_ready_pct = 100;
  wait_quiet(20000);
  foreach (lines[i]) begin
    reader = (i + 1) % agents;
    if (!env.ag[reader].cache.exists(lines[i]))
      fail($sformatf("agent %0d did not get %s", reader, hex_line(lines[i])));
  end
  note($sformatf("fwd_miss_burst: %0d reads served from memory after forwarding snoops", count));
endtask

task automatic expect_log(int code, line_t line);
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  apb_read(0, RegErrLogCode, value);
  apb_read(0, RegErrLogInfoLo, low);
  apb_read(0, RegErrLogInfoLo + 4, high);
  if (!value[31] || value[3:0] != 4'(code) || {high[15:0], low} != {line, 6'b0})
    fail($sformatf("error log holds code %0d valid %0d info 0x%0h, expected code %0d for %s",
                   value[3:0], value[31], {high[15:0], low}, code, hex_line(line)));
  apb_write(0, RegErrLogCode, '0);
endtask

task automatic test_axi_err_paths();
  line_t a;
  line_t b;
  a = lines0[4];
  b = lines0[5];
  apb_write(0, RegErrLogCode, '0);

  // Fail the memory read that follows a forwarding snoop answered without data
  note("axi_err_paths: read error after a forwarding snoop finds the owner without the line");
  request(0, ReqReadShared, a);
  drop(0, a);
  env.mem[0].err_lines[a] = 1;
  request(1, ReqReadShared, a);
  env.mem[0].err_lines.delete(a);
  if (!env.ag[1].cache.exists(a)) fail("line not granted after a read error");
  expect_err_exact(3, 1);
  expect_log(3, a);
  expect_irq(3);

  // Fail the write of an I/O WriteFull
  note("axi_err_paths: write error on an I/O WriteFull");
  env.mem[0].berr_lines[b] = 1;
  void'(env.io.write(ReqWriteFull, b, init_data(b) ^ '1, '1, 0));
  wait_quiet(5000);
  env.mem[0].berr_lines.delete(b);
  expect_err_exact(4, 1);
  expect_log(4, b);
  expect_irq(4);
  request(2, ReqReadShared, b);
endtask

task automatic test_snp_data_unexpected();
  line_t a;
  dat_flit_t d;
  a = lines0[6];
  apb_write(0, RegErrLogCode, '0);

  // Start a read miss that waits long for memory
  note("snp_data_unexpected: SnpRespData to every tracker while a read miss waits for memory");
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 400;
  void'(env.ag[0].issue(ReqReadShared, a));
  wait_cycles(40);

  // Name every tracker of slice 0 in a SnpRespData that nothing expects
  for (int t = 0; t < NumTrk; t++) begin
    d = '0;
    d.hdr.op = DatSnpRespData;
    d.hdr.src = env.ag[1].node();
    d.hdr.tgt = home_node(0);
    d.hdr.txn = txn_t'(t);
    d.hdr.state = CsI;
    d.hdr.dirty = 1'b1;
    d.be = '1;
    d.data = ~init_data(a);
    env.ref_model.snp_data_unexpected++;
    env.send_dat(0, d);
  end
  wait_quiet(5000);
  env.cfg.mem_fixed = 0;

  // Check that every flit was dropped and the read got memory data
  expect_err_exact(8, NumTrk);
  if (!env.ag[0].cache.exists(a)) fail("the read miss did not complete");
  else if (env.ag[0].cache[a].data != init_data(a))
    fail("the read miss returned data from a dropped SnpRespData");
  request(2, ReqReadShared, a);
endtask

task automatic run_kill_tests(string name, output bit found);
  found = 1;
  case (name)
    "rsp_round_robin": test_rsp_round_robin();
    "apb_regs": test_apb_regs();
    "err_events": test_err_events();
    "fwd_miss_burst": test_fwd_miss_burst();
    "axi_err_paths": test_axi_err_paths();
    "snp_data_unexpected": test_snp_data_unexpected();
    default: found = 0;
  endcase
endtask
