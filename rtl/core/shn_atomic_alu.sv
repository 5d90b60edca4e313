// Atomic arithmetic pipeline
module shn_atomic_alu
  import shn_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // X2, with the slot data
    input  logic        in_valid_i,
    input  atomic_job_t in_i,
    input  data_t       line_i,
    // X4, result
    output logic        out_valid_o,
    output atomic_wr_t  out_o
);

  `include "shn_assert.svh"

  localparam int WordBytes = AtomicDataW / 8;
  localparam int HalfW = AtomicDataW / 2;
  localparam int WordSelW = $clog2(LineBytes / WordBytes);

  // operand of the given size, extended to 64 bits
  function automatic atomic_data_t extend(input atomic_data_t word, input logic asize,
                                          input logic upper, input logic signed_op);
    logic [HalfW-1:0] half;
    if (asize) return word;
    half = upper ? word[AtomicDataW-1:HalfW] : word[HalfW-1:0];
    return signed_op ? {{HalfW{half[HalfW-1]}}, half} : {{HalfW{1'b0}}, half};
  endfunction

  function automatic logic signed_op(input atomic_op_e aop);
    return aop == AtoSmin || aop == AtoSmax;
  endfunction

  // ------------------------------------------------------------------
  // X2: select the operand word and half, and extend the operands
  // ------------------------------------------------------------------

  logic [WordSelW-1:0] word_sel;
  logic in_upper;
  logic in_signed;
  atomic_data_t in_old;
  logic x3_valid_q;
  atomic_job_t x3_q;
  atomic_data_t x3_old_q;

  assign word_sel = in_i.req.offset[OffsetW-1-:WordSelW];
  assign in_upper = in_i.req.offset[2];
  assign in_signed = signed_op(in_i.req.aop);
  assign in_old = line_i[word_sel*AtomicDataW+:AtomicDataW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) x3_valid_q <= 1'b0;
    else x3_valid_q <= in_valid_i;
  end

  // Stages load every cycle, because the pipeline never stalls and a valid
  // bit travels with each Atomic.
  always_ff @(posedge clk_i) begin
    x3_q.trk     <= in_i.trk;
    x3_q.req     <= in_i.req;
    x3_q.value   <= extend(in_i.value, in_i.req.asize, in_upper, in_signed);
    x3_q.compare <= extend(in_i.compare, in_i.req.asize, in_upper, 1'b0);
    x3_old_q     <= extend(in_old, in_i.req.asize, in_upper, in_signed);
  end

  // ------------------------------------------------------------------
  // X3: 64-bit add and compares, a stage of their own
  // ------------------------------------------------------------------

  // Flip the sign bits for a signed compare, so one unsigned comparator
  // serves both orders.
  logic x3_flip;
  atomic_data_t x3_old_key;
  atomic_data_t x3_value_key;
  logic x4_valid_q;
  trk_t x4_trk_q;
  atomic_req_t x4_req_q;
  atomic_data_t x4_value_q;
  atomic_data_t x4_old_q;
  atomic_data_t x4_sum_q;
  logic x4_equal_q;
  logic x4_less_q;

  assign x3_flip = signed_op(x3_q.req.aop);
  assign x3_old_key = {x3_old_q[AtomicDataW-1] ^ x3_flip, x3_old_q[AtomicDataW-2:0]};
  assign x3_value_key = {x3_q.value[AtomicDataW-1] ^ x3_flip, x3_q.value[AtomicDataW-2:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) x4_valid_q <= 1'b0;
    else x4_valid_q <= x3_valid_q;
  end

  always_ff @(posedge clk_i) begin
    x4_trk_q   <= x3_q.trk;
    x4_req_q   <= x3_q.req;
    x4_value_q <= x3_q.value;
    x4_old_q   <= x3_old_q;
    x4_sum_q   <= x3_old_q + x3_q.value;
    x4_equal_q <= x3_old_q == x3_q.compare;
    x4_less_q  <= x3_old_key < x3_value_key;
  end

  // ------------------------------------------------------------------
  // X4: choose the result
  // ------------------------------------------------------------------

  atomic_data_t result;

  always_comb begin
    unique case (x4_req_q.aop)
      AtoAdd: result = x4_sum_q;
      AtoSwap: result = x4_value_q;
      AtoCas: result = x4_equal_q ? x4_value_q : x4_old_q;
      AtoSmin, AtoUmin: result = x4_less_q ? x4_old_q : x4_value_q;
      AtoSmax, AtoUmax: result = x4_less_q ? x4_value_q : x4_old_q;
      default: result = x4_old_q;
    endcase
  end

  assign out_valid_o = x4_valid_q;
  assign out_o = '{trk: x4_trk_q, req: x4_req_q, result: result};

  `SHN_ASSERT_KNOWN(valid_known_a, {in_valid_i, out_valid_o})
  `SHN_ASSERT(in_known_a, in_valid_i |-> !$isunknown(in_i))
  `SHN_ASSERT(out_op_defined_a, out_valid_o |-> out_o.req.aop != atomic_op_e'(3'd7))

endmodule
