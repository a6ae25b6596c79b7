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
NumPy and SciPy.

| Command | What it does |
| --- | --- |
| `make test` | All unit and top-level tests, including the target measurements |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys elaboration with latch, loop and driver checks |

`make test` is the test command. CI runs `.ci/run`, which installs the Python
packages and runs `make lint elab test`.

## Measured results

## Known issues
