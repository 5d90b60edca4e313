// SECDED decoder
module shn_secded_dec #(
    parameter  int DataW = 8,
    localparam int EccW  = shn_pkg::secded_bits(DataW),
    localparam int ChkW  = EccW - 1
) (
    input  logic [DataW-1:0] data_i,
    input  logic [ EccW-1:0] ecc_i,
    output logic [DataW-1:0] data_o,
    output logic [ EccW-1:0] ecc_o,
    output logic             sec_o,
    output logic             ded_o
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

  logic [ChkW-1:0] syndrome;
  logic            parity;

  // Compute the syndrome and overall parity
  for (genvar i = 0; i < ChkW; i++) begin : g_syndrome
    localparam logic [DataW-1:0] Mask = check_mask(i);
    assign syndrome[i] = ecc_i[i] ^ (^(data_i & Mask));
  end

  assign parity = (^data_i) ^ (^ecc_i);

  // Flip the data bit named by the syndrome
  for (genvar d = 0; d < DataW; d++) begin : g_fix
    localparam logic [ChkW-1:0] Pos = ChkW'(data_pos(d));
    assign data_o[d] = data_i[d] ^ (parity && syndrome == Pos);
  end

  // Flip the check bit named by the syndrome, or the parity bit
  for (genvar i = 0; i < ChkW; i++) begin : g_fix_check
    localparam logic [ChkW-1:0] Pos = ChkW'(1 << i);
    assign ecc_o[i] = ecc_i[i] ^ (parity && syndrome == Pos);
  end

  assign ecc_o[ChkW] = ecc_i[ChkW] ^ (parity && syndrome == '0);

  assign sec_o = parity;
  assign ded_o = !parity && syndrome != '0;

  // Encode the input again for the checks
`ifndef SYNTHESIS
  logic [EccW-1:0] fresh_ecc;

  shn_secded_enc #(
      .DataW(DataW)
  ) u_fresh_enc (
      .data_i(data_i),
      .ecc_o (fresh_ecc)
  );
`endif

  `SHN_ASSERT_COMB(corrupt_flagged_a, sec_o || ded_o || ecc_i == fresh_ecc)
  `SHN_ASSERT_COMB(one_flag_a, !(sec_o && ded_o))
  `SHN_ASSERT_COMB(clean_unchanged_a, sec_o || (data_o == data_i && ecc_o == ecc_i))
  `SHN_ASSERT_COMB(single_flip_a, $countones({data_o ^ data_i, ecc_o ^ ecc_i}) <= 1)

endmodule
