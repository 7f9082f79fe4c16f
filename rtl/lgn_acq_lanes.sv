// The 512 correlation lanes and their broadcast tree. Every lane adds the
// wiped sample times its replica bit into a complex coherent sum, moves the
// sum into its dump register at the end of an interval, and holds one
// noncoherent sum of the ring. The replica shift register, the dump chain and
// the ring all move towards lane 0, where the squarer reads the last two. Every
// register of the tree drives eight registers of the next level or eight
// lanes, so the broadcast reaches a lane through two levels of copies.
`include "lgn_assert.svh"

module lgn_acq_lanes
  import lgn_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input lane_ctl_t root_i,
    input logic      sr_in_i,

    output logic signed [CohAccW-1:0] dump_head_i_o,
    output logic signed [CohAccW-1:0] dump_head_q_o,
    output logic        [    NcW-1:0] ring_head_o,
    input  logic        [    NcW-1:0] ring_tail_i
);

  // Broadcast tree. Its registers are equal copies, which synthesis would
  // join into one, so the block is kept. The arrays are unpacked, so that the
  // netlist names every copy by its index.
  lane_ctl_t branch_q[NumBranches];
  lane_ctl_t group_q[NumGroups];

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NumBranches; k++) branch_q[k] <= '0;
      for (int unsigned g = 0; g < NumGroups; g++) group_q[g] <= '0;
    end else begin
      for (int unsigned k = 0; k < NumBranches; k++) branch_q[k] <= root_i;
      for (int unsigned g = 0; g < NumGroups; g++) group_q[g] <= branch_q[g/TreeFanout];
    end
  end

  // Lane state
  logic [NumLanes-1:0] sr_q, block0_q, next_q;
  logic signed [CohAccW-1:0] acc_i_q[NumLanes];
  logic signed [CohAccW-1:0] acc_q_q[NumLanes];
  logic signed [CohAccW-1:0] dump_i_q[NumLanes];
  logic signed [CohAccW-1:0] dump_q_q[NumLanes];
  logic [NcW-1:0] ring_q[NumLanes];

  // Each lane takes from its neighbour towards the tail. The lanes are loops
  // rather than generate blocks, so that the second simulator keeps them as
  // loops in its model instead of 512 copies of the code.
  logic [NumLanes-1:0] sr_next;
  logic signed [CohAccW-1:0] dump_next_i[NumLanes];
  logic signed [CohAccW-1:0] dump_next_q[NumLanes];
  logic [NcW-1:0] ring_next[NumLanes];
  logic signed [CohAccW-1:0] sum_i[NumLanes];
  logic signed [CohAccW-1:0] sum_q[NumLanes];

  always_comb begin
    for (int unsigned k = 0; k < NumLanes - 1; k++) begin
      sr_next[k] = sr_q[k+1];
      dump_next_i[k] = dump_i_q[k+1];
      dump_next_q[k] = dump_q_q[k+1];
      ring_next[k] = ring_q[k+1];
    end
    sr_next[NumLanes-1] = sr_in_i;
    dump_next_i[NumLanes-1] = dump_i_q[NumLanes-1];
    dump_next_q[NumLanes-1] = dump_q_q[NumLanes-1];
    ring_next[NumLanes-1] = ring_tail_i;
  end

  // Coherent sums, with the replica bit selecting add or subtract. The last
  // sample of an interval leaves a zero sum behind, so that the control
  // reaches only the register inputs and not the adder.
  always_comb begin
    for (int unsigned k = 0; k < NumLanes; k++) begin
      sum_i[k] = sr_q[k] ? acc_i_q[k] - CohAccW'(group_q[k/GroupLanes].wiped_i)
                         : acc_i_q[k] + CohAccW'(group_q[k/GroupLanes].wiped_i);
      sum_q[k] = sr_q[k] ? acc_q_q[k] - CohAccW'(group_q[k/GroupLanes].wiped_q)
                         : acc_q_q[k] + CohAccW'(group_q[k/GroupLanes].wiped_q);
    end
  end

  // Replica shift register and its two saved copies
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < NumLanes; k++) begin
      if (group_q[k/GroupLanes].load_next) sr_q[k] <= next_q[k];
      else if (group_q[k/GroupLanes].load_block0) sr_q[k] <= block0_q[k];
      else sr_q[k] <= sr_next[k];
      if (group_q[k/GroupLanes].save_next) next_q[k] <= sr_q[k];
      if (group_q[k/GroupLanes].save_block0) block0_q[k] <= sr_q[k];
    end
  end

  // Coherent sums, dump chain and ring
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < NumLanes; k++) begin
      if (group_q[k/GroupLanes].valid) begin
        acc_i_q[k] <= group_q[k/GroupLanes].last ? CohAccW'(0) : sum_i[k];
        acc_q_q[k] <= group_q[k/GroupLanes].last ? CohAccW'(0) : sum_q[k];
      end
      if (group_q[k/GroupLanes].valid && group_q[k/GroupLanes].last) begin
        dump_i_q[k] <= sum_i[k];
        dump_q_q[k] <= sum_q[k];
      end else if (group_q[k/GroupLanes].dump_shift) begin
        dump_i_q[k] <= dump_next_i[k];
        dump_q_q[k] <= dump_next_q[k];
      end
      if (group_q[k/GroupLanes].ring_shift) ring_q[k] <= ring_next[k];
    end
  end

  assign dump_head_i_o = dump_i_q[0];
  assign dump_head_q_o = dump_q_q[0];
  assign ring_head_o   = ring_q[0];

  // Assertions
  `LGN_ASSERT_NEVER(a_dump_collision, group_q[0].last && group_q[0].dump_shift)
  `LGN_ASSERT_NEVER(a_load_both, root_i.load_next && root_i.load_block0)
  `LGN_ASSERT(a_groups_agree, group_q[0] === group_q[NumGroups-1])
  `LGN_ASSERT(a_wiped_range,
              root_i.valid |-> root_i.wiped_i >= -8'sd112 && root_i.wiped_i <= 8'sd112
              && root_i.wiped_q >= -8'sd112 && root_i.wiped_q <= 8'sd112)
  `LGN_ASSERT_KNOWN(a_root_known, {root_i.valid, root_i.dump_shift, root_i.ring_shift})

endmodule
