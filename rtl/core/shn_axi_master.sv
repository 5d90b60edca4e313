// AXI4 memory master
module shn_axi_master
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // first read of a decision
    input  logic       sf_ar_valid_i,
    input  sf_ar_t     sf_ar_i,
    output logic       sf_ar_ready_o,
    input  logic       wbb_cmp_valid_i,
    input  line_t      wbb_cmp_addr_i,
    output wbb_match_t wbb_cmp_o,
    // tracker reads and writes
    input  logic       rd_req_valid_i,
    input  rd_req_t    rd_req_i,
    output logic       rd_req_ready_o,
    input  logic       wr_req_valid_i,
    input  wr_req_t    wr_req_i,
    output logic       wr_req_ready_o,
    input  logic       evict_wr_valid_i,
    input  wr_req_t    evict_wr_i,
    output logic       evict_wr_ready_o,
    output logic       rd_done_valid_o,
    output rd_done_t   rd_done_o,
    output logic       wr_posted_valid_o,
    output slot_t      wr_posted_o,
    // memory data arrival, from the R register
    output logic       rd_arrive_valid_o,
    output trk_t       rd_arrive_trk_o,
    // CompData header lookup, result one cycle later
    output logic       hdr_req_valid_o,
    output trk_t       hdr_req_trk_o,
    input  r_hdr_t     hdr_i,
    // memory data straight to the requester
    output logic       byp_valid_o,
    output dat_flit_t  byp_o,
    input  logic       byp_ready_i,
    // data buffer
    output logic       buf_wr_valid_o,
    output buf_wr_t    buf_wr_o,
    input  logic       buf_wr_ready_i,
    output logic       buf_rd_valid_o,
    output slot_t      buf_rd_slot_o,
    input  logic       buf_rd_ready_i,
    input  logic       buf_rd_data_valid_i,
    input  buf_rd_t    buf_rd_data_i,
    // AXI4
    output logic       aw_valid_o,
    output axi_ax_t    aw_o,
    input  logic       aw_ready_i,
    output logic       w_valid_o,
    output axi_w_t     w_o,
    input  logic       w_ready_i,
    input  logic       b_valid_i,
    input  axi_b_t     b_i,
    output logic       b_ready_o,
    output logic       ar_valid_o,
    output axi_ax_t    ar_o,
    input  logic       ar_ready_i,
    input  logic       r_valid_i,
    input  axi_r_t     r_i,
    output logic       r_ready_o,
    // errors
    output logic       err_valid_o,
    output err_evt_t   err_o
);

  `include "shn_assert.svh"

  localparam int ArDepth = AxiArDepth;
  localparam int FwdDepth = AxiFwdDepth;
  localparam int WaitDepth = AxiWaitDepth;
  localparam int ArCountW = $clog2(ArDepth + 1);
  localparam int FwdCountW = $clog2(FwdDepth + 1);
  localparam int WaitCountW = $clog2(WaitDepth + 1);

  typedef enum logic [1:0] {
    DestAr   = 2'd0,
    DestFwd  = 2'd1,
    DestWait = 2'd2
  } dest_e;

  // a read held against a writeback-buffer entry
  typedef struct packed {
    trk_t  trk;
    line_t addr;
    wbb_t  idx;
  } rd_held_t;

  typedef struct packed {
    trk_t trk;
    wbb_t idx;
  } rd_fwd_t;

  // ------------------------------------------------------------------
  // Writeback buffer
  // ------------------------------------------------------------------

  logic [NumWbb-1:0] ent_valid;
  logic [NumWbb-1:0] ent_newest;
  logic [NumWbb-1:0] ent_full;
  line_t [NumWbb-1:0] ent_line;
  logic wbb_alloc;
  wbb_t wbb_alloc_idx;
  line_t wbb_alloc_line;
  logic pin_valid;
  wbb_t pin_idx;
  logic fwd_rd_valid;
  wbb_t fwd_rd_idx;
  data_t fwd_data;
  logic berr_valid;
  line_t berr_line;
  logic berr_ready;

  // Post eviction data ahead of tracker writes, because trackers may wait
  // for an eviction entry to free.
  logic post_valid;
  wr_req_t post;
  logic post_ready;

  assign post_valid       = evict_wr_valid_i || wr_req_valid_i;
  assign post             = evict_wr_valid_i ? evict_wr_i : wr_req_i;
  assign evict_wr_ready_o = post_ready;
  assign wr_req_ready_o   = post_ready && !evict_wr_valid_i;

  shn_axi_wbb u_wbb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .wr_req_valid_i     (post_valid),
      .wr_req_i           (post),
      .wr_req_ready_o     (post_ready),
      .wr_posted_valid_o  (wr_posted_valid_o),
      .wr_posted_o        (wr_posted_o),
      .buf_rd_valid_o     (buf_rd_valid_o),
      .buf_rd_slot_o      (buf_rd_slot_o),
      .buf_rd_ready_i     (buf_rd_ready_i),
      .buf_rd_data_valid_i(buf_rd_data_valid_i),
      .buf_rd_data_i      (buf_rd_data_i),
      .ent_valid_o        (ent_valid),
      .ent_newest_o       (ent_newest),
      .ent_full_o         (ent_full),
      .ent_line_o         (ent_line),
      .alloc_valid_o      (wbb_alloc),
      .alloc_idx_o        (wbb_alloc_idx),
      .alloc_line_o       (wbb_alloc_line),
      .pin_valid_i        (pin_valid),
      .pin_idx_i          (pin_idx),
      .fwd_rd_valid_i     (fwd_rd_valid),
      .fwd_rd_idx_i       (fwd_rd_idx),
      .fwd_data_o         (fwd_data),
      .aw_valid_o         (aw_valid_o),
      .aw_o               (aw_o),
      .aw_ready_i         (aw_ready_i),
      .w_valid_o          (w_valid_o),
      .w_o                (w_o),
      .w_ready_i          (w_ready_i),
      .b_valid_i          (b_valid_i),
      .b_i                (b_i),
      .b_ready_o          (b_ready_o),
      .berr_valid_o       (berr_valid),
      .berr_line_o        (berr_line),
      .berr_ready_i       (berr_ready)
  );

  // Find the newest entry of a line, counting one allocated this cycle
  function automatic wbb_match_t wbb_lookup(
      input line_t addr, input logic [NumWbb-1:0] valid, input logic [NumWbb-1:0] newest,
      input logic [NumWbb-1:0] full, input line_t [NumWbb-1:0] line, input logic alloc,
      input wbb_t alloc_idx, input line_t alloc_line);
    wbb_match_t match;
    match = '0;
    for (int i = 0; i < NumWbb; i++) begin
      if (valid[i] && newest[i] && line[i] == addr) begin
        match.hit  = 1'b1;
        match.full = full[i];
        match.idx  = wbb_t'(i);
      end
    end
    if (alloc && alloc_line == addr) begin
      match.hit  = 1'b1;
      match.full = 1'b0;
      match.idx  = alloc_idx;
    end
    return match;
  endfunction

  // Route a read by the entry it matched, if that entry still holds the line
  function automatic dest_e read_dest(input logic hit, input wbb_t idx, input line_t addr,
                                      input logic [NumWbb-1:0] valid, input logic [NumWbb-1:0] full,
                                      input line_t [NumWbb-1:0] line);
    if (!hit || !valid[idx] || line[idx] != addr) return DestAr;
    if (full[idx]) return DestFwd;
    return DestWait;
  endfunction

  // Register the filter pipeline's compare request
  logic  wbb_cmp_valid_q;
  line_t wbb_cmp_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wbb_cmp_valid_q <= 1'b0;
    else wbb_cmp_valid_q <= wbb_cmp_valid_i;
  end

  // Reset the compare address, although no control reads it before a
  // compare. Without the reset it is the same flop as the filter
  // pipeline's S2 address register, and synthesis merged the two, so one
  // flop drove logic of both units across the die. A keep attribute does
  // not reach the flop cell and does not prevent the merge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wbb_cmp_addr_q <= '0;
    else wbb_cmp_addr_q <= wbb_cmp_addr_i;
  end

  // Compare in the next cycle, S2 of the lookup
  wbb_match_t wbb_cmp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbb_cmp_q <= '0;
    end else if (wbb_cmp_valid_q) begin
      wbb_cmp_q <= wbb_lookup(
          wbb_cmp_addr_q,
          ent_valid,
          ent_newest,
          ent_full,
          ent_line,
          wbb_alloc,
          wbb_alloc_idx,
          wbb_alloc_line
      );
    end
  end

  assign wbb_cmp_o = wbb_cmp_q;

  // ------------------------------------------------------------------
  // Read intake and dispatch
  // ------------------------------------------------------------------

  logic live_q;
  logic rd_valid_q;
  rd_req_t rd_q;
  wbb_match_t rd_match_q;
  logic sf_ar_ready_q;
  logic sf_take;
  dest_e sf_dest;
  dest_e rd_dest;
  rd_held_t wait_head;
  logic wait_empty;
  logic wait_fifo_full;
  logic [WaitCountW-1:0] wait_count;
  logic wait_release;
  logic fwd_fifo_full;
  logic fwd_empty;
  logic [FwdCountW-1:0] fwd_count;
  rd_fwd_t fwd_head;
  logic fwd_pop;
  logic ar_fifo_full;
  logic ar_fifo_empty;
  logic [ArCountW-1:0] ar_count;
  logic ar_fifo_push;
  logic ar_fifo_pop;
  logic ar_full;
  logic fwd_full;
  logic wait_full;
  logic rd_room;
  logic go;
  dest_e go_dest;
  rd_held_t go_rd;
  logic take_release;
  logic take_rd;
  logic low_go;
  dest_e low_dest;
  logic low_release;
  logic low_ar;
  logic stage_ar_q;
  logic stage_fwd_q;
  logic stage_wait_q;
  rd_held_t stage_rd_q;
  logic [ArCountW-1:0] ar_held;
  logic [FwdCountW-1:0] fwd_held;
  logic [WaitCountW-1:0] wait_held;
  logic ar_queued;
  logic ar_push;
  logic ar_direct;
  logic ar_head_free;
  logic ar_load;
  logic ar_valid_q;
  logic ready_sf;
  logic ready_low;

  // Room for one more read next cycle, after this cycle's push and pop
  function automatic logic room_next(input int held, input logic push, input logic pop,
                                     input int depth);
    if (push && !pop) return held < depth - 1;
    if (pop && !push) return 1'b1;
    return held < depth;
  endfunction

  assign sf_take = sf_ar_valid_i && sf_ar_ready_q;
  assign sf_dest = read_dest(
      sf_ar_i.wbb.hit, sf_ar_i.wbb.idx, sf_ar_i.addr, ent_valid, ent_full, ent_line
  );
  assign rd_dest = read_dest(
      rd_match_q.hit, rd_match_q.idx, rd_q.addr, ent_valid, ent_full, ent_line
  );

  // count the reads of each queue, the dispatch register included
  assign ar_held = ar_count + ArCountW'(stage_ar_q);
  assign fwd_held = fwd_count + FwdCountW'(stage_fwd_q);
  assign wait_held = wait_count + WaitCountW'(stage_wait_q);
  assign ar_full = int'(ar_held) >= ArDepth;
  assign fwd_full = int'(fwd_held) >= FwdDepth;
  assign wait_full = int'(wait_held) >= WaitDepth;

  // Release a waiting read once its entry has been freed by B
  assign wait_release = !wait_empty
                      && (!ent_valid[wait_head.idx] || ent_line[wait_head.idx] != wait_head.addr);

  always_comb begin
    case (rd_dest)
      DestFwd:  rd_room = !fwd_full;
      DestWait: rd_room = !wait_full;
      default:  rd_room = !ar_full;
    endcase
  end

  // Dispatch one read a cycle: filter pipeline, released reads, tracker reads.
  // The lower sources are chosen from registers first, and the S4 read,
  // whose valid arrives late in the cycle, overrides them last.
  always_comb begin
    go = 1'b0;
    go_dest = DestAr;
    go_rd = '{trk: rd_q.trk, addr: rd_q.addr, idx: rd_match_q.idx};
    take_release = 1'b0;
    take_rd = 1'b0;
    if (wait_release && !ar_full) begin
      go = 1'b1;
      go_rd = wait_head;
      take_release = 1'b1;
    end else if (rd_valid_q && rd_room) begin
      go = 1'b1;
      go_dest = rd_dest;
      take_rd = 1'b1;
    end
    low_go = go;
    low_dest = go_dest;
    low_release = take_release;
    if (sf_take) begin
      go = 1'b1;
      go_dest = sf_dest;
      go_rd = '{trk: sf_ar_i.trk, addr: sf_ar_i.addr, idx: sf_ar_i.wbb.idx};
      take_release = 1'b0;
      take_rd = 1'b0;
    end
  end

  assign rd_req_ready_o = live_q && (!rd_valid_q || take_rd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_q       <= '0;
      rd_match_q <= '0;
    end else if (rd_req_ready_o) begin
      rd_valid_q <= rd_req_valid_i;
      if (rd_req_valid_i) begin
        rd_q <= rd_req_i;
        rd_match_q <= wbb_lookup(
            rd_req_i.addr,
            ent_valid,
            ent_newest,
            ent_full,
            ent_line,
            wbb_alloc,
            wbb_alloc_idx,
            wbb_alloc_line
        );
      end
    end
  end

  // Hold forwarded entries until the read has copied them
  assign pin_valid = go && go_dest == DestFwd;
  assign pin_idx = go_rd.idx;

  // Pass every queued read through the dispatch register, so that no queue
  // push depends on the S4 valid. A read that finds the AR register free and
  // nothing queued ahead of it loads the AR register at once, so the path
  // to AR keeps its cycle count.
  assign ar_push = go && go_dest == DestAr;
  assign ar_head_free = !ar_valid_q || ar_ready_i;
  assign ar_queued = !ar_fifo_empty || stage_ar_q;
  assign ar_direct = ar_push && ar_head_free && !ar_queued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_ar_q   <= 1'b0;
      stage_fwd_q  <= 1'b0;
      stage_wait_q <= 1'b0;
    end else begin
      stage_ar_q   <= ar_push && !ar_direct;
      stage_fwd_q  <= go && go_dest == DestFwd;
      stage_wait_q <= go && go_dest == DestWait;
    end
  end

  // read only under its valid bits
  always_ff @(posedge clk_i) begin
    stage_rd_q <= go_rd;
  end

  shn_fifo #(
      .T    (rd_fwd_t),
      .Depth(FwdDepth)
  ) u_fwd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (stage_fwd_q),
      .data_i ('{trk: stage_rd_q.trk, idx: stage_rd_q.idx}),
      .pop_i  (fwd_pop),
      .data_o (fwd_head),
      .empty_o(fwd_empty),
      .full_o (fwd_fifo_full),
      .count_o(fwd_count)
  );

  shn_fifo #(
      .T    (rd_held_t),
      .Depth(WaitDepth)
  ) u_wait_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (stage_wait_q),
      .data_i (stage_rd_q),
      .pop_i  (take_release),
      .data_o (wait_head),
      .empty_o(wait_empty),
      .full_o (wait_fifo_full),
      .count_o(wait_count)
  );

  // Promise room for next cycle's push from the filter pipeline. The room
  // is worked out for a cycle with and without the S4 read, and the S4
  // valid selects between the two. After a cycle in which the S4 read has
  // blocked a lower source, the ready is withdrawn for a cycle, so that
  // waiting reads cannot starve behind S4.
  assign low_ar = low_go && low_dest == DestAr;
  assign ready_sf = room_next(
      int'(ar_held), sf_dest == DestAr, ar_head_free && (ar_queued || sf_dest == DestAr), ArDepth
  ) && room_next(
      int'(fwd_held), sf_dest == DestFwd, fwd_pop, FwdDepth
  ) && room_next(
      int'(wait_held), sf_dest == DestWait, 1'b0, WaitDepth
  ) && !wait_release && !rd_valid_q;
  assign ready_low = room_next(
      int'(ar_held), low_ar, ar_head_free && (ar_queued || low_ar), ArDepth
  ) && room_next(
      int'(fwd_held), low_go && low_dest == DestFwd, fwd_pop, FwdDepth
  ) && room_next(
      int'(wait_held), low_go && low_dest == DestWait, low_release, WaitDepth
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= 1'b0;
      sf_ar_ready_q <= 1'b0;
    end else begin
      live_q        <= 1'b1;
      sf_ar_ready_q <= sf_take ? ready_sf : ready_low;
    end
  end

  assign sf_ar_ready_o = sf_ar_ready_q;

  // ------------------------------------------------------------------
  // AR
  // ------------------------------------------------------------------

  rd_req_t ar_fifo_head;
  rd_req_t ar_queue_head;
  rd_req_t ar_next;
  axi_ax_t ar_q;
  trk_t ar_trk_q;
  logic ar_take;
  logic [NumTrk-1:0] outstanding_q;

  // Load the AR register from the queue, or straight from dispatch when
  // nothing is queued
  assign ar_fifo_pop = ar_head_free && !ar_fifo_empty;
  assign ar_fifo_push = stage_ar_q && !(ar_head_free && ar_fifo_empty);
  assign ar_load = ar_head_free && (ar_queued || ar_push);

  always_comb begin
    ar_queue_head = ar_fifo_head;
    if (ar_fifo_empty) ar_queue_head = '{trk: stage_rd_q.trk, addr: stage_rd_q.addr};
  end

  assign ar_next = ar_queued ? ar_queue_head : rd_req_t'{trk: go_rd.trk, addr: go_rd.addr};
  assign ar_take = ar_valid_q && ar_ready_i;

  // Keep the AR queue in a register file although it is below the usual
  // size, because its flop array with the read mux takes about 1,900 cells.
  shn_fifo #(
      .T          (rd_req_t),
      .Depth      (ArDepth),
      .MaxFlopBits(0)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ar_fifo_push),
      .data_i ('{trk: stage_rd_q.trk, addr: stage_rd_q.addr}),
      .pop_i  (ar_fifo_pop),
      .data_o (ar_fifo_head),
      .empty_o(ar_fifo_empty),
      .full_o (ar_fifo_full),
      .count_o(ar_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
      ar_trk_q   <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_trk_q   <= ar_next.trk;
      ar_q.id    <= axi_id_t'(ar_next.trk);
      ar_q.addr  <= {ar_next.addr, OffsetW'(0)};
      ar_q.len   <= '0;
      ar_q.size  <= 3'(OffsetW);
      ar_q.burst <= 2'b01;
      ar_q.cache <= 4'b0011;
      ar_q.prot  <= '0;
    end else if (ar_take) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // ------------------------------------------------------------------
  // R and forwarded lines
  // ------------------------------------------------------------------

  logic p1_valid_q;
  logic p1_first_q;
  logic p1_ram_q;
  logic p1_err_q;
  trk_t p1_trk_q;
  data_t p1_data_q;
  data_t p1_data;
  logic p1_free;
  logic p1_leave;
  logic byp_take;
  logic buf_take;
  logic take_fwd;
  logic take_r;
  logic r_block;
  trk_t r_trk;
  line_t r_line;
  logic rd_done_valid_q;
  rd_done_t rd_done_q;
  logic rerr_valid_q;
  line_t rerr_line_q;
  logic r_valid_q;
  logic r_new_q;
  trk_t r_trk_q;
  logic r_err_q;
  data_t r_data_q;

  // Load the R register whenever it is empty or its beat moves on. The R
  // pins reach nothing but these flops, so the ID decode, the header
  // request and the slot write start from the registered beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_new_q   <= 1'b0;
      r_trk_q   <= '0;
      r_err_q   <= 1'b0;
    end else begin
      r_new_q <= r_ready_o && r_valid_i;
      if (r_ready_o) begin
        r_valid_q <= r_valid_i;
        r_trk_q   <= trk_t'(r_i.id);
        r_err_q   <= r_i.resp[1];
      end
    end
  end

  // Announce each beat once, in its first cycle in the register, so that
  // the tracker table can report the read grantable in that cycle. The
  // CompData header follows when the beat moves on, which is a cycle later
  // at the earliest.
  assign rd_arrive_valid_o = r_new_q;
  assign rd_arrive_trk_o   = r_trk_q;

  always_ff @(posedge clk_i) begin
    if (r_ready_o) r_data_q <= r_i.data;
  end

  // Forwarded lines go first, and R waits while a read error is unlogged
  assign r_trk = r_trk_q;
  assign p1_free = !p1_valid_q || p1_leave;
  assign take_fwd = !fwd_empty && p1_free;
  assign r_block = rerr_valid_q || (p1_valid_q && p1_first_q && p1_err_q);
  assign take_r = r_valid_q && p1_free && fwd_empty && !r_block;
  assign r_ready_o = live_q && (!r_valid_q || take_r);
  assign fwd_pop = take_fwd;
  assign fwd_rd_valid = take_fwd;
  assign fwd_rd_idx = fwd_head.idx;

  // Ask for the CompData header as the beat enters
  assign hdr_req_valid_o = take_fwd || take_r;
  assign hdr_req_trk_o = take_fwd ? fwd_head.trk : r_trk;

  // Keep each read's line for the error log
  shn_ram_1r1w #(
      .Width(LineW),
      .Depth(NumTrk)
  ) u_addr_ram (
      .clk_i  (clk_i),
      .we_i   (ar_take),
      .waddr_i(ar_trk_q),
      .wdata_i(ar_q.addr[PaW-1:OffsetW]),
      .wmask_i('1),
      .re_i   (take_r),
      .raddr_i(r_trk),
      .rdata_o(r_line)
  );

  assign p1_data = p1_ram_q ? fwd_data : p1_data_q;

  // Bypass memory data in its first cycle only, else write the slot. A
  // forwarded line always goes to the slot, so that the select between the
  // buffer read data and the R copy stays off the DAT link.
  assign byp_valid_o = p1_valid_q && p1_first_q && !p1_ram_q && hdr_i.bypass_ok;
  assign byp_take = byp_valid_o && byp_ready_i;
  assign buf_wr_valid_o = p1_valid_q && !byp_take;
  assign buf_take = buf_wr_valid_o && buf_wr_ready_i;
  assign p1_leave = byp_take || buf_take;

  always_comb begin
    byp_o = '0;
    byp_o.hdr = hdr_i.hdr;
    byp_o.hdr.err = hdr_i.hdr.err || p1_err_q;
    byp_o.be = '1;
    byp_o.data = p1_data_q;
  end

  assign buf_wr_o = '{slot: trk_slot(p1_trk_q), fill: 1'b1, be: '1, data: p1_data};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_first_q <= 1'b0;
      p1_ram_q   <= 1'b0;
      p1_err_q   <= 1'b0;
      p1_trk_q   <= '0;
    end else if (take_fwd || take_r) begin
      p1_valid_q <= 1'b1;
      p1_first_q <= 1'b1;
      p1_ram_q   <= take_fwd;
      p1_err_q   <= take_r && r_err_q;
      p1_trk_q   <= take_fwd ? fwd_head.trk : r_trk;
    end else if (p1_leave) begin
      p1_valid_q <= 1'b0;
      p1_ram_q   <= 1'b0;
    end else if (p1_valid_q) begin
      p1_first_q <= 1'b0;
      p1_ram_q   <= 1'b0;
    end
  end

  // Copy a stalled forwarded line out of the buffer's read register,
  // because W prefetch reuses that read port from the next cycle.
  always_ff @(posedge clk_i) begin
    if (take_r) p1_data_q <= r_data_q;
    else if (p1_valid_q && p1_ram_q && !p1_leave) p1_data_q <= fwd_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_done_valid_q <= 1'b0;
      rd_done_q       <= '0;
      outstanding_q   <= '0;
    end else begin
      rd_done_valid_q <= p1_leave;
      if (p1_leave) rd_done_q <= '{trk: p1_trk_q, err: p1_err_q, bypassed: byp_take};

      if (ar_take) outstanding_q[ar_trk_q] <= 1'b1;
      if (take_r) outstanding_q[r_trk] <= 1'b0;
    end
  end

  assign rd_done_valid_o = rd_done_valid_q;
  assign rd_done_o = rd_done_q;

  // ------------------------------------------------------------------
  // Error log, one event a cycle
  // ------------------------------------------------------------------

  logic err_turn_q;
  logic pick_b;

  assign pick_b = berr_valid && (!rerr_valid_q || err_turn_q);
  assign berr_ready = pick_b;
  assign err_valid_o = rerr_valid_q || berr_valid;
  assign err_o = '{
          code: pick_b ? ErrAxiBresp : ErrAxiRresp,
          info: {pick_b ? berr_line : rerr_line_q, OffsetW'(0)}
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rerr_valid_q <= 1'b0;
      rerr_line_q  <= '0;
      err_turn_q   <= 1'b0;
    end else begin
      if (p1_valid_q && p1_first_q && p1_err_q) begin
        rerr_valid_q <= 1'b1;
        rerr_line_q  <= r_line;
      end else if (rerr_valid_q && !pick_b) begin
        rerr_valid_q <= 1'b0;
      end
      if (err_valid_o) err_turn_q <= !pick_b;
    end
  end

  logic unused_in;
  assign unused_in = ^{sf_ar_i.wbb.full, rd_match_q.full, r_i.last, r_i.resp[0]};

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `SHN_ASSERT_STABLE(ar_stable_a, ar_valid_o, ar_ready_i, ar_o)
  `SHN_ASSERT_STABLE(buf_wr_stable_a, buf_wr_valid_o, buf_wr_ready_i, buf_wr_o)
  `SHN_ASSERT_STABLE(r_stable_a, r_valid_i, r_ready_o, r_i)
  `SHN_ASSERT(ar_id_unique_a, !ar_take || !outstanding_q[ar_trk_q])
  `SHN_ASSERT(r_id_outstanding_a,
              !r_valid_i || (int'(r_i.id) < NumTrk && outstanding_q[trk_t'(r_i.id)]))
  `SHN_ASSERT(r_single_beat_a, !r_valid_i || r_i.last)
  `SHN_ASSERT(rerr_free_a, !(p1_valid_q && p1_first_q && p1_err_q) || !rerr_valid_q)
  `SHN_ASSERT(p1_enter_free_a, !(take_fwd || take_r) || p1_free)
  `SHN_ASSERT(r_reg_id_outstanding_a, !r_valid_q || outstanding_q[r_trk])
  `SHN_ASSERT(r_arrive_held_a, !r_new_q || r_valid_q)
  `SHN_ASSERT(ar_fifo_room_a, !ar_fifo_push || !ar_fifo_full || ar_fifo_pop)
  `SHN_ASSERT(fwd_fifo_room_a, !stage_fwd_q || !fwd_fifo_full || fwd_pop)
  `SHN_ASSERT(wait_fifo_room_a, !stage_wait_q || !wait_fifo_full || take_release)
  `SHN_ASSERT(ar_held_max_a, int'(ar_held) <= ArDepth)
  `SHN_ASSERT(
      sf_dest_room_a,
      !sf_take || (sf_dest == DestFwd ? !fwd_full : sf_dest == DestWait ? !wait_full : 1'b1))
  `SHN_ASSERT_KNOWN(ar_valid_known_a, ar_valid_o)
  `SHN_ASSERT_KNOWN(r_ready_known_a, r_ready_o)
  `SHN_ASSERT_KNOWN(rd_done_known_a, rd_done_valid_o)
  `SHN_ASSERT_KNOWN(rd_arrive_known_a, rd_arrive_valid_o)

endmodule
