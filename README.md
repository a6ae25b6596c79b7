# Mahina-LEC

Mahina-LEC is a line echo canceller for VoIP analog gateways. One instance
serves up to 32 channels, each with a 64 ms tail in narrowband (512 taps at
8 kHz) or wideband (1,024 taps at 16 kHz). Adaptation is improved proportionate
NLMS with double-talk and echo-path-change control, and a nonlinear processor
replaces residual echo with comfort noise shaped like the near end's
background. Every channel's output leaves in a fixed slot of the 8 kHz frame,
whatever the mode mix, the adaptation state, register traffic or a downstream
stall.

```
                 +-------------------------------------------------------+
 frame_strobe -->|  mh_frame                                             |
 s_rin  -------->|  input buffers -> job sequencer     output buffers -->|--> m_sout
 s_sin  -------->|  (sorted at the strobe)   |         slot table     -->|--> m_rout
                 +---------------------------|-----------------^---------+
                                             | job             | Sout
                 +-------------+    +--------v--------+   +----+-------+
                 |  mh_mem     |<-->|  mh_filt        |   |  mh_nlp    |
                 |  4 coef and |    |  2 taps/cycle   |   |  gate, CNG,|
                 |  4 history  |    |  IPNLMS pass    |   |  refit     |
                 |  banks      |    +--------+--------+   +----^-------+
                 +-------------+       ^     | record          |
                                       |     +------+----------+----+
                          step scalars |     |      |               |
                                 +-----+-----v+ +---v-------+ +-----v-----+
                                 |  mh_norm   | |  mh_dtd   | |  mh_tone  |
                                 |  energy,   | |  Geigel,  | |  Goertzel,|
                                 |  x'Gx step,| |  ERLE,    | |  phase    |
                                 |  reciprocal| |  EPC      | |  reversal |
                                 +------------+ +-----------+ +-----------+
                 +-------------------------------------------------------+
 s_apb  <------->|  mh_regs: shadowed configuration, counters, statistics|--> irq
                 +-------------------------------------------------------+
```

## Features

- 32 channels, narrowband or wideband per channel, 64 ms tail.
- IPNLMS with the true x'Gx normalization, one pass per sample that updates
  each coefficient with e(n-1) and then uses it for y(n), two taps per cycle.
- 24-bit coefficients and 16-bit history in single-port banks with staggered
  addresses, so the two reads and two write-backs of a cycle never meet.
- Geigel double-talk detection confirmed by normalized cross-correlation, with
  hangover, ERL and ERLE tracking, echo-path-change detection with a raised
  step, and a coefficient clear on divergence.
- Answer-tone detection on Rin and Sin by Goertzel filters, with phase-reversal
  detection, which switches off the nonlinear processor or the whole canceller.
- Nonlinear processor with attenuation ramps and crossfades, background
  tracking in near-end silence, and comfort noise from an LFSR through a
  sixth-order all-pole filter refitted every 10 ms by fixed-point
  Levinson-Durbin.
- Fixed output slots, shadowed APB configuration taking effect at the strobe,
  underrun, overrun, drop and late-handshake accounting with exact event
  timing.

The specification is [doc/interface.rst](doc/interface.rst). The register
header for software is [include/mh_lec_regs.h](include/mh_lec_regs.h).

## Build and test

You need Verilator 5, slang, Yosys with read_slang, SymbiYosys, eqy, GNU make
and Python 3 with NumPy and SciPy. `make synth` needs the OpenROAD flow with
its ASAP7 platform in `$FLOW_HOME`.

