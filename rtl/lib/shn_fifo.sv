// Flop FIFO
module shn_fifo #(
    parameter type T = logic,
    parameter int Depth = 4,
    localparam int CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  T                  data_i,
    input  logic              pop_i,
    output T                  data_o,
    output logic              empty_o,
    output logic              full_o,
    output logic [CountW-1:0] count_o
);

  localparam int PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  T mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  // advance a pointer with wrap
  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (int'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop_i) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push_i && !pop_i) count_q <= count_q + 1'b1;
      else if (!push_i && pop_i) count_q <= count_q - 1'b1;
    end
  end

  // store payload; data needs no reset
  always_ff @(posedge clk_i) begin
    if (push_i) mem_q[wr_ptr_q] <= data_i;
  end

  assign data_o  = mem_q[rd_ptr_q];
  assign empty_o = count_q == '0;
  assign full_o  = int'(count_q) == Depth;
  assign count_o = count_q;

  `include "shn_assert.svh"
  `SHN_ASSERT(no_overflow_a, !(push_i && full_o && !pop_i))
  `SHN_ASSERT(no_underflow_a, !(pop_i && empty_o))

endmodule
