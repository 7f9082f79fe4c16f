// Property macro of the checkers, for the proofs and for simulation
`ifndef LGN_PROP_SVH
`define LGN_PROP_SVH

// The proofs take immediate assertions only, so FORMAL gives an immediate form
// of the same expression, checked in every cycle out of reset.
// LGN_ASSUME states what the proof takes as given from the rest of the chip,
// and simulation checks it like any other property.
`ifdef FORMAL
`define LGN_PROP(name, prop, clk = clk_i, rst_n = rst_ni) \
  always_comb if (rst_n) name: assert (prop);
`define LGN_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  always_comb if (rst_n) name: assume (prop);
`else
`define LGN_PROP(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("property %m failed");
`define LGN_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  `LGN_PROP(name, prop, clk, rst_n)
`endif

`endif
