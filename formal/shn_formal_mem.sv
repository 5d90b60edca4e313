// Abstract AXI memory with bounded latency
module shn_formal_mem
  import shn_pkg::*;
#(
    parameter int Slots   = 4,
    parameter int MaxWait = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices
    input logic        ar_go_i,
    input logic        r_go_i,
    input logic  [1:0] r_pick_i,
    input logic        aw_go_i,
    input logic        w_go_i,
    input logic        b_go_i,
    input data_t       data_i,

    input  logic    aw_valid_i,
    input  axi_ax_t aw_i,
    output logic    aw_ready_o,
    input  logic    w_valid_i,
    input  axi_w_t  w_i,
    output logic    w_ready_o,
    output logic    b_valid_o,
    output axi_b_t  b_o,
    input  logic    b_ready_i,
    input  logic    ar_valid_i,
    input  axi_ax_t ar_i,
    output logic    ar_ready_o,
    output logic    r_valid_o,
    output axi_r_t  r_o,
    input  logic    r_ready_i
);

  localparam int SlotIdxW = $clog2(Slots);

  logic [Slots-1:0] rd_valid_q;
  axi_id_t rd_id_q[Slots];
  logic [2:0] rd_age_q[Slots];
  logic [2:0] ar_wait_q;
  logic [2:0] aw_wait_q;
  logic [2:0] w_wait_q;
  logic [2:0] b_wait_q;
  logic [2:0] aw_count_q;
  logic [2:0] w_count_q;

  // ------------------------------------------------------------------
  // Reads: any order, the oldest forced out once it is due
  // ------------------------------------------------------------------

  logic ar_take;
  logic [SlotIdxW-1:0] ar_slot;
  logic ar_room;
  logic [SlotIdxW-1:0] r_slot;
  logic r_due;

  always_comb begin
    ar_room = 1'b0;
    ar_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!rd_valid_q[s]) begin
        ar_room = 1'b1;
        ar_slot = SlotIdxW'(s);
      end
    end
  end

  assign ar_ready_o = ar_room && (ar_go_i || int'(ar_wait_q) >= MaxWait);
  assign ar_take = ar_valid_i && ar_ready_o;

  // Choose the beat to return
  always_comb begin
    r_due  = 1'b0;
    r_slot = SlotIdxW'(r_pick_i);
    for (int s = Slots - 1; s >= 0; s--) begin
      if (rd_valid_q[s] && int'(rd_age_q[s]) >= MaxWait) begin
        r_due  = 1'b1;
        r_slot = SlotIdxW'(s);
      end
    end
    if (!r_due && !rd_valid_q[r_slot]) begin
      for (int s = Slots - 1; s >= 0; s--) begin
        if (rd_valid_q[s]) r_slot = SlotIdxW'(s);
      end
    end
  end

  assign r_valid_o = rd_valid_q != '0 && (r_go_i || r_due);

  always_comb begin
    r_o      = '0;
    r_o.id   = rd_id_q[r_slot];
    r_o.data = data_i;
    r_o.last = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      ar_wait_q  <= '0;
      for (int s = 0; s < Slots; s++) begin
        rd_age_q[s] <= '0;
        rd_id_q[s]  <= '0;
      end
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (rd_valid_q[s] && rd_age_q[s] != 3'd7) rd_age_q[s] <= rd_age_q[s] + 3'd1;
      end
      if (r_valid_o && r_ready_i) rd_valid_q[r_slot] <= 1'b0;
      if (ar_take) begin
        rd_valid_q[ar_slot] <= 1'b1;
        rd_id_q[ar_slot] <= ar_i.id;
        rd_age_q[ar_slot] <= '0;
      end
      ar_wait_q <= (ar_valid_i && !ar_ready_o) ? ar_wait_q + 3'd1 : '0;
    end
  end

  // ------------------------------------------------------------------
  // Writes: B in order once AW and W have both arrived
  // ------------------------------------------------------------------

  logic aw_take;
  logic w_take;
  logic b_take;
  logic b_pending;

  assign aw_ready_o = int'(aw_count_q) < Slots && (aw_go_i || int'(aw_wait_q) >= MaxWait);
  assign w_ready_o = int'(w_count_q) < Slots && (w_go_i || int'(w_wait_q) >= MaxWait);
  assign aw_take = aw_valid_i && aw_ready_o;
  assign w_take = w_valid_i && w_ready_o;
  assign b_pending = aw_count_q != '0 && w_count_q != '0;
  assign b_valid_o = b_pending && (b_go_i || int'(b_wait_q) >= MaxWait);
  assign b_o = '0;
  assign b_take = b_valid_o && b_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      aw_wait_q  <= '0;
      w_wait_q   <= '0;
      b_wait_q   <= '0;
    end else begin
      aw_count_q <= aw_count_q + 3'(aw_take) - 3'(b_take);
      w_count_q  <= w_count_q + 3'(w_take) - 3'(b_take);
      aw_wait_q  <= (aw_valid_i && !aw_ready_o) ? aw_wait_q + 3'd1 : '0;
      w_wait_q   <= (w_valid_i && !w_ready_o) ? w_wait_q + 3'd1 : '0;
      b_wait_q   <= (b_pending && !b_valid_o) ? b_wait_q + 3'd1 : '0;
    end
  end

endmodule
