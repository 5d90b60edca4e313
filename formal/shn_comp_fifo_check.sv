// FIFO against the reference queue
module shn_comp_fifo_check #(
    parameter type T = logic,
    parameter int Depth = 2,
    parameter int MaxFlopBits = 512
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic push_i,
    input  T     data_i,
    input  logic pop_i,
    output logic bad_o,
    output logic inv_bad_o
);

  localparam int CountW = $clog2(Depth + 1);

  logic push;
  logic pop;
  T data;
  logic empty;
  logic full;
  logic [CountW-1:0] count;
  T [Depth-1:0] slot;
  logic [CountW-1:0] slot_count;

  // Keep to the FIFO's own rules, which its users prove in their harnesses
  assign push = push_i && (!full || pop);
  assign pop  = pop_i && !empty;

  shn_fifo #(
      .T          (T),
      .Depth      (Depth),
      .MaxFlopBits(MaxFlopBits)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (data_i),
      .pop_i  (pop),
      .data_o (data),
      .empty_o(empty),
      .full_o (full),
      .count_o(count)
  );

  shn_comp_queue #(
      .T    (T),
      .Depth(Depth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (data_i),
      .pop_i  (pop),
      .slot_o (slot),
      .count_o(slot_count)
  );

  // Compare the ports with the reference queue
  assign bad_o = count != slot_count || empty != (slot_count == '0) ||
      full != (int'(slot_count) == Depth) || (slot_count != '0 && data != slot[0]);

  // Tie the storage to the queue, slot by slot from the read pointer. Each
  // form below is the one that shn_fifo selects for these parameters.
  localparam bit UseRam = $bits(T) * Depth > MaxFlopBits && Depth > 1;

  // Find the storage index of a slot
  function automatic int wrap(input int index);
    return index >= Depth ? index - Depth : index;
  endfunction

  if (!UseRam) begin : g_flop
    always_comb begin
      inv_bad_o = int'(u_fifo.wr_ptr_q) != wrap(int'(u_fifo.rd_ptr_q) + int'(count)) ||
          int'(u_fifo.rd_ptr_q) >= Depth || int'(count) > Depth;
      for (int i = 0; i < Depth; i++) begin
        if (i < int'(count) && u_fifo.g_flop.mem_q[wrap(int'(u_fifo.rd_ptr_q)+i)] != slot[i]) begin
          inv_bad_o = 1'b1;
        end
      end
    end
  end else begin : g_ram
    always_comb begin
      inv_bad_o = int'(u_fifo.g_ram.ram_count_q) + int'(count != '0) != int'(count) ||
          int'(u_fifo.wr_ptr_q) != wrap(int'(u_fifo.rd_ptr_q) + int'(u_fifo.g_ram.ram_count_q)) ||
          int'(u_fifo.rd_ptr_q) >= Depth || int'(count) > Depth;
      for (int i = 1; i < Depth; i++) begin
        if (i < int'(count) && T'(u_fifo.g_ram.u_ram.mem[wrap(
                int'(u_fifo.rd_ptr_q)+i-1
            )]) != slot[i]) begin
          inv_bad_o = 1'b1;
        end
      end
    end
  end

endmodule
