# Hernani-CE

Hernani-CE is a 12-tap complex-baseband channel emulator for ultra-wideband
ranging radios. It takes four complex 12-bit samples per clock from an ADC
bus, passes them through 12 taps, each with its own Farrow fractional delay of
up to 8,192 samples, delay rate, Doppler rotation and gain ramp, and drives
four complex 16-bit samples per clock to a DAC bus. At 450 MHz this is
1.8 GS/s. Tap sets are committed at exact sample times over AXI4-Lite while
traffic flows.

```
            +-------------------------------------------------------------+
 adc_a ---->| delay memory a --> Farrow bank 0 --> combiner 0 ------------|--> dac_b
            |  (12 replicas)     (12 x 4 lanes)    (x coef, sum, atten,   |
            |        ^                ^             round, saturate)      |
            |        | row            | sel, offset, mu    ^ coef         |
            |        +--------- tap controller ------------+              |
            |        |  (delay, NCO, gain ramp, sine, coefficient)        |
 adc_b ---->| delay memory b --> Farrow bank 1 --> combiner 1 ------------|--> dac_a
            |                         ^                                   |
 AXI4-Lite->| registers, timebase <-> sequencer (staging, pending set)    |
 trigger -->|                                                             |--> irq
            +-------------------------------------------------------------+
```

## Features

The Duplex build (hce_duplex_top) is built and tested with these features:

- Two directions (A to B, B to A) sharing one reciprocal tap set.
- 12 taps, each with a 53-bit 13.40 delay accumulator and signed rate that
  saturates at both bounds, a 32-bit Doppler NCO and a complex gain ramping
  over a programmed number of samples.
- Farrow interpolation with W = 10 and M = 4 on a 16-bit fraction, designed
  for the peak error over the band (rtl/gen/hce_farrow_gen.py).
- Commits at an exact sample in any lane, late commits refused and flagged,
  a pending commit cancellable outside the commit lead.
- Output attenuation, saturation with 32-bit counters, two's complement or
  offset binary DAC format.
- AXI4-Lite registers, 64-bit sample count, trigger timestamp, sticky status
  and interrupt.
- Calibrated Gaussian noise per direction, each source with its own seed,
  from a combined 64-bit LCG and order-5 MRG with leap-ahead and an
  inverse-CDF transform accurate past 7 sigma.
- A fixed latency of 41 clocks, readable in the LATENCY register.

Scenario playback, the scenario RAM and the Array build are not built.

## Measured results

Every figure below was measured on the RTL in the simulator by the make target
named beside it.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Worst tap error, tones and band-limited noise within 0.3 fs, every tap | -50 dB | -63.7 dB | `make accuracy` |
| Worst error, tones at the band edge (+-0.3 fs) | -50 dB | -63.8 dB | `make accuracy` |
| RMS delay error across fractions, worst stimulus | 1 ps | 0.47 ps | `make accuracy` |
| Latency, zero-delay tap, both directions, 6 settings | 64 clocks, fixed | 41 clocks in every setting | `make latency` |
| Noise power error at 2.0, 100 and 6,144 LSB rms (unit output, DAC rounding included) | 0.1 dB | +0.092, +0.002, +0.002 dB | `make noise-stats` |
| Chi-square of 2^20 noise samples against the normal law, out to 5 sigma | pass at 0.001 | pass (p 0.11, 0.078, 0.075) | `make noise-stats` |
| Noise sequence against its software model | bit exact, 2^20 values | bit exact, 2,187,184 values | `make unit-noise` |
| Noise at both DAC outputs with no signal against the reference model | bit exact, 2^20 samples | bit exact, 2^20 samples an output | `make top-noise_bits` |
| Noise power at the DAC, 2.0, 300 and 6,000 LSB rms | 0.1 dB | +0.094, -0.021, +0.005 dB (worse output) | `make top-noise_power` |
| Top-level tests, every DAC word compared with the reference model | all pass | 78 of 78 | `make test-top` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 28 killed, 1 proved equivalent, 1 waived | `make mutants` |

Synthesis and timing of the full design have not been run yet.

## Known issues

| Item | Reason |
|---|---|
| Scenario playback and scenario RAM not built | Their registers answer SLVERR and set PROG_ERR. |
| Array build not built | It follows playback and the noise source. |
| Full-size synthesis and timing not run | Not yet done, so no timing figure is claimed. |
| Coverage and formal targets not in CI | They follow playback, whose proofs they hold. |
| Top-level testbench under Verilator needs two local changes | The model must be built as a C library, and one tap controller checker property using `$past` of a testbench-driven wire fails there only. |
| Noise power at the 2.0 LSB floor is +0.092 to +0.094 dB | Within 0.1 dB, but the DAC rounding alone costs 0.090 dB and 2^20 samples scatter by about 0.006 dB, so another seed could pass 0.1 dB. |
| Mutant M12 waived | Reset value of a capture-queue mask that no reachable state reads (dv/mutants/waivers.tsv). |

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, timeline, arithmetic, registers, commits, reset, noise |
| doc/design.rst | Units and the contracts between them |
| doc/design_review.rst | Review findings, fixes and the tests that cover them |
| sw/hce_regs.h | Register header for software |
| tools/tools.mk | Commands of the team tools for simulation, lint and elaboration |

## Running

`make check` runs lint, the elaboration check, the reference model's
self-test, the unit and top-level tests, the accuracy, latency and noise
measurements and the mutants. It is the command that continuous integration
runs. Single steps are `make lint`, `make elab`, `make unit`, `make test-top`,
`make accuracy`, `make latency`, `make noise-stats` and `make mutants`. The
tests need the simulator, Verilator, slang, Python 3 with NumPy and SciPy, and
Yosys with eqy.
