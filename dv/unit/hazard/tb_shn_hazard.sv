// Hazard unit testbench
module tb_shn_hazard;
  import shn_pkg::*;
  import shn_cfg_pkg::*;

  localparam int NumEntries = NumTrk + NumEvict;
  localparam int NumLines = 16;
  localparam int NumStreamsUsed = 4;
  localparam int LinkLatency = 2;
  localparam int InFlightGoal = 8;
  localparam int PhaseCycles = 20_000;
  localparam int DrainCycles = 5_000;
  localparam longint Watchdog = 200_000;
  localparam int ResLatency = 2;
  localparam int WakeBound = 40;
  localparam int RereportBound = 40;
  localparam int RevokeWindow = 3;
  localparam int EvictQuiet = 4;

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic alloc_valid;
  alloc_t alloc;
  logic lookup_valid;
  trk_t lookup_trk;
  logic [NumRelease-1:0] release_valid;
  trk_t [NumRelease-1:0] release_trk;
  logic hz_res_valid;
  trk_t hz_res_trk;
  logic hz_res_chained;
  logic hz_rereport_valid;
  trk_t hz_rereport_trk;
  logic [NumTrk-1:0] hz_chained;
  logic wake_valid;
  trk_t wake_trk;
  logic evict_ins_valid;
  evict_t evict_ins_idx;
  line_t evict_ins_addr;
  line_t [NumEvict-1:0] evict_addr;
  int stale_evict;
  logic evict_release_valid;
  evict_t evict_release_idx;
  logic evict_wake_valid;
  evict_t evict_wake_idx;
  logic post_valid;
  trk_t post_trk;
  logic comp_valid;
  trk_t comp_trk;
  logic [NumTrk-1:0] post_hold;
  logic [NumTrk-1:0] comp_hold;
  logic [NumTrk-1:0] release_hold;

  shn_hazard dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .alloc_valid_i        (alloc_valid),
      .alloc_i              (alloc),
      .lookup_valid_i       (lookup_valid),
      .lookup_trk_i         (lookup_trk),
      .release_valid_i      (release_valid),
      .release_trk_i        (release_trk),
      .hz_res_valid_o       (hz_res_valid),
      .hz_res_trk_o         (hz_res_trk),
      .hz_res_chained_o     (hz_res_chained),
      .hz_rereport_valid_o  (hz_rereport_valid),
      .hz_rereport_trk_o    (hz_rereport_trk),
      .hz_chained_o         (hz_chained),
      .wake_valid_o         (wake_valid),
      .wake_trk_o           (wake_trk),
      .evict_ins_valid_i    (evict_ins_valid),
      .evict_ins_idx_i      (evict_ins_idx),
      .evict_ins_addr_i     (evict_ins_addr),
      .evict_addr_i         (evict_addr),
      .evict_release_valid_i(evict_release_valid),
      .evict_release_idx_i  (evict_release_idx),
      .evict_wake_valid_o   (evict_wake_valid),
      .evict_wake_idx_o     (evict_wake_idx),
      .post_valid_i         (post_valid),
      .post_trk_i           (post_trk),
      .comp_valid_i         (comp_valid),
      .comp_trk_i           (comp_trk),
      .post_hold_o          (post_hold),
      .comp_hold_o          (comp_hold),
      .release_hold_o       (release_hold)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------
  // Chain model
  // ------------------------------------------------------------------

  // Each line keeps its entries in service order: trackers by arrival,
  // eviction entries at the head or behind a head that has looked up. An
  // entry leaves the queue at its release, so the first entry of a queue
  // is the only one allowed to act.
  int line_q[NumLines][$];
  line_t line_addr[NumLines];
  longint line_evict_cycle[NumLines];
  longint line_release_cycle[NumLines];
  longint line_trk_release_cycle[NumLines];

  bit entry_valid[NumEntries];
  int entry_line[NumEntries];
  bit entry_granted[NumEntries];
  bit entry_looked[NumEntries];
  longint entry_since[NumEntries];
  longint entry_free_cycle[NumEntries];
  longint entry_release_at[NumEntries];
  longint entry_lookup_at[NumEntries];
  longint entry_eligible[NumEntries];

  // tracker-only state
  bit trk_err[NumTrk];
  bit trk_res_pending[NumTrk];
  int trk_ahead_at_alloc[NumTrk];
  bit trk_sticky[NumTrk];
  bit trk_rereport_owed[NumTrk];
  longint trk_displaced[NumTrk];
  longint trk_revoke_since[NumTrk];

  // ------------------------------------------------------------------
  // Stream model
  // ------------------------------------------------------------------

  // Each stream keeps its writes in acceptance order until they release.
  // A write may take a commit step (post, Comp, release) only after every
  // older write of its stream has taken it, and the unit must allow it in
  // the cycle after the last of them did, so that a stream is pipelined.
  localparam int StepPost = 0;
  localparam int StepComp = 1;
  localparam int StepRelease = 2;
  localparam int NumSteps = 3;

  int stream_q[NumStreamsUsed][$];
  bit trk_member[NumTrk];
  bit trk_early[NumTrk];
  int trk_stream[NumTrk];
  longint trk_alloc_at[NumTrk];
  longint trk_step_at[NumTrk][NumSteps];
  bit trk_plan_post[NumTrk];
  bit trk_plan_comp[NumTrk];
  longint trk_post_at[NumTrk];
  longint trk_comp_at[NumTrk];
  int stream_max_in_flight[NumStreamsUsed];
  longint stream_left_step[NumStreamsUsed][NumSteps];
  int seen_member_steps;
  int seen_other_steps;
  int seen_stream_waits;
  int seen_step_same_cycle;

  // Loop bounds are variables so that the simulator does not unroll the
  // model loops.
  int num_trk;
  int num_entries;
  int rst_cycles;

  int errors = 0;
  longint cycle = 0;
  longint checks = 0;

  // scenarios reached
  int seen_race[3];
  int seen_evict_alone;
  int seen_evict_ahead;
  int seen_evict_behind;
  int seen_evict_behind_release;
  int seen_evict_with_alloc;
  int seen_rereport;
  int seen_chained;
  int seen_wakes;
  int seen_evict_wakes;
  int seen_two_releases;
  int seen_early_release;
  int seen_reuse;
  int seen_alloc_around[5];
  int seen_evict_around[5];

  `include "shn_tb_fail.svh"

  function automatic bit is_evict(input int id);
    return id >= NumTrk;
  endfunction

  function automatic string entry_name(input int id);
    if (is_evict(id)) return $sformatf("eviction %0d", id - NumTrk);
    return $sformatf("tracker %0d", id);
  endfunction

  function automatic int queue_pos(input int line, input int id);
    for (int p = 0; p < line_q[line].size(); p++) begin
      if (line_q[line][p] == id) return p;
    end
    return -1;
  endfunction

  function automatic int stream_pos(input int t);
    int s;
    s = trk_stream[t];
    for (int p = 0; p < stream_q[s].size(); p++) begin
      if (stream_q[s][p] == t) return p;
    end
    return -1;
  endfunction

  // first cycle in which step x of member t must be allowed
  function automatic longint step_eligible(input int t, input int x);
    longint at;
    int s;
    int pos;
    s   = trk_stream[t];
    pos = stream_pos(t);
    at  = trk_alloc_at[t] + LinkLatency;
    if (stream_left_step[s][x] + 1 > at) at = stream_left_step[s][x] + 1;
    for (int p = 0; p < pos; p++) begin
      int older;
      older = stream_q[s][p];
      if (trk_step_at[older][x] < 0) return -1;
      if (trk_step_at[older][x] + 1 > at) at = trk_step_at[older][x] + 1;
    end
    return at;
  endfunction

  function automatic void model_reset();
    for (int l = 0; l < NumLines; l++) begin
      line_q[l].delete();
      line_evict_cycle[l]   = -100;
      line_release_cycle[l] = -100;
      line_trk_release_cycle[l] = -100;
    end
    for (int i = 0; i < num_entries; i++) begin
      entry_valid[i] = 1'b0;
      entry_granted[i] = 1'b0;
      entry_looked[i] = 1'b0;
      entry_free_cycle[i] = -100;
      entry_release_at[i] = -1;
      entry_lookup_at[i] = -1;
      entry_eligible[i] = -1;
    end
    for (int t = 0; t < num_trk; t++) begin
      trk_err[t] = 1'b0;
      trk_res_pending[t] = 1'b0;
      trk_sticky[t] = 1'b0;
      trk_rereport_owed[t] = 1'b0;
      trk_displaced[t] = -100;
      trk_revoke_since[t] = -1;
      trk_member[t] = 1'b0;
      trk_early[t] = 1'b0;
      trk_plan_post[t] = 1'b0;
      trk_plan_comp[t] = 1'b0;
      trk_post_at[t] = -1;
      trk_comp_at[t] = -1;
      for (int x = 0; x < NumSteps; x++) trk_step_at[t][x] = -1;
    end
    for (int s = 0; s < NumStreamsUsed; s++) begin
      stream_q[s].delete();
      for (int x = 0; x < NumSteps; x++) stream_left_step[s][x] = -100;
    end
  endfunction

  // An entry may be told it is head only once everything ahead of it has
  // left. The exception is a tracker that an eviction has just passed, which
  // must then be re-reported as chained.
  function automatic void check_grant(input int id);
    int line;
    int pos;
    line = entry_line[id];
    pos  = queue_pos(line, id);
    checks++;
    if (pos < 0) begin
      fail($sformatf("%s granted but not in the model", entry_name(id)));
      return;
    end
    for (int p = 0; p < pos; p++) begin
      int other;
      bit recent;
      other  = line_q[line][p];
      recent = is_evict(other) && entry_since[other] >= cycle - RevokeWindow;
      if (!is_evict(id) && recent && trk_rereport_owed[id]) begin
        // the re-report that takes this grant back is still on its way
      end else begin
        fail($sformatf(
             "%s granted while %s ahead of it is active", entry_name(id), entry_name(other)));
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Output checks
  // ------------------------------------------------------------------

  task automatic check_outputs();
    // results of allocations
    if (hz_res_valid) begin
      int t;
      t = int'(hz_res_trk);
      checks++;
      if (!entry_valid[t]) begin
        fail($sformatf("result for idle tracker %0d", t));
      end else if (trk_res_pending[t]) begin
        trk_res_pending[t] = 1'b0;
        if (cycle > entry_since[t] + ResLatency) begin
          fail($sformatf("tracker %0d result after %0d cycles", t, cycle - entry_since[t]));
        end
        if (hz_chained[t] != hz_res_chained) begin
          fail($sformatf(
               "tracker %0d hz_chained %0b with result %0b", t, hz_chained[t], hz_res_chained));
        end
        if (hz_res_chained) begin
          seen_chained++;
          trk_sticky[t] = 1'b1;
          if (trk_ahead_at_alloc[t] == 0) begin
            fail($sformatf("tracker %0d chained with nothing ahead at allocation", t));
          end
        end else begin
          entry_granted[t] = 1'b1;
          check_grant(t);
        end
      end else begin
        fail($sformatf("second result for tracker %0d", t));
      end
    end

    // re-reports, on their own port
    if (hz_rereport_valid) begin
      int t;
      t = int'(hz_rereport_trk);
      checks++;
      if (!entry_valid[t]) begin
        fail($sformatf("re-report for idle tracker %0d", t));
      end else if (trk_res_pending[t] && !(hz_res_valid && int'(hz_res_trk) == t)) begin
        fail($sformatf("re-report for tracker %0d ahead of its result", t));
      end else begin
        // A re-report is owed only by a tracker that an eviction passed.
        // Passes that meet a re-report still queued may share it, and a
        // pass just after one was sent may add another.
        seen_rereport++;
        if (!hz_chained[t]) fail($sformatf("tracker %0d re-reported but not chained", t));
        if (!trk_rereport_owed[t] && cycle > trk_displaced[t] + RereportBound) begin
          fail($sformatf("tracker %0d re-reported unasked", t));
        end
        trk_rereport_owed[t] = 1'b0;
        trk_revoke_since[t]  = -1;
        if (entry_looked[t]) fail($sformatf("tracker %0d re-reported after its lookup", t));
        entry_granted[t] = 1'b0;
        trk_sticky[t] = 1'b1;
      end
    end

    // tracker wake
    if (wake_valid) begin
      int t;
      t = int'(wake_trk);
      checks++;
      seen_wakes++;
      if (!entry_valid[t]) fail($sformatf("wake for idle tracker %0d", t));
      else if (trk_res_pending[t]) fail($sformatf("wake for tracker %0d before its result", t));
      else if (entry_granted[t]) fail($sformatf("second wake for tracker %0d", t));
      else begin
        entry_granted[t] = 1'b1;
        check_grant(t);
      end
    end

    // eviction wake
    if (evict_wake_valid) begin
      int e;
      e = NumTrk + int'(evict_wake_idx);
      checks++;
      seen_evict_wakes++;
      if (!entry_valid[e]) fail($sformatf("wake for idle %s", entry_name(e)));
      else if (entry_granted[e]) fail($sformatf("second wake for %s", entry_name(e)));
      else begin
        entry_granted[e] = 1'b1;
        check_grant(e);
      end
    end

    // chained flags
    for (int t = 0; t < num_trk; t++) begin
      checks++;
      if (!entry_valid[t] && cycle > entry_free_cycle[t] && hz_chained[t]) begin
        fail($sformatf("hz_chained set for idle tracker %0d", t));
      end
      if (entry_valid[t] && !trk_res_pending[t]) begin
        if (trk_sticky[t] && !hz_chained[t]) begin
          fail($sformatf("hz_chained of tracker %0d cleared before release", t));
        end
        if (!trk_sticky[t] && hz_chained[t] && !trk_rereport_owed[t]) begin
          int pos;
          bit evict_ahead;
          pos = queue_pos(entry_line[t], t);
          evict_ahead = 1'b0;
          for (int p = 0; p < pos; p++) begin
            if (is_evict(line_q[entry_line[t]][p])) evict_ahead = 1'b1;
          end
          if (!evict_ahead) fail($sformatf("hz_chained set for head tracker %0d", t));
        end
      end
    end

    // stream holds against the stream model
    for (int t = 0; t < num_trk; t++) begin
      logic [NumSteps-1:0] hold;
      hold = {release_hold[t], comp_hold[t], post_hold[t]};
      checks++;
      if (!(entry_valid[t] && trk_member[t])) begin
        if (hold != '0 && cycle > entry_free_cycle[t] + 1) begin
          fail($sformatf("tracker %0d held (%b) but it is no stream write", t, hold));
        end
        continue;
      end
      for (int x = 0; x < NumSteps; x++) begin
        longint eligible;
        if (trk_step_at[t][x] >= 0) continue;
        eligible = step_eligible(t, x);
        if (!hold[x] && (eligible < 0 || cycle < eligible)) begin
          fail($sformatf(
               "tracker %0d (stream %0d, place %0d) allowed step %0d before the writes ahead of it",
               t,
               trk_stream[t],
               stream_pos(
                   t
               ),
               x
               ));
        end
        if (hold[x] && eligible >= 0 && cycle >= eligible) begin
          fail($sformatf(
               "tracker %0d (stream %0d) still held at step %0d, allowed since cycle %0d",
               t,
               trk_stream[t],
               x,
               eligible
               ));
        end
        if (hold[x] && eligible < 0) seen_stream_waits++;
      end
    end

    // bounds on results, re-reports and wakes
    for (int i = 0; i < num_entries; i++) begin
      if (!entry_valid[i]) continue;
      if (i < NumTrk && trk_res_pending[i] && cycle >= entry_since[i] + ResLatency) begin
        fail($sformatf("no result for tracker %0d by cycle %0d", i, entry_since[i] + ResLatency));
        trk_res_pending[i] = 1'b0;
      end
      if (i < NumTrk && trk_revoke_since[i] >= 0 && cycle > trk_revoke_since[i] + RereportBound) begin
        fail($sformatf("tracker %0d passed by an eviction was never re-reported", i));
        trk_rereport_owed[i] = 1'b0;
        trk_revoke_since[i]  = -1;
      end
      if (queue_pos(
              entry_line[i], i
          ) == 0 && !entry_granted[i] && !(i < NumTrk && trk_res_pending[i])) begin
        if (entry_eligible[i] < 0) entry_eligible[i] = cycle;
        else if (cycle > entry_eligible[i] + WakeBound) begin
          fail($sformatf("%s owed a wake since cycle %0d", entry_name(i), entry_eligible[i]));
          entry_eligible[i] = cycle;
        end
      end else begin
        entry_eligible[i] = -1;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------

  int alloc_pct;
  int evict_pct;
  int err_pct;
  int race_pct;
  int stream_pct;
  int reuse_pct;
  int early_pct;
  int num_lines;
  int num_streams;
  bit force_alloc;

  function automatic int pick_free_trk();
    int candidates[$];
    for (int t = 0; t < num_trk; t++) begin
      if (!entry_valid[t] && !trk_err[t] && entry_free_cycle[t] < cycle) candidates.push_back(t);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_free_evict(input int line);
    int candidates[$];
    for (int p = 0; p < line_q[line].size(); p++) begin
      if (is_evict(line_q[line][p])) return -1;
    end
    if (line_evict_cycle[line] == cycle - 1) return -1;
    for (int e = num_trk; e < num_entries; e++) begin
      if (!entry_valid[e] && entry_free_cycle[e] < cycle) candidates.push_back(e);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // make the head of a line release in this cycle or a few cycles on
  function automatic void schedule_race(input int line, input int max_delay);
    int head;
    longint at;
    if (line_q[line].size() == 0) return;
    head = line_q[line][0];
    if (!entry_looked[head] || !entry_granted[head]) return;
    if (head < NumTrk && trk_member[head] && trk_step_at[head][StepComp] < 0) return;
    at = cycle + longint'($urandom_range(max_delay));
    if (entry_release_at[head] < 0 || entry_release_at[head] > at) entry_release_at[head] = at;
  endfunction

  // a chained head that may look up before its wake arrives
  function automatic bit early_ok(input int t);
    int line;
    line = entry_line[t];
    if (!entry_valid[t] || entry_granted[t] || entry_looked[t] || trk_rereport_owed[t]) return 0;
    if (trk_res_pending[t] || trk_member[t] || queue_pos(line, t) != 0) return 0;
    return line_release_cycle[line] < cycle && entry_lookup_at[t] <= cycle &&
        line_evict_cycle[line] < cycle - EvictQuiet;
  endfunction

  task automatic idle_inputs();
    alloc_valid = 1'b0;
    alloc = '0;
    lookup_valid = 1'b0;
    lookup_trk = '0;
    release_valid = '0;
    release_trk = '0;
    evict_ins_valid = 1'b0;
    evict_ins_idx = '0;
    evict_ins_addr = '0;
    evict_release_valid = 1'b0;
    evict_release_idx = '0;
    post_valid = 1'b0;
    post_trk = '0;
    comp_valid = 1'b0;
    comp_trk = '0;
  endtask

  task automatic drive_inputs(input bit traffic);
    int new_trk;
    int new_line;
    bit new_err;
    int evict_id;
    int evict_line;
    int candidates [$];
    int pick;

    idle_inputs();

    // Overwrite the line of an eviction entry freed last cycle with a line
    // in use, because the eviction engine may reuse the entry at once
    if (stale_evict >= 0) begin
      evict_addr[stale_evict] = line_addr[$urandom_range(num_lines-1)];
      stale_evict = -1;
    end

    new_trk = -1;
    evict_id = -1;
    new_line = 0;
    new_err = 1'b0;
    evict_line = 0;

    // choose an allocation and an eviction, and line up releases against them
    if (traffic && (force_alloc || $urandom_range(99) < alloc_pct)) begin
      new_trk  = pick_free_trk();
      new_line = $urandom_range(num_lines - 1);
      new_err  = !force_alloc && $urandom_range(99) < err_pct;
      if (new_trk >= 0 && !new_err && $urandom_range(99) < race_pct) schedule_race(new_line, 3);
    end
    if (traffic && $urandom_range(99) < evict_pct) begin
      evict_line = (new_trk >= 0 && $urandom_range(1)) ? new_line : $urandom_range(num_lines - 1);
      evict_id   = pick_free_evict(evict_line);
      if (evict_id >= 0 && $urandom_range(99) < race_pct) schedule_race(evict_line, 1);
    end

    // Release up to two trackers that are due. I/O writes owe no CompAck,
    // so only the first slot carries them.
    for (int r = 0; r < NumRelease; r++) begin
      candidates.delete();
      for (int t = 0; t < num_trk; t++) begin
        if ((entry_valid[t] || trk_err[t]) && entry_release_at[t] >= 0 && entry_release_at[t] <= cycle
            && !(entry_valid[t] && trk_member[t] && (release_hold[t] || r > 0)))
          candidates.push_back(t);
      end
      if (candidates.size() == 0) break;
      pick = candidates[$urandom_range(candidates.size()-1)];
      release_valid[r] = 1'b1;
      release_trk[r] = trk_t'(pick);
      if (r > 0) seen_two_releases++;
      entry_release_at[pick] = -1;
      entry_free_cycle[pick] = cycle;
      if (trk_early[pick] && !entry_granted[pick]) seen_early_release++;
      trk_early[pick] = 1'b0;
      if (trk_err[pick]) begin
        trk_err[pick] = 1'b0;
      end else begin
        int line;
        line = entry_line[pick];
        if (queue_pos(line, pick) != 0)
          fail($sformatf("model released non-head tracker %0d", pick));
        void'(line_q[line].pop_front());
        entry_valid[pick] = 1'b0;
        line_release_cycle[line] = cycle;
        line_trk_release_cycle[line] = cycle;
        if (trk_member[pick]) begin
          trk_step_at[pick][StepRelease] = cycle;
          seen_member_steps++;
          if (stream_pos(pick) != 0)
            fail($sformatf("model released stream write %0d out of order", pick));
          if (trk_step_at[pick][StepComp] < 0)
            fail($sformatf("model released stream write %0d before Comp", pick));
          void'(stream_q[trk_stream[pick]].pop_front());
          for (int x = 0; x < NumSteps; x++)
          stream_left_step[trk_stream[pick]][x] = trk_step_at[pick][x];
          trk_member[pick] = 1'b0;
        end
        // count allocations that meet this release one or two cycles late
        if (line_q[line].size() > 0) begin
          int next;
          next = line_q[line][0];
          if (next < NumTrk && !entry_granted[next] && cycle - entry_since[next] inside {[1 : 2]})
            seen_race[cycle-entry_since[next]]++;
        end
        // count entries of this line that arrived one or two cycles before
        foreach (line_q[line][p]) begin
          int id;
          longint ago;
          id  = line_q[line][p];
          ago = cycle - entry_since[id];
          if (ago inside {[1 : 2]}) begin
            if (is_evict(id)) seen_evict_around[2-ago]++;
            else seen_alloc_around[2-ago]++;
          end
        end
      end
      // reuse the tracker at once for the allocation of this cycle
      if (new_trk >= 0 && !trk_err[pick] && $urandom_range(99) < reuse_pct) new_trk = pick;
    end

    // release one eviction entry that is due
    candidates.delete();
    for (int e = num_trk; e < num_entries; e++) begin
      if (entry_valid[e] && entry_release_at[e] >= 0 && entry_release_at[e] <= cycle)
        candidates.push_back(e);
    end
    if (candidates.size() > 0) begin
      int line;
      pick = candidates[$urandom_range(candidates.size()-1)];
      line = entry_line[pick];
      evict_release_valid = 1'b1;
      evict_release_idx = evict_t'(pick - NumTrk);
      stale_evict = pick - NumTrk;
      entry_release_at[pick] = -1;
      entry_free_cycle[pick] = cycle;
      entry_valid[pick] = 1'b0;
      if (queue_pos(line, pick) != 0)
        fail($sformatf("model released non-head %s", entry_name(pick)));
      void'(line_q[line].pop_front());
      line_release_cycle[line] = cycle;
    end

    // look up one head tracker; the model must agree that it is the head
    candidates.delete();
    for (int t = 0; t < num_trk; t++) begin
      if (entry_valid[t] && entry_granted[t] && !entry_looked[t] && !trk_rereport_owed[t]
          && entry_lookup_at[t] <= cycle && line_evict_cycle[entry_line[t]] < cycle - EvictQuiet)
        candidates.push_back(t);

      // Take a head whose wake is still queued, as the filter pipeline does
      // with a replay handed over in the cycle that the wait ended
      if (early_ok(t) && $urandom_range(99) < early_pct) candidates.push_back(t);
    end
    if (candidates.size() > 0) begin
      pick = candidates[$urandom_range(candidates.size()-1)];
      checks++;
      if (queue_pos(entry_line[pick], pick) != 0) begin
        fail($sformatf("tracker %0d looks up while not first on its line", pick));
      end
      lookup_valid = 1'b1;
      lookup_trk = trk_t'(pick);
      entry_looked[pick] = 1'b1;
      entry_release_at[pick] = cycle + 1 + longint'($urandom_range(12));
      trk_early[pick] = !entry_granted[pick];

      // release an early lookup at once, so that it races its own wake
      if (trk_early[pick]) entry_release_at[pick] = cycle + 1;
      // A stream write posts and sends Comp before it may release. Other
      // trackers sometimes post or send Comp too, which the unit ignores.
      if (trk_member[pick]) begin
        trk_plan_post[pick] = 1'b1;
        trk_plan_comp[pick] = 1'b1;
        trk_post_at[pick] = cycle + 1 + longint'($urandom_range(3));
        entry_release_at[pick] = -1;
      end else begin
        trk_plan_post[pick] = $urandom_range(99) < 30;
        trk_plan_comp[pick] = $urandom_range(99) < 30;
        trk_post_at[pick]   = cycle + 1 + longint'($urandom_range(3));
        trk_comp_at[pick]   = cycle + 1 + longint'($urandom_range(3));
      end
    end

    // take one post and one Comp a cycle, stream writes in their order
    begin
      int post_cands[$];
      int comp_cands[$];
      for (int t = 0; t < num_trk; t++) begin
        if (!entry_valid[t] || !entry_looked[t] || (lookup_valid && int'(lookup_trk) == t))
          continue;
        if (trk_plan_post[t] && trk_post_at[t] >= 0 && trk_post_at[t] <= cycle
            && !(trk_member[t] && post_hold[t]))
          post_cands.push_back(t);
        if (trk_plan_comp[t] && !trk_plan_post[t] && trk_comp_at[t] >= 0 && trk_comp_at[t] <= cycle
            && !(trk_member[t] && comp_hold[t]))
          comp_cands.push_back(t);
      end
      if (post_cands.size() > 0) begin
        pick = post_cands[$urandom_range(post_cands.size()-1)];
        post_valid = 1'b1;
        post_trk = trk_t'(pick);
        trk_plan_post[pick] = 1'b0;
        trk_post_at[pick] = -1;
        trk_comp_at[pick] = cycle + 1 + longint'($urandom_range(2));
        if (trk_member[pick]) begin
          trk_step_at[pick][StepPost] = cycle;
          seen_member_steps++;
        end else begin
          seen_other_steps++;
        end
      end
      if (comp_cands.size() > 0) begin
        pick = comp_cands[$urandom_range(comp_cands.size()-1)];
        comp_valid = 1'b1;
        comp_trk = trk_t'(pick);
        trk_plan_comp[pick] = 1'b0;
        trk_comp_at[pick] = -1;
        if (trk_member[pick]) begin
          trk_step_at[pick][StepComp] = cycle;
          entry_release_at[pick] = cycle + 1 + longint'($urandom_range(2));
          seen_member_steps++;
          if (post_valid) seen_step_same_cycle++;
        end else begin
          seen_other_steps++;
        end
      end
    end

    // eviction entries act once woken
    for (int e = num_trk; e < num_entries; e++) begin
      if (entry_valid[e] && entry_granted[e] && entry_release_at[e] < 0) begin
        entry_release_at[e] = cycle + 1 + longint'($urandom_range(8));
      end
    end

    // insert an eviction entry, at the head unless the head has looked up
    if (evict_id >= 0) begin
      int first;
      evict_ins_valid = 1'b1;
      evict_ins_idx = evict_t'(evict_id - NumTrk);
      evict_ins_addr = line_addr[evict_line];
      evict_addr[evict_ins_idx] = line_addr[evict_line];
      entry_valid[evict_id] = 1'b1;
      entry_line[evict_id] = evict_line;
      entry_granted[evict_id] = 1'b0;
      entry_looked[evict_id] = 1'b1;
      entry_since[evict_id] = cycle;
      entry_release_at[evict_id] = -1;
      line_evict_cycle[evict_line] = cycle;
      if (cycle - line_trk_release_cycle[evict_line] inside {[0 : 2]})
        seen_evict_around[2+cycle-line_trk_release_cycle[evict_line]]++;
      if (line_q[evict_line].size() == 0) begin
        seen_evict_alone++;
        line_q[evict_line].push_back(evict_id);
      end else begin
        first = line_q[evict_line][0];
        if (entry_looked[first]) begin
          seen_evict_behind++;
          if (entry_release_at[first] == cycle || entry_release_at[first] == cycle + 1)
            seen_evict_behind_release++;
          line_q[evict_line].insert(1, evict_id);
        end else begin
          // the tracker passed here must be re-reported as chained
          seen_evict_ahead++;
          line_q[evict_line].push_front(evict_id);
          if (!trk_rereport_owed[first]) trk_revoke_since[first] = cycle;
          trk_rereport_owed[first] = 1'b1;
          trk_displaced[first] = cycle;
        end
      end
    end

    // allocate a tracker; the eviction of this cycle is ahead of it
    if (new_trk >= 0) begin
      alloc_valid = 1'b1;
      alloc.trk = trk_t'(new_trk);
      alloc.req = '0;
      alloc.req.op = ($urandom_range(1)) ? ReqReadShared : ReqReadUnique;
      alloc.req.src = node_t'($urandom_range(NumCaching - 1));
      alloc.req.addr = line_addr[new_line];
      alloc.req.txn = txn_t'($urandom);
      alloc.req.stream = stream_t'($urandom_range(num_streams - 1));
      trk_member[new_trk] = 1'b0;
      trk_early[new_trk] = 1'b0;
      // I/O writes, and writes of a caching agent that belong to no stream
      if ($urandom_range(99) < stream_pct) begin
        alloc.req.op = ($urandom_range(1)) ? ReqWriteFull : ReqWritePartial;
        if ($urandom_range(99) < 90) alloc.req.src = node_t'(IoNode);
        trk_member[new_trk] = !new_err && alloc.req.src == node_t'(IoNode);
      end
      for (int x = 0; x < NumSteps; x++) trk_step_at[new_trk][x] = -1;
      trk_plan_post[new_trk] = 1'b0;
      trk_plan_comp[new_trk] = 1'b0;
      trk_post_at[new_trk]   = -1;
      trk_comp_at[new_trk]   = -1;
      if (trk_member[new_trk]) begin
        int s;
        s = int'(alloc.req.stream);
        trk_stream[new_trk] = s;
        trk_alloc_at[new_trk] = cycle;
        stream_q[s].push_back(new_trk);
        if (stream_q[s].size() > stream_max_in_flight[s])
          stream_max_in_flight[s] = stream_q[s].size();
      end
      alloc.err = new_err ? ReqErrOpcode : ReqOk;
      if (entry_free_cycle[new_trk] == cycle) seen_reuse++;
      entry_free_cycle[new_trk] = cycle;
      if (new_err) begin
        // the hazard unit ignores it, and its tracker still releases
        trk_err[new_trk] = 1'b1;
        entry_release_at[new_trk] = cycle + 1 + longint'($urandom_range(6));
        alloc.req.addr = line_addr[$urandom_range(num_lines-1)] ^ line_t'($urandom_range(1));
      end else begin
        if (line_q[new_line].size() == 0 && line_release_cycle[new_line] == cycle) seen_race[0]++;
        if (cycle - line_trk_release_cycle[new_line] inside {[0 : 2]})
          seen_alloc_around[2+cycle-line_trk_release_cycle[new_line]]++;

        if (evict_id >= 0 && evict_line == new_line) seen_evict_with_alloc++;
        entry_valid[new_trk] = 1'b1;
        entry_line[new_trk] = new_line;
        entry_granted[new_trk] = 1'b0;
        entry_looked[new_trk] = 1'b0;
        entry_since[new_trk] = cycle;
        entry_release_at[new_trk] = -1;
        entry_lookup_at[new_trk] = cycle + 1 + longint'($urandom_range(4));
        trk_res_pending[new_trk] = 1'b1;
        trk_ahead_at_alloc[new_trk] = line_q[new_line].size();
        trk_sticky[new_trk] = 1'b0;
        trk_rereport_owed[new_trk] = 1'b0;
        trk_displaced[new_trk] = -100;
        trk_revoke_since[new_trk] = -1;
        line_q[new_line].push_back(new_trk);
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------

  function automatic int active_entries();
    int n;
    n = 0;
    for (int i = 0; i < num_entries; i++) if (entry_valid[i]) n++;
    for (int t = 0; t < num_trk; t++) if (trk_err[t]) n++;
    return n;
  endfunction

  // one cycle: check the outputs, then drive the inputs, or hold reset
  task automatic step(input bit traffic);
    @(negedge clk);
    cycle++;
    if (rst_cycles > 0) begin
      rst_n = 1'b0;
      idle_inputs();
      rst_cycles--;
      return;
    end
    if (!rst_n) begin
      // leave reset with an allocation in the first cycle
      model_reset();
      rst_n = 1'b1;
      force_alloc = 1'b1;
    end
    check_outputs();
    drive_inputs(traffic);
    if (force_alloc && !alloc_valid) fail("no allocation in the first cycle after reset");
    force_alloc = 1'b0;
  endtask

  task automatic run_cycles(input int count, input bit traffic);
    for (int n = 0; n < count; n++) begin
      step(traffic);
      if (!traffic && rst_cycles == 0 && active_entries() == 0) break;
    end
  endtask

  task automatic drain(input string phase);
    run_cycles(DrainCycles, 1'b0);
    run_cycles(1, 1'b0);
    if (active_entries() != 0) begin
      fail($sformatf("%s: %0d entries never finished", phase, active_entries()));
    end else begin
      $display("[cycle %0d] %s: drained, %0d checks so far", cycle, phase, checks);
    end
  endtask

  task automatic pick_lines();
    // two lines differ only in the top bit, two only in the bottom bit
    line_addr[0] = {$urandom, $urandom};
    line_addr[1] = line_addr[0] ^ (line_t'(1) << (LineW - 1));
    line_addr[2] = {$urandom, $urandom};
    line_addr[3] = line_addr[2] ^ line_t'(1);
    for (int l = 4; l < NumLines; l++) line_addr[l] = {$urandom, $urandom} ^ line_t'(l);
  endtask

  initial begin
    num_trk = NumTrk;
    num_entries = NumEntries;
    num_lines = 4;
    num_streams = 2;
    stream_pct = 20;
    seen_member_steps = 0;
    seen_other_steps = 0;
    seen_stream_waits = 0;
    seen_step_same_cycle = 0;
    seen_two_releases = 0;
    seen_reuse = 0;
    for (int d = 0; d < 5; d++) begin
      seen_alloc_around[d] = 0;
      seen_evict_around[d] = 0;
    end
    reuse_pct = 30;
    early_pct = 0;
    seen_early_release = 0;
    for (int s = 0; s < NumStreamsUsed; s++) stream_max_in_flight[s] = 0;
    rst_cycles = 0;
    rst_n = 1'b0;
    force_alloc = 1'b0;
    idle_inputs();
    model_reset();
    pick_lines();
    foreach (evict_addr[e]) evict_addr[e] = line_addr[$urandom_range(num_lines-1)];
    stale_evict = -1;
    $display("tb_shn_hazard: %s build, %0d trackers, %0d eviction entries", BuildName, NumTrk,
             NumEvict);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // idle outputs after reset
    @(negedge clk);
    cycle++;
    if (hz_res_valid || wake_valid || evict_wake_valid || hz_chained != '0) begin
      fail("outputs active after reset");
    end

    $display("[cycle %0d] phase 1: heavy allocation on %0d lines", cycle, num_lines);
    alloc_pct = 60;
    evict_pct = 8;
    err_pct   = 10;
    race_pct  = 60;
    run_cycles(PhaseCycles, 1'b1);
    drain("phase 1");

    $display("[cycle %0d] phase 2: sparse traffic, eviction heavy", cycle);
    alloc_pct = 25;
    evict_pct = 20;
    race_pct  = 80;
    run_cycles(PhaseCycles, 1'b1);
    drain("phase 2");

    $display("[cycle %0d] phase 3: reset in mid-traffic", cycle);
    alloc_pct = 50;
    evict_pct = 10;
    run_cycles(PhaseCycles / 4, 1'b1);
    rst_cycles = 3;
    run_cycles(PhaseCycles / 4, 1'b1);
    drain("phase 3");

    // Most trackers are I/O writes of a few streams on many lines, so each
    // stream has many writes in flight and commits them back to back.
    $display("[cycle %0d] phase 4: I/O write streams on %0d lines", cycle, NumLines);
    num_lines  = NumLines;
    num_streams = NumStreamsUsed;
    alloc_pct  = 70;
    evict_pct  = 3;
    err_pct    = 5;
    race_pct   = 40;
    stream_pct = 90;
    run_cycles(PhaseCycles, 1'b1);
    drain("phase 4");

    $display("[cycle %0d] phase 5: reset with I/O writes in flight", cycle);
    run_cycles(PhaseCycles / 8, 1'b1);
    rst_cycles = 2;
    run_cycles(PhaseCycles / 8, 1'b1);
    drain("phase 5");

    // A request and an eviction on one busy line in every cycle, so that
    // both meet each release from two cycles before to two cycles after.
    $display("[cycle %0d] phase 6: one line, a request and an eviction every cycle", cycle);
    num_lines  = 1;
    num_streams = 2;
    alloc_pct  = 100;
    evict_pct  = 100;
    err_pct    = 5;
    race_pct   = 60;
    stream_pct = 10;
    reuse_pct  = 50;
    run_cycles(PhaseCycles / 2, 1'b1);
    drain("phase 6");

    // Heads look up before their wake has left and release in the next
    // cycle, so that a wake still queued meets the release of its tracker.
    $display("[cycle %0d] phase 7: lookups ahead of their wake, released at once", cycle);
    num_lines  = 2;
    alloc_pct  = 80;
    evict_pct  = 5;
    err_pct    = 0;
    race_pct   = 80;
    stream_pct = 0;
    reuse_pct  = 50;
    early_pct  = 50;
    run_cycles(PhaseCycles / 2, 1'b1);
    drain("phase 7");
    early_pct = 0;
    $display("[cycle %0d] phase 7: %0d trackers released with their wake still owed", cycle,
             seen_early_release);
    if (seen_early_release == 0) fail("no tracker was released with its wake still owed");

    $display("[cycle %0d] scenarios: race release +0 %0d, +1 %0d, +2 %0d", cycle, seen_race[0],
             seen_race[1], seen_race[2]);
    $display("[cycle %0d] scenarios: chained %0d, wakes %0d, eviction wakes %0d, re-reports %0d",
             cycle, seen_chained, seen_wakes, seen_evict_wakes, seen_rereport);
    $display(
        "[cycle %0d] evictions: alone %0d, ahead %0d, behind %0d, behind a releasing head %0d, with allocation %0d",
        cycle, seen_evict_alone, seen_evict_ahead, seen_evict_behind, seen_evict_behind_release,
        seen_evict_with_alloc);
    $display(
        "[cycle %0d] streams: %0d write steps, %0d other steps, %0d held steps, %0d post and Comp in one cycle",
        cycle, seen_member_steps, seen_other_steps, seen_stream_waits, seen_step_same_cycle);
    for (int s = 0; s < NumStreamsUsed; s++) begin
      $display("[cycle %0d] stream %0d: at most %0d writes in flight", cycle, s,
               stream_max_in_flight[s]);
      if (stream_max_in_flight[s] < InFlightGoal)
        fail($sformatf("stream %0d never had %0d writes in flight", s, InFlightGoal));
    end
    if (seen_member_steps == 0 || seen_other_steps == 0 || seen_stream_waits == 0)
      fail("a stream scenario was never reached");
    if (seen_race[0] == 0 || seen_race[1] == 0 || seen_race[2] == 0)
      fail("a release race was never reached");
    $display("[cycle %0d] releases: two in a cycle %0d, tracker reused in its release cycle %0d",
             cycle, seen_two_releases, seen_reuse);
    $display(
        "[cycle %0d] same-line requests at release -2..+2: %0d %0d %0d %0d %0d, evictions: %0d %0d %0d %0d %0d",
        cycle, seen_alloc_around[0], seen_alloc_around[1], seen_alloc_around[2],
        seen_alloc_around[3], seen_alloc_around[4], seen_evict_around[0], seen_evict_around[1],
        seen_evict_around[2], seen_evict_around[3], seen_evict_around[4]);
    if (seen_two_releases == 0 || seen_reuse == 0) fail("a release case was never reached");
    for (int d = 0; d < 5; d++) begin
      if (seen_alloc_around[d] == 0 || seen_evict_around[d] == 0)
        fail($sformatf("no request or eviction %0d cycles from a release", d - 2));
    end
    if (seen_evict_alone == 0 || seen_evict_ahead == 0 || seen_evict_behind == 0
        || seen_evict_behind_release == 0 || seen_evict_with_alloc == 0 || seen_rereport == 0)
      fail("an eviction scenario was never reached");

    if (errors == 0) begin
      $display("tb_shn_hazard: %0d checks in %0d cycles", checks, cycle);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

  // cycle watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired");
  end

endmodule
