// Line data buffer
module shn_databuf
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // slot clear at allocation
    input  logic                     clr_valid_i,
    input  slot_t                    clr_slot_i,
    input  logic                     evict_clr_valid_i,
    input  slot_t                    evict_clr_slot_i,
    // writes, port BufWrRx never stalls
    input  logic    [BufWrPorts-1:0] wr_valid_i,
    input  buf_wr_t [BufWrPorts-1:0] wr_i,
    output logic    [BufWrPorts-1:0] wr_ready_o,
    output logic                     wr_wait_o,
    // reads, data BufRdLat cycles after the accepted request
    input  logic    [BufRdPorts-1:0] rd_valid_i,
    input  slot_t   [BufRdPorts-1:0] rd_slot_i,
    output logic    [BufRdPorts-1:0] rd_ready_o,
    output logic    [BufRdPorts-1:0] rd_data_valid_o,
    output buf_rd_t [BufRdPorts-1:0] rd_data_o
);

  `include "shn_assert.svh"

  localparam int WrPortW = $clog2(BufWrPorts);
  localparam int RdPortW = $clog2(BufRdPorts);
  localparam int LineRamW = LineBytes + DataW;

  typedef logic [WrPortW-1:0] wr_port_t;
  typedef logic [RdPortW-1:0] rd_port_t;
  typedef logic [LineRamW-1:0] line_word_t;

  // one mask bit per data byte
  function automatic data_t expand_bytes(input be_t be);
    data_t bits;
    for (int b = 0; b < LineBytes; b++) bits[b*8+:8] = {8{be[b]}};
    return bits;
  endfunction

  if (BufRdLat != 2) begin : gen_latency_check
    $error("shn_databuf: read pipeline is built for BufRdLat == 2");
  end

  // ------------------------------------------------------------------
  // Write arbitration
  // ------------------------------------------------------------------

  wr_port_t wr_next_q;
  wr_port_t wr_next_d;
  logic [BufWrPorts-1:0] wr_grant;
  wr_port_t wr_sel;
  logic wr_take;
  buf_wr_t wr_req;

  // Pick the receive port whenever it is valid, because it cannot stall.
  // The other ports share the remaining cycles round-robin.
  always_comb begin
    int p;
    wr_grant = '0;
    wr_sel   = wr_port_t'(BufWrRx);
    for (int k = BufWrPorts - 1; k >= 0; k--) begin
      p = int'(wr_next_q) + k;
      if (p >= BufWrPorts) p -= BufWrPorts;
      if (p != BufWrRx && wr_valid_i[p]) begin
        wr_grant = '0;
        wr_grant[p] = 1'b1;
        wr_sel = wr_port_t'(p);
      end
    end
    if (wr_valid_i[BufWrRx]) begin
      wr_grant = '0;
      wr_grant[BufWrRx] = 1'b1;
      wr_sel = wr_port_t'(BufWrRx);
    end
  end

  assign wr_take = |wr_grant;
  assign wr_req = wr_i[wr_sel];
  assign wr_ready_o = wr_grant | (BufWrPorts'(1) << BufWrRx);

  // Flag a refused write from a flop, so the DAT credit gate in the
  // receiver sees no arbitration path. The receive port is granted
  // whenever it is valid and never raises the flag.
  logic wr_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wr_wait_q <= 1'b0;
    else wr_wait_q <= |(wr_valid_i & ~wr_grant);
  end

  assign wr_wait_o = wr_wait_q;

  // advance the pointer past the last port served
  always_comb begin
    wr_next_d = wr_next_q;
    if (wr_take && int'(wr_sel) != BufWrRx) begin
      wr_next_d = (int'(wr_sel) == BufWrPorts - 1) ? '0 : wr_sel + 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Write merge
  // ------------------------------------------------------------------

  logic w1_valid_q;
  buf_wr_t w1_q;
  logic [NumSlots-1:0] stale_q;
  logic [NumSlots-1:0] stale_d;
  logic fwd_valid_q;
  slot_t fwd_slot_q;
  be_t fwd_mask_q;
  be_t mask_rdata;
  be_t old_mask;
  be_t new_mask;
  be_t byte_en;

  // Take the byte-valid mask from the write one cycle ahead when it hit
  // the same slot, because the mask copy returns the old word for a read
  // that meets a write.
  always_comb begin
    if (fwd_valid_q && fwd_slot_q == w1_q.slot) old_mask = fwd_mask_q;
    else if (stale_q[w1_q.slot]) old_mask = '0;
    else old_mask = mask_rdata;
  end

  // fill data lands only on bytes still invalid
  assign byte_en  = w1_q.fill ? (w1_q.be & ~old_mask) : w1_q.be;
  assign new_mask = old_mask | w1_q.be;

  // A clear leaves the stored mask in place and marks the slot stale
  // instead, so the clear never competes with a write for the RAM port.
  always_comb begin
    stale_d = stale_q;
    if (w1_valid_q) stale_d[w1_q.slot] = 1'b0;
    if (clr_valid_i) stale_d[clr_slot_i] = 1'b1;
    if (evict_clr_valid_i) stale_d[evict_clr_slot_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_next_q   <= '0;
      w1_valid_q  <= 1'b0;
      stale_q     <= '1;
      fwd_valid_q <= 1'b0;
    end else begin
      wr_next_q   <= wr_next_d;
      w1_valid_q  <= wr_take;
      stale_q     <= stale_d;
      fwd_valid_q <= w1_valid_q;
    end
  end

  // Load the write payload and the forwarded mask in every cycle. Each is
  // used only in the cycle after its valid bit, and an enable would cost a
  // mux on every bit.
  always_ff @(posedge clk_i) begin
    w1_q       <= wr_req;
    fwd_slot_q <= w1_q.slot;
    fwd_mask_q <= new_mask;
  end

  // Keep a second copy of the masks for the merge, so that the line RAM
  // read port stays free for the read ports.
  shn_ram_1r1w #(
      .Width(LineBytes),
      .Depth(NumSlots)
  ) u_mask_ram (
      .clk_i  (clk_i),
      .we_i   (w1_valid_q),
      .waddr_i(w1_q.slot),
      .wdata_i(new_mask),
      .wmask_i('1),
      .re_i   (wr_take),
      .raddr_i(wr_req.slot),
      .rdata_o(mask_rdata)
  );

  // ------------------------------------------------------------------
  // Read arbitration
  // ------------------------------------------------------------------

  rd_port_t rd_next_q;
  rd_port_t rd_next_d;
  logic [BufRdPorts-1:0] rd_grant;
  rd_port_t rd_sel;
  logic rd_take;

  always_comb begin
    int p;
    rd_grant = '0;
    rd_sel   = '0;
    for (int k = BufRdPorts - 1; k >= 0; k--) begin
      p = int'(rd_next_q) + k;
      if (p >= BufRdPorts) p -= BufRdPorts;
      if (rd_valid_i[p]) begin
        rd_grant = '0;
        rd_grant[p] = 1'b1;
        rd_sel = rd_port_t'(p);
      end
    end
  end

  assign rd_take = |rd_grant;
  assign rd_ready_o = rd_grant;

  always_comb begin
    rd_next_d = rd_next_q;
    if (rd_take) rd_next_d = (int'(rd_sel) == BufRdPorts - 1) ? '0 : rd_sel + 1'b1;
  end

  // ------------------------------------------------------------------
  // Read pipeline
  // ------------------------------------------------------------------

  logic r1_valid_q;
  slot_t r1_slot_q;
  rd_port_t r1_port_q;
  logic r2_valid_q;
  rd_port_t r2_port_q;
  logic r2_stale_q;
  line_word_t line_rdata;
  line_word_t line_wdata;
  line_word_t line_wmask;

  // Read the RAM one cycle after acceptance. A write accepted in the cycle
  // before the read then reaches the RAM first, and no data bypass is needed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_next_q  <= '0;
      r1_valid_q <= 1'b0;
      r1_slot_q  <= '0;
      r1_port_q  <= '0;
      r2_valid_q <= 1'b0;
      r2_port_q  <= '0;
      r2_stale_q <= 1'b0;
    end else begin
      rd_next_q  <= rd_next_d;
      r1_valid_q <= rd_take;
      r2_valid_q <= r1_valid_q;
      if (rd_take) begin
        r1_slot_q <= rd_slot_i[rd_sel];
        r1_port_q <= rd_sel;
      end
      if (r1_valid_q) begin
        r2_port_q  <= r1_port_q;
        r2_stale_q <= stale_q[r1_slot_q];
      end
    end
  end

  // write the whole mask and the enabled data bytes
  assign line_wdata = {new_mask, w1_q.data};
  assign line_wmask = {{LineBytes{1'b1}}, expand_bytes(byte_en)};

  shn_ram_1r1w #(
      .Width(LineRamW),
      .Depth(NumSlots)
  ) u_line_ram (
      .clk_i  (clk_i),
      .we_i   (w1_valid_q),
      .waddr_i(w1_q.slot),
      .wdata_i(line_wdata),
      .wmask_i(line_wmask),
      .re_i   (r1_valid_q),
      .raddr_i(r1_slot_q),
      .rdata_o(line_rdata)
  );

  // return data to the requesting port
  always_comb begin
    for (int p = 0; p < BufRdPorts; p++) begin
      rd_data_valid_o[p] = r2_valid_q && int'(r2_port_q) == p;
      rd_data_o[p].data = line_rdata[DataW-1:0];
      rd_data_o[p].be = r2_stale_q ? '0 : line_rdata[LineRamW-1-:LineBytes];
    end
  end

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

  `SHN_ASSERT(rx_always_ready_a, wr_ready_o[BufWrRx])
  `SHN_ASSERT_ONEHOT0(wr_grant_onehot_a, wr_grant)
  `SHN_ASSERT_ONEHOT0(rd_grant_onehot_a, rd_grant)
  `SHN_ASSERT_ONEHOT0(rd_data_valid_onehot_a, rd_data_valid_o)
  `SHN_ASSERT(wr_grant_valid_a, (wr_grant & ~wr_valid_i) == '0)
  `SHN_ASSERT(rd_grant_valid_a, (rd_grant & ~rd_valid_i) == '0)
  `SHN_ASSERT(clr_slot_range_a, !clr_valid_i || int'(clr_slot_i) < NumSlots)
  `SHN_ASSERT(wr_slot_range_a, !wr_take || int'(wr_req.slot) < NumSlots)
  `SHN_ASSERT(rd_slot_range_a, !rd_take || int'(rd_slot_i[rd_sel]) < NumSlots)
  `SHN_ASSERT(clr_meets_write_a, !(clr_valid_i && wr_take && clr_slot_i == wr_req.slot))
  `SHN_ASSERT(evict_clr_slot_a, !evict_clr_valid_i || int'(evict_clr_slot_i) >= NumTrk)
  `SHN_ASSERT(evict_clr_meets_write_a,
              !(evict_clr_valid_i && wr_take && evict_clr_slot_i == wr_req.slot))
  `SHN_ASSERT_KNOWN(wr_valid_known_a, wr_valid_i)
  `SHN_ASSERT_KNOWN(rd_valid_known_a, rd_valid_i)
  `SHN_ASSERT_KNOWN(clr_valid_known_a, clr_valid_i)

endmodule
