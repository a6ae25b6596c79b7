# Mahina-LEC

Mahina-LEC is a line echo canceller for VoIP analog gateways. One instance
serves up to 32 channels, each with a 64 ms tail in narrowband (512 taps at
8 kHz) or wideband (1,024 taps at 16 kHz). Adaptation is improved proportionate
NLMS with double-talk and echo-path-change control, and a nonlinear processor
replaces residual echo with comfort noise shaped like the near end's
background. Every channel's output leaves in a fixed slot of the 8 kHz frame,
whatever the mode mix, the adaptation state, register traffic or a downstream
stall.

The RTL is Verilog-2005 with one clock domain, pipelined for 384 MHz in ASAP7.
The SystemVerilog testbench checks it against a bit-exact transaction model.
This is release 1.0, and every unit has passed layout.

## Block diagram

```
                +--------------------------------------------------------------------------+
                | mh_lec                                                                   |
                |  +--------------------------------------------------------------------+  |
frame_strobe -->|->| mh_frame                                                           |  |
       s_rin -->|->| input buffers sorted at the swap, job sequencer,                   |->|--> m_sout
       s_sin -->|->| output buffers, slot table                                         |->|--> m_rout
                |  +--------------------------------------------------------------------+  |
                |       | job              | job                                  ^        |
                |       v                  v                                      |        |
                |  +-----------+   +--------------+                               |        |
                |  | mh_mem    |-->| mh_filt      |                               |        |
                |  | 4 coef,   |   | IPNLMS pass, |                               | Sout   |
                |  | 4 history |<--| 2 taps/cycle |                               |        |
                |  +-----------+   +--------------+                               |        |
                |             scalars  ^      | record                            |        |
                |       +--------------|------+-------------+----------------+    |        |
                |       v              |      v             v                v    |        |
                |  +-----------+   +--------------+   +-----------+   +--------------+     |
                |  | mh_dtd    |-->| mh_norm      |<--| mh_tone   |-->| mh_nlp       |     |
                |  | Geigel,   |   | energy, step |   | Goertzel, |   | gate, CNG,   |     |
                |  | NCC, ERLE |   | reciprocal   |   | reversal  |   | refit        |     |
                |  +-----------+   +--------------+   +-----------+   +--------------+     |
                |      |                  ^                               ^     ^          |
                |      |                  +--------- reciprocal ----------+     |          |
                |      +-------------------- freeze, ERLE ----------------------+          |
                |                                                                          |
                |  +--------------------------------------------------------------------+  |
       s_apb <->|<>| mh_regs                                                            |  |
                |  | APB registers, shadowed configuration, counters, statistics        |->|--> irq
                |  +--------------------------------------------------------------------+  |
                +--------------------------------------------------------------------------+
```

Samples enter `mh_frame`, which stores each beat by channel and subframe and
sorts the captured half at every accepted strobe. It then starts one job per
expected sample, each only once `mh_norm` has written the step scalars of its
channel. `mh_mem` reads the channel's coefficients and history two taps per
cycle, and `mh_filt` updates each coefficient and uses it for the echo
estimate in the same pass. The pass record goes to the four tail units.
`mh_norm` tracks the far-end energy and computes the next step scalars,
`mh_dtd` and `mh_tone` decide whether the next pass adapts, holds or is
disabled, and `mh_nlp` writes the final Sout back to `mh_frame`, which sends
Sout and Rout in the channel's slot. The engine counts as idle, and the next
strobe can be accepted, only once `mh_nlp` has finished its last record and any
comfort-noise refit. `mh_regs` holds the configuration, which reaches every
unit, and collects the events and statistics.

## Features

- Up to 32 channels, narrowband or wideband per channel, 64 ms tail.
- IPNLMS with the true x'Gx normalization, one pass per sample that updates
  each coefficient with e(n-1) and then uses it for y(n), two taps per cycle.
- 24-bit coefficients and 16-bit history in single-port banks with staggered
  addresses, so the two reads and two write-backs of a cycle never meet.
- Geigel double-talk detection confirmed by normalized cross-correlation, with
  hangover, ERL and ERLE tracking, echo-path-change detection with a raised
  step, and a coefficient clear on divergence. A restarted channel counts its
  ERLE toward training only once its tracking powers have settled.
- A fine step once the channel has converged. When the tracking ERLE has not
  risen by more than `FINE_RISE` for `FINE_STEP.TIME` tracking samples, the
  step drops to `MU_FINE`, which lowers the misadjustment that near-end noise
  leaves in the coefficients. A clear, a divergence or an echo-path change
  returns the channel to the full step.
- Answer-tone detection on Rin and Sin by Goertzel filters, with phase-reversal
  detection, which switches off the nonlinear processor or the whole canceller
  of a channel. The frequency, level and timing come from registers, and the
  reset values detect the 2100 Hz answer tone and its 450 ms reversals.
