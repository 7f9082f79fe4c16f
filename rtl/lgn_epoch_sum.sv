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
    localparam int unsigned AddrW = $clog2(NumChannels),
    localparam int unsigned Slots = 2 ** AddrW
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

    input gen_t       [      Slots-1:0] gen_i,
    input logic       [      Slots-1:0] running_i,
    input track_cfg_t [NumChannels-1:0] track_cfg_i,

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

    output logic       epoch_valid_o,
    output epoch_obs_t epoch_obs_o,

    output logic        discrim_valid_o,
    output discrim_in_t discrim_o,
    output interval_t   interval_o,

    output logic [NumChannels-1:0][BitPeriodW-1:0] wrap_offset_o
);

  // Reads by channel number see 2^AddrW entries, zero past the last channel
  track_cfg_t [Slots-1:0] track_cfg_all;
  logic [Slots-1:0] pend_valid_all;

  for (genvar c = 0; c < Slots; c++) begin : g_slot
    if (c < NumChannels) begin : g_channel
      assign track_cfg_all[c]  = track_cfg_i[c];
      assign pend_valid_all[c] = pend_valid_i[c];
    end else begin : g_none
      assign track_cfg_all[c]  = '0;
      assign pend_valid_all[c] = '0;
    end
  end

  localparam int unsigned ShiftW = ScaleShiftW;
  localparam int unsigned HalfW = SumHalfW;
  localparam int unsigned ScaleBase = 6;

  typedef struct packed {
    cplx_sum_t p;
    cplx_sum_t e;
    cplx_sum_t l;
    cplx_sum_t h;
  } taps_t;

  // Item fields taken from the dump or the command
  typedef struct packed {
    logic start;
    chan_t chan;
    gen_t gen;
    sample_index_t index;
    logic [EpochW-1:0] epoch;
    logic aid_on;
    logic signed [AidFreqW-1:0] aid_freq;
    logic signed [AidRateW-1:0] aid_rate;
    comp_dump_t comp;
    track_cfg_t tcfg;
    logic [BitPeriodW-1:0] remainder;
  } item_t;

  localparam logic signed [SumW:0] SumMax = $signed({2'b00, {(SumW - 1) {1'b1}}});
  localparam logic signed [SumW:0] SumMin = $signed({2'b11, {(SumW - 1) {1'b0}}});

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


  // Eight steps of the remainder of an epoch count by the bit period
  function automatic logic [BitPeriodW-1:0] rem_steps(logic [BitPeriodW-1:0] rem, logic [7:0] bits,
                                                      logic [BitPeriodW-1:0] divisor);
    logic [BitPeriodW:0] shifted;
    rem_steps = rem;
    for (int b = 7; b >= 0; b--) begin
      shifted = {rem_steps, bits[b]};
      if (shifted >= (BitPeriodW + 1)'(divisor)) shifted = shifted - (BitPeriodW + 1)'(divisor);
      rem_steps = shifted[BitPeriodW-1:0];
    end
  endfunction

  function automatic logic [BitPeriodW-1:0] mod_add(
      logic [BitPeriodW-1:0] a, logic [BitPeriodW-1:0] b, logic [BitPeriodW-1:0] divisor);
    logic [BitPeriodW:0] sum;
    sum = (BitPeriodW + 1)'(a) + (BitPeriodW + 1)'(b);
    if (sum >= (BitPeriodW + 1)'(divisor)) sum = sum - (BitPeriodW + 1)'(divisor);
    return sum[BitPeriodW-1:0];
  endfunction

  // 2^16 mod P, the count step of an epoch-field wrap
  function automatic logic [BitPeriodW-1:0] wrap_step(logic [BitPeriodW-1:0] divisor);
    wrap_step = '0;
    for (int unsigned p = 1; p < 2 ** BitPeriodW; p++) begin
      if (32'(divisor) == p) wrap_step = BitPeriodW'((32'd1 << EpochW) % p);
    end
  endfunction

  function automatic logic [BitPeriodW-1:0] bit_period(logic [BitPeriodW-1:0] field);
    return (field == '0) ? BitPeriodW'(1'b1) : field;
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
    tcfg = track_cfg_all[item_chan[AddrW-1:0]];
    comp = tcfg.pilot ? dump_i.pilot : dump_i.data;
    item_in = '{
        start: start_fire,
        chan: item_chan,
        gen: start_fire ? start_gen_i : dump_i.gen,
        index: dump_i.index,
        epoch: dump_i.epoch,
        aid_on: dump_i.aid_on,
        aid_freq: dump_i.aid_freq,
        aid_rate: dump_i.aid_rate,
        comp: comp,
        tcfg: tcfg,
        remainder: rem_steps('0, dump_i.epoch[EpochW-1:8], bit_period(tcfg.bit_period))
    };
  end

  // Cycle 1: secondary wipe-off and the epoch observation
  cplx_acc_t acc1_p, acc1_e, acc1_l, acc1_h, acc1_op, acc1_oh;

  always_ff @(posedge clk_i) begin
    if (item_fire) begin
      item1_q <= item_in;
      acc1_p  <= item_in.tcfg.pilot ? dump_i.acc[TapPilotP] : dump_i.acc[TapDataP];
      acc1_e  <= item_in.tcfg.pilot ? dump_i.acc[TapPilotE] : dump_i.acc[TapDataE];
      acc1_l  <= item_in.tcfg.pilot ? dump_i.acc[TapPilotL] : dump_i.acc[TapDataL];
      acc1_h  <= item_in.tcfg.pilot ? dump_i.acc[TapPilotHalf] : dump_i.acc[TapDataHalf];
      acc1_op <= item_in.tcfg.pilot ? dump_i.acc[TapDataP] : dump_i.acc[TapPilotP];
      acc1_oh <= item_in.tcfg.pilot ? dump_i.acc[TapDataHalf] : dump_i.acc[TapPilotHalf];
    end
  end

  assign epoch_valid_o = valid_q[1] && !item1_q.start;
  assign epoch_obs_o = '{
          chan: item1_q.chan,
          gen: item1_q.gen,
          epoch: item1_q.epoch,
          index: item1_q.index,
          pilot: item1_q.tcfg.pilot,
          prompt: acc1_p,
          half: acc1_h,
          other_prompt: acc1_op,
          other_half: acc1_oh,
          comp: item1_q.comp,
          sec_len: item1_q.tcfg.sec_len,
          bit_period: item1_q.tcfg.bit_period,
          aid_on: item1_q.aid_on
      };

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
      item2_q.remainder <= rem_steps(
          item1_q.remainder, item1_q.epoch[7:0], bit_period(item1_q.tcfg.bit_period)
      );
      taps2_q <= taps1_d;
      row2_q <= row_rdata;
      pend2_q <= pend_rdata_i;
    end
  end

  // Cycle 2: counts, boundary and first sums
  logic item2_current;

  assign item2_current = running_i[item2_q.chan[AddrW-1:0]] && (gen_i[item2_q.chan[AddrW-1:0]] == item2_q.gen);

  logic [BitPeriodW-1:0] period_b, count_b, offset_b, phased_b;
  logic [PeriodW-1:0] period, period_eff, count_q2;
  logic sync, last_of_period, wipe_on, gap, summing, boundary, sync_gone;
  logic [IntervalW-1:0] seg_len, seg_index, seg_half, interval_t_len;
  logic interval_end, seg_end, bit_end, add_full, add_half;
  logic take, pend_seen, adaptive2;
  logic [1:0] mode2;
  chan_mode_e mode_state2;
  drop_e drop;
  gain_set_t set_next;
  sum_row_t row3_d;
  sum_ctrl_t ctrl3_d;
  cplx_sum_t half_add;

  always_comb begin
    logic wrapped;
    half_add = '0;
    ctrl3_d = '0;

    // Bit count from the epoch field, extended past its wraps
    period_b = bit_period(item2_q.tcfg.bit_period);
    gap = !row2_q.fresh && (item2_q.epoch != row2_q.epoch_next);
    wrapped = !row2_q.fresh && (item2_q.epoch < row2_q.epoch_next - EpochW'(1'b1));
    offset_b = wrapped ? mod_add(row2_q.wrap_offset, wrap_step(period_b), period_b) :
        row2_q.wrap_offset;
    count_b = mod_add(item2_q.remainder, offset_b, period_b);
    phased_b = count_b - item2_q.tcfg.bit_phase + ((count_b >= item2_q.tcfg.bit_phase) ? '0 : period_b);

    // Period of the tracked component
    if (item2_q.tcfg.pilot) begin
      period = (item2_q.tcfg.sec_len >= PeriodW'(2'd2)) ? item2_q.tcfg.sec_len : PeriodW'(1'b1);
      count_q2 = PeriodW'(item2_q.comp.sec_index);
      sync = (item2_q.tcfg.sec_len < PeriodW'(2'd2)) || (item2_q.comp.sec_sync && !item2_q.tcfg.sec_clear);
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

    // A sync cleared under a longer interval drops that interval, because its
    // sums mix wiped and unwiped epochs, and the channel goes on at one epoch
    sync_gone = !item2_q.start && item2_q.tcfg.adaptive && !sync && (row2_q.set.t != IntervalW'(1'b1));
    summing = !item2_q.start && !row2_q.wait_edge && !gap && !sync_gone;
    boundary = item2_q.start || (!summing && last_of_period) || (summing && interval_end && last_of_period);

    // Pending gain set. The mode is compared with the channel's configuration
    // of this cycle, because a mode event may have landed since the item entered.
    adaptive2 = track_cfg_all[item2_q.chan[AddrW-1:0]].adaptive;
    mode2 = track_cfg_all[item2_q.chan[AddrW-1:0]].mode;
    mode_state2 = track_cfg_all[item2_q.chan[AddrW-1:0]].mode_state;
    pend_seen = item2_current && boundary && pend_valid_all[item2_q.chan[AddrW-1:0]];
    take = 1'b0;
    drop = DropNone;
    if (pend_seen) begin
      if (pend2_q.gen != item2_q.gen) drop = DropGen;
      else if (adaptive2 ? (pend2_q.cmode != mode_state2) : (pend2_q.set.mode != mode2))
        drop = DropMode;
      else if (pend2_q.set.t == '0) drop = DropT;
      else if ((item2_q.start || !sync) && (pend2_q.set.t != IntervalW'(1'b1))) drop = DropT;
      else if (!item2_q.start && sync && !pend2_q.aligned) drop = DropT;
      take = (drop == DropNone);
    end
    if (take) set_next = pend2_q.set;
    else if (item2_q.start || sync_gone) set_next = OpenLoopSet;
    else set_next = row2_q.set;
    mode_change = item2_current && !item2_q.start && (set_next.mode != row2_q.set.mode);

    // Row fields decided here
    row3_d = row2_q;
    row3_d.gen = item2_q.gen;
    row3_d.set = set_next;
    row3_d.epoch_next = item2_q.epoch + EpochW'(1'b1);
    row3_d.wrap_offset = offset_b;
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
          sec_sync: !item2_q.start && item2_q.comp.sec_sync && !item2_q.tcfg.sec_clear
      };

  // Cycle 3: bit wipe-off and the second half, with the set the interval ran with
  interval_t item3_q;
  sum_row_t  row3_q;
  sum_ctrl_t ctrl3_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      item3_q <= '{
          chan: item2_q.chan,
          gen: item2_q.gen,
          index: item2_q.index,
          aid_on: item2_q.aid_on,
          aid_freq: item2_q.aid_freq,
          aid_rate: item2_q.aid_rate,
          set: row2_q.set
      };
      row3_q <= row3_d;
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

  // Wrap offsets of the rows, for the sync view
  logic [NumChannels-1:0][BitPeriodW-1:0] wrap_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wrap_offset_q <= '0;
    else if (valid_q[3]) wrap_offset_q[item3_q.chan[AddrW-1:0]] <= row3_q.wrap_offset;
  end

  assign wrap_offset_o = wrap_offset_q;

  // Cycles 4 to 13: FLL halves, cross and dot, row write and discriminator request
  logic fll_row_we;
  logic [AddrW-1:0] fll_row_addr;

  lgn_sum_fll #(
      .NumChannels(NumChannels)
  ) u_fll (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (valid_q[3]),
      .item_i         (item3_q),
      .row_i          (row4_d),
      .ctrl_i         (ctrl3_q),
      .half1_i        (half1_d),
      .half2_i        (half2_d),
      .gen_i          (gen_i),
      .running_i      (running_i),
      .row_we_o       (fll_row_we),
      .row_addr_o     (fll_row_addr),
      .row_wdata_o    (row_wdata),
      .discrim_valid_o(discrim_valid_o),
      .discrim_o      (discrim_o),
      .interval_o     (interval_o)
  );

  // Context RAM port: reads in grid cycle 0, writes in grid cycle 3
  assign row_we   = fll_row_we;
  assign row_req  = (item_fire && !start_fire) || row_we;
  assign row_addr = row_we ? fll_row_addr : item_chan[AddrW-1:0];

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
  `LGN_ASSERT(
      a_write_carried,
      row_we |-> valid_q[11] && row_addr == chan_q[11][AddrW-1:0] && row_wdata.gen == gen_q[11])
  `LGN_ASSERT(
      a_no_rmw_overlap,
      dump_use |-> !(valid_q[4] && chan_q[4] == item_chan) && !(valid_q[8] && chan_q[8] == item_chan))
  `LGN_ASSERT(
      a_no_straddle,
      valid_q[2] && summing && !item2_q.tcfg.pilot && item2_q.tcfg.bit_sync && phased_b == period_b - BitPeriodW'(1'b1) && !wipe_on |-> interval_end)
  `LGN_ASSERT(a_interval_on_bit_edge,
              valid_q[3] && ctrl3_q.interval_end && ctrl3_q.wipe |-> ctrl3_q.bit_end)
  `LGN_ASSERT(a_active_t_nonzero, valid_q[2] && !item2_q.start |-> row2_q.set.t != '0)

  // A pending set is taken only while its generation, mode and T still match
  logic [AddrW-1:0] chan2;

  assign chan2 = item2_q.chan[AddrW-1:0];

  `LGN_ASSERT(a_take_generation, valid_q[2] && take |->
              running_i[chan2] && gen_i[chan2] == item2_q.gen && pend2_q.gen == item2_q.gen)
  `LGN_ASSERT(a_take_mode, valid_q[2] && take |->
              (track_cfg_all[chan2].adaptive ? pend2_q.cmode == track_cfg_all[chan2].mode_state
                                             : pend2_q.set.mode == track_cfg_all[chan2].mode))
  `LGN_ASSERT(a_take_t, valid_q[2] && take |-> pend2_q.set.t == IntervalW'(1'b1) ||
              (pend2_q.set.t != '0 && !item2_q.start && sync && pend2_q.aligned))
  `LGN_COVER(c_take_adaptive, valid_q[2] && take && track_cfg_all[chan2].adaptive)
  `LGN_ASSERT_KNOWN(a_ready_known, dump_ready_o)
  `LGN_ASSERT(a_epoch_obs_known, epoch_valid_o |-> !$isunknown(epoch_obs_o))
  `LGN_ASSERT(a_row_known, valid_q[2] && !item2_q.start |-> !$isunknown(row2_q))

endmodule
