// Reference model self-test

`include "mh_defs.vh"

// Every check compares its values as 64-bit integers
// verilator lint_off WIDTHEXPAND

module mh_ref_selftest;
  import mh_ref_pkg::*;

  localparam int RecipCount = 112;
  localparam int StepCount = 60;
  localparam int UpdateCount = 50;
  localparam int TraceCount = 64;
  localparam int TraceTaps = 8;
  localparam int ShippedTaps = 1024;
  localparam int HistoryDepth = 2048;
  localparam real ErleTarget = 30.0;
  localparam int CoefMaxValue = (1 << 23) - 1;
  localparam int CoefMinValue = -(1 << 23);

  int passed;
  int failed;
  int unsigned random_state;

  // Computed by an independent implementation of the specification's pseudo-code
  // verilog_format: off
  longint recip_table[RecipCount][3] = '{
      '{0, 65535, 0},
      '{1, 65535, 0},
      '{2, 65535, 1},
      '{3, 43690, 1},
      '{5, 52428, 2},
      '{7, 37449, 2},
      '{255, 32896, 7},
      '{256, 65535, 8},
      '{257, 65280, 8},
      '{65535, 32768, 15},
      '{65536, 65535, 16},
      '{65537, 65535, 16},
      '{64'd4294967295, 32768, 31},
      '{64'd4294967296, 65535, 32},
      '{64'd34359738367, 32768, 34},
      '{64'd140737488355328, 65535, 47},
      '{64'd281474976710655, 32768, 47},
      '{64'd211106232532992, 43690, 47},
      '{73728, 58254, 16},
      '{64'd12345678901, 45598, 33},
      '{32769, 65533, 15},
      '{32770, 65531, 15},
      '{34881, 61565, 15},
      '{35310, 60818, 15},
      '{36291, 59174, 15},
      '{42966, 49980, 15},
      '{48590, 44196, 15},
      '{65534, 32769, 15},
      '{64'd34360786944, 65533, 35},
      '{4464768, 61565, 22},
      '{64'd184537564839936, 49980, 47},
      '{131068, 32769, 16},
      '{33068, 64941, 15},
      '{67160, 63951, 16},
      '{136368, 62990, 17},
      '{276832, 62058, 18},
      '{561856, 61153, 19},
      '{1140096, 60275, 20},
      '{2312960, 59421, 21},
      '{4691456, 58591, 22},
      '{9513984, 57783, 23},
      '{19290112, 56998, 24},
      '{39104512, 56234, 25},
      '{79257600, 55490, 26},
      '{160612352, 54765, 27},
      '{325419008, 54060, 28},
      '{659226624, 53372, 29},
      '{1335230464, 52701, 30},
      '{64'd2704015360, 52047, 31},
      '{64'd5475139584, 51409, 32},
      '{64'd11084496896, 50787, 33},
      '{64'd22437429248, 50179, 34},
      '{64'd45411729408, 49586, 35},
      '{64'd91897200640, 49006, 36},
      '{64'd185941884928, 48440, 37},
      '{64'd376178737152, 47887, 38},
      '{64'd760947408896, 47347, 39},
      '{64'd1539074686976, 46818, 40},
      '{64'd3112509112320, 46301, 41},
      '{64'd6293737701376, 45796, 42},
      '{64'd12724914356224, 45301, 43},
      '{64'd25724706619392, 44817, 44},
      '{64'd51999169052672, 44343, 45},
      '{64'd105097849733120, 43879, 46},
      '{64'd212394722721792, 43425, 47},
      '{49964, 42980, 15},
      '{100952, 42544, 16},
      '{203952, 42117, 17},
      '{412000, 41698, 18},
      '{832192, 41288, 19},
      '{1680768, 40885, 20},
      '{3394304, 40491, 21},
      '{6854144, 40103, 22},
      '{13839360, 39724, 23},
      '{27940864, 39351, 24},
      '{56406016, 38985, 25},
      '{113860608, 38626, 26},
      '{229818368, 38274, 27},
      '{463831040, 37928, 28},
      '{936050688, 37588, 29},
      '{1888878592, 37254, 30},
      '{64'd3811311616, 36926, 31},
      '{64'd7689732096, 36604, 32},
      '{64'd15513681920, 36287, 33},
      '{64'd31295799296, 35976, 34},
      '{64'd63128469504, 35670, 35},
      '{64'd127330680832, 35369, 36},
      '{64'd256808845312, 35073, 37},
      '{64'd517912657920, 34782, 38},
      '{64'd1044415250432, 34496, 39},
      '{64'd2106010370048, 34215, 40},
      '{64'd4246380478464, 33938, 41},
      '{64'd8561480433664, 33665, 42},
      '{64'd17260399820800, 33397, 43},
      '{64'd34795677548544, 33134, 44},
      '{64'd70141110910976, 32874, 45},
      '{64'd8406630173, 33482, 32},
      '{64'd15792495490, 35647, 33},
      '{64, 65535, 6},
      '{6699530, 41029, 22},
      '{47, 44620, 5},
      '{45, 46603, 5},
      '{64'd6846347564920, 42100, 42},
      '{64'd1631381930365, 44170, 40},
      '{18973051, 57952, 24},
      '{756, 44384, 9},
      '{21, 49932, 4},
      '{179, 46863, 7},
      '{64'd127236635449324, 36245, 46},
      '{5961, 45031, 12},
      '{1267841, 54202, 20},
      '{52954, 40553, 15}
  };
  // verilog_format: on

  // Computed by an independent implementation of the specification's pseudo-code
  // {MU, KA, DELTA, EPS, lg, N, Q, E, e, A, B, s}
  // verilog_format: off
  longint step_table[StepCount][12] = '{
      '{16384, 32768, 65536, 8192, 9, 0, 0, 0, 0, 0, 0, 63},
      '{16384, 32768, 65536, 8192, 9, 0, 0, 0, 100, 6, 25593, 1},
      '{16384, 32768, 65536, 8192, 9, 0, 0, 0, -32768, -1023, -32767, 0},
      '{16384, 32768, 65536, 8192, 10, 8388608, 123456789, 64'd68719476736, 1000, 2816, 22511,
        18},
      '{16384, 32768, 65536, 8192, 9, 2097152, 0, 64'd8589934592, -517, -2051, -32700, 14},
      '{16384, 32768, 65536, 8192, 2, 0, 0, 0, 32767, 131052, 32767, 0},
      '{0, 32768, 65536, 8192, 9, 5000000, 7777777, 999999999, 321, 0, 0, 63},
      '{65535, 0, 0, 0, 9, 0, 0, 0, 1, 0, 32767, 0},
      '{65535, 65535, 0, 0, 10, 64'd17179869183, 64'd2199023255551, 64'd2199023255551, -32768,
        -8388352, 0, 26},
      '{65535, 0, 64'd4294967295, 64'd4294967295, 3, 64'd17179869183, 64'd2199023255551,
        64'd2199023255551, 32767, 0, 21844, 27},
      '{16384, 32768, 0, 0, 9, 1, 1, 1, -1, 0, -32760, 1},
      '{16384, 8192, 1, 1, 10, 8388608, 8191, 1073741824, 77, 583, 32703, 12},
      '{65148, 4205, 236474423, 48, 6, 3, 64'd63146434385, 5898, 15213, 0, 17759, 15},
      '{46695, 59382, 869892, 26525335, 2, 15, 564, 2887, 31869, 6343922, 6492, 7},
      '{35824, 21587, 63336, 1013113, 7, 63, 961, 19026336, -4744, -1903, -32082, 2},
      '{37112, 18506, 32, 15234, 6, 179, 1560, 64'd6903267551, -16683, -45, -31129, 2},
      '{51968, 32115, 6510, 236696280, 2, 115836, 5793, 550538601, 5804, 4595317, 5293, 16},
      '{31982, 56006, 2935, 0, 3, 1528, 1697710, 178833073, 19506, 397, 23182, 6},
      '{37923, 51204, 932, 1706, 3, 318, 64'd41671735377, 2, 10505, 276, 20045, 21},
      '{10423, 6571, 333, 1495, 5, 15825, 556480896, 902780, -30470, -17, -18697, 15},
      '{36262, 46090, 1627142, 21971879, 4, 1675846, 64'd17158929025, 50274, -24442, -1446183,
        -27049, 19},
      '{18340, 60291, 1215, 515498016, 3, 31, 1146169, 319, -7825, -6160231, -543, 3},
      '{13701, 9145, 72, 24870, 2, 6240172, 64'd394870420153, 118200, 12224, 110207, 28459, 26},
      '{43357, 52074, 149, 2579, 2, 36899, 1071308899, 1009736, -197, -9739, -16717, 21},
      '{37295, 64660, 1165899949, 757259, 7, 2437, 0, 64'd4459103149, 18336, 147350, 21917, 18},
      '{63226, 43529, 0, 2046331, 2, 6580888, 1, 49, -22539, -8388607, -32767, 0},
      '{11622, 3522, 130375, 23, 5, 7, 1810, 64'd7322283856, 5143, 0, 32173, 0},
      '{25742, 39660, 6906932, 118603498, 6, 723045008, 953033, 513760672, -19136, -6639594,
        -21584, 17},
      '{17307, 8958, 60, 1, 2, 710, 25497150, 0, 5724, 13, 31822, 13},
      '{29611, 41529, 488, 0, 8, 1, 3581737, 5, 23317, 0, 24671, 7},
      '{30108, 62050, 3, 3151411, 4, 320018389, 64'd896169965133, 249946459, -21769, -8315417,
        -1513, 21},
      '{62448, 1576, 0, 292, 8, 10, 15939, 1406291, 10368, 0, 32767, 0},
      '{22549, 14501, 6, 753626, 9, 1, 64'd538080725084, 72, 27579, 123, 19388, 24},
      '{10857, 36961, 171532753, 248225, 7, 21218, 104, 931037, 24959, 912, 21948, 10},
      '{30657, 39202, 244, 260251717, 3, 234, 4, 7, 2906, 6988203, 9455, 1},
      '{29924, 36040, 12, 244, 7, 87188, 64'd149948868247, 568, 32044, 341, 26818, 22},
      '{36703, 14220, 44652840, 3886116, 9, 584468, 64'd5633182912, 1159, -3543, -888, -24074,
        20},
      '{7021, 3934, 436349991, 236008374, 10, 21, 299747222, 64'd90695209975, 22151, 5407, 24108,
        21},
      '{574, 41687, 21, 4027, 2, 915, 3232421, 126141, -29525, -706, -21221, 12},
      '{18928, 36332, 3, 37939, 5, 64'd3567061889, 64'd100463521847, 64'd20107931755, -31011,
        -6017103, -2842, 21},
      '{25064, 49871, 3792202, 480560, 2, 19, 834, 7, 32368, 166533, 28527, 5},
      '{63833, 56896, 23594157, 26019, 5, 2603971, 64'd205485428492, 44, -8621, -185494, -22457,
        23},
      '{9850, 17719, 130410532, 16831935, 4, 569462, 9, 431516, -18054, -193234, -31418, 16},
      '{3211, 30508, 423, 17759, 9, 1073717, 3752836, 64'd959325063205, -26876, -740, -26141, 16},
      '{49315, 519, 786, 1187, 8, 242971719, 64'd407698564483, 103, -29303, -3419, -29732, 23},
      '{12394, 62110, 764, 6545, 7, 364778, 634574996, 577, -21419, -22007, -27275, 16},
      '{46229, 40131, 557277895, 1081, 9, 33295776, 64'd309792442727, 7297, -26760, -25780,
        -16444, 22},
      '{64250, 55144, 536299, 1104092, 5, 482916, 779775, 0, 17215, 100123, 24931, 5},
      '{20439, 25279, 70595367, 16011403, 9, 156196290, 3105, 114337, -5572, -81544, -25305, 19},
      '{32556, 57453, 451420, 4952, 8, 357083, 23, 900727, 29988, 3765, 24540, 2},
      '{42779, 39726, 7509, 7, 4, 2858131, 9, 231, -18636, -513581, -32767, 0},
      '{57705, 46805, 19143332, 0, 5, 33244, 14, 1, 14267, 982, 24808, 3},
      '{34445, 34487, 441608449, 275550545, 5, 130062602, 345651, 64'd32874233841, -2050,
        -5076825, -23631, 25},
      '{53236, 1498, 23, 1293, 5, 543766782, 2703, 1851900341, 10454, 157300, 25976, 12},
      '{49010, 30630, 149, 230, 6, 9224780, 3462393, 64'd93048352655, 20786, 45806, 23733, 15},
      '{45746, 44052, 0, 150231, 4, 0, 1121267, 294, -23979, -9197, -31302, 5},
      '{40528, 48012, 15615966, 251458, 3, 13, 64'd4440453213, 37403, 14320, 22505, 17120, 17},
      '{33804, 42468, 3073089, 23323530, 4, 32, 951338, 186, -15141, -850734, -20770, 10},
      '{28965, 54480, 1, 50535, 9, 64'd3790688463, 92968, 6452, 22476, 6012681, 10793, 1},
      '{29225, 50807, 0, 694638, 5, 607709, 1798, 16929559, 26190, 46001, 21471, 3}
  };
  // verilog_format: on

  // Computed by an independent implementation of the specification's pseudo-code
  // {h, A, B, s, u, h'}
  // verilog_format: off
  longint update_table[UpdateCount][6] = '{
      '{0, 5, 0, 0, -3, -15},
      '{-8388608, 0, 1, 0, 1, -8388480},
      '{-8388608, 0, 32767, 0, -32768, -8388608},
      '{-8388608, 0, -32767, 5, 32767, -8388608},
      '{8388607, 8388607, 0, 0, 32767, 8388607},
      '{-8388608, -8388607, 0, 0, 32767, -8388608},
      '{100, 0, 0, 1, 0, 100},
      '{100, -3, 0, 1, 1, 99},
      '{100, -1, 0, 1, 1, 100},
      '{100, 1, 0, 1, 1, 101},
      '{100, 3, 0, 1, 1, 102},
      '{100, -5, 0, 2, 1, 99},
      '{-7, 8388607, 32767, 63, 32767, -7},
      '{-7, -8388607, -32767, 63, -32768, -7},
      '{12345, -8388607, -32767, 62, -32768, 12345},
      '{12345, 1048576, -32767, 30, -32768, 12313},
      '{-8388608, 8388607, 32767, 0, 1, -1},
      '{-8388608, -8388607, -32767, 0, 1, -8388608},
      '{8388607, -8388607, -32767, 7, -32768, 8388607},
      '{-3000000, 4000000, -20000, 16, -20000, -3941306},
      '{-5728768, -4667192, 21223, 14, 24916, -8388608},
      '{3564362, -6775141, -4565, 21, -25239, 3648888},
      '{-3980484, -1985044, 1948, 16, 3438, -4078412},
      '{-1620846, -3595249, 1340, 10, 15414, -8388608},
      '{-5903990, -1801460, 31448, 51, -14259, -5903990},
      '{-655228, 1455195, -13673, 15, 24345, 324346},
      '{-2741034, 5325930, 8973, 26, 32075, -2738309},
      '{2907503, 2991405, -21157, 4, -19582, -8388608},
      '{-4397080, 5024089, -3473, 4, -6693, -8388608},
      '{-3313854, 7623045, -32042, 20, 30199, -3140972},
      '{136577, 3752540, -21390, 26, 17774, 137559},
      '{-5772126, 7286235, 21894, 15, -18610, -8388608},
      '{-2111093, 6385391, 13272, 24, 32096, -2098059},
      '{771812, 4693205, 24333, 31, 29008, 771879},
      '{-1660725, 4551140, -5786, 14, 748, -1459640},
      '{8043801, 7013436, -12654, 12, 13545, 8388607},
      '{5878643, -7990916, 28170, 28, 7767, 5878485},
      '{-7243503, -4705759, -7985, 23, -12510, -7235169},
      '{7249959, -7376915, -6767, 28, 32224, 7248984},
      '{7296928, -6040597, 7002, 57, -3676, 7296928},
      '{3933756, 1486306, 23458, 13, -11639, -178478},
      '{6343562, 6876888, -979, 17, 14507, 7094205},
      '{6275483, -2693228, -23513, 14, 10403, 3135823},
      '{3727723, -3726457, 2059, 16, 10746, 3135896},
      '{-2326101, 6081872, 27496, 26, 26737, -2323289},
      '{3868398, 694913, 30143, 25, 19405, 3869829},
      '{5555528, 234696, -17963, 23, -26614, 5559614},
      '{-7708227, -4847242, 4122, 44, -25787, -7708227},
      '{-6951704, 4516384, 17420, 15, 12624, -4499870},
      '{3289820, 5635903, -22086, 16, 4127, 3574912}
  };
  // verilog_format: on

  // Computed by an independent implementation of the specification's pseudo-code
  // {x, d, missing, freeze, bypass, event, MU, KA, DELTA, EPS, FAR_FLOOR,
  //  y, e, sout, CH_STATE, CH_POWER, CH_L1, Q, E, M, A, B, s}
  // Events: 1 clear request, 2 restart narrowband, 3 restart wideband
  // verilog_format: off
  longint trace_table[TraceCount][23] = '{
      '{-8007, -6, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 0, -6, -6, 27, 16028012, 0, 0,
        64112049, 8007, -797, -25512, 12},
      '{-889, -6014, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 0, -6014, -6014, 10, 16225592,
        0, 0, 64902370, 8007, -771, -24666, 2},
      '{12737, 2027, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 97, 1930, 1930, 2, 56783384,
        428676, 3456527, 227133539, 12737, 112407, 17098, 13},
      '{4214, 8819, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 2479, 6340, 6340, 2, 61222833,
        503239, 29646437, 244891335, 12737, 147652, 19150, 13},
      '{5406, -1194, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 1378, -2572, -2572, 2,
        52501030, 805141, 9504957, 210004122, 12737, -285692, -23193, 14},
      '{15372, 4270, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 1693, 2577, 2577, 2, 111378046,
        752435, 21699335, 445512185, 15372, 257659, 22377, 15},
      '{-19364, 10284, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 2587, 7697, 7697, 2,
        164561378, 796943, 90796566, 658245512, 19364, 328084, 26909, 15},
      '{-2942, -19009, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -7124, -11885, -11885, 2,
        162285770, 847608, 135153880, 649143080, 19364, -411610, -31743, 15},
      '{-17862, 6133, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -880, 7013, 7013, 2,
        234742322, 1188339, 39061818, 938969288, 19364, 396727, 21840, 15},
      '{1535, -14825, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -8060, -6765, -6765, 2,
        176256782, 1196096, 150760310, 705027129, 19364, -527881, -28876, 16},
      '{-8827, 6714, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 2388, 4326, 4326, 2, 101994640,
        1375688, 32338318, 407978562, 17862, 491001, 23353, 15},
      '{13192, -9362, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -5689, -3673, -3673, 2,
        143338015, 1520135, 54722301, 573352062, 17862, -576546, -24821, 16},
      '{17338, 0, 1, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 8370, -8370, -8370, 6, 138726815,
        1680177, 119320385, 554907262, 17338, -499976, -19474, 15},
      '{-281, 7495, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 7375, 120, 120, 18, 138157499,
        1680177, 200713704, 552629998, 17338, 679200, 26452, 22},
      '{-702, -4332, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -2003, -2329, -2329, 2,
        118801718, 1681487, 54449941, 475206873, 17338, -428463, -16676, 16},
      '{8679, 1740, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 122, 1618, 1618, 2, 94125762,
        1703886, 15024727, 376503050, 17338, 493085, 18941, 16},
      '{-15966, 6720, 0, 1, 0, 0, 16384, 32768, 65536, 8192, 8192, 5510, 1210, 1210, 18,
        82702490, 1703886, 50312548, 330809962, 15966, 574674, 22073, 17},
      '{14772, -14996, 0, 1, 0, 0, 16384, 32768, 65536, 8192, 8192, -11041, -3955, -3955, 18,
        137235746, 1703886, 164357001, 548942985, 15966, -800640, -30759, 17},
      '{878, 17521, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 12334, 5187, 5187, 2, 137305266,
        1848061, 184011903, 549221065, 15966, 515052, 18240, 16},
      '{-15043, -6271, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -2773, -3498, -3498, 2,
        175046968, 2033630, 69132645, 700187873, 15966, -975504, -31400, 17},
      '{0, -9729, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -9150, -579, -579, 2, 111318679,
        2082453, 165196997, 445274717, 15043, -573210, -18016, 19},
      '{0, 5087, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 3620, 1467, 1467, 2, 56765683,
        2092828, 53619047, 227062733, 15043, 911557, 28514, 17},
      '{0, -1891, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -1019, -872, -872, 2, 56572962,
        2145711, 15313774, 226291849, 15043, -836248, -25516, 17},
      '{15965, -15, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -395, 380, 380, 2, 63720306,
        2176053, 6290210, 254881225, 15965, 747080, 22476, 18},
      '{-11752, 11948, 0, 0, 1, 0, 16384, 32768, 65536, 8192, 8192, 10981, 967, 11948, 50,
        98247682, 2176053, 174073930, 392990729, 15965, 999152, 30060, 19},
      '{11359, -14134, 0, 0, 1, 0, 16384, 32768, 65536, 8192, 8192, -12318, -1816, -14134, 50,
        130504402, 2176053, 162183163, 522017610, 15965, -870204, -26183, 18},
      '{15549, 14417, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 11864, 2553, 2553, 2,
        190947252, 2247852, 154436457, 763789011, 15965, 1047208, 30501, 18},
      '{14234, 6370, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 6345, 25, 25, 2, 177878635,
        2315521, 224384413, 711514542, 15549, 1154200, 32631, 25},
      '{-12939, 6887, 0, 0, 0, 1, 16384, 32768, 65536, 8192, 8192, 0, 6887, 6887, 10, 185205689,
        0, 0, 740822759, 15549, 623, 19944, 5},
      '{-1560, -12531, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 543, -13074, -13074, 2,
        153557369, 263222, 19258296, 614229478, 15549, -91760, -22668, 12},
      '{18449, 4953, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -688, 5641, 5641, 2, 178205919,
        462782, 25364482, 712823678, 18449, 165506, 23329, 14},
      '{-10351, 12709, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 2057, 10652, 10652, 2,
        154340030, 415747, 37484268, 617360123, 18449, 133524, 20945, 13},
      '{2981, -14084, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -3582, -10502, -10502, 2,
        114707190, 737768, 49795247, 458828763, 18449, -352391, -31208, 14},
      '{-16557, 8013, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 2218, 5795, 5795, 2,
        182632353, 1118581, 42694497, 730529412, 18449, 379029, 22161, 15},
      '{-7328, -14722, 0, 0, 0, 3, 16384, 32768, 65536, 8192, 8192, 0, -14722, -14722, 27,
        6712448, 0, 0, 53699584, 7328, -563, -32767, 0},
      '{9222, 395, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 0, 395, 395, 10, 17343108, 0, 0,
        138744868, 9222, 379, 24267, 6},
      '{-19213, 7254, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -173, 7427, 7427, 2, 63485529,
        24501, 2835059, 507884237, 19213, 3466, 17113, 9},
      '{-18363, -18384, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 771, -19155, -19155, 2,
        105635500, 220823, 34848799, 845084006, 19213, -47419, -27881, 12},
      '{-4944, -6185, 1, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -1842, -4343, -4343, 6,
        108690892, 486515, 47848498, 869527142, 19213, -118719, -31843, 15},
      '{-5817, 50, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -805, 855, 855, 18, 112920578,
        486515, 17601647, 903364631, 19213, 77871, 20887, 16},
      '{-32768, -5002, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -3491, -1511, -1511, 2,
        247138306, 479777, 101353091, 1977106455, 32768, -75408, -20510, 17},
      '{1767, -32768, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -3148, -29620, -29620, 2,
        247528593, 509879, 115498813, 1980228744, 32768, -88238, -22583, 13},
      '{-5838, 11490, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 89, 11401, 11401, 2,
        245076425, 1011800, 33379767, 1960611404, 32768, 155806, 20141, 14},
      '{18409, -9096, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -628, -8468, -8468, 2,
        276807175, 1102273, 64231473, 64'd2214457401, 32768, -182326, -21637, 15},
      '{4738, 16010, 0, 0, 0, 0, 49152, 8192, 1024, 256, 8192, 5181, 10829, 10829, 2, 233470834,
        1148497, 153628049, 1867766676, 32768, 31752, 25367, 13},
      '{9424, -3301, 0, 0, 0, 0, 49152, 8192, 1024, 256, 8192, 2010, -5311, -5311, 2, 202422335,
        1788145, 53582744, 1619378683, 32768, -53265, -27331, 13},
      '{14779, 7755, 0, 0, 0, 0, 49152, 8192, 1024, 256, 8192, 5480, 2275, 2275, 2, 226669298,
        1646315, 82381222, 1813354388, 32768, 30490, 16993, 14},
      '{13529, 8550, 0, 0, 0, 0, 49152, 8192, 1024, 256, 8192, 6261, 2289, 2289, 2, 245318842,
        1862421, 152005204, 1962550740, 32768, 40862, 20130, 15},
      '{-11010, 6428, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 6928, -500, -500, 2,
        126253627, 1994975, 164808402, 1010029016, 18409, -458937, -30117, 20},
      '{-16703, -10911, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -8807, -2104, -2104, 2,
        160737117, 1986976, 138608573, 1285896936, 18409, -470967, -31025, 18},
      '{19845, -7138, 0, 1, 0, 1, 16384, 32768, 65536, 8192, 8192, 0, -7138, -7138, 27,
        205704839, 0, 0, 1645638717, 19845, -290, -18615, 5},
      '{4031, 19067, 0, 0, 1, 0, 16384, 32768, 65536, 8192, 8192, 0, 19067, 19067, 59, 165374549,
        0, 0, 1322996397, 19845, 483, 30918, 4},
      '{3810, -5655, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 0, -5655, -5655, 10, 164382981,
        0, 0, 1315063853, 19845, -288, -18450, 5},
      '{18507, 4008, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -224, 4232, 4232, 2, 196095140,
        209544, 18974953, 1568761126, 19845, 47295, 29293, 14},
      '{-8091, 13083, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 2147483647, 427, 12656, 12656, 0,
        176975820, 185735, 9333399, 1415806566, 19845, 24150, 16855, 11},
      '{-7114, -11773, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 2147483647, -551, -11222, -11222,
        16, 160422715, 185735, 17404259, 1283381721, 19845, -33945, -23693, 12},
      '{13858, -313, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 679, -992, -992, 18, 169275723,
        185735, 16625969, 1354205785, 19845, -23997, -16747, 15},
      '{761, 11762, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -240, 12002, 12002, 2,
        134474337, 169191, 3768400, 1075794697, 19845, 35642, 27279, 11},
      '{19023, -4938, 0, 0, 0, 2, 16384, 32768, 65536, 8192, 8192, 0, -4938, -4938, 27, 90468632,
        0, 0, 361874529, 19023, -914, -29256, 5},
      '{13441, 15764, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 0, 15764, 15764, 10,
        135633752, 0, 0, 542535010, 19023, 973, 31162, 4},
      '{-9425, 3874, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, 935, 2939, 2939, 2, 157841408,
        493554, 33558323, 631365635, 19023, 168326, 22254, 15},
      '{-5659, -9171, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -1867, -7304, -7304, 2,
        165847479, 543466, 19406722, 663389916, 19023, -260775, -31327, 14},
      '{-6883, 577, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -2338, 2915, 2915, 2, 87222769,
        817180, 20510512, 348891076, 13441, 358043, 28637, 15},
      '{-13630, -4476, 0, 0, 0, 0, 16384, 32768, 65536, 8192, 8192, -2299, -2177, -2177, 2,
        88501873, 706554, 28078606, 354007495, 13630, -217768, -20141, 15}
  };
  // verilog_format: on

  // Computed by an independent implementation of the specification's pseudo-code
  int trace_final_coef[TraceTaps] = '{
      735811, 1711821, -276940, -101645, 2762, -199045, -66342, 5311
  };

  // Computed by an independent implementation of the specification's pseudo-code
  localparam int AccumulatorSaturatedY = 5;
  localparam int AccumulatorExactY = 6;

  function automatic void check(string what, longint got, longint expected);
    if (got == expected) begin
      passed++;
    end else begin
      failed++;
      $display("  FAIL %s: got %0d, expected %0d", what, got, expected);
    end
  endfunction

  function automatic void check_true(string what, bit condition);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("  FAIL %s", what);
    end
  endfunction

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int uniform(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  // Draw a roughly Gaussian far-end sample, a multiple of four
  function automatic int far_sample(int spread);
    int sum;
    sum = 0;
    for (int i = 0; i < 4; i++) sum += uniform(-spread, spread);
    if (sum > 32764) sum = 32764;
    if (sum < -32764) sum = -32764;
    return sum & ~3;
  endfunction

  function automatic bit same_coefs(mh_ref_channel channel, int saved[ShippedTaps]);
    for (int l = 0; l < ShippedTaps; l++) begin
      if (channel.coef(l) != saved[l]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void save_coefs(mh_ref_channel channel, output int saved[ShippedTaps]);
    for (int l = 0; l < ShippedTaps; l++) saved[l] = channel.coef(l);
  endfunction

  // Form y from stored taps and the testbench's own copy of the far end
  function automatic int held_y(int saved[ShippedTaps], int far[HistoryDepth], int newest,
                                int taps);
    longint acc;
    acc = 0;
    for (int l = 0; l < taps; l++) begin
      acc += longint'(saved[l]) * longint'(far[(newest-l)&(HistoryDepth-1)]);
    end
    acc = (acc + (64'sd1 <<< 22)) >>> 23;
    if (acc > 32767) acc = 32767;
    if (acc < -32768) acc = -32768;
    return int'(acc);
  endfunction

  task automatic test_recip();
    int unsigned r;
    int unsigned k;
    int failed_before;
    failed_before = failed;
    $display("reciprocal: %0d vectors", RecipCount);
    for (int i = 0; i < RecipCount; i++) begin
      mh_ref_recip(recip_table[i][0], r, k);
      check($sformatf("recip(%0d) r", recip_table[i][0]), r, recip_table[i][1]);
      check($sformatf("recip(%0d) k", recip_table[i][0]), k, recip_table[i][2]);
    end
    $display("reciprocal: %0d failed", failed - failed_before);
  endtask

  task automatic test_step();
    mh_ref_cfg_t cfg;
    int step_a;
    int step_b;
    int step_shift;
    int failed_before;
    failed_before = failed;
    $display("step scalars: %0d vectors", StepCount);
    for (int i = 0; i < StepCount; i++) begin
      cfg = mh_ref_default_cfg();
      cfg.mu = int'(step_table[i][0]);
      cfg.ka = int'(step_table[i][1]);
      cfg.delta = int'(step_table[i][2]);
      cfg.eps = int'(step_table[i][3]);
      mh_ref_step(cfg, int'(step_table[i][4]), step_table[i][5], step_table[i][6], step_table[i][7],
                  int'(step_table[i][8]), step_a, step_b, step_shift);
      check($sformatf("step vector %0d A", i), step_a, step_table[i][9]);
      check($sformatf("step vector %0d B", i), step_b, step_table[i][10]);
      check($sformatf("step vector %0d s", i), step_shift, step_table[i][11]);
    end
    $display("step scalars: %0d failed", failed - failed_before);
  endtask

  task automatic test_update();
    int updated;
    int failed_before;
    failed_before = failed;
    $display("tap update: %0d vectors and hand-worked corners", UpdateCount);
    for (int i = 0; i < UpdateCount; i++) begin
      updated = mh_ref_update_tap(
          int'(update_table[i][0]),
          int'(update_table[i][1]),
          int'(update_table[i][2]),
          int'(update_table[i][3]),
          int'(update_table[i][4])
      );
      check($sformatf("update vector %0d", i), updated, update_table[i][5]);
    end

    // Take |-2^23| as 2^23, so B * m = 256 * 2^23 and g = 2^15
    check("update |-2^23|", mh_ref_update_tap(CoefMinValue, 0, 256, 0, 1), CoefMinValue + 32768);

    // Floor the shifts of negative values
    check("update round -3/2", mh_ref_update_tap(0, -3, 0, 1, 1), -1);
    check("update round -1/2", mh_ref_update_tap(0, -1, 0, 1, 1), 0);
    check("update round 1/2", mh_ref_update_tap(0, 1, 0, 1, 1), 1);
    check("update t >>> 16 of -1", mh_ref_update_tap(1, 0, -1, 0, 1), 0);

    // Saturate the new coefficient at both ends
    check("update saturates high", mh_ref_update_tap(CoefMaxValue, CoefMaxValue, 0, 0, 32767),
          CoefMaxValue);
    check("update saturates low", mh_ref_update_tap(CoefMinValue, CoefMaxValue, 0, 0, -32768),
          CoefMinValue);
    $display("tap update: %0d failed", failed - failed_before);
  endtask

  task automatic test_trace();
    mh_ref_channel channel;
    mh_ref_cfg_t cfg;
    mh_ref_result_t r;
    string label;
    int failed_before;
    failed_before = failed;
    $display("channel trace: %0d samples at MAX_TAPS %0d", TraceCount, TraceTaps);
    channel = new(TraceTaps);
    for (int n = 0; n < TraceCount; n++) begin
      // Apply the event at the strobe
      case (trace_table[n][5])
        1: channel.request_clear();
        2: channel.restart(1'b0);
        3: channel.restart(1'b1);
        default: ;
      endcase

      cfg.mu = int'(trace_table[n][6]);
      cfg.ka = int'(trace_table[n][7]);
      cfg.delta = int'(trace_table[n][8]);
      cfg.eps = int'(trace_table[n][9]);
      cfg.far_floor = int'(trace_table[n][10]);
      channel.process(shortint'(trace_table[n][0]), shortint'(trace_table[n][1]),
                      trace_table[n][2][0], trace_table[n][3][0], trace_table[n][4][0], cfg, r);

      label = $sformatf("trace sample %0d", n);
      check({label, " y"}, r.y, trace_table[n][11]);
      check({label, " e"}, r.e, trace_table[n][12]);
      check({label, " sout"}, r.sout, trace_table[n][13]);
      check({label, " CH_STATE"}, r.state, trace_table[n][14]);
      check({label, " CH_POWER"}, r.power, trace_table[n][15]);
      check({label, " CH_L1"}, r.l1_reg, trace_table[n][16]);
      check({label, " Q"}, longint'(r.weighted), trace_table[n][17]);
      check({label, " E"}, longint'(r.energy), trace_table[n][18]);
      check({label, " M"}, r.max_abs, trace_table[n][19]);
      check({label, " A"}, r.step_a, trace_table[n][20]);
      check({label, " B"}, r.step_b, trace_table[n][21]);
      check({label, " s"}, r.step_shift, trace_table[n][22]);
      check({label, " mode field"}, r.mode, (trace_table[n][14] >> `MH_STATE_MODE_LSB) & 3);
    end
    for (int l = 0; l < TraceTaps; l++) begin
      check($sformatf("trace final tap %0d", l), channel.coef(l), trace_final_coef[l]);
    end
    $display("channel trace: %0d failed", failed - failed_before);
  endtask

  // Compare E >> lg with the floor at and just below equality
  task automatic test_far_floor();
    mh_ref_channel channel;
    mh_ref_cfg_t cfg;
    mh_ref_result_t r;
    int failed_before;
    failed_before = failed;
    $display("far-end floor: activity at the floor on four taps");
    cfg = mh_ref_default_cfg();
    channel = new(TraceTaps);

    // Set the floor to 200^2 >> 2
    cfg.far_floor = 10000;
    channel.process(16'sd200, 16'sd0, 1'b0, 1'b0, 1'b0, cfg, r);
    check("CH_POWER at the floor", r.power, 10000);
    check("floor reached is active", r.far_active, 1);
    check("floor reached CH_STATE bit", r.state[`MH_STATE_FAR_ACTIVE], 1);
    channel.process(16'sd0, 16'sd0, 1'b0, 1'b0, 1'b0, cfg, r);
    check("pass after an active sample", r.mode, ModeClear);

    // Raise the floor by one
    cfg.far_floor = 10001;
    channel.process(16'sd0, 16'sd0, 1'b0, 1'b0, 1'b0, cfg, r);
    check("pass after a second active sample", r.mode, ModeAdapt);
    check("floor missed by one is inactive", r.far_active, 0);
    check("floor missed CH_STATE bit", r.state[`MH_STATE_FAR_ACTIVE], 0);
    channel.process(16'sd0, 16'sd0, 1'b0, 1'b0, 1'b0, cfg, r);
    check("pass after an inactive sample", r.mode, ModeHold);

    // Let the only loud sample leave the four-tap window
    channel.process(16'sd0, 16'sd0, 1'b0, 1'b0, 1'b0, cfg, r);
    check("energy after the window passes", longint'(r.energy), 0);
    check("max |x| after the window passes", r.max_abs, 0);
    $display("far-end floor: %0d failed", failed - failed_before);
  endtask

  // Cancel a single-tap echo of white noise and measure ERLE every 10 ms
  task automatic test_erle(string name, mh_ref_channel channel, bit wideband, int delay,
                           int gain_shift, int samples, output int far[HistoryDepth],
                           output int newest);
    mh_ref_cfg_t cfg;
    mh_ref_result_t r;
    int window;
    int x;
    int echo;
    int noise;
    int d;
    real echo_power;
    real residual_power;
    real sin_power;
    real error_power;
    real erle;
    real conventional;
    window = wideband ? 160 : 80;
    cfg = mh_ref_default_cfg();
    channel.restart(wideband);
    foreach (far[i]) far[i] = 0;
    echo_power = 0.0;
    residual_power = 0.0;
    sin_power = 0.0;
    error_power = 0.0;
    erle = 0.0;
    $display("%s: delay %0d taps, ERL %0d dB, %0d samples", name, delay, 6 * gain_shift, samples);
    for (int n = 0; n < samples; n++) begin
      // Build the plant sample
      x = far_sample(3547);
      newest = n & (HistoryDepth - 1);
      far[newest] = x;
      echo = (n >= delay) ? (far[(n-delay)&(HistoryDepth-1)] >>> gain_shift) : 0;
      noise = uniform(-22, 22);
      d = echo + noise;
      channel.process(shortint'(x), shortint'(d), 1'b0, 1'b0, 1'b0, cfg, r);

      // Accumulate the 10 ms window
      echo_power += real'(echo) * real'(echo);
      residual_power += real'(int'(r.e) - noise) * real'(int'(r.e) - noise);
      sin_power += real'(d) * real'(d);
      error_power += real'(r.e) * real'(r.e);
      if ((n + 1) % window == 0) begin
        erle = (residual_power > 0.0) ? 10.0 * $log10(echo_power / residual_power) : 99.0;
        conventional = (error_power > 0.0) ? 10.0 * $log10(sin_power / error_power) : 99.0;
        if ((n + 1) % (window * 10) == 0) begin
          $display("  %s: %5.2f s  ERLE %6.2f dB  Sin/error %6.2f dB  mode %0d", name,
                   real'(n + 1) / real'(window * 100), erle, conventional, r.mode);
        end
        echo_power = 0.0;
        residual_power = 0.0;
        sin_power = 0.0;
        error_power = 0.0;
      end
    end
    check_true($sformatf("%s ERLE %.2f dB after 1 s at least %.0f dB", name, erle, ErleTarget),
               erle >= ErleTarget);
  endtask

  // Freeze, bypass, clear and missing sample on a converged channel
  task automatic test_modes(mh_ref_channel channel, int far[HistoryDepth], int newest);
    mh_ref_cfg_t cfg;
    mh_ref_result_t r;
    int saved[ShippedTaps];
    int moved[ShippedTaps];
    int x;
    shortint d;
    int failed_before;
    bit all_hold;
    bit all_y;
    bit all_sout;
    bit all_zero;
    bit tail_kept;
    int sample_count;
    failed_before = failed;
    cfg = mh_ref_default_cfg();
    sample_count = newest;
    $display("modes: freeze, bypass, clear and missing on the converged narrowband channel");

    // Freeze for 200 samples on a new echo path
    save_coefs(channel, saved);
    all_hold = 1'b1;
    all_y = 1'b1;
    for (int n = 0; n < 200; n++) begin
      sample_count++;
      newest = sample_count & (HistoryDepth - 1);
      x = far_sample(3547);
      far[newest] = x;
      d = shortint'((far[(sample_count-50)&(HistoryDepth-1)] >>> 1) + uniform(-22, 22));
      channel.process(shortint'(x), d, 1'b0, 1'b1, 1'b0, cfg, r);
      if (r.mode != ModeHold || r.disabled) all_hold = 1'b0;
      if (r.y != held_y(saved, far, newest, channel.taps)) all_y = 1'b0;
    end
    check_true("frozen passes are HOLD", all_hold);
    check_true("frozen y uses the stored taps", all_y);
    check_true("frozen channel keeps every coefficient", same_coefs(channel, saved));

    // Bypass for 200 samples, alone and together with freeze
    all_hold = 1'b1;
    all_y = 1'b1;
    all_sout = 1'b1;
    for (int n = 0; n < 200; n++) begin
      sample_count++;
      newest = sample_count & (HistoryDepth - 1);
      x = far_sample(3547);
      far[newest] = x;
      d = shortint'((far[(sample_count-50)&(HistoryDepth-1)] >>> 1) + uniform(-22, 22));
      channel.process(shortint'(x), d, 1'b0, n[0], 1'b1, cfg, r);
      if (r.mode != ModeHold || !r.disabled || !r.state[`MH_STATE_DISABLED]) all_hold = 1'b0;
      if (r.y != held_y(saved, far, newest, channel.taps)) all_y = 1'b0;
      if (r.sout != d) all_sout = 1'b0;
    end
    check_true("bypassed passes are HOLD and disabled", all_hold);
    check_true("bypassed y uses the stored taps", all_y);
    check_true("bypassed Sout is Sin", all_sout);
    check_true("bypassed channel keeps every coefficient", same_coefs(channel, saved));

    // Adapt again on the pass after a bypassed sample
    sample_count++;
    newest = sample_count & (HistoryDepth - 1);
    x = far_sample(3547);
    far[newest] = x;
    channel.process(shortint'(x), 16'sd0, 1'b0, 1'b0, 1'b0, cfg, r);
    check("pass after bypass mode", r.mode, ModeAdapt);
    check_true("adapting pass writes coefficients", !same_coefs(channel, saved));

    // Missing sample adapts itself but freezes the next pass
    channel.process(16'sd0, 16'sd0, 1'b1, 1'b0, 1'b0, cfg, r);
    check("missing sample mode", r.mode, ModeAdapt);
    check("missing sample flag", r.missing, 1);
    check("missing sample CH_STATE bit", r.state[`MH_STATE_MISSING], 1);
    save_coefs(channel, saved);
    channel.process(16'sd1000, 16'sd0, 1'b0, 1'b0, 1'b0, cfg, r);
    check("pass after missing sample mode", r.mode, ModeHold);
    check("pass after missing sample flag", r.missing, 0);
    check_true("pass after missing sample keeps coefficients", same_coefs(channel, saved));
    channel.process(16'sd1000, 16'sd0, 1'b0, 1'b0, 1'b0, cfg, r);
    check("second pass after missing sample mode", r.mode, ModeAdapt);

    // Clear request held by freeze and bypass, then performed
    for (int l = channel.taps; l < ShippedTaps; l++) channel.load_coef(l, 12345);
    save_coefs(channel, saved);
    channel.request_clear();
    channel.process(16'sd2000, 16'sd777, 1'b0, 1'b1, 1'b0, cfg, r);
    check("clear-pending frozen mode", r.mode, ModeHoldZero);
    check("clear-pending frozen y", r.y, 0);
    check("clear-pending frozen e", r.e, 777);
    check("clear-pending frozen N", longint'(r.l1), 0);
    check("clear-pending frozen CH_STATE bit", r.state[`MH_STATE_CLEAR_PENDING], 1);
    check_true("clear-pending frozen keeps coefficients", same_coefs(channel, saved));
    channel.process(16'sd2000, -16'sd555, 1'b0, 1'b0, 1'b1, cfg, r);
    check("clear-pending bypassed mode", r.mode, ModeHoldZero);
    check("clear-pending bypassed y", r.y, 0);
    check("clear-pending bypassed sout", r.sout, -555);
    check_true("clear-pending bypassed keeps coefficients", same_coefs(channel, saved));
    channel.process(16'sd2000, 16'sd321, 1'b0, 1'b0, 1'b0, cfg, r);
    check("clearing pass mode", r.mode, ModeClear);
    check("clearing pass y", r.y, 0);
    check("clearing pass flag", r.clear_pending, 0);
    check("clearing pass CH_STATE bit", r.state[`MH_STATE_CLEAR_PENDING], 0);
    all_zero  = 1'b1;
    tail_kept = 1'b1;
    for (int l = 0; l < ShippedTaps; l++) begin
      if (l < channel.taps && channel.coef(l) != 0) all_zero = 1'b0;
      if (l >= channel.taps && channel.coef(l) != 12345) tail_kept = 1'b0;
    end
    check_true("clearing pass zeroes every tap of the length", all_zero);
    check_true("clearing pass leaves taps beyond the length", tail_kept);
    save_coefs(channel, moved);
    channel.process(16'sd2000, 16'sd4000, 1'b0, 1'b0, 1'b0, cfg, r);
    check("pass after clear mode", r.mode, ModeAdapt);
    check_true("pass after clear adapts", !same_coefs(channel, moved));
    $display("modes: %0d failed", failed - failed_before);
  endtask

  // History and energy after a restart on a channel full of old samples
  task automatic test_restart(mh_ref_channel channel, bit wideband, int samples);
    mh_ref_cfg_t cfg;
    mh_ref_result_t r;
    int inputs[4096];
    longint unsigned energy;
    int unsigned max_abs;
    int count;
    int x;
    int taps;
    int failed_before;
    bit energy_ok;
    bit max_ok;
    bit mode_ok;
    bit mask_ok;
    bit far_ok;
    failed_before = failed;
    cfg = mh_ref_default_cfg();

    // Fill the stored taps with garbage
    for (int l = 0; l < ShippedTaps; l++) channel.load_coef(l, uniform(CoefMinValue, CoefMaxValue));
    channel.restart(wideband);
    taps = channel.taps;
    $display("restart: %0d samples after a restart to %0d taps", samples, taps);
    energy_ok = 1'b1;
    max_ok = 1'b1;
    mode_ok = 1'b1;
    mask_ok = 1'b1;
    far_ok = 1'b1;
    for (int j = 0; j < samples; j++) begin
      x = (j == 0) ? 8000 : (j % 97 == 5) ? -32768 : uniform(-3000, 3000);
      inputs[j] = x;
      channel.process(shortint'(x), shortint'(uniform(-300, 300)), 1'b0, 1'b0, 1'b0, cfg, r);

      // Sum the window of samples since the restart
      count   = (j + 1 < taps) ? j + 1 : taps;
      energy  = 0;
      max_abs = 0;
      for (int l = 0; l < count; l++) begin
        energy += longint'(inputs[j-l]) * longint'(inputs[j-l]);
        if ((inputs[j-l] < 0 ? -inputs[j-l] : inputs[j-l]) > max_abs) begin
          max_abs = inputs[j-l] < 0 ? -inputs[j-l] : inputs[j-l];
        end
      end
      if (r.energy != energy || r.power != energy >> $clog2(taps)) energy_ok = 1'b0;
      if (r.far_active != ((energy >> $clog2(taps)) >= cfg.far_floor)) far_ok = 1'b0;
      if (r.max_abs != max_abs) max_ok = 1'b0;

      // Expect HOLD_ZERO, then CLEAR, then ADAPT
      if (r.mode != ((j == 0) ? ModeHoldZero : (j == 1) ? ModeClear : ModeAdapt)) mode_ok = 1'b0;
      if (j <= 1 && r.y != 0) mode_ok = 1'b0;

      // Taps l >= j see only samples from before the restart, so stay zero
      if (j >= 1) begin
        for (int l = j; l < taps; l++) begin
          if (channel.coef(l) != 0) mask_ok = 1'b0;
        end
      end
    end
    check_true("restart energy matches the samples since restart", energy_ok);
    check_true("restart far-end activity follows the floor", far_ok);
    check_true("restart max |x| matches the samples since restart", max_ok);
    check_true("restart modes run HOLD_ZERO, CLEAR, ADAPT", mode_ok);
    check_true("restart masks old history from the update", mask_ok);
    check_true("restart adapts some tap", channel.coef(0) != 0);
    $display("restart: %0d failed", failed - failed_before);
  endtask

  // Bring a new channel to HOLD with nothing pending
  function automatic void settle(mh_ref_channel channel, mh_ref_cfg_t cfg);
    mh_ref_result_t r;
    channel.process(-16'sd32768, 16'sd0, 1'b0, 1'b0, 1'b0, cfg, r);
    channel.process(-16'sd32768, 16'sd0, 1'b0, 1'b0, 1'b0, cfg, r);
    check("settling pass mode", r.mode, ModeClear);
  endfunction

  task automatic test_saturation();
    mh_ref_channel channel;
    mh_ref_cfg_t cfg;
    mh_ref_result_t r;
    longint unsigned expected_l1;
    longint unsigned expected_weighted;
    int failed_before;
    failed_before = failed;
    cfg = mh_ref_default_cfg();
    $display("saturation: accumulator, y, e and |-2^15|");

    // Saturate the accumulator at +2^47-1, then bring it back into range
    channel = new(ShippedTaps);
    channel.restart(1'b1);
    settle(channel, cfg);
    for (int n = 0; n < ShippedTaps; n++) begin
      channel.process(-16'sd32768, 16'sd0, 1'b0, 1'b1, 1'b0, cfg, r);
    end
    for (int l = 0; l < 512; l++) channel.load_coef(l, CoefMinValue);
    for (int l = 512; l < ShippedTaps - 1; l++) channel.load_coef(l, CoefMaxValue);
    channel.load_coef(ShippedTaps - 1, CoefMaxValue - 896);
    channel.process(-16'sd32768, 16'sd0, 1'b0, 1'b1, 1'b0, cfg, r);
    check("accumulator pass mode", r.mode, ModeHold);
    check("accumulator saturated y", r.y, AccumulatorSaturatedY);
    check_true("accumulator case differs from the unsaturated sum",
               AccumulatorSaturatedY != AccumulatorExactY);
    check("accumulator e", r.e, -AccumulatorSaturatedY);
    check("max |-2^15|", r.max_abs, 32768);
    expected_l1 = 512 * 64'd8388608 + 511 * 64'd8388607 + 64'd8387711;
    expected_weighted = 512 * (64'd32768 * 64'd32768) + 511 * (64'd32767 * 64'd32768) +
        ((64'd8387711 * 64'd32768) >> 23) * 64'd32768;
    check("accumulator N", longint'(r.l1), longint'(expected_l1));
    check("accumulator Q", longint'(r.weighted), longint'(expected_weighted));
    check("accumulator E", longint'(r.energy), 1024 * 64'd1073741824);

    // Saturate y and e at both ends on a four-tap channel
    channel = new(TraceTaps);
    settle(channel, cfg);
    channel.load_coef(0, CoefMaxValue);
    channel.load_coef(1, CoefMaxValue);
    channel.load_coef(2, 0);
    channel.load_coef(3, 0);
    channel.process(16'sd32767, 16'sd0, 1'b0, 1'b1, 1'b0, cfg, r);
    channel.process(16'sd32767, -16'sd32768, 1'b0, 1'b1, 1'b0, cfg, r);
    check("y saturates high", r.y, 32767);
    check("e saturates low", r.e, -32768);
    channel.load_coef(0, CoefMinValue);
    channel.load_coef(1, CoefMinValue);
    channel.process(16'sd32767, 16'sd32767, 1'b0, 1'b1, 1'b0, cfg, r);
    check("y saturates low", r.y, -32768);
    check("e saturates high", r.e, 32767);
    channel.load_coef(1, 0);
    channel.process(-16'sd32768, 16'sd0, 1'b0, 1'b1, 1'b0, cfg, r);
    check("y of 2^38 saturates", r.y, 32767);
    check("max |-2^15| on four taps", r.max_abs, 32768);
    check("Q of 2^38", longint'(r.weighted), 64'd32768 * 64'd32768);
    $display("saturation: %0d failed", failed - failed_before);
  endtask

  initial begin
    mh_ref_channel narrowband;
    mh_ref_channel wideband;
    int far[HistoryDepth];
    int newest;
    passed = 0;
    failed = 0;
    random_state = 32'h1234_5678;

    test_recip();
    test_step();
    test_update();
    test_trace();
    test_far_floor();

    narrowband = new(ShippedTaps);
    test_erle("narrowband", narrowband, 1'b0, 320, 2, 8000, far, newest);
    test_modes(narrowband, far, newest);
    test_restart(narrowband, 1'b0, 600);
    test_restart(narrowband, 1'b1, 1100);

    wideband = new(ShippedTaps);
    test_erle("wideband", wideband, 1'b1, 640, 1, 16000, far, newest);

    test_saturation();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reference model self-test failed");
    $finish;
  end

endmodule
