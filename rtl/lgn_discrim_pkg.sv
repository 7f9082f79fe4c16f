// Formats and operation codes private to the discriminators
package lgn_discrim_pkg;

  // CORDIC datapath
  localparam int unsigned CordicStages = 18;
  localparam int unsigned CordicLatency = 2 * CordicStages;
  localparam int unsigned AngleW = 26;
  localparam int unsigned AngleFracW = 24;
  localparam int unsigned GuardW = 7;
  localparam int unsigned CordicW = 42;
  localparam int unsigned ShiftW = 6;

  // Parallel-prefix add for the wide adds that a ripple carry cannot finish in one
  // cycle. Callers pass their operands zero-extended and keep the low bits.
  localparam int unsigned FastAddW = 64;

  function automatic logic [FastAddW-1:0] fast_add(logic [FastAddW-1:0] a, logic [FastAddW-1:0] b,
                                                   logic carry_in);
    logic [FastAddW-1:0] gen, prop, gen_next, prop_next;
    gen = a & b;
    prop = a ^ b;
    gen[0] = gen[0] | (prop[0] & carry_in);
    for (int unsigned span = 1; span < FastAddW; span = span * 2) begin
      gen_next  = gen;
      prop_next = prop;
      for (int unsigned k = span; k < FastAddW; k++) begin
        gen_next[k]  = gen[k] | (prop[k] & gen[k-span]);
        prop_next[k] = prop[k] & prop[k-span];
      end
      gen  = gen_next;
      prop = prop_next;
    end
    return a ^ b ^ {gen[FastAddW-2:0], carry_in};
  endfunction

  // Code error divider, one integer and sixteen fraction bits
  localparam int unsigned CodeErrFracW = 16;
  localparam int unsigned DivSteps = CodeErrFracW + 1;

  // Stages of the magnitude path after the CORDIC
  localparam int unsigned MagStages = 4;

  // Cycles from valid_i to valid_o. The |L| operation is issued second, two
  // cycles after valid_i, and its magnitude gates the divider.
  localparam int unsigned Latency = 2 + 2 + CordicLatency + MagStages + 1 + DivSteps + 1;

  typedef enum logic [1:0] {
    OpMagE  = 2'd0,
    OpMagL  = 2'd1,
    OpPhase = 2'd2,
    OpFreq  = 2'd3
  } discrim_op_e;

  typedef struct packed {
    discrim_op_e op;
    logic zero;
    logic [ShiftW-1:0] shift;
  } cordic_side_t;

  // Operands of one update
  typedef struct packed {
    logic signed [lgn_pkg::DiscrimInW-1:0] ip;
    logic signed [lgn_pkg::DiscrimInW-1:0] qp;
    logic signed [lgn_pkg::DiscrimInW-1:0] cross_sum;
    logic signed [lgn_pkg::DiscrimInW-1:0] dot_sum;
    logic signed [lgn_pkg::DiscrimInW-1:0] ei;
    logic signed [lgn_pkg::DiscrimInW-1:0] eq;
    logic signed [lgn_pkg::DiscrimInW-1:0] li;
    logic signed [lgn_pkg::DiscrimInW-1:0] lq;
  } discrim_operands_t;

  // Results that wait for the code error
  typedef struct packed {
    logic signed [lgn_pkg::DiscrimOutW-1:0] phase;
    logic signed [lgn_pkg::DiscrimOutW-1:0] freq;
    logic [lgn_pkg::DiscrimInW-1:0] mag_e;
    logic [lgn_pkg::DiscrimInW-1:0] mag_l;
  } discrim_hold_t;

endpackage
