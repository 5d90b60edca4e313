// Filter set images in flight
module shn_sf_pipe_images
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter  int WqSlots = SfWqDepth + 1,
    localparam int RowW    = (BankSetW > 0) ? BankSetW : 1,
    localparam int SlotW   = $clog2(WqSlots)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    // stages
    input logic    [        4:0]           hold_valid_i,
    input logic    [   SetW-1:0]           hold_set_i    [      5],
    input logic                            init_busy_i,
    input logic                            s1_queued_i,
    input logic                            s2_err_valid_i,
    input sf_set_t                         s2_word_i,
    input sf_way_t [ SfWays-1:0]           s3_ways_i,
    input logic    [   LruW-1:0]           s3_lru_i,
    input sf_way_t [ SfWays-1:0]           s4_ways_i,
    input logic    [   LruW-1:0]           s4_lru_i,
    input sf_way_t [ SfWays-1:0]           s5_ways_i,
    input logic    [   LruW-1:0]           s5_lru_i,
    input sf_set_t                         push_word_i,
    // write queue and its images
    input logic    [WqSlots-1:0]           wq_valid_i,
    input logic    [   SetW-1:0]           wq_set_i      [WqSlots],
    input logic    [WqSlots-1:0]           wq_older_i    [WqSlots],
    input sf_set_t [WqSlots-1:0]           wq_images_i,
    input logic    [  SlotW-1:0]           wq_read_slot_i,
    // bank request registers and data
    input logic    [SfBanks-1:0]           bank_req_i,
    input logic    [SfBanks-1:0]           bank_we_i,
    input logic    [SfBanks-1:0][RowW-1:0] bank_addr_i,
    input sf_set_t                         bank_wdata_i  [SfBanks]
);

  `include "shn_assert.svh"

  function automatic logic [SetW-1:0] set_of(input logic [RowW-1:0] row, input int bank);
    logic [SetW-1:0] set;
    set = SetW'(bank);
    if (BankSetW > 0) set = SetW'({row, BankW'(bank)});
    return set;
  endfunction

  // Keep the newest image of every set, as S5 queues it. The sweep leaves
  // every row zero.
  sf_set_t newest_q[SfSets];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SfSets; s++) newest_q[s] <= '0;
    end else if (hold_valid_i[4]) begin
      newest_q[hold_set_i[4]] <= push_word_i;
    end
  end

  // Carry a read error of S2 along with its lookup. A way corrupted on
  // purpose differs from the image until the lookup writes it back.
  logic [5:3] read_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_err_q <= '0;
    end else begin
      read_err_q[3] <= hold_valid_i[1] && s2_err_valid_i;
      read_err_q[4] <= read_err_q[3];
      read_err_q[5] <= read_err_q[4];
    end
  end

  // Carry the queue read mark of each lookup from S1 to S5
  logic [4:0] read_queue;
  logic [4:1] read_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_queue_q <= '0;
    else read_queue_q <= read_queue[3:0];
  end

  assign read_queue = {read_queue_q, s1_queued_i};

  // Find a set with two lookups in S1 to S5, with three queued images, or
  // with a queued image or bank write beside a lookup of the set. A lookup
  // that read the queue meets its own image there and in its bank write,
  // and at most that one image.
  logic set_twice;

  always_comb begin
    set_twice = 1'b0;
    for (int k = 0; k < 5; k++) begin
      int images;
      for (int j = k + 1; j < 5; j++) begin
        if (hold_valid_i[k] && hold_valid_i[j] && hold_set_i[k] == hold_set_i[j]) set_twice = 1'b1;
      end
      images = 0;
      for (int i = 0; i < WqSlots; i++)
      images += int'(wq_valid_i[i] && wq_set_i[i] == hold_set_i[k]);
      if (hold_valid_i[k] && (images > 1 || (images == 1 && !read_queue[k]))) set_twice = 1'b1;
      for (int b = 0; b < SfBanks; b++) begin
        if (hold_valid_i[k] && !read_queue[k] && bank_req_i[b] && bank_we_i[b] && set_of(
                bank_addr_i[b], b
            ) == hold_set_i[k])
          set_twice = 1'b1;
      end
    end
    for (int i = 0; i < WqSlots; i++) begin
      int images;
      images = 0;
      for (int j = 0; j < WqSlots; j++) images += int'(wq_valid_i[j] && wq_set_i[j] == wq_set_i[i]);
      if (wq_valid_i[i] && images > 2) set_twice = 1'b1;
    end
  end

  // Compare the youngest queued image of each set and every bank write of
  // a set with nothing left in the queue with the newest image
  logic queued_stale;
  logic write_stale;
  int   write_checks;

  always_comb begin
    queued_stale = 1'b0;
    write_stale  = 1'b0;
    write_checks = 0;
    for (int i = 0; i < WqSlots; i++) begin
      logic younger;
      younger = 1'b0;
      for (int j = 0; j < WqSlots; j++) begin
        if (wq_valid_i[j] && wq_set_i[j] == wq_set_i[i] && wq_older_i[j][i]) younger = 1'b1;
      end
      if (wq_valid_i[i] && !younger && wq_images_i[i] != newest_q[wq_set_i[i]]) queued_stale = 1'b1;
    end
    for (int b = 0; b < SfBanks; b++) begin
      logic [SetW-1:0] set;
      logic            queued;
      set    = set_of(bank_addr_i[b], b);
      queued = 1'b0;
      for (int i = 0; i < WqSlots; i++) begin
        if (wq_valid_i[i] && wq_set_i[i] == set) queued = 1'b1;
      end
      if (bank_req_i[b] && bank_we_i[b] && !queued) begin
        write_checks += 1;
        if (bank_wdata_i[b] != newest_q[set]) write_stale = 1'b1;
      end
    end
  end

  // Keep the images of each set that wait for their bank write, in push
  // order, and match every bank write after the sweep with the oldest. A
  // write in flight was requested in the last cycle, so the sweep's own
  // writes end a cycle after it.
  sf_set_t waiting           [SfSets][$];
  logic    sweep_q;
  logic    write_unordered_q;
  int      ordered_writes;

  initial ordered_writes = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (waiting[s]) waiting[s].delete();
      sweep_q           <= 1'b1;
      write_unordered_q <= 1'b0;
    end else begin
      logic unordered;
      int   matched;
      unordered = 1'b0;
      matched   = 0;

      // take the written images first, because a push drains a cycle later at the earliest
      for (int b = 0; b < SfBanks; b++) begin
        logic [SetW-1:0] set;
        set = set_of(bank_addr_i[b], b);
        if (bank_req_i[b] && bank_we_i[b] && !sweep_q) begin
          if (waiting[set].size() == 0 || bank_wdata_i[b] != waiting[set][0]) unordered = 1'b1;
          else matched++;
          if (waiting[set].size() != 0) void'(waiting[set].pop_front());
        end
      end

      sweep_q           <= init_busy_i;
      write_unordered_q <= unordered;
      ordered_writes    <= ordered_writes + matched;

      if (hold_valid_i[4]) waiting[hold_set_i[4]].push_back(push_word_i);
    end
  end

  // Check the S1 read at the bank, and at the queue slot for a queue read,
  // and the images that S2 to S5 carry
  logic    [BankW-1:0] s1_bank;
  sf_set_t             s2_newest;
  sf_set_t             s3_newest;
  sf_set_t             s4_newest;
  sf_set_t             s5_newest;

  assign s1_bank   = hold_set_i[0][BankW-1:0];
  assign s2_newest = newest_q[hold_set_i[1]];
  assign s3_newest = newest_q[hold_set_i[2]];
  assign s4_newest = newest_q[hold_set_i[3]];
  assign s5_newest = newest_q[hold_set_i[4]];

  logic s1_not_read;
  logic s2_stale;
  logic s3_stale;
  logic s4_stale;
  logic s5_stale;

  logic [SetW-1:0] s1_read_set;

  assign s1_read_set = set_of(bank_addr_i[s1_bank], int'(s1_bank));
  assign s1_not_read = hold_valid_i[0] &&
      (!(bank_req_i[s1_bank] && !bank_we_i[s1_bank] && s1_read_set == hold_set_i[0]) ||
       (s1_queued_i && !(wq_valid_i[wq_read_slot_i] && wq_set_i[wq_read_slot_i] == hold_set_i[0])));
  assign s2_stale = hold_valid_i[1] && !s2_err_valid_i && s2_word_i != s2_newest;
  assign s3_stale = hold_valid_i[2] && !read_err_q[3] &&
      (s3_ways_i != s3_newest.ways || s3_lru_i != s3_newest.lru);
  assign s4_stale = hold_valid_i[3] && !read_err_q[4] &&
      (s4_ways_i != s4_newest.ways || s4_lru_i != s4_newest.lru);
  assign s5_stale = hold_valid_i[4] && !read_err_q[5] &&
      (s5_ways_i != s5_newest.ways || s5_lru_i != s5_newest.lru);

  // Encode every way that S5 queues again
  logic [ SfWays-1:0][EntryEccW-1:0] push_ecc;
  logic [LruEccW-1:0]                push_lru_ecc;
  logic                              push_bad_code;

  for (genvar w = 0; w < SfWays; w++) begin : g_push_enc
    shn_secded_enc #(
        .DataW(EntryW)
    ) u_enc (
        .data_i(push_word_i.ways[w].entry),
        .ecc_o (push_ecc[w])
    );
  end

  shn_secded_enc #(
      .DataW(LruW)
  ) u_lru_enc (
      .data_i(push_word_i.lru),
      .ecc_o (push_lru_ecc)
  );

  always_comb begin
    push_bad_code = push_word_i.lru_ecc != push_lru_ecc;
    for (int w = 0; w < SfWays; w++) begin
      if (push_word_i.ways[w].ecc != push_ecc[w]) push_bad_code = 1'b1;
    end
    push_bad_code = hold_valid_i[4] && !read_err_q[5] && push_bad_code;
  end

  `SHN_ASSERT(set_one_place_a, !set_twice)
  `SHN_ASSERT(write_in_order_a, !write_unordered_q)
  `SHN_ASSERT(queued_newest_a, !queued_stale)
  `SHN_ASSERT(write_newest_a, !write_stale)
  `SHN_ASSERT(s1_reads_bank_a, !s1_not_read)
  `SHN_ASSERT(s2_reads_newest_a, !s2_stale)
  `SHN_ASSERT(stages_carry_newest_a, !(s3_stale || s4_stale || s5_stale))
  `SHN_ASSERT(queued_code_a, !push_bad_code)

  // Count the checks that had work to do, across resets
  int reads;
  int queue_reads;
  int writes;

  initial begin
    reads       = 0;
    queue_reads = 0;
    writes      = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      reads       <= reads + int'(hold_valid_i[1] && !s2_err_valid_i);
      queue_reads <= queue_reads + int'(hold_valid_i[1] && !s2_err_valid_i && read_queue[1]);
      writes      <= writes + write_checks;
    end
  end

  final
    $display(
        "images: %0d reads, %0d of them from the queue, %0d bank writes matched the newest image and %0d their set's oldest waiting image",
        reads,
        queue_reads,
        writes,
        ordered_writes
    );

endmodule

// Check the images of every filter pipeline in the unit testbench
bind shn_sf_pipe shn_sf_pipe_images u_images (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .hold_valid_i(hold_valid),
    .hold_set_i(hold_set),
    .init_busy_i(init_busy_q),
    .s1_queued_i(s1_queued_q),
    .s2_err_valid_i(s2_err_valid),
    .s2_word_i(s2_word),
    .s3_ways_i(s3_ways_q),
    .s3_lru_i(s3_lru_q),
    .s4_ways_i(s4_ways_q),
    .s4_lru_i(s4_lru_q),
    .s5_ways_i(s5_ways_q),
    .s5_lru_i(s5_lru_q),
    .push_word_i(wq_push_word),
    .wq_valid_i(wq_valid),
    .wq_set_i(wq_set),
    .wq_older_i(u_wq.older_q),
    .wq_images_i(u_wq.image_q),
    .wq_read_slot_i(u_wq.other_slot_q),
    .bank_req_i({
      g_bank[3].u_ram.g_flop.req,
      g_bank[2].u_ram.g_flop.req,
      g_bank[1].u_ram.g_flop.req,
      g_bank[0].u_ram.g_flop.req
    }),
    .bank_we_i({
      g_bank[3].u_ram.g_flop.we,
      g_bank[2].u_ram.g_flop.we,
      g_bank[1].u_ram.g_flop.we,
      g_bank[0].u_ram.g_flop.we
    }),
    .bank_addr_i({
      g_bank[3].u_ram.g_flop.addr,
      g_bank[2].u_ram.g_flop.addr,
      g_bank[1].u_ram.g_flop.addr,
      g_bank[0].u_ram.g_flop.addr
    }),
    .bank_wdata_i(ram_wdata)
);
