// Writeback buffer
module shn_axi_wbb
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // posting of a slot
    input  logic                 wr_req_valid_i,
    input  wr_req_t              wr_req_i,
    output logic                 wr_req_ready_o,
    output logic                 wr_posted_valid_o,
    output slot_t                wr_posted_o,
    // data buffer read
    output logic                 buf_rd_valid_o,
    output slot_t                buf_rd_slot_o,
    input  logic                 buf_rd_ready_i,
    input  logic                 buf_rd_data_valid_i,
    input  buf_rd_t              buf_rd_data_i,
    // entry state for read-after-write checks
    output logic    [NumWbb-1:0] ent_valid_o,
    output logic    [NumWbb-1:0] ent_newest_o,
    output logic    [NumWbb-1:0] ent_full_o,
    output line_t   [NumWbb-1:0] ent_line_o,
    output logic                 alloc_valid_o,
    output wbb_t                 alloc_idx_o,
    output line_t                alloc_line_o,
    // full-line forwarding
    input  logic                 pin_valid_i,
    input  wbb_t                 pin_idx_i,
    input  logic                 fwd_rd_valid_i,
    input  wbb_t                 fwd_rd_idx_i,
    output data_t                fwd_data_o,
    // AXI4 write channels
    output logic                 aw_valid_o,
    output axi_ax_t              aw_o,
    input  logic                 aw_ready_i,
    output logic                 w_valid_o,
    output axi_w_t               w_o,
    input  logic                 w_ready_i,
    input  logic                 b_valid_i,
    input  axi_b_t               b_i,
    output logic                 b_ready_o,
    // write errors
    output logic                 berr_valid_o,
    output line_t                berr_line_o,
    input  logic                 berr_ready_i
);

  `include "shn_assert.svh"

  localparam int FillDepth = BufRdLat + 2;
  localparam int WDepth = WbbWriteDepth;
  localparam int WCountW = $clog2(WDepth + 1);
  localparam int CountW = $clog2(NumWbb + 1);
  localparam int RamW = LineBytes + DataW;

  typedef struct packed {
    wbb_t  idx;
    slot_t slot;
  } fill_t;

  function automatic wbb_t next_idx(input wbb_t idx);
    return (int'(idx) == NumWbb - 1) ? '0 : idx + 1'b1;
  endfunction

  logic live_q;
  logic [NumWbb-1:0] valid_q;
  logic [NumWbb-1:0] newest_q;
  logic [NumWbb-1:0] filled_q;
  logic [NumWbb-1:0] full_q;
  logic [NumWbb-1:0] pinned_q;
  logic [NumWbb-1:0] aw_issued_q;
  logic [NumWbb-1:0] w_fetched_q;
  line_t [NumWbb-1:0] line_q;
  wbb_t alloc_ptr_q;
  wbb_t aw_ptr_q;
  wbb_t w_ptr_q;
  wbb_t b_ptr_q;

  // ------------------------------------------------------------------
  // Allocation and fill
  // ------------------------------------------------------------------

  logic fill_full;
  logic [$clog2(FillDepth+1)-1:0] unused_fill_count;
  logic fill_empty;
  fill_t fill_head;
  logic alloc_ok;
  logic alloc;
  logic fill;
  logic wr_posted_valid_q;
  slot_t wr_posted_q;

  // Allocate in order, never over an entry pinned by a forwarded read
  assign alloc_ok = live_q && !valid_q[alloc_ptr_q] && !pinned_q[alloc_ptr_q] && !fill_full;
  assign buf_rd_valid_o = wr_req_valid_i && alloc_ok;
  assign buf_rd_slot_o = wr_req_i.slot;
  assign wr_req_ready_o = alloc_ok && buf_rd_ready_i;
  assign alloc = wr_req_valid_i && wr_req_ready_o;
  assign fill = buf_rd_data_valid_i;

  shn_fifo #(
      .T    (fill_t),
      .Depth(FillDepth)
  ) u_fill_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (alloc),
      .data_i ('{idx: alloc_ptr_q, slot: wr_req_i.slot}),
      .pop_i  (fill),
      .data_o (fill_head),
      .empty_o(fill_empty),
      .full_o (fill_full),
      .count_o(unused_fill_count)
  );

  // ------------------------------------------------------------------
  // Data and strobe array
  // ------------------------------------------------------------------

  logic w_fetch;
  logic ram_re;
  wbb_t ram_raddr;
  logic [RamW-1:0] ram_rdata;
  be_t ram_strb;
  data_t ram_data;

  assign ram_re = fwd_rd_valid_i || w_fetch;
  assign ram_raddr = fwd_rd_valid_i ? fwd_rd_idx_i : w_ptr_q;

  shn_ram_1r1w #(
      .Width(RamW),
      .Depth(NumWbb)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (fill),
      .waddr_i(fill_head.idx),
      .wdata_i({buf_rd_data_i.be, buf_rd_data_i.data}),
      .wmask_i('1),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  assign {ram_strb, ram_data} = ram_rdata;
  assign fwd_data_o = ram_data;

  // ------------------------------------------------------------------
  // AW, W and B
  // ------------------------------------------------------------------

  logic aw_cand;
  logic aw_load;
  logic aw_valid_q;
  axi_ax_t aw_q;
  logic w_inflight_q;
  logic [WCountW-1:0] w_count;
  logic w_empty;
  logic unused_w_full;
  axi_w_t w_head;
  logic [CountW-1:0] aw_ahead_q;
  logic [CountW-1:0] b_owed_q;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic berr_valid_q;
  line_t berr_line_q;

  // Issue AW for the oldest filled entry
  assign aw_cand = valid_q[aw_ptr_q] && filled_q[aw_ptr_q] && !aw_issued_q[aw_ptr_q];
  assign aw_load = aw_cand && (!aw_valid_q || aw_ready_i);
  assign aw_take = aw_valid_q && aw_ready_i;

  // Prefetch W data after its AW, giving the read port to forwarding first
  assign w_fetch = valid_q[w_ptr_q] && aw_issued_q[w_ptr_q] && !w_fetched_q[w_ptr_q]
                 && !fwd_rd_valid_i && int'(w_count) + int'(w_inflight_q) < WDepth;

  // Drive W from the read register of the queue's own RAM rather than a
  // 577-bit head register. A beat then reaches W one cycle later.
  shn_fifo #(
      .T      (axi_w_t),
      .Depth  (WDepth),
      .HeadReg(1'b0)
  ) u_w_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (w_inflight_q),
      .data_i ('{data: ram_data, strb: ram_strb, last: 1'b1}),
      .pop_i  (w_take),
      .data_o (w_head),
      .empty_o(w_empty),
      .full_o (unused_w_full),
      .count_o(w_count)
  );

  // Hold each W beat until its AW has been taken
  assign w_valid_o = !w_empty && aw_ahead_q != '0;
  assign w_o = w_head;
  assign w_take = w_valid_o && w_ready_i;

  // Stop B while a write error waits to be logged
  assign b_ready_o = live_q && !berr_valid_q;
  assign b_take = b_valid_i && b_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q   <= 1'b0;
      aw_q         <= '0;
      w_inflight_q <= 1'b0;
      aw_ahead_q   <= '0;
      b_owed_q     <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_q.id    <= '0;
        aw_q.addr  <= {line_q[aw_ptr_q], OffsetW'(0)};
        aw_q.len   <= '0;
        aw_q.size  <= 3'(OffsetW);
        aw_q.burst <= 2'b01;
        aw_q.cache <= 4'b0011;
        aw_q.prot  <= '0;
      end else if (aw_take) begin
        aw_valid_q <= 1'b0;
      end

      w_inflight_q <= w_fetch;
      aw_ahead_q   <= aw_ahead_q + CountW'(aw_take) - CountW'(w_take);
      b_owed_q     <= b_owed_q + CountW'(w_take) - CountW'(b_take);
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;

  // ------------------------------------------------------------------
  // Entry state
  // ------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q            <= 1'b0;
      valid_q           <= '0;
      newest_q          <= '0;
      filled_q          <= '0;
      full_q            <= '0;
      pinned_q          <= '0;
      aw_issued_q       <= '0;
      w_fetched_q       <= '0;
      line_q            <= '0;
      alloc_ptr_q       <= '0;
      aw_ptr_q          <= '0;
      w_ptr_q           <= '0;
      b_ptr_q           <= '0;
      wr_posted_valid_q <= 1'b0;
      wr_posted_q       <= '0;
      berr_valid_q      <= 1'b0;
      berr_line_q       <= '0;
    end else begin
      live_q <= 1'b1;

      // Free the oldest entry at its B
      if (b_take) begin
        valid_q[b_ptr_q]  <= 1'b0;
        newest_q[b_ptr_q] <= 1'b0;
        b_ptr_q           <= next_idx(b_ptr_q);
      end

      // Allocate and take over newest from older entries of the line
      if (alloc) begin
        for (int i = 0; i < NumWbb; i++) begin
          if (valid_q[i] && line_q[i] == wr_req_i.addr) newest_q[i] <= 1'b0;
        end
        valid_q[alloc_ptr_q]     <= 1'b1;
        newest_q[alloc_ptr_q]    <= 1'b1;
        filled_q[alloc_ptr_q]    <= 1'b0;
        full_q[alloc_ptr_q]      <= 1'b0;
        aw_issued_q[alloc_ptr_q] <= 1'b0;
        w_fetched_q[alloc_ptr_q] <= 1'b0;
        line_q[alloc_ptr_q]      <= wr_req_i.addr;
        alloc_ptr_q              <= next_idx(alloc_ptr_q);
      end

      // Record the data and post the slot
      wr_posted_valid_q <= fill;
      if (fill) begin
        filled_q[fill_head.idx] <= 1'b1;
        full_q[fill_head.idx]   <= &buf_rd_data_i.be;
        wr_posted_q             <= fill_head.slot;
      end

      if (aw_load) begin
        aw_issued_q[aw_ptr_q] <= 1'b1;
        aw_ptr_q              <= next_idx(aw_ptr_q);
      end

      if (w_fetch) begin
        w_fetched_q[w_ptr_q] <= 1'b1;
        w_ptr_q              <= next_idx(w_ptr_q);
      end

      if (fwd_rd_valid_i) pinned_q[fwd_rd_idx_i] <= 1'b0;
      if (pin_valid_i) pinned_q[pin_idx_i] <= 1'b1;

      // Keep a write error until it is logged
      if (b_take && b_i.resp[1]) begin
        berr_valid_q <= 1'b1;
        berr_line_q  <= line_q[b_ptr_q];
      end else if (berr_ready_i) begin
        berr_valid_q <= 1'b0;
      end
    end
  end

  assign wr_posted_valid_o = wr_posted_valid_q;
  assign wr_posted_o = wr_posted_q;
  assign ent_valid_o = valid_q;
  assign ent_newest_o = newest_q;
  assign ent_full_o = filled_q & full_q;
  assign ent_line_o = line_q;
  assign alloc_valid_o = alloc;
  assign alloc_idx_o = alloc_ptr_q;
  assign alloc_line_o = wr_req_i.addr;
  assign berr_valid_o = berr_valid_q;
  assign berr_line_o = berr_line_q;

  logic unused_b_id;
  assign unused_b_id = ^b_i.id;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `SHN_ASSERT_STABLE(aw_stable_a, aw_valid_o, aw_ready_i, aw_o)
  `SHN_ASSERT_STABLE(w_stable_a, w_valid_o, w_ready_i, w_o)
  `SHN_ASSERT_STABLE(b_stable_a, b_valid_i, b_ready_o, b_i)
  `SHN_ASSERT(b_owed_a, !b_valid_i || b_owed_q != '0)
  `SHN_ASSERT(b_in_order_a, !b_take || (valid_q[b_ptr_q] && aw_issued_q[b_ptr_q]))
  `SHN_ASSERT(b_id_zero_a, !b_valid_i || b_i.id == '0)
  `SHN_ASSERT(fill_expected_a, !fill || !fill_empty)
  `SHN_ASSERT(fill_allocated_a, !fill || (valid_q[fill_head.idx] && !filled_q[fill_head.idx]))
  `SHN_ASSERT(alloc_free_a, !alloc || !valid_q[alloc_ptr_q])
  `SHN_ASSERT(oldest_valid_a, valid_q == '0 || valid_q[b_ptr_q])
  `SHN_ASSERT(wrapped_full_a, !valid_q[alloc_ptr_q] || valid_q == '1)
  `SHN_ASSERT(pin_once_a, !pin_valid_i || !pinned_q[pin_idx_i])
  `SHN_ASSERT(pin_full_a, !pin_valid_i || (valid_q[pin_idx_i] && filled_q[pin_idx_i]))
  `SHN_ASSERT(fwd_pinned_a, !fwd_rd_valid_i || pinned_q[fwd_rd_idx_i])
  `SHN_ASSERT(aw_ahead_range_a, int'(aw_ahead_q) <= NumWbb)
  `SHN_ASSERT(b_owed_range_a, int'(b_owed_q) <= NumWbb)
  `SHN_ASSERT_KNOWN(aw_valid_known_a, aw_valid_o)
  `SHN_ASSERT_KNOWN(w_valid_known_a, w_valid_o)

`ifndef SYNTHESIS
  // at most one newest entry per line
  always_comb begin
    for (int i = 0; i < NumWbb; i++) begin
      for (int j = i + 1; j < NumWbb; j++) begin
        newest_unique_a :
        assert (!rst_ni || !(valid_q[i] && valid_q[j] && newest_q[i] && newest_q[j]
                && line_q[i] == line_q[j]))
        else $error("%m: two newest writeback entries for one line");
      end
    end
  end
`endif

endmodule
