// Assertion macros
`ifndef SHN_ASSERT_SVH
`define SHN_ASSERT_SVH

// Concurrent assertions run in simulation only. Formal harnesses use
// immediate assertions over registered state, because the formal
// front end takes no implications or sequences.
`ifndef SYNTHESIS

`define SHN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define SHN_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define SHN_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

// a signal is never X or Z once out of reset
`define SHN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `SHN_ASSERT(name, !$isunknown(sig), clk, rst_n)

// a valid payload holds until taken
`define SHN_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `SHN_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

// a one-hot or empty vector
`define SHN_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  `SHN_ASSERT(name, $onehot0(sig), clk, rst_n)

// Check a combinational module with no clock. The property must hold for
// any input, because the check also runs on the random values before reset.
`define SHN_ASSERT_COMB(name, prop) \
  always_comb begin \
    name: assert (prop) \
    else $error("%m: assertion %s failed", `"name`"); \
  end

`else

`define SHN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define SHN_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define SHN_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define SHN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define SHN_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define SHN_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define SHN_ASSERT_COMB(name, prop)

`endif

`endif
