// Detector step schedule

// The including module declares StepW.

// Pipeline latencies of the shared datapath
localparam [StepW-1:0] ReadLatency = 6'd1;
localparam [StepW-1:0] MulLatency = 6'd2;
localparam [StepW-1:0] LeakLatency = 6'd3;
localparam [StepW-1:0] MantLatency = 6'd2;
localparam [StepW-1:0] LgLatency = 6'd3;
localparam integer StepWordCount = `MH_DTD_WORDS;
localparam [StepW-1:0] StepWords = StepWordCount[StepW-1:0];

// Sequence steps
// Steps count from the cycle after rec_taken. Each result is read in the
// step of its issue plus the latency of its pipe, and the multiplier takes
// one operand pair per step.
localparam [StepW-1:0] StepRead = 6'd0;
localparam [StepW-1:0] StepLoadPd = StepRead + ReadLatency;
localparam [StepW-1:0] StepLoadPy = StepLoadPd + 6'd1;
localparam [StepW-1:0] StepLoadPyd = StepLoadPd + 6'd2;
localparam [StepW-1:0] StepLoadPx = StepLoadPd + 6'd3;
localparam [StepW-1:0] StepLoadPds = StepLoadPd + 6'd4;
localparam [StepW-1:0] StepLoadPes = StepLoadPd + 6'd5;
localparam [StepW-1:0] StepLoadRuns = StepLoadPd + 6'd6;
localparam [StepW-1:0] StepLoadBoost = StepLoadPd + 6'd7;
localparam [StepW-1:0] StepMulDd = 6'd0;
localparam [StepW-1:0] StepMulYy = 6'd1;
localparam [StepW-1:0] StepMulYd = 6'd2;
localparam [StepW-1:0] StepMulXx = 6'd3;
localparam [StepW-1:0] StepMulDs = 6'd4;
localparam [StepW-1:0] StepMulEe = 6'd5;
localparam [StepW-1:0] StepMulTheta = 6'd6;
localparam [StepW-1:0] StepLeakPd = StepMulDd + MulLatency;
localparam [StepW-1:0] StepLeakPy = StepMulYy + MulLatency;
localparam [StepW-1:0] StepLeakPyd = StepMulYd + MulLatency;
localparam [StepW-1:0] StepLeakPx = StepMulXx + MulLatency;
localparam [StepW-1:0] StepLeakPds = StepMulDs + MulLatency;
localparam [StepW-1:0] StepLeakPes = StepMulEe + MulLatency;
localparam [StepW-1:0] StepMantPd = StepLeakPd + LeakLatency;
localparam [StepW-1:0] StepMantPy = StepLeakPy + LeakLatency;
localparam [StepW-1:0] StepAbs = StepLeakPyd + LeakLatency;
localparam [StepW-1:0] StepPxOut = StepLeakPx + LeakLatency;
localparam [StepW-1:0] StepPdsOut = StepLeakPds + LeakLatency;
localparam [StepW-1:0] StepPesOut = StepLeakPes + LeakLatency;
localparam [StepW-1:0] StepMantA = StepAbs + 6'd1;
localparam [StepW-1:0] StepMdOut = StepMantPd + MantLatency;
localparam [StepW-1:0] StepMyOut = StepMantPy + MantLatency;
localparam [StepW-1:0] StepMaOut = StepMantA + MantLatency;
localparam [StepW-1:0] StepHit = StepMulTheta + MulLatency;
localparam [StepW-1:0] StepMulT2 = StepMantPd + MantLatency + 6'd1;
localparam [StepW-1:0] StepTm = StepMulT2 + MulLatency;
localparam [StepW-1:0] StepMulMa = StepMantA + MantLatency + 6'd1;
localparam [StepW-1:0] StepK = StepMulMa;
localparam [StepW-1:0] StepMulHigh = StepMulMa + 6'd1;
localparam [StepW-1:0] StepMulLow = StepMulHigh + 6'd1;
localparam [StepW-1:0] StepLhs = StepMulMa + MulLatency;
localparam [StepW-1:0] StepRhsHigh = StepMulHigh + MulLatency;
localparam [StepW-1:0] StepRhs = StepMulLow + MulLatency;
localparam [StepW-1:0] StepAlign = StepRhs;
localparam [StepW-1:0] StepCompare = StepAlign + 6'd1;
localparam [StepW-1:0] StepDecide = StepCompare + 6'd1;
localparam [StepW-1:0] StepTrack = StepDecide + 6'd1;
localparam [StepW-1:0] StepSettle = StepTrack + 6'd1;
localparam [StepW-1:0] StepMantPds = StepTrack + 6'd1;
localparam [StepW-1:0] StepMantPes = StepMantPds + 6'd1;
localparam [StepW-1:0] StepMantPx = StepMantPes + 6'd1;
localparam [StepW-1:0] StepMulErle = StepMantPes + LgLatency + 6'd1;
localparam [StepW-1:0] StepMulErl = StepMantPx + LgLatency + 6'd1;
localparam [StepW-1:0] StepErle = StepMulErle + MulLatency;
localparam [StepW-1:0] StepErl = StepMulErl + MulLatency;
localparam [StepW-1:0] StepLgPds = StepMantPds + LgLatency;
localparam [StepW-1:0] StepLgPes = StepMantPes + LgLatency;
localparam [StepW-1:0] StepLgPx = StepMantPx + LgLatency;
localparam [StepW-1:0] StepPeak = StepErle + 6'd1;
localparam [StepW-1:0] StepRuns = StepPeak + 6'd1;
localparam [StepW-1:0] StepDeclare = StepRuns + 6'd1;
localparam [StepW-1:0] StepFlags = StepDeclare + 6'd1;
localparam [StepW-1:0] StepWrite = StepFlags + 6'd1;
localparam [StepW-1:0] StepLast = StepWrite + StepWords - 6'd1;
localparam [StepW-1:0] StepIdle = {StepW{1'b1}};
