// Reset synchronizer
module shn_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "shn_assert.svh"

  logic [1:0] sync_q;

  // assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_no = sync_q[1];

  `SHN_ASSERT(release_held_a, rst_no |=> rst_no)
  `SHN_ASSERT(release_in_order_a, !rst_no || sync_q[0])

endmodule
