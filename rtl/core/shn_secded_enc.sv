// SECDED encoder
module shn_secded_enc #(
    parameter  int DataW = 8,
    localparam int EccW  = shn_pkg::secded_bits(DataW),
    localparam int ChkW  = EccW - 1
) (
    input  logic [DataW-1:0] data_i,
    output logic [ EccW-1:0] ecc_o
);

  `include "shn_assert.svh"

  // Place data bit d in the codeword, skipping the powers of two
  function automatic int data_pos(input int d);
    int pos;
    int count;
    pos   = 0;
    count = -1;
    while (count < d) begin
      pos++;
      if ((pos & (pos - 1)) != 0) count++;
    end
    return pos;
  endfunction

  // Select the data bits covered by check bit i
  function automatic logic [DataW-1:0] check_mask(input int i);
    logic [DataW-1:0] mask;
    int pos;
    for (int d = 0; d < DataW; d++) begin
      pos = data_pos(d);
      mask[d] = ((pos >> i) & 1) != 0;
    end
    return mask;
  endfunction

  logic [ChkW-1:0] check;

  for (genvar i = 0; i < ChkW; i++) begin : g_check
    localparam logic [DataW-1:0] Mask = check_mask(i);
    assign check[i] = ^(data_i & Mask);
  end

  assign ecc_o = {(^data_i) ^ (^check), check};

  `SHN_ASSERT_COMB(even_parity_a, ^{data_i, ecc_o} == 1'b0)

endmodule
