// Link rate tests

// ------------------------------------------------------------------
// Port counters of slice 0
// ------------------------------------------------------------------

bit link_count_on = 1'b0;
longint link_cycles = 0;
longint link_req_flits = 0;
longint link_dat_flits = 0;
longint link_dat_first = -1;
longint link_dat_last = -1;
longint link_snp_data = 0;

function automatic void link_counts_clear();
  link_cycles = 0;
  link_req_flits = 0;
  link_dat_flits = 0;
  link_dat_first = -1;
  link_dat_last = -1;
  link_snp_data = 0;
endfunction

// sample the inputs that the home takes at this edge
always @(posedge clk) begin
  if (link_count_on) begin
    if (req_valid[0]) link_req_flits++;
    if (dat_valid[0]) begin
      link_dat_flits++;
      if (link_dat_first < 0) link_dat_first = link_cycles;
      link_dat_last = link_cycles;
      if (dat_flit[0].hdr.op == DatSnpRespData) link_snp_data++;
    end
    link_cycles++;
  end
end

// ------------------------------------------------------------------
// REQ at one flit a cycle
// ------------------------------------------------------------------

bit link_feed_on = 1'b0;
longint link_feed_dry = 0;

// Keep four ReadOnce queued at the I/O agent, each to a new line of slice 0 and in the next
// class, so that a flit is ready to enter the fabric in every cycle.
task automatic link_feed();
  line_t line;
  int issued;
  line = line_t'(42'h0030_0000);
  issued = 0;
  while (link_feed_on) begin
    @(posedge clk);
    if (link_count_on && env.req_q[0].size() == 0) link_feed_dry++;
    while (env.req_q[0].size() < 4 && env.io.reqs.size() < 200) begin
      line = env.next_line(0, line);
      if (env.io.issue(ReqReadOnce, line, qos_t'(issued % NumQos)) < 0) break;
      line++;
      issued++;
    end
  end
endtask

task automatic test_link_req_rate();
  int window;
  int retries;
  real rate;
  window = 4000;
  note("link_req_rate: the I/O agent keeps a ReadOnce ready for slice 0 in every cycle");

  // Answer reads after 20 cycles, because at 80 a REQ flit a cycle would need more trackers
  // than the small build has and the test would then measure the retries.
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 20;
  retries = env.retry_seen;
  link_feed_dry = 0;
  link_feed_on = 1;
  fork
    link_feed();
  join_none

  // measure after the warm-up
  wait_cycles(500);
  link_counts_clear();
  link_count_on = 1;
  wait_cycles(window);
  link_count_on = 0;
  link_feed_on = 0;

  rate = real'(link_req_flits) / real'(link_cycles);
  note($sformatf(
       "link_req_rate: %0d REQ flits in %0d cycles at slice 0, %0.3f flits a cycle, %0d RetryAck",
       link_req_flits,
       link_cycles,
       rate,
       env.retry_seen - retries
       ));
  measure("REQ link use at slice 0", 100.0 * rate, 99.0, 1, "%");
  if (link_feed_dry > 0)
    fail($sformatf("link_req_rate: the I/O agent had no request ready in %0d cycles", link_feed_dry));
  if (env.retry_seen != retries)
    fail("link_req_rate: requests were retried, so the rate does not measure the link alone");
endtask

// ------------------------------------------------------------------
// DAT at one flit a cycle
// ------------------------------------------------------------------

task automatic test_link_dat_burst();
  int count;
  int n;
  line_t line;
  line_t lines[$];
  data_t data[$];
  real rate;
  count = (BuildName == "large") ? 60 : 40;
  note($sformatf("link_dat_burst: %0d WriteFull from agents 0 to 7 to lines nobody holds", count));

  // queue every WriteData at its agent
  env.dat_allow[0] = 0;
  line = line_t'(42'h0050_0000);
  for (int i = 0; i < count; i++) begin
    line = env.next_line(0, line);
    lines.push_back(line);
    data.push_back(random_data());
    if (env.ag[i % 8].io_request(ReqWriteFull, line, data[i], '1) < 0)
      fail($sformatf("link_dat_burst: agent %0d could not send WriteFull %0d", i % 8, i));
    line++;
  end
  n = 0;
  while (env.dati_q[0].size() < count && n < 5000) begin
    @(posedge clk);
    n++;
  end
  if (env.dati_q[0].size() != count) begin
    fail($sformatf(
         "link_dat_burst: %0d of %0d WriteData queued after %0d cycles",
         env.dati_q[0].size(),
         count,
         n
         ));
    env.dat_allow[0] = -1;
    return;
  end
  note($sformatf("link_dat_burst: every DataReq answered after %0d cycles, WriteData held", n));

  // send the burst once the senders hold every DAT credit
  wait_cycles(2 * env.cfg.hop + 2);
  link_counts_clear();
  link_count_on = 1;
  env.dat_allow[0] = -1;
  n = 0;
  while (link_dat_flits < count && n < 2000) begin
    @(posedge clk);
    n++;
  end
  link_count_on = 0;
  if (link_dat_flits != count) begin
    fail($sformatf("link_dat_burst: %0d of %0d WriteData reached the port", link_dat_flits, count));
    return;
  end

  rate = real'(count) / real'(link_dat_last - link_dat_first + 1);
  note($sformatf(
       "link_dat_burst: %0d WriteData in %0d cycles at slice 0, %0.3f flits a cycle",
       count,
       link_dat_last - link_dat_first + 1,
       rate
       ));
  measure("DAT link use over the burst at slice 0", 100.0 * rate, 99.0, 1, "%");

  // check the lines in memory
  wait_quiet(5000);
  foreach (lines[i]) expect_line(lines[i], data[i], "link_dat_burst");
endtask

// ------------------------------------------------------------------
// Streaming into full sets whose victims are still held
// ------------------------------------------------------------------

localparam int HeldSets = 64;
localparam int HeldAgents = 8;

bit held_stream_on = 1'b0;
int held_count[HeldAgents];

// a new line of slice 0 in one of the held sets, with a tag of the agent's own
function automatic line_t held_line(int agent, int set, int base);
  line_t line;
  do begin
    line = {TagW'(base + agent * 32'h0001_0000 + held_count[agent]), SetW'(set)};
    held_count[agent]++;
  end while (home_slice(
      line
  ) != 0);
  return line;
endfunction

// Each agent keeps up to depth ReadShared in flight, to the held sets in turn from a set of its
// own, and keeps every line it is granted.
task automatic held_stream(int depth);
  int set[HeldAgents];
  foreach (set[a]) set[a] = a * (HeldSets / HeldAgents);
  while (held_stream_on) begin
    @(posedge clk);
    for (int a = 0; a < HeldAgents; a++) begin
      if (env.ag[a].outstanding() >= depth) continue;
      void'(env.ag[a].issue(ReqReadShared, held_line(a, set[a], 32'h0070_0000)));
      set[a] = (set[a] + 1) % HeldSets;
    end
  end
