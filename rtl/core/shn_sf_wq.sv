// Filter write queue
module shn_sf_wq
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int Depth = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // set image from S5
    input  logic                  push_i,
    input  logic    [   SetW-1:0] push_set_i,
    input  sf_set_t               push_word_i,
    // newest image of a set, for S1
    input  logic    [   SetW-1:0] fwd_set_i,
    output logic                  fwd_hit_o,
    output sf_set_t               fwd_word_o,
    // bank read by S0 this cycle
    input  logic                  rd_valid_i,
    input  logic    [  BankW-1:0] rd_bank_i,
    // bank write
    output logic                  wr_valid_o,
    output logic    [   SetW-1:0] wr_set_o,
    output sf_set_t               wr_word_o,
    // occupancy
    output logic                  full_o,
    output logic    [SfBanks-1:0] bank_held_o
);

  `include "shn_assert.svh"

  localparam int IdxW = $clog2(Depth);

  // Entry 0 is the oldest, and the queue closes up behind a drained entry.
  logic    [Depth-1:0] valid_q;
  logic    [ SetW-1:0] set_q     [Depth];
  sf_set_t             word_q    [Depth];
  logic    [Depth-1:0] valid_d;
  logic    [ SetW-1:0] set_d     [Depth];
  sf_set_t             word_d    [Depth];
  logic    [Depth-1:0] drainable;
  logic    [ IdxW-1:0] drain_idx;
  logic    [ IdxW-1:0] fwd_idx;
  logic    [Depth-1:0] fwd_match;
  logic    [Depth-1:0] kept;

  // Find the newest image of the set
  always_comb begin
    fwd_idx = '0;
    for (int i = 0; i < Depth; i++) begin
      fwd_match[i] = valid_q[i] && set_q[i] == fwd_set_i;
      if (fwd_match[i]) fwd_idx = IdxW'(i);
    end
  end

  assign fwd_hit_o  = |fwd_match;
  assign fwd_word_o = word_q[fwd_idx];

  // Drain the oldest entry whose bank is not read
  always_comb begin
    drain_idx = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      drainable[i] = valid_q[i] && !(rd_valid_i && set_q[i][BankW-1:0] == rd_bank_i);
      if (drainable[i]) drain_idx = IdxW'(i);
    end
  end

  assign wr_valid_o = |drainable;
  assign wr_set_o   = set_q[drain_idx];
  assign wr_word_o  = word_q[drain_idx];

  // Mark the banks held
  always_comb begin
    bank_held_o = '0;
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i]) bank_held_o[set_q[i][BankW-1:0]] = 1'b1;
    end
  end

  assign full_o = &valid_q;

  // Close up behind the drained entry, then append
  always_comb begin
    int n;
    for (int i = 0; i < Depth; i++) kept[i] = valid_q[i] && !(wr_valid_o && IdxW'(i) == drain_idx);
    n = 0;
    valid_d = '0;
    for (int i = 0; i < Depth; i++) begin
      set_d[i]  = set_q[i];
      word_d[i] = word_q[i];
    end
    for (int i = 0; i < Depth; i++) begin
      if (kept[i]) begin
        valid_d[n] = 1'b1;
        set_d[n]   = set_q[i];
        word_d[n]  = word_q[i];
        n++;
      end
    end
    if (push_i && n < Depth) begin
      valid_d[n] = 1'b1;
      set_d[n]   = push_set_i;
      word_d[n]  = push_word_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      set_q[i]  <= set_d[i];
      word_q[i] <= word_d[i];
    end
  end

  `SHN_ASSERT(wq_no_overflow_a, !(push_i && full_o && !wr_valid_o))
  `SHN_ASSERT(wq_full_drains_a, !(full_o && rd_valid_i && bank_held_o[rd_bank_i]))
  `SHN_ASSERT_KNOWN(wq_valid_known_a, valid_q)

endmodule
