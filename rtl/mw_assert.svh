// Assertion macros

`ifndef MW_ASSERT_SVH
`define MW_ASSERT_SVH

`ifndef SYNTHESIS
`define MW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define MW_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `MW_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Property that looks back over depth edges ($past, $stable). Verilator
// tests disable iff only at clock edges, so after a reset released with the
// clock stopped the look-back would reach values from before the reset. The
// first depth edges after every reset are therefore excused.
`define MW_ASSERT_PAST(name, prop, depth = 1, clk = clk_i, rst_n = rst_ni) \
  logic [(depth)-1:0] name``_fresh; \
  always_ff @(posedge clk or negedge rst_n) begin \
    if (!rst_n) name``_fresh <= '1; \
    else name``_fresh <= (depth)'({1'b0, name``_fresh} >> 1); \
  end \
  name : assert property (@(posedge clk) disable iff (!rst_n) !name``_fresh[0] |-> (prop)) \
    else $error("%m: %s", `"name`");

// Valid stays up and payload stays stable until ready
`define MW_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `MW_ASSERT_PAST(name, $past((valid) && !(ready)) |-> ((valid) && $stable(payload)), 1, clk, \
                  rst_n)

`define MW_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define MW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define MW_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define MW_ASSERT_PAST(name, prop, depth = 1, clk = clk_i, rst_n = rst_ni)
`define MW_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define MW_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