- Nonlinear processor with attenuation ramps and crossfades, background
  tracking in near-end silence, and comfort noise from an LFSR through a
  sixth-order all-pole filter. The filter is refitted every 10 ms by fixed-point
  Levinson-Durbin from a per-channel average of normalized block
  autocorrelations, and a refit ends at most 254 cycles after its block closes.
- Fixed output slots, shadowed APB configuration taking effect at the strobe,
  underrun, overrun, protocol-error, drop and late-handshake accounting, and
  detector and tone events posted at the next accepted strobe, all with exact
  event timing.
- Per-channel ERL, ERLE, far-end power, L1 norm, state and tone statistics
  snapshotted at every accepted strobe, free-running event counters without a
  clear, and a level interrupt with a sticky, maskable status.

## Interfaces

| Interface | Signals | Description |
| --- | --- | --- |
| Clock and reset | `clk`, `rst_n` | One clock, synchronous active-low reset without an internal synchronizer |
| Frame strobe | `frame_strobe` | One-cycle pulse that starts each 8 kHz frame |
| Far-end input (Rin) | `s_rin_t*` | AXI4-Stream slave, 16-bit sample, TUSER `{channel[4:0], subframe}` |
| Near-end input (Sin) | `s_sin_t*` | AXI4-Stream slave, same layout |
| Echo-cancelled output (Sout) | `m_sout_t*` | AXI4-Stream master, same layout, one beat per sample in its channel's slot |
| Far-end pass-through (Rout) | `m_rout_t*` | AXI4-Stream master, same layout and slot as Sout |
| Registers | `s_apb_*` | 32-bit APB slave with a 12-bit byte address |
| Interrupt | `irq` | Level interrupt |

The size is set by the parameters `NUM_CHANNELS` (2 to 32, any count),
`MAX_TAPS` (a power of two from 8 to 1,024), `SLOT_FIRST` and `SLOT_PITCH`,
whose legal values the specification's Parameters section gives. The port
widths do not change with them. An illegal set stops elaboration in every tool
with the name of the rule that it breaks (`mh_lec_illegal_slot_table`, for
example).

Everything that is seen at the ports and registers is specified in the
Mahina-LEC interface specification, which you will find in `doc/` together
with the test plan and the design review. The specification also gives the
bit-exact arithmetic, the unit interfaces and the outcome wherever two requests
meet. Software can take the register addresses and fields from the register
header `include/mh_lec_regs.h`. Note that `rst_n` must come from your own reset
synchronizer through a buffered tree, as the specification's Reset section
states.

## Build and test

You need Verilator 5, slang, Yosys with read_slang, SymbiYosys, eqy, GNU make
and Python 3 with NumPy and SciPy. `make synth` and `make pnr` need the
OpenROAD flow with its ASAP7 platform in `$FLOW_HOME`, and `make gate` also
needs Icarus Verilog.

