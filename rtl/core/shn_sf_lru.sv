// Filter LRU update
module shn_sf_lru
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic [LruW-1:0] lru_i,
    input  logic            touch_i,
    input  logic [WayW-1:0] way_i,
    output logic [LruW-1:0] lru_o
);

  `include "shn_assert.svh"

  // Pair (i, j) with i < j has one bit, set when way i was used after way j.
  always_comb begin
    int idx;
    lru_o = lru_i;
    idx   = 0;
    for (int i = 0; i < SfWays; i++) begin
      for (int j = i + 1; j < SfWays; j++) begin
        if (touch_i && int'(way_i) == i) lru_o[idx] = 1'b1;
        if (touch_i && int'(way_i) == j) lru_o[idx] = 1'b0;
        idx++;
      end
    end
  end

  `SHN_ASSERT_COMB(idle_unchanged_a, touch_i || lru_o == lru_i)
  `SHN_ASSERT_COMB(touch_bounded_a, $countones(lru_o ^ lru_i) <= SfWays - 1)

endmodule
