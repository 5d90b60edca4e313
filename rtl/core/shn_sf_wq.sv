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
    // sets waiting, for the S0 hold and the queue read
    output logic    [  Slots-1:0] entry_valid_o,
    output logic    [   SetW-1:0] entry_set_o      [Slots],
    // bank read by S0 this cycle, and the slot read in its place
    input  logic                  rd_valid_i,
    input  logic    [  BankW-1:0] rd_bank_i,
    input  logic                  rd_queued_i,
    input  logic    [  Slots-1:0] rd_slot_i,
    // bank write
    output logic                  wr_valid_o,
    output logic    [   SetW-1:0] wr_set_o,
    // second bank write, the oldest entry outside the head's bank
    output logic                  wr_second_valid_o,
    output logic    [   SetW-1:0] wr_second_set_o,
    // images of both read ports in the cycle of the bank request, and the
    // bank that takes the other port's image
    output sf_set_t               head_word_o,
    output sf_set_t               other_word_o,
    output logic    [SfBanks-1:0] other_sel_o,
    // image of a queue read, two cycles after the read
    output sf_set_t               read_word_o,
    // occupancy
    output logic                  full_o,
    output logic    [SfBanks-1:0] bank_held_o
);

  `include "shn_assert.svh"

  localparam int IdxW = $clog2(Slots);
  localparam int CountW = $clog2(Slots + 1);

  // Entries stay in their slot from push to drain, and the age matrix keeps
  // the order. The oldest entry whose bank S0 does not read drains, which is
  // either the oldest entry or, when S0 reads its bank, the oldest entry of
  // another bank. Both are chosen a cycle ahead, so that the read ports of
  // the images are addressed from registers alone. When the head drains,
  // the oldest entry of another bank drains with it unless S0 reads that
  // bank. One drain a cycle only matches the push rate, so on random banks
  // the queue fills and each S0 stall it causes is lost. A slot drained now
  // is not free until the next cycle, so the queue has one slot more than
  // its depth.
  //
  // A lookup of a queued set reads its image in the next cycle through the
  // other read port, which then serves no drain unless its candidate is
  // that same entry. Sharing the port saves a third read mux as wide as the
  // set word. The lookup still reads the bank, which keeps the entry from
  // draining and its slot from refilling before the image is read.
  logic [  Slots-1:0] valid_q;
  logic [   SetW-1:0] set_q         [Slots];
  logic [  Slots-1:0] older_q       [Slots];
  logic [   IdxW-1:0] head_q;
  logic [   IdxW-1:0] other_q;
  logic               other_valid_q;
  logic [   IdxW-1:0] fill_q;
  logic [   IdxW-1:0] other_slot_q;
  logic [SfBanks-1:0] other_sel_q;
  logic               read_q;
  logic [  Slots-1:0] valid_d;
  logic [  Slots-1:0] older_d       [Slots];
  logic [  BankW-1:0] bank_d        [Slots];
  logic [  Slots-1:0] other_bank_d;
  logic [   IdxW-1:0] head_d;
  logic [   IdxW-1:0] other_d;
  logic               other_valid_d;
  logic [SfBanks-1:0] other_sel_d;
  logic [   IdxW-1:0] fill_d;
  logic               head_valid;
  logic               head_read;
  logic               take_other;
  logic               other_read;
  logic               other_free;
  logic               other_ok;
  logic [   IdxW-1:0] rd_index;
  logic [   IdxW-1:0] drain_index;
  logic [  Slots-1:0] drain;
  logic [  Slots-1:0] fill;
  logic [ CountW-1:0] count;

  assign entry_valid_o     = valid_q;
  assign entry_set_o       = set_q;

  // Leave the other port to a queue read of the last cycle
  assign other_free        = other_slot_q == other_q;
  assign other_ok          = other_valid_q && other_free;

  // Pick the drain past a read of the head's bank
  assign head_valid        = valid_q[head_q];
  assign head_read         = rd_valid_i && set_q[head_q][BankW-1:0] == rd_bank_i;
  assign take_other        = head_read && other_ok;
  assign drain_index       = take_other ? other_q : head_q;
  assign wr_set_o          = set_q[drain_index];
  assign wr_valid_o        = head_valid && (!head_read || other_ok);

  // Drain the other bank's oldest entry beside the head
  assign other_read        = rd_valid_i && set_q[other_q][BankW-1:0] == rd_bank_i;
  assign wr_second_valid_o = head_valid && !head_read && other_ok && !other_read;
  assign wr_second_set_o   = set_q[other_q];

  // Find the slot of a queue read
  always_comb begin
    rd_index = '0;
    for (int i = 0; i < Slots; i++) begin
      if (rd_slot_i[i]) rd_index = IdxW'(i);
    end
  end

  always_comb begin
    drain = '0;
    fill  = '0;
    if (wr_valid_o) drain[drain_index] = 1'b1;
    if (wr_second_valid_o) drain[other_q] = 1'b1;
    if (push_i) fill[fill_q] = 1'b1;
  end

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

  // Find the next cycle's oldest entry and lowest free slot
  always_comb begin
    valid_d = (valid_q & ~drain) | fill;
    head_d  = head_q;
    fill_d  = fill_q;
    for (int i = 0; i < Slots; i++) begin
      older_d[i] = fill[i] ? (valid_q & ~drain) : (older_q[i] & ~fill);
      bank_d[i]  = fill[i] ? push_set_i[BankW-1:0] : set_q[i][BankW-1:0];
    end
    for (int i = 0; i < Slots; i++) begin
      if (valid_d[i] && !(|(valid_d & older_d[i]))) head_d = IdxW'(i);
    end
    for (int i = Slots - 1; i >= 0; i--) begin
      if (!valid_d[i]) fill_d = IdxW'(i);
    end
  end

  // Find the next cycle's oldest entry outside the head's bank
  always_comb begin
    other_d       = head_d;
    other_valid_d = 1'b0;
    for (int i = 0; i < Slots; i++) begin
      other_bank_d[i] = valid_d[i] && bank_d[i] != bank_d[head_d];
    end
    for (int i = 0; i < Slots; i++) begin
      if (other_bank_d[i] && !(|(other_bank_d & older_d[i]))) begin
        other_d       = IdxW'(i);
        other_valid_d = 1'b1;
      end
    end
  end

  // Mark the bank that the other entry would drain into
  always_comb begin
    other_sel_d = '0;
    if (other_valid_d) other_sel_d[bank_d[other_d]] = 1'b1;
  end

  // The other port reads the slot of a queue read instead of its candidate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      head_q        <= '0;
      other_q       <= '0;
      other_valid_q <= 1'b0;
      other_slot_q  <= '0;
      other_sel_q   <= '0;
      read_q        <= 1'b0;
      fill_q        <= '0;
      for (int i = 0; i < Slots; i++) older_q[i] <= '0;
    end else begin
      valid_q       <= valid_d;
      head_q        <= head_d;
      other_q       <= other_d;
      other_valid_q <= other_valid_d;
      other_slot_q  <= rd_queued_i ? rd_index : other_d;
      other_sel_q   <= other_sel_d;
      read_q        <= rd_queued_i;
      fill_q        <= fill_d;
      older_q       <= older_d;
    end
  end

  for (genvar i = 0; i < Slots; i++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (fill[i]) set_q[i] <= push_set_i;
    end
  end

  // Hold the images in flops, because the flow leaves a register file
  // output unbuffered. Each cycle writes the free slot, so that the write
  // enable needs no net from the pipeline. The array is packed, so that the
  // layout flow's synthesis infers no memory and does not refuse its size.
  sf_set_t [Slots-1:0] image_q;
  sf_set_t             head_word;
  sf_set_t             other_word;
  sf_set_t             read_word_q;

  for (genvar i = 0; i < Slots; i++) begin : g_image
    always_ff @(posedge clk_i) begin
      if (fill_q == IdxW'(i)) image_q[i] <= push_word_i;
    end
  end

  // Read the head and the other slot
  always_comb begin
    head_word  = '0;
    other_word = '0;
    for (int i = 0; i < Slots; i++) begin
      if (head_q == IdxW'(i)) head_word |= image_q[i];
      if (other_slot_q == IdxW'(i)) other_word |= image_q[i];
    end
  end

  assign head_word_o  = head_word;
  assign other_word_o = other_word;
  assign other_sel_o  = other_sel_q;

  // Register the image of a queue read for S2, zero in any other cycle
  always_ff @(posedge clk_i) begin
    read_word_q <= other_word & {SetWordW{read_q}};
  end

  assign read_word_o = read_word_q;

  // Check the drain order
  logic [Slots-1:0] drainable;
  logic [Slots-1:0] same_set;
  logic [Slots-1:0] same_set_older;
  logic [Slots-1:0] set_thrice;

  always_comb begin
    same_set = '0;
    same_set_older = '0;
    set_thrice = '0;
    for (int i = 0; i < Slots; i++) begin
      drainable[i] = valid_q[i] && !(rd_valid_i && set_q[i][BankW-1:0] == rd_bank_i);
      for (int j = 0; j < Slots; j++) begin
        if (i != j && valid_q[i] && valid_q[j] && set_q[i] == set_q[j]) begin
          if (same_set[i]) set_thrice[i] = 1'b1;
          same_set[i] = 1'b1;
          if (older_q[i][j]) same_set_older[i] = 1'b1;
        end
      end
    end
  end

  `SHN_ASSERT(wq_no_overflow_a, !(push_i && valid_q[fill_q]))
  `SHN_ASSERT(wq_depth_a, int'(count) <= Depth)
  `SHN_ASSERT(wq_other_addr_a, !rd_queued_i |=> other_slot_q == other_q)
  `SHN_ASSERT(wq_read_addr_a, rd_queued_i |=> other_slot_q == $past(rd_index))
  `SHN_ASSERT(wq_other_sel_a,
              other_sel_q == (other_valid_q ? SfBanks'(1) << set_q[other_q][BankW-1:0] : '0))
  `SHN_ASSERT(wq_read_slot_a, !rd_queued_i || ($onehot(rd_slot_i)
              && rd_valid_i && valid_q[rd_index] && set_q[rd_index][BankW-1:0] == rd_bank_i))
  `SHN_ASSERT(wq_read_slot_kept_a, rd_queued_i |=> valid_q[$past(rd_index)])
  `SHN_ASSERT(wq_full_drains_a, !(full_o && rd_valid_i && bank_held_o[rd_bank_i]))
  `SHN_ASSERT(wq_head_oldest_a, !head_valid || !(|(valid_q & older_q[head_q])))
  `SHN_ASSERT(wq_head_valid_a, valid_q == '0 || head_valid)
  `SHN_ASSERT(wq_drain_idle_bank_a, !other_free || wr_valid_o == (|drainable))
  `SHN_ASSERT(wq_drain_head_only_a, other_free || wr_valid_o == (head_valid && !head_read))
  `SHN_ASSERT(wq_drain_oldest_a, !wr_valid_o || !(|(drainable & older_q[drain_index])))
  `SHN_ASSERT(wq_drain_not_read_a, !wr_valid_o || drainable[drain_index])
  `SHN_ASSERT(wq_two_images_per_set_a, set_thrice == '0)
  `SHN_ASSERT(wq_set_order_a, !wr_valid_o || !same_set_older[drain_index])
  `SHN_ASSERT(wq_second_set_order_a, !wr_second_valid_o || !same_set_older[other_q])
  `SHN_ASSERT(wq_second_with_head_a, !wr_second_valid_o || (wr_valid_o && drain_index == head_q))
  `SHN_ASSERT(wq_second_not_read_a, !wr_second_valid_o || drainable[other_q])
  `SHN_ASSERT(wq_second_other_bank_a,
              !wr_second_valid_o || set_q[other_q][BankW-1:0] != set_q[head_q][BankW-1:0])
  `SHN_ASSERT(wq_read_word_a, read_q |=> read_word_o == $past(other_word))
  `SHN_ASSERT(wq_read_idle_a, !read_q |=> read_word_o == '0)
  `SHN_ASSERT_KNOWN(wq_valid_known_a, valid_q)

endmodule
