# Hernani-CE

Hernani-CE is a 12-tap complex-baseband channel emulator for ultra-wideband
ranging radios. It takes four complex 12-bit samples per clock from an ADC
bus, passes them through 12 taps, each with its own Farrow fractional delay of
up to 8,192 samples, delay rate, Doppler rotation and gain ramp, adds
calibrated Gaussian noise and drives four complex 16-bit samples per clock to
a DAC bus. At 450 MHz this is 1.8 GS/s. Tap sets are committed at exact sample
times, by the host over AXI4-Lite or from a scenario RAM that the host refills
during playback.

The Duplex build is shown below. Both directions use one tap set, so one
Farrow bank interpolates both inputs with shared fractions. The Array build
has one input and one delay memory, whose blocks feed two Farrow banks,
combiners and noise sources, one for each output, with a per-tap delay and
phase offset for each output.

```
            +---------------------------------------------------------------+
 adc_a ---->| delay memory a --+                 +--> combiner 0 ----------|--> dac_b
            |  (12 replicas)   +--> Farrow bank -+    (x coef, sum, atten, |
 adc_b ---->| delay memory b --+   (12 taps x 4  +--> combiner 1 ----------|--> dac_a
            |                       lanes x 2)        noise, saturate)     |
            |       ^ row              ^ mu             ^ coef   ^ noise 0, 1
            |       +----------- tap controller --------+                  |
            |         (delay, NCO, gain ramp, sine, coefficient)            |
 AXI4-Lite->| AXI front end --> register file, timebase                     |
 trigger -->|  (a write a clock)  sequencer (staging, pending set,          |
            |                     256-record scenario RAM)                  |--> irq
            +---------------------------------------------------------------+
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
- AXI4-Lite slave that accepts one write and one read a clock into a fixed
  three-clock pipeline, with in-order responses, every outcome defined at
  the acceptance clock, and scenario refill during playback at the host's
  write rate.
- 64-bit sample count, trigger timestamp, sticky status and interrupt, and
  a fixed latency of 34 clocks in the LATENCY register.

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
| Noise power error at 3.0, 100 and 6,144 LSB rms, worst of 4 seeds (unit output, DAC rounding included) | 0.1 dB | +0.041, +0.002, +0.002 dB, estimate spread 0.006 dB | `make noise-stats` |
| Chi-square of 2^20 noise samples against the normal law, out to 5 sigma, 12 runs | pass at 0.001 | pass, smallest p 0.042 | `make noise-stats` |
| Noise sequence against its software model | bit exact, 2^20 values | bit exact, 2,187,184 values | `make unit-noise` |
| Noise at both DAC outputs with no signal against the reference model | bit exact, 2^20 samples | bit exact, 2^20 samples an output, both builds | `make top-noise_bits`, `make array-noise_bits` |
| Noise power at the DAC, 3.0, 300 and 6,000 LSB rms, worst of 4 seeds and both outputs | 0.1 dB | +0.045, -0.021, +0.035 dB (Duplex and Array alike) | `make top-noise_power`, `make array-noise_power` |
| Duplex top-level runs, every DAC word, response and read compared with the reference model | all pass | 123 of 123 | `make test-top` |
| Array top-level runs, both outputs compared with the reference model | all pass | 95 of 95 | `make test-array` |
| Relative phase and delay between the Array outputs | within tolerance | 0.072 degree and 0.12 ps worst over 4 seeds | `make test-array` (relative_phase) |
| Host writes accepted, burst with BREADY high | one a clock | 1.000 writes per clock | `make top-play_swaps` |
| Refill of a 128-record bank with its arm write | | 2,049 clocks | `make top-play_swaps` |
| Sustained playback, 128 records per (2,048 + 1 + D + COMMIT_LEAD / 4 + h) clocks, D = 3, h = 100 | no underrun over 4 refills | no underrun, and one clock faster underruns as predicted | `make top-play_swaps`, `make top-play_swaps_fast` |
| Register read and write response, BREADY and RREADY high | | R at k + 6, B at k + 5, slowest scenario RAM read 8 clocks, both builds | `make top-read_queue`, `make array-read_queue` |
| Line and branch coverage of the RTL, both builds' units and the Duplex top | 90 % | 100 % of 1,059 lines, 99.8 % of 476 branches, the noise source's constant functions left out (dv/coverage/exclusions.txt) | `make coverage` |
| Test plan cover points | all hit | 26 of 26 | `make coverage` |
| Sequencer proofs at small sizes with a host write and read every clock: commit order, atomicity, nothing lost or applied twice, host port decisions | pass | pass: k-induction depth 20, three by PDR, three properties bounded to depth 80, cover reached | `make formal` |
| Mutants killed or proved equivalent | at least 30 rows, half control, at most 2 waived | 39 rows, 20 in control: 33 killed, 4 proved equivalent, 2 waived | `make mutants` |
| Worst setup slack, Duplex, ASAP7 slow corner, 450 MHz | 0 ps | -386.6 ps (timing report), -90 ps (layout estimate) | `make synth` |
| Worst setup slack, Array, ASAP7 slow corner, 450 MHz | 0 ps | -394.1 ps (timing report), -43 ps (layout estimate) | `make synth SYNTH_BUILD=ARRAY` |
| Duplex cells, registers and area after synthesis | | 2.83 M cells, 535,430 registers, 599,403 um2, 592 macros | `make synth` |
| Array cells, registers and area after synthesis | | 2.88 M cells, 519,512 registers, 523,782 um2, 304 macros | `make synth SYNTH_BUILD=ARRAY` |
| Full-size Duplex netlist, started from X, single_tap against the reference model | pass, control outputs known after reset | pass, 5,264 DAC words, AXI valids and readys and irq known | `make synth`, then `make gate-single_tap` |

The worst setup slack of each unit in the full-size synthesis (timing
report, ps) is listed in the following table. It was measured before the
register unit and the sequencer were joined in one host module and their
time compares were split.

| Unit | Duplex cells | Duplex worst | Duplex failing endpoints | Array cells | Array worst | Array failing endpoints |
|---|---|---|---|---|---|---|
| Register unit | 5,395 | +293.8 | 0 | 5,371 | +18.2 | 0 |
| Sequencer | 47,634 | -155.8 | 17 | 46,026 | -150.4 | 18 |
| Tap controller | 438,844 | -250.6 | 1,735 | 669,846 | -394.1 | 3,898 |
| Delay memory (each) | 188,327 | +522.6 | 0 | 185,682 | +472.4 | 0 |
| Farrow bank (Duplex: one, two inputs; Array: each) | 1,427,131 | -386.6 | 11,212 | 722,771 | -386.9 | 4,785 |
| Combiner (each) | 160,719 | -193.3 | 953 | 160,738 | -186.1 | 937 |
| Noise source (worse of two) | 104,537 | -267.4 | 34 | 104,893 | -313.7 | 34 |

Each unit, or a slice of it where the unit is past the size of one run, was
laid out alone under `syn/hce_unit.sdc` at 450 MHz, with separate minimum and
maximum delays on every port, and timed at the slow (WC) and fast (BC)
corners after routing. The results, from `make pnr-<unit>` and
`pnr/report.py`, are listed in the following table. Every routed netlist was
proved equal to its RTL by the equivalence checker. The register unit and
the sequencer were laid out before they were joined in one host module and
their time compares were split, and were not laid out again.

| Unit laid out | Cells | Macros | WC setup / hold ps | BC setup / hold ps | Reset recovery / removal ps (WC; BC) | Router DRC | Nets routed | Equivalent |
|---|---|---|---|---|---|---|---|---|
| Register unit and sequencer (hce_host), whole | 72,861 | 16 | 159 / 40 | 943 / 5 | 424 / 294; 1,190 / 130 | 0 | 74,462 of 74,462 | yes |
| Tap controller, one tap | 45,025 | 0 | 285 / 44 | 1,238 / 4 | 1,519 / 106; 1,723 / 38 | 0 | 49,652 of 49,652 | yes |
| Delay memory, head and one of 12 replicas | 31,945 | 24 | 992 / 46 | 1,424 / 5 | 1,424 / 173; 1,673 / 70 | 0 | 33,623 of 33,623 | yes |
| Farrow bank, one two-input lane of 48 | 43,352 | 0 | 148 / 40 | 1,160 / 2 | no reset | 0 | 56,085 of 56,085 | yes |
| Combiner, whole | 228,103 | 0 | 290 / 48 | 1,235 / 12 | 1,236 / 141; 1,586 / 52 | 0 | 274,624 of 274,624 | yes |
| Noise source 0, whole | 117,453 | 0 | 376 / 42 | 1,299 / 4 | 1,422 / 204; 1,653 / 97 | 0 | 140,579 of 140,579 | yes |

## Known issues

| Item | Reason |
|---|---|
| Timing at 450 MHz not met at full size | After two attempts the full-size synthesis misses the clock in both builds, by -386.6 ps (Duplex) and -394.1 ps (Array) in the timing report and -90 ps and -43 ps in the layout estimate (tables above, `make synth`). The worst paths are the Farrow subfilter stage that forms the constant products of the window's pair sums, the tap controller's single-cycle loops, the first partial products of the combiner's coefficient multiply, the noise source's scale and transform products and a few sequencer paths. Every unit or slice laid out alone meets timing at both corners, but no full-size build was laid out. A rework that put the Farrow constant products and Horner steps, the combiner, rotation and noise transform products in carry-save form and split the tap controller's loops over two clocks reached -56.1 ps in the timing report and +119 ps in the layout estimate for Duplex, but it made the design about ten times larger for Verilator (lint took 28 minutes, and the coverage build wrote 1.9 GB of C++ that could not be compiled in the CI time), so it is not in this release. The sequencer's split time compares and the host module are in. |
| Layout at reduced sizes | The tap controller, delay memory and Farrow bank were laid out as one slice each, noise source 1 was not laid out (it differs from source 0 only in its addend), and no build was laid out whole. The combiner meets timing only with repair margins of 40 ps setup and 15 ps hold set for it alone in `pnr/units.mk`. Hold slack at BC is 2 to 12 ps on every unit. The host module was not laid out after its time compares were split. |
| Three sequencer properties bounded | That the drain after a stop ends inside the 15-clock hold, that a cancel drops only a host commit, and that no host write shares a bank with the fetch are proved to depth 80 only, and the local and fetch proofs assume them. The unbounded proof that a group reaches the pending set in time (task time of `formal/hce_seq.sby`) did not finish in 20 minutes and is not in CI. Two attempts at k-induction to depth 20 with invariants over the pending set, playback state, bank ownership, fetch state and stop hold passed the base case to depth 20, but induction failed on the lateness limit of the fetch after a start (first attempt: the first fetch waiting for its bank, second: the limit taken from the start time), and each run took about 15 minutes beside other jobs. The invariants run in simulation as assertions of the sequencer checker. |
| One sequencer branch not covered | 143 of 144 sequencer branches are hit (`make coverage`). |
| Mutants M12 and M32 waived | Reset values that no reachable state reads (dv/mutants/waivers.tsv). |
| Unit synthesis needs a flat file list | `make synth` does not follow a `-f` line inside `SYNTH_F`, so a layout wrapper synthesized alone with `SYNTH_F=pnr/units.f` stops with an error, and its sources must be listed in one flat file. |
| Full-size synthesis needs about 14 GB | It took about 20 minutes on 8 cores at high effort, and was killed once for lack of memory beside other jobs. |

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
tests, the accuracy, latency and noise measurements, line and branch
coverage, the formal proofs of the sequencer and the mutants. It is the
command that continuous integration runs. The steps run side by side on
`JOBS` job slots (the number of cores unless set), and each simulation,
build or proof task waits for a slot of its own. Every step writes its log
to `build/check`, which is printed when the step ends, and the closing line
counts the steps that passed. The target fails if any step fails or cannot
run. Single steps are `make lint`, `make elab`, `make unit`, `make test-top`,
`make test-array`, `make accuracy`, `make latency`, `make noise-stats`,
`make coverage`, `make formal` and `make mutants`, which also run on `JOBS`
slots, and a single top-level test is `make top-<name>` or
`make array-<name>`. `make synth`, `make pnr` and `make gate-<test>` (after
`make synth`) run outside CI, and tools/README.rst gives their settings. The
tests need the simulator, Verilator, slang, Python 3 with NumPy and SciPy,
and Yosys with SymbiYosys and eqy.
