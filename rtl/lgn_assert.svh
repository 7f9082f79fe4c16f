// Assertion macros shared by every module
`ifndef LGN_ASSERT_SVH
`define LGN_ASSERT_SVH

`ifndef SYNTHESIS
`define LGN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion %m failed");

`define LGN_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni) \
  `LGN_ASSERT(name, !(cond), clk, rst_n)

`define LGN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `LGN_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define LGN_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `LGN_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`define LGN_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define LGN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define LGN_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni)
`define LGN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define LGN_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define LGN_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
