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
    // X5, result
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
  // X2: select the word that holds the operand
  // ------------------------------------------------------------------

  logic [WordSelW-1:0] word_sel;
  logic x3_valid_q;
  atomic_job_t x3_q;
  atomic_data_t x3_old_q;

  assign word_sel = in_i.req.offset[OffsetW-1-:WordSelW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) x3_valid_q <= 1'b0;
    else x3_valid_q <= in_valid_i;
  end

  // Stages load every cycle, because the pipeline never stalls and a valid
  // bit travels with each Atomic.
  always_ff @(posedge clk_i) begin
    x3_q     <= in_i;
    x3_old_q <= line_i[word_sel*AtomicDataW+:AtomicDataW];
  end

  // ------------------------------------------------------------------
  // X3: pick the half and extend the operands
  // ------------------------------------------------------------------

  logic x3_upper;
  logic x3_signed;
  logic x4_valid_q;
  atomic_job_t x4_q;
  atomic_data_t x4_old_q;

  assign x3_upper  = x3_q.req.offset[2];
  assign x3_signed = signed_op(x3_q.req.aop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) x4_valid_q <= 1'b0;
    else x4_valid_q <= x3_valid_q;
  end

  always_ff @(posedge clk_i) begin
    x4_q.trk     <= x3_q.trk;
    x4_q.req     <= x3_q.req;
    x4_q.value   <= extend(x3_q.value, x3_q.req.asize, x3_upper, x3_signed);
    x4_q.compare <= extend(x3_q.compare, x3_q.req.asize, x3_upper, 1'b0);
    x4_old_q     <= extend(x3_old_q, x3_q.req.asize, x3_upper, x3_signed);
  end

  // ------------------------------------------------------------------
  // X4: 64-bit add and compares, a stage of their own
  // ------------------------------------------------------------------

  // Flip the sign bits for a signed compare, so one unsigned comparator
  // serves both orders.
  logic x4_flip;
  atomic_data_t x4_old_key;
  atomic_data_t x4_value_key;
  logic x5_valid_q;
  trk_t x5_trk_q;
  atomic_req_t x5_req_q;
  atomic_data_t x5_value_q;
  atomic_data_t x5_old_q;
  atomic_data_t x5_sum_q;
  logic x5_equal_q;
  logic x5_less_q;

  assign x4_flip = signed_op(x4_q.req.aop);
  assign x4_old_key = {x4_old_q[AtomicDataW-1] ^ x4_flip, x4_old_q[AtomicDataW-2:0]};
  assign x4_value_key = {x4_q.value[AtomicDataW-1] ^ x4_flip, x4_q.value[AtomicDataW-2:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) x5_valid_q <= 1'b0;
    else x5_valid_q <= x4_valid_q;
  end

  always_ff @(posedge clk_i) begin
    x5_trk_q   <= x4_q.trk;
    x5_req_q   <= x4_q.req;
    x5_value_q <= x4_q.value;
    x5_old_q   <= x4_old_q;
    x5_sum_q   <= x4_old_q + x4_q.value;
    x5_equal_q <= x4_old_q == x4_q.compare;
    x5_less_q  <= x4_old_key < x4_value_key;
  end

  // ------------------------------------------------------------------
  // X5: choose the result
  // ------------------------------------------------------------------

  atomic_data_t result;

  always_comb begin
    unique case (x5_req_q.aop)
      AtoAdd: result = x5_sum_q;
      AtoSwap: result = x5_value_q;
      AtoCas: result = x5_equal_q ? x5_value_q : x5_old_q;
      AtoSmin, AtoUmin: result = x5_less_q ? x5_old_q : x5_value_q;
      AtoSmax, AtoUmax: result = x5_less_q ? x5_value_q : x5_old_q;
      default: result = x5_old_q;
    endcase
  end

  assign out_valid_o = x5_valid_q;
  assign out_o = '{trk: x5_trk_q, req: x5_req_q, result: result};

  `SHN_ASSERT_KNOWN(valid_known_a, {in_valid_i, out_valid_o})
  `SHN_ASSERT(in_known_a, in_valid_i |-> !$isunknown(in_i))
  `SHN_ASSERT(out_op_defined_a, out_valid_o |-> out_o.req.aop != atomic_op_e'(3'd7))

endmodule
