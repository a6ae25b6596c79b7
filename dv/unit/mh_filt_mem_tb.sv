// Filter and memory unit testbench

`include "mh_defs.vh"

module mh_filt_mem_tb #(
    parameter integer NUM_CHANNELS = 32,
    parameter integer MAX_TAPS = 1024
);

  localparam integer PairW = 9;
  localparam integer ChannelW = `MH_CH_W;
  localparam integer MaxPairs = MAX_TAPS / 2;
  localparam integer RingSize = 2 * MAX_TAPS;
  localparam integer RingMask = RingSize - 1;
  localparam integer MaxErrors = 20;
  localparam longint RecordTimeout = 400;
  localparam longint WriteLatency = 9;

  localparam longint CoefMax = 64'sd8388607;
  localparam longint CoefMin = -64'sd8388608;
  localparam longint AccMax = 64'sd140737488355327;
  localparam longint AccMin = -64'sd140737488355328;

  // Sample and step policies
  localparam integer SampleRandom = 0;
  localparam integer SampleFullScale = 1;
  localparam integer SampleNegativeFull = 2;
  localparam integer SamplePositiveFull = 3;

  localparam integer StepRandom = 0;
  localparam integer StepGentle = 1;
  localparam integer StepSaturateUp = 2;
  localparam integer StepSaturateDown = 3;

  localparam integer ReadyAlways = 0;
  localparam integer ReadyRandom = 1;
  localparam integer ReadyLongStall = 2;

  localparam integer ModeRandom = 0;
  localparam integer ModeAdapt = 1;
  localparam integer ModeHold = 2;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // Unit buses, named as in the top level
  reg  [              31:0] chan_restart;
  reg                       job_valid;
  reg  [      `MH_CH_W-1:0] job_channel;
  reg                       job_subframe;
  reg                       job_wideband;
  reg  [  `MH_SAMPLE_W-1:0] job_rin;
  reg  [  `MH_SAMPLE_W-1:0] job_sin;
  reg                       job_missing;
  reg  [  `MH_STEP_A_W-1:0] step_a;
  reg  [  `MH_STEP_B_W-1:0] step_b;
  reg  [   `MH_SHIFT_W-1:0] step_shift;
  reg  [    `MH_MODE_W-1:0] step_mode;
  reg                       step_disable;
  reg                       rec_ready;

  wire [  `MH_SAMPLE_W-1:0] mem_oldest;
  wire                      mem_rd_valid;
  wire                      mem_rd_last;
  wire [    `MH_COEF_W-1:0] mem_coef0;
  wire [    `MH_COEF_W-1:0] mem_coef1;
  wire [  `MH_SAMPLE_W-1:0] mem_hist0;
  wire [  `MH_SAMPLE_W-1:0] mem_hist1;
  wire                      coef_wr_valid;
  wire [      `MH_CH_W-1:0] coef_wr_channel;
  wire [         PairW-1:0] coef_wr_pair;
  wire [    `MH_COEF_W-1:0] coef_wr_data0;
  wire [    `MH_COEF_W-1:0] coef_wr_data1;

  wire                      rec_valid;
  wire                      rec_taken;
  wire [      `MH_CH_W-1:0] rec_channel;
  wire                      rec_subframe;
  wire                      rec_wideband;
  wire [  `MH_SAMPLE_W-1:0] rec_rin;
  wire [  `MH_SAMPLE_W-1:0] rec_sin;
  wire [  `MH_SAMPLE_W-1:0] rec_oldest;
  wire [  `MH_SAMPLE_W-1:0] rec_y;
  wire [  `MH_SAMPLE_W-1:0] rec_e;
  wire [  `MH_SAMPLE_W-1:0] rec_sout;
  wire [      `MH_L1_W-1:0] rec_l1;
  wire [`MH_WEIGHTED_W-1:0] rec_weighted;
  wire [  `MH_SAMPLE_W-1:0] rec_max_abs;
  wire                      rec_missing;
  wire [    `MH_MODE_W-1:0] rec_mode;
  wire                      rec_disable;

  mh_mem #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_TAPS(MAX_TAPS)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .chan_restart(chan_restart),
      .job_valid(job_valid),
      .job_channel(job_channel),
      .job_wideband(job_wideband),
      .job_rin(job_rin),
      .mem_oldest(mem_oldest),
      .mem_rd_valid(mem_rd_valid),
      .mem_rd_last(mem_rd_last),
      .mem_coef0(mem_coef0),
      .mem_coef1(mem_coef1),
      .mem_hist0(mem_hist0),
      .mem_hist1(mem_hist1),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_channel(coef_wr_channel),
      .coef_wr_pair(coef_wr_pair),
      .coef_wr_data0(coef_wr_data0),
      .coef_wr_data1(coef_wr_data1)
  );

  mh_filt #(
      .MAX_TAPS(MAX_TAPS)
  ) u_filt (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_channel(job_channel),
      .job_subframe(job_subframe),
      .job_wideband(job_wideband),
      .job_rin(job_rin),
      .job_sin(job_sin),
      .job_missing(job_missing),
      .step_a(step_a),
      .step_b(step_b),
      .step_shift(step_shift),
      .step_mode(step_mode),
      .step_disable(step_disable),
      .mem_oldest(mem_oldest),
      .mem_rd_valid(mem_rd_valid),
      .mem_rd_last(mem_rd_last),
      .mem_coef0(mem_coef0),
      .mem_coef1(mem_coef1),
      .mem_hist0(mem_hist0),
      .mem_hist1(mem_hist1),
      .coef_wr_valid(coef_wr_valid),
      .coef_wr_channel(coef_wr_channel),
      .coef_wr_pair(coef_wr_pair),
      .coef_wr_data0(coef_wr_data0),
      .coef_wr_data1(coef_wr_data1),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_taken(rec_taken),
      .rec_channel(rec_channel),
      .rec_subframe(rec_subframe),
      .rec_wideband(rec_wideband),
      .rec_rin(rec_rin),
      .rec_sin(rec_sin),
      .rec_oldest(rec_oldest),
      .rec_y(rec_y),
      .rec_e(rec_e),
      .rec_sout(rec_sout),
      .rec_l1(rec_l1),
      .rec_weighted(rec_weighted),
      .rec_max_abs(rec_max_abs),
      .rec_missing(rec_missing),
      .rec_mode(rec_mode),
      .rec_disable(rec_disable)
  );

  // Error reporting

  longint cycle = 0;
  int error_count = 0;
  string first_error = "";

  function automatic void fail(string message);
    error_count++;
    if (first_error == "") first_error = message;
    if (error_count <= MaxErrors) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Random sources, one per process so that their order never matters

  int unsigned drive_state;
  int unsigned ready_state;
  bit hold_fields;

  function automatic int unsigned xorshift(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned draw();
    return xorshift(drive_state);
  endfunction

  function automatic int draw_range(int low, int high);
    return low + int'(draw() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return (draw() % 100) < percent;
  endfunction

  // Reference pass model

  typedef struct {
    bit [`MH_CH_W-1:0] channel;
    bit subframe;
    bit wideband;
    bit [15:0] rin;
    bit [15:0] sin;
    bit [15:0] oldest;
    bit [15:0] y;
    bit [15:0] e;
    bit [15:0] sout;
    bit [`MH_L1_W-1:0] l1;
    bit [`MH_WEIGHTED_W-1:0] weighted;
    bit [15:0] max_abs;
    bit missing;
    bit [1:0] mode;
    bit disable_flag;
  } record_t;

  int coef_model[NUM_CHANNELS][MAX_TAPS];
  bit coef_known[NUM_CHANNELS][MAX_TAPS];
  int ring[NUM_CHANNELS][RingSize];
  int ring_pos[NUM_CHANNELS];
  int ring_count[NUM_CHANNELS];

  // Pass in flight
  bit pass_open;
  longint pass_job_cycle;
  int pass_channel;
  int pass_taps;
  longint pass_pairs;
  bit pass_subframe;
  bit pass_wideband;
  bit pass_missing;
  int pass_rin;
  int pass_sin;
  int pass_oldest;
  bit reads_armed;
  int read_coef0[MaxPairs];
  int read_coef1[MaxPairs];
  bit read_known0[MaxPairs];
  bit read_known1[MaxPairs];
  int read_hist0[MaxPairs];
  int read_hist1[MaxPairs];

  // Write-backs, two slots so that a late drain never loses its checks
  longint pass_number = 0;
  bit write_active[2];
  longint write_number[2];
  longint write_job_cycle[2];
  int write_channel[2];
  int write_pairs[2];
  int write_seen[2];
  int write_data0[2][MaxPairs];
  int write_data1[2][MaxPairs];

  // Records
  record_t expected_records[$];
  longint expected_job_cycle[$];
  bit record_open;

  // Coverage and statistics
  longint records_checked = 0;
  longint mode_count[4];
  longint disable_count = 0;
  longint missing_count = 0;
  longint shift_zero_count = 0;
  longint shift_max_count = 0;
  longint coef_rail_count = 0;
  longint acc_saturation_count = 0;
  longint error_saturation_count = 0;
  longint max_abs_full_count = 0;
  longint masked_pass_count = 0;
  longint stall_cycles = 0;
  longint restart_count = 0;
  longint reset_count = 0;
  longint min_gap = 1000000;
  longint max_latency = 0;
  longint last_taken = -1;

  function automatic longint saturate(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // x(n-k) of the pass in flight, zero for samples older than the restart
  function automatic int history(int channel, int k);
    if (k >= ring_count[channel]) return 0;
    return ring[channel][(ring_pos[channel]-k)&RingMask];
  endfunction

  function automatic void restart_histories();
    for (int c = 0; c < NUM_CHANNELS; c++) if (chan_restart[c]) ring_count[c] = 0;
  endfunction

  function automatic void open_job(longint job_cycle);
    int channel;
    int taps;
    if (pass_open) fail("job started while the previous pass has no record taken");
    if (last_taken >= 0 && job_cycle - last_taken < min_gap) min_gap = job_cycle - last_taken;
    channel = int'(job_channel);
    taps = job_wideband ? MAX_TAPS : MAX_TAPS / 2;
    if (channel >= NUM_CHANNELS) begin
      fail($sformatf("testbench issued channel %0d", channel));
      return;
    end

    // Store x(n), then give up the masked x(n-L)
    ring_pos[channel] = (ring_pos[channel] + 1) & RingMask;
    ring[channel][ring_pos[channel]] = int'($signed(job_rin));
    if (ring_count[channel] < RingSize) ring_count[channel]++;
    if (ring_count[channel] <= taps) masked_pass_count++;

    pass_open = 1'b1;
    reads_armed = 1'b0;
    pass_job_cycle = job_cycle;
    pass_channel = channel;
    pass_taps = taps;
    pass_pairs = longint'(taps) / 2;
    pass_subframe = job_subframe;
    pass_wideband = job_wideband;
    pass_missing = job_missing;
    pass_rin = int'($signed(job_rin));
    pass_sin = int'($signed(job_sin));
    pass_oldest = history(channel, taps);
  endfunction

  function automatic void run_pass();
    longint a;
    longint b;
    int s;
    logic [`MH_MODE_W-1:0] mode;
    longint acc;
    longint l1;
    longint weighted;
    longint max_abs;
    longint product_even;
    longint y;
    longint e;
    bit writes;
    record_t expected;
    int slot;

    a = longint'($signed(step_a));
    b = longint'($signed(step_b));
    s = int'(step_shift);
    mode = step_mode;
    mode_count[mode]++;
    if (step_disable) disable_count++;
    if (pass_missing) missing_count++;
    if (mode == `MH_MODE_ADAPT && s == 0) shift_zero_count++;
    if (mode == `MH_MODE_ADAPT && s == 63) shift_max_count++;

    acc = 0;
    l1 = 0;
    weighted = 0;
    max_abs = 0;
    product_even = 0;
    writes = (mode == `MH_MODE_ADAPT) || (mode == `MH_MODE_CLEAR);
    slot = int'(pass_number & 1);
    if (writes && write_active[slot])
      fail($sformatf("write-backs of pass %0d still pending at a new pass", write_number[slot]));

    for (int l = 0; l < pass_taps; l++) begin
      longint h;
      longint x;
      longint u;
      longint updated;
      longint product;
      bit known;
      h = longint'(coef_model[pass_channel][l]);
      known = coef_known[pass_channel][l];
      x = longint'(history(pass_channel, l));
      u = longint'(history(pass_channel, l + 1));

      if (l % 2 == 0) begin
        read_coef0[l/2]  = int'(h);
        read_known0[l/2] = known;
        read_hist0[l/2]  = int'(x);
      end else begin
        read_coef1[l/2]  = int'(h);
        read_known1[l/2] = known;
        read_hist1[l/2]  = int'(x);
      end

      // Coefficient update
      case (mode)
        `MH_MODE_ADAPT: begin
          longint t;
          longint g;
          longint v;
          longint r;
          t = b * magnitude(h);
          g = saturate(a + (t >>> 16), CoefMin, CoefMax);
          v = g * u;
          r = (s > 0) ? ((v + (64'sd1 <<< (s - 1))) >>> s) : v;
          updated = saturate(h + r, CoefMin, CoefMax);
          if (!known)
            fail($sformatf("testbench adapted unknown tap %0d of channel %0d", l, pass_channel));
        end
        `MH_MODE_HOLD: begin
          updated = h;
          if (!known)
            fail($sformatf("testbench held unknown tap %0d of channel %0d", l, pass_channel));
        end
        default: updated = 0;
      endcase
      if (updated == CoefMax || updated == CoefMin) coef_rail_count++;
      if (writes) begin
        coef_model[pass_channel][l] = int'(updated);
        coef_known[pass_channel][l] = 1'b1;
        if (l % 2 == 0) write_data0[slot][l/2] = int'(updated);
        else write_data1[slot][l/2] = int'(updated);
      end

      // Products, sums and the pair accumulator
      product = updated * x;
      l1 += magnitude(updated);
      weighted += (magnitude(product) * magnitude(x)) >> 23;
      if (magnitude(x) > max_abs) max_abs = magnitude(x);
      if (l % 2 == 0) begin
        product_even = product;
      end else begin
        longint sum;
        sum = acc + product_even + product;
        if (sum > AccMax || sum < AccMin) acc_saturation_count++;
        acc = saturate(sum, AccMin, AccMax);
      end
    end

    y = saturate((acc + 64'sd4194304) >>> 23, -64'sd32768, 64'sd32767);
    e = longint'(pass_sin) - y;
    if (e > 32767 || e < -32768) error_saturation_count++;
    e = saturate(e, -64'sd32768, 64'sd32767);
    if (max_abs == 32768) max_abs_full_count++;

    expected.channel = pass_channel[`MH_CH_W-1:0];
    expected.subframe = pass_subframe;
    expected.wideband = pass_wideband;
    expected.rin = pass_rin[15:0];
    expected.sin = pass_sin[15:0];
    expected.oldest = pass_oldest[15:0];
    expected.y = y[15:0];
    expected.e = e[15:0];
    expected.sout = step_disable ? pass_sin[15:0] : e[15:0];
    expected.l1 = l1[`MH_L1_W-1:0];
    expected.weighted = weighted[`MH_WEIGHTED_W-1:0];
    expected.max_abs = max_abs[15:0];
    expected.missing = pass_missing;
    expected.mode = step_mode;
    expected.disable_flag = step_disable;
    expected_records.push_back(expected);
    expected_job_cycle.push_back(pass_job_cycle);

    if (writes) begin
      write_active[slot] = 1'b1;
      write_number[slot] = pass_number;
      write_job_cycle[slot] = pass_job_cycle;
      write_channel[slot] = pass_channel;
      write_pairs[slot] = pass_taps / 2;
      write_seen[slot] = 0;
    end
    pass_number++;
    reads_armed = 1'b1;
  endfunction

  function automatic void forget_channel(int channel);
    for (int l = 0; l < MAX_TAPS; l++) coef_known[channel][l] = 1'b0;
  endfunction

  // Reset empties every history and loses the taps of an interrupted pass
  function automatic void model_reset();
    if (pass_open) forget_channel(pass_channel);
    for (int slot = 0; slot < 2; slot++) begin
      if (write_active[slot]) forget_channel(write_channel[slot]);
      write_active[slot] = 1'b0;
    end
    foreach (ring_count[c]) ring_count[c] = 0;
    pass_open   = 1'b0;
    reads_armed = 1'b0;
    record_open = 1'b0;
    expected_records.delete();
    expected_job_cycle.delete();
  endfunction

  // Monitor, on the values of the cycle that just ended

  bit reset_before = 1'b1;

  function automatic void check_oldest();
    if (int'($signed(mem_oldest)) != pass_oldest)
      fail($sformatf(
           "mem_oldest %0d, expected %0d for channel %0d",
           $signed(
               mem_oldest
           ),
           pass_oldest,
           pass_channel
           ));
  endfunction

  function automatic void check_reads();
    longint offset;
    bit expected_valid;
    int pair;
    offset = cycle - (pass_job_cycle + 4);
    expected_valid = pass_open && reads_armed && offset >= 0 && offset < pass_pairs;
    if (mem_rd_valid !== expected_valid) begin
      fail($sformatf(
           "mem_rd_valid %0b, expected %0b (job at %0d, L %0d)",
           mem_rd_valid,
           expected_valid,
           pass_job_cycle,
           pass_taps
           ));
      return;
    end
    if (!expected_valid) return;

    pair = int'(offset);
    if (mem_rd_last !== (pair == pass_taps / 2 - 1))
      fail($sformatf("mem_rd_last %0b at pair %0d of %0d", mem_rd_last, pair, pass_taps / 2));
    if (int'($signed(
            mem_hist0
        )) != read_hist0[pair] || int'($signed(
            mem_hist1
        )) != read_hist1[pair])
      fail($sformatf(
           "channel %0d pair %0d history %0d %0d, expected %0d %0d",
           pass_channel,
           pair,
           $signed(
               mem_hist0
           ),
           $signed(
               mem_hist1
           ),
           read_hist0[pair],
           read_hist1[pair]
           ));
    if ((read_known0[pair] && int'($signed(
            mem_coef0
        )) != read_coef0[pair]) || (read_known1[pair] && int'($signed(
            mem_coef1
        )) != read_coef1[pair]))
      fail($sformatf(
           "channel %0d pair %0d coefficients %0d %0d, expected %0d %0d",
           pass_channel,
           pair,
           $signed(
               mem_coef0
           ),
           $signed(
               mem_coef1
           ),
           read_coef0[pair],
           read_coef1[pair]
           ));
  endfunction

  function automatic longint write_due(int slot);
    return write_job_cycle[slot] + 2 + longint'(write_seen[slot]) + WriteLatency;
  endfunction

  function automatic void check_writes();
    int slot;
    int pair;
    longint latency;

    // Report a write-back that did not come in its cycle
    for (int k = 0; k < 2; k++) begin
      if (write_active[k] && cycle >= write_due(k) && !coef_wr_valid) begin
        fail($sformatf(
             "write-back of channel %0d pair %0d missing in cycle %0d",
             write_channel[k],
             write_seen[k],
             write_due(
                 k
             )
             ));
        write_active[k] = 1'b0;
      end
    end
    if (!coef_wr_valid) return;

    // The oldest pass with write-backs due owns this one
    slot = -1;
    for (int k = 0; k < 2; k++)
    if (write_active[k] && (slot < 0 || write_number[k] < write_number[slot])) slot = k;
    if (slot < 0) begin
      fail($sformatf(
           "coefficient write to channel %0d pair %0d with no write-back due",
           coef_wr_channel,
           coef_wr_pair
           ));
      return;
    end

    pair = write_seen[slot];
    latency = cycle - write_job_cycle[slot] - 2 - longint'(pair);
    if (latency != WriteLatency)
      fail($sformatf(
           "write-back of pair %0d at W = %0d, expected W = %0d", pair, latency, WriteLatency));
    if (int'(coef_wr_channel) != write_channel[slot] || int'(coef_wr_pair) != pair)
      fail($sformatf(
           "write-back to channel %0d pair %0d, expected channel %0d pair %0d",
           coef_wr_channel,
           coef_wr_pair,
           write_channel[slot],
           pair
           ));
    if (int'($signed(
            coef_wr_data0
        )) != write_data0[slot][pair] || int'($signed(
            coef_wr_data1
        )) != write_data1[slot][pair])
      fail($sformatf(
           "channel %0d pair %0d written %0d %0d, expected %0d %0d",
           write_channel[slot],
           pair,
           $signed(
               coef_wr_data0
           ),
           $signed(
               coef_wr_data1
           ),
           write_data0[slot][pair],
           write_data1[slot][pair]
           ));
    write_seen[slot]++;
    if (write_seen[slot] == write_pairs[slot]) write_active[slot] = 1'b0;
  endfunction

  function automatic void compare_record(record_t expected);
    string diff;
    diff = "";
    if (rec_channel !== expected.channel)
      diff = {diff, $sformatf(" channel %0d/%0d", rec_channel, expected.channel)};
    if (rec_subframe !== expected.subframe)
      diff = {diff, $sformatf(" subframe %0d/%0d", rec_subframe, expected.subframe)};
    if (rec_wideband !== expected.wideband)
      diff = {diff, $sformatf(" wideband %0d/%0d", rec_wideband, expected.wideband)};
    if (rec_rin !== expected.rin)
      diff = {diff, $sformatf(" rin %0d/%0d", $signed(rec_rin), $signed(expected.rin))};
    if (rec_sin !== expected.sin)
      diff = {diff, $sformatf(" sin %0d/%0d", $signed(rec_sin), $signed(expected.sin))};
    if (rec_oldest !== expected.oldest)
      diff = {diff, $sformatf(" oldest %0d/%0d", $signed(rec_oldest), $signed(expected.oldest))};
    if (rec_y !== expected.y)
      diff = {diff, $sformatf(" y %0d/%0d", $signed(rec_y), $signed(expected.y))};
    if (rec_e !== expected.e)
      diff = {diff, $sformatf(" e %0d/%0d", $signed(rec_e), $signed(expected.e))};
    if (rec_sout !== expected.sout)
      diff = {diff, $sformatf(" sout %0d/%0d", $signed(rec_sout), $signed(expected.sout))};
    if (rec_l1 !== expected.l1) diff = {diff, $sformatf(" l1 %0d/%0d", rec_l1, expected.l1)};
    if (rec_weighted !== expected.weighted)
      diff = {diff, $sformatf(" weighted %0d/%0d", rec_weighted, expected.weighted)};
    if (rec_max_abs !== expected.max_abs)
      diff = {diff, $sformatf(" max_abs %0d/%0d", rec_max_abs, expected.max_abs)};
    if (rec_missing !== expected.missing)
      diff = {diff, $sformatf(" missing %0d/%0d", rec_missing, expected.missing)};
    if (rec_mode !== expected.mode)
      diff = {diff, $sformatf(" mode %0d/%0d", rec_mode, expected.mode)};
    if (rec_disable !== expected.disable_flag)
      diff = {diff, $sformatf(" disable %0d/%0d", rec_disable, expected.disable_flag)};
    if (diff != "")
      fail($sformatf(
           "record of channel %0d (mode %0d) differs, seen/expected:%s",
           expected.channel,
           expected.mode,
           diff
           ));
  endfunction

  function automatic void check_record();
    if (rec_taken !== (rec_valid && rec_ready))
      fail($sformatf(
           "rec_taken %0b with rec_valid %0b rec_ready %0b", rec_taken, rec_valid, rec_ready));
    if (!rec_valid) begin
      if (record_open) fail("rec_valid withdrawn before rec_taken");
      record_open = 1'b0;
    end else begin
      if (!record_open) begin
        if (expected_records.size() == 0) begin
          fail($sformatf("record for channel %0d with no pass outstanding", rec_channel));
          return;
        end
        record_open = 1'b1;
        if (cycle - expected_job_cycle[0] > max_latency)
          max_latency = cycle - expected_job_cycle[0];
        compare_record(expected_records[0]);
        records_checked++;
      end else begin
        compare_record(expected_records[0]);
      end
      if (!rec_ready) stall_cycles++;
      if (rec_taken) begin
        void'(expected_records.pop_front());
        void'(expected_job_cycle.pop_front());
        record_open = 1'b0;
        pass_open   = 1'b0;
        last_taken  = cycle;
      end
    end

    // A record that never comes
    if (pass_open && !record_open && expected_job_cycle.size() > 0 &&
        cycle > expected_job_cycle[0] + pass_pairs + RecordTimeout) begin
      fail($sformatf(
           "no record %0d cycles after the job of channel %0d", cycle - pass_job_cycle, pass_channel
           ));
      model_reset();
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      // Registered outputs start from reset
      if (reset_before && (rec_valid || mem_rd_valid || coef_wr_valid))
        fail($sformatf(
             "after reset rec_valid %0b mem_rd_valid %0b coef_wr_valid %0b",
             rec_valid,
             mem_rd_valid,
             coef_wr_valid
             ));

      restart_histories();
      if (job_valid) open_job(cycle);
      if (pass_open && cycle == pass_job_cycle + 1) run_pass();
      if (pass_open && cycle == pass_job_cycle + 2) check_oldest();
      check_reads();
      check_writes();
      check_record();
    end
    reset_before <= !rst_n;
    cycle <= cycle + 1;
  end

  // Record acceptance

  int ready_policy = ReadyAlways;
  int ready_hold = 0;

  always @(posedge clk) begin
    case (ready_policy)
      ReadyAlways: rec_ready <= 1'b1;
      ReadyRandom: rec_ready <= (xorshift(ready_state) % 100) < 60;
      default: begin
        if (ready_hold > 0) begin
          ready_hold <= ready_hold - 1;
        end else if (rec_ready) begin
          rec_ready  <= 1'b0;
          ready_hold <= 50 + int'(xorshift(ready_state) % 1500);
        end else begin
          rec_ready  <= 1'b1;
          ready_hold <= int'(xorshift(ready_state) % 40);
        end
      end
    endcase
  end

  // Job and step driver

  bit credit = 1'b1;
  longint frame_t0 = -10;
  bit drive_enabled[NUM_CHANNELS];
  bit drive_wideband[NUM_CHANNELS];
  bit clear_pending[NUM_CHANNELS];
  int sample_policy = SampleRandom;
  int step_policy = StepRandom;
  int mode_policy = ModeRandom;
  int gap_max = 0;
  int missing_percent = 5;
  longint jobs_issued = 0;

  task automatic tick();
    @(posedge clk);
    if (rec_taken) credit = 1'b1;
  endtask

  function automatic logic [15:0] draw_sample(int policy);
    int choice;
    case (policy)
      SampleFullScale: return chance(50) ? 16'h7fff : 16'h8000;
      SampleNegativeFull: return 16'h8000;
      SamplePositiveFull: return 16'h7fff;
      default: begin
        choice = draw_range(0, 99);
        if (choice < 10) begin
          case (draw_range(
              0, 5
          ))
            0: return 16'h7fff;
            1: return 16'h8000;
            2: return 16'h8001;
            3: return 16'h0001;
            4: return 16'hffff;
            default: return 16'h0000;
          endcase
        end
        if (choice < 45) return 16'(draw());
        return 16'(draw_range(-3000, 3000));
      end
    endcase
  endfunction

  function automatic void draw_step(output logic [23:0] a, output logic [15:0] b,
                                    output logic [5:0] s);
    int choice;
    case (step_policy)
      StepGentle: begin
        a = 24'(draw_range(-(1 << 20), 1 << 20));
        b = 16'(draw_range(-(1 << 14), 1 << 14));
        s = 6'(draw_range(22, 34));
      end
      StepSaturateUp: begin
        a = chance(50) ? 24'h7fffff : 24'h7ffff0;
        b = chance(50) ? 16'h7fff : 16'h4000;
        s = 6'd0;
      end
      StepSaturateDown: begin
        a = chance(50) ? 24'h800000 : 24'h800001;
        b = chance(50) ? 16'h8000 : 16'hc000;
        s = 6'd0;
      end
      default: begin
        choice = draw_range(0, 9);
        if (choice < 3) a = 24'(draw());
        else if (choice < 6) a = 24'(draw_range(-(1 << 20), 1 << 20));
        else if (choice < 7) a = chance(50) ? 24'h7fffff : 24'h800000;
        else a = 24'(draw_range(-255, 255));
        choice = draw_range(0, 9);
        if (choice < 3) b = 16'(draw());
        else if (choice < 6) b = 16'(draw_range(-(1 << 14), 1 << 14));
        else if (choice < 7) b = chance(50) ? 16'h7fff : 16'h8000;
        else b = 16'(draw_range(-255, 255));
        choice = draw_range(0, 99);
        if (choice < 10) s = 6'd0;
        else if (choice < 25) s = 6'd63;
        else if (choice < 60) s = 6'(draw_range(14, 40));
        else s = 6'(draw());
      end
    endcase
  endfunction

  function automatic void scramble_job_fields();
    if (hold_fields) return;
    job_channel <= ChannelW'(draw());
    job_subframe <= 1'(draw());
    job_wideband <= 1'(draw());
    job_rin <= 16'(draw());
    job_sin <= 16'(draw());
    job_missing <= 1'(draw());
  endfunction

  function automatic void scramble_step_fields();
    if (hold_fields) return;
    step_a <= 24'(draw());
    step_b <= 16'(draw());
    step_shift <= 6'(draw());
    step_mode <= 2'(draw());
    step_disable <= 1'(draw());
  endfunction

  // Issue one job with decisions that the tail could have made
  task automatic issue_job(int channel, bit subframe);
    logic [15:0] rin;
    logic [15:0] sin;
    logic [23:0] a;
    logic [15:0] b;
    logic [5:0] s;
    logic [1:0] mode;
    bit disable_flag;
    bit missing;
    int gap;

    // Wait for the credit, an even cycle and two cycles after T0
    gap = (gap_max > 0) ? draw_range(0, gap_max) : 0;
    while (!credit) tick();
    repeat (gap) tick();
    while (((cycle + 1) % 2) != 0 || cycle + 1 < frame_t0 + 2) tick();

    rin = draw_sample(sample_policy);
    sin = draw_sample((sample_policy == SampleRandom) ? SampleRandom : SampleFullScale);
    missing = chance(missing_percent);
    if (missing) begin
      case (draw_range(
          0, 2
      ))
        0: rin = 16'h0000;
        1: sin = 16'h0000;
        default: begin
          rin = 16'h0000;
          sin = 16'h0000;
        end
      endcase
    end

    if (clear_pending[channel]) begin
      mode = (mode_policy == ModeHold || chance(25)) ? `MH_MODE_HOLD_ZERO : `MH_MODE_CLEAR;
    end else begin
      case (mode_policy)
        ModeAdapt: mode = `MH_MODE_ADAPT;
        ModeHold:  mode = `MH_MODE_HOLD;
        default:   mode = chance(65) ? `MH_MODE_ADAPT : `MH_MODE_HOLD;
      endcase
    end
    if (mode == `MH_MODE_CLEAR) clear_pending[channel] = 1'b0;
    disable_flag = (mode == `MH_MODE_HOLD || mode == `MH_MODE_HOLD_ZERO) && chance(40);
    draw_step(a, b, s);

    job_valid <= 1'b1;
    job_channel <= channel[`MH_CH_W-1:0];
    job_subframe <= subframe;
    job_wideband <= drive_wideband[channel];
    job_rin <= rin;
    job_sin <= sin;
    job_missing <= missing;
    credit = 1'b0;
    jobs_issued++;
    tick();

    // Scalars and decisions in J+1
    job_valid <= 1'b0;
    scramble_job_fields();
    step_a <= a;
    step_b <= b;
    step_shift <= s;
    step_mode <= mode;
    step_disable <= disable_flag;
    tick();
    scramble_step_fields();
  endtask

  task automatic wait_idle();
    while (!credit) tick();
  endtask

  // Strobe: T0, then the restart pulse in T0+1
  task automatic strobe(bit [31:0] restart);
    wait_idle();
    frame_t0 = cycle + 1;
    tick();
    chan_restart <= restart;
    tick();
    chan_restart <= 32'h0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (restart[c]) begin
        clear_pending[c] = 1'b1;
        restart_count++;
      end
    end
  endtask

  task automatic run_frame(bit [31:0] restart);
    strobe(restart);
    for (int c = 0; c < NUM_CHANNELS; c++) if (drive_enabled[c]) issue_job(c, 1'b0);
    for (int c = 0; c < NUM_CHANNELS; c++)
      if (drive_enabled[c] && drive_wideband[c]) issue_job(c, 1'b1);
  endtask

  // Hold reset and release it so that the first cycle after it can take a job
  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    job_valid <= 1'b0;
    chan_restart <= 32'h0;
    repeat (cycles) tick();
    while (((cycle + 1) % 2) != 0) tick();
    rst_n <= 1'b1;
    credit   = 1'b1;
    frame_t0 = -10;
    foreach (clear_pending[c]) clear_pending[c] = 1'b1;
    reset_count++;
  endtask

  task automatic progress(string phase);
    $display("[%0d] %s: %0d jobs, %0d records checked, %0d errors", cycle, phase, jobs_issued,
             records_checked, error_count);
  endtask

  // Phases

  function automatic bit [31:0] channel_bit(int channel);
    return 32'h1 << channel;
  endfunction

  task automatic set_only(int channel_a, bit wideband_a, int channel_b, bit wideband_b,
                          output bit [31:0] restart);
    restart = 32'h0;
    for (int c = 0; c < NUM_CHANNELS; c++) drive_enabled[c] = 1'b0;
    drive_enabled[channel_a] = 1'b1;
    drive_wideband[channel_a] = wideband_a;
    drive_enabled[channel_b] = 1'b1;
    drive_wideband[channel_b] = wideband_b;
    restart = channel_bit(channel_a) | channel_bit(channel_b);
  endtask

  // Reset, then a job in the first cycle after it
  task automatic phase_reset_start();
    apply_reset(6);
    drive_enabled[0]  = 1'b1;
    drive_wideband[0] = 1'b0;
    issue_job(0, 1'b0);
    for (int n = 0; n < 4; n++) run_frame(32'h0);
    progress("reset start");
  endtask

  // Random configuration changes, modes, scalars and samples
  task automatic phase_mixed(int frames, int active_max);
    bit [31:0] restart;
    int active;
    for (int frame = 0; frame < frames; frame++) begin
      restart = 32'h0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (chance(12)) begin
          drive_enabled[c] = !drive_enabled[c];
          if (drive_enabled[c]) restart |= channel_bit(c);
        end
        if (drive_enabled[c] && chance(8)) begin
          drive_wideband[c] = !drive_wideband[c];
          restart |= channel_bit(c);
        end
        if (drive_enabled[c] && chance(4)) clear_pending[c] = 1'b1;
      end

      // Keep the frame short at the shipped size
      active = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (drive_enabled[c]) begin
          active++;
          if (active > active_max) drive_enabled[c] = 1'b0;
        end
      end

      ready_policy = (frame % 10 == 9) ? ReadyLongStall : ((frame % 3 == 0) ? ReadyAlways : ReadyRandom);
      gap_max = (frame % 2 == 0) ? 0 : 5;
      step_policy = (frame % 4 == 0) ? StepGentle : StepRandom;
      run_frame(restart);
      if (frame % 25 == 24) progress($sformatf("mixed frame %0d", frame + 1));
    end
    ready_policy = ReadyAlways;
    gap_max = 0;
    progress("mixed");
  endtask

  // Coefficients on the rails, full-scale history and a saturated accumulator
  task automatic phase_saturation(int channel_nb, int channel_wb);
    bit [31:0] restart;
    set_only(channel_nb, 1'b0, channel_wb, 1'b1, restart);
    mode_policy = ModeAdapt;
    missing_percent = 0;
    sample_policy = SampleNegativeFull;
    step_policy = StepSaturateUp;
    run_frame(restart);
    for (int n = 0; n < MAX_TAPS / 2 + 2; n++) run_frame(32'h0);
    progress("saturation fill");

    // Hold against full-scale history, then drive the taps to the other rail
    mode_policy = ModeHold;
    for (int n = 0; n < 3; n++) run_frame(32'h0);
    mode_policy = ModeAdapt;
    step_policy = StepSaturateDown;
    for (int n = 0; n < 3; n++) run_frame(32'h0);
    mode_policy = ModeHold;
    for (int n = 0; n < 2; n++) run_frame(32'h0);
    sample_policy = SamplePositiveFull;
    mode_policy   = ModeAdapt;
    step_policy   = StepSaturateUp;
    for (int n = 0; n < 3; n++) run_frame(32'h0);
    sample_policy = SampleFullScale;
    mode_policy   = ModeRandom;
    step_policy   = StepRandom;
    for (int n = 0; n < 8; n++) run_frame(32'h0);

    sample_policy = SampleRandom;
    mode_policy = ModeRandom;
    missing_percent = 5;
    progress("saturation");
  endtask

  // History fill masking across restarts and band changes
  task automatic phase_fill(int channel_a, int channel_b);
    bit [31:0] restart;
    set_only(channel_a, 1'b0, channel_b, 1'b1, restart);
    step_policy = StepGentle;
    mode_policy = ModeAdapt;
    run_frame(restart);
    for (int n = 0; n < MAX_TAPS / 3; n++) run_frame(32'h0);

    // Restart both with the bands swapped before either history is full
    drive_wideband[channel_a] = 1'b1;
    drive_wideband[channel_b] = 1'b0;
    run_frame(restart);
    for (int n = 0; n < MAX_TAPS / 2 + 4; n++) begin
      mode_policy = chance(90) ? ModeAdapt : ModeRandom;
      run_frame(32'h0);
      if (n % 256 == 255) progress($sformatf("fill pass %0d", n + 1));
    end
    mode_policy = ModeRandom;
    step_policy = StepRandom;
    progress("fill");
  endtask

  // Back-to-back jobs on every channel, then long record stalls
  task automatic phase_traffic(int frames);
    bit [31:0] restart;
    restart = 32'h0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!drive_enabled[c]) restart |= channel_bit(c);
      drive_enabled[c]  = 1'b1;
      drive_wideband[c] = c[0];
      if (restart[c]) drive_wideband[c] = chance(50);
    end
    gap_max = 0;
    ready_policy = ReadyAlways;
    run_frame(restart);
    for (int frame = 0; frame < frames; frame++) run_frame(32'h0);
    progress("back-to-back");
    ready_policy = ReadyLongStall;
    for (int frame = 0; frame < frames; frame++) run_frame(32'h0);
    ready_policy = ReadyAlways;
    progress("long stalls");
  endtask

  // Reset in the middle of a pass, and a job right after it
  task automatic phase_reset_mid(int count);
    int channel;
    for (int k = 0; k < count; k++) begin
      channel = draw_range(0, NUM_CHANNELS - 1);
      if (!drive_enabled[channel]) begin
        drive_enabled[channel] = 1'b1;
        strobe(channel_bit(channel));
      end
      issue_job(channel, 1'b0);
      repeat (draw_range(0, (drive_wideband[channel] ? MAX_TAPS : MAX_TAPS / 2) / 2 + 12)) tick();
      apply_reset(draw_range(1, 5));
      issue_job(channel, 1'b0);
      for (int n = 0; n < 3; n++) run_frame(32'h0);
    end
    progress("reset in mid-pass");
  endtask

  // Test sequence

  int seed;
  int scale;
  string test_name;

  initial begin
    // Refuse a run that names no test or another one
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (test_name == "") begin
      $display("TEST FAILED: no test named, give +TEST=filt_mem to mh_filt_mem_tb");
      $fatal(1, "no test named");
    end else if (test_name != "filt_mem") begin
      $display("TEST %s FAILED: no such test in mh_filt_mem_tb, which runs filt_mem only",
               test_name);
      $fatal(1, "unknown test");
    end

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    hold_fields = $test$plusargs("hold_fields");
    drive_state = 32'h9e37_79b9 ^ seed;
    ready_state = 32'h85eb_ca6b ^ (seed * 7 + 1);
    if (drive_state == 0) drive_state = 1;
    if (ready_state == 0) ready_state = 1;
    void'(draw());
    $display("mh_filt_mem_tb: NUM_CHANNELS %0d MAX_TAPS %0d seed %0d%s", NUM_CHANNELS, MAX_TAPS,
             seed, hold_fields ? " hold_fields" : "");

    // Testbench state never relies on initial values either
    foreach (coef_known[c, l]) coef_known[c][l] = 1'b0;
    foreach (ring_pos[c]) begin
      ring_pos[c] = 0;
      ring_count[c] = 0;
      clear_pending[c] = 1'b1;
    end
    foreach (mode_count[m]) mode_count[m] = 0;
    foreach (write_active[k]) write_active[k] = 1'b0;
    pass_open   = 1'b0;
    reads_armed = 1'b0;
    record_open = 1'b0;
    foreach (drive_enabled[c]) begin
      drive_enabled[c]  = 1'b0;
      drive_wideband[c] = 1'b0;
    end
    job_valid = 1'b0;
    chan_restart = 32'h0;
    scramble_job_fields();
    scramble_step_fields();

    // Longer runs at small sizes, where a pass costs a few cycles
    scale = (MAX_TAPS <= 64) ? 20 : 1;

    phase_reset_start();
    phase_mixed(40 * scale, (MAX_TAPS <= 64) ? NUM_CHANNELS : 6);
    phase_saturation(0, NUM_CHANNELS - 1);
    phase_fill(1, NUM_CHANNELS - 2);
    phase_traffic((MAX_TAPS <= 64) ? 200 : 2);
    phase_reset_mid(4 * scale);
    phase_mixed(20 * scale, (MAX_TAPS <= 64) ? NUM_CHANNELS : 4);
    wait_idle();
    repeat (MaxPairs + 64) tick();

    // Corners that the run must have reached
    $display("modes ADAPT %0d CLEAR %0d HOLD %0d HOLD_ZERO %0d, disabled %0d, missing %0d",
             mode_count[0], mode_count[1], mode_count[2], mode_count[3], disable_count,
             missing_count);
    $display(
        "s=0 %0d, s=63 %0d, taps on a rail %0d, accumulator saturations %0d, e saturations %0d",
        shift_zero_count, shift_max_count, coef_rail_count, acc_saturation_count,
        error_saturation_count);
    $display("max |x| = 2^15 %0d, passes with masked history %0d, restarts %0d, resets %0d",
             max_abs_full_count, masked_pass_count, restart_count, reset_count);
    $display("record stall cycles %0d, shortest rec_taken to job %0d, longest job to record %0d",
             stall_cycles, min_gap, max_latency);
    foreach (mode_count[m]) if (mode_count[m] == 0) fail($sformatf("mode %0d never issued", m));
    if (shift_zero_count == 0 || shift_max_count == 0) fail("s = 0 or s = 63 never adapted");
    if (coef_rail_count == 0) fail("no tap reached a rail");
    if (error_saturation_count == 0) fail("e never saturated");
    if (MAX_TAPS >= 512 && acc_saturation_count == 0) fail("accumulator never saturated");
    if (max_abs_full_count == 0) fail("max |x| never reached 2^15");
    if (stall_cycles == 0) fail("rec_ready never held low");
    if (min_gap != 1)
      fail($sformatf("no job in the cycle after rec_taken (shortest %0d)", min_gap));
    if (expected_records.size() != 0) fail("records still expected at the end");
    if (write_active[0] || write_active[1]) fail("write-backs still expected at the end");
    if (records_checked == 0) fail("no record checked");

    if (error_count == 0) begin
      $display("TEST filt_mem PASSED (%0d records, %0d cycles)", records_checked, cycle);
      $finish;
    end else begin
      $display("TEST filt_mem FAILED: %0d errors, first at: %s", error_count, first_error);
      $fatal(1, "filt_mem failed");
    end
  end

  // Whole-run limit
  initial begin
    #(2 * 64'd40_000_000);
    $display("TEST filt_mem FAILED: run did not finish in 40,000,000 cycles");
    $fatal(1, "filt_mem timeout");
  end

endmodule
