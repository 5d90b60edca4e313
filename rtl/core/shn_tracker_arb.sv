// Two-level tracker arbiter
module shn_tracker_arb #(
    parameter int NumReq = 128,
    parameter int InfoW = 1,
    parameter int GroupSize = 16,
    localparam int IdxW = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [NumReq-1:0]            req_i,
    input  logic [NumReq-1:0][InfoW-1:0] info_i,
    // field read for the winner, data due with the output
    output logic                         rd_en_o,
    output logic [  IdxW-1:0]            rd_idx_o,
    // winner
    output logic                         valid_o,
    output logic [  IdxW-1:0]            idx_o,
    output logic [ InfoW-1:0]            info_o,
    input  logic                         ready_i,
    output logic [NumReq-1:0]            sent_o
);

  `include "shn_assert.svh"

  localparam int GroupReq = (NumReq < GroupSize) ? NumReq : GroupSize;
  localparam int NumGroups = (NumReq + GroupReq - 1) / GroupReq;
  localparam int GroupIdxW = (GroupReq > 1) ? $clog2(GroupReq) : 1;
  localparam int GroupSelW = (NumGroups > 1) ? $clog2(NumGroups) : 1;

  // Only whole groups are supported. A group register then holds a local
  // index, and the field read address stays in range even before reset.
  if (NumGroups * GroupReq != NumReq) begin : gen_whole_groups
    $error("NumReq must be a multiple of GroupSize");
  end

  // requests not already in the pipeline
  logic [NumReq-1:0] in_pipe;
  logic [NumReq-1:0] open_req;

  // first level, one register per group
  logic [NumGroups-1:0] group_valid_q;
  logic [NumGroups-1:0][GroupIdxW-1:0] group_local_q;
  logic [NumGroups-1:0][IdxW-1:0] group_idx;
  logic [NumGroups-1:0][InfoW-1:0] group_info_q;
  logic [NumGroups-1:0] group_load;
  logic [NumGroups-1:0] group_take;
  logic [NumGroups-1:0][GroupIdxW-1:0] group_local_d;
  logic [NumGroups-1:0][IdxW-1:0] group_idx_d;
  logic [NumGroups-1:0][InfoW-1:0] group_info_d;

  // second level and output register
  logic top_valid;
  logic [GroupSelW-1:0] top_sel;
  logic advance;
  logic out_valid_q;
  logic [IdxW-1:0] out_idx_q;
  logic [InfoW-1:0] out_info_q;

  // Decode the group and output registers rather than keep a pending flop
  // per request, because a request is in the pipeline exactly while one of
  // them holds it.
  always_comb begin
    in_pipe = '0;
    for (int g = 0; g < NumGroups; g++) begin
      if (group_valid_q[g]) in_pipe[group_idx[g]] = 1'b1;
    end
    if (out_valid_q) in_pipe[out_idx_q] = 1'b1;
  end

  assign open_req = req_i & ~in_pipe;

  // pick one request per group
  for (genvar g = 0; g < NumGroups; g++) begin : gen_group
    logic pick_valid;
    logic [GroupIdxW-1:0] pick_idx;

    shn_tracker_rr #(
        .NumReq(GroupReq)
    ) u_rr (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (open_req[g*GroupReq+:GroupReq]),
        .take_i (group_load[g]),
        .valid_o(pick_valid),
        .idx_o  (pick_idx)
    );

    assign group_load[g]    = pick_valid && (!group_valid_q[g] || group_take[g]);
    assign group_local_d[g] = pick_idx;
    assign group_idx_d[g]   = IdxW'(g * GroupReq + int'(pick_idx));
    assign group_idx[g]     = IdxW'(g * GroupReq + int'(group_local_q[g]));
    assign group_info_d[g]  = info_i[g*GroupReq+int'(pick_idx)];
  end

  always_comb begin
    sent_o = '0;
    if (out_valid_q && ready_i) sent_o[out_idx_q] = 1'b1;
  end

  // pick one group when the output can move
  shn_tracker_rr #(
      .NumReq(NumGroups)
  ) u_top_rr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (group_valid_q),
      .take_i (advance),
      .valid_o(top_valid),
      .idx_o  (top_sel)
  );

  assign advance = !out_valid_q || ready_i;

  always_comb begin
    group_take = '0;
    if (advance && top_valid) group_take[top_sel] = 1'b1;
  end

  assign rd_en_o  = advance && top_valid;
  assign rd_idx_o = group_idx[top_sel];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
      group_local_q <= '0;
      group_info_q  <= '0;
      out_valid_q   <= 1'b0;
      out_idx_q     <= '0;
      out_info_q    <= '0;
    end else begin
      for (int g = 0; g < NumGroups; g++) begin
        if (group_load[g]) begin
          group_valid_q[g] <= 1'b1;
          group_local_q[g] <= group_local_d[g];
          group_info_q[g]  <= group_info_d[g];
        end else if (group_take[g]) begin
          group_valid_q[g] <= 1'b0;
        end
      end
      if (advance) begin
        out_valid_q <= top_valid;
        out_idx_q   <= group_idx[top_sel];
        out_info_q  <= group_info_q[top_sel];
      end
    end
  end

  assign valid_o = out_valid_q;
  assign idx_o   = out_idx_q;
  assign info_o  = out_info_q;

`ifndef SYNTHESIS
  // Model the pending set and check the decode against it
  logic [NumReq-1:0] captured;
  logic [NumReq-1:0] pending_q;

  always_comb begin
    captured = '0;
    for (int g = 0; g < NumGroups; g++) begin
      if (group_load[g]) captured[group_idx_d[g]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pending_q <= '0;
    else pending_q <= (pending_q | captured) & ~sent_o;
  end

  `SHN_ASSERT(capture_not_pending_a, (captured & pending_q) == '0)
  `SHN_ASSERT(sent_was_pending_a, (sent_o & ~pending_q) == '0)
  `SHN_ASSERT(in_pipe_pending_a, in_pipe == pending_q)
`endif
  `SHN_ASSERT_STABLE(out_stable_a, valid_o, ready_i, {idx_o, info_o})

endmodule
