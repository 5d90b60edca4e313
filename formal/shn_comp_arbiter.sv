// Tracker arbiter service harness
module shn_comp_arbiter
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int NumBounds = 3,
    parameter int ReadyBounds[NumBounds] = '{2, 3, 4}
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [NumBounds-1:0][NumTrk-1:0] req_i,
    input logic [NumBounds-1:0][NumTrk-1:0] info_i,
    input logic [NumBounds-1:0]             ready_i
);

  localparam int TimerW = 5;

  logic [NumBounds-1:0] service_bad;
  logic [NumBounds-1:0] inv_bad;
  logic [NumBounds-1:0] late;
  logic [NumBounds-1:0] stall_due;
  logic [NumBounds-1:0][NumTrk-1:0] sent_all;
  logic [NumBounds-1:0][NumTrk-1:0][TimerW-1:0] wait_all;

  // One arbiter for each bound on its taker's ready. A taker holds its
  // ready low for at most ReadyBound - 1 cycles, and a request held from
  // the start of a cycle is then sent by the end of its ServiceBound-th
  // cycle.
  for (genvar b = 0; b < NumBounds; b++) begin : gen_bound
    localparam int ReadyBound = ReadyBounds[b];
    localparam int ServiceBound = 5 * ReadyBound;

    logic rd_en;
    trk_t rd_idx;
    logic valid;
    trk_t idx;
    logic [0:0] info;
    logic [NumTrk-1:0] sent;
    logic unused_outputs;

    shn_tracker_arb #(
        .NumReq   (NumTrk),
        .InfoW    (1),
        .GroupSize(16)
    ) u_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (req_i[b]),
        .info_i  (info_i[b]),
        .rd_en_o (rd_en),
        .rd_idx_o(rd_idx),
        .valid_o (valid),
        .idx_o   (idx),
        .info_o  (info),
        .ready_i (ready_i[b]),
        .sent_o  (sent)
    );

    assign unused_outputs = ^{rd_en, rd_idx, idx, info};

    // Count the cycles the output has stalled and each request has waited
    logic [TimerW-1:0] stall_q;
    logic [NumTrk-1:0][TimerW-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall_q <= '0;
        wait_q  <= '0;
      end else begin
        stall_q <= valid && !ready_i[b] ? stall_q + TimerW'(1) : '0;
        for (int r = 0; r < NumTrk; r++) begin
          wait_q[r] <= req_i[b][r] && !sent[r] ? wait_q[r] + TimerW'(1) : '0;
        end
      end
    end

    assign stall_due[b] = valid && stall_q >= TimerW'(ReadyBound - 1);
    assign sent_all[b] = sent;
    assign wait_all[b] = wait_q;
    assign late[b] = wait_q[0] == TimerW'(ServiceBound - 1);

    always_comb begin
      service_bad[b] = 1'b0;
      for (int r = 0; r < NumTrk; r++) begin
        if (wait_q[r] >= TimerW'(ServiceBound)) service_bad[b] = 1'b1;
      end
    end

    // Tie the requests held in the pipeline to the group and output
    // registers, and keep the output stall within its bound
    always_comb begin
      inv_bad[b] = 1'b0;
      for (int r = 0; r < NumTrk; r++) begin
        if (u_arb.in_pipe[r] != ((u_arb.group_valid_q[0] && u_arb.group_local_q[0] == trk_t'(r)) ||
                                 (u_arb.out_valid_q && u_arb.out_idx_q == trk_t'(r)))) begin
          inv_bad[b] = 1'b1;
        end
      end
      if (u_arb.group_valid_q[0] && u_arb.out_valid_q &&
          u_arb.group_local_q[0] == u_arb.out_idx_q) begin
        inv_bad[b] = 1'b1;
      end
      if (stall_q >= TimerW'(ReadyBound)) inv_bad[b] = 1'b1;
      if (!valid && stall_q != '0) inv_bad[b] = 1'b1;
    end
  end

`ifdef FORMAL
  // Start in reset for one cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Take each output within its ready bound
  always_comb begin
    if (!init_q) begin
      for (int b = 0; b < NumBounds; b++) begin
        if (stall_due[b]) assume (ready_i[b]);
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      p_arbiter_service : assert (service_bad == '0);
      p_arbiter_inv : assert (inv_bad == '0);
      c_arbiter_late : cover (&late);
    end
  end
`endif

`ifndef SYNTHESIS
  a_arbiter_service :
  assert property (@(posedge clk_i) disable iff (!rst_ni) service_bad == '0)
  else $error("%m: a held request waited past its service bound");

  a_arbiter_invariant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_bad == '0)
  else $error("%m: the requests in the pipeline differ from the arbiter registers");
`endif

endmodule
