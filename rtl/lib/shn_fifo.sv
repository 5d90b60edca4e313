// Flop FIFO
module shn_fifo #(
    parameter type T = logic,
    parameter int Depth = 4,
    parameter bit HeadReg = 1'b1,
    parameter int MaxFlopBits = 512,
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

  `include "shn_assert.svh"

  localparam int PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int Width = $bits(T);

  // Keep wide FIFOs in a register file, as the RAM wrapper does for arrays
  // above 512 bits.
  localparam bit UseRam = Width * Depth > MaxFlopBits && Depth > 1;

  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              wr_advance;
  logic              rd_advance;
  logic              head_valid;

  // advance a pointer with wrap
  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (int'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (wr_advance) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (rd_advance) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push_i && !pop_i) count_q <= count_q + 1'b1;
      else if (!push_i && pop_i) count_q <= count_q - 1'b1;
    end
  end

  assign empty_o = !head_valid;
  assign full_o  = int'(count_q) == Depth;
  assign count_o = count_q;

  if (!UseRam) begin : g_flop
    T mem_q[Depth];

    assign wr_advance = push_i;
    assign rd_advance = pop_i;
    assign head_valid = count_q != '0;

    // store payload; data needs no reset
    always_ff @(posedge clk_i) begin
      if (push_i) mem_q[wr_ptr_q] <= data_i;
    end

    assign data_o = mem_q[rd_ptr_q];
  end else begin : g_ram
    // The head is held apart from the entries behind it, which wait in the
    // RAM, so a RAM read never meets a write of the same word.
    logic ram_we;
    logic ram_re;
    logic [Width-1:0] ram_rdata;
    logic [CountW-1:0] ram_count_q;

    assign wr_advance = ram_we;
    assign rd_advance = ram_re;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_count_q <= '0;
      end else begin
        ram_count_q <= ram_count_q + CountW'(ram_we) - CountW'(ram_re);
      end
    end

    shn_ram_1r1w #(
        .Width      (Width),
        .Depth      (Depth),
        .MaxFlopBits(MaxFlopBits)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_we),
        .waddr_i(wr_ptr_q),
        .wdata_i(data_i),
        .wmask_i('1),
        .re_i   (ram_re),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata)
    );

    if (HeadReg) begin : g_head_reg
      // The head is either the bypass register or the RAM read data, which
      // holds until the next read.
      logic bypass_q;
      logic load_bypass;
      logic next_head;
      T bypass_data_q;

      // A new head is due when the head leaves or an empty FIFO takes a push
      assign next_head = (pop_i && count_q > CountW'(1)) || (count_q == '0 && push_i) ||
                         (pop_i && count_q == CountW'(1) && push_i);
      assign ram_re = next_head && ram_count_q != '0;
      assign load_bypass = next_head && ram_count_q == '0;
      assign ram_we = push_i && !load_bypass;
      assign head_valid = count_q != '0;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bypass_q <= 1'b0;
        end else if (next_head) begin
          bypass_q <= load_bypass;
        end
      end

      always_ff @(posedge clk_i) begin
        if (load_bypass) bypass_data_q <= data_i;
      end

      assign data_o = bypass_q ? bypass_data_q : T'(ram_rdata);
    end else begin : g_head_ram
      // Without the bypass register every entry passes through the RAM, and
      // the head is the held read data. A push reaches the head two cycles
      // later instead of one, and the FIFO reads empty until then.
      logic head_valid_q;

      assign ram_re = ram_count_q != '0 && (!head_valid_q || pop_i);
      assign ram_we = push_i;
      assign head_valid = head_valid_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          head_valid_q <= 1'b0;
        end else if (ram_re) begin
          head_valid_q <= 1'b1;
        end else if (pop_i) begin
          head_valid_q <= 1'b0;
        end
      end

      assign data_o = T'(ram_rdata);
    end

    `SHN_ASSERT(ram_behind_head_a, int'(ram_count_q) + int'(head_valid) == int'(count_q))
    `SHN_ASSERT(ram_no_collision_a, !(ram_we && ram_re && wr_ptr_q == rd_ptr_q))
  end

  `SHN_ASSERT(no_overflow_a, !(push_i && full_o && !pop_i))
  `SHN_ASSERT(no_underflow_a, !(pop_i && empty_o))

endmodule
