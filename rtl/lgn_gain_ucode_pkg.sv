// Micro-program of the gain unit. Registers hold floats, operands from 64 up
// are constants, and every routine leaves its result where its callers read it.
package lgn_gain_ucode_pkg;

  import lgn_gain_pkg::*;
  import lgn_gain_table_pkg::*;

  localparam int unsigned ProgramLength = 872;
  localparam int unsigned PcW = 10;

  // Registers
  localparam logic [OperandW-1:0] RegL = 8'd0;
  localparam logic [OperandW-1:0] RegE = 8'd1;
  localparam logic [OperandW-1:0] RegLe = 8'd2;
  localparam logic [OperandW-1:0] RegQa = 8'd3;
  localparam logic [OperandW-1:0] RegTi = 8'd4;
  localparam logic [OperandW-1:0] RegB = 8'd5;
  localparam logic [OperandW-1:0] RegX = 8'd6;
  localparam logic [OperandW-1:0] RegP11 = 8'd7;
  localparam logic [OperandW-1:0] RegP12 = 8'd8;
  localparam logic [OperandW-1:0] RegP13 = 8'd9;
  localparam logic [OperandW-1:0] RegP22 = 8'd10;
  localparam logic [OperandW-1:0] RegP23 = 8'd11;
  localparam logic [OperandW-1:0] RegP33 = 8'd12;
  localparam logic [OperandW-1:0] RegQ11 = 8'd13;
  localparam logic [OperandW-1:0] RegQ12 = 8'd14;
  localparam logic [OperandW-1:0] RegQ13 = 8'd15;
  localparam logic [OperandW-1:0] RegQ22 = 8'd16;
  localparam logic [OperandW-1:0] RegQ23 = 8'd17;
  localparam logic [OperandW-1:0] RegQ33 = 8'd18;
  localparam logic [OperandW-1:0] RegRr = 8'd19;
  localparam logic [OperandW-1:0] RegK1 = 8'd20;
  localparam logic [OperandW-1:0] RegK2 = 8'd21;
  localparam logic [OperandW-1:0] RegK3 = 8'd22;
  localparam logic [OperandW-1:0] RegTol = 8'd24;
  localparam logic [OperandW-1:0] RegH = 8'd25;
  localparam logic [OperandW-1:0] RegRatio = 8'd49;

  // Doubling recursion: A, V and X, W and the next A, Y, Z and H X
  localparam logic [OperandW-1:0] RegSa11 = 8'd50;
  localparam logic [OperandW-1:0] RegSa12 = 8'd51;
  localparam logic [OperandW-1:0] RegSa13 = 8'd52;
  localparam logic [OperandW-1:0] RegSa21 = 8'd53;
  localparam logic [OperandW-1:0] RegSa22 = 8'd54;
  localparam logic [OperandW-1:0] RegSa23 = 8'd55;
  localparam logic [OperandW-1:0] RegSa31 = 8'd56;
  localparam logic [OperandW-1:0] RegSa32 = 8'd57;
  localparam logic [OperandW-1:0] RegSa33 = 8'd58;
  localparam logic [OperandW-1:0] RegSv11 = 8'd59;
  localparam logic [OperandW-1:0] RegSv12 = 8'd60;
  localparam logic [OperandW-1:0] RegSv13 = 8'd61;
  localparam logic [OperandW-1:0] RegSv21 = 8'd62;
  localparam logic [OperandW-1:0] RegSv22 = 8'd63;
  localparam logic [OperandW-1:0] RegSv23 = 8'd64;
  localparam logic [OperandW-1:0] RegSv31 = 8'd65;
  localparam logic [OperandW-1:0] RegSv32 = 8'd66;
  localparam logic [OperandW-1:0] RegSv33 = 8'd67;
  localparam logic [OperandW-1:0] RegSw11 = 8'd68;
  localparam logic [OperandW-1:0] RegSw12 = 8'd69;
  localparam logic [OperandW-1:0] RegSw13 = 8'd70;
  localparam logic [OperandW-1:0] RegSw21 = 8'd71;
  localparam logic [OperandW-1:0] RegSw22 = 8'd72;
  localparam logic [OperandW-1:0] RegSw23 = 8'd73;
  localparam logic [OperandW-1:0] RegSw31 = 8'd74;
  localparam logic [OperandW-1:0] RegSw32 = 8'd75;
  localparam logic [OperandW-1:0] RegSw33 = 8'd76;
  localparam logic [OperandW-1:0] RegSy11 = 8'd77;
  localparam logic [OperandW-1:0] RegSy12 = 8'd78;
  localparam logic [OperandW-1:0] RegSy13 = 8'd79;
  localparam logic [OperandW-1:0] RegSy22 = 8'd80;
  localparam logic [OperandW-1:0] RegSy23 = 8'd81;
  localparam logic [OperandW-1:0] RegSy33 = 8'd82;
  localparam logic [OperandW-1:0] RegSz11 = 8'd83;
  localparam logic [OperandW-1:0] RegSz12 = 8'd84;
  localparam logic [OperandW-1:0] RegSz13 = 8'd85;
  localparam logic [OperandW-1:0] RegSz21 = 8'd86;
  localparam logic [OperandW-1:0] RegSz22 = 8'd87;
  localparam logic [OperandW-1:0] RegSz23 = 8'd88;
  localparam logic [OperandW-1:0] RegSz31 = 8'd89;
  localparam logic [OperandW-1:0] RegSz32 = 8'd90;
  localparam logic [OperandW-1:0] RegSz33 = 8'd91;
  localparam logic [OperandW-1:0] RegT0 = 8'd26;
  localparam logic [OperandW-1:0] RegT1 = 8'd27;
  localparam logic [OperandW-1:0] RegT2 = 8'd28;
  localparam logic [OperandW-1:0] RegT3 = 8'd29;
  localparam logic [OperandW-1:0] RegArg = 8'd30;
  localparam logic [OperandW-1:0] RegRes = 8'd31;
  localparam logic [OperandW-1:0] RegTsq = 8'd32;
  localparam logic [OperandW-1:0] RegA11 = 8'd33;
  localparam logic [OperandW-1:0] RegA12 = 8'd34;
  localparam logic [OperandW-1:0] RegA13 = 8'd35;
  localparam logic [OperandW-1:0] RegA22 = 8'd36;
  localparam logic [OperandW-1:0] RegA23 = 8'd37;
  localparam logic [OperandW-1:0] RegM11 = 8'd38;
  localparam logic [OperandW-1:0] RegD1 = 8'd44;
  localparam logic [OperandW-1:0] RegD2 = 8'd45;
  localparam logic [OperandW-1:0] RegSq = 8'd46;
  localparam logic [OperandW-1:0] RegNw = 8'd47;
  localparam logic [OperandW-1:0] RegKo1 = 8'd44;
  localparam logic [OperandW-1:0] RegKo2 = 8'd45;
  localparam logic [OperandW-1:0] RegKo3 = 8'd46;
  localparam logic [OperandW-1:0] RegSettle = 8'd92;
  localparam logic [OperandW-1:0] RegU = 8'd93;

  // Hold and FLL tests
  localparam logic [OperandW-1:0] RegC = 8'd94;
  localparam logic [OperandW-1:0] RegInvC = 8'd95;
  localparam logic [OperandW-1:0] RegJw = 8'd96;
  localparam logic [OperandW-1:0] RegLim = 8'd97;
  localparam logic [OperandW-1:0] RegO1 = 8'd98;
  localparam logic [OperandW-1:0] RegO3 = 8'd99;
  localparam logic [OperandW-1:0] RegS3 = 8'd100;
  localparam logic [OperandW-1:0] RegAt = 8'd101;
  localparam logic [OperandW-1:0] RegCt = 8'd102;
  localparam logic [OperandW-1:0] RegFl = 8'd103;
  localparam logic [OperandW-1:0] RegBn = 8'd104;
  localparam logic [OperandW-1:0] RegBu = 8'd105;
  localparam logic [OperandW-1:0] RegLow = 8'd106;
  localparam logic [OperandW-1:0] RegEu2 = 8'd107;
  localparam logic [OperandW-1:0] RegEu3 = 8'd108;
  localparam logic [OperandW-1:0] RegEe = 8'd109;
  localparam logic [OperandW-1:0] RegEo = 8'd110;
  localparam logic [OperandW-1:0] RegEd = 8'd111;
  localparam logic [OperandW-1:0] RegEd2 = 8'd112;
  localparam logic [OperandW-1:0] RegTh = 8'd113;
  localparam logic [OperandW-1:0] RegFa = 8'd114;
  localparam logic [OperandW-1:0] RegFs = 8'd115;
  localparam logic [OperandW-1:0] RegFmin = 8'd116;
  localparam logic [OperandW-1:0] RegFlim = 8'd117;
  localparam logic [OperandW-1:0] RegEp = 8'd118;
  localparam logic [OperandW-1:0] RegHalf = 8'd119;

  // Half search, in entries that only the Kalman recursion uses otherwise
  localparam logic [OperandW-1:0] RegNeed = 8'd7;
  localparam logic [OperandW-1:0] RegInvThLong = 8'd8;

  // Second candidate of the entry search
  localparam logic [OperandW-1:0] RegBn2 = 8'd23;
  localparam logic [OperandW-1:0] RegBu2 = 8'd39;
  localparam logic [OperandW-1:0] RegEu2b = 8'd40;
  localparam logic [OperandW-1:0] RegEu3b = 8'd41;
  localparam logic [OperandW-1:0] RegEeb = 8'd42;
  localparam logic [OperandW-1:0] RegEob = 8'd43;
  localparam logic [OperandW-1:0] RegEdb = 8'd48;
  localparam logic [OperandW-1:0] RegEd2b = 8'd120;
  localparam logic [OperandW-1:0] RegEpb = 8'd121;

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
  localparam logic [OperandW-1:0] KFourPiSquared = OperandW'(ConstBase + ConstFourPiSquared);
  localparam logic [OperandW-1:0] KInvFourPiSquared = OperandW'(ConstBase + ConstInvFourPiSquared);
  localparam logic [OperandW-1:0] KSixth = OperandW'(ConstBase + ConstSixth);
  localparam logic [OperandW-1:0] KThird = OperandW'(ConstBase + ConstThird);
  localparam logic [OperandW-1:0] KEighth = OperandW'(ConstBase + ConstEighth);
  localparam logic [OperandW-1:0] KTwentieth = OperandW'(ConstBase + ConstTwentieth);
  localparam logic [OperandW-1:0] KSettle1 = OperandW'(ConstBase + ConstSettle1);
  localparam logic [OperandW-1:0] KSettle2 = OperandW'(ConstBase + ConstSettle2);
  localparam logic [OperandW-1:0] KSettle3 = OperandW'(ConstBase + ConstSettle3);
  localparam logic [OperandW-1:0] KFifteen = OperandW'(ConstBase + ConstFifteen);
  localparam logic [OperandW-1:0] KRadSquared = OperandW'(ConstBase + ConstRadSquared);
  localparam logic [OperandW-1:0] KOscK2 = OperandW'(ConstBase + ConstOscK2);
  localparam logic [OperandW-1:0] KOscK3 = OperandW'(ConstBase + ConstOscK3);
  localparam logic [OperandW-1:0] KTwoPiSquaredThird = OperandW'(ConstBase + ConstTwoPiSquaredThird);
  localparam logic [OperandW-1:0] KStress2 = OperandW'(ConstBase + ConstStress2);
  localparam logic [OperandW-1:0] KStress3 = OperandW'(ConstBase + ConstStress3);
  localparam logic [OperandW-1:0] KBnStep = OperandW'(ConstBase + ConstBnStep);
  localparam logic [OperandW-1:0] KBnStepInv = OperandW'(ConstBase + ConstBnStepInv);
  localparam logic [OperandW-1:0] KEntrySpan = OperandW'(ConstBase + ConstEntrySpan);
  localparam logic [OperandW-1:0] KFllStep = OperandW'(ConstBase + ConstFllStep);
  localparam logic [OperandW-1:0] KTwelfth = OperandW'(ConstBase + ConstTwelfth);
  localparam logic [OperandW-1:0] KFllStress = OperandW'(ConstBase + ConstFllStress);
  localparam logic [OperandW-1:0] KPll3 = OperandW'(ConstBase + ConstPll3);
  localparam logic [OperandW-1:0] KPll2 = OperandW'(ConstBase + ConstPll2);

  // Entry points
  localparam logic [PcW-1:0] LabEntry = 10'd0;
  localparam logic [PcW-1:0] LabQaLog = 10'd26;
  localparam logic [PcW-1:0] LabEmit = 10'd64;
  localparam logic [PcW-1:0] LabPullin = 10'd66;
  localparam logic [PcW-1:0] LabFallback = 10'd68;
  localparam logic [PcW-1:0] LabHalfSearch = 10'd69;
  localparam logic [PcW-1:0] LabFallbackHalf = 10'd83;
  localparam logic [PcW-1:0] LabAlpha = 10'd98;
  localparam logic [PcW-1:0] LabKalman = 10'd157;
  localparam logic [PcW-1:0] LabSda1 = 10'd203;
  localparam logic [PcW-1:0] LabSda2 = 10'd206;
  localparam logic [PcW-1:0] LabSda = 10'd212;
  localparam logic [PcW-1:0] LabKalmanBn2 = 10'd490;
  localparam logic [PcW-1:0] LabKalmanBn3 = 10'd496;
  localparam logic [PcW-1:0] LabKalmanHold = 10'd501;
  localparam logic [PcW-1:0] LabAssist = 10'd504;
  localparam logic [PcW-1:0] LabAdaptAssist = 10'd506;
  localparam logic [PcW-1:0] LabOptAssist = 10'd510;
  localparam logic [PcW-1:0] LabAssistbw = 10'd513;
  localparam logic [PcW-1:0] LabAssistPif = 10'd522;
  localparam logic [PcW-1:0] LabNoset = 10'd524;
  localparam logic [PcW-1:0] LabPif = 10'd525;
  localparam logic [PcW-1:0] LabPifnohz = 10'd535;
  localparam logic [PcW-1:0] LabPll2 = 10'd557;
  localparam logic [PcW-1:0] LabPll1 = 10'd567;
  localparam logic [PcW-1:0] LabFll2 = 10'd572;
  localparam logic [PcW-1:0] LabFll2Ret = 10'd583;
  localparam logic [PcW-1:0] LabFll1 = 10'd584;
  localparam logic [PcW-1:0] LabFll1Ret = 10'd590;
  localparam logic [PcW-1:0] LabRatio = 10'd591;
  localparam logic [PcW-1:0] LabRatioEnd = 10'd598;
  localparam logic [PcW-1:0] LabRcp = 10'd599;
  localparam logic [PcW-1:0] LabSqrt = 10'd603;
  localparam logic [PcW-1:0] LabHoldInit = 10'd610;
  localparam logic [PcW-1:0] LabHoldOrder = 10'd619;
  localparam logic [PcW-1:0] LabHoldOrder3 = 10'd626;
  localparam logic [PcW-1:0] LabHoldOrderEnd = 10'd628;
  localparam logic [PcW-1:0] LabHoldT = 10'd633;
  localparam logic [PcW-1:0] LabHoldBn = 10'd644;
  localparam logic [PcW-1:0] LabHoldOne = 10'd657;
  localparam logic [PcW-1:0] LabHoldOneEnd = 10'd665;
  localparam logic [PcW-1:0] LabSearch = 10'd666;
  localparam logic [PcW-1:0] LabSearchT = 10'd674;
  localparam logic [PcW-1:0] LabSearchBn = 10'd691;
  localparam logic [PcW-1:0] LabSearchNext = 10'd727;
  localparam logic [PcW-1:0] LabSearchFound = 10'd733;
  localparam logic [PcW-1:0] LabEntrySet = 10'd737;
  localparam logic [PcW-1:0] LabSearchFail = 10'd744;
  localparam logic [PcW-1:0] LabFallbackOnly = 10'd748;
  localparam logic [PcW-1:0] LabFllSet = 10'd752;
  localparam logic [PcW-1:0] LabFllGains = 10'd757;
  localparam logic [PcW-1:0] LabNoLoop = 10'd759;
  localparam logic [PcW-1:0] LabForceAssist = 10'd762;
  localparam logic [PcW-1:0] LabNoAssist = 10'd770;
  localparam logic [PcW-1:0] LabFllRule = 10'd772;
  localparam logic [PcW-1:0] LabAssistRule = 10'd776;
  localparam logic [PcW-1:0] LabFllWidest = 10'd779;
  localparam logic [PcW-1:0] LabFllHalf = 10'd783;
  localparam logic [PcW-1:0] LabForceRule = 10'd852;
  localparam logic [PcW-1:0] LabFllLoop = 10'd798;
  localparam logic [PcW-1:0] LabFllZero = 10'd817;
  localparam logic [PcW-1:0] LabFllEnd = 10'd818;
  localparam logic [PcW-1:0] LabFallbackTest = 10'd819;
  localparam logic [PcW-1:0] LabHalfPullin = 10'd829;
  localparam logic [PcW-1:0] LabHalfCheck = 10'd830;
  localparam logic [PcW-1:0] LabHalfNext = 10'd836;
  localparam logic [PcW-1:0] LabSearchFound2 = 10'd840;
  localparam logic [PcW-1:0] LabHalfT = 10'd842;
  localparam logic [PcW-1:0] LabPullinRule = 10'd863;
  localparam logic [PcW-1:0] LabFllLong = 10'd866;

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
    u.imm = ImmW'(param);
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

  function automatic uop_t form(logic [ImmW-1:0] select);
    uop_t u;
    u = control(UopForm);
    u.imm = select;
    return u;
  endfunction

  function automatic uop_t hold(logic ok);
    uop_t u;
    u = control(UopHold);
    u.imm = ImmW'(ok);
    return u;
  endfunction

  function automatic uop_t mode(logic [ImmW-1:0] select);
    uop_t u;
    u = control(UopMode);
    u.imm = select;
    return u;
  endfunction

  function automatic uop_t ucode(logic [PcW-1:0] pc);
    case (pc)
      // Common part and q_a level
      10'd0: return branch(CondQuiet, 1'b0, LabNoset);
      10'd1: return branch(CondLost, 1'b0, LabEmit);
      10'd2: return load(RegT0, ParCn0);
      10'd3: return load(RegE, ParEpochMs);
      10'd4: return fma(RegL, RegT0, KLog10Per160, KZero);
      10'd5: return fma(RegE, RegE, KMilli, KZero);
      10'd6: return unit(UopLog, RegLe, RegE, KZero);
      10'd7: return move(RegRatio, KTwo);
      10'd8: return move(RegSettle, KZero);
      10'd9: return call(LabHoldInit);
      10'd10: return branch(CondPullIn, 1'b0, LabSearch);
      10'd11: return load(RegT0, ParJerk);
      10'd12: return load(RegT1, ParK);
      10'd13: return load(RegT2, ParTPrev);
      10'd14: return load(RegT3, ParFloor);
      10'd15: return unit(UopMax, RegT1, RegT1, KHalf);
      10'd16: return unit(UopMin, RegT1, RegT1, KOne);
      10'd17: return fma(RegT2, RegT2, RegE, KZero);
      10'd18: return fma(RegT0, RegT0, RegT1, KZero);
      10'd19: return unit(UopMax, RegT3, RegT3, KFloorMin);
      10'd20: return fma(RegT0, RegT0, RegT0, KZero);
      10'd21: return fma(RegQa, RegT0, RegT2, KZero);
      10'd22: return unit(UopMax, RegQa, RegQa, RegT3);
      // Start-up and re-entry sets take at least GAIN_ENTRY_QA
      10'd23: return branch(CondStartMode, 1'b1, LabQaLog);
      10'd24: return load(RegT3, ParEntryQa);
      10'd25: return unit(UopMax, RegQa, RegQa, RegT3);
      10'd26: return unit(UopLog, RegT0, RegQa, KZero);
      10'd27: return unit(UopToReal, SinkQa, RegQa, KZero);
      10'd28: return unit(UopToLog, SinkLevel, RegT0, KZero);
      10'd29: return control(UopLevel);
      10'd30: return branch(CondSameLevel, 1'b0, LabNoset);
      10'd31: return branch(CondFallback, 1'b0, LabSearch);
      // Start-up and re-entry sets come from the entry search
      10'd32: return branch(CondStartMode, 1'b0, LabSearch);

      // Adaptive set
      10'd33: return load(RegT0, ParB1);
      10'd34: return load(RegT1, ParMu1);
      10'd35: return unit(UopLog, RegT0, RegT0, KZero);
      10'd36: return fnma(RegT0, RegT1, RegL, RegT0);
      10'd37: return fms(RegT0, RegT0, KOne, RegLe);
      10'd38: return unit(UopExp, RegT0, RegT0, KZero);
      10'd39: return unit(UopToInt, SinkTreq, RegT0, KZero);
      10'd40: return control(UopQuant);
      10'd41: return load(RegT1, ParTNew);
      10'd42: return fma(RegTi, RegT1, RegE, KZero);
      // An interval below the floor of c Ti fails the hold test at every bandwidth, so the
      // solve goes to the entry search without forming the adaptive loop
      10'd43: return call(LabHoldOrder);
      10'd44: return call(LabHoldT);
      10'd45: return branch(CondFlag, 1'b1, LabSearch);
      10'd46: return branch(CondKalman, 1'b0, LabKalman);
      10'd47: return load(RegT0, ParB2);
      10'd48: return load(RegT1, ParE2);
      10'd49: return unit(UopLog, RegT0, RegT0, KZero);
      10'd50: return fma(RegT0, RegT1, RegL, RegT0);
      10'd51: return unit(UopExp, RegB, RegT0, KZero);
      // Hold test of the adaptive set at its clamped bandwidth
      10'd52: return fma(RegT0, RegB, RegTi, KZero);
      10'd53: return move(RegArg, RegTi);
      10'd54: return unit(UopMax, RegT0, RegT0, KBntMin);
      10'd55: return call(LabRcp);
      10'd56: return unit(UopMin, RegT0, RegT0, KBntMax);
      10'd57: return fma(RegB, RegT0, RegRes, KZero);
      10'd58: return call(LabHoldOne);
      10'd59: return branch(CondFlag, 1'b1, LabSearch);
      10'd60: return hold(1'b1);
      10'd61: return form(FormFromStates);
      10'd62: return call(LabPif);
      10'd63: return branch(CondAlways, 1'b0, LabAssist);

      // Send the set
      10'd64: return unit(UopToHz, SinkSettle, RegSettle, KZero);
      10'd65: return control(UopEmit);

      // Pull-in and fallback sets. The FLL halves run from GAIN_FALLBACK_MIN up by factors
      // of two to the first that keeps the bandwidth it needs after the FLL test, and end at
      // GAIN_FALLBACK_HALF. The C/N0 is zero until the first status word, so a pull-in set
      // there takes half an epoch without the search. An absent signal still searches, and
      // the set it gives runs no loop.
      10'd66: return load(RegHalf, ParPullInHalf);
      10'd67: return branch(CondAlways, 1'b0, LabHalfSearch);
      10'd68: return load(RegHalf, ParFallbackHalf);
      10'd69: return load(RegT0, ParFallbackMin);
      10'd70: return branch(CondNoCn0, 1'b0, LabFallbackHalf);
      10'd71: return control(UopFlagSet);
      10'd72: return compare(RegHalf, RegT0);
      10'd73: return branch(CondFlag, 1'b0, LabFallbackHalf);
      10'd74: return move(RegHalf, RegT0);
      10'd75: return branch(CondPullIn, 1'b0, LabFallbackHalf);

      // Spacing of the GAIN_FALLBACK_HALF set, whose FLL limit the shorter fallback halves
      // take. LabRatio writes the ratio only for halves split by bit, so the default of two
      // is put back before the search.
      10'd76: return load(RegT0, ParFallbackHalf);
      10'd77: return call(LabHalfT);
      10'd78: return call(LabRatio);
      10'd79: return move(RegArg, RegTi);
      10'd80: return call(LabRcp);
      10'd81: return fma(RegInvThLong, RegRatio, RegRes, KZero);
      10'd82: return move(RegRatio, KTwo);

      // T, spacing and rule bandwidth of one half
      10'd83: return move(RegT0, RegHalf);
      10'd84: return call(LabHalfT);
      10'd85: return call(LabRatio);
      10'd86: return branch(CondPullIn, 1'b0, LabPullinRule);
      10'd87: return move(RegArg, RegRatio);
      10'd88: return call(LabRcp);
      10'd89: return fma(RegTh, RegTi, RegRes, KZero);
      10'd90: return branch(CondFallbackFll1, 1'b0, LabAlpha);
      10'd91: return load(RegT0, ParB3);
      10'd92: return load(RegT1, ParE3);
      10'd93: return unit(UopLog, RegT0, RegT0, KZero);
      10'd94: return fma(RegT0, RegT1, RegL, RegT0);
      10'd95: return unit(UopExp, RegB, RegT0, KZero);
      10'd96: return form(10'(FormFll2));
      10'd97: return branch(CondAlways, 1'b0, LabFallbackTest);

      // One-state FLL bandwidth, Ferrari's root of the quartic in x = alpha - 1. The
      // resolvent's cube root is taken through log2 and exp2 and refined by one Newton step,
      // and alpha is written without differences so it keeps its precision for small b.
      10'd98: return unit(UopExp, RegT0, RegL, KZero);
      10'd99: return fma(RegT1, RegTi, KHalf, KZero);
      10'd100: return fma(RegArg, RegT1, RegT0, KZero);
      10'd101: return fma(RegT2, RegT1, RegT1, KZero);
      10'd102: return call(LabRcp);
      10'd103: return fma(RegT3, RegRes, KHalf, KOne);
      10'd104: return fma(RegArg, RegT2, KFourPiSquared, KZero);
      10'd105: return fma(RegT3, RegT3, RegRes, KZero);
      10'd106: return call(LabRcp);
      10'd107: return fma(RegT3, RegT3, RegRes, KZero);
      10'd108: return load(RegT0, ParWaveInv2);
      10'd109: return fma(RegT1, RegTi, RegTi, KZero);
      10'd110: return move(RegArg, RegT3);
      10'd111: return fma(RegT0, RegT0, RegQa, KZero);
      10'd112: return fma(RegT1, RegT1, RegTi, KZero);
      10'd113: return call(LabRcp);
      10'd114: return fma(RegT0, RegT0, RegT1, KZero);
      10'd115: return fma(RegT0, RegT0, RegRes, KZero);
      // u = cbrt(b^2 + 16 b)
      10'd116: return fma(RegT1, RegT0, KSixteen, KZero);
      10'd117: return fma(RegT1, RegT0, RegT0, RegT1);
      10'd118: return unit(UopLog, RegT2, RegT1, KZero);
      10'd119: return fma(RegT2, RegT2, KThird, KZero);
      10'd120: return unit(UopExp, RegU, RegT2, KZero);
      10'd121: return move(RegArg, RegU);
      10'd122: return call(LabRcp);
      10'd123: return fma(RegT2, RegT1, RegRes, KZero);
      10'd124: return fma(RegT2, RegT2, RegRes, KZero);
      10'd125: return fma(RegT2, RegU, KTwo, RegT2);
      10'd126: return fma(RegU, RegT2, KThird, KZero);
      // s = sqrt(4 + u) and r = sqrt(8 - u + (2 b + 16) / s)
      10'd127: return fma(RegArg, RegU, KOne, KFour);
      10'd128: return call(LabSqrt);
      10'd129: return move(RegA12, RegRes);
      10'd130: return move(RegArg, RegRes);
      10'd131: return call(LabRcp);
      10'd132: return fma(RegT2, RegT0, KTwo, KSixteen);
      10'd133: return fma(RegT2, RegT2, RegRes, KEight);
      10'd134: return fnma(RegT2, RegU, KOne, RegT2);
      10'd135: return fma(RegA22, RegU, RegA12, RegT0);
      10'd136: return unit(UopMax, RegArg, RegT2, KZero);
      10'd137: return call(LabSqrt);
      // alpha = (2 u + (4 u^2 + 16 b) / (u s + b)) / (s (2 + s + r))
      10'd138: return fma(RegA13, RegA12, KOne, KTwo);
      10'd139: return fma(RegA13, RegRes, KOne, RegA13);
      10'd140: return fma(RegA13, RegA13, RegA12, KZero);
      10'd141: return move(RegArg, RegA22);
      10'd142: return call(LabRcp);
      10'd143: return fma(RegA23, RegU, RegU, KZero);
      10'd144: return fma(RegT3, RegT0, KFour, RegA23);
      10'd145: return fma(RegT3, RegT3, KFour, KZero);
      10'd146: return fma(RegT3, RegT3, RegRes, KZero);
      10'd147: return fma(RegT3, RegU, KTwo, RegT3);
      10'd148: return move(RegArg, RegA13);
      10'd149: return call(LabRcp);
      10'd150: return fma(RegT3, RegT3, RegRes, KZero);
      10'd151: return move(RegArg, RegTi);
      10'd152: return call(LabRcp);
      10'd153: return fma(RegT3, RegT3, RegRes, KZero);
      10'd154: return fma(RegB, RegT3, KQuarter, KZero);
      10'd155: return form(10'(FormFll1));
      10'd156: return branch(CondAlways, 1'b0, LabFallbackTest);

      // Kalman noise terms
      10'd157: return load(RegT0, ParWaveInv2);
      10'd158: return load(RegTol, ParTol);
      10'd159: return fma(RegTsq, RegTi, RegTi, KZero);
      10'd160: return unit(UopExp, RegT1, RegL, KZero);
      10'd161: return fma(RegT0, RegT0, RegQa, KZero);
      10'd162: return fma(RegH, RegTsq, KHalf, KZero);
      10'd163: return fma(RegT2, RegTsq, RegTi, KZero);
      10'd164: return fma(RegArg, RegTi, RegT1, KZero);
      10'd165: return fma(RegT3, RegTsq, RegTsq, KZero);
      10'd166: return fma(RegQ33, RegT0, RegTi, KZero);
      10'd167: return fma(RegArg, RegArg, KTwo, KZero);
      10'd168: return fma(RegQ23, RegT0, RegH, KZero);
      10'd169: return fma(RegT2, RegT2, RegT0, KZero);
      10'd170: return fma(RegT3, RegT3, RegT0, KZero);
      10'd171: return call(LabRcp);
      10'd172: return fma(RegQ13, RegT2, KSixth, KZero);
      10'd173: return fma(RegQ22, RegT2, KThird, KZero);
      10'd174: return fma(RegQ12, RegT3, KEighth, KZero);
      10'd175: return fma(RegT3, RegT3, RegTi, KZero);
      10'd176: return fma(RegRr, RegRes, KOne, KOne);
      10'd177: return fma(RegQ11, RegT3, KTwentieth, KZero);
      10'd178: return fma(RegRr, RegRr, RegRes, KZero);
      10'd179: return move(RegK1, KZero);
      10'd180: return move(RegK2, KZero);
      10'd181: return move(RegK3, KZero);
      10'd182: return fma(RegRr, RegRr, KInvFourPiSquared, KZero);
      10'd183: return move(RegArg, RegRr);
      10'd184: return call(LabRcp);
      10'd185: return move(RegSa11, KOne);
      10'd186: return move(RegSa12, KZero);
      10'd187: return move(RegSa13, KZero);
      10'd188: return move(RegSa21, RegTi);
      10'd189: return move(RegSa22, KOne);
      10'd190: return move(RegSa23, KZero);
      10'd191: return move(RegSa31, RegH);
      10'd192: return move(RegSa32, RegTi);
      10'd193: return move(RegSa33, KOne);
      10'd194: return move(RegP11, RegRes);
      10'd195: return move(RegP12, KZero);
      10'd196: return move(RegP13, KZero);
      10'd197: return move(RegP22, KZero);
      10'd198: return move(RegP23, KZero);
      10'd199: return move(RegP33, KZero);
      10'd200: return branch(CondStates1, 1'b0, LabSda1);
      10'd201: return branch(CondStates2, 1'b0, LabSda2);
      10'd202: return branch(CondAlways, 1'b0, LabSda);
      10'd203: return move(RegSa21, KZero);
      10'd204: return move(RegQ12, KZero);
      10'd205: return move(RegQ22, KZero);
      10'd206: return move(RegSa31, KZero);
      10'd207: return move(RegSa32, KZero);
      10'd208: return move(RegQ13, KZero);
      10'd209: return move(RegQ23, KZero);
      10'd210: return move(RegQ33, KZero);
      10'd211: return branch(CondAlways, 1'b0, LabSda);
      // Doubling recursion. Each step doubles the span that the
      // covariance has seen, so the gain settles in about a dozen steps.
      10'd212: return fma(RegSv11, RegP11, RegQ11, KOne);
      10'd213: return fma(RegSv12, RegP11, RegQ12, KZero);
      10'd214: return fma(RegSv13, RegP11, RegQ13, KZero);
      10'd215: return fma(RegSv21, RegP12, RegQ11, KZero);
      10'd216: return fma(RegSv22, RegP12, RegQ12, KOne);
      10'd217: return fma(RegSv23, RegP12, RegQ13, KZero);
      10'd218: return fma(RegSv31, RegP13, RegQ11, KZero);
      10'd219: return fma(RegSv32, RegP13, RegQ12, KZero);
      10'd220: return fma(RegSv33, RegP13, RegQ13, KOne);
      10'd221: return fma(RegSv11, RegP12, RegQ12, RegSv11);
      10'd222: return fma(RegSv12, RegP12, RegQ22, RegSv12);
      10'd223: return fma(RegSv13, RegP12, RegQ23, RegSv13);
      10'd224: return fma(RegSv21, RegP22, RegQ12, RegSv21);
      10'd225: return fma(RegSv22, RegP22, RegQ22, RegSv22);
      10'd226: return fma(RegSv23, RegP22, RegQ23, RegSv23);
      10'd227: return fma(RegSv31, RegP23, RegQ12, RegSv31);
      10'd228: return fma(RegSv32, RegP23, RegQ22, RegSv32);
      10'd229: return fma(RegSv33, RegP23, RegQ23, RegSv33);
      10'd230: return fma(RegSv11, RegP13, RegQ13, RegSv11);
      10'd231: return fma(RegSv12, RegP13, RegQ23, RegSv12);
      10'd232: return fma(RegSv13, RegP13, RegQ33, RegSv13);
      10'd233: return fma(RegSv21, RegP23, RegQ13, RegSv21);
      10'd234: return fma(RegSv22, RegP23, RegQ23, RegSv22);
      10'd235: return fma(RegSv23, RegP23, RegQ33, RegSv23);
      10'd236: return fma(RegSv31, RegP33, RegQ13, RegSv31);
      10'd237: return fma(RegSv32, RegP33, RegQ23, RegSv32);
      10'd238: return fma(RegSv33, RegP33, RegQ33, RegSv33);
      10'd239: return fma(RegSw11, RegSv22, RegSv33, KZero);
      10'd240: return fma(RegSw12, RegSv13, RegSv32, KZero);
      10'd241: return fma(RegSw13, RegSv12, RegSv23, KZero);
      10'd242: return fma(RegSw21, RegSv23, RegSv31, KZero);
      10'd243: return fma(RegSw22, RegSv11, RegSv33, KZero);
      10'd244: return fma(RegSw23, RegSv13, RegSv21, KZero);
      10'd245: return fma(RegSw31, RegSv21, RegSv32, KZero);
      10'd246: return fma(RegSw32, RegSv12, RegSv31, KZero);
      10'd247: return fma(RegSw33, RegSv11, RegSv22, KZero);
      10'd248: return fnma(RegSw11, RegSv23, RegSv32, RegSw11);
      10'd249: return fnma(RegSw12, RegSv12, RegSv33, RegSw12);
      10'd250: return fnma(RegSw13, RegSv13, RegSv22, RegSw13);
      10'd251: return fnma(RegSw21, RegSv21, RegSv33, RegSw21);
      10'd252: return fnma(RegSw22, RegSv13, RegSv31, RegSw22);
      10'd253: return fnma(RegSw23, RegSv11, RegSv23, RegSw23);
      10'd254: return fnma(RegSw31, RegSv22, RegSv31, RegSw31);
      10'd255: return fnma(RegSw32, RegSv11, RegSv32, RegSw32);
      10'd256: return fnma(RegSw33, RegSv12, RegSv21, RegSw33);
      10'd257: return fma(RegArg, RegSv11, RegSw11, KZero);
      10'd258: return fma(RegArg, RegSv12, RegSw21, RegArg);
      10'd259: return fma(RegArg, RegSv13, RegSw31, RegArg);
      10'd260: return unit(UopRcpSeed, RegRes, RegArg, KZero);
      10'd261: return fnma(RegNw, RegArg, RegRes, KOne);
      10'd262: return fma(RegRes, RegRes, RegNw, RegRes);
      10'd263: return fma(RegSw11, RegSw11, RegRes, KZero);
      10'd264: return fma(RegSw12, RegSw12, RegRes, KZero);
      10'd265: return fma(RegSw13, RegSw13, RegRes, KZero);
      10'd266: return fma(RegSw21, RegSw21, RegRes, KZero);
      10'd267: return fma(RegSw22, RegSw22, RegRes, KZero);
      10'd268: return fma(RegSw23, RegSw23, RegRes, KZero);
      10'd269: return fma(RegSw31, RegSw31, RegRes, KZero);
      10'd270: return fma(RegSw32, RegSw32, RegRes, KZero);
      10'd271: return fma(RegSw33, RegSw33, RegRes, KZero);
      10'd272: return fma(RegSv11, RegSw11, RegSa11, KZero);
      10'd273: return fma(RegSv12, RegSw11, RegSa12, KZero);
      10'd274: return fma(RegSv13, RegSw11, RegSa13, KZero);
      10'd275: return fma(RegSv21, RegSw21, RegSa11, KZero);
      10'd276: return fma(RegSv22, RegSw21, RegSa12, KZero);
      10'd277: return fma(RegSv23, RegSw21, RegSa13, KZero);
      10'd278: return fma(RegSv31, RegSw31, RegSa11, KZero);
      10'd279: return fma(RegSv32, RegSw31, RegSa12, KZero);
      10'd280: return fma(RegSv33, RegSw31, RegSa13, KZero);
      10'd281: return fma(RegSv11, RegSw12, RegSa21, RegSv11);
      10'd282: return fma(RegSv12, RegSw12, RegSa22, RegSv12);
      10'd283: return fma(RegSv13, RegSw12, RegSa23, RegSv13);
      10'd284: return fma(RegSv21, RegSw22, RegSa21, RegSv21);
      10'd285: return fma(RegSv22, RegSw22, RegSa22, RegSv22);
      10'd286: return fma(RegSv23, RegSw22, RegSa23, RegSv23);
      10'd287: return fma(RegSv31, RegSw32, RegSa21, RegSv31);
      10'd288: return fma(RegSv32, RegSw32, RegSa22, RegSv32);
      10'd289: return fma(RegSv33, RegSw32, RegSa23, RegSv33);
      10'd290: return fma(RegSv11, RegSw13, RegSa31, RegSv11);
      10'd291: return fma(RegSv12, RegSw13, RegSa32, RegSv12);
      10'd292: return fma(RegSv13, RegSw13, RegSa33, RegSv13);
      10'd293: return fma(RegSv21, RegSw23, RegSa31, RegSv21);
      10'd294: return fma(RegSv22, RegSw23, RegSa32, RegSv22);
      10'd295: return fma(RegSv23, RegSw23, RegSa33, RegSv23);
      10'd296: return fma(RegSv31, RegSw33, RegSa31, RegSv31);
      10'd297: return fma(RegSv32, RegSw33, RegSa32, RegSv32);
      10'd298: return fma(RegSv33, RegSw33, RegSa33, RegSv33);
      10'd299: return fma(RegSy11, RegSw11, RegP11, KZero);
      10'd300: return fma(RegSy12, RegSw11, RegP12, KZero);
      10'd301: return fma(RegSy13, RegSw11, RegP13, KZero);
      10'd302: return fma(RegSy22, RegSw21, RegP12, KZero);
      10'd303: return fma(RegSy23, RegSw21, RegP13, KZero);
      10'd304: return fma(RegSy33, RegSw31, RegP13, KZero);
      10'd305: return fma(RegSy11, RegSw12, RegP12, RegSy11);
      10'd306: return fma(RegSy12, RegSw12, RegP22, RegSy12);
      10'd307: return fma(RegSy13, RegSw12, RegP23, RegSy13);
      10'd308: return fma(RegSy22, RegSw22, RegP22, RegSy22);
      10'd309: return fma(RegSy23, RegSw22, RegP23, RegSy23);
      10'd310: return fma(RegSy33, RegSw32, RegP23, RegSy33);
      10'd311: return fma(RegSy11, RegSw13, RegP13, RegSy11);
      10'd312: return fma(RegSy12, RegSw13, RegP23, RegSy12);
      10'd313: return fma(RegSy13, RegSw13, RegP33, RegSy13);
      10'd314: return fma(RegSy22, RegSw23, RegP23, RegSy22);
      10'd315: return fma(RegSy23, RegSw23, RegP33, RegSy23);
      10'd316: return fma(RegSy33, RegSw33, RegP33, RegSy33);
      10'd317: return fma(RegSw11, RegSa11, RegSv11, KZero);
      10'd318: return fma(RegSw12, RegSa11, RegSv12, KZero);
      10'd319: return fma(RegSw13, RegSa11, RegSv13, KZero);
      10'd320: return fma(RegSw21, RegSa21, RegSv11, KZero);
      10'd321: return fma(RegSw22, RegSa21, RegSv12, KZero);
      10'd322: return fma(RegSw23, RegSa21, RegSv13, KZero);
      10'd323: return fma(RegSw31, RegSa31, RegSv11, KZero);
      10'd324: return fma(RegSw32, RegSa31, RegSv12, KZero);
      10'd325: return fma(RegSw33, RegSa31, RegSv13, KZero);
      10'd326: return fma(RegSw11, RegSa12, RegSv21, RegSw11);
      10'd327: return fma(RegSw12, RegSa12, RegSv22, RegSw12);
      10'd328: return fma(RegSw13, RegSa12, RegSv23, RegSw13);
      10'd329: return fma(RegSw21, RegSa22, RegSv21, RegSw21);
      10'd330: return fma(RegSw22, RegSa22, RegSv22, RegSw22);
      10'd331: return fma(RegSw23, RegSa22, RegSv23, RegSw23);
      10'd332: return fma(RegSw31, RegSa32, RegSv21, RegSw31);
      10'd333: return fma(RegSw32, RegSa32, RegSv22, RegSw32);
      10'd334: return fma(RegSw33, RegSa32, RegSv23, RegSw33);
      10'd335: return fma(RegSw11, RegSa13, RegSv31, RegSw11);
      10'd336: return fma(RegSw12, RegSa13, RegSv32, RegSw12);
      10'd337: return fma(RegSw13, RegSa13, RegSv33, RegSw13);
      10'd338: return fma(RegSw21, RegSa23, RegSv31, RegSw21);
      10'd339: return fma(RegSw22, RegSa23, RegSv32, RegSw22);
      10'd340: return fma(RegSw23, RegSa23, RegSv33, RegSw23);
      10'd341: return fma(RegSw31, RegSa33, RegSv31, RegSw31);
      10'd342: return fma(RegSw32, RegSa33, RegSv32, RegSw32);
      10'd343: return fma(RegSw33, RegSa33, RegSv33, RegSw33);
      10'd344: return fma(RegSz11, RegSa11, RegSy11, KZero);
      10'd345: return fma(RegSz12, RegSa11, RegSy12, KZero);
      10'd346: return fma(RegSz13, RegSa11, RegSy13, KZero);
      10'd347: return fma(RegSz21, RegSa21, RegSy11, KZero);
      10'd348: return fma(RegSz22, RegSa21, RegSy12, KZero);
      10'd349: return fma(RegSz23, RegSa21, RegSy13, KZero);
      10'd350: return fma(RegSz31, RegSa31, RegSy11, KZero);
      10'd351: return fma(RegSz32, RegSa31, RegSy12, KZero);
      10'd352: return fma(RegSz33, RegSa31, RegSy13, KZero);
      10'd353: return fma(RegSz11, RegSa12, RegSy12, RegSz11);
      10'd354: return fma(RegSz12, RegSa12, RegSy22, RegSz12);
      10'd355: return fma(RegSz13, RegSa12, RegSy23, RegSz13);
      10'd356: return fma(RegSz21, RegSa22, RegSy12, RegSz21);
      10'd357: return fma(RegSz22, RegSa22, RegSy22, RegSz22);
      10'd358: return fma(RegSz23, RegSa22, RegSy23, RegSz23);
      10'd359: return fma(RegSz31, RegSa32, RegSy12, RegSz31);
      10'd360: return fma(RegSz32, RegSa32, RegSy22, RegSz32);
      10'd361: return fma(RegSz33, RegSa32, RegSy23, RegSz33);
      10'd362: return fma(RegSz11, RegSa13, RegSy13, RegSz11);
      10'd363: return fma(RegSz12, RegSa13, RegSy23, RegSz12);
      10'd364: return fma(RegSz13, RegSa13, RegSy33, RegSz13);
      10'd365: return fma(RegSz21, RegSa23, RegSy13, RegSz21);
      10'd366: return fma(RegSz22, RegSa23, RegSy23, RegSz22);
      10'd367: return fma(RegSz23, RegSa23, RegSy33, RegSz23);
      10'd368: return fma(RegSz31, RegSa33, RegSy13, RegSz31);
      10'd369: return fma(RegSz32, RegSa33, RegSy23, RegSz32);
      10'd370: return fma(RegSz33, RegSa33, RegSy33, RegSz33);
      10'd371: return fma(RegP11, RegSz11, RegSa11, RegP11);
      10'd372: return fma(RegP12, RegSz11, RegSa21, RegP12);
      10'd373: return fma(RegP13, RegSz11, RegSa31, RegP13);
      10'd374: return fma(RegP22, RegSz21, RegSa21, RegP22);
      10'd375: return fma(RegP23, RegSz21, RegSa31, RegP23);
      10'd376: return fma(RegP33, RegSz31, RegSa31, RegP33);
      10'd377: return fma(RegP11, RegSz12, RegSa12, RegP11);
      10'd378: return fma(RegP12, RegSz12, RegSa22, RegP12);
      10'd379: return fma(RegP13, RegSz12, RegSa32, RegP13);
      10'd380: return fma(RegP22, RegSz22, RegSa22, RegP22);
      10'd381: return fma(RegP23, RegSz22, RegSa32, RegP23);
      10'd382: return fma(RegP33, RegSz32, RegSa32, RegP33);
      10'd383: return fma(RegP11, RegSz13, RegSa13, RegP11);
      10'd384: return fma(RegP12, RegSz13, RegSa23, RegP12);
      10'd385: return fma(RegP13, RegSz13, RegSa33, RegP13);
      10'd386: return fma(RegP22, RegSz23, RegSa23, RegP22);
      10'd387: return fma(RegP23, RegSz23, RegSa33, RegP23);
      10'd388: return fma(RegP33, RegSz33, RegSa33, RegP33);
      10'd389: return fma(RegSz11, RegQ11, RegSv11, KZero);
      10'd390: return fma(RegSz12, RegQ11, RegSv12, KZero);
      10'd391: return fma(RegSz13, RegQ11, RegSv13, KZero);
      10'd392: return fma(RegSz21, RegQ12, RegSv11, KZero);
      10'd393: return fma(RegSz22, RegQ12, RegSv12, KZero);
      10'd394: return fma(RegSz23, RegQ12, RegSv13, KZero);
      10'd395: return fma(RegSz31, RegQ13, RegSv11, KZero);
      10'd396: return fma(RegSz32, RegQ13, RegSv12, KZero);
      10'd397: return fma(RegSz33, RegQ13, RegSv13, KZero);
      10'd398: return fma(RegSz11, RegQ12, RegSv21, RegSz11);
      10'd399: return fma(RegSz12, RegQ12, RegSv22, RegSz12);
      10'd400: return fma(RegSz13, RegQ12, RegSv23, RegSz13);
      10'd401: return fma(RegSz21, RegQ22, RegSv21, RegSz21);
      10'd402: return fma(RegSz22, RegQ22, RegSv22, RegSz22);
      10'd403: return fma(RegSz23, RegQ22, RegSv23, RegSz23);
      10'd404: return fma(RegSz31, RegQ23, RegSv21, RegSz31);
      10'd405: return fma(RegSz32, RegQ23, RegSv22, RegSz32);
      10'd406: return fma(RegSz33, RegQ23, RegSv23, RegSz33);
      10'd407: return fma(RegSz11, RegQ13, RegSv31, RegSz11);
      10'd408: return fma(RegSz12, RegQ13, RegSv32, RegSz12);
      10'd409: return fma(RegSz13, RegQ13, RegSv33, RegSz13);
      10'd410: return fma(RegSz21, RegQ23, RegSv31, RegSz21);
      10'd411: return fma(RegSz22, RegQ23, RegSv32, RegSz22);
      10'd412: return fma(RegSz23, RegQ23, RegSv33, RegSz23);
      10'd413: return fma(RegSz31, RegQ33, RegSv31, RegSz31);
      10'd414: return fma(RegSz32, RegQ33, RegSv32, RegSz32);
      10'd415: return fma(RegSz33, RegQ33, RegSv33, RegSz33);
      10'd416: return fma(RegQ11, RegSa11, RegSz11, RegQ11);
      10'd417: return fma(RegQ12, RegSa11, RegSz12, RegQ12);
      10'd418: return fma(RegQ13, RegSa11, RegSz13, RegQ13);
      10'd419: return fma(RegQ22, RegSa12, RegSz12, RegQ22);
      10'd420: return fma(RegQ23, RegSa12, RegSz13, RegQ23);
      10'd421: return fma(RegQ33, RegSa13, RegSz13, RegQ33);
      10'd422: return fma(RegQ11, RegSa21, RegSz21, RegQ11);
      10'd423: return fma(RegQ12, RegSa21, RegSz22, RegQ12);
      10'd424: return fma(RegQ13, RegSa21, RegSz23, RegQ13);
      10'd425: return fma(RegQ22, RegSa22, RegSz22, RegQ22);
      10'd426: return fma(RegQ23, RegSa22, RegSz23, RegQ23);
      10'd427: return fma(RegQ33, RegSa23, RegSz23, RegQ33);
      10'd428: return fma(RegQ11, RegSa31, RegSz31, RegQ11);
      10'd429: return fma(RegQ12, RegSa31, RegSz32, RegQ12);
      10'd430: return fma(RegQ13, RegSa31, RegSz33, RegQ13);
      10'd431: return fma(RegQ22, RegSa32, RegSz32, RegQ22);
      10'd432: return fma(RegQ23, RegSa32, RegSz33, RegQ23);
      10'd433: return fma(RegQ33, RegSa33, RegSz33, RegQ33);
      10'd434: return move(RegSa11, RegSw11);
      10'd435: return move(RegSa12, RegSw12);
      10'd436: return move(RegSa13, RegSw13);
      10'd437: return move(RegSa21, RegSw21);
      10'd438: return move(RegSa22, RegSw22);
      10'd439: return move(RegSa23, RegSw23);
      10'd440: return move(RegSa31, RegSw31);
      10'd441: return move(RegSa32, RegSw32);
      10'd442: return move(RegSa33, RegSw33);
      10'd443: return move(RegKo1, RegK1);
      10'd444: return move(RegKo2, RegK2);
      10'd445: return move(RegKo3, RegK3);
      10'd446: return fma(RegArg, RegQ11, KOne, RegRr);
      10'd447: return unit(UopRcpSeed, RegRes, RegArg, KZero);
      10'd448: return fnma(RegNw, RegArg, RegRes, KOne);
      10'd449: return fma(RegRes, RegRes, RegNw, RegRes);
      10'd450: return fma(RegK1, RegQ11, RegRes, KZero);
      10'd451: return fma(RegK2, RegQ12, RegRes, KZero);
      10'd452: return fma(RegK3, RegQ13, RegRes, KZero);
      10'd453: return control(UopIter);
      10'd454: return fms(RegT0, RegK1, KOne, RegKo1);
      10'd455: return fms(RegT1, RegK2, KOne, RegKo2);
      10'd456: return fms(RegT2, RegK3, KOne, RegKo3);
      10'd457: return fma(RegT3, RegK1, RegTol, KZero);
      10'd458: return fma(RegX, RegK2, RegTol, KZero);
      10'd459: return fma(RegB, RegK3, RegTol, KZero);
      10'd460: return control(UopFlagInit);
      10'd461: return compare(RegT0, RegT3);
      10'd462: return compare(RegT1, RegX);
      10'd463: return compare(RegT2, RegB);
      10'd464: return branch(CondDone, 1'b1, LabSda);

      // Kalman gains
      10'd465: return control(UopKfEnd);
      10'd466: return move(RegArg, RegTi);
      10'd467: return call(LabRcp);
      10'd468: return fma(RegT0, RegK1, RegRes, KZero);
      10'd469: return fma(RegT1, RegK2, KTs, KZero);
      10'd470: return fma(RegT2, RegK3, KTsSquared, KZero);
      10'd471: return fma(RegT0, RegT0, KTs, KZero);
      10'd472: return unit(UopToGain, SinkGf, RegT1, KZero);
      10'd473: return unit(UopToGain, SinkGr, RegT2, KZero);
      10'd474: return unit(UopToGain, SinkGc, RegT0, KZero);
      // The settling time of a Kalman set is taken at the row's PIF bandwidth
      10'd475: return load(RegT0, ParB2);
      10'd476: return load(RegT1, ParE2);
      10'd477: return unit(UopLog, RegT0, RegT0, KZero);
      10'd478: return fma(RegT0, RegT1, RegL, RegT0);
      10'd479: return fnma(RegT0, RegT0, KOne, KZero);
      10'd480: return unit(UopExp, RegT0, RegT0, KZero);
      10'd481: return fma(RegT0, RegT0, KSettle2, KZero);
      10'd482: return unit(UopMax, RegSettle, RegSettle, RegT0);
      // Hold test of a Kalman set at the bandwidth of its gains
      10'd483: return move(RegArg, RegTi);
      10'd484: return call(LabRcp);
      10'd485: return branch(CondStates3, 1'b0, LabKalmanBn3);
      10'd486: return branch(CondStates2, 1'b0, LabKalmanBn2);
      10'd487: return fma(RegB, RegK1, RegRes, KZero);
      10'd488: return fma(RegB, RegB, KQuarter, KZero);
      10'd489: return branch(CondAlways, 1'b0, LabKalmanHold);
      10'd490: return fma(RegT0, RegK2, RegRes, KZero);
      10'd491: return unit(UopLog, RegT0, RegT0, KZero);
      10'd492: return fma(RegT0, RegT0, KHalf, KZero);
      10'd493: return unit(UopExp, RegT0, RegT0, KZero);
      10'd494: return fma(RegB, RegT0, KPll2, KZero);
      10'd495: return branch(CondAlways, 1'b0, LabKalmanHold);
      10'd496: return fma(RegT0, RegK3, RegRes, KZero);
      10'd497: return unit(UopLog, RegT0, RegT0, KZero);
      10'd498: return fma(RegT0, RegT0, KThird, KZero);
      10'd499: return unit(UopExp, RegT0, RegT0, KZero);
      10'd500: return fma(RegB, RegT0, KPll3, KZero);
      10'd501: return call(LabHoldOne);
      10'd502: return branch(CondFlag, 1'b1, LabSearch);
      10'd503: return hold(1'b1);

      // FLL assist. A false lock forces one at the pull-in bandwidth. Otherwise start-up
      // and re-entry sets with an entry_fll of 1 or 2 keep theirs at one epoch, and with 0
      // follow the adaptive rule.
      10'd504: return branch(CondForce, 1'b0, LabForceAssist);
      10'd505: return branch(CondOpt, 1'b0, LabOptAssist);
      10'd506: return branch(CondAdaptFll0, 1'b0, LabEmit);
      10'd507: return call(LabRatio);
      10'd508: return form(FormFromAdaptFll);
      10'd509: return branch(CondAlways, 1'b0, LabAssistbw);
      10'd510: return branch(CondEntryFll0, 1'b0, LabAdaptAssist);
      10'd511: return call(LabRatio);
      10'd512: return form(FormFromEntryFll);
      10'd513: return load(RegT0, ParB3);
      10'd514: return load(RegT1, ParE3);
      10'd515: return unit(UopLog, RegT0, RegT0, KZero);
      10'd516: return fma(RegT0, RegT1, RegL, RegT0);
      10'd517: return unit(UopExp, RegB, RegT0, KZero);
      // An assist runs only where the assist test passes
      10'd518: return call(LabAssistRule);
      10'd519: return control(UopFlagSet);
      10'd520: return compare(RegB, KZero);
      10'd521: return branch(CondFlag, 1'b0, LabNoAssist);
      10'd522: return call(LabPif);
      10'd523: return branch(CondAlways, 1'b0, LabEmit);

      // No set
      10'd524: return control(UopEnd);

      // PIF gains of one loop. RATIO is Ti over the FLL half spacing. The settling
      // time takes the maximum over the set's loops, but not an FLL assist, which
      // settles behind the PLL.
      10'd525: return fma(RegX, RegB, RegTi, KZero);
      10'd526: return move(RegArg, RegTi);
      10'd527: return unit(UopMax, RegX, RegX, KBntMin);
      10'd528: return call(LabRcp);
      10'd529: return unit(UopMin, RegX, RegX, KBntMax);
      10'd530: return unit(UopLog, RegD1, RegX, KZero);
      10'd531: return fma(RegA11, RegX, RegRes, KZero);
      10'd532: return unit(UopCorr, RegD2, RegD1, KZero);
      10'd533: return branch(CondAssist, 1'b0, LabPifnohz);
      10'd534: return unit(UopToHz, SinkBn, RegA11, KZero);
      10'd535: return fma(RegA12, RegA11, RegD2, KZero);
      10'd536: return fnma(RegU, RegD1, KOne, KZero);
      10'd537: return unit(UopExp, RegU, RegU, KZero);
      10'd538: return fma(RegU, RegU, RegTi, KZero);
      10'd539: return branch(CondFormPll1, 1'b0, LabPll1);
      10'd540: return branch(CondFormPll2, 1'b0, LabPll2);
      10'd541: return branch(CondFormFll1, 1'b0, LabFll1);
      10'd542: return branch(CondFormFll2, 1'b0, LabFll2);
      10'd543: return fma(RegA13, RegA12, KInvPll3, KZero);
      10'd544: return fma(RegA22, RegA13, RegA13, KZero);
      10'd545: return fma(RegA23, RegA13, KGc3, KZero);
      10'd546: return fma(RegM11, RegA22, RegTi, KZero);
      10'd547: return fma(RegA22, RegA22, RegA13, KZero);
      10'd548: return unit(UopToGain, SinkGc, RegA23, KZero);
      10'd549: return fma(RegM11, RegM11, KGf3, KZero);
      10'd550: return fma(RegA22, RegA22, RegTi, KZero);
      10'd551: return unit(UopToGain, SinkGf, RegM11, KZero);
      10'd552: return fma(RegA22, RegA22, KTsSquared, KZero);
      10'd553: return unit(UopToGain, SinkGr, RegA22, KZero);
      10'd554: return fma(RegU, RegU, KSettle3, KZero);
      10'd555: return unit(UopMax, RegSettle, RegSettle, RegU);
      10'd556: return ret();
      10'd557: return fma(RegA13, RegA12, KInvPll2, KZero);
      10'd558: return fma(RegA22, RegA13, RegA13, KZero);
      10'd559: return fma(RegA23, RegA13, KGc2, KZero);
      10'd560: return fma(RegA22, RegA22, RegTi, KZero);
      10'd561: return unit(UopToGain, SinkGc, RegA23, KZero);
      10'd562: return fma(RegA22, RegA22, KTs, KZero);
      10'd563: return unit(UopToGain, SinkGf, RegA22, KZero);
      10'd564: return fma(RegU, RegU, KSettle2, KZero);
      10'd565: return unit(UopMax, RegSettle, RegSettle, RegU);
      10'd566: return ret();
      10'd567: return fma(RegA23, RegA12, KGc1, KZero);
      10'd568: return unit(UopToGain, SinkGc, RegA23, KZero);
      10'd569: return fma(RegU, RegU, KSettle1, KZero);
      10'd570: return unit(UopMax, RegSettle, RegSettle, RegU);
      10'd571: return ret();
      10'd572: return fma(RegA13, RegA12, KInvPll2, KZero);
      10'd573: return fma(RegA22, RegA13, RegA13, KZero);
      10'd574: return fma(RegA23, RegA13, KGc2, KZero);
      10'd575: return fma(RegA22, RegA22, KTsSquared, KZero);
      10'd576: return fma(RegA23, RegA23, RegRatio, KZero);
      10'd577: return fma(RegA22, RegA22, RegRatio, KZero);
      10'd578: return unit(UopToGain, SinkHf, RegA23, KZero);
      10'd579: return unit(UopToGain, SinkHr, RegA22, KZero);
      10'd580: return branch(CondAssist, 1'b0, LabFll2Ret);
      10'd581: return fma(RegU, RegU, KSettle2, KZero);
      10'd582: return unit(UopMax, RegSettle, RegSettle, RegU);
      10'd583: return ret();
      10'd584: return fma(RegA23, RegA12, KGc1, KZero);
      10'd585: return fma(RegA23, RegA23, RegRatio, KZero);
      10'd586: return unit(UopToGain, SinkHf, RegA23, KZero);
      10'd587: return branch(CondAssist, 1'b0, LabFll1Ret);
      10'd588: return fma(RegU, RegU, KSettle1, KZero);
      10'd589: return unit(UopMax, RegSettle, RegSettle, RegU);
      10'd590: return ret();

      // Interval over the FLL half spacing, above two only under per-bit wipe-off
      10'd591: return branch(CondSegmented, 1'b1, LabRatioEnd);
      10'd592: return load(RegT0, ParPeriod);
      10'd593: return move(RegArg, RegT0);
      10'd594: return call(LabRcp);
      10'd595: return load(RegT1, ParTNew);
      10'd596: return fma(RegT1, RegT1, RegRes, KZero);
      10'd597: return fma(RegRatio, RegT1, KTwo, KZero);
      10'd598: return ret();

      // Reciprocal, one Newton step
      10'd599: return unit(UopRcpSeed, RegRes, RegArg, KZero);
      10'd600: return fnma(RegNw, RegArg, RegRes, KOne);
      10'd601: return fma(RegRes, RegRes, RegNw, RegRes);
      10'd602: return ret();

      // Square root through the reciprocal root
      10'd603: return unit(UopRsqSeed, RegSq, RegArg, KZero);
      10'd604: return fma(RegNw, RegSq, RegSq, KZero);
      10'd605: return fma(RegNw, RegArg, RegNw, KZero);
      10'd606: return fnma(RegNw, RegNw, KHalf, KOneHalf);
      10'd607: return fma(RegSq, RegSq, RegNw, KZero);
      10'd608: return fma(RegRes, RegArg, RegSq, KZero);
      10'd609: return ret();
      // Hold test set-up of a solve: c, 1/c, j / lambda and the limit 15 - Mh
      10'd610: return unit(UopExp, RegC, RegL, KZero);
      10'd611: return fnma(RegT0, RegL, KOne, KZero);
      10'd612: return load(RegT1, ParJerk);
      10'd613: return load(RegT2, ParWaveInv);
      10'd614: return load(RegT3, ParHoldMargin);
      10'd615: return unit(UopExp, RegInvC, RegT0, KZero);
      10'd616: return fma(RegJw, RegT1, RegT2, KZero);
      10'd617: return fnma(RegLim, RegT3, KOne, KFifteen);
      10'd618: return ret();

      // Oscillator terms Kn^2 fc^2 h0 / 2 and Kn^2 fc^2 2 pi^2 h-2 / 3, and the stress term
      // 120 k^3 j / lambda, of the PLL order in STATES
      10'd619: return load(RegT0, ParCarrier2);
      10'd620: return load(RegT1, ParOscH0);
      10'd621: return load(RegT2, ParOscHm2);
      10'd622: return branch(CondStates3, 1'b0, LabHoldOrder3);
      10'd623: return fma(RegT0, RegT0, KOscK2, KZero);
      10'd624: return fma(RegS3, RegJw, KStress2, KZero);
      10'd625: return branch(CondAlways, 1'b0, LabHoldOrderEnd);
      10'd626: return fma(RegT0, RegT0, KOscK3, KZero);
      10'd627: return fma(RegS3, RegJw, KStress3, KZero);
      10'd628: return fma(RegT1, RegT1, KHalf, KZero);
      10'd629: return fma(RegT2, RegT2, KTwoPiSquaredThird, KZero);
      10'd630: return fma(RegO1, RegT0, RegT1, KZero);
      10'd631: return fma(RegO3, RegT0, RegT2, KZero);
      10'd632: return ret();

      // Thermal term (180/pi)^2 (1 + 1/(2 c Ti)) / c at TI, and the flag set to the floor
      // test of c Ti
      10'd633: return fma(RegCt, RegC, RegTi, KZero);
      10'd634: return load(RegFl, ParHoldFloor);
      10'd635: return unit(UopRcpSeed, RegRes, RegCt, KZero);
      10'd636: return fnma(RegNw, RegCt, RegRes, KOne);
      10'd637: return fma(RegRes, RegRes, RegNw, RegRes);
      10'd638: return fma(RegT0, RegRes, KHalf, KOne);
      10'd639: return fma(RegT0, RegT0, RegInvC, KZero);
      10'd640: return fma(RegAt, RegT0, KRadSquared, KZero);
      10'd641: return control(UopFlagSet);
      10'd642: return compare(RegFl, RegCt);
      10'd643: return ret();

      // One candidate BN (with u = 1/BN). The flag is set when sqrt(Et^2 + Eo^2) + Es/3 is
      // within the limit, tested as Et^2 + Eo^2 <= D^2 with D = limit - Es/3 >= 0. The
      // comparison takes magnitudes, so the sign of D is tested as D <= max(D, 0).
      10'd644: return fma(RegEu2, RegBu, RegBu, KZero);
      10'd645: return fma(RegEe, RegAt, RegBn, KZero);
      10'd646: return fma(RegEo, RegO1, RegBu, KZero);
      10'd647: return fma(RegEu3, RegEu2, RegBu, KZero);
      10'd648: return fma(RegEo, RegO3, RegEu3, RegEo);
      10'd649: return fnma(RegEd, RegS3, RegEu3, RegLim);
      10'd650: return fma(RegEe, RegEe, KOne, RegEo);
      10'd651: return fma(RegEd2, RegEd, RegEd, KZero);
      10'd652: return unit(UopMax, RegEp, RegEd, KZero);
      10'd653: return control(UopFlagSet);
      10'd654: return compare(RegEd, RegEp);
      10'd655: return compare(RegEe, RegEd2);
      10'd656: return ret();

      // Hold test of one set at TI and B
      10'd657: return call(LabHoldOrder);
      10'd658: return call(LabHoldT);
      10'd659: return branch(CondFlag, 1'b1, LabHoldOneEnd);
      10'd660: return move(RegBn, RegB);
      10'd661: return unit(UopRcpSeed, RegRes, RegB, KZero);
      10'd662: return fnma(RegNw, RegB, RegRes, KOne);
      10'd663: return fma(RegBu, RegRes, RegNw, RegRes);
      10'd664: return call(LabHoldBn);
      10'd665: return ret();

      // Entry search: T from the longest that the fit leaves unchanged within 20 ms down to
      // one epoch, and at each BN from its top down in steps of 0.917. Without a C/N0 no
      // candidate can pass.
      10'd666: return branch(CondNoCn0, 1'b0, LabSearchFail);
      10'd667: return mode(ModeSearch);
      10'd668: return call(LabHoldOrder);
      10'd669: return move(RegArg, RegE);
      10'd670: return call(LabRcp);
      10'd671: return fma(RegT0, RegRes, KEntrySpan, KMilli);
      10'd672: return unit(UopToInt, SinkTreq, RegT0, KZero);
      10'd673: return control(UopQuant);
      10'd674: return load(RegT1, ParTNew);
      10'd675: return fma(RegTi, RegT1, RegE, KZero);
      10'd676: return call(LabHoldT);
      10'd677: return branch(CondFlag, 1'b1, LabSearchNext);
      10'd678: return move(RegArg, RegTi);
      10'd679: return call(LabRcp);
      10'd680: return load(RegBn, ParStartBn);
      10'd681: return fma(RegT0, RegRes, KBntMax, KZero);
      10'd682: return fma(RegLow, RegRes, KBntMin, KZero);
      10'd683: return unit(UopMin, RegBn, RegBn, RegT0);
      10'd684: return unit(UopMax, RegLow, RegLow, KOne);
      10'd685: return unit(UopRcpSeed, RegRes, RegBn, KZero);
      10'd686: return fnma(RegNw, RegBn, RegRes, KOne);
      10'd687: return fma(RegBu, RegRes, RegNw, RegRes);
      10'd688: return control(UopFlagSet);
      10'd689: return compare(RegLow, RegBn);
      10'd690: return branch(CondFlag, 1'b1, LabSearchNext);
      // Two candidates per pass, BN and 0.917 BN, so that their operations fill each
      // other's pipeline gaps
      10'd691: return fma(RegBn2, RegBn, KBnStep, KZero);
      10'd692: return fma(RegBu2, RegBu, KBnStepInv, KZero);
      10'd693: return fma(RegEu2, RegBu, RegBu, KZero);
      10'd694: return fma(RegEe, RegAt, RegBn, KZero);
      10'd695: return fma(RegEo, RegO1, RegBu, KZero);
      10'd696: return fma(RegEu3, RegEu2, RegBu, KZero);
      10'd697: return fma(RegEu2b, RegBu2, RegBu2, KZero);
      10'd698: return fma(RegEeb, RegAt, RegBn2, KZero);
      10'd699: return fma(RegEob, RegO1, RegBu2, KZero);
      10'd700: return fma(RegEo, RegO3, RegEu3, RegEo);
      10'd701: return fnma(RegEd, RegS3, RegEu3, RegLim);
      10'd702: return fma(RegEu3b, RegEu2b, RegBu2, KZero);
      10'd703: return fma(RegEe, RegEe, KOne, RegEo);
      10'd704: return fma(RegEd2, RegEd, RegEd, KZero);
      10'd705: return unit(UopMax, RegEp, RegEd, KZero);
      10'd706: return fma(RegEob, RegO3, RegEu3b, RegEob);
      10'd707: return fnma(RegEdb, RegS3, RegEu3b, RegLim);
      10'd708: return fma(RegEeb, RegEeb, KOne, RegEob);
      10'd709: return fma(RegEd2b, RegEdb, RegEdb, KZero);
      10'd710: return unit(UopMax, RegEpb, RegEdb, KZero);
      10'd711: return control(UopFlagSet);
      10'd712: return compare(RegEd, RegEp);
      10'd713: return compare(RegEe, RegEd2);
      10'd714: return branch(CondFlag, 1'b0, LabSearchFound);
      10'd715: return control(UopFlagSet);
      10'd716: return compare(RegLow, RegBn2);
      10'd717: return compare(RegEdb, RegEpb);
      10'd718: return compare(RegEeb, RegEd2b);
      10'd719: return branch(CondFlag, 1'b0, LabSearchFound2);
      // A lower BN only adds oscillator and stress error, so the search leaves this T once
      // they alone fail, and below the least BN
      10'd720: return fma(RegBn, RegBn2, KBnStep, KZero);
      10'd721: return fma(RegBu, RegBu2, KBnStepInv, KZero);
      10'd722: return control(UopFlagSet);
      10'd723: return compare(RegEdb, RegEpb);
      10'd724: return compare(RegEob, RegEd2b);
      10'd725: return compare(RegLow, RegBn);
      10'd726: return branch(CondFlag, 1'b0, LabSearchBn);
      10'd727: return branch(CondOneEpoch, 1'b0, LabSearchFail);
      10'd728: return load(RegT1, ParTNew);
      10'd729: return fms(RegT1, RegT1, KOne, KOne);
      10'd730: return unit(UopToInt, SinkTreq, RegT1, KZero);
      10'd731: return control(UopQuant);
      10'd732: return branch(CondAlways, 1'b0, LabSearchT);

      // A found entry set is the set of start-up and re-entry and stands in for a failed
      // adaptive set. Pull-in and fallback only report it.
      10'd733: return branch(CondStartMode, 1'b0, LabEntrySet);
      10'd734: return hold(1'b1);
      10'd735: return branch(CondPullIn, 1'b0, LabPullin);
      10'd736: return branch(CondFallback, 1'b0, LabFallback);
      10'd737: return mode(ModeEntry);
      10'd738: return control(UopClear);
      10'd739: return move(RegSettle, KZero);
      10'd740: return move(RegB, RegBn);
      10'd741: return form(FormFromStates);
      10'd742: return call(LabPif);
      10'd743: return branch(CondAlways, 1'b0, LabAssist);
      10'd744: return branch(CondStartMode, 1'b0, LabFallbackOnly);
      10'd745: return hold(1'b0);
      10'd746: return branch(CondPullIn, 1'b0, LabPullin);
      10'd747: return branch(CondFallback, 1'b0, LabFallback);
      10'd748: return mode(ModeFllOnly);
      10'd749: return control(UopClear);
      10'd750: return move(RegSettle, KZero);
      10'd751: return branch(CondAlways, 1'b0, LabFallback);

      // FLL sets of pull-in and fallback at the widest bandwidth that passes the FLL test,
      // and without a loop where none does or where there is no C/N0 or signal
      10'd752: return branch(CondNoLoop, 1'b0, LabNoLoop);
      10'd753: return call(LabFllRule);
      10'd754: return control(UopFlagSet);
      10'd755: return compare(RegB, KZero);
      10'd756: return branch(CondFlag, 1'b0, LabNoLoop);
      10'd757: return call(LabPif);
      10'd758: return branch(CondAlways, 1'b0, LabEmit);
      10'd759: return control(UopClear);
      10'd760: return move(RegSettle, KZero);
      10'd761: return branch(CondAlways, 1'b0, LabEmit);

      // Forced assist at the pull-in bandwidth of the C/N0 bin
      10'd762: return call(LabRatio);
      10'd763: return form(FormFromForce);
      10'd764: return load(RegB, ParForceBw);
      10'd765: return call(LabForceRule);
      10'd766: return control(UopFlagSet);
      10'd767: return compare(RegB, KZero);
      10'd768: return branch(CondFlag, 1'b0, LabNoAssist);
      10'd769: return branch(CondAlways, 1'b0, LabAssistPif);
      10'd770: return mode(ModeNoAssist);
      10'd771: return branch(CondAlways, 1'b0, LabEmit);

      // FLL test. B becomes the widest of B 0.8^i whose Ef is within min(a / (12 Th), s), or
      // zero below BMIN. The assist test is the same with BMIN at B.
      10'd772: return load(RegT0, ParFllFraction);
      10'd773: return load(RegT1, ParFllCap);
      10'd774: return load(RegFmin, ParFllMin);
      10'd775: return branch(CondAlways, 1'b0, LabFllWidest);
      10'd776: return load(RegT0, ParAssistFraction);
      10'd777: return load(RegT1, ParAssistCap);
      10'd778: return move(RegFmin, RegB);
      10'd779: return unit(UopRcpSeed, RegRes, RegRatio, KZero);
      10'd780: return fnma(RegNw, RegRatio, RegRes, KOne);
      10'd781: return fma(RegRes, RegRes, RegNw, RegRes);
      10'd782: return fma(RegTh, RegTi, RegRes, KZero);
      10'd783: return unit(UopRcpSeed, RegRes, RegTh, KZero);
      10'd784: return fnma(RegNw, RegTh, RegRes, KOne);
      10'd785: return fma(RegRes, RegRes, RegNw, RegRes);
      10'd786: return fma(RegT0, RegT0, RegRes, KZero);
      10'd787: return fma(RegT0, RegT0, KTwelfth, KZero);
      10'd788: return unit(UopMin, RegFlim, RegT0, RegT1);
      // Thermal part squared, Fa BW with Fa = 8 (1 + 1/(Th c)) / (4 pi^2 Th^2 c)
      10'd789: return fma(RegT2, RegRes, RegRes, KZero);
      10'd790: return fma(RegT3, RegRes, RegInvC, KOne);
      10'd791: return fma(RegT2, RegT2, RegInvC, KZero);
      10'd792: return fma(RegT2, RegT2, KEight, KZero);
      10'd793: return fma(RegT2, RegT2, RegT3, KZero);
      10'd794: return fma(RegFa, RegT2, KInvFourPiSquared, KZero);
      10'd795: return move(RegFs, KZero);
      10'd796: return branch(CondFllTwo, 1'b1, LabFllLoop);
      10'd797: return fma(RegFs, RegJw, KFllStress, KZero);
      10'd798: return control(UopFlagSet);
      10'd799: return compare(RegB, KZero);
      10'd800: return branch(CondFlag, 1'b0, LabFllZero);
      10'd801: return unit(UopRcpSeed, RegRes, RegB, KZero);
      10'd802: return fnma(RegNw, RegB, RegRes, KOne);
      10'd803: return fma(RegBu, RegRes, RegNw, RegRes);
      10'd804: return fma(RegEe, RegFa, RegB, KZero);
      10'd805: return fma(RegEu2, RegBu, RegBu, KZero);
      10'd806: return fnma(RegEd, RegFs, RegEu2, RegFlim);
      10'd807: return fma(RegEd2, RegEd, RegEd, KZero);
      10'd808: return unit(UopMax, RegEp, RegEd, KZero);
      10'd809: return control(UopFlagSet);
      10'd810: return compare(RegEd, RegEp);
      10'd811: return compare(RegEe, RegEd2);
      10'd812: return branch(CondFlag, 1'b0, LabFllEnd);
      10'd813: return fma(RegB, RegB, KFllStep, KZero);
      10'd814: return control(UopFlagSet);
      10'd815: return compare(RegFmin, RegB);
      10'd816: return branch(CondFlag, 1'b0, LabFllLoop);
      10'd817: return move(RegB, KZero);
      10'd818: return ret();
      // FLL test of one half. The GAIN_FALLBACK_HALF set ends the search on its own limit. A
      // shorter half is taken when its bandwidth is above zero and at least the need, which
      // is Bneed for pull-in and the lower of Bneed and the rule's bandwidth for fallback.
      10'd819: return branch(CondNoCn0, 1'b0, LabNoLoop);
      10'd820: return load(RegT0, ParFallbackHalf);
      10'd821: return load(RegNeed, ParFallbackNeed);
      10'd822: return control(UopFlagSet);
      10'd823: return compare(RegT0, RegHalf);
      10'd824: return branch(CondFlag, 1'b0, LabFllSet);
      10'd825: return branch(CondPullIn, 1'b0, LabHalfPullin);
      10'd826: return unit(UopMin, RegNeed, RegNeed, RegB);
      10'd827: return call(LabFllLong);
      10'd828: return branch(CondAlways, 1'b0, LabHalfCheck);
      10'd829: return call(LabFllRule);
      10'd830: return control(UopFlagSet);
      10'd831: return compare(RegB, KZero);
      10'd832: return branch(CondFlag, 1'b0, LabHalfNext);
      10'd833: return control(UopFlagSet);
      10'd834: return compare(RegNeed, RegB);
      10'd835: return branch(CondFlag, 1'b0, LabFllGains);
      10'd836: return load(RegT0, ParFallbackHalf);
      10'd837: return fma(RegHalf, RegHalf, KTwo, KZero);
      10'd838: return unit(UopMin, RegHalf, RegHalf, RegT0);
      10'd839: return branch(CondAlways, 1'b0, LabFallbackHalf);
      // The second candidate of a pass passed
      10'd840: return move(RegBn, RegBn2);
      10'd841: return branch(CondAlways, 1'b0, LabSearchFound);

      // T and Ti of an FLL half in T0 (ms). The thousandth keeps a whole quotient from
      // rounding down to the integer below.
      10'd842: return load(RegT1, ParEpochMs);
      10'd843: return move(RegArg, RegT1);
      10'd844: return call(LabRcp);
      10'd845: return fma(RegT0, RegT0, KTwo, KZero);
      10'd846: return fma(RegT0, RegT0, RegRes, KMilli);
      10'd847: return unit(UopToInt, SinkTreq, RegT0, KZero);
      10'd848: return control(UopQuant);
      10'd849: return load(RegT1, ParTNew);
      10'd850: return fma(RegTi, RegT1, RegE, KZero);
      10'd851: return ret();

      // FLL test of the forced assist, with its own cap. Under strong false lock the test
      // takes the longer of the set's half and GAIN_FALLBACK_HALF, because on one-epoch
      // halves it would pass no bandwidth below about 43 dB-Hz. The gains still use the
      // set's own halves.
      10'd852: return load(RegT0, ParFllFraction);
      10'd853: return load(RegT1, ParForceCap);
      10'd854: return load(RegFmin, ParFllMin);
      10'd855: return branch(CondStrong, 1'b1, LabFllWidest);
      10'd856: return move(RegArg, RegRatio);
      10'd857: return call(LabRcp);
      10'd858: return fma(RegTh, RegTi, RegRes, KZero);
      10'd859: return load(RegT2, ParFallbackHalf);
      10'd860: return fma(RegT2, RegT2, KMilli, KZero);
      10'd861: return unit(UopMax, RegTh, RegTh, RegT2);
      10'd862: return branch(CondAlways, 1'b0, LabFllHalf);

      // Pull-in bandwidth of one half
      10'd863: return load(RegB, ParPullInBw);
      10'd864: return form(FormFromPullinFll);
      10'd865: return branch(CondAlways, 1'b0, LabFallbackTest);

      // FLL test of a shorter fallback half with the limit of the GAIN_FALLBACK_HALF set and
      // Ef on its own spacing. The caller leaves that spacing in Th. Scaling the fraction by
      // Th / Th_long turns the limit into a / (12 Th_long) where LabFllHalf divides by Th.
      10'd866: return load(RegT0, ParFllFraction);
      10'd867: return load(RegT1, ParFllCap);
      10'd868: return load(RegFmin, ParFllMin);
      10'd869: return fma(RegT0, RegT0, RegTh, KZero);
      10'd870: return fma(RegT0, RegT0, RegInvThLong, KZero);
      10'd871: return branch(CondAlways, 1'b0, LabFllHalf);
      default: return control(UopEnd);
    endcase
  endfunction

  // The program as a constant table, built once at elaboration
  typedef uop_t [2**PcW-1:0] program_t;

  function automatic program_t build_program();
    program_t table_rows;
    for (int unsigned pc = 0; pc < 2 ** PcW; pc++) table_rows[pc] = ucode(PcW'(pc));
    return table_rows;
  endfunction

  localparam program_t Program = build_program();

endpackage
