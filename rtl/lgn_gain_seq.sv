// Micro-sequencer of the gain unit. It runs the micro-program for one solve
// at a time, issuing at most one operation per cycle in program order. A
// busy bit per register holds back an operation until its operands have
// been written, and control operations wait for the sinks they read.
`include "lgn_assert.svh"

module lgn_gain_seq
  import lgn_pkg::*;
  import lgn_track_pkg::*;
  import lgn_gain_pkg::*;
  import lgn_gain_table_pkg::*;
  import lgn_gain_ucode_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       start_i,
    input  solve_ctx_t ctx_i,
    output logic       idle_o,

    input gain_cfg_t   cfg_i,
    input coef_table_t coef_i,

    output logic        emit_valid_o,
    output gain_set_t   emit_set_o,
    output solve_done_t emit_info_o,
    input  logic        emit_ready_i,

    output logic done_o,
    output logic limit_o
);

  localparam int unsigned InflightW = 4;
  localparam int unsigned NumGains = 5;

  // Solve state
  logic busy_q;
  solve_ctx_t ctx_q;
  logic [1:0] states_q;

  // Fetch in two stages: eight program banks read in parallel, then the
  // bank of the fetched address. A taken branch costs two cycles.
  localparam int unsigned FetchBankW = 7;
  localparam int unsigned NumBanks = 2 ** (PcW - FetchBankW);

  logic [PcW-1:0] pc_q, fetch_pc_q, instr_pc_q;
  uop_t [NumBanks-1:0] bank_q;
  logic fetch_valid_q;
  uop_t instr_q;
  logic instr_valid_q;
  logic [1:0][PcW-1:0] stack_q;
  logic [1:0] depth_q;

  // Register file and sinks
  gfloat_t [NumRegs-1:0] regs_q;
  logic [NumRegs-1:0] reg_busy_q;
  logic [NumGains-1:0][GainWordW-1:0] gains_q;
  logic [HzW-1:0] bn_q;
  logic [SettleW-1:0] settle_q;
  real_word_t qa_q;
  logic [IntervalW-1:0] treq_q, t_new_q;
  logic treq_busy_q;
  logic [LogW-1:0] level_word_q;
  logic level_busy_q;
  logic flag_q;
  logic [InflightW-1:0] flag_count_q, inflight_q;

  // Sequencer flags
  form_t form_q;
  logic [1:0] fll_states_q;
  logic level_valid_q, level_same_q;
  logic [LevelW-1:0] level_q;
  logic [IterW-1:0] iter_q;
  logic limit_q, kalman_done_q, quant_wait_q;
  logic hold_valid_q, hold_ok_q, entry_q, fll_only_q;

  // FPU
  logic fpu_valid;
  gfloat_t fpu_a, fpu_b, fpu_c;
  logic wb_valid;
  logic [OperandW-1:0] wb_dst;
  gfloat_t wb_value;
  logic [31:0] wb_word;

  // Quantizer
  logic quant_start, quant_done;
  logic [IntervalW-1:0] quant_interval;

  // Operand reads. A result written back in this cycle is forwarded, which
  // saves a cycle on every dependent step.
  function automatic gfloat_t operand(logic [OperandW-1:0] index, gfloat_t [NumRegs-1:0] regs,
                                      logic forward, logic [OperandW-1:0] forward_dst,
                                      gfloat_t forward_value);
    if (32'(index) < NumRegs) begin
      return (forward && forward_dst == index) ? forward_value : regs[index[RegIndexW-1:0]];
    end
    if (32'(index) >= ConstBase) return gfloat_t'(ConstTable[6'(index - OperandW'(ConstBase))]);
    return FloatZero;
  endfunction

  function automatic gfloat_t raw_int(logic [MantW-1:0] value, logic signed [ExpW-1:0] scale);
    return '{sign: 1'b0, expo: scale, mant: value};
  endfunction

  function automatic gfloat_t raw_real(real_word_t word);
    return '{sign: 1'b0, expo: ExpW'($signed(word[23:16])), mant: MantW'(word[15:0])};
  endfunction

  function automatic gfloat_t raw_slope(logic [15:0] word);
    logic [16:0] magnitude;
    magnitude = word[15] ? 17'h0 - {word[15], word} : {1'b0, word};
    return '{sign: word[15], expo: -ExpW'(SlopeFrac), mant: MantW'(magnitude)};
  endfunction

  // Parameter of a load
  logic [3:0] row;
  gfloat_t load_value;

  assign row = {level_q, cfg_i.osc};

  logic [CoefWords-1:0][RealExpW+RealMantW-1:0] coef_row;

  // Pull-in bandwidth by C/N0: the base register before the first estimate,
  // then one bin per 2 dB-Hz from 26 dB-Hz, with the first and last bins open
  localparam logic [Cn0W-1:0] PullInFirstEdge = Cn0W'(352);
  logic [HzW-1:0] pullin_bw, force_bw;

  always_comb begin
    logic [Cn0W-1:0] above;
    logic [Cn0W-6:0] bin;
    above = (ctx_q.cn0 > PullInFirstEdge) ? ctx_q.cn0 - PullInFirstEdge : '0;
    bin = (Cn0W - 5)'(above >> 5);
    if (bin == '0) bin = (Cn0W - 5)'(1'b1);
    if (32'(bin) > PullInBins) bin = (Cn0W - 5)'(PullInBins);
    pullin_bw = cfg_i.pullin_bw;
    force_bw = cfg_i.pullin_table[0];
    for (int unsigned i = 0; i < PullInBins; i++) begin
      if (ctx_q.cn0 != '0 && 32'(bin) == i + 1) pullin_bw = cfg_i.pullin_table[i];
      if (32'(bin) == i + 1) force_bw = cfg_i.pullin_table[i];
    end
  end

  logic start_mode;
  assign start_mode = ctx_q.mode == ChanModePllStart || ctx_q.mode == ChanModeReentry;

  always_comb begin
    coef_row = '0;
    for (int unsigned r = 0; r < NumRows; r++) begin
      if (32'(row) == r) coef_row = coef_i[r];
    end
  end

  always_comb begin
    logic [2:0] b1_word, mu1_word;
    b1_word = ctx_q.kalman ? 3'd2 : 3'd0;
    mu1_word = ctx_q.kalman ? 3'd3 : 3'd1;
    case (param_t'(instr_q.imm[5:0]))
      ParCn0: load_value = raw_int(MantW'(ctx_q.cn0), '0);
      ParEpochMs: load_value = raw_int(MantW'(ctx_q.epoch_ms), '0);
      ParJerk: load_value = raw_int(MantW'(ctx_q.jerk), -ExpW'(8));
      ParK: load_value = raw_real(cfg_i.k);
      ParTPrev: load_value = raw_int(MantW'(ctx_q.t_prev), '0);
      ParFloor: load_value = raw_real(cfg_i.floor);
      ParB1: load_value = raw_real(coef_row[b1_word]);
      ParMu1: load_value = raw_slope(coef_row[mu1_word][15:0]);
      ParB2: load_value = raw_real(coef_row[4]);
      ParE2: load_value = raw_slope(coef_row[5][15:0]);
      ParB3: load_value = raw_real(coef_row[6]);
      ParE3: load_value = raw_slope(coef_row[7][15:0]);
      ParTNew: load_value = raw_int(MantW'(t_new_q), '0);
      ParStartBn: load_value = raw_int(MantW'(cfg_i.start_bn), -ExpW'(HzFrac));
      ParPullInBw: load_value = raw_int(MantW'(pullin_bw), -ExpW'(HzFrac));
      ParWaveInv2: load_value = gfloat_t'((ctx_q.band == BandL5) ? WaveInv2L5 : WaveInv2L1);
      ParTol: load_value = raw_real(cfg_i.tol);
      ParFallbackHalf: load_value = raw_int(MantW'(cfg_i.fallback_half), '0);
      ParPullInHalf: begin
        load_value = ctx_q.seen ? raw_int(MantW'(cfg_i.fallback_half), '0) :
                                  raw_int(MantW'(ctx_q.epoch_ms), -ExpW'(1));
      end
      ParEntryQa: load_value = raw_real(cfg_i.entry_qa);
      ParPeriod: load_value = raw_int((ctx_q.period == '0) ? MantW'(1) : MantW'(ctx_q.period), '0);
      ParHoldMargin: load_value = raw_int(MantW'(cfg_i.hold_margin), -ExpW'(4));
      ParHoldFloor: begin
        load_value = raw_int(MantW'((states_q == 2'd3) ? cfg_i.hold_floor3 : cfg_i.hold_floor2),
                             -ExpW'(4));
      end
      ParOscH0: load_value = raw_real(cfg_i.osc_h0[cfg_i.osc]);
      ParOscHm2: load_value = raw_real(cfg_i.osc_hm2[cfg_i.osc]);
      ParCarrier2: load_value = gfloat_t'((ctx_q.band == BandL5) ? Carrier2L5 : Carrier2L1);
      ParWaveInv: load_value = gfloat_t'((ctx_q.band == BandL5) ? WaveInvL5 : WaveInvL1);
      ParFllFraction: load_value = raw_int(MantW'(cfg_i.fll_fraction), -ExpW'(8));
      ParFllCap: load_value = raw_int(MantW'(cfg_i.fll_cap), -ExpW'(4));
      ParFllMin: load_value = raw_int(MantW'(cfg_i.fll_min), -ExpW'(4));
      ParAssistFraction: load_value = raw_int(MantW'(cfg_i.assist_fraction), -ExpW'(8));
      ParAssistCap: load_value = raw_int(MantW'(cfg_i.assist_cap), -ExpW'(4));
      ParForceBw: load_value = raw_int(MantW'(force_bw), -ExpW'(HzFrac));
      ParFallbackMin: load_value = raw_int(MantW'(cfg_i.fallback_min), '0);
      ParFallbackNeed: load_value = raw_int(MantW'(cfg_i.fallback_need), -ExpW'(4));
      ParForceCap: load_value = raw_int(MantW'(cfg_i.force_cap), -ExpW'(4));
      default: load_value = FloatZero;
    endcase
  end

  // Hazards
  function automatic logic reg_busy(logic [OperandW-1:0] index, logic [NumRegs-1:0] busy,
                                    logic forward, logic [OperandW-1:0] forward_dst);
    return 32'(index) < NumRegs && busy[index[RegIndexW-1:0]] && !(forward && forward_dst == index);
  endfunction

  logic is_arith, reads_b, reads_c, arith_ready, sink_busy;

  always_comb begin
    is_arith = instr_q.op < UopBranch;
    reads_b = instr_q.op inside {UopFma, UopMax, UopMin, UopCmpLe};
    reads_c = instr_q.op == UopFma;
    sink_busy = (instr_q.dst == SinkTreq && treq_busy_q) ||
                (instr_q.dst == SinkLevel && level_busy_q);
    arith_ready = !(instr_q.op != UopLoad && reg_busy(instr_q.a, reg_busy_q, wb_valid, wb_dst)) &&
                  !(reads_b && reg_busy(instr_q.b, reg_busy_q, wb_valid, wb_dst)) &&
                  !(reads_c && reg_busy(instr_q.c, reg_busy_q, wb_valid, wb_dst)) &&
                  !reg_busy(instr_q.dst, reg_busy_q, wb_valid, wb_dst) && !sink_busy;
  end

  // Branch conditions, indexed by cond_t
  logic [31:0] conditions;

  always_comb begin
    conditions = '0;
    conditions[CondAlways] = 1'b1;
    conditions[CondQuiet] = ctx_q.mode == ChanModeIdle;
    conditions[CondLost] = ctx_q.mode == ChanModeLost;
    conditions[CondPullIn] = ctx_q.mode == ChanModePullIn;
    conditions[CondOpt] = entry_q;
    conditions[CondStartMode] = start_mode;
    conditions[CondFlag] = flag_q;
    conditions[CondOneEpoch] = t_new_q == IntervalW'(1'b1);
    conditions[CondStates3] = states_q == 2'd3;
    conditions[CondForce] = (ctx_q.false_lock || ctx_q.fl_strong) && cfg_i.fl_assist;
    conditions[CondStrong] = ctx_q.fl_strong;
    conditions[CondFllTwo] = form_q == FormFll2;
    conditions[CondNoLoop] = ctx_q.absent || ctx_q.cn0 == '0;
    conditions[CondNoCn0] = ctx_q.cn0 == '0;
    conditions[CondFallback] = ctx_q.mode == ChanModeFallback;
    conditions[CondKalman] = ctx_q.kalman;
    conditions[CondFallbackFll1] = cfg_i.fallback_fll == 2'd1;
    conditions[CondEntryFll0] = cfg_i.entry_fll == 2'd0;
    conditions[CondStates1] = states_q == 2'd1;
    conditions[CondStates2] = states_q == 2'd2;
    conditions[CondDone] = flag_q || iter_q >= cfg_i.limit;
    conditions[CondSameLevel] = level_same_q;
    conditions[CondAssist] = (ctx_q.mode == ChanModePllStart || ctx_q.mode == ChanModeAdaptive ||
                              ctx_q.mode == ChanModeReentry) && !fll_only_q &&
                             (form_q == FormFll1 || form_q == FormFll2);
    // No assist in one-epoch adaptive sets. Its rate noise over such short FLL
    // halves would pull the narrow PLL off.
    conditions[CondAdaptFll0] = t_new_q == IntervalW'(1'b1);
    // Per-bit wipe-off: the FLL halves then span one bit, not the interval
    conditions[CondSegmented] = !ctx_q.pilot && ctx_q.synced &&
                                PeriodW'(t_new_q) > ((ctx_q.period == '0) ? PeriodW'(1'b1) :
                                                                             ctx_q.period);
    conditions[CondFormPll1] = form_q == FormPll1;
    conditions[CondFormPll2] = form_q == FormPll2;
    conditions[CondFormFll1] = form_q == FormFll1;
    conditions[CondFormFll2] = form_q == FormFll2;
  end

  // Level with hysteresis
  function automatic logic [LevelW-1:0] level_count(logic signed [LogW+1:0] y,
                                                    logic [NumBounds-1:0][LogW-1:0] bounds);
    logic [LevelW-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < NumBounds; i++) begin
      if ((LogW + 2)'($signed(bounds[i])) <= y) count = count + 1'b1;
    end
    return count;
  endfunction

  logic [LevelW-1:0] level_new;

  always_comb begin
    logic signed [LogW+1:0] y, hyst;
    logic [LevelW-1:0] up, down;
    y = (LogW + 2)'($signed(level_word_q));
    hyst = $signed({2'b00, cfg_i.hyst});
    up = level_count(y - hyst, cfg_i.bounds);
    down = level_count(y + hyst, cfg_i.bounds);
    if (!ctx_q.level_valid) level_new = level_count(y, cfg_i.bounds);
    else if (up > ctx_q.level) level_new = up;
    else if (down < ctx_q.level) level_new = down;
    else level_new = ctx_q.level;
  end

  // Issue
  logic ready, advance, jump, finish;
  logic [PcW-1:0] target;

  always_comb begin
    ready = 1'b0;
    jump = 1'b0;
    finish = 1'b0;
    target = '0;
    quant_start = 1'b0;
    emit_valid_o = 1'b0;
    if (busy_q && instr_valid_q) begin
      if (is_arith) begin
        ready = arith_ready;
      end else begin
        case (instr_q.op)
          UopBranch: begin
            ready = !(instr_q.cond == CondDone && flag_count_q != '0);
            if (instr_q.cond == CondFlag && flag_count_q != '0) ready = 1'b0;
            jump = conditions[instr_q.cond] ^ instr_q.invert;
            target = instr_q.imm;
          end
          UopCall: begin
            ready = 1'b1;
            jump = 1'b1;
            target = instr_q.imm;
          end
          UopRet: begin
            ready = 1'b1;
            jump = 1'b1;
            target = stack_q[0];
          end
          UopQuant: begin
            quant_start = !treq_busy_q && !quant_wait_q;
            ready = quant_wait_q && quant_done;
          end
          UopLevel: ready = !level_busy_q;
          UopFlagInit, UopKfEnd, UopFlagSet: ready = flag_count_q == '0;
          UopClear: ready = inflight_q == '0;
          UopEmit: begin
            emit_valid_o = inflight_q == '0;
            ready = emit_valid_o && emit_ready_i;
            finish = ready;
          end
          UopEnd: begin
            ready = inflight_q == '0;
            finish = ready;
          end
          default: ready = 1'b1;
        endcase
      end
    end
    advance = ready;
    jump = jump && ready;
  end

  assign fpu_valid = advance && is_arith;
  always_comb begin
    fpu_a = (instr_q.op == UopLoad) ? load_value :
                                      operand(instr_q.a, regs_q, wb_valid, wb_dst, wb_value);
    fpu_b = operand(instr_q.b, regs_q, wb_valid, wb_dst, wb_value);
    fpu_c = operand(instr_q.c, regs_q, wb_valid, wb_dst, wb_value);
  end

  lgn_gain_fpu u_fpu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fpu_valid),
      .in_op_i    (instr_q.op),
      .in_dst_i   (instr_q.dst),
      .in_a_i     (fpu_a),
      .in_b_i     (fpu_b),
      .in_c_i     (fpu_c),
      .in_neg_p_i (instr_q.neg_p),
      .in_neg_c_i (instr_q.neg_c),
      .in_form_i  (form_q),
      .out_valid_o(wb_valid),
      .out_dst_o  (wb_dst),
      .out_value_o(wb_value),
      .out_word_o (wb_word)
  );

  lgn_gain_quant u_quant (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (quant_start),
      .request_i (treq_q),
      .period_i  (ctx_q.period),
      .synced_i  (ctx_q.synced),
      .pilot_i   (ctx_q.pilot),
      .done_o    (quant_done),
      .interval_o(quant_interval)
  );

  // Sequencer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      ctx_q <= '0;
      states_q <= 2'd3;
      pc_q <= '0;
      fetch_pc_q <= '0;
      bank_q <= '0;
      fetch_valid_q <= 1'b0;
      instr_pc_q <= '0;
      instr_q <= '0;
      instr_valid_q <= 1'b0;
      stack_q <= '0;
      depth_q <= '0;
      form_q <= FormPll3;
      fll_states_q <= '0;
      level_valid_q <= 1'b0;
      level_same_q <= 1'b0;
      level_q <= '0;
      iter_q <= '0;
      limit_q <= 1'b0;
      kalman_done_q <= 1'b0;
      quant_wait_q <= 1'b0;
      t_new_q <= IntervalW'(1);
      hold_valid_q <= 1'b0;
      hold_ok_q <= 1'b0;
      entry_q <= 1'b0;
      fll_only_q <= 1'b0;
    end else if (start_i && !busy_q) begin
      busy_q <= 1'b1;
      ctx_q <= ctx_i;
      states_q <= (ctx_i.mode == ChanModePllStart || ctx_i.mode == ChanModeReentry) ?
                  cfg_i.start_pll : cfg_i.pll_states;
      pc_q <= LabEntry;
      fetch_valid_q <= 1'b0;
      instr_valid_q <= 1'b0;
      depth_q <= '0;
      form_q <= FormPll3;
      fll_states_q <= '0;
      level_valid_q <= 1'b0;
      level_same_q <= 1'b0;
      level_q <= '0;
      iter_q <= '0;
      limit_q <= 1'b0;
      kalman_done_q <= 1'b0;
      quant_wait_q <= 1'b0;
      t_new_q <= IntervalW'(1);
      hold_valid_q <= 1'b0;
      hold_ok_q <= 1'b0;
      entry_q <= 1'b0;
      fll_only_q <= 1'b0;
    end else if (busy_q) begin
      // Fetch
      if (jump) begin
        pc_q <= target;
        fetch_valid_q <= 1'b0;
        instr_valid_q <= 1'b0;
      end else begin
        if (!instr_valid_q || advance) begin
          instr_q <= bank_q[fetch_pc_q[PcW-1:FetchBankW]];
          instr_pc_q <= fetch_pc_q;
          instr_valid_q <= fetch_valid_q;
        end
        if (!fetch_valid_q || !instr_valid_q || advance) begin
          for (int unsigned bank = 0; bank < NumBanks; bank++) begin
            bank_q[bank] <= Program[{(PcW - FetchBankW)'(bank), pc_q[FetchBankW-1:0]}];
          end
          fetch_pc_q <= pc_q;
          fetch_valid_q <= 1'b1;
          pc_q <= pc_q + 1'b1;
        end
      end

      // Control operations
      if (quant_start) quant_wait_q <= 1'b1;
      if (advance) begin
        case (instr_q.op)
          UopCall: begin
            stack_q <= {stack_q[0], instr_pc_q + 1'b1};
            depth_q <= depth_q + 1'b1;
          end
          UopRet: begin
            stack_q <= {stack_q[1], stack_q[1]};
            depth_q <= depth_q - 1'b1;
          end
          UopQuant: begin
            quant_wait_q <= 1'b0;
            t_new_q <= quant_interval;
          end
          UopLevel: begin
            level_valid_q <= 1'b1;
            level_q <= level_new;
            level_same_q <= ctx_q.row_check && ctx_q.level_valid && level_new == ctx_q.level;
          end
          UopForm: begin
            case (instr_q.imm)
              FormFromStates: form_q <= form_t'(3'(states_q) - 3'd1);
              FormFromFallback: form_q <= (cfg_i.fallback_fll == 2'd1) ? FormFll1 : FormFll2;
              FormFromAdaptFll: form_q <= (cfg_i.adaptive_fll == 2'd1) ? FormFll1 : FormFll2;
              FormFromPullinFll: form_q <= (cfg_i.pullin_fll == 2'd1) ? FormFll1 : FormFll2;
              FormFromEntryFll: form_q <= (cfg_i.entry_fll == 2'd1) ? FormFll1 : FormFll2;
              FormFromForce: form_q <= (cfg_i.force_fll == 2'd1) ? FormFll1 : FormFll2;
              default: form_q <= form_t'(instr_q.imm[2:0]);
            endcase
            if (instr_q.imm == FormFromAdaptFll) begin
              fll_states_q <= (cfg_i.adaptive_fll == 2'd1) ? 2'd1 : 2'd2;
            end else if (instr_q.imm == FormFromEntryFll) begin
              fll_states_q <= (cfg_i.entry_fll == 2'd1) ? 2'd1 : 2'd2;
            end else if (instr_q.imm == FormFromForce) begin
              fll_states_q <= cfg_i.force_fll;
            end else if (instr_q.imm == FormFromPullinFll) begin
              fll_states_q <= (cfg_i.pullin_fll == 2'd1) ? 2'd1 : 2'd2;
            end else if (instr_q.imm == ImmW'(FormFll1)) begin
              fll_states_q <= 2'd1;
            end else if (instr_q.imm == ImmW'(FormFll2)) begin
              fll_states_q <= 2'd2;
            end
          end
          UopIter: iter_q <= iter_q + 1'b1;
          UopHold: begin
            hold_valid_q <= 1'b1;
            hold_ok_q <= instr_q.imm[0];
          end
          UopClear: begin
            fll_states_q <= '0;
            kalman_done_q <= 1'b0;
          end
          UopMode: begin
            case (instr_q.imm)
              ModeSearch: states_q <= cfg_i.start_pll;
              ModeEntry: entry_q <= 1'b1;
              ModeFllOnly: fll_only_q <= 1'b1;
              ModeNoAssist: fll_states_q <= '0;
              default: ;
            endcase
          end
          UopKfEnd: begin
            kalman_done_q <= 1'b1;
            limit_q <= !flag_q;
          end
          default: ;
        endcase
      end
      if (finish) busy_q <= 1'b0;
    end
  end

  // Register file, sinks and hazard bits
  logic [NumRegs-1:0] reg_set, reg_clear;

  always_comb begin
    reg_set = '0;
    reg_clear = '0;
    if (fpu_valid && 32'(instr_q.dst) < NumRegs) reg_set[instr_q.dst[RegIndexW-1:0]] = 1'b1;
    if (wb_valid && 32'(wb_dst) < NumRegs) reg_clear[wb_dst[RegIndexW-1:0]] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= '0;
      reg_busy_q <= '0;
      gains_q <= '0;
      bn_q <= '0;
      settle_q <= '0;
      qa_q <= '0;
      treq_q <= IntervalW'(1);
      treq_busy_q <= 1'b0;
      level_word_q <= '0;
      level_busy_q <= 1'b0;
      flag_q <= 1'b0;
      flag_count_q <= '0;
      inflight_q <= '0;
    end else begin
      reg_busy_q <= (reg_busy_q & ~reg_clear) | reg_set;
      inflight_q <= inflight_q + InflightW'(fpu_valid) - InflightW'(wb_valid);
      flag_count_q <= flag_count_q + InflightW'(fpu_valid && instr_q.op == UopCmpLe) -
                      InflightW'(wb_valid && wb_dst == SinkFlag);
      if (fpu_valid && instr_q.dst == SinkTreq) treq_busy_q <= 1'b1;
      if (fpu_valid && instr_q.dst == SinkLevel) level_busy_q <= 1'b1;

      if (start_i && !busy_q) begin
        gains_q <= '0;
        bn_q <= '0;
        settle_q <= '0;
        qa_q <= '0;
        flag_q <= 1'b0;
      end
      if (advance && instr_q.op == UopFlagInit) flag_q <= iter_q >= IterW'(2'd2);
      if (advance && instr_q.op == UopFlagSet) flag_q <= 1'b1;
      if (advance && instr_q.op == UopClear) begin
        gains_q <= '0;
        bn_q <= '0;
        settle_q <= '0;
      end

      if (wb_valid) begin
        if (32'(wb_dst) < NumRegs) begin
          regs_q[wb_dst[RegIndexW-1:0]] <= wb_value;
        end else begin
          case (wb_dst)
            SinkGc, SinkGf, SinkGr, SinkHf, SinkHr: begin
              gains_q[wb_dst-SinkGc] <= wb_word[GainWordW-1:0];
            end
            SinkBn: bn_q <= wb_word[HzW-1:0];
            SinkSettle: settle_q <= wb_word[SettleW-1:0];
            SinkQa: qa_q <= wb_word[23:0];
            SinkTreq: begin
              treq_q <= wb_word[IntervalW-1:0];
              treq_busy_q <= 1'b0;
            end
            SinkLevel: begin
              level_word_q <= wb_word[LogW-1:0];
              level_busy_q <= 1'b0;
            end
            SinkFlag: flag_q <= flag_q && wb_word[0];
            default: ;
          endcase
        end
      end
    end
  end

  // Outcome
  function automatic gain_t gain_of(logic [GainWordW-1:0] word);
    return '{mant: word[GainMantW-1:0], expo: word[GainWordW-1:GainMantW]};
  endfunction

  // An FLL-only set without C/N0 or while the signal is absent runs no loop, and a PLL
  // set while it is absent keeps its T and forms with every gain zero
  logic fll_only, no_loop, no_gains;
  assign fll_only = ctx_q.mode == ChanModePullIn || ctx_q.mode == ChanModeFallback || fll_only_q;
  assign no_loop = fll_only && (ctx_q.absent || ctx_q.cn0 == '0);
  assign no_gains = ctx_q.absent || no_loop;

  always_comb begin
    emit_set_o = '0;
    if (ctx_q.mode == ChanModeLost) begin
      emit_set_o = OpenLoopSet;
    end else begin
      emit_set_o.t = t_new_q;
      emit_set_o.mode = fll_only ? ModeFll : ModePll;
      emit_set_o.pll_states = fll_only ? 2'd0 : states_q;
      emit_set_o.fll_states = no_loop ? 2'd0 : fll_states_q;
      emit_set_o.enable = 1'b1;
      if (!no_gains) begin
        emit_set_o.gc = gain_of(gains_q[0]);
        emit_set_o.gf = gain_of(gains_q[1]);
        emit_set_o.gr = gain_of(gains_q[2]);
        emit_set_o.hf = gain_of(gains_q[3]);
        emit_set_o.hr = gain_of(gains_q[4]);
      end
      emit_set_o.settle = no_loop ? '0 : settle_q;
    end

    emit_info_o = '0;
    emit_info_o.chan = ctx_q.chan;
    emit_info_o.gen = ctx_q.gen;
    emit_info_o.mode = ctx_q.mode;
    emit_info_o.row_check = ctx_q.row_check;
    emit_info_o.cn0 = ctx_q.cn0;
    emit_info_o.t = t_new_q;
    emit_info_o.level_valid = level_valid_q;
    emit_info_o.level = level_q;
    emit_info_o.kalman = kalman_done_q;
    emit_info_o.limit = limit_q;
    emit_info_o.iterations = iter_q;
    emit_info_o.bn = no_loop ? '0 : bn_q;
    emit_info_o.qa = qa_q;
    emit_info_o.hold_valid = hold_valid_q;
    emit_info_o.hold_ok = hold_ok_q;
  end

  assign idle_o = !busy_q;
  assign done_o = busy_q && finish;
  assign limit_o = busy_q && advance && instr_q.op == UopKfEnd && !flag_q;

  // Fields of the configuration that other units of the gain block use
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.start_kalman, cfg_i.cn0_step, cfg_i.jerk, cfg_i.dll_prop, cfg_i.dll_int,
                        wb_word[31:24], cfg_i.start_cn0, cfg_i.start_fll};

  `LGN_ASSERT_NEVER(a_inflight_overflow, inflight_q == '1 && fpu_valid)
  `LGN_ASSERT_NEVER(a_wb_without_issue, wb_valid && inflight_q == '0)
  `LGN_ASSERT_NEVER(a_issue_idle, fpu_valid && !busy_q)
  `LGN_ASSERT_NEVER(a_stack_overflow, advance && instr_q.op == UopCall && depth_q == 2'd2)
  `LGN_ASSERT_NEVER(a_stack_underflow, advance && instr_q.op == UopRet && depth_q == 2'd0)
  `LGN_ASSERT(a_pc_in_program, busy_q && instr_valid_q |-> 32'(instr_pc_q) < ProgramLength)
  `LGN_ASSERT_KNOWN(a_idle_known, idle_o)
  `LGN_ASSERT_KNOWN(a_done_known, done_o)

endmodule