| Command | What it does |
| --- | --- |
| `make test` | All unit and top-level tests, including the target measurements |
| `make lint` | Verilator `-Wall` and slang on the simulation and ASAP7 builds |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make coverage` | Line and branch coverage of the RTL over the test list |
| `make formal` | SymbiYosys proofs of the slot, tap-write and bank invariants |
| `make mutants` | The mutant table, each mutant against its test or its eqy proof |
| `make synth` | Full-size synthesis and slow-corner timing on ASAP7 (not in CI) |

`make test` is the test command. CI runs `.ci/run`, which installs the Python
packages and runs `make lint elab test`, then `make coverage` and `make formal`
side by side, then `make mutants`. Tests listed in `KNOWN_FAIL` in the Makefile
still run and print their failures, and they stand in the known issues below.
The test plan is in [doc/test_plan.rst](doc/test_plan.rst) and the design
review in [doc/design_review.rst](doc/design_review.rst).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Slot variation over 2,000 frames of mixed traffic, shipped size | 0 cycles | 0 cycles over 168,035 delivered beats (357,995 compared, 157 dropped, 1,333 late) | `make test` (`slot_2000`) |
| Frame load, 32 wideband channels | 36,000 cycles | 33,976 cycles | `make test` (`frame_load_wb`) |
| ERLE after 1 s, white noise, ERL 6 to 20 dB, up to 40 ms delay | 30 dB | 34.3 to 41.4 dB (lowest 10 ms window after 1 s, four channels) | `make test` (`erle`) |
| Fixed point against floating-point IPNLMS, every 10 ms window | within 1 dB | 0.61 dB largest difference | `make test` (`erle`, `ipnlms_float`) |
| Comfort-noise level against the near-end background, ERL 6 dB, far-end spurts | within 2 dB | -0.40 to +0.72 dB (two narrowband and two wideband channels) | `make test` (`cng_level`) |
| Pulse-train far end (voiced speech), ERLE in the last 100 ms | converges | 44.2 to 48.0 dB | `make test` (`pulse_far_end`) |
| Echo-path jump, time to 20 dB ERLE with the raised step and with MU alone | | 80 and 320 ms narrowband, 50 and 330 ms wideband | `make test` (`dtd_epc`) |
| Echo-path jump during double talk, time to 20 dB after the double talk | | 70 ms narrowband, 50 ms wideband, no tap written while frozen | `make test` (`dtd_echo_jump`) |
| `make test` on 8 cores | 10 minutes | 23 minutes 15 s | `make test` |
| Whole CI run on 8 cores | | 53 minutes | `.ci/run` |
| Mutants | every row killed or proved | 28 killed, M05 proved equivalent by eqy, M12 waived (hangs the simulator at time zero), M18 left the table (its line was rewritten), of 31 rows | `make mutants` |
| Slot, tap-write and bank invariants at 2 channels of 8 and 32 taps | proved | six unbounded proofs pass and every cover statement is reached, in 8 minutes | `make formal` |
| RTL line and branch coverage | 90% | 99.3% lines (756 of 761), 98.1% branches (865 of 882), exclusions with reasons in the test plan | `make coverage` |
| Cells and RAM macros, full size | | 249,024 cells, 32 fakeram7_2048x39 and 4 fakeram_256x64 | `make synth` |
| Worst setup slack at the slow corner, before placement | 0 ps or more | +86 ps from `rst_n` to `s_apb_prdata`, of which 546 ps is the unbuffered `rst_n` net (fanout 331), and +1,052 ps from a register or macro | `make synth` |

Synthesis by unit, at the slow corner before placement (`make synth`):

| Unit | Cells | Macros | Worst slack | Worst slack from a register or macro |
| --- | --- | --- | --- | --- |
| mh_frame | 50,813 | 0 | +693 ps | +1,820 ps |
| mh_mem | 6,151 | 32 | +630 ps | +1,839 ps |
| mh_filt | 25,420 | 0 | +748 ps | +1,158 ps |
| mh_norm | 37,896 | 0 | +567 ps | +1,255 ps |
| mh_dtd | 13,058 | 1 | +533 ps | +1,139 ps |
| mh_tone | 26,981 | 1 | +566 ps | +1,052 ps |
| mh_nlp | 29,269 | 2 | +376 ps | +1,166 ps |
| mh_regs | 59,436 | 0 | +549 ps | +1,560 ps |

The synthesis figures were measured before the register file's event counting
was restructured, and have not been measured since.

The ERLE figure is echo power over residual echo power, with the near-end noise
removed as the specification defines it. The `slot_2000` run carried 591
missing samples, 366 duplicate beats, 544 swaps with unexpected entries, 598
input beats in T0-1 and 605 in T0, 11,026 register reads (609 in T0-1, 635 in
T0 and 582 just after) and 3,701 writes (391 in T0-1 and 365 in T0), among them
about 300 each of enable, wideband, freeze, bypass and clear changes of random
channels, 165 `CH_NLP_ENABLE` and 142 `CH_TONE_ENABLE` writes and 305 detector
and processor settings, with random output stalls and 36 long ones. It also
carried double talk in 1,691 frames and three tone disables each of the
processor and of the canceller. No layout has been run.

## Known issues

Tests that fail and targets that are missed:

- `cng_level@erle` fails its comfort-noise spectral-shape check. The level
  target passes on every channel, but each refit uses a single 10 ms block of
  80 to 160 samples, so the fitted spectrum is noisy: lag 1 of the comfort
  noise on a white background reads -0.242 against -0.007, and lag 2 on a
  coloured wideband background differs by 0.132, against a limit of 0.1. The
  test is listed in `KNOWN_FAIL`.
- `make test` misses the ten-minute aim (23 minutes 15 s on 8 cores in the last `.ci/run`). `slot_2000` alone
  runs 2,000 frames at the shipped size at about 0.5 s of CPU a frame, about
  three quarters of it in the RTL. Two attempts (testbench and checker
  profiling, and a register file that counts only its own channel's events)
  brought the frame cost down but not the run under ten minutes. `.ci/run` on
  2 cores has not been timed.

Weaknesses found and not fixed:

- A channel that is cleared before its echo arrives (a pure delay longer than
  the first tracking samples) can reach TRAINED on near-end noise alone. At an
  ERL of 6 dB the echo then passes the Geigel test while the echo estimate is
  still small, and the channel stays in confirmed double talk for a long time.
  `dtd_clipped_silent_far` clears its channels after 10 ms so that they train
  on echo before the clipping starts. A fix would count ERLE toward the peak
  only after the tracking powers have settled.
- A loud near end keeps the detector's smoothed Sin power high, so the first
  far-end burst after it sees false double talk for about 60 ms.
- The five comfort-noise channels of `slot_2000` show no sample with the gate
  closed, so comfort noise does not play in that run. Double talk and both tone
  disables do occur there. The cause is not found.
- The detector events (EPC, DIVERGE and the tone status bits) reach their
  registers at a cycle that the ports do not show, so the testbench accepts
  either value from the frame's processing until the next accepted strobe.
  `STATUS.ENGINE_BUSY` and `FRAME_LOAD` are not predicted, only range-checked.
- At the shipped size every TUSER channel number is a legal channel, so
  `slot_2000` carries unexpected entries but no beat for an illegal channel.
- The reflection-coefficient guard of the refit is reached only by the refit's
  own testbench. A block autocorrelation is positive semidefinite, so in the
  block the guard can only trip through rounding.
- The refit engine promises its result 1,000 cycles after its start, which
  comes 10 cycles after the closing record, so the specification's bound from
  the record is met with the measured worst case of 535 cycles, not by the
  engine's own promise.
- `rtl/mh_dtd.v` (780 lines without comments) and `rtl/mh_nlp_refit.v` (648)
  are above the guideline of about 600 lines of logic for one file.
- Mutant M12 is waived because it hangs the simulator at time zero. M18's line
  was rewritten with the register file's read path, so that row has left the
  table and M31 was drawn in its place.
- No layout has been run (`make pnr` does not exist yet). The synthesis
  figures come before placement. The worst port path runs from the unbuffered
  `rst_n` net.
