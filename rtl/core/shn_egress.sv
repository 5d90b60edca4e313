// Response and data egress
module shn_egress
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // RSP sources
    input  logic          ing_rsp_valid_i,
    input  rsp_flit_t     ing_rsp_i,
    output logic          ing_rsp_ready_o,
    input  logic          trk_rsp_valid_i,
    input  rsp_flit_t     trk_rsp_i,
    output logic          trk_rsp_ready_o,
    // DAT sources
    input  logic          trk_dat_valid_i,
    input  dat_slot_req_t trk_dat_i,
    output logic          trk_dat_ready_o,
    input  logic          byp_valid_i,
    input  dat_flit_t     byp_i,
    output logic          byp_ready_o,
    // data buffer
    output logic          buf_rd_valid_o,
    output slot_t         buf_rd_slot_o,
    input  logic          buf_rd_ready_i,
    input  logic          buf_rd_data_valid_i,
    input  buf_rd_t       buf_rd_data_i,
    // RSP and DAT links
    output logic          rsp_valid_o,
    output rsp_flit_t     rsp_flit_o,
    input  logic          rsp_credit_i,
    output logic          dat_valid_o,
    output dat_flit_t     dat_flit_o,
    input  logic          dat_credit_i
);

  `include "shn_assert.svh"

  // Size the counters well past any agent receive buffer. A return past
  // the limit trips an assertion instead of wrapping silently.
  localparam int CreditW = 5;
  typedef logic [CreditW-1:0] credit_t;

  // ------------------------------------------------------------------
  // RSP channel
  // ------------------------------------------------------------------

  credit_t rsp_credit_q;
  credit_t rsp_credit_d;
  logic rsp_ing_first_q;
  logic rsp_have_credit;
  logic rsp_pick_ing;
  logic rsp_send;

  assign rsp_have_credit = rsp_credit_q != '0;

  // alternate between the sources when both wait
  assign rsp_pick_ing = ing_rsp_valid_i && (!trk_rsp_valid_i || rsp_ing_first_q);
  assign rsp_send = rsp_have_credit && (ing_rsp_valid_i || trk_rsp_valid_i);
  assign ing_rsp_ready_o = rsp_have_credit && rsp_pick_ing;
  assign trk_rsp_ready_o = rsp_have_credit && trk_rsp_valid_i && !rsp_pick_ing;

  always_comb begin
    rsp_credit_d = rsp_credit_q;
    if (rsp_credit_i && !rsp_send) rsp_credit_d = rsp_credit_q + 1'b1;
    else if (!rsp_credit_i && rsp_send) rsp_credit_d = rsp_credit_q - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credit_q    <= '0;
      rsp_ing_first_q <= 1'b1;
    end else begin
      rsp_credit_q <= rsp_credit_d;
      if (rsp_send) rsp_ing_first_q <= !rsp_pick_ing;
    end
  end

  // Send the chosen flit in the cycle it is taken. Both sources already
  // hold it in registers or a register file, and the cycle saved shortens
  // the CreditGrant round trip of a retried request.
  assign rsp_valid_o = rsp_send;
  assign rsp_flit_o  = rsp_pick_ing ? ing_rsp_i : trk_rsp_i;

  // ------------------------------------------------------------------
  // DAT channel
  // ------------------------------------------------------------------

  credit_t dat_credit_q;
  credit_t dat_credit_d;
  logic [BufRdLat-1:0] slot_valid_q;
  dat_hdr_t [BufRdLat-1:0] slot_hdr_q;
  logic slot_due;
  logic byp_take;
  logic slot_credit_ok;
  logic slot_take;
  logic [1:0] dat_spend;
  logic dat_valid_q;
  dat_flit_t dat_flit_q;

  // slot data loads the output now
  assign slot_due = slot_valid_q[BufRdLat-1];

  // Bypass readiness comes from registers only, because the AXI master
  // commits the R beat to the slot or to the link in the same cycle. A
  // bypassed flit leaves in the cycle it is taken, so it only has to miss a
  // slot flit already in the output register.
  assign byp_ready_o = dat_credit_q != '0 && !dat_valid_q;
  assign byp_take = byp_valid_i && byp_ready_o;

  // reserve a credit for a slot send behind any bypass
  assign slot_credit_ok = dat_credit_q > credit_t'(byp_take);
  assign buf_rd_valid_o = trk_dat_valid_i && slot_credit_ok;
  assign buf_rd_slot_o = trk_dat_i.slot;
  assign slot_take = buf_rd_valid_o && buf_rd_ready_i;
  assign trk_dat_ready_o = slot_take;

  assign dat_spend = 2'(byp_take) + 2'(slot_take);

  always_comb begin
    dat_credit_d = dat_credit_q + credit_t'(dat_credit_i) - credit_t'(dat_spend);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_credit_q <= '0;
      slot_valid_q <= '0;
      dat_valid_q  <= 1'b0;
    end else begin
      dat_credit_q <= dat_credit_d;
      slot_valid_q <= {slot_valid_q[BufRdLat-2:0], slot_take};
      dat_valid_q  <= slot_due;
    end
  end

  data_t slot_data;

  // carry slot headers alongside the buffer read
  always_ff @(posedge clk_i) begin
    slot_hdr_q[0] <= trk_dat_i.hdr;
    for (int s = 1; s < BufRdLat; s++) slot_hdr_q[s] <= slot_hdr_q[s-1];
  end

  // Zero the bytes a slot never received. A line from memory or a snoop
  // fills every byte, and an error answer sent from a cleared slot must
  // carry zero data.
  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      slot_data[i*8+:8] = buf_rd_data_i.be[i] ? buf_rd_data_i.data[i*8+:8] : 8'h00;
    end
  end

  // Load the slot flit register in every cycle. It is sent only in the
  // cycle after its read data arrives, and an enable on 600 flops would cost
  // a multiplexer on each.
  always_ff @(posedge clk_i) begin
    dat_flit_q.hdr  <= slot_hdr_q[BufRdLat-1];
    dat_flit_q.be   <= '1;
    dat_flit_q.data <= slot_data;
  end

  assign dat_valid_o = dat_valid_q || byp_take;
  assign dat_flit_o  = dat_valid_q ? dat_flit_q : byp_i;

  // ------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------

`ifndef SYNTHESIS
  // Count returns and sends at the link pins, apart from the credit
  // counters, so the checks below do not lean on the logic they check.
  int rsp_link_balance_q;
  int dat_link_balance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_link_balance_q <= 0;
      dat_link_balance_q <= 0;
    end else begin
      rsp_link_balance_q <= rsp_link_balance_q + int'(rsp_credit_i) - int'(rsp_valid_o);
      dat_link_balance_q <= dat_link_balance_q + int'(dat_credit_i) - int'(dat_valid_o);
    end
  end

  `SHN_ASSERT(rsp_sent_with_credit_a, !rsp_valid_o || rsp_link_balance_q > 0)
  `SHN_ASSERT(dat_sent_with_credit_a, !dat_valid_o || dat_link_balance_q > 0)
  `SHN_ASSERT(rsp_credit_bounded_a, int'(rsp_credit_q) <= rsp_link_balance_q)
  `SHN_ASSERT(dat_credit_bounded_a, int'(dat_credit_q) <= dat_link_balance_q)
`endif

  `SHN_ASSERT(rsp_credit_no_wrap_a, !(rsp_credit_i && !rsp_send && rsp_credit_q == '1))
  `SHN_ASSERT(dat_credit_no_wrap_a, !(dat_credit_i && dat_spend == 2'd0 && dat_credit_q == '1))
  `SHN_ASSERT(slot_data_on_time_a, buf_rd_data_valid_i == slot_due)
  `SHN_ASSERT(one_rsp_source_a, !(ing_rsp_ready_o && trk_rsp_ready_o))
  `SHN_ASSERT(bypass_slot_apart_a, !(byp_take && dat_valid_q))
  `SHN_ASSERT_KNOWN(rsp_credit_known_a, rsp_credit_i)
  `SHN_ASSERT_KNOWN(dat_credit_known_a, dat_credit_i)
  `SHN_ASSERT_KNOWN(rsp_valid_known_a, {ing_rsp_valid_i, trk_rsp_valid_i})
  `SHN_ASSERT_KNOWN(dat_valid_known_a, {trk_dat_valid_i, byp_valid_i})

endmodule
