// Release tests

// Bounds of maintenance under a saturating stream. The flush of one way needs one pipeline
// operation and one snoop round trip, and the offboarding sweep one operation per set.
localparam int ReleaseFlushBound = 2000;
localparam int ReleaseOffbBound = 4 * SfSets + 2000;

// Streams in flight per slice, sampled every cycle from the model's commit queues
bit release_watch_on = 1'b0;
int release_streams_max[Slices];

task automatic release_watch_streams();
  int busy;
  while (release_watch_on) begin
    @(posedge clk);
    for (int s = 0; s < Slices; s++) begin
      busy = 0;
      for (int st = 0; st < NumStreams; st++) if (env.ref_model.stream_q[s][st].size() > 0) busy++;
      if (busy > release_streams_max[s]) release_streams_max[s] = busy;
    end
  end
endtask

// Queue four writes on every stream into one slice and wait for them. Each stream starts with
// a line held E by agent 1, 2 or 3, whose snoop answers take 40, 100 or 160 cycles, so that
// every stream holds a write at once and the faster streams commit past the slower ones.
task automatic release_stream_phase(int slice, line_t lines[$], string what);
  int seqs[$];
  int overtakes;
  int done_before;
  int st_line;
  req_op_e op;

  foreach (release_streams_max[s]) release_streams_max[s] = 0;
  overtakes = env.ref_model.cov_overtake;
  done_before = env.io.writes_done;
  release_watch_on = 1;
  fork
    release_watch_streams();
  join_none

  // queue rounds 0 to 3, the last one rewriting the line of round 0
  for (int round = 0; round < 4; round++) begin
    for (int st = 0; st < NumStreams; st++) begin
      st_line = (round == 3) ? st : round * NumStreams + st;
      op = ((st + round) % 2) ? ReqWritePartial : ReqWriteFull;
      seqs.push_back(
          env.io.write(
          op, lines[st_line], random_data(), op == ReqWritePartial ? be_pattern(st + round) : '1, st
          ));
    end
  end
  note($sformatf(
       "%s: %0d writes on %0d streams queued for slice %0d", what, seqs.size(), NumStreams, slice));

  io_wait_all(seqs, 60000);
  release_watch_on = 0;
  wait_cycles(2);

  // check concurrency, overtaking and completion
  note($sformatf(
       "%s: slice %0d held writes of %0d streams at once, %0d commits overtook",
       what,
       slice,
       release_streams_max[slice],
       env.ref_model.cov_overtake - overtakes
       ));
  if (release_streams_max[slice] != NumStreams)
    fail($sformatf(
         "%s: slice %0d never held a write of every stream at once (at most %0d)",
         what,
         slice,
         release_streams_max[slice]
         ));
  if (env.ref_model.cov_overtake == overtakes)
    fail($sformatf("%s: no stream of slice %0d overtook another", what, slice));
  if (env.io.writes_done - done_before != seqs.size())
    fail($sformatf(
         "%s: %0d of %0d writes completed", what, env.io.writes_done - done_before, seqs.size()));
endtask

// All 16 I/O write streams of a slice in flight at once, in each slice, then every stream
// alternating between the slices.
task automatic test_io_streams_all();
  string what;
  line_t lines[Slices][$];
  int seqs[$];
  int k;
  line_t line;
  what = "io_streams_all";

  // hold the first line of every stream E at an agent with slow snoop answers
  for (int s = 0; s < Slices; s++) pick_io_lines(s, 3 * NumStreams, lines[s]);
  for (int s = 0; s < Slices; s++)
    for (int st = 0; st < NumStreams; st++)
      void'(env.ag[1+st%3].issue(ReqReadShared, lines[s][st]));
  wait_quiet(5000);
  for (int s = 0; s < Slices; s++)
    for (int st = 0; st < NumStreams; st++) void'(expect_state(1 + st % 3, lines[s][st], CsE));
  env.ag[1].snp_delay = 40;
  env.ag[2].snp_delay = 100;
  env.ag[3].snp_delay = 160;
  note($sformatf(
       "%s: first line of each stream held E, snoop answers after 40, 100 or 160 cycles", what));

  // each slice alone
  for (int s = 0; s < Slices; s++) release_stream_phase(s, lines[s], what);
  env.ag[1].snp_delay = 0;
  env.ag[2].snp_delay = 0;
  env.ag[3].snp_delay = 0;
  wait_quiet(5000);

  // every stream crosses between the slices, which the I/O agent orders by Comp
  note($sformatf("%s: every stream alternates between slice 0 and slice 1", what));
  for (int round = 0; round < 4; round++) begin
    for (int st = 0; st < NumStreams; st++) begin
      k = (st + round) % Slices;
      line = lines[k][NumStreams+st+NumStreams*(round/2)];
      seqs.push_back(env.io.write(
                     ReqWritePartial, line, random_data(), be_pattern(st + 2 * round), st));
    end
  end
  io_wait_all(seqs, 60000);
  wait_quiet(5000);

  // read back lines of the first, middle and last streams
  for (int s = 0; s < Slices; s++)
    foreach (lines[s][i])
      if ((i % NumStreams) inside {0, NumStreams / 2, NumStreams - 1})
        expect_line(lines[s][i], env.shadow_of(lines[s][i]), what);
  note($sformatf("%s: %0d writes completed in all", what, env.io.writes_done));
