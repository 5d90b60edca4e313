// Filter LRU way select
module shn_sf_victim
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic [  LruW-1:0] lru_i,
    input  logic [SfWays-1:0] cand_i,
    output logic [  WayW-1:0] way_o
);

  `include "shn_assert.svh"

  logic [SfWays-1:0] older[SfWays];
  logic [SfWays-1:0] pick;

  // Expand the pair bits, older[v][u] meaning way v was used before way u
  always_comb begin
    int idx;
    idx = 0;
    for (int v = 0; v < SfWays; v++) older[v] = '0;
    for (int i = 0; i < SfWays; i++) begin
      for (int j = i + 1; j < SfWays; j++) begin
        older[j][i] = lru_i[idx];
        older[i][j] = !lru_i[idx];
        idx++;
      end
    end
  end

  // Pick the candidate older than every other candidate
  always_comb begin
    for (int v = 0; v < SfWays; v++) begin
      pick[v] = cand_i[v] && ((older[v] | ~cand_i | (SfWays'(1) << v)) == '1);
    end
  end

  always_comb begin
    way_o = '0;
    for (int v = 0; v < SfWays; v++) begin
      if (pick[v]) way_o = WayW'(v);
    end
  end

  `SHN_ASSERT_COMB(one_pick_a, $onehot0(pick))
  `SHN_ASSERT_COMB(pick_is_candidate_a, (pick & ~cand_i) == '0)
  `SHN_ASSERT_COMB(way_picked_a, pick == '0 || pick[way_o])

endmodule
