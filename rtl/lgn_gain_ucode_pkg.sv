// Micro-program of the gain unit. Registers hold floats, operands from 64 up
// are constants, and every routine leaves its result where its callers read it.
package lgn_gain_ucode_pkg;

  import lgn_gain_pkg::*;
  import lgn_gain_table_pkg::*;

  localparam int unsigned ProgramLength = 305;
  localparam int unsigned PcW = 9;

  // Registers
  localparam logic [OperandW-1:0] RegL = 7'd0;
  localparam logic [OperandW-1:0] RegE = 7'd1;
  localparam logic [OperandW-1:0] RegLe = 7'd2;
  localparam logic [OperandW-1:0] RegQa = 7'd3;
  localparam logic [OperandW-1:0] RegTi = 7'd4;
  localparam logic [OperandW-1:0] RegB = 7'd5;
  localparam logic [OperandW-1:0] RegX = 7'd6;
  localparam logic [OperandW-1:0] RegP11 = 7'd7;
  localparam logic [OperandW-1:0] RegP12 = 7'd8;
  localparam logic [OperandW-1:0] RegP13 = 7'd9;
  localparam logic [OperandW-1:0] RegP22 = 7'd10;
  localparam logic [OperandW-1:0] RegP23 = 7'd11;
  localparam logic [OperandW-1:0] RegP33 = 7'd12;
  localparam logic [OperandW-1:0] RegQ11 = 7'd13;
  localparam logic [OperandW-1:0] RegQ12 = 7'd14;
  localparam logic [OperandW-1:0] RegQ13 = 7'd15;
  localparam logic [OperandW-1:0] RegQ22 = 7'd16;
  localparam logic [OperandW-1:0] RegQ23 = 7'd17;
  localparam logic [OperandW-1:0] RegQ33 = 7'd18;
  localparam logic [OperandW-1:0] RegRr = 7'd19;
  localparam logic [OperandW-1:0] RegK1 = 7'd20;
  localparam logic [OperandW-1:0] RegK2 = 7'd21;
  localparam logic [OperandW-1:0] RegK3 = 7'd22;
  localparam logic [OperandW-1:0] RegTol = 7'd24;
  localparam logic [OperandW-1:0] RegH = 7'd25;
  localparam logic [OperandW-1:0] RegT0 = 7'd26;
  localparam logic [OperandW-1:0] RegT1 = 7'd27;
  localparam logic [OperandW-1:0] RegT2 = 7'd28;
  localparam logic [OperandW-1:0] RegT3 = 7'd29;
  localparam logic [OperandW-1:0] RegArg = 7'd30;
  localparam logic [OperandW-1:0] RegRes = 7'd31;
  localparam logic [OperandW-1:0] RegTsq = 7'd32;
  localparam logic [OperandW-1:0] RegA11 = 7'd33;
  localparam logic [OperandW-1:0] RegA12 = 7'd34;
  localparam logic [OperandW-1:0] RegA13 = 7'd35;
  localparam logic [OperandW-1:0] RegA22 = 7'd36;
  localparam logic [OperandW-1:0] RegA23 = 7'd37;
  localparam logic [OperandW-1:0] RegM11 = 7'd38;
  localparam logic [OperandW-1:0] RegM12 = 7'd39;
  localparam logic [OperandW-1:0] RegM13 = 7'd40;
  localparam logic [OperandW-1:0] RegM22 = 7'd41;
  localparam logic [OperandW-1:0] RegM23 = 7'd42;
  localparam logic [OperandW-1:0] RegM33 = 7'd43;
  localparam logic [OperandW-1:0] RegD1 = 7'd44;
  localparam logic [OperandW-1:0] RegD2 = 7'd45;
  localparam logic [OperandW-1:0] RegSq = 7'd46;
  localparam logic [OperandW-1:0] RegNw = 7'd47;
  localparam logic [OperandW-1:0] RegKo1 = 7'd44;
  localparam logic [OperandW-1:0] RegKo2 = 7'd45;
  localparam logic [OperandW-1:0] RegKo3 = 7'd46;

  // Constants
  localparam logic [OperandW-1:0] KZero = OperandW'(ConstBase + ConstZero);
  localparam logic [OperandW-1:0] KOne = OperandW'(ConstBase + ConstOne);
  localparam logic [OperandW-1:0] KHalf = OperandW'(ConstBase + ConstHalf);
  localparam logic [OperandW-1:0] KTwo = OperandW'(ConstBase + ConstTwo);
  localparam logic [OperandW-1:0] KOneHalf = OperandW'(ConstBase + ConstOneHalf);
  localparam logic [OperandW-1:0] KFour = OperandW'(ConstBase + ConstFour);
  localparam logic [OperandW-1:0] KEight = OperandW'(ConstBase + ConstEight);
  localparam logic [OperandW-1:0] KSixteen = OperandW'(ConstBase + ConstSixteen);
  localparam logic [OperandW-1:0] KQuarter = OperandW'(ConstBase + ConstQuarter);
  localparam logic [OperandW-1:0] KMilli = OperandW'(ConstBase + ConstMilli);
  localparam logic [OperandW-1:0] KLog10Per160 = OperandW'(ConstBase + ConstLog10Per160);
  localparam logic [OperandW-1:0] KFloorMin = OperandW'(ConstBase + ConstFloorMin);
  localparam logic [OperandW-1:0] KBntMin = OperandW'(ConstBase + ConstBntMin);
  localparam logic [OperandW-1:0] KBntMax = OperandW'(ConstBase + ConstBntMax);
  localparam logic [OperandW-1:0] KInvPll3 = OperandW'(ConstBase + ConstInvPll3);
  localparam logic [OperandW-1:0] KInvPll2 = OperandW'(ConstBase + ConstInvPll2);
  localparam logic [OperandW-1:0] KGc3 = OperandW'(ConstBase + ConstGc3);
  localparam logic [OperandW-1:0] KGf3 = OperandW'(ConstBase + ConstGf3);
  localparam logic [OperandW-1:0] KTsSquared = OperandW'(ConstBase + ConstTsSquared);
  localparam logic [OperandW-1:0] KGc2 = OperandW'(ConstBase + ConstGc2);
  localparam logic [OperandW-1:0] KTs = OperandW'(ConstBase + ConstTs);
  localparam logic [OperandW-1:0] KGc1 = OperandW'(ConstBase + ConstGc1);
  localparam logic [OperandW-1:0] KHf2 = OperandW'(ConstBase + ConstHf2);
  localparam logic [OperandW-1:0] KHr2 = OperandW'(ConstBase + ConstHr2);
  localparam logic [OperandW-1:0] KHf1 = OperandW'(ConstBase + ConstHf1);
  localparam logic [OperandW-1:0] KFourPiSquared = OperandW'(ConstBase + ConstFourPiSquared);
  localparam logic [OperandW-1:0] KInvFourPiSquared = OperandW'(ConstBase + ConstInvFourPiSquared);
  localparam logic [OperandW-1:0] KSixth = OperandW'(ConstBase + ConstSixth);
  localparam logic [OperandW-1:0] KThird = OperandW'(ConstBase + ConstThird);
  localparam logic [OperandW-1:0] KEighth = OperandW'(ConstBase + ConstEighth);
  localparam logic [OperandW-1:0] KTwentieth = OperandW'(ConstBase + ConstTwentieth);

  // Entry points
  localparam logic [8:0] LabEntry = 9'd0;
  localparam logic [8:0] LabStart = 9'd46;
  localparam logic [8:0] LabEmit = 9'd54;
  localparam logic [8:0] LabPullin = 9'd55;
  localparam logic [8:0] LabFallback = 9'd60;
  localparam logic [8:0] LabAlpha = 9'd70;
  localparam logic [8:0] LabKalman = 9'd111;
  localparam logic [8:0] LabWarm = 9'd145;
  localparam logic [8:0] LabKfsel = 9'd151;
  localparam logic [8:0] LabKf3 = 9'd153;
  localparam logic [8:0] LabKf2 = 9'd198;
  localparam logic [8:0] LabKf1 = 9'd223;
  localparam logic [8:0] LabKfout = 9'd235;
  localparam logic [8:0] LabNoset = 9'd246;
  localparam logic [8:0] LabPif = 9'd247;
  localparam logic [8:0] LabPifnohz = 9'd257;
  localparam logic [8:0] LabPll2 = 9'd274;
  localparam logic [8:0] LabPll1 = 9'd282;
  localparam logic [8:0] LabFll2 = 9'd285;
  localparam logic [8:0] LabFll1 = 9'd292;
  localparam logic [8:0] LabRcp = 9'd295;
  localparam logic [8:0] LabSqrt = 9'd299;

  // Instruction builders
  function automatic uop_t arith(op_t op, logic [OperandW-1:0] dst, logic [OperandW-1:0] a,
                                 logic [OperandW-1:0] b, logic [OperandW-1:0] c,
                                 logic neg_p, logic neg_c);
    uop_t u;
    u = '0;
    u.op = op;
    u.dst = dst;
    u.a = a;
    u.b = b;
    u.c = c;
    u.neg_p = neg_p;
    u.neg_c = neg_c;
    return u;
  endfunction

  // dst = a b + c
  function automatic uop_t fma(logic [OperandW-1:0] dst, logic [OperandW-1:0] a,
                               logic [OperandW-1:0] b, logic [OperandW-1:0] c);
    return arith(UopFma, dst, a, b, c, 1'b0, 1'b0);
  endfunction

  // dst = c - a b
  function automatic uop_t fnma(logic [OperandW-1:0] dst, logic [OperandW-1:0] a,
                                logic [OperandW-1:0] b, logic [OperandW-1:0] c);
    return arith(UopFma, dst, a, b, c, 1'b1, 1'b0);
  endfunction

  // dst = a b - c
  function automatic uop_t fms(logic [OperandW-1:0] dst, logic [OperandW-1:0] a,
                               logic [OperandW-1:0] b, logic [OperandW-1:0] c);
    return arith(UopFma, dst, a, b, c, 1'b0, 1'b1);
  endfunction

  function automatic uop_t move(logic [OperandW-1:0] dst, logic [OperandW-1:0] a);
    return arith(UopFma, dst, a, KOne, KZero, 1'b0, 1'b0);
  endfunction

  function automatic uop_t unit(op_t op, logic [OperandW-1:0] dst, logic [OperandW-1:0] a,
                                logic [OperandW-1:0] b);
    return arith(op, dst, a, b, KZero, 1'b0, 1'b0);
  endfunction

  function automatic uop_t compare(logic [OperandW-1:0] a, logic [OperandW-1:0] b);
    return arith(UopCmpLe, SinkFlag, a, b, KZero, 1'b0, 1'b0);
  endfunction

  function automatic uop_t load(logic [OperandW-1:0] dst, param_t param);
    uop_t u;
    u = arith(UopLoad, dst, KZero, KZero, KZero, 1'b0, 1'b0);
    u.imm = 9'(param);
    return u;
  endfunction

  function automatic uop_t control(op_t op);
    uop_t u;
    u = '0;
    u.op = op;
    return u;
  endfunction

  function automatic uop_t branch(cond_t cond, logic invert, logic [PcW-1:0] target);
    uop_t u;
    u = control(UopBranch);
    u.cond = cond;
    u.invert = invert;
    u.imm = target;
    return u;
  endfunction

  function automatic uop_t call(logic [PcW-1:0] target);
    uop_t u;
    u = control(UopCall);
    u.imm = target;
    return u;
  endfunction

  function automatic uop_t ret();
    return control(UopRet);
  endfunction

  function automatic uop_t form(logic [8:0] select);
    uop_t u;
    u = control(UopForm);
    u.imm = select;
    return u;
  endfunction

  function automatic uop_t ucode(logic [PcW-1:0] pc);
    case (pc)
      // Common part and q_a level
      9'd0: return branch(CondQuiet, 1'b0, LabNoset);
      9'd1: return branch(CondLost, 1'b0, LabEmit);
      9'd2: return load(RegT0, ParCn0);
      9'd3: return load(RegE, ParEpochMs);
      9'd4: return fma(RegL, RegT0, KLog10Per160, KZero);
      9'd5: return fma(RegE, RegE, KMilli, KZero);
      9'd6: return unit(UopLog, RegLe, RegE, KZero);
      9'd7: return branch(CondPullIn, 1'b0, LabPullin);
      9'd8: return branch(CondStart, 1'b0, LabStart);
      9'd9: return load(RegT0, ParJerk);
      9'd10: return load(RegT1, ParK);
      9'd11: return load(RegT2, ParTPrev);
      9'd12: return load(RegT3, ParFloor);
      9'd13: return unit(UopMax, RegT1, RegT1, KHalf);
      9'd14: return unit(UopMin, RegT1, RegT1, KOne);
      9'd15: return fma(RegT2, RegT2, RegE, KZero);
      9'd16: return fma(RegT0, RegT0, RegT1, KZero);
      9'd17: return unit(UopMax, RegT3, RegT3, KFloorMin);
      9'd18: return fma(RegT0, RegT0, RegT0, KZero);
      9'd19: return fma(RegQa, RegT0, RegT2, KZero);
      9'd20: return unit(UopMax, RegQa, RegQa, RegT3);
      9'd21: return unit(UopLog, RegT0, RegQa, KZero);
      9'd22: return unit(UopToReal, SinkQa, RegQa, KZero);
      9'd23: return unit(UopToLog, SinkLevel, RegT0, KZero);
      9'd24: return control(UopLevel);
      9'd25: return branch(CondSameLevel, 1'b0, LabNoset);
      9'd26: return branch(CondFallback, 1'b0, LabFallback);

      // Adaptive set
      9'd27: return load(RegT0, ParB1);
      9'd28: return load(RegT1, ParMu1);
      9'd29: return unit(UopLog, RegT0, RegT0, KZero);
      9'd30: return fnma(RegT0, RegT1, RegL, RegT0);
      9'd31: return fms(RegT0, RegT0, KOne, RegLe);
      9'd32: return unit(UopExp, RegT0, RegT0, KZero);
      9'd33: return unit(UopToInt, SinkTreq, RegT0, KZero);
      9'd34: return control(UopQuant);
      9'd35: return load(RegT1, ParTNew);
      9'd36: return fma(RegTi, RegT1, RegE, KZero);
      9'd37: return branch(CondKalman, 1'b0, LabKalman);
      9'd38: return load(RegT0, ParB2);
      9'd39: return load(RegT1, ParE2);
      9'd40: return unit(UopLog, RegT0, RegT0, KZero);
      9'd41: return fma(RegT0, RegT1, RegL, RegT0);
      9'd42: return unit(UopExp, RegB, RegT0, KZero);
      9'd43: return form(FormFromStates);
      9'd44: return call(LabPif);
      9'd45: return control(UopEmit);

      // PLL start-up set
      9'd46: return move(RegTi, RegE);
      9'd47: return load(RegB, ParStartBn);
      9'd48: return form(9'(FormPll3));
      9'd49: return call(LabPif);
      9'd50: return branch(CondStartFll0, 1'b0, LabEmit);
      9'd51: return load(RegB, ParPullInBw);
      9'd52: return form(FormFromStartFll);
      9'd53: return call(LabPif);
      9'd54: return control(UopEmit);

      // Pull-in set
      9'd55: return move(RegTi, RegE);
      9'd56: return load(RegB, ParPullInBw);
      9'd57: return form(9'(FormFll2));
      9'd58: return call(LabPif);
      9'd59: return control(UopEmit);

      // Fallback set
      9'd60: return move(RegTi, RegE);
      9'd61: return branch(CondFallbackFll1, 1'b0, LabAlpha);
      9'd62: return load(RegT0, ParB3);
      9'd63: return load(RegT1, ParE3);
      9'd64: return unit(UopLog, RegT0, RegT0, KZero);
      9'd65: return fma(RegT0, RegT1, RegL, RegT0);
      9'd66: return unit(UopExp, RegB, RegT0, KZero);
      9'd67: return form(9'(FormFll2));
      9'd68: return call(LabPif);
      9'd69: return control(UopEmit);

      // One-state FLL bandwidth of the closed form
      9'd70: return unit(UopExp, RegT0, RegL, KZero);
      9'd71: return fma(RegT1, RegE, KHalf, KZero);
      9'd72: return fma(RegArg, RegT1, RegT0, KZero);
      9'd73: return fma(RegT2, RegT1, RegT1, KZero);
      9'd74: return call(LabRcp);
      9'd75: return fma(RegT3, RegRes, KHalf, KOne);
      9'd76: return fma(RegArg, RegT2, KFourPiSquared, KZero);
      9'd77: return fma(RegT3, RegT3, RegRes, KZero);
      9'd78: return call(LabRcp);
      9'd79: return fma(RegT3, RegT3, RegRes, KZero);
      9'd80: return load(RegT0, ParWaveInv2);
      9'd81: return fma(RegT1, RegE, RegE, KZero);
      9'd82: return move(RegArg, RegT3);
      9'd83: return fma(RegT0, RegT0, RegQa, KZero);
      9'd84: return fma(RegT1, RegT1, RegE, KZero);
      9'd85: return call(LabRcp);
      9'd86: return fma(RegT0, RegT0, RegT1, KZero);
      9'd87: return fma(RegT0, RegT0, RegRes, KZero);
      9'd88: return fma(RegT1, RegT0, KSixteen, KZero);
      9'd89: return fma(RegArg, RegT0, RegT0, RegT1);
      9'd90: return call(LabSqrt);
      9'd91: return move(RegT1, RegRes);
      9'd92: return fma(RegArg, RegRes, KOne, KFour);
      9'd93: return call(LabSqrt);
      9'd94: return move(RegT2, RegRes);
      9'd95: return move(RegArg, RegRes);
      9'd96: return call(LabRcp);
      9'd97: return fma(RegT3, RegT0, KTwo, KSixteen);
      9'd98: return fma(RegT3, RegT3, RegRes, KEight);
      9'd99: return fnma(RegT3, RegT1, KOne, RegT3);
      9'd100: return unit(UopMax, RegArg, RegT3, KZero);
      9'd101: return call(LabSqrt);
      9'd102: return fma(RegT3, RegT2, KHalf, KOne);
      9'd103: return fnma(RegT3, RegRes, KHalf, RegT3);
      9'd104: return move(RegArg, RegE);
      9'd105: return call(LabRcp);
      9'd106: return fma(RegT3, RegT3, RegRes, KZero);
      9'd107: return fma(RegB, RegT3, KQuarter, KZero);
      9'd108: return form(9'(FormFll1));
      9'd109: return call(LabPif);
      9'd110: return control(UopEmit);

      // Kalman noise terms
      9'd111: return load(RegT0, ParWaveInv2);
      9'd112: return load(RegTol, ParTol);
      9'd113: return fma(RegTsq, RegTi, RegTi, KZero);
      9'd114: return unit(UopExp, RegT1, RegL, KZero);
      9'd115: return fma(RegT0, RegT0, RegQa, KZero);
      9'd116: return fma(RegH, RegTsq, KHalf, KZero);
      9'd117: return fma(RegT2, RegTsq, RegTi, KZero);
      9'd118: return fma(RegArg, RegTi, RegT1, KZero);
      9'd119: return fma(RegT3, RegTsq, RegTsq, KZero);
      9'd120: return fma(RegQ33, RegT0, RegTi, KZero);
      9'd121: return fma(RegArg, RegArg, KTwo, KZero);
      9'd122: return fma(RegQ23, RegT0, RegH, KZero);
      9'd123: return fma(RegT2, RegT2, RegT0, KZero);
      9'd124: return fma(RegT3, RegT3, RegT0, KZero);
      9'd125: return call(LabRcp);
      9'd126: return fma(RegQ13, RegT2, KSixth, KZero);
      9'd127: return fma(RegQ22, RegT2, KThird, KZero);
      9'd128: return fma(RegQ12, RegT3, KEighth, KZero);
      9'd129: return fma(RegT3, RegT3, RegTi, KZero);
      9'd130: return fma(RegRr, RegRes, KOne, KOne);
      9'd131: return fma(RegQ11, RegT3, KTwentieth, KZero);
      9'd132: return fma(RegRr, RegRr, RegRes, KZero);
      9'd133: return move(RegK1, KZero);
      9'd134: return move(RegK2, KZero);
      9'd135: return move(RegK3, KZero);
      9'd136: return fma(RegRr, RegRr, KInvFourPiSquared, KZero);
      9'd137: return branch(CondWarm, 1'b0, LabWarm);
      9'd138: return move(RegP11, KZero);
      9'd139: return move(RegP12, KZero);
      9'd140: return move(RegP13, KZero);
      9'd141: return move(RegP22, KZero);
      9'd142: return move(RegP23, KZero);
      9'd143: return move(RegP33, KZero);
      9'd144: return branch(CondAlways, 1'b0, LabKfsel);

      // Warm start
      9'd145: return load(RegP11, ParCov0);
      9'd146: return load(RegP12, ParCov1);
      9'd147: return load(RegP13, ParCov2);
      9'd148: return load(RegP22, ParCov3);
      9'd149: return load(RegP23, ParCov4);
      9'd150: return load(RegP33, ParCov5);
      9'd151: return branch(CondStates1, 1'b0, LabKf1);
      9'd152: return branch(CondStates2, 1'b0, LabKf2);

      // Riccati recursion, three states
      9'd153: return fma(RegA13, RegTi, RegP23, RegP13);
      9'd154: return fma(RegA12, RegTi, RegP22, RegP12);
      9'd155: return fma(RegA11, RegTi, RegP12, RegP11);
      9'd156: return fma(RegA23, RegTi, RegP33, RegP23);
      9'd157: return fma(RegA22, RegTi, RegP23, RegP22);
      9'd158: return fma(RegM33, RegP33, KOne, RegQ33);
      9'd159: return fma(RegA13, RegH, RegP33, RegA13);
      9'd160: return fma(RegA12, RegH, RegP23, RegA12);
      9'd161: return fma(RegA11, RegH, RegP13, RegA11);
      9'd162: return fma(RegM23, RegA23, KOne, RegQ23);
      9'd163: return fma(RegM22, RegTi, RegA23, RegA22);
      9'd164: return move(RegKo1, RegK1);
      9'd165: return fma(RegM13, RegA13, KOne, RegQ13);
      9'd166: return fma(RegM12, RegTi, RegA13, RegA12);
      9'd167: return fma(RegM11, RegTi, RegA12, RegA11);
      9'd168: return move(RegKo2, RegK2);
      9'd169: return fma(RegM22, RegM22, KOne, RegQ22);
      9'd170: return fma(RegM12, RegM12, KOne, RegQ12);
      9'd171: return fma(RegM11, RegH, RegA13, RegM11);
      9'd172: return move(RegKo3, RegK3);
      9'd173: return fma(RegM11, RegM11, KOne, RegQ11);
      9'd174: return fma(RegArg, RegM11, KOne, RegRr);
      9'd175: return call(LabRcp);
      9'd176: return fma(RegK1, RegM11, RegRes, KZero);
      9'd177: return fma(RegK2, RegM12, RegRes, KZero);
      9'd178: return fma(RegK3, RegM13, RegRes, KZero);
      9'd179: return fnma(RegP11, RegK1, RegM11, RegM11);
      9'd180: return fnma(RegP12, RegK1, RegM12, RegM12);
      9'd181: return fnma(RegP13, RegK1, RegM13, RegM13);
      9'd182: return fnma(RegP22, RegK2, RegM12, RegM22);
      9'd183: return fnma(RegP23, RegK2, RegM13, RegM23);
      9'd184: return fnma(RegP33, RegK3, RegM13, RegM33);
      9'd185: return fms(RegT0, RegK1, KOne, RegKo1);
      9'd186: return fms(RegT1, RegK2, KOne, RegKo2);
      9'd187: return fms(RegT2, RegK3, KOne, RegKo3);
      9'd188: return fma(RegT3, RegK1, RegTol, KZero);
      9'd189: return fma(RegX, RegK2, RegTol, KZero);
      9'd190: return fma(RegB, RegK3, RegTol, KZero);
      9'd191: return control(UopFlagInit);
      9'd192: return compare(RegT0, RegT3);
      9'd193: return compare(RegT1, RegX);
      9'd194: return compare(RegT2, RegB);
      9'd195: return control(UopIter);
      9'd196: return branch(CondDone, 1'b1, LabKf3);
      9'd197: return branch(CondAlways, 1'b0, LabKfout);

      // Riccati recursion, two states
      9'd198: return move(RegKo1, RegK1);
      9'd199: return move(RegKo2, RegK2);
      9'd200: return fma(RegA11, RegTi, RegP12, RegP11);
      9'd201: return fma(RegA12, RegTi, RegP22, RegP12);
      9'd202: return fma(RegM22, RegP22, KOne, RegQ22);
      9'd203: return fma(RegM11, RegTi, RegA12, RegA11);
      9'd204: return fma(RegM12, RegA12, KOne, RegQ12);
      9'd205: return fma(RegM11, RegM11, KOne, RegQ11);
      9'd206: return fma(RegArg, RegM11, KOne, RegRr);
      9'd207: return call(LabRcp);
      9'd208: return fma(RegK1, RegM11, RegRes, KZero);
      9'd209: return fma(RegK2, RegM12, RegRes, KZero);
      9'd210: return fnma(RegP11, RegK1, RegM11, RegM11);
      9'd211: return fnma(RegP12, RegK1, RegM12, RegM12);
      9'd212: return fnma(RegP22, RegK2, RegM12, RegM22);
      9'd213: return fms(RegT0, RegK1, KOne, RegKo1);
      9'd214: return fms(RegT1, RegK2, KOne, RegKo2);
      9'd215: return fma(RegT3, RegK1, RegTol, KZero);
      9'd216: return fma(RegX, RegK2, RegTol, KZero);
      9'd217: return control(UopFlagInit);
      9'd218: return compare(RegT0, RegT3);
      9'd219: return compare(RegT1, RegX);
      9'd220: return control(UopIter);
      9'd221: return branch(CondDone, 1'b1, LabKf2);
      9'd222: return branch(CondAlways, 1'b0, LabKfout);

      // Riccati recursion, one state
      9'd223: return move(RegKo1, RegK1);
      9'd224: return fma(RegM11, RegP11, KOne, RegQ11);
      9'd225: return fma(RegArg, RegM11, KOne, RegRr);
      9'd226: return call(LabRcp);
      9'd227: return fma(RegK1, RegM11, RegRes, KZero);
      9'd228: return fnma(RegP11, RegK1, RegM11, RegM11);
      9'd229: return fms(RegT0, RegK1, KOne, RegKo1);
      9'd230: return fma(RegT3, RegK1, RegTol, KZero);
      9'd231: return control(UopFlagInit);
      9'd232: return compare(RegT0, RegT3);
      9'd233: return control(UopIter);
      9'd234: return branch(CondDone, 1'b1, LabKf1);

      // Kalman gains
      9'd235: return control(UopKfEnd);
      9'd236: return move(RegArg, RegTi);
      9'd237: return call(LabRcp);
      9'd238: return fma(RegT0, RegK1, RegRes, KZero);
      9'd239: return fma(RegT1, RegK2, KTs, KZero);
      9'd240: return fma(RegT2, RegK3, KTsSquared, KZero);
      9'd241: return fma(RegT0, RegT0, KTs, KZero);
      9'd242: return unit(UopToGain, SinkGf, RegT1, KZero);
      9'd243: return unit(UopToGain, SinkGr, RegT2, KZero);
      9'd244: return unit(UopToGain, SinkGc, RegT0, KZero);
      9'd245: return control(UopEmit);

      // No set
      9'd246: return control(UopEnd);

      // PIF gains of one loop
      9'd247: return fma(RegX, RegB, RegTi, KZero);
      9'd248: return move(RegArg, RegTi);
      9'd249: return unit(UopMax, RegX, RegX, KBntMin);
      9'd250: return call(LabRcp);
      9'd251: return unit(UopMin, RegX, RegX, KBntMax);
      9'd252: return unit(UopLog, RegD1, RegX, KZero);
      9'd253: return fma(RegA11, RegX, RegRes, KZero);
      9'd254: return unit(UopCorr, RegD2, RegD1, KZero);
      9'd255: return branch(CondAssist, 1'b0, LabPifnohz);
      9'd256: return unit(UopToHz, SinkBn, RegA11, KZero);
      9'd257: return fma(RegA12, RegA11, RegD2, KZero);
      9'd258: return branch(CondFormPll1, 1'b0, LabPll1);
      9'd259: return branch(CondFormPll2, 1'b0, LabPll2);
      9'd260: return branch(CondFormFll1, 1'b0, LabFll1);
      9'd261: return branch(CondFormFll2, 1'b0, LabFll2);
      9'd262: return fma(RegA13, RegA12, KInvPll3, KZero);
      9'd263: return fma(RegA22, RegA13, RegA13, KZero);
      9'd264: return fma(RegA23, RegA13, KGc3, KZero);
      9'd265: return fma(RegM11, RegA22, RegTi, KZero);
      9'd266: return fma(RegA22, RegA22, RegA13, KZero);
      9'd267: return unit(UopToGain, SinkGc, RegA23, KZero);
      9'd268: return fma(RegM11, RegM11, KGf3, KZero);
      9'd269: return fma(RegA22, RegA22, RegTi, KZero);
      9'd270: return unit(UopToGain, SinkGf, RegM11, KZero);
      9'd271: return fma(RegA22, RegA22, KTsSquared, KZero);
      9'd272: return unit(UopToGain, SinkGr, RegA22, KZero);
      9'd273: return ret();
      9'd274: return fma(RegA13, RegA12, KInvPll2, KZero);
      9'd275: return fma(RegA22, RegA13, RegA13, KZero);
      9'd276: return fma(RegA23, RegA13, KGc2, KZero);
      9'd277: return fma(RegA22, RegA22, RegTi, KZero);
      9'd278: return unit(UopToGain, SinkGc, RegA23, KZero);
      9'd279: return fma(RegA22, RegA22, KTs, KZero);
      9'd280: return unit(UopToGain, SinkGf, RegA22, KZero);
      9'd281: return ret();
      9'd282: return fma(RegA23, RegA12, KGc1, KZero);
      9'd283: return unit(UopToGain, SinkGc, RegA23, KZero);
      9'd284: return ret();
      9'd285: return fma(RegA13, RegA12, KInvPll2, KZero);
      9'd286: return fma(RegA22, RegA13, RegA13, KZero);
      9'd287: return fma(RegA23, RegA13, KHf2, KZero);
      9'd288: return fma(RegA22, RegA22, KHr2, KZero);
      9'd289: return unit(UopToGain, SinkHf, RegA23, KZero);
      9'd290: return unit(UopToGain, SinkHr, RegA22, KZero);
      9'd291: return ret();
      9'd292: return fma(RegA23, RegA12, KHf1, KZero);
      9'd293: return unit(UopToGain, SinkHf, RegA23, KZero);
      9'd294: return ret();

      // Reciprocal, one Newton step
      9'd295: return unit(UopRcpSeed, RegRes, RegArg, KZero);
      9'd296: return fnma(RegNw, RegArg, RegRes, KOne);
      9'd297: return fma(RegRes, RegRes, RegNw, RegRes);
      9'd298: return ret();

      // Square root through the reciprocal root
      9'd299: return unit(UopRsqSeed, RegSq, RegArg, KZero);
      9'd300: return fma(RegNw, RegSq, RegSq, KZero);
      9'd301: return fma(RegNw, RegArg, RegNw, KZero);
      9'd302: return fnma(RegNw, RegNw, KHalf, KOneHalf);
      9'd303: return fma(RegSq, RegSq, RegNw, KZero);
      9'd304: return fma(RegRes, RegArg, RegSq, KZero);
      9'd305: return ret();
      default: return control(UopEnd);
    endcase
  endfunction

endpackage