endtask

task automatic test_perf_stream_held();
  line_t fill[HeldAgents][$];
  int window;
  int pending;
  int kept;
  real target;
  window = (BuildName == "large") ? 3000 : 6000;
  target = (BuildName == "large") ? 85.0 : 45.0;
  note($sformatf(
       "perf_stream_held: %0d sets of slice 0 filled with %0d ways each by agents 0 to 7",
       HeldSets,
       SfWays
       ));
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat = 80;
  foreach (held_count[a]) held_count[a] = 0;

  // read every way of the sets, two lines per agent and set
  for (int set = 0; set < HeldSets; set++)
  for (int a = 0; a < HeldAgents; a++)
  for (int k = 0; k < SfWays / HeldAgents; k++) fill[a].push_back(held_line(a, set, 32'h0060_0000));
  do begin
    @(posedge clk);
    pending = 0;
    for (int a = 0; a < HeldAgents; a++) begin
      while (fill[a].size() > 0 && env.ag[a].outstanding() < 16)
        void'(env.ag[a].issue(ReqReadShared, fill[a].pop_front()));
      pending += fill[a].size();
    end
  end while (pending > 0);
  wait_quiet(20000);

  // check that the fill left every line in E with its reader
  kept = 0;
  for (int a = 0; a < HeldAgents; a++)
  foreach (env.ag[a].cache[l]) if (env.ag[a].cache[l].st == CsE) kept++;
  note($sformatf(
       "perf_stream_held: %0d lines held in E after the fill, %0d evictions",
       kept,
       env.ref_model.ev_count
       ));
  if (kept != HeldSets * SfWays)
    fail($sformatf("perf_stream_held: %0d lines held in E, expected %0d", kept, HeldSets * SfWays));
  if (env.ref_model.ev_count != 0) fail("perf_stream_held: the fill evicted a line");

  // stream misses into the full sets
  note("perf_stream_held: agents 0 to 7 stream ReadShared misses into the sets and keep the lines");
  check_swmr_on = 0;
  held_stream_on = 1;
  fork
    held_stream(64);
  join_none
  wait_cycles(1000);
  stream_measure_start();
  link_counts_clear();
  link_count_on = 1;
  wait_cycles(window);
  measure_r = 0;
  link_count_on = 0;
  held_stream_on = 0;

  note($sformatf(
       "perf_stream_held: %0d R beats in %0d cycles, %0d evictions, %0d SnpRespData at the DAT port",
       r_busy,
       r_cycles,
       env.ref_model.ev_count,
       link_snp_data
       ));
  stream_report("perf_stream_held");
  measure("R-channel use with held victims, slice 0", release_r_use(), target, 1, "%");
  if (link_snp_data == 0) fail("perf_stream_held: no victim was recalled with SnpRespData");
  wait_cycles(2);
  check_swmr_on = 1;
endtask

// ------------------------------------------------------------------

task automatic run_link_tests(string name, output bit found);
  found = 1;
  case (name)
    "link_req_rate": test_link_req_rate();
    "link_dat_burst": test_link_dat_burst();
    "perf_stream_held": test_perf_stream_held();
    default: found = 0;
  endcase
endtask
