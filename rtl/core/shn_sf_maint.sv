// Filter maintenance decision
module shn_sf_maint
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    // operation and its set, after correction
    input  maint_op_e              kind_i,
    input  logic      [  WayW-1:0] way_i,
    input  agent_t                 agent_i,
    input  sf_way_t   [SfWays-1:0] ways_i,
    input  logic      [SfWays-1:0] ded_i,
    // removal
    output logic                   evict_o,
    output logic      [  WayW-1:0] way_o,
    output sf_entry_t              victim_o,
    output sf_entry_t              next_o,
    output logic                   more_o
);

  `include "shn_assert.svh"

  logic      [SfWays-1:0] valid;
  logic      [SfWays-1:0] owns;
  logic      [SfWays-1:0] precise;
  logic      [SfWays-1:0] coarse;
  logic      [SfWays-1:0] records;
  logic      [SfWays-1:0] others;
  logic      [  WayW-1:0] first;
  logic                   pick_owns;
  logic                   pick_precise;
  logic                   pick_coarse;
  sf_entry_t              entry;
  shr_t                   removed;

  // Find every way that records the agent
  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      valid[w] = !ded_i[w] && ways_i[w].entry.state != SfI;
      owns[w] = (ways_i[w].entry.state == SfE || ways_i[w].entry.state == SfO) &&
          ways_i[w].entry.owner == agent_i;
      precise[w] = (ways_i[w].entry.state == SfS || ways_i[w].entry.state == SfO) &&
          shr_precise(ways_i[w].entry.sharers, agent_i);
      coarse[w] = (ways_i[w].entry.state == SfS || ways_i[w].entry.state == SfO) &&
          shr_coarse(ways_i[w].entry.sharers) && shr_mask(ways_i[w].entry.sharers) [agent_i];
      records[w] = valid[w] && (owns[w] || precise[w] || coarse[w]);
    end
  end

  // Pick the lowest recording way, and see whether another one is left
  always_comb begin
    first = '0;
    for (int w = SfWays - 1; w >= 0; w--) begin
      if (records[w]) first = WayW'(w);
    end
    others = records & (records - 1'b1);
  end

  assign way_o = (kind_i == MaintFlushWay) ? way_i : first;
  assign entry = ways_i[way_o].entry;
  assign pick_owns = owns[way_o];
  assign pick_precise = precise[way_o];
  assign pick_coarse = coarse[way_o];
  assign removed = shr_remove(entry.sharers, agent_i);

  // Build the victim and the entry left behind
  always_comb begin
    victim_o = entry;
    next_o   = '0;
    if (kind_i == MaintFlushWay) begin
      evict_o = valid[way_i];
      more_o  = 1'b0;
    end else begin
      evict_o = |records;
      more_o  = |others;
      if (!pick_coarse && pick_owns) begin
        // Recall the agent's ownership and keep the sharers
        victim_o.state   = SfE;
        victim_o.sharers = '0;
        if (entry.state == SfO) begin
          next_o.tag     = entry.tag;
          next_o.state   = SfS;
          next_o.sharers = entry.sharers;
        end
      end else if (!pick_coarse && pick_precise) begin
        // Invalidate the agent's copy and keep the other holders
        victim_o.state   = SfS;
        victim_o.owner   = '0;
        victim_o.sharers = shr_single(agent_i);
        next_o           = entry;
        next_o.sharers   = removed;
        if (shr_empty(removed)) begin
          next_o.state = (entry.state == SfO) ? SfE : SfI;
          if (entry.state == SfS) next_o = '0;
        end
      end
    end
  end

  `SHN_ASSERT_COMB(more_needs_evict_a, !more_o || evict_o)
  `SHN_ASSERT_COMB(way_records_agent_a, kind_i == MaintFlushWay || !evict_o || records[way_o])
  `SHN_ASSERT_COMB(flush_keeps_nothing_a, kind_i != MaintFlushWay || next_o == '0)

endmodule
