# Mahina-LEC

Mahina-LEC is a line echo canceller for VoIP analog gateways. One instance
serves up to 32 channels, each with a 64 ms tail in narrowband (512 taps at
8 kHz) or wideband (1,024 taps at 16 kHz). Adaptation is improved proportionate
NLMS. Every channel's output leaves in a fixed slot of the 8 kHz frame, whatever
the mode mix, the adaptation state, register traffic or a downstream stall.

```
                 +-------------------------------------------------------+
 frame_strobe -->|  mh_frame                                             |
 s_rin  -------->|  input buffers -> job sequencer     output buffers -->|--> m_sout
 s_sin  -------->|  (sorted at the strobe)   |         slot table     -->|--> m_rout
                 +---------------------------|-----------------^---------+
                                             | job             | Sout, Rout
                 +-------------+    +--------v--------+   +----+-------+
                 |  mh_mem     |<-->|  mh_filt        |-->|  mh_norm   |
                 |  4 coef and |    |  2 taps/cycle   |rec|  energy,   |
                 |  4 history  |    |  IPNLMS pass    |   |  x'Gx step,|
                 |  banks      |    +-----------------+   |  reciprocal|
                 +-------------+             ^ step scalars +----+-----+
                                             +-------------------+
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
- Fixed output slots, shadowed APB configuration taking effect at the strobe,
  underrun, overrun, drop and late-handshake accounting.

The specification is [doc/interface.rst](doc/interface.rst). The register
header for software is [include/mh_lec_regs.h](include/mh_lec_regs.h).

## This release

The block adapts without double-talk control, passes e(n) to Sout and has no
tone disabler and no nonlinear processor or comfort noise. The double-talk
detector, echo-path-change and divergence control (mh_dtd), the tone disabler
(mh_tone) and the nonlinear processor (mh_nlp) are not built yet. Their
registers exist and read back.

## Build and test

You need Verilator 5, slang, Yosys with read_slang, GNU make and Python 3 with
NumPy and SciPy. `make formal` needs SymbiYosys, and `make synth` the
OpenROAD flow with its ASAP7 platform in `$FLOW_HOME`.

| Command | What it does |
| --- | --- |
| `make test` | All unit and top-level tests, including the target measurements |
| `make lint` | Verilator `-Wall` and slang on the simulation and ASAP7 builds |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make mutants` | The mutant table, each mutant against its test |
| `make coverage` | Line and branch coverage of the RTL over the test list |
| `make formal` | SymbiYosys proofs of the slot, tap-write and bank invariants |
| `make synth` | Full-size synthesis and slow-corner timing on ASAP7 (not in CI) |

