// Assertion macros

`ifndef MW_ASSERT_SVH
`define MW_ASSERT_SVH

`ifndef SYNTHESIS
`define MW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define MW_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `MW_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid stays up and payload stays stable until ready
`define MW_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: %s", `"name`");

`define MW_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define MW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define MW_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define MW_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define MW_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
