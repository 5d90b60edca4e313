// Extended Hamming decode for filter words

localparam int SecNone = 0;
localparam int SecCorrected = 1;
localparam int SecDouble = 2;

// check bits r for k data bits: smallest r with 2^r >= k + r + 1
function automatic int hamming_r(int k);
  int r;
  r = 1;
  while ((1 << r) < k + r + 1) r++;
  return r;
endfunction

// XOR of the codeword positions of every set data bit
function automatic int data_positions(logic [1023:0] d, int k, output bit parity);
  /*verilator no_inline_task*/
  int pos;
  int idx;
  int acc;
  acc = 0;
  parity = 0;
  pos = 1;
  idx = 0;
  while (idx < k) begin
    if ((pos & (pos - 1)) != 0) begin
      if (d[idx]) begin
        acc ^= pos;
        parity ^= 1'b1;
      end
      idx++;
    end
    pos++;
  end
  return acc;
endfunction

function automatic logic [15:0] secded_encode(logic [1023:0] d, int k);
  /*verilator no_inline_task*/
  int r;
  int c;
  bit par;
  logic [15:0] ecc;
  r   = hamming_r(k);
  c   = data_positions(d, k, par);
  ecc = '0;
  for (int i = 0; i < r; i++) begin
    ecc[i] = c[i];
    par ^= c[i];
  end
  ecc[r] = par;
  return ecc;
endfunction

// decode and correct; returns SecNone, SecCorrected or SecDouble
function automatic int secded_decode(logic [1023:0] d, int k, logic [15:0] ecc,
                                     output logic [1023:0] fixed);
  /*verilator no_inline_task*/
  int r;
  int s;
  int c;
  bit par;
  bit q;
  int pos;
  int idx;
  r = hamming_r(k);
  fixed = d;
  c = data_positions(d, k, par);
  s = 0;
  q = ecc[r] ^ par;
  for (int i = 0; i < r; i++) begin
    s |= (int'(ecc[i]) ^ ((c >> i) & 1)) << i;
    q ^= ecc[i];
  end
  if (s == 0 && !q) return SecNone;
  if (!q) return SecDouble;
  if (s > k + r) return SecDouble;
  if (s != 0 && (s & (s - 1)) != 0) begin
    pos = 1;
    idx = 0;
    while (pos < s) begin
      if ((pos & (pos - 1)) != 0) idx++;
      pos++;
    end
    fixed[idx] = !fixed[idx];
  end
  return SecCorrected;
endfunction

// worked examples of the code
function automatic void secded_selftest();
  int k[13] = '{54, 54, 54, 54, 54, 45, 45, 45, 120, 120, 120, 120, 120};
  logic [127:0] d[13];
  logic [7:0] code[13] = '{
      8'h43,
      8'h45,
      8'h5d,
      8'h7c,
      8'h03,
      8'h43,
      8'h73,
      8'h7f,
      8'h83,
      8'h85,
      8'h9d,
      8'h7f,
      8'hff
  };
  logic [1023:0] fixed;
  logic [15:0] ecc;
  d = '{
      128'h1,
      128'h2,
      128'h1_2345_6789_abcd,
      128'h20_0000_0000_0000,
      128'h3f_ffff_ffff_ffff,
      128'h1,
      128'h1000_0000_0000,
      128'h1fff_ffff_ffff,
      128'h1,
      128'h2,
      128'h1_2345_6789_abcd,
      128'h1 << 119,
      (128'h1 << 120) - 1
  };
  for (int i = 0; i < 13; i++) begin
    ecc = secded_encode(1024'(d[i]), k[i]);
    if (ecc != 16'(code[i]))
      fail($sformatf("secded example %0d: code 0x%0h, expected 0x%0h", i, ecc, code[i]));
    if (secded_decode(1024'(d[i]), k[i], ecc, fixed) != SecNone)
      fail($sformatf("secded example %0d does not decode clean", i));
    if (secded_decode(
            1024'(d[i] ^ 128'h4), k[i], ecc, fixed
        ) != SecCorrected || fixed != 1024'(d[i]))
      fail($sformatf("secded example %0d: single error not corrected", i));
    if (secded_decode(1024'(d[i] ^ 128'h5), k[i], ecc, fixed) != SecDouble)
      fail($sformatf("secded example %0d: double error not detected", i));
  end
endfunction

// codeword position of data bit idx
function automatic int data_bit_position(int idx);
  int pos;
  int n;
  pos = 0;
  n   = -1;
  while (n < idx) begin
    pos++;
    if ((pos & (pos - 1)) != 0) n++;
  end
  return pos;
endfunction