`make test` is the test command. CI runs `.ci/run`, which installs the Python
packages and runs `make lint elab test`, then `make coverage` and `make formal`
side by side, then `make mutants`. The test plan is in
[doc/test_plan.rst](doc/test_plan.rst) and the design review in
[doc/design_review.rst](doc/design_review.rst).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Slot variation over 2,000 frames of mixed traffic, shipped size | 0 cycles | 0 cycles (171,136 beats, 158 dropped, 1,301 late), measured before the detectors and NLP were merged | `make test` (`slot_2000`) |
| Frame load, 32 wideband channels | 36,000 cycles | 33,972 cycles | `make test` (`frame_load_wb`) |
| ERLE after 1 s, white noise, ERL 6 to 20 dB, up to 40 ms delay | 30 dB | 34.1 to 41.3 dB (lowest 10 ms window after 1 s, four channels) | `make test` (`erle`) |
| Fixed point against floating-point IPNLMS, every 10 ms window | within 1 dB | 0.52 dB largest difference | `make test` (`erle`, `ipnlms_float`) |
| Pulse-train far end (voiced speech), ERLE in the last 100 ms | converges | 44.0 to 49.3 dB | `make test` (`pulse_far_end`) |
| `make test` on 8 cores | 10 minutes | not timed end to end; `slot_2000` alone needs about 14 minutes of CPU (0.43 s a frame) | `make test` |
| `.ci/run` on 2 cores (`taskset -c 0,1`, `JOBS=2`) | 60 minutes | not timed | `.ci/run` |
| Mutants killed | every row | 17 of 19 killed, 2 waived with reasons | `make mutants` |
| Cells and RAM macros, full size | | 249,024 cells, 32 fakeram7_2048x39 and 4 fakeram_256x64 | `make synth` |
| Worst setup slack at the slow corner, before placement | 0 ps or more | +86 ps from rst_n to s_apb_prdata, of which 546 ps is the unbuffered rst_n net (fanout 331), and +1,052 ps from a register or macro | `make synth` |
| mh_frame before placement: cells, macros, worst slack, worst slack from a register or macro | 0 ps or more | 50,813 cells, no macro, +693 ps, +1,820 ps | `make synth` |
| mh_mem, the same figures | 0 ps or more | 6,151 cells, 32 macros, +630 ps, +1,839 ps | `make synth` |
| mh_filt, the same figures | 0 ps or more | 25,420 cells, no macro, +748 ps, +1,158 ps | `make synth` |
| mh_norm, the same figures | 0 ps or more | 37,896 cells, no macro, +567 ps, +1,255 ps | `make synth` |
| mh_dtd, the same figures | 0 ps or more | 13,058 cells, 1 macro, +533 ps, +1,139 ps | `make synth` |
| mh_tone, the same figures | 0 ps or more | 26,981 cells, 1 macro, +566 ps, +1,052 ps | `make synth` |
| mh_nlp, the same figures | 0 ps or more | 29,269 cells, 2 macros, +376 ps, +1,166 ps | `make synth` |
| mh_regs, the same figures | 0 ps or more | 59,436 cells, no macro, +549 ps, +1,560 ps | `make synth` |
| Slot, tap-write and bank invariants at 2 channels of 8 and 32 taps | proved | proved, unbounded | `make formal` |
| RTL line and branch coverage | 90% | 99.1% lines, 99.2% branches (4 exclusions with reasons), measured on this RTL before the last six test entries were added | `make coverage` |

The ERLE figure is echo power over residual echo power, with the near-end noise
removed as the specification defines it. The `slot_2000` run carried 624
missing samples, 340 duplicate beats, 544 swaps with unexpected entries, 598
input beats in T0-1 and 591 in T0, 10,975 register reads (609 in T0-1, 579 in
T0 and 575 just after) and 3,826 writes (390 in T0-1 and 422 in T0), among them
about 400 each of enable, wideband, freeze, bypass and clear changes of random
channels, with random output stalls and 31 long ones. It took 727 s of CPU on a
machine loaded with 10 to 14 runnable jobs on 8 cores. The synthesis figures come before
placement, with no wire parasitics, so they are an early indication only. No
layout has been run.

## Known issues

Features not built yet:

- The double-talk detector (Geigel with correlation check, echo-path change,
  divergence) is specified in doc/interface.rst but not built. Adaptation runs
  without double-talk control, so near-end speech can disturb the
  coefficients, and `CH_ERLE`, `EPC_COUNT`, `DIVERGE_COUNT` and the EPC and
  DIVERGE interrupts read zero.
- The tone disabler is specified but not built. `CH_TONE` and the tone
  interrupts read zero, and a modem or fax call is not protected.
- The nonlinear processor with comfort noise is not built. Sout carries e(n)
  directly.

Open points in verification:

- The detector events (EPC, DIVERGE and the tone status bits) reach their
  registers at a cycle that the ports do not show, only by the end of the
  frame's engine activity, so their counters and status bits cannot be checked
  at an exact cycle in traffic.
- The low-priority reciprocal port is tied off at the top level, so no committed
  test exercises it or its arbitration against the step computation.
- At the shipped size every TUSER channel number is a legal channel, so
  `slot_2000` carries unexpected entries but no beat for an illegal channel.
- The five comfort-noise channels of `slot_2000` show no sample with the gate
  closed, so comfort noise does not yet play in that run. Its double talk and
  both tone disables do occur. The cause is not yet found.
- Mutant M05 is waived as equivalent by reasoning, without an eqy or mcy
  proof, and M12 is waived because it hangs the simulator at time zero.
- Coverage, formal proofs and layout are not part of CI yet, and no layout has
  been run.
- `make test` misses the ten-minute aim. `slot_2000` simulates 96 million
  cycles, and with the detectors and NLP in the design each frame costs about
  0.43 s of CPU, of which about three quarters is the RTL itself (the register
  file alone about a quarter) and the bound checkers about a tenth.
