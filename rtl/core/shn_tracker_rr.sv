// Round-robin arbiter
module shn_tracker_rr #(
    parameter  int NumReq = 16,
    localparam int IdxW   = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [NumReq-1:0] req_i,
    input  logic              take_i,
    output logic              valid_o,
    output logic [  IdxW-1:0] idx_o
);

  `include "shn_assert.svh"

  logic [  IdxW-1:0] last_q;
  logic [NumReq-1:0] above;
  logic [NumReq-1:0] masked;
  logic [  IdxW-1:0] masked_idx;
  logic [  IdxW-1:0] lowest_idx;

  // lowest request past the last winner, else the lowest overall
  always_comb begin
    for (int i = 0; i < NumReq; i++) above[i] = i > int'(last_q);
    masked = req_i & above;
    masked_idx = '0;
    lowest_idx = '0;
    for (int i = NumReq - 1; i >= 0; i--) begin
      if (masked[i]) masked_idx = IdxW'(i);
      if (req_i[i]) lowest_idx = IdxW'(i);
    end
  end

  assign valid_o = |req_i;
  assign idx_o   = (|masked) ? masked_idx : lowest_idx;

  // remember the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_q <= IdxW'(NumReq - 1);
    else if (take_i && valid_o) last_q <= idx_o;
  end

  `SHN_ASSERT(grant_requested_a, !valid_o || req_i[idx_o])

endmodule
