// Slice hash
module shn_slice_hash
  import shn_pkg::*;
#(
    parameter int NumSlices = 1
) (
    input  line_t              line_i,
    output logic [SliceW-1:0]  slice_o
);
endmodule
