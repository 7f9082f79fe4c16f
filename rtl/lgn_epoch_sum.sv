// Coherent sums of the loop engine.
// Items (dumps and channel starts) enter on a four-cycle grid. Each reads the
// channel's sum row in its first cycle, adds the wiped epoch into the interval
// or bit sums and the FLL half sums, and writes the row back eleven cycles
// later. When an interval closes, the sums go to the discriminators with the
// interval's gain set beside them, and at boundaries the pending gain set is
// taken or dropped.
`include "lgn_assert.svh"

module lgn_epoch_sum
  import lgn_pkg::*;
  import lgn_track_pkg::*;
#(
    parameter int unsigned NumChannels = 64,
    localparam int unsigned AddrW = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        dump_valid_i,
    input  epoch_dump_t dump_i,
    output logic        dump_ready_o,

    input  logic  start_valid_i,
    input  chan_t start_chan_i,
    input  gen_t  start_gen_i,
    output logic  start_ready_o,

    input gen_t       [NumChannels-1:0] gen_i,
    input logic       [NumChannels-1:0] running_i,
    input track_cfg_t [NumChannels-1:0] track_cfg_i,
    input chan_cfg_t  [NumChannels-1:0] cfg_i,

    output logic                           pend_req_o,
    output logic         [      AddrW-1:0] pend_chan_o,
    input  pending_set_t                   pend_rdata_i,
    input  logic         [NumChannels-1:0] pend_valid_i,
    output logic                           pend_busy_o,

    output logic decision_valid_o,
    output logic [AddrW-1:0] decision_chan_o,
    output logic decision_take_o,
    output drop_e decision_drop_o,

    output logic                     status_valid_o,
    output logic         [AddrW-1:0] status_chan_o,
    output loop_status_t             status_o,

    output logic mode_change_o,
    output logic stale_dump_o,

    output logic        discrim_valid_o,
    output discrim_in_t discrim_o,
    output interval_t   interval_o
);

  localparam int unsigned ShiftW = 5;
  localparam int unsigned HalfW = SumW + 1;
  localparam int unsigned ScaledW = 18;
  localparam int unsigned ScaleBase = 6;
  localparam int unsigned FllShiftW = 4;
  localparam int unsigned ProdW = 2 * ScaledW;

  typedef struct packed {
    cplx_sum_t p;
    cplx_sum_t e;
    cplx_sum_t l;
    cplx_sum_t h;
  } taps_t;

  typedef struct packed {
    logic signed [HalfW-1:0] i;
    logic signed [HalfW-1:0] q;
  } cplx_half_t;

  typedef struct packed {
    logic signed [HalfW:0] i;
    logic signed [HalfW:0] q;
  } cplx_pre_t;

  typedef struct packed {
    logic signed [ScaledW-1:0] i;
    logic signed [ScaledW-1:0] q;
  } cplx_scaled_t;

  // Item fields taken from the dump or the command
  typedef struct packed {
    logic start;
    chan_t chan;
    gen_t gen;
    sample_index_t index;
    logic [EpochW-1:0] epoch;
    logic aid_on;
    logic signed [AidFreqW-1:0] aid_freq;
    comp_dump_t comp;
    track_cfg_t tcfg;
    logic [SecLenW-1:0] sec_len;
  } item_t;

  // Control decided in the third cycle
  typedef struct packed {
    logic write;
    logic send;
    logic wipe;
    logic bit_end;
    logic seg_end;
    logic interval_end;
    logic [ShiftW-1:0] shift;
  } ctrl_t;

  localparam logic signed [SumW:0] SumMax = $signed({2'b00, {(SumW - 1) {1'b1}}});
  localparam logic signed [SumW:0] SumMin = $signed({2'b11, {(SumW - 1) {1'b0}}});
  localparam logic signed [HalfW:0] ScaledMax = (HalfW + 1)'({1'b0, {(ScaledW - 1) {1'b1}}});
  localparam logic signed [HalfW:0] ScaledMin = -(HalfW + 1)'({1'b1, {(ScaledW - 1) {1'b0}}});

  function automatic logic signed [SumW-1:0] sat_sum(logic signed [SumW:0] value);
    if (value > SumMax) return $signed(SumMax[SumW-1:0]);
    if (value < SumMin) return $signed(SumMin[SumW-1:0]);
    return $signed(value[SumW-1:0]);
  endfunction

  function automatic cplx_sum_t add_sat(cplx_sum_t a, cplx_sum_t b);
    add_sat.i = sat_sum((SumW + 1)'(a.i) + (SumW + 1)'(b.i));
    add_sat.q = sat_sum((SumW + 1)'(a.q) + (SumW + 1)'(b.q));
  endfunction

  function automatic cplx_sum_t add_signed(cplx_sum_t a, cplx_sum_t b, logic negate);
    logic signed [SumW:0] bi, bq;
    bi = negate ? -(SumW + 1)'(b.i) : (SumW + 1)'(b.i);
    bq = negate ? -(SumW + 1)'(b.q) : (SumW + 1)'(b.q);
    add_signed.i = sat_sum((SumW + 1)'(a.i) + bi);
    add_signed.q = sat_sum((SumW + 1)'(a.q) + bq);
  endfunction

  function automatic cplx_sum_t wipe(cplx_acc_t acc, logic negate);
    logic signed [SumW-1:0] i, q;
    i = SumW'(acc.i);
    q = SumW'(acc.q);
    wipe.i = negate ? -i : i;
    wipe.q = negate ? -q : q;
  endfunction

  // Halves are rounded, not floored, so that the FLL sees no bias from them.
  // The rounded shift runs over two cycles as ((v >>> (s-1)) + 1) >>> 1, which
  // equals (v + 2^(s-1)) >>> s for every shift s >= 1.
  function automatic logic signed [HalfW:0] scale_shift(logic signed [HalfW-1:0] value,
                                                        logic [ShiftW-1:0] shift);
    return (HalfW + 1)'(value) >>> (shift - ShiftW'(1'b1));
  endfunction

  function automatic logic signed [ScaledW-1:0] scale_round(logic signed [HalfW:0] value);
    logic signed [HalfW:0] shifted;
    shifted = (value + $signed((HalfW + 1)'(1'b1))) >>> 1;
    if (shifted > ScaledMax) return $signed(ScaledMax[ScaledW-1:0]);
    if (shifted < ScaledMin) return $signed(ScaledMin[ScaledW-1:0]);
    return $signed(shifted[ScaledW-1:0]);
  endfunction

  function automatic logic [FllAccW-1:0] magnitude(logic signed [FllAccW-1:0] value);
    return $unsigned(value[FllAccW-1] ? -value : value);
  endfunction

  // Shift that brings the larger of cross and dot below 2^30
  function automatic logic [FllShiftW-1:0] fll_shift(logic [FllAccW-1:0] mag);
    fll_shift = '0;
    for (int unsigned b = 30; b < FllAccW; b++) begin
      if (mag[b]) fll_shift = FllShiftW'(b - 29);
    end
  endfunction

  // Rounded shift in two steps: (v + 2^(s-1)) >>> s equals ((v >>> (s-1)) + 1) >>> 1,
  // and the shift leaves the result inside 32 bits, so 33 bits of v >>> (s-1) are kept.
  localparam int unsigned FllRoundW = DiscrimInW + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FllRoundW-1:0] fll_pre_round(logic signed [FllAccW-1:0] value,
                                                         logic [FllShiftW-1:0] shift);
    logic signed [FllAccW:0] wide;
    wide = (FllAccW + 1)'(value);
    if (shift == '0) wide = wide <<< 1;
    else wide = wide >>> (shift - FllShiftW'(1'b1));
    return wide[FllRoundW-1:0];
  endfunction

  function automatic logic signed [DiscrimInW-1:0] fll_round(logic [FllRoundW-1:0] pre);
    logic [FllRoundW-1:0] sum;
    sum = pre + FllRoundW'(1'b1);
    return $signed(sum[FllRoundW-1:1]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Products split on three 6-bit digits of the second operand, the upper
  // one signed
  localparam int unsigned DigitW = ScaledW / 3;
  localparam int unsigned PartW = ScaledW + DigitW;

  typedef struct packed {
    logic signed [PartW-1:0] high;
    logic signed [PartW-1:0] mid;
    logic signed [PartW-1:0] low;
  } partial_t;

  function automatic partial_t partial(logic signed [ScaledW-1:0] a, logic signed [ScaledW-1:0] b);
    logic signed [DigitW:0] b_low, b_mid;
    logic signed [DigitW-1:0] b_high;
    b_low = $signed({1'b0, b[DigitW-1:0]});
    b_mid = $signed({1'b0, b[2*DigitW-1:DigitW]});
    b_high = $signed(b[ScaledW-1:2*DigitW]);
    partial.low = PartW'(a) * PartW'(b_low);
    partial.mid = PartW'(a) * PartW'(b_mid);
    partial.high = PartW'(a) * PartW'(b_high);
  endfunction

  function automatic logic signed [ProdW-1:0] combine(partial_t part);
    return ProdW'(part.low) + (ProdW'(part.mid) <<< DigitW) + (ProdW'(part.high) <<< (2 * DigitW));
  endfunction

  // Three-input accumulate as a carry-save step and two registered halves
  localparam int unsigned AccLowW = FllAccW / 2;
  localparam int unsigned AccHighW = FllAccW - AccLowW;

  typedef struct packed {
    logic [AccHighW-1:0] sum_high;
    logic [AccHighW-1:0] carry_high;
    logic carry;
    logic [AccLowW-1:0] low;
  } acc_part_t;

  function automatic acc_part_t acc_low(logic [FllAccW-1:0] a, logic [FllAccW-1:0] b,
                                        logic [FllAccW-1:0] c, logic carry_in);
    logic [FllAccW-1:0] sum, carry;
    logic [AccLowW:0] low;
    sum = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    low = {1'b0, sum[AccLowW-1:0]} + {1'b0, carry[AccLowW-1:0]} + (AccLowW + 1)'(carry_in);
    acc_low = '{
        sum_high: sum[FllAccW-1:AccLowW],
        carry_high: carry[FllAccW-1:AccLowW],
        carry: low[AccLowW],
        low: low[AccLowW-1:0]
    };
  endfunction

  function automatic logic signed [FllAccW-1:0] acc_high(acc_part_t part);
    logic [AccHighW-1:0] high;
    high = part.sum_high + part.carry_high + AccHighW'(part.carry);
    return $signed({high, part.low});
  endfunction

  function automatic logic [3:0] ceil_log2(logic [IntervalW-1:0] value);
    ceil_log2 = '0;
    for (int unsigned k = 0; k < IntervalW; k++) begin
      if ({1'b0, value} > ((IntervalW + 1)'(1'b1) << k)) ceil_log2 = 4'(k + 32'd1);
    end
  endfunction

  // Four-cycle grid
  logic [1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_q <= '0;
    else slot_q <= slot_q + 2'd1;
  end

  // Pipeline valid bits, index k holds the item in its cycle k
  logic [11:1] valid_q;
  item_t item1_q, item2_q;
  chan_t chan_q[11:1];
  gen_t  gen_q [11:1];

  // Input
  logic in_current, in_blocked, dump_fire, dump_use, start_fire;

  assign in_current = running_i[dump_i.chan[AddrW-1:0]] && (gen_i[dump_i.chan[AddrW-1:0]] == dump_i.gen);
  // A channel's next dump waits 12 cycles, so that neither context RAM sees a
  // read of a row whose write is still in flight
  assign in_blocked = dump_valid_i && ((valid_q[4] && (chan_q[4] == dump_i.chan)) ||
                                       (valid_q[8] && (chan_q[8] == dump_i.chan)));
  assign start_ready_o = (slot_q == 2'd0);
  assign start_fire = start_valid_i && start_ready_o;
  assign dump_ready_o = (slot_q == 2'd0) && !start_valid_i && !in_blocked;
  assign dump_fire = dump_valid_i && dump_ready_o;
  assign dump_use = dump_fire && in_current && !dump_i.partial;

  logic stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stale_q <= 1'b0;
    else stale_q <= dump_fire && !in_current;
  end

  assign stale_dump_o = stale_q;

  // Mode change pulse, registered like the stale pulse
  logic mode_change_q;
  logic mode_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mode_change_q <= 1'b0;
    else mode_change_q <= valid_q[2] && mode_change;
  end

  assign mode_change_o = mode_change_q;

  // Cycle 0: context and pending reads
  logic  item_fire;
  chan_t item_chan;
  sum_row_t row_rdata, row_wdata;
  logic row_req, row_we;
  logic [AddrW-1:0] row_addr;

  assign item_fire   = start_fire || dump_use;
  assign item_chan   = start_fire ? start_chan_i : dump_i.chan;
  assign pend_req_o  = item_fire;
  assign pend_chan_o = item_chan[AddrW-1:0];
  assign pend_busy_o = (slot_q != 2'd3);

  item_t item_in;
  taps_t taps1_d;

  always_comb begin
    track_cfg_t tcfg;
    comp_dump_t comp;
    tcfg = track_cfg_i[item_chan[AddrW-1:0]];
    comp = tcfg.pilot ? dump_i.pilot : dump_i.data;
    item_in = '{
        start: start_fire,
        chan: item_chan,
        gen: start_fire ? start_gen_i : dump_i.gen,
        index: dump_i.index,
        epoch: dump_i.epoch,
        aid_on: dump_i.aid_on,
        aid_freq: dump_i.aid_freq,
        comp: comp,
        tcfg: tcfg,
        sec_len: cfg_i[item_chan[AddrW-1:0]].pilot.sec_len
    };
  end

  // Cycle 1: secondary wipe-off
  cplx_acc_t acc1_p, acc1_e, acc1_l, acc1_h;

  always_ff @(posedge clk_i) begin
    if (item_fire) begin
      item1_q <= item_in;
      acc1_p  <= item_in.tcfg.pilot ? dump_i.acc[TapPilotP] : dump_i.acc[TapDataP];
      acc1_e  <= item_in.tcfg.pilot ? dump_i.acc[TapPilotE] : dump_i.acc[TapDataE];
      acc1_l  <= item_in.tcfg.pilot ? dump_i.acc[TapPilotL] : dump_i.acc[TapDataL];
      acc1_h  <= item_in.tcfg.pilot ? dump_i.acc[TapPilotHalf] : dump_i.acc[TapDataHalf];
    end
  end

  always_comb begin
    logic negate;
    negate = item1_q.comp.sec_chip;
    taps1_d.p = wipe(acc1_p, negate);
    taps1_d.e = wipe(acc1_e, negate);
    taps1_d.l = wipe(acc1_l, negate);
    taps1_d.h = wipe(acc1_h, negate);
  end

  taps_t taps2_q;
  sum_row_t row2_q;
  pending_set_t pend2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      item2_q <= item1_q;
      taps2_q <= taps1_d;
      row2_q  <= row_rdata;
      pend2_q <= pend_rdata_i;
    end
  end

  // Cycle 2: counts, boundary and first sums
  logic item2_current;

  assign item2_current = running_i[item2_q.chan[AddrW-1:0]] && (gen_i[item2_q.chan[AddrW-1:0]] == item2_q.gen);

  logic [BitPeriodW-1:0] period_b, count_b, next_count_b, phased_b;
  logic [PeriodW-1:0] period, period_eff, count_q2;
  logic sync, last_of_period, wipe_on, gap, summing, boundary;
  logic [IntervalW-1:0] seg_len, seg_index, seg_half, interval_t_len;
  logic interval_end, seg_end, bit_end, add_full, add_half;
  logic take, pend_seen;
  drop_e drop;
  gain_set_t set_next;
  sum_row_t row3_d;
  ctrl_t ctrl3_d;
  cplx_sum_t half_add;

  always_comb begin
    logic [  EpochW-1:0] epoch_diff;
    logic [BitPeriodW:0] count_sum;
    half_add = '0;
    ctrl3_d = '0;

    // Bit count of this epoch and of the next
    period_b = (item2_q.tcfg.bit_period == '0) ? BitPeriodW'(1'b1) : item2_q.tcfg.bit_period;
    epoch_diff = item2_q.epoch - row2_q.epoch_next;
    gap = !row2_q.fresh && (epoch_diff != '0);
    count_sum = (BitPeriodW + 1)'(row2_q.bit_count);
    if (gap && (epoch_diff < EpochW'(period_b)))
      count_sum = count_sum + (BitPeriodW + 1)'(epoch_diff);
    count_b = (count_sum >= (BitPeriodW + 1)'(period_b)) ? BitPeriodW'(count_sum - (BitPeriodW + 1)'(period_b))
                                                         : BitPeriodW'(count_sum);
    next_count_b = (count_b + BitPeriodW'(1'b1) >= period_b) ? '0 : count_b + BitPeriodW'(1'b1);
    phased_b = count_b - item2_q.tcfg.bit_phase + ((count_b >= item2_q.tcfg.bit_phase) ? '0 : period_b);

    // Period of the tracked component
    if (item2_q.tcfg.pilot) begin
      period = (item2_q.sec_len >= PeriodW'(2'd2)) ? item2_q.sec_len : PeriodW'(1'b1);
      count_q2 = PeriodW'(item2_q.comp.sec_index);
      sync = (item2_q.sec_len < PeriodW'(2'd2)) || item2_q.comp.sec_sync;
    end else begin
      period = PeriodW'(period_b);
      count_q2 = PeriodW'(phased_b);
      sync = item2_q.tcfg.bit_sync;
    end
    period_eff = sync ? period : PeriodW'(1'b1);
    last_of_period = (period_eff == PeriodW'(1'b1)) || (count_q2 == period_eff - PeriodW'(1'b1));

    // Segment of the FLL halves
    interval_t_len = row2_q.set.t;
    wipe_on = !item2_q.tcfg.pilot && item2_q.tcfg.bit_sync && (interval_t_len > IntervalW'(period_b));
    seg_len = wipe_on ? IntervalW'(period_b) : interval_t_len;
    seg_index = wipe_on ? IntervalW'(phased_b) : row2_q.count;
    seg_half = seg_len >> 1;
    add_full = seg_index < seg_half;
    add_half = seg_len[0] && (seg_index == seg_half);
    seg_end = (seg_index == seg_len - IntervalW'(1'b1));
    bit_end = wipe_on && (phased_b == period_b - BitPeriodW'(1'b1));
    interval_end = (row2_q.count == interval_t_len - IntervalW'(1'b1));

    summing = !item2_q.start && !row2_q.wait_edge && !gap;
    boundary = item2_q.start || (!summing && last_of_period) || (summing && interval_end && last_of_period);

    // Pending gain set
    pend_seen = item2_current && boundary && pend_valid_i[item2_q.chan[AddrW-1:0]];
    take = 1'b0;
    drop = DropNone;
    if (pend_seen) begin
      if (pend2_q.gen != item2_q.gen) drop = DropGen;
      else if (pend2_q.set.mode != item2_q.tcfg.mode) drop = DropMode;
      else if (pend2_q.set.t == '0) drop = DropT;
      else if ((item2_q.start || !sync) && (pend2_q.set.t != IntervalW'(1'b1))) drop = DropT;
      else if (!item2_q.start && sync && !pend2_q.aligned) drop = DropT;
      take = (drop == DropNone);
    end
    if (take) set_next = pend2_q.set;
    else if (item2_q.start) set_next = OpenLoopSet;
    else set_next = row2_q.set;
    mode_change = take && !item2_q.start && (pend2_q.set.mode != row2_q.set.mode);

    // Row fields decided here
    row3_d = row2_q;
    row3_d.gen = item2_q.gen;
    row3_d.set = set_next;
    row3_d.epoch_next = item2_q.epoch + EpochW'(1'b1);
    row3_d.bit_count = next_count_b;
    row3_d.fresh = 1'b0;
    if (item2_q.start) begin
      row3_d = '0;
      row3_d.gen = item2_q.gen;
      row3_d.set = set_next;
      row3_d.fresh = 1'b1;
    end else if (!summing) begin
      row3_d.count = '0;
      row3_d.wait_edge = !last_of_period;
      row3_d.sum_p = '0;
      row3_d.sum_e = '0;
      row3_d.sum_l = '0;
      row3_d.bit_p = '0;
      row3_d.bit_e = '0;
      row3_d.bit_l = '0;
      row3_d.half = '0;
      row3_d.cross_acc = '0;
      row3_d.dot_acc = '0;
    end else begin
      row3_d.count = interval_end ? '0 : row2_q.count + IntervalW'(1'b1);
      if (wipe_on) begin
        row3_d.bit_p = add_sat(row2_q.bit_p, taps2_q.p);
        row3_d.bit_e = add_sat(row2_q.bit_e, taps2_q.e);
        row3_d.bit_l = add_sat(row2_q.bit_l, taps2_q.l);
      end else begin
        row3_d.sum_p = add_sat(row2_q.sum_p, taps2_q.p);
        row3_d.sum_e = add_sat(row2_q.sum_e, taps2_q.e);
        row3_d.sum_l = add_sat(row2_q.sum_l, taps2_q.l);
      end
      half_add = add_full ? taps2_q.p : (add_half ? taps2_q.h : '0);
      row3_d.half = add_sat(row2_q.half, half_add);
    end

    ctrl3_d = '{
        write: 1'b1,
        send: summing && interval_end,
        wipe: wipe_on,
        bit_end: summing && bit_end,
        seg_end: summing && seg_end,
        interval_end: summing && interval_end,
        shift: ShiftW'(ScaleBase) + ShiftW'(ceil_log2(seg_len))
    };
  end

  assign decision_valid_o = valid_q[2] && pend_seen;
  assign decision_chan_o = item2_q.chan[AddrW-1:0];
  assign decision_take_o = take;
  assign decision_drop_o = drop;
  assign status_valid_o = valid_q[2] && item2_current;
  assign status_chan_o = item2_q.chan[AddrW-1:0];
  assign status_o = '{
          t: set_next.t,
          mode: set_next.mode,
          enable: set_next.enable,
          sec_sync: !item2_q.start && item2_q.comp.sec_sync
      };

  // Cycle 3: bit wipe-off and the second half
  item_t item3_q;
  sum_row_t row3_q;
  ctrl_t ctrl3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      item3_q <= item2_q;
      row3_q  <= row3_d;
      ctrl3_q <= ctrl3_d;
    end
  end

  sum_row_t row4_d;
  cplx_half_t half1_d, half2_d;

  always_comb begin
    cplx_sum_t seg_total;
    logic negate;
    row4_d = row3_q;
    negate = row3_q.bit_p.i[SumW-1];
    if (ctrl3_q.bit_end) begin
      row4_d.sum_p = add_signed(row3_q.sum_p, row3_q.bit_p, negate);
      row4_d.sum_e = add_signed(row3_q.sum_e, row3_q.bit_e, negate);
      row4_d.sum_l = add_signed(row3_q.sum_l, row3_q.bit_l, negate);
      row4_d.bit_p = '0;
      row4_d.bit_e = '0;
      row4_d.bit_l = '0;
    end
    seg_total = ctrl3_q.wipe ? row3_q.bit_p : row3_q.sum_p;
    half1_d.i = HalfW'(row3_q.half.i);
    half1_d.q = HalfW'(row3_q.half.q);
    half2_d.i = HalfW'(seg_total.i) - HalfW'(row3_q.half.i);
    half2_d.q = HalfW'(seg_total.q) - HalfW'(row3_q.half.q);
    if (ctrl3_q.seg_end) row4_d.half = '0;
  end

  // Cycle 4: shift the halves to one bit above the rounding point
  item_t item4_q;
  sum_row_t row4_q;
  ctrl_t ctrl4_q;
  cplx_half_t half1_q, half2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      item4_q <= item3_q;
      row4_q  <= row4_d;
      ctrl4_q <= ctrl3_q;
      half1_q <= half1_d;
      half2_q <= half2_d;
    end
  end

  cplx_pre_t pre1_d, pre2_d;

  always_comb begin
    pre1_d.i = scale_shift(half1_q.i, ctrl4_q.shift);
    pre1_d.q = scale_shift(half1_q.q, ctrl4_q.shift);
    pre2_d.i = scale_shift(half2_q.i, ctrl4_q.shift);
    pre2_d.q = scale_shift(half2_q.q, ctrl4_q.shift);
  end

  // Cycle 5: round and saturate the halves
  item_t item5_q;
  sum_row_t row5_q;
  ctrl_t ctrl5_q;
  cplx_pre_t pre1_q, pre2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      item5_q <= item4_q;
      row5_q  <= row4_q;
      ctrl5_q <= ctrl4_q;
      pre1_q  <= pre1_d;
      pre2_q  <= pre2_d;
    end
  end

  cplx_scaled_t scaled1_d, scaled2_d;

  always_comb begin
    scaled1_d.i = scale_round(pre1_q.i);
    scaled1_d.q = scale_round(pre1_q.q);
    scaled2_d.i = scale_round(pre2_q.i);
    scaled2_d.q = scale_round(pre2_q.q);
  end

  // Cycle 6: partial products
  item_t item6_q;
  sum_row_t row6_q;
  ctrl_t ctrl6_q;
  cplx_scaled_t scaled1_q, scaled2_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      item6_q   <= item5_q;
      row6_q    <= row5_q;
      ctrl6_q   <= ctrl5_q;
      scaled1_q <= scaled1_d;
      scaled2_q <= scaled2_d;
    end
  end

  partial_t part_ii_d, part_qq_d, part_iq_d, part_qi_d;

  assign part_ii_d = partial(scaled1_q.i, scaled2_q.i);
  assign part_qq_d = partial(scaled1_q.q, scaled2_q.q);
  assign part_iq_d = partial(scaled1_q.i, scaled2_q.q);
  assign part_qi_d = partial(scaled1_q.q, scaled2_q.i);

  // Cycle 7: products, zero outside a segment end
  item_t item7_q;
  sum_row_t row7_q;
  ctrl_t ctrl7_q;
  partial_t part_ii_q, part_qq_q, part_iq_q, part_qi_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      item7_q   <= item6_q;
      row7_q    <= row6_q;
      ctrl7_q   <= ctrl6_q;
      part_ii_q <= part_ii_d;
      part_qq_q <= part_qq_d;
      part_iq_q <= part_iq_d;
      part_qi_q <= part_qi_d;
    end
  end

  logic signed [ProdW-1:0] prod_ii_d, prod_qq_d, prod_iq_d, prod_qi_d;

  assign prod_ii_d = ctrl7_q.seg_end ? combine(part_ii_q) : ProdW'(0);
  assign prod_qq_d = ctrl7_q.seg_end ? combine(part_qq_q) : ProdW'(0);
  assign prod_iq_d = ctrl7_q.seg_end ? combine(part_iq_q) : ProdW'(0);
  assign prod_qi_d = ctrl7_q.seg_end ? combine(part_qi_q) : ProdW'(0);

  // Cycle 8: cross and dot, carry-save and lower half
  item_t item8_q;
  sum_row_t row8_q;
  ctrl_t ctrl8_q;
  logic signed [ProdW-1:0] prod_ii_q, prod_qq_q, prod_iq_q, prod_qi_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      item8_q   <= item7_q;
      row8_q    <= row7_q;
      ctrl8_q   <= ctrl7_q;
      prod_ii_q <= prod_ii_d;
      prod_qq_q <= prod_qq_d;
      prod_iq_q <= prod_iq_d;
      prod_qi_q <= prod_qi_d;
    end
  end

  acc_part_t cross_part_d, dot_part_d;

  logic [FllAccW-1:0] cross_acc8, dot_acc8, iq8, qi8, ii8, qq8;

  assign cross_acc8 = $unsigned(row8_q.cross_acc);
  assign dot_acc8 = $unsigned(row8_q.dot_acc);
  assign iq8 = $unsigned(FllAccW'(prod_iq_q));
  assign qi8 = $unsigned(FllAccW'(prod_qi_q));
  assign ii8 = $unsigned(FllAccW'(prod_ii_q));
  assign qq8 = $unsigned(FllAccW'(prod_qq_q));
  assign cross_part_d = acc_low(cross_acc8, iq8, ~qi8, 1'b1);
  assign dot_part_d = acc_low(dot_acc8, ii8, qq8, 1'b0);

  // Cycle 9: upper half
  item_t item9_q;
  sum_row_t row9_q;
  ctrl_t ctrl9_q;
  acc_part_t cross_part_q, dot_part_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      item9_q <= item8_q;
      row9_q <= row8_q;
      ctrl9_q <= ctrl8_q;
      cross_part_q <= cross_part_d;
      dot_part_q <= dot_part_d;
    end
  end

  sum_row_t row10_d;

  always_comb begin
    row10_d = row9_q;
    row10_d.cross_acc = acc_high(cross_part_q);
    row10_d.dot_acc = acc_high(dot_part_q);
  end

  // Cycle 10: FLL shift, clearing at the interval end
  // The last stages use only part of the item and of the control they carry
  /* verilator lint_off UNUSEDSIGNAL */
  item_t item10_q, item11_q, item12_q, item13_q;
  ctrl_t ctrl10_q, ctrl11_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sum_row_t row10_q, row11_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      item10_q <= item9_q;
      row10_q  <= row10_d;
      ctrl10_q <= ctrl9_q;
    end
  end

  logic [FllShiftW-1:0] fll_shift10;
  sum_row_t row11_d;
  discrim_in_t discrim11_d;

  always_comb begin
    fll_shift10 = fll_shift(magnitude(row10_q.cross_acc) | magnitude(row10_q.dot_acc));
    discrim11_d = '{
        tag: DiscrimTagW'({item10_q.gen, item10_q.chan}),
        ip: row10_q.sum_p.i,
        qp: row10_q.sum_p.q,
        cross_sum: '0,
        dot_sum: '0,
        ei: row10_q.sum_e.i,
        eq: row10_q.sum_e.q,
        li: row10_q.sum_l.i,
        lq: row10_q.sum_l.q
    };
    row11_d = row10_q;
    if (ctrl10_q.interval_end) begin
      row11_d.sum_p = '0;
      row11_d.sum_e = '0;
      row11_d.sum_l = '0;
      row11_d.bit_p = '0;
      row11_d.bit_e = '0;
      row11_d.bit_l = '0;
      row11_d.half = '0;
      row11_d.cross_acc = '0;
      row11_d.dot_acc = '0;
    end
  end

  // Cycle 11: row write, FLL sums shifted to one bit above the rounding point
  discrim_in_t discrim11_q, discrim12_q, discrim13_q;
  logic signed [FllAccW-1:0] cross11_q, dot11_q;
  logic [FllShiftW-1:0] fll_shift11_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      item11_q <= item10_q;
      row11_q <= row11_d;
      ctrl11_q <= ctrl10_q;
      discrim11_q <= discrim11_d;
      cross11_q <= row10_q.cross_acc;
      dot11_q <= row10_q.dot_acc;
      fll_shift11_q <= fll_shift10;
    end
  end

  // The interval that closed keeps the set it ran with
  logic item11_current;
  logic [13:12] send_q;
  gain_set_t interval_set_q[13:3];

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) interval_set_q[3] <= row2_q.set;
    for (int k = 4; k <= 11; k++) begin
      if (valid_q[k-1]) interval_set_q[k] <= interval_set_q[k-1];
    end
    if (item11_current && ctrl11_q.send) interval_set_q[12] <= interval_set_q[11];
    if (send_q[12]) interval_set_q[13] <= interval_set_q[12];
  end

  assign item11_current = valid_q[11] && running_i[item11_q.chan[AddrW-1:0]] &&
      (gen_i[item11_q.chan[AddrW-1:0]] == item11_q.gen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) send_q <= '0;
    else send_q <= {send_q[12], item11_current && ctrl11_q.send};
  end

  // Cycle 12: rounding
  logic [FllRoundW-1:0] cross_pre12_q, dot_pre12_q;

  always_ff @(posedge clk_i) begin
    if (item11_current && ctrl11_q.send) begin
      item12_q <= item11_q;
      discrim12_q <= discrim11_q;
      cross_pre12_q <= fll_pre_round(cross11_q, fll_shift11_q);
      dot_pre12_q <= fll_pre_round(dot11_q, fll_shift11_q);
    end
    if (send_q[12]) begin
      item13_q <= item12_q;
      discrim13_q <= discrim12_q;
      discrim13_q.cross_sum <= fll_round(cross_pre12_q);
      discrim13_q.dot_sum <= fll_round(dot_pre12_q);
    end
  end

  // Cycle 13: discriminator request
  logic item13_current;

  assign item13_current = send_q[13] && running_i[item13_q.chan[AddrW-1:0]] &&
      (gen_i[item13_q.chan[AddrW-1:0]] == item13_q.gen);
  assign discrim_valid_o = item13_current;
  assign discrim_o = discrim13_q;
  assign interval_o = '{
          chan: item13_q.chan,
          gen: item13_q.gen,
          index: item13_q.index,
          aid_on: item13_q.aid_on,
          aid_freq: item13_q.aid_freq,
          set: interval_set_q[13]
      };

  // Context RAM port: reads in grid cycle 0, writes in grid cycle 3
  assign row_we = item11_current && ctrl11_q.write;
  assign row_req = (item_fire && !start_fire) || row_we;
  assign row_addr = row_we ? item11_q.chan[AddrW-1:0] : item_chan[AddrW-1:0];
  assign row_wdata = row11_q;

  lgn_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(sum_row_t))
  ) u_rows (
      .clk_i  (clk_i),
      .req_i  (row_req),
      .we_i   (row_we),
      .addr_i (row_addr),
      .wdata_i(row_wdata),
      .rdata_o(row_rdata)
  );

  // Valid and channel pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int k = 1; k <= 11; k++) begin
        chan_q[k] <= '0;
        gen_q[k]  <= '0;
      end
    end else begin
      valid_q   <= {valid_q[10:1], item_fire};
      chan_q[1] <= item_chan;
      gen_q[1]  <= item_in.gen;
      for (int k = 2; k <= 11; k++) begin
        chan_q[k] <= chan_q[k-1];
        gen_q[k]  <= gen_q[k-1];
      end
    end
  end

  // Assertions
  `LGN_ASSERT(a_grid, item_fire |-> slot_q == 2'd0)
  `LGN_ASSERT(a_one_per_four, item_fire |-> valid_q[3:1] == '0)
  `LGN_ASSERT_NEVER(a_port_clash, (item_fire && !start_fire) && row_we)
  `LGN_ASSERT(a_write_slot, row_we |-> slot_q == 2'd3)
  `LGN_ASSERT(a_gen_carried,
              valid_q[11] |-> item11_q.gen == gen_q[11] && item11_q.chan == chan_q[11])
  `LGN_ASSERT(
      a_no_rmw_overlap,
      dump_use |-> !(valid_q[4] && chan_q[4] == item_chan) && !(valid_q[8] && chan_q[8] == item_chan))
  `LGN_ASSERT(
      a_no_straddle,
      valid_q[2] && summing && !item2_q.tcfg.pilot && item2_q.tcfg.bit_sync && phased_b == period_b - BitPeriodW'(1'b1) && !wipe_on |-> interval_end)
  `LGN_ASSERT(a_interval_on_bit_edge,
              valid_q[3] && ctrl3_q.interval_end && ctrl3_q.wipe |-> ctrl3_q.bit_end)
  `LGN_ASSERT(a_scale_shift_nonzero, valid_q[4] |-> ctrl4_q.shift != '0)
  `LGN_ASSERT(a_active_t_nonzero, valid_q[2] && !item2_q.start |-> row2_q.set.t != '0)
  `LGN_ASSERT(a_discrim_rate,
              discrim_valid_o |=> !discrim_valid_o ##1 !discrim_valid_o ##1 !discrim_valid_o)
  `LGN_ASSERT_KNOWN(a_ready_known, dump_ready_o)
  `LGN_ASSERT(a_row_known, valid_q[2] && !item2_q.start |-> !$isunknown(row2_q))
  `LGN_ASSERT(a_discrim_known, discrim_valid_o |-> !$isunknown({discrim_o, interval_o}))

endmodule
