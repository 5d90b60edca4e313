// Filter write queue
module shn_sf_wq
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter  int Depth = 4,
    localparam int Slots = Depth + 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // set image from S5
    input  logic                  push_i,
    input  logic    [   SetW-1:0] push_set_i,
    input  sf_set_t               push_word_i,
    // sets waiting, for the S0 hold
    output logic    [  Slots-1:0] entry_valid_o,
    output logic    [   SetW-1:0] entry_set_o  [Slots],
    // bank read by S0 this cycle
    input  logic                  rd_valid_i,
    input  logic    [  BankW-1:0] rd_bank_i,
    // bank write, with the word in the cycle after the request
    output logic                  wr_valid_o,
    output logic    [   SetW-1:0] wr_set_o,
    output sf_set_t               wr_word_o,
    // occupancy
    output logic                  full_o,
    output logic    [SfBanks-1:0] bank_held_o
);

  `include "shn_assert.svh"

  localparam int CountW = $clog2(Slots + 1);

  // Entries stay in their slot from push to drain, and the age matrix keeps
  // the drain order. A slot drives the bank write data in the cycle after its
  // drain, so it takes no push in the drain cycle, and the slot above the
  // queue depth takes it instead.
  logic    [ Slots-1:0] valid_q;
  logic    [ Slots-1:0] sending_q;
  logic    [  SetW-1:0] set_q     [Slots];
  sf_set_t              word_q    [Slots];
  logic    [ Slots-1:0] older_q   [Slots];
  logic    [ Slots-1:0] drainable;
  logic    [ Slots-1:0] drain;
  logic    [ Slots-1:0] free;
  logic    [ Slots-1:0] fill;
  logic    [CountW-1:0] count;

  assign entry_valid_o = valid_q;
  assign entry_set_o   = set_q;

  // Drain the oldest entry whose bank is not read
  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      drainable[i] = valid_q[i] && !(rd_valid_i && set_q[i][BankW-1:0] == rd_bank_i);
    end
    for (int i = 0; i < Slots; i++) begin
      drain[i] = drainable[i] && !(|(drainable & older_q[i]));
    end
  end

  always_comb begin
    wr_set_o  = '0;
    wr_word_o = '0;
    for (int i = 0; i < Slots; i++) begin
      wr_set_o |= drain[i] ? set_q[i] : '0;
      wr_word_o |= sending_q[i] ? word_q[i] : '0;
    end
  end

  assign wr_valid_o = |drainable;

  // Mark the banks held
  always_comb begin
    bank_held_o = '0;
    for (int i = 0; i < Slots; i++) begin
      if (valid_q[i]) bank_held_o[set_q[i][BankW-1:0]] = 1'b1;
    end
  end

  // Count the waiting entries
  always_comb begin
    count = '0;
    for (int i = 0; i < Slots; i++) count += CountW'(valid_q[i]);
  end

  assign full_o = int'(count) >= Depth;

  // Push into the lowest free slot
  assign free   = ~valid_q;

  always_comb begin
    fill = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (free[i]) fill = Slots'(1) << i;
    end
    if (!push_i) fill = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      sending_q <= '0;
      for (int i = 0; i < Slots; i++) older_q[i] <= '0;
    end else begin
      valid_q   <= (valid_q & ~drain) | fill;
      sending_q <= drain;

      // Record the entries pushed before each one
      for (int i = 0; i < Slots; i++) begin
        if (fill[i]) older_q[i] <= valid_q & ~drain;
        else older_q[i] <= older_q[i] & ~fill;
      end
    end
  end

  for (genvar i = 0; i < Slots; i++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (fill[i]) begin
        set_q[i]  <= push_set_i;
        word_q[i] <= push_word_i;
      end
    end
  end

  `SHN_ASSERT(wq_no_overflow_a, !(push_i && free == '0))
  `SHN_ASSERT(wq_depth_a, int'(count) <= Depth)
  `SHN_ASSERT(wq_full_drains_a, !(full_o && rd_valid_i && bank_held_o[rd_bank_i]))
  `SHN_ASSERT_ONEHOT0(wq_one_drain_a, drain)
  `SHN_ASSERT_KNOWN(wq_valid_known_a, {valid_q, sending_q})

endmodule