endtask

// ------------------------------------------------------------------
// Maintenance under a saturating stream
// ------------------------------------------------------------------

// Start the streaming agents of perf_stream on slice 0.
task automatic release_stream_start(int agents);
  env.cfg.mem_fixed = 1;
  env.cfg.mem_lat   = 80;
  for (int a = 0; a < agents; a++) begin
    env.ag[a].enabled = 1;
    env.ag[a].stream = 1;
    env.ag[a].drop_fills = 1;
    env.ag[a].stream_slice = 0;
    env.ag[a].stream_max = 64;
  end
  check_swmr_on = 0;
endtask

function automatic real release_r_use();
  return r_cycles == 0 ? 0.0 : 100.0 * real'(r_busy) / real'(r_cycles);
endfunction

// poll a status bit of slice 0, one read about every 16 cycles; returns the cycles waited
task automatic release_poll(int bit_index, int limit, output int waited, output bit seen);
  logic [31:0] v;
  longint start;
  start = cycle;
  seen  = 0;
  do begin
    apb_read(0, RegStatus, v);
    if (v[bit_index]) seen = 1;
    else wait_cycles(12);
  end while (!seen && cycle - start < limit);
  waited = int'(cycle - start);
endtask

// A flush and an offboarding started in slice 0 while eight agents (seven in the small build)
// stream read misses into it. Both must end while the stream still runs.
task automatic test_maint_saturated();
  string what;
  int agents;
  int departing;
  line_t clean_line;
  line_t dirty_line;
  line_t other_line;
  line_t flush_target;
  data_t dirty;
  sf_hit_t hit;
  logic [31:0] v;
  int waited;
  bit seen;
  longint stopped_at;

  what = "maint_saturated";
  agents = (NumCaching > 8) ? 8 : NumCaching - 1;
  departing = (NumCaching > 8) ? 9 : NumCaching - 1;
  if (!$test$plusargs("TIMEOUT")) timeout = 400000;

  // give the departing agent a clean and a dirty line in slice 0 and one line in slice 1
  flush_target = fresh_line(0);
  clean_line   = fresh_line(0);
  dirty_line   = fresh_line(0);
  other_line   = fresh_line(1);
  request(departing, ReqReadShared, flush_target);
  request(departing, ReqReadShared, clean_line);
  request(departing, ReqReadUnique, dirty_line);
  store_line(departing, dirty_line);
  dirty = env.shadow_of(dirty_line);
  request(departing, ReqReadShared, other_line);
  note($sformatf("%s: agent %0d holds four lines, one of them dirty", what, departing));
  note($sformatf("%s: flush target %s", what, hex_line(flush_target)));

  // saturate slice 0
  note($sformatf("%s: %0d agents stream read misses into slice 0", what, agents));
  release_stream_start(agents);
  wait_cycles(1000);
  stream_measure_start();
  wait_cycles(2000);
  note($sformatf("%s: R-channel use of slice 0 before the flush %0.1f%%", what, release_r_use()));

  // flush one way while the stream runs
  hit = sf_lookup(0, flush_target);
  if (!hit.found)
    fail($sformatf("%s: %s has no filter entry to flush", what, hex_line(flush_target)));
  stream_measure_start();
  flush_start(0, set_of(flush_target), hit.way, what);
  release_poll(StFlushDone, ReleaseFlushBound, waited, seen);
  note($sformatf("%s: R-channel use of slice 0 during the flush %0.1f%%", what, release_r_use()));
  if (seen) begin
    note($sformatf("%s: flush ended after about %0d cycles under the stream", what, waited));
  end else begin
    fail($sformatf(
         "%s: flush did not end within %0d cycles while the stream ran", what, ReleaseFlushBound));

    // stop the stream to tell a starved flush from a hung one, then start it again
    env.stop_traffic();
    stopped_at = cycle;
    release_poll(StFlushDone, 20000, waited, seen);
    note($sformatf(
         "%s: flush %s %0d cycles after the stream stopped",
         what,
         seen ? "ended" : "still running",
         cycle - stopped_at
         ));
    wait_quiet(20000);
    release_stream_start(agents);
    wait_cycles(1000);
  end
  apb_write(0, RegIrqStatus, 32'(1) << 10);
  if (seen) void'(expect_state(departing, flush_target, CsI));

  // offboard the departing agent in both slices while the stream runs
  stream_measure_start();
  offboard_all(departing, what);
  release_poll(StOffbDone, ReleaseOffbBound, waited, seen);
  note($sformatf(
       "%s: R-channel use of slice 0 during the offboarding %0.1f%%", what, release_r_use()));
  apb_read(0, RegStatus, v);
  if (seen) begin
    note($sformatf(
         "%s: offboarding of slice 0 ended after about %0d cycles under the stream", what, waited));
  end else begin
    fail($sformatf(
         "%s: offboarding of slice 0 still in step %0d after %0d cycles of stream",
         what,
         offb_step(
             v
         ),
         ReleaseOffbBound
         ));
  end

  // stop the stream and let the offboarding end
  env.stop_traffic();
  stopped_at = cycle;
  offboard_finish(departing, what);
  if (!seen)
    note($sformatf(
         "%s: offboarding ended %0d cycles after the stream stopped", what, cycle - stopped_at));
  wait_quiet(20000);
  check_swmr_on = 1;
  measure_r = 0;
  if (env.mem_of(dirty_line) != dirty) fail($sformatf("%s: the dirty line was not written", what));
  offboard_return(departing, clean_line);
  void'(expect_state(departing, clean_line, CsE));
endtask

// ------------------------------------------------------------------
// Offboarding one slice at a time, then the agent powered down
// ------------------------------------------------------------------

// Offboard one slice and date its end by the rise of irq_o, with only the offboarding interrupt
// enabled in every slice. Returns the edge of the end.
task automatic release_offboard_slice(int agent, int slice, string what, output longint end_edge);
  logic [31:0] v;
  int n;
  apb_write(slice, RegIrqStatus, 32'(1) << 11);
  wait_cycles(3);
  if (irq) fail($sformatf("%s: interrupt high before slice %0d starts", what, slice));
  offb_irq_rise = -1;
  if (env.ref_model.offb_agent != agent) begin
    env.ref_model.offb_agent = agent;
    env.ref_model.offb_since = cycle;
  end
  env.ref_model.offb_done[slice] = 0;
  apb_write(slice, RegOffboard, 32'(agent));
  note($sformatf("%s: offboarding of agent %0d started in slice %0d alone", what, agent, slice));

  // wait for the interrupt
  n = 0;
  while (offb_irq_rise == -1 && n < 40 * SfSets) begin
    @(posedge clk);
    n++;
  end
  end_edge = offb_irq_rise - 1;
  if (offb_irq_rise == -1) begin
    fail($sformatf("%s: slice %0d offboarding did not end within %0d cycles", what, slice, n));
    end_edge = offb_edge;
  end

  // only this slice may have ended
  for (int s = 0; s < Slices; s++) begin
    apb_read(s, RegStatus, v);
    if (s == slice && !v[StOffbDone])
      fail($sformatf("%s: interrupt rose, slice %0d status 0x%0h", what, s, v));
    if (s != slice && v[StOffbBusy])
      fail($sformatf("%s: slice %0d runs an offboarding it was never given", what, s));
  end
  env.ref_model.offb_done[slice] = 1;
  env.ref_model.offb_done_at[slice] = cycle;
  apb_write(slice, RegIrqStatus, 32'(1) << 11);
  note($sformatf(
       "%s: slice %0d ended at edge %0d, %0d cycles after its start", what, slice, end_edge, n));
endtask

task automatic test_offboard_power_down();
  string what;
  int departing;
  line_t held0[$];
  line_t held1[$];
  line_t extra[$];
  line_t private_lines[$];
  data_t dirty0;
  data_t dirty1;
  logic [31:0] enable_saved[Slices];
  longint end_edge[Slices];
  logic [31:0] v;
  int others[$];

  what = "offboard_power_down";
  departing = SfPrecise ? 5 : 9;
  if (!$test$plusargs("TIMEOUT")) timeout = 300000;

  // Start the slice 1 lines at 0x8E00, because every line below 0x8000 belongs to slice 0 and
  // a search from lower up would return 0x8000 to 0x8002, which are the traffic's own lines.
  pick_lines(0, 4, 3584, held0);
  pick_lines(1, 3, 'h8E00, held1);

  // E, M and S lines in slice 0, E and M in slice 1
  request(departing, ReqReadShared, held0[0]);
  request(departing, ReqReadUnique, held0[1]);
  store_line(departing, held0[1]);
  dirty0 = env.shadow_of(held0[1]);
  request(2, ReqReadShared, held0[2]);
  request(departing, ReqReadShared, held0[2]);
  request(departing, ReqReadShared, held1[0]);
  request(departing, ReqReadUnique, held1[1]);
  store_line(departing, held1[1]);
  dirty1 = env.shadow_of(held1[1]);

  // In the large build a line shared across four groups, so that a coarse bit covers the agent
  if (SfPrecise) others = '{1, 3};
  else others = '{1, 20, 40};
  foreach (others[i]) request(others[i], ReqReadShared, held0[3]);
  request(departing, ReqReadShared, held0[3]);
  if (!SfPrecise && !env.ref_model.get_dir(held0[3]).coarse)
    fail($sformatf("%s: %s did not overflow to the coarse vector", what, hex_line(held0[3])));
  note($sformatf(
       "%s: agent %0d holds lines in both slices, one of them in a %s entry",
       what,
       departing,
       SfPrecise ? "shared" : "coarse"
       ));

  // random traffic of the other agents, also on lines the agent holds
  extra = '{held0[2], held0[3], held1[0]};
  offb_traffic(departing, extra);
  private_lines = '{held0[0], held0[1], held1[1]};
  foreach (private_lines[i])
    foreach (env.cfg.lines[j])
      if (env.cfg.lines[j] == private_lines[i])
        fail($sformatf(
             "%s: %s of agent %0d is also a traffic line",
             what,
             hex_line(
                 private_lines[i]
             ),
             departing
             ));
  wait_cycles(500);

  // leave only the offboarding interrupt enabled, and watch the agent's snoops from now on
  for (int s = 0; s < Slices; s++) begin
    apb_read(s, RegIrqEnable, enable_saved[s]);
    apb_write(s, RegIrqEnable, 32'(1) << 11);
    offb_last_snoop[s] = -1;
  end
  offb_watch = departing;

  // one slice after the other, each end dated exactly
  for (int s = 0; s < Slices; s++) begin
    release_offboard_slice(departing, s, what, end_edge[s]);
    wait_cycles(500);
  end

  // Power the agent down. A snoop sent to it from now on is never answered, so it would
  // leave its transaction hanging as well as being caught at the port.
  env.ag[departing].snp_delay = 100000000;
  env.active[departing] = 0;
  note($sformatf("%s: agent %0d powered down, traffic continues for 3000 cycles", what, departing));
  wait_cycles(3000);
  env.stop_traffic();
  wait_quiet(20000);

  // Check the sweep snoops in each slice, because the agent owns a line there that no other
  // agent touches. Then check no snoop reaches it from the edge of each slice's end on.
  for (int s = 0; s < Slices; s++) begin
    if (offb_last_snoop[s] < 0)
      fail($sformatf(
           "%s: slice %0d never snooped agent %0d, which owned a line there", what, s, departing));
    else if (offb_last_snoop[s] >= end_edge[s])
      fail($sformatf(
           "%s: slice %0d snooped agent %0d at edge %0d, its offboarding ended at edge %0d",
           what,
           s,
           departing,
           offb_last_snoop[s],
           end_edge[s]
           ));
    else
      note($sformatf(
           "%s: slice %0d last snooped agent %0d at edge %0d, before its end at edge %0d",
           what,
           s,
           departing,
           offb_last_snoop[s],
           end_edge[s]
           ));
  end
  offb_watch = -1;

  // the agent holds nothing and is recorded nowhere
  if (env.ag[departing].cache.size() != 0)
    fail($sformatf(
         "%s: agent %0d still holds %0d lines", what, departing, env.ag[departing].cache.size()));
  foreach (env.ref_model.dir[l]) begin
    tb_dir d;
    d = env.ref_model.dir[l];
    if ((d.st inside {SfE, SfO} && d.owner == departing) || (!d.coarse && d.shr[departing]))
      fail($sformatf("%s: model still records agent %0d for %s", what, departing, hex_line(l)));
  end
  for (int s = 0; s < Slices; s++) begin
    apb_read(s, departing < 32 ? RegActiveLo : RegActiveHi, v);
    if (v[departing%32])
      fail($sformatf("%s: active bit of agent %0d still set in slice %0d", what, departing, s));
    apb_write(s, RegIrqEnable, enable_saved[s]);
  end
  if (env.mem_of(held0[1]) != dirty0 || env.mem_of(held1[1]) != dirty1)
    fail($sformatf("%s: a dirty line of agent %0d was not written", what, departing));
  else
    note($sformatf(
         "%s: dirty lines %s and %s of agent %0d reached memory",
         what,
         hex_line(
             held0[1]
         ),
         hex_line(
             held1[1]
         ),
         departing
         ));

  // bring the agent back
  env.ag[departing].snp_delay = 0;
  offboard_return(departing, held0[0]);
  void'(expect_state(departing, held0[0], CsE));
endtask

task automatic run_release_tests(string name, output bit found);
  found = 1;
  case (name)
    "io_streams_all": test_io_streams_all();
    "maint_saturated": test_maint_saturated();
    "offboard_power_down": test_offboard_power_down();
    default: found = 0;
  endcase
endtask
