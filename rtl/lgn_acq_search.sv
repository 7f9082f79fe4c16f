// Search sequencer. It replays the snapshot one sample per cycle for every
// bin and block, wipes the bin's Doppler off each sample and sends it with the
// lane controls to the broadcast tree. It also steps the replica generator,
// schedules the dump chain and ring rotations after every coherent interval,
// and names the bin and block of the cells that leave the ring.
`include "lgn_assert.svh"

module lgn_acq_search
  import lgn_pkg::*;
  import lgn_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input search_cfg_t cfg_i,
    input logic        start_i,
    input logic        abort_i,
    input logic        done_i,
    input logic        rotate_i,

    output logic                 snap_req_o,
    output logic [SnapAddrW-1:0] snap_addr_o,
    input  logic [SnapDataW-1:0] snap_rdata_i,

    output logic replica_start_o,
    input  logic replica_ready_i,
    output logic replica_step_o,
    output logic replica_save0_o,
    output logic replica_save1_o,
    output logic replica_load0_o,
    output logic replica_load1_o,
    input  logic replica_bit_i,

    output lane_ctl_t root_o,
    output logic      sr_in_o,
    output ring_ctl_t ring_o,
    output logic      busy_o
);

  typedef enum logic [2:0] {
    SeqIdle,
    SeqFetch,
    SeqPrime,
    SeqRun,
    SeqTail
  } seq_e;

  localparam int unsigned PrimeW = $clog2(PrimeCycles);

  // Settings held for the search. The code and the squarer settings are read
  // by other units.
  /* verilator lint_off UNUSEDSIGNAL */
  search_cfg_t cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BlockW-1:0] last_block_q;
  logic [BinW-1:0] last_bin_q;

  // Sequencer state and counters
  seq_e state_q;
  logic [PrimeW-1:0] prime_q;
  logic [CohLenW-1:0] pos_q;
  logic [NcCountW-1:0] interval_q;
  logic [SnapSamplesW-1:0] sample_q;
  logic [BlockW-1:0] block_q;
  logic [BinW-1:0] bin_q;
  logic [DoppW-1:0] theta_q, freq_q;

  logic run, clear, last, pass_end, final_pass, last_of_bin;

  assign run = state_q == SeqRun;
  assign last = run && pos_q == cfg_q.coh_len - 1'b1;
  assign pass_end = last && interval_q == cfg_q.nc_count - 1'b1;
  assign last_of_bin = block_q == last_block_q;
  assign final_pass = last_of_bin && bin_q == last_bin_q;

  // The pass counters are zero whenever the sequencer is idle, because the
  // last pass of a search and an abort both return them there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
      cfg_q <= '0;
      last_block_q <= '0;
      last_bin_q <= '0;
      prime_q <= '0;
      pos_q <= '0;
      interval_q <= '0;
      sample_q <= '0;
      block_q <= '0;
      bin_q <= '0;
      theta_q <= '0;
      freq_q <= '0;
    end else if (abort_i) begin
      state_q <= SeqIdle;
      prime_q <= '0;
      pos_q <= '0;
      interval_q <= '0;
      sample_q <= '0;
      block_q <= '0;
      bin_q <= '0;
      theta_q <= '0;
    end else if (start_i) begin
      state_q <= SeqFetch;
      cfg_q <= cfg_i;
      last_block_q <= BlockW'(({cfg_i.code_len, 1'b0} - 1'b1) >> LaneW);
      last_bin_q <= cfg_i.dopp_count - 1'b1;
      freq_q <= $unsigned(cfg_i.dopp_start);
    end else begin
      case (state_q)
        SeqIdle: ;
        SeqFetch: if (replica_ready_i) state_q <= SeqPrime;
        SeqPrime: begin
          prime_q <= prime_q + 1'b1;
          if (prime_q == PrimeW'(PrimeCycles - 1)) state_q <= SeqRun;
        end
        SeqRun: begin
          pos_q <= last ? '0 : pos_q + 1'b1;
          sample_q <= pass_end ? '0 : sample_q + 1'b1;
          theta_q <= pass_end ? '0 : theta_q + freq_q;
          if (last) interval_q <= pass_end ? '0 : interval_q + 1'b1;
          if (pass_end) begin
            if (last_of_bin) begin
              block_q <= '0;
              bin_q <= final_pass ? '0 : bin_q + 1'b1;
              freq_q <= freq_q + $unsigned(cfg_q.dopp_step);
            end else begin
              block_q <= block_q + 1'b1;
            end
            if (final_pass) state_q <= SeqTail;
          end
        end
        SeqTail: if (done_i) state_q <= SeqIdle;
        default: state_q <= SeqIdle;
      endcase
    end
  end

  assign busy_o = state_q != SeqIdle;

  // Replica generator control. The generator runs one block (512 half chips)
  // ahead of lane 0, and a pass ends by restoring the position saved for the
  // pass that follows it.
  logic save0, save1, load0, load1;

  assign save0 = run && sample_q == '0 && block_q == '0 && bin_q == '0;
  assign save1 = run && sample_q == SnapSamplesW'(PrimeCycles) && !last_of_bin;
  assign load1 = pass_end && !final_pass && !last_of_bin;
  assign load0 = pass_end && !final_pass && last_of_bin;

  assign replica_start_o = start_i && !abort_i;
  assign replica_step_o = state_q == SeqPrime || (run && !load0 && !load1);
  assign replica_save0_o = save0;
  assign replica_save1_o = save1;
  assign replica_load0_o = load0;
  assign replica_load1_o = load1;

  // Snapshot read, one word per four samples
  assign snap_req_o = run && sample_q[1:0] == 2'd0;
  assign snap_addr_o = SnapAddrW'(sample_q >> 2);

  // Dump chain and ring schedule. A coherent interval's dumps shift out of
  // the lanes during the 512 cycles after its last sample, and the ring
  // follows the squarer three cycles later.
  ring_ctl_t shift_q;
  ring_ctl_t [SquareDelay-1:0] ring_delay_q;
  ring_ctl_t ring_root;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
      ring_delay_q <= '0;
    end else if (abort_i || start_i) begin
      shift_q <= '0;
      ring_delay_q <= '0;
    end else begin
      if (last) begin
        shift_q.shift <= 1'b1;
        shift_q.first <= interval_q == '0;
        shift_q.last <= interval_q == cfg_q.nc_count - 1'b1;
        shift_q.lane <= '0;
        shift_q.block <= block_q;
        shift_q.bin <= bin_q;
        shift_q.bin_start <= block_q == '0;
        shift_q.bin_end <= last_of_bin;
        shift_q.final_cell <= final_pass;
      end else if (shift_q.shift) begin
        shift_q.lane <= shift_q.lane + 1'b1;
        if (shift_q.lane == LaneW'(NumLanes - 1)) shift_q.shift <= 1'b0;
      end
      ring_delay_q[0] <= shift_q;
      for (int unsigned k = 1; k < SquareDelay; k++) ring_delay_q[k] <= ring_delay_q[k-1];
    end
  end

  always_comb begin
    ring_root = ring_delay_q[SquareDelay-1];
    if (!ring_root.shift) ring_root = '0;
    if (state_q == SeqIdle && rotate_i) begin
      ring_root.shift  = 1'b1;
      ring_root.rotate = 1'b1;
    end
    ring_root.bin_start = ring_root.bin_start && ring_root.lane == '0;
    ring_root.bin_end = ring_root.bin_end && ring_root.lane == LaneW'(NumLanes - 1);
    ring_root.final_cell = ring_root.final_cell && ring_root.lane == LaneW'(NumLanes - 1);
  end

  // Sample stage: word select and table lookup
  lane_ctl_t s0_flags, s1_flags_q, s2_flags_q;
  logic s1_clear_q, s2_clear_q;
  logic [1:0] s1_lane_q;
  logic [WipeIndexW-1:0] s1_index_q;
  iq4_t s1_sample, s2_sample_q;
  logic signed [3:0] s1_cos, s1_sin, s2_cos_q, s2_sin_q;

  // The first priming cycle ends an empty interval in every lane, which
  // zeroes the coherent sums that an abort or reset left behind.
  assign clear = state_q == SeqPrime && prime_q == '0;

  assign s0_flags = '{
          valid: run || clear,
          last: last || clear,
          dump_shift: shift_q.shift,
          ring_shift: ring_root.shift,
          save_block0: save0,
          save_next: save1,
          load_block0: load0,
          load_next: load1,
          wiped_i: '0,
          wiped_q: '0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_flags_q <= '0;
      s2_flags_q <= '0;
      s1_clear_q <= 1'b0;
      s2_clear_q <= 1'b0;
    end else begin
      s1_flags_q <= abort_i ? '0 : s0_flags;
      s2_flags_q <= abort_i ? '0 : s1_flags_q;
      s1_clear_q <= clear && !abort_i;
      s2_clear_q <= s1_clear_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_lane_q <= sample_q[1:0];
    s1_index_q <= theta_q[DoppW-1-:WipeIndexW];
    s2_sample_q <= s1_sample;
    s2_cos_q <= s1_cos;
    s2_sin_q <= s1_sin;
  end

  assign s1_sample = iq4_t'(snap_rdata_i[{s1_lane_q, 3'b000}+:8]);

  lgn_wipe_table u_wipe_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(s1_flags_q.valid),
      .index_i(s1_index_q),
      .cos_o  (s1_cos),
      .sin_o  (s1_sin)
  );

  // Wipe stage into the tree root
  lane_ctl_t root_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= '0;
    end else begin
      root_q <= abort_i ? '0 : s2_flags_q;
      if (s2_clear_q) begin
        root_q.wiped_i <= '0;
        root_q.wiped_q <= '0;
      end else begin
        root_q.wiped_i <= WipedW'(s2_sample_q.i) * WipedW'(s2_cos_q)
            + WipedW'(s2_sample_q.q) * WipedW'(s2_sin_q);
        root_q.wiped_q <= WipedW'(s2_sample_q.q) * WipedW'(s2_cos_q)
            - WipedW'(s2_sample_q.i) * WipedW'(s2_sin_q);
      end
    end
  end

  assign root_o = root_q;

  // Replica bit and ring controls, delayed to lane time
  logic [LaneDelay-1:0] sr_delay_q;
  ring_ctl_t [LaneDelay-1:0] ring_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_lane_q <= '0;
    end else if (abort_i) begin
      ring_lane_q <= '0;
    end else begin
      ring_lane_q[0] <= ring_root;
      for (int unsigned k = 1; k < LaneDelay; k++) ring_lane_q[k] <= ring_lane_q[k-1];
    end
  end

  always_ff @(posedge clk_i) begin
    sr_delay_q <= {sr_delay_q[LaneDelay-2:0], replica_bit_i};
  end

  assign sr_in_o = sr_delay_q[LaneDelay-1];
  assign ring_o  = ring_lane_q[LaneDelay-1];

  // Assertions
  `LGN_ASSERT(a_coh_min, run |-> 32'(cfg_q.coh_len) >= MinCohLen)
  `LGN_ASSERT_NEVER(a_shift_overlap, last && shift_q.shift)
  `LGN_ASSERT_NEVER(a_rotate_busy, rotate_i && state_q != SeqIdle)
  `LGN_ASSERT(a_sample_range, run |-> 32'(sample_q) < MaxCohLen)
  `LGN_ASSERT(a_idle_counters,
              state_q == SeqIdle |-> {prime_q, pos_q, interval_q, sample_q, block_q, bin_q, theta_q} == '0)
  `LGN_ASSERT_KNOWN(a_state_known, state_q)
  `LGN_COVER(c_bin_change, pass_end && last_of_bin && !final_pass)

endmodule
