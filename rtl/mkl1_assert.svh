// Assertion macros shared by every module of the block.
`ifndef MKL1_ASSERT_SVH
`define MKL1_ASSERT_SVH

// Concurrent checks are left out of synthesis and of the formal front end,
// which takes only single-expression clocked assertions.
`ifndef SYNTHESIS
`ifndef MKL1_NO_SVA

`define MKL1_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define MKL1_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define MKL1_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

`define MKL1_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `MKL1_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define MKL1_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  `MKL1_ASSERT(name, $onehot0(sig), clk, rst_n)

`else
`define MKL1_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define MKL1_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define MKL1_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define MKL1_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define MKL1_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`endif
`else
`define MKL1_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define MKL1_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define MKL1_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define MKL1_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define MKL1_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
