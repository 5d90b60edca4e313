// Slice hash
module shn_slice_hash
  import shn_pkg::*;
#(
    parameter int NumSlices = 1
) (
    input  line_t              line_i,
    output logic  [SliceW-1:0] slice_o
);

  `include "shn_assert.svh"

  assign slice_o = slice_of(line_i, NumSlices);

  if (NumSlices < 1 || NumSlices > MaxSlices) begin : gen_bad_count
    $error("shn_slice_hash: NumSlices out of range");
  end

  `SHN_ASSERT_COMB(slice_in_range_a, int'(slice_o) < NumSlices)

endmodule
