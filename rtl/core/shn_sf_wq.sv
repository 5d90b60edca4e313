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
    // sets waiting, for the S0 hold
    output logic    [  Depth-1:0] entry_valid_o,
    output logic    [   SetW-1:0] entry_set_o  [Depth],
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

  // Entries stay in their slot from push to drain. The age matrix keeps the
  // drain order, so that no image is moved between slots.
  logic    [Depth-1:0] valid_q;
  logic    [ SetW-1:0] set_q     [Depth];
  sf_set_t             word_q    [Depth];
  logic    [Depth-1:0] older_q   [Depth];
  logic    [Depth-1:0] drainable;
  logic    [Depth-1:0] drain;
  logic    [Depth-1:0] free;
  logic    [Depth-1:0] fill;

  assign entry_valid_o = valid_q;
  assign entry_set_o   = set_q;

  // Drain the oldest entry whose bank is not read
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      drainable[i] = valid_q[i] && !(rd_valid_i && set_q[i][BankW-1:0] == rd_bank_i);
    end
    for (int i = 0; i < Depth; i++) begin
      drain[i] = drainable[i] && !(|(drainable & older_q[i]));
    end
  end

  always_comb begin
    wr_set_o  = '0;
    wr_word_o = '0;
    for (int i = 0; i < Depth; i++) begin
      wr_set_o |= drain[i] ? set_q[i] : '0;
      wr_word_o |= drain[i] ? word_q[i] : '0;
    end
  end

  assign wr_valid_o = |drainable;

  // Mark the banks held
  always_comb begin
    bank_held_o = '0;
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i]) bank_held_o[set_q[i][BankW-1:0]] = 1'b1;
    end
  end

  assign full_o = &valid_q;

  // Push into the lowest free slot, which may be the one drained now
  assign free   = ~valid_q | drain;

  always_comb begin
    fill = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (free[i]) fill = Depth'(1) << i;
    end
    if (!push_i) fill = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int i = 0; i < Depth; i++) older_q[i] <= '0;
    end else begin
      valid_q <= (valid_q & ~drain) | fill;
      // Record the entries pushed before each one
      for (int i = 0; i < Depth; i++) begin
        if (fill[i]) older_q[i] <= valid_q & ~drain;
        else older_q[i] <= older_q[i] & ~fill;
      end
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (fill[i]) begin
        set_q[i]  <= push_set_i;
        word_q[i] <= push_word_i;
      end
    end
  end

  `SHN_ASSERT(wq_no_overflow_a, !(push_i && free == '0))
  `SHN_ASSERT(wq_full_drains_a, !(full_o && rd_valid_i && bank_held_o[rd_bank_i]))
  `SHN_ASSERT_ONEHOT0(wq_one_drain_a, drain)
  `SHN_ASSERT_KNOWN(wq_valid_known_a, valid_q)

endmodule
