# Hernani-CE

Hernani-CE is a 12-tap complex-baseband channel emulator for ultra-wideband
ranging radios. It takes four complex 12-bit samples per clock from an ADC
bus, passes them through 12 taps, each with its own Farrow fractional delay of
up to 8,192 samples, delay rate, Doppler rotation and gain ramp, adds
calibrated Gaussian noise and drives four complex 16-bit samples per clock to
a DAC bus. At 450 MHz this is 1.8 GS/s. Tap sets are committed at exact sample
times, by the host over AXI4-Lite or from a scenario RAM that the host refills
during playback.

The Duplex build is shown below. The Array build has one input and one delay
memory, whose blocks feed two Farrow banks, combiners and noise sources, one
for each output, with a per-tap delay and phase offset for each output.

```
            +-------------------------------------------------------------+
 adc_a ---->| delay memory a --> Farrow bank 0 --> combiner 0 ------------|--> dac_b
            |  (12 replicas)     (12 x 4 lanes)    (x coef, sum, atten,   |
            |        ^                ^             noise, saturate) ^    |
            |        | row            | sel, offset, mu    ^ coef   noise 0|
            |        +--------- tap controller ------------+              |
            |        |  (delay, NCO, gain ramp, sine, coefficient)  noise 1|
 adc_b ---->| delay memory b --> Farrow bank 1 --> combiner 1 ------------|--> dac_a
            |                         ^                                   |
 AXI4-Lite->| registers, timebase <-> sequencer (staging, pending set,    |
 trigger -->|                         256-record scenario RAM)            |--> irq
            +-------------------------------------------------------------+
```

## Features

The following features are built and tested:

- Duplex build (two directions sharing one reciprocal tap set) and Array
  build (one input, two phase-coherent outputs with per-tap offsets).
- 12 taps, each with a 53-bit 13.40 delay accumulator and signed rate that
  saturates at both bounds, a 32-bit Doppler NCO and a complex gain ramping
  over a programmed number of samples.
- Farrow interpolation with W = 10 and M = 4 on a 16-bit fraction, designed
  for the peak error over the band (rtl/gen/hce_farrow_gen.py).
- Commits at an exact sample in any lane, with late commits refused and
  flagged and a pending commit cancellable outside the commit lead.
- Scenario playback from a 256-record ping-pong RAM, started by the host or
  by the trigger, with lateness, underrun, end of scenario and stop.
- Calibrated Gaussian noise per output from a combined 64-bit LCG and
  order-5 MRG with leap-ahead and an inverse-CDF transform.
- Output attenuation, saturation with 32-bit counters, two's complement or
  offset binary DAC format.
- AXI4-Lite registers, 64-bit sample count, trigger timestamp, sticky status
  and interrupt, and a fixed latency of 34 clocks in the LATENCY register.

## Measured results

Every figure below was measured by the make target named beside it. The
simulation figures come from the RTL in the simulator.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Worst tap error, tones and band-limited noise within 0.3 fs, every tap | -50 dB | -63.7 dB | `make accuracy` |
| Worst error, tones at the band edge (+-0.3 fs) | -50 dB | -63.8 dB | `make accuracy` |
| RMS delay error across fractions, worst stimulus | 1 ps | 0.47 ps | `make accuracy` |
| Latency, zero-delay tap, both directions, 6 settings | 64 clocks, fixed | 34 clocks in every setting | `make latency` |
| Latency, Array build, both outputs | same as Duplex | 34 clocks | `make test-array` (latency) |
| Noise power error at 2.0, 100 and 6,144 LSB rms (unit output, DAC rounding included) | 0.1 dB | +0.092, +0.002, +0.002 dB | `make noise-stats` |
| Chi-square of 2^20 noise samples against the normal law, out to 5 sigma | pass at 0.001 | pass (p 0.11, 0.078, 0.075) | `make noise-stats` |
| Noise sequence against its software model | bit exact, 2^20 values | bit exact, 2,187,184 values | `make unit-noise` |
| Noise at both DAC outputs with no signal against the reference model | bit exact, 2^20 samples | bit exact, 2^20 samples an output | `make top-noise_bits` |
| Noise power at the DAC, 2.0, 300 and 6,000 LSB rms | 0.1 dB | +0.094, -0.021, +0.005 dB (worse output) | `make top-noise_power` |
| Duplex top-level runs, every DAC word compared with the reference model | all pass | 96 pass, 2 fail as a known issue | `make test-top` |
| Array top-level runs, both outputs compared with the reference model | all pass | 68 of 68 | `make test-array` |
| Relative phase and delay between the Array outputs | within tolerance | 0.096 degree and 0.12 ps worst over 4 seeds | `make test-array` (relative_phase) |
| Sequencer proofs at small sizes: commit order, atomicity, nothing lost or applied twice, group staging within 16 clocks | pass | pass: k-induction depth 12, three unbounded (PDR), one bounded to depth 80, cover reached | `make formal` |
| Mutants killed or proved equivalent | 34 rows, at most 2 waived | 31 killed, 1 proved equivalent, 2 waived | `make mutants` |
| Worst setup slack, Duplex, ASAP7 slow corner, 450 MHz | 0 ps | -297 ps (timing report), -59 ps (layout estimate) | `make synth` |
| Duplex cells and area after synthesis | | 2.74 M cells, 519,602 registers, 579,527 um2, 592 macros | `make synth` |

## Known issues

| Item | Reason |
|---|---|
| Timing at 450 MHz not met | After two attempts the worst slack is -297 ps in the timing report and -59 ps in the layout estimate (`make synth`). The failing paths are single-stage multiplies in the Farrow bank, tap controller and noise source, and the commit selects of the tap controller. They must be split over more stages in the RTL. |
| play_swaps fails | The register unit accepts one sequencer write every 7 clocks, so a bank is refilled at one record per 112 clocks, not at the rate of one record per 16 clocks that the specification states. |
| Layout, equivalence check and gate-level simulation not run | `make pnr` is not built yet. |
| Array build not synthesized | Only the Duplex build is synthesized. |
| Noise power at the 2.0 LSB floor is +0.092 to +0.094 dB | Within 0.1 dB, but the DAC rounding alone costs 0.090 dB and 2^20 samples scatter by about 0.006 dB, so another seed could pass 0.1 dB. |
| Mutants M12 and M32 waived | Reset values that no reachable state reads (dv/mutants/waivers.tsv). |
| Line and branch coverage not in CI | The coverage run under Verilator is not finished. |
| One sequencer property is bounded | That a group reaches the pending set in time is proved to depth 80 only, because the unbounded proof did not finish in 20 minutes, and the k-induction proof of the other commit properties (depth 12) assumes it. |

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, timeline, arithmetic, registers, commits, playback, reset, noise |
| doc/design.rst | Units and the contracts between them |
| doc/design_review.rst | Review findings, fixes and the tests that cover them |
| sw/hce_regs.h | Register header for software |
| tools/README.rst | The team tools, their versions and the step each one runs |

## Running

`make check` runs lint and the elaboration check on both builds, the
reference model's self-test, the unit tests, the Duplex and Array top-level
tests, the accuracy, latency and noise measurements, the formal proofs of the
sequencer and the mutants. It is the command that continuous integration runs. Single steps
are `make lint`, `make elab`, `make unit`, `make test-top`, `make test-array`,
`make accuracy`, `make latency`, `make noise-stats` and `make mutants`, and a
single top-level test is `make top-<name>` or `make array-<name>`. `make synth`
runs outside CI. The tests need the simulator, Verilator, slang, Python 3 with
NumPy and SciPy, and Yosys with SymbiYosys and eqy.