| Command | What it does |
| --- | --- |
| `make test` | All unit and top-level tests, including the target measurements |
| `make lint` | Verilator `-Wall` and slang on the simulation and ASAP7 builds |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make coverage` | Line, branch and cover-point coverage over the test list |
| `make formal` | SymbiYosys proofs of the slot, tap-write and bank invariants |
| `make mutants` | The mutant table, each mutant against its test or its eqy proof |
| `make synth` | Full-size synthesis and slow-corner timing on ASAP7 (not in CI) |
| `make pnr` | Layout of each unit on ASAP7, or of one with `UNIT=` and sizes (not in CI) |
| `make gate` | `basic` in Verilator and a reset test from X in Icarus, both on the netlist at 2 channels of 8 taps (not in CI) |

`make test` is the test command. Every build goes to `build/`, and when
ccache is installed every Verilator build compiles through it, with the cache in
`build/ccache`. CI runs `.ci/run`, which installs the Python packages and ccache
if they are missing and runs `make lint elab`, then
`make test COVERAGE=1` (the tests on instrumented binaries, so that every test
is simulated once) with `make formal` and `make mutants` alongside, then
`make coverage` on the runs that the tests left. `slot_2000` is listed in
`COV_PLAIN` and runs on its plain binary there, because instrumentation about
doubles its 854 s of CPU, so it adds no coverage data. The eighteen long runs of
`COV_USER` run on binaries with cover points alone, because the other runs
reached every line and branch that they reach when the comparison in the test
plan was made. It was not repeated for `cng_syllables`, `cng_long_speech` and
`cng_background_rise`, so a line that only they reach would show as missed. The line-coverage binaries are compiled at -O1 and linked with
link-time optimization. Tests listed in `KNOWN_FAIL` and cover points listed in
`KNOWN_UNHIT` in the Makefile still run and are printed, and they stand in the
known issues below. Both lists are empty at present.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Slot variation over 2,000 frames of mixed traffic, shipped size | zero cycles of variation in any channel's output slot | 0 cycles over 169,886 delivered beats (324 dropped, 1,223 late). A valid output beat was compared with the model in 534,939 cycles of the two streams | `make test` (`slot_2000`) |
| Output slot against the slot table, same run | exactly one frame plus a per-channel constant after the strobe | 0 cycles from the slot table `T0 + SLOT_FIRST + (2c + s) * SLOT_PITCH` on every delivered beat, each with the sample that the model places in that slot | `make test` (`slot_2000`) |
| Frame load, 32 wideband channels | within 36,000 of the 48,000 cycles | 33,976 cycles in each of four frames, which is 32,768 cycles for the 65,536 tap updates and 1,208 of overhead | `make test` (`frame_load_wb`) |
| Frame load of every frame at the shipped size, any mode mix | within 36,000 of the 48,000 cycles | largest 22,423 cycles over the 2,001 frames of `slot_2000` and 33,976 in `mode_switch_all`, each frame checked through `STATUS` and `FRAME_LOAD` | `make test` (`slot_2000`, `mode_switch_all`, `basic@ship`, `frame_load_wb`) |
| ERLE after 1 s, white noise at -11.9 dBm0, sparse paths, ERL 6 to 20 dB, 10 to 40 ms delay, near-end noise 50 dB below the far end | at least 30 dB after 1 s of white-noise far end | 34.7 to 41.5 dB (lowest 10 ms window after 1 s, four channels). The conventional ratio of Sin power to error power, which the noise caps, averages 28.8 to 40.7 dB over the same windows | `make test` (`erle`) |
| The same at a -25 dBm0 far end, ERL 6, 12, 15 and 20 dB | at least 30 dB after 1 s of white-noise far end | 34.3 to 40.1 dB (lowest window after 1 s, four channels), conventional ratio 29.3 to 39.9 dB | `make test` (`erle_low`, seed 3) |
| Fixed point against floating-point IPNLMS | within 1 dB of a floating-point IPNLMS at every 10 ms | 0.16 dB largest difference over the 469 windows of 480 that carry echo at -11.9 dBm0, and 0.40 dB over 509 of 520 at -25 dBm0. The first 1 to 4 windows of each channel end before its echo arrives and are not compared. Windows whose floating-point residual is below two squared sample units, which the specification leaves out, are compared as well | `make test` (`erle`, `erle_low`, `ipnlms_float`, `ipnlms_float_low`) |
| Comfort-noise level against the near-end background, ERL 6 dB, far-end spurts | within 2 dB of the measured near-end background | -0.16 to +0.76 dB (two narrowband and two wideband channels) | `make test` (`cng_level`) |
| Comfort-noise level over quiet and low-pass backgrounds, -80 to -40 dBm0, white or through a one-pole filter at 0.9 or 0.99, far-end spurts | within 2 dB of the measured near-end background | -1.27 to +1.38 dB over the 24 cases (12 narrowband and 12 wideband channels) | `make test` (`cng_level_low`) |
| Comfort-noise level for a -45 dBm0 background that appears after 1 s of digital silence, from 0.5 s after it | within 2 dB of the measured near-end background | +0.02 dB narrowband, +0.03 dB wideband | `make test` (`cng_after_silence`) |
| Comfort-noise level in the first far-end spurt 0.2 s after 0.4 s of near-end speech at -20 dBm0 that a seed took for the background, -45 dBm0 background, SMOOTH 8 | within 2 dB of the measured near-end background | +0.11 dB narrowband and +0.04 dB wideband at 2 channels of 8 taps, the same on the reference model alone at 512 and 1,024 taps. Later spurts -0.21 and -0.24 dB | `make test` (`cng_after_speech`, `selftest`) |
| The same with speech at -10 dBm0 and SMOOTH 6, and with speech at -25 dBm0 and SMOOTH 7 | within 2 dB of the measured near-end background | +0.17 and +0.10 dB, and +0.13 and +0.10 dB (narrowband and wideband) at 2 channels of 8 taps, the same on the reference model alone at 512 and 1,024 taps | `make test` (`cng_loud_speech`, `cng_soft_speech`, `selftest`) |
| The same with speech at -10 dBm0 over a -70 dBm0 background, SMOOTH 12 | within 2 dB of the measured near-end background | +0.08 dB narrowband and -0.45 dB wideband on the reference model alone at 512 and 1,024 taps | `make test` (`selftest`) |
| Comfort-noise level in a far-end turn 0.15 s after 1 s of near-end speech 25 dB above a -45 dBm0 background, and after four bursts of 0.6 s with pauses of 0.1 s, SMOOTH 8 and 12 | within 2 dB of the measured near-end background | -0.02 to +0.31 dB narrowband and -0.17 to -0.06 dB wideband at 2 channels of 8 taps (turn cut to 0.5 s), +0.15 to +0.78 dB and -0.22 to -0.03 dB on the reference model alone at 512 and 1,024 taps (turn of 2 s) | `make test` (`cng_turn_after_speech`, `selftest`) |
| Comfort-noise level in far-end spurts 0.2, 0.7 and 1.2 s after 0.4 s of near-end speech 6 dB above a -45 dBm0 background that a seed or the settling samples took (after digital silence, at the start, from the 800th far-quiet sample), SMOOTH 16 | within 2 dB of the measured near-end background | -0.56 to +0.43 dB over the 18 spurts at 2 channels of 8 taps, -0.60 to +0.75 dB on the reference model alone at 512 and 1,024 taps. The same speech over a background settled for 1 s gives -0.55 to +0.91 dB there | `make test` (`cng_soft_seed`, `selftest`) |
| Comfort-noise level in a random conversation, near-end turns of 1 to 3 s (bursts 15 to 35 dB above a -45 dBm0 background, pauses of 20 to 200 ms), far-end turns of 1 to 2 s starting 0.1 to 0.4 s after them, seven per channel, SMOOTH 8 and 12 | within 2 dB of the measured near-end background | -0.24 to +0.23 dB at SMOOTH 8 and -0.10 to +0.39 dB at SMOOTH 12 over the 28 far-end turns, on the reference model alone at 512 and 1,024 taps | `make test` (`selftest`) |
| Comfort-noise level in a far-end turn 50 or 100 ms after 1 s of near-end speech with a syllable envelope (4 Hz, peaks 15 dB above a -45 dBm0 background, valleys at its level), SMOOTH 8, 10 and 12, after the trial samples and within them | within 2 dB of the measured near-end background | -0.02 and +0.04 dB (SMOOTH 8, 50 ms) and -0.02 and +0.14 dB (SMOOTH 12, 100 ms) narrowband and wideband at 2 channels of 8 taps (turn cut to 0.5 s), -0.23 to +0.78 dB over every case and two seeds on the reference model alone at 512 and 1,024 taps (turn of 2 s) | `make test` (`cng_syllables`, `selftest`) |
| Comfort-noise level in a far-end turn 50 ms after 5 s of near-end speech 25 dB above a -45 dBm0 background, continuous or in bursts of 0.5 s with pauses of 30 ms, SMOOTH 8 | within 2 dB of the measured near-end background | +0.41 and +0.24 dB (continuous) and +0.41 and +0.09 dB (bursts) narrowband and wideband at 2 channels of 8 taps, -0.34 to +0.33 dB on the reference model alone at 512 and 1,024 taps with the turn 50 or 150 ms after the speech (two seeds) | `make test` (`cng_long_speech`, `selftest`) |
| Comfort-noise level in far-end turns 3.0 and 6.0 s after a -65 dBm0 background rises by 12 or 20 dB, SMOOTH 8 | within 2 dB of the measured near-end background (the new background) | +0.05 to +0.15 dB at 2 channels of 8 taps (turns of 0.5 s), -0.34 to +0.22 dB on the reference model alone at 512 and 1,024 taps (turns of 1 s, two seeds) | `make test` (`cng_background_rise`, `selftest`) |
| Comfort-noise shape, normalized lags 1 and 2 against the background | none (the test allows 0.1) | 0.081 largest difference | `make test` (`cng_level`) |
| Refit end after the closing record | no more than 1,000 cycles (specification) | at most 249 cycles in the processor bench with the reciprocal timing of the block, within the 254 cycles that the specification derives. Under random reciprocal stalls the bench saw up to 259 | `make test` (`nlp`) |
| Sixth-order refit from its start | 238 cycles plus one for each cycle that a request waits (specification) | exactly that on all 775 sixth-order fits of two seeds | `make test` (`refit`) |
| Processor Sout after `rec_taken` | no later than 180 cycles (specification) | 130 cycles at most, with the other tail units answering at random within their budgets | `make test` (`nlp`) |
| Channels enabled ahead of a 40 ms echo, ERL 6 dB, noise 50 dB below the far end | at least 30 dB after 1 s of white-noise far end | 37.7 and 37.7 dB lowest 10 ms window after 1 s, 30 dB first reached at 420 to 530 ms | `make test` (`dtd_fresh_delay`) |
| The same with noise 30 dB below the far end | none (the test holds it to 30 dB) | 30.6 and 30.4 dB lowest window (mean 32.5 and 32.2 dB), 30 dB first reached at 540 and 700 ms | `make test` (`dtd_fresh_delay`) |
| Pulse-train far end (voiced speech), ERLE in the last 100 ms | none (the test holds every window to 20 dB) | 44.8 to 48.0 dB | `make test` (`pulse_far_end`) |
| Fine step at the mid size, noise 30 dB below the far end | none | set 370 ms (narrowband) and 248 ms (wideband) after enable, and 314 ms after a clear | `make test` (`dtd_fine`) |
| Echo-path jump, time to 20 dB ERLE with the raised step and with MU alone | none | 80 and 320 ms narrowband, 50 and 330 ms wideband | `make test` (`dtd_epc`) |
| Echo-path jump during double talk, time to 20 dB after the double talk | none | 70 ms narrowband, 50 ms wideband, no tap written while frozen | `make test` (`dtd_echo_jump`) |
| False double talk in the first far-end burst after a loud near end, ERL 6 dB | none | 64.8 ms (467 samples flagged) | `make test` (`dtd_clipped_silent_far`) |
| Answer tone at -12 dBm0 with the reset tone settings, ANSWER after the tone start | none | 44.9 ms (`tone_detect`) and 49.9 ms (`tone_release`) on every channel | `make test` (`tone_detect`, `tone_release`) |
| The same, REVERSAL after the first phase reversal, 450 ms into the tone | none | 14.9 ms for a reversal in mid-block, 9.9 ms for one at a block edge | `make test` (`tone_detect`, `tone_release`) |
| The same, release after the end of the tone (`TONE_RELEASE` of 250 ms) | none | 249.9 to 259.9 ms | `make test` (`tone_detect`, `tone_release`) |
| Tone at the -33 dBm0 threshold, eight channels at eight block phases | none | ANSWER on 1 of 8 channels, each channel as the model decides | `make test` (`tone_threshold`) |
| Tones 150 Hz off, 7 dB under the threshold or 25 ms long, and reversals every 300 or 600 ms | none | no ANSWER for the first three and no REVERSAL for the last two | `make test` (`tone_reject`) |
| Tone frequency offset | REVERSAL below 25 Hz off between consecutive blocks and below 12.5 Hz across a bridged block (specification) | REVERSAL 9.9 ms after a reversal at 2120 Hz (block edge) and 14.9 ms after one at 2110 Hz (bridged), ANSWER at 2080 Hz, each as the model decides | `make test` (`tone_detect`) |
| dB conversion of the ERL and ERLE statistics | within 0.08 dB of 10 log10(U/V) inside the Q8.8 range (specification) | 0.0711 dB worst over 679,708 input pairs that bound the error of every 46-bit pair, in the model that the block matches bit for bit | `make test` (`selftest`) |
| `make test` on 8 cores | 10 minutes | Not met. Not measured alone on this tree, but `slot_2000` alone takes 854 s of CPU on one thread (in the CI run below), and the builds come before it | `make test` |
| Whole CI run | half an hour, and 110 CPU-minutes on two cores | Not met. 98.8 minutes and 196.4 CPU-minutes (11,526 s user, 257 s system) on cores 0 and 1 of an otherwise idle machine, with an empty HOME: 87 tests and the three float and comfort-noise checks passed, with coverage, formal and mutants. The machine was slower than the one of the earlier timing (52.8 minutes and 105.2 CPU-minutes for 79 tests): `slot_2000` took 854 s of CPU against 442 s there, and the mutants 1,758 s | `time taskset -c 0,1 bash .ci/run` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 27 killed, M05 and M30 proved equivalent by eqy, M12 waived (hangs the simulator at time zero), M18 reported gone (its line was rewritten), of 31 rows | `make mutants` |
| Slot, tap-write and bank invariants at 2 channels of 8 and 32 taps | proved | six unbounded proofs pass and every cover statement is reached | `make formal` |
| RTL line and branch coverage | 90% | 99.3% lines (801 of 807), 98.8% branches (988 of 1,000), over every test except `slot_2000` and the eighteen runs of `COV_USER`, which carry cover points alone. The test plan gives the reason for both and the exclusions with their reasons | `make coverage` |
| Cover points of the test plan | every point hit | 82 of 82 hit over every test except `slot_2000` | `make coverage` |
| Cells and RAM macros, full size | none | 265,975 cells, 32 fakeram7_2048x39 and 5 fakeram_256x64 | `make synth` |
| Worst setup slack at the slow corner, before placement | no negative setup slack at 384 MHz | +469.7 ps from `rst_n` (input delay 30% of the period) to `s_apb_prdata`, through the unbuffered `rst_n` net, and +973.2 ps from a register or macro (a multiply product in mh_tone), 0 of 37,433 endpoints failing | `make synth` |
| Netlist at 2 channels of 8 taps, `basic` against the reference model | passes one top-level test | passes on the current RTL, on 157,836 cells with 12 fakeram_256x64 (the count of the synthesis statistics, submodules included), 30 beats compared, 0 slot variation | `make gate` |
| Netlist reset from unknown state in Icarus | leaves reset with every control output known | after one reset cycle, all seven control outputs known in the first cycle after reset and in the 207 cycles checked after it, and an APB read in that first cycle completes | `make gate` |

The ERLE figure is echo power over residual echo power, with the near-end noise
removed as the specification defines it.

The `slot_2000` run carried 647 missing samples, 346 duplicate beats, 540 swaps
with unexpected entries, 623 input beats in T0-1 and 602 in T0, 10,856 register
reads (576 in T0-1, 615 in T0 and 571 just after) and 3,760 writes (407 in T0-1
and 402 in T0). Every writable register was written, 21 to 341 times each, and
the test fails if one is not. Among the writes were about 300 each of enable,
wideband, freeze, bypass and clear changes of random channels, 162
`CH_NLP_ENABLE` and 155 `CH_TONE_ENABLE` writes, and 294 detector, processor
and tone settings. The registers from `DTD_GEIGEL` to `TONE_SINE` took 684
writes in all, all within working ranges, among them 23 of `FINE_STEP`
and 41 of `FINE_RISE`. The tone registers that tune the filters to 2100 Hz are
written with their reset values only. The outputs saw
random stalls and 37 long ones. The run also carried double talk in 1,299
frames and three tone disables each of the processor and of the canceller.
Comfort noise plays on every undisturbed processor channel, with 1,014 to 2,354
samples with the gate closed and 918 to 2,191 with comfort noise alone on the
five that ran all 2,000 frames undisturbed.

Synthesis by unit, at the slow corner before placement (`make synth`):

| Unit | Cells | Macros | Worst slack | Worst slack from a register or macro |
| --- | --- | --- | --- | --- |
| mh_frame | 50,622 | 0 | +1,034 ps | +1,733 ps |
| mh_mem | 6,142 | 32 | +1,130 ps | +1,839 ps |
| mh_filt | 29,897 | 0 | +1,131 ps | +1,131 ps |
| mh_norm | 38,332 | 0 | +1,065 ps | +1,255 ps |
| mh_dtd | 14,804 | 1 | +1,035 ps | +1,513 ps |
| mh_tone | 26,715 | 1 | +973 ps | +973 ps |
| mh_nlp | 38,945 | 3 | +804 ps | +1,178 ps |
| mh_regs | 60,518 | 0 | +951 ps | +1,449 ps |

Layout by unit on ASAP7 at 2.604 ns, corners WC and BC (`make pnr`), with the
one `syn/config.mk` and `syn/constraint.sdc`. The whole block at 2 channels of
64 taps still has more than 130,000 cells, because its datapaths do not shrink
with the channel count, so the units are laid out one by one. mh_frame and
mh_regs run at 16 channels and every other unit at the shipped size. Every row below was
laid out on the current RTL of its unit and the current constraints. mh_mem was
laid out before the feed-through arrival times below were added to the
constraint file. It has no such port, and it receives the same constraints
from either file.

| Unit | Size | Cells | Macros | Area | Utilization | WC setup | WC hold | BC setup | BC hold | Routed nets | DRC |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mh_dtd | shipped | 13,382 | 1 | 2,592 um2 | 40.7% | +213.2 ps | +61.1 ps | +314.0 ps | +6.9 ps | 13,655 of 13,655 | 0 |
| mh_filt | shipped | 28,051 | 0 | 3,781 um2 | 40.6% | +107.5 ps | +16.3 ps | +162.0 ps | +18.9 ps | 28,133 of 28,133 | 0 |
| mh_frame | 16 channels | 24,830 | 0 | 3,606 um2 | 40.8% | +58.9 ps | +38.4 ps | +313.3 ps | +29.4 ps | 24,751 of 24,751 | 0 |
| mh_mem | shipped | 11,098 | 32 | 109,725 um2 | 65.3% | +58.7 ps | +35.7 ps | +591.2 ps | +16.1 ps | 12,395 of 12,395 | 0 |
| mh_nlp | shipped | 35,188 | 3 | 6,889 um2 | 40.3% | +172.9 ps | +36.1 ps | +287.1 ps | +20.2 ps | 35,550 of 35,550 | 0 |
| mh_norm | shipped | 37,146 | 0 | 5,021 um2 | 40.7% | +50.7 ps | +54.7 ps | +247.7 ps | +30.3 ps | 37,521 of 37,521 | 0 |
| mh_regs | 16 channels | 33,583 | 0 | 4,889 um2 | 41.4% | +89.3 ps | +64.9 ps | +322.2 ps | +41.0 ps | 33,740 of 33,740 | 0 |
| mh_tone | shipped | 24,993 | 1 | 4,109 um2 | 40.4% | +206.9 ps | +56.8 ps | +307.9 ps | +7.2 ps | 25,249 of 25,249 | 0 |

Every unit port has its own minimum and maximum delay, measured from the clock
at a flop of the unit. A few unit outputs follow unit inputs through logic
alone (`rec_ready` to `rec_taken` in mh_filt, the idle flags to `rec_ready` in
mh_norm, `nlp_busy` to `frame_accept` and `engine_busy` in mh_frame,
`cfg_tone_enable` to `tone_disable` in mh_tone and `engine_busy` to the APB
read data in mh_regs, for example). Each such port has its own arrival time in
the constraint file, split along its chain, so the units on either side and the
path through share one cycle and every part of it is timed after layout. The
constraints hold no timing exception.

mh_mem runs at 65% utilization with repair margins of 150 ps for setup and
80 ps for hold, which `syn/config.mk` gives with their reason, because its
routed clock reaches the macros later than the global-route estimate that the
repairs time with. Every other unit repairs hold with a 15 ps margin. A
detailed router took up to 13 GB.

## Known issues

The items below are open in release 1.0. None of them is a failing test, a
corruption of data or a hang.

- `cng_level_low` passes with seeds 1 to 3 (seed 1 is the seed of the test
  list), but with as little as 0.13 dB to spare (seed 3, +1.87 dB in the
  narrowband case at -70 dBm0 with a pole at 0.99). Over such a background
  0.8 s holds few independent stretches, and the differences of the cases
  with a pole at 0.99 scatter by about 1 dB (standard deviation) over seeds 1
  to 3. `cng_check` holds the power of every well-conditioned fit to 0.5 dB of
  `B/4096`, so the scatter comes from `B` and from the measured powers, not
  from the filter arithmetic. In a model of the specification `B/4096` is
  more than 2 dB from the long-term power of such a background 26% of the
  time at SMOOTH 8 (5.4% when averaged over 0.2 s). No change that gives a
  margin on every seed has been found yet.
- Near-end speech less than 9 dB above the background qualifies and moves
  `bg` with the shift SMOOTH until the excursion ends. In the selftest, 0.4 s
  of speech 6 dB above a background settled for 1 s leaves the narrowband
  comfort noise +0.83 to +0.91 dB above the background at SMOOTH 16.
- At SMOOTH 6 or below, `bg` follows the onsets of syllables so closely that
  `ps` seldom rises 3 dB above `base`, so the excursion that would return the
  level to `base` does not last 31 blocks. A far-end turn 50 ms after 1 s of
  speech with a syllable envelope (4 Hz, valleys 15 dB deep, peaks 15 dB above
  a -45 dBm0 background) gets comfort noise +3.0 to +3.7 dB above the
  background at SMOOTH 4 and 6 on the reference model at 512 and 1,024 taps
  (four seeds), and is within 2 dB 100 ms after the speech and at SMOOTH 7
  and up. No test of the list covers SMOOTH below 8.
- Other near-end speech still moves the comfort noise more than 2 dB in a
  behavioural model of the specification written from its text alone (not
  the reference model, and no test of the list): a single burst of 0.2 s 6 to
  10 dB above the background (up to +5.6 dB 50 ms after it at SMOOTH 8 and
  +4.8 dB at SMOOTH 12 for 6 dB, up to +9.9 dB at SMOOTH 4 to 8 for 10 dB, the
  same as before the excursions were added), because an excursion shorter
  than 31 blocks does not return to `base`; syllables whose
  valleys are 20 dB deep, so that the rising flanks start from the background
  (up to +9.8 dB); 5 s of bursts 40 dB above the background with pauses of
  50 ms, narrowband (+14 to +15 dB 50 ms after them); and speech that starts
  or ends together with a change of the background by 6 to 20 dB (up to
  20 dB off until the `stale` limit or the trial run takes the new level).
- Over a background through a one-pole filter at 0.99, `ps` dips often enough
  that a rise of such a background by more than 9 dB, which the `stale` seed
  takes, is interrupted by falls to the old level and new seeds. In the same
  model a far-end turn 3 s after a rise of 20 dB was still 21 dB low in one of
  six narrowband runs.
- At SMOOTH 14 or more over backgrounds near -80 dBm0, the floor of the step
  `(ps - bg) >>> shift` keeps `bg` near the lower values of `ps`: in a model of
  the specification the median level was 1.5 dB low over white noise and 3 to
  9 dB low over low-pass noise (design review B14). No test of the list
  covers it.
- `make test` misses the ten-minute aim, because `slot_2000` alone takes
  about 430 s of CPU on one thread after the builds. A profile of it puts 1.6% in
  Verilator's assertion-control query, which Verilator makes once per group of
  assertions. A build that profiles every statement puts about 18% in the
  bound checkers, spread over about 250 assertions, and most of the rest in
  the RTL, where the per-cycle loops over every channel in mh_regs, mh_norm,
  mh_dtd and mh_mem are the largest share.
  Two Verilator threads cost about four times the CPU, so they are not used.
- The whole CI run misses its half-hour aim on two cores and the budget of
  110 CPU-minutes. It took 98.8 minutes and 196.4 CPU-minutes on cores 0 and 1
  of an otherwise idle machine, of which `slot_2000` alone took 854 s of CPU,
  the mutants 1,758 s (908 s of it their builds) and the five scene tests of
  the processor 1,585 s. A machine of the same kind ran `slot_2000` in 442 s
  in an earlier timing, so the speed of such a machine varies between runs.
- `dtd_fresh_delay` passes by only 0.4 and 0.6 dB at noise 30 dB below the far
  end, and by 0.2 to 0.3 dB on seed 2, which is not in the test list. The fine
  step starts only when the noise-capped tracking ERLE levels off, at about 550
  to 700 ms, so the lower misadjustment has not fully settled by 1 s.
- A quiet channel gets the fine step late, because the tracking ERLE rises no
  faster than its error power forgets (about 4.3 dB per 2^TRACK tracking
  samples), and the flag can clear and set again while that ERLE creeps up. A
  small echo-path change that is not declared is tracked at the fine step.
- `mh_tone_path` and `mh_nlp_refit` each multiply 25 by 25 bits in one
  pipeline stage, which is wider than the one 24x16 multiply per stage that the
  rest of the block keeps to. Synthesis shows positive slack for both.
- The five-channel parameter set runs only `basic`, `random_traffic`,
  `reset_mid_traffic` and `mode_mix`, so the detector, tone and processor tests
  never run at a channel count that is not a power of two.
- A loud near end keeps the detector's smoothed Sin power high, so the first
  far-end burst after it sees about 65 ms of false double talk at ERL 6 dB.
- At the full tail lengths `dtd_fresh_delay` does not reproduce the training
  lockout that the settling count fixes, because max|x| is large and the echo
  rarely passes the Geigel test there. The lockout and its fix show in
  `dtd_clipped_silent_far` at the mid size, which runs from enable.
- A background sample needs about twice the tail length of far-end silence,
  because the far-end flag drops L samples after the last far-end sample and
  the quiet count needs L more. Pauses shorter than about 128 ms therefore never
  update the comfort-noise fit. `FAR_FLOOR` = 0 is legal and makes every far
  end permanently active, so no fit is possible with it.
- A background that rises by more than 9 dB above `bg` never qualifies and is
  taken only when the `stale` limit starts the seed, after 2 s narrowband and
  1 s wideband of far-quiet samples, so the comfort noise stays at the old
  level until then. Only a background that appears after digital silence is
  taken at once. A background of a few squared units, just above that silence
  (for example one unit of noise on 30% of the samples), is not silence and is
  taken in the same way.
- The narrowband coloured background's lag 2 reads about 0.04 low in the
  comfort noise, from the bias of 80-sample block estimates, so `cng_level`
  keeps a small margin to its limit of 0.1.
- `STATUS.ENGINE_BUSY` and `FRAME_LOAD` are range-checked, not predicted.
- The tail timing bounds of the specification (far-end activity within 16
  cycles of `rec_taken`, detector and tone decisions within 120, step scalars
  within 128 and every record finished within 200) are held by the bound
  checkers in every top-level run, but only the processor bench prints the worst case
  that it saw.
- The tone disabler's frequency tolerance is checked only inside its bounds
  (20 Hz off between consecutive blocks, 10 Hz off across a bridged block).
  The specification gives no offset that must be rejected, and `tone_reject`
  checks only that tones 150 Hz off raise nothing.
- At the shipped size every TUSER channel number is a legal channel, so
  `slot_2000` carries unexpected entries but no beat for an illegal channel.
- The reflection-coefficient guard of the refit is reached only by the refit's
  own testbench. A block autocorrelation is positive semidefinite, so in the
  block the guard can only trip through rounding.
- Three cover points read ports of the refit engine inside mh_nlp, so they follow
  a rename there.
- Mutant M12 is waived because it hangs the simulator at time zero. M18's line
  was rewritten with the register file's read path, so its row stays in the
  table and `make mutants` reports it as gone.
- A tap written while a clear is held in double talk would not show at the
  ports, because the clearing pass overwrites every tap. Only the tap-write
  invariant checker catches it in `clear_in_double_talk`.
- `reversal_in_comfort_noise` reverses the answer tone every 100 ms rather than
  every 450 ms, so that the gate is still closing when the first reversal
  comes without a longer run.
- The gate-level `basic` run processes only 18 samples, starts from Verilator's
  random initial values rather than X, and binds no checkers.
- The worst setup path before placement runs from the `rst_n` port, so it
  holds only with the buffered reset tree that the specification's Reset
  section asks for.
