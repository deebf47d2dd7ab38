# Hernani-CE

This repository holds release 1.0 of the Hernani-CE channel emulator and its
first companion block, the CIR accumulator. Both are written in
Verilog-2005 for ASAP7 at 450 MHz, with one clock domain each.

## Channel emulator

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

### Features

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

### Measured results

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
| Duplex top-level runs, every DAC word, response and read compared with the reference model | all pass | 141 of 141 | `make test-top` |
| Array top-level runs, both outputs compared with the reference model | all pass | 116 of 116 | `make test-array` |
| Relative phase and delay between the Array outputs | within tolerance | 0.072 degree and 0.12 ps worst over 4 seeds | `make test-array` (relative_phase) |
| Host writes accepted, burst with BREADY high | one a clock | 1.000 writes per clock | `make top-play_swaps` |
| Refill of a 128-record bank with its arm write | | 2,049 clocks | `make top-play_swaps` |
| Sustained playback, 128 records per (2,048 + 1 + D + COMMIT_LEAD / 4 + h) clocks, D = 3, h = 100 | no underrun over 4 refills | no underrun, and one clock faster underruns as predicted | `make top-play_swaps`, `make top-play_swaps_fast` |
| Register read and write response, BREADY and RREADY high | | R at k + 6, B at k + 5, slowest scenario RAM read 8 clocks with the sequencer idle, both builds | `make top-read_queue`, `make array-read_queue` |
| Line and branch coverage of the emulator's RTL, both builds' units and the Duplex top | 90 % | 100.0 % of 1,088 lines, 99.8 % of 516 branches, the constant functions of the carry-save, noise and rotation modules left out (dv/coverage/exclusions.txt) | `make coverage` |
| Test plan cover points | all hit | 34 of 34 | `make coverage` |
| Sequencer proofs at small sizes with a host write and read every clock: commit order, atomicity, nothing lost or applied twice, host port decisions | pass | pass: k-induction depth 20, three by PDR, three properties bounded to depth 80, cover reached | `make formal` |
| Mutants of the emulator's units killed or proved equivalent | at least 30 rows, half control, at most 2 waived | 43 rows, 23 in control: 38 killed, 3 proved equivalent, 2 waived | `make mutants` |
| Worst setup slack, Duplex, ASAP7 slow corner, 450 MHz | 0 ps | +114.0 ps (timing report), +265 ps (layout estimate), no failing endpoint, clock not relaxed | `make synth` |
| Worst setup slack, Array, ASAP7 slow corner, 450 MHz | 0 ps | +21.1 ps (timing report), +89 ps (layout estimate), no failing endpoint, clock not relaxed | `make synth SYNTH_BUILD=ARRAY` |
| Duplex cells, registers and area after synthesis | | 3.47 M cells, 620,989 registers, 683,949 um2, 592 macros | `make synth` |
| Array cells, registers and area after synthesis | | 3.54 M cells, 600,950 registers, 610,484 um2, 304 macros | `make synth SYNTH_BUILD=ARRAY` |
| Full-size Duplex netlist, started from X, single_tap against the reference model | pass, control outputs known after reset | pass, 5,264 DAC words, AXI valids and readys and irq known | `make synth`, then `make gate-single_tap` |

The worst setup slack of each unit in the full-size synthesis (timing
report, ps) is listed in the following table. Both builds were synthesized at
high effort with the clock not relaxed, from the present RTL.

| Unit | Duplex cells | Duplex worst | Duplex failing endpoints | Array cells | Array worst | Array failing endpoints |
|---|---|---|---|---|---|---|
| Host module (register unit and sequencer) | 51,596 | +114.0 | 0 | 50,640 | +376.2 | 0 |
| Tap controller | 632,075 | +114.4 | 0 | 906,443 | +21.1 | 0 |
| Delay memory (each) | 188,327 | +522.6 | 0 | 185,109 | +550.7 | 0 |
| Farrow bank (Duplex: one, two inputs; Array: each) | 1,770,505 | +270.8 | 0 | 878,492 | +275.6 | 0 |
| Combiner (each) | 209,766 | +389.3 | 0 | 209,750 | +389.4 | 0 |
| Noise source (source 0, both at +190.5) | 111,490 | +190.5 | 0 | 111,892 | +190.5 | 0 |

The worst path of the Array build is the first clock of the delay
accumulator's two-clock sum (the rate into the low 24 bits,
`u_loop_sums.g_far[5].low_q`), which synthesis builds as a ripple adder. In
the Duplex build the same path has a slack of 114.4 ps. The worst path of the Duplex build runs from the
AXI input `s_axi_wvalid`, under its input delay of 890 ps, to the write
credit register of the AXI front end.

Each unit, or a slice of it where the unit is past the size of one run, was
laid out alone under `syn/hce_unit.sdc` at 450 MHz, with separate minimum and
maximum delays on every port, and timed at the slow (WC) and fast (BC)
corners after routing. The results, from `make pnr-<unit>` and
`pnr/report.py`, are listed in the following table with the build that each
row stands for. Every routed netlist was proved equal to its RTL by the
equivalence checker. The register unit with the sequencer and the Array tap
slice were laid out from the present RTL. The other rows were laid out from
earlier RTL whose modules are unchanged since. The register unit differs
between the builds only in the build number of the CONFIG register, and was
laid out with the Duplex value.

| Unit laid out | Build | Cells | Macros | WC setup / hold ps | BC setup / hold ps | Reset recovery / removal ps (WC; BC) | Router DRC | Nets routed | Equivalent |
|---|---|---|---|---|---|---|---|---|---|
| Register unit and sequencer (hce_host), whole | both | 69,767 | 16 | 587 / 46 | 1,099 / 5 | 645 / 267; 1,309 / 127 | 0 | 71,356 of 71,356 | yes |
| Tap controller, one tap with one output (`tap_slice`) | Duplex | 62,941 | 0 | 662 / 32 | 1,334 / 1 | 1,263 / 132; 1,596 / 60 | 0 | 70,491 of 70,491 | yes |
| Tap controller, one tap with two outputs (`tap_slice_array`) | Array | 90,334 | 0 | 600 / 41 | 1,372 / 3 | 1,077 / 104; 1,518 / 42 | 0 | 102,114 of 102,114 | yes |
| Delay memory, head and one of 12 replicas | both | 31,945 | 24 | 992 / 46 | 1,424 / 5 | 1,424 / 173; 1,673 / 70 | 0 | 33,623 of 33,623 | yes |
| Farrow bank, one two-input lane of 48 | Duplex | 50,931 | 0 | 583 / 41 | 1,308 / 4 | no reset | 0 | 65,822 of 65,822 | yes |
| Combiner, whole | both | 276,218 | 0 | 482 / 56 | 1,344 / 10 | 1,142 / 140; 1,534 / 50 | 0 | 346,956 of 346,956 | yes |
| Noise source 0, whole | both | 124,871 | 0 | 382 / 46 | 1,315 / 4 | 1,083 / 201; 1,499 / 97 | 0 | 149,634 of 149,634 | yes |

## CIR accumulator

The CIR accumulator is the first companion block, a UWB receiver's channel
estimator that is usable on its own. It adds the received preamble
coherently over up to 4,096 symbols at four samples per clock, correlates the
accumulated symbol with a ternary code of up to 127 entries to give the
channel impulse response, finds the first path by a leading-edge search back
from the strongest path and stamps the edge with a 64-bit sample time and a
16-bit fraction. It takes the emulator's ADC bus format and shares its AXI
front end, timebase, RAM wrapper, synchronizers and carry-save tree. Its top
is `hce_cir_top` with the file list `rtl/hce_cir.f`.

```
            +--------------------------------------------------------------------------+
 adc ------>| accumulation ---> correlator ---> CIR memory ---> detector ---> stamp    |
            | (input reg,       (4 lanes x      (512 words     (scale, power, (divider, |
            |  512 words x 4,    127 taps,       x 4 lanes)     peak, noise,   edge,    |
            |  read-add-write)   scale OR)          ^           threshold,     time-    |
            |       ^                ^              | CIR read   edge pass)     stamp)   |
            |       |                |              |              ^              ^    |
            |       +---- run control (start modes, check, snapshot, timeline,   |    |
            |                  phases, abort) ----------------------+--------------+    |
            |                        ^                                                 |
 AXI4-Lite->| AXI front end --> registers, timebase, trigger, status, results          |
 trigger -->|                                                                          |--> irq
            +--------------------------------------------------------------------------+
```

### Features

The following features are built and tested:

- Accumulation of N = 1 to 4,096 symbols of P = 64 to 2,048 samples at
  four samples per clock with no stall, the first symbol written without a
  read.
- Correlation with a ternary code of K = 1 to 127 entries at a pulse
  spacing of S = 1 to 16 bus words, in four lanes of 127-tap transposed
  filters read in residue-group order.
- Scale to 18 bits, power, peak with the lowest index on ties, noise mean
  over a cyclic window of 2^NL taps, threshold from a noise factor and a
  peak factor, and a fixed-length leading-edge pass of W up to
  min(1,023, P / 2) taps.
- Edge fraction by a 16-step restoring divider and a 64.16 timestamp.
- Starts now, at a programmed sample time or at the trigger, refused with
  BUSY, CONFIG or LATE on the state that every earlier write leaves, and an
  abort from every phase.
- DONE a fixed number of clocks after the last accumulated sample, set by K,
  S and W only.
- CIR read window of 2,048 entries at the register read latency, served only
  with a valid result.

### Measured results

Every figure below was measured by the make target named beside it.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Top-level runs, every response, read, result register and CIR word compared with the reference model | all pass | 57 of 57 | `make test-cir` |
| DONE after the clock that carries the last accumulated sample | at most 2,048 clocks, as the specification's formula | 1,944 clocks at most (K = 32, S = 16, W = 1,023), 19 settings, every one equal to the formula | `make cir-done-time` |
| Reference model against the independent NumPy model, every result and CIR entry | 0 mismatches | 102 configurations, 0 mismatches | `make cir-crosscheck` |
| Single path at 16 fractional delays, m-sequences of 31 and 127 at two samples per chip (P = 992, 1,016), N = 32, SNR 20 dB | first path at the right tap, edge position increasing with the delay | pass, spread of edge position minus delay 0.507 and 0.502 samples | `make cir-physical` |
| Two paths, first path 6 and 12 dB weaker than a path 3 to 6 samples later | edge at the first path | pass, 16 runs each, both codes | `make cir-physical` |
| Correlator, accumulation, detector and stamp against behavioural models of the specification | all pass | pass | `make unit-cir_corr`, `make unit-cir_detect` |
| Mutants of the block's own units | 30 rows, half control, killed or proved equivalent | 30 rows (M71 to M100), 15 in control: 26 killed, 4 proved equivalent, none waived | `make mutants` |
| Worst setup slack, ASAP7 slow corner, 450 MHz | 0 ps | +33.2 ps (timing report), +81 ps (layout estimate), no failing endpoint, clock not relaxed | `make synth SYNTH_BUILD=CIR` |
| Cells, registers and area after synthesis | | 162,838 cells, 44,283 registers, 35,020 um2, 28 macros | `make synth SYNTH_BUILD=CIR` |

## Known issues

| Item | Reason |
|---|---|
| Thin setup margins at full size | Both builds meet 450 MHz at full size, by +114.0 ps (Duplex) and +21.1 ps (Array) in the timing report (`make synth`), and no build was laid out whole. The paths nearest the clock, found in the full-size and unit runs, are the AXI write-valid input into the front end's write credit (+114.0 ps in the Duplex run), the first clock of the delay accumulator's two-clock sum (a 24-bit ripple add from the rate register), the sequencer's apply lane, which fans out to every tap's commit selects in one clock (+269 ps at the border of the one-tap slice), the staging-set clear of the host module, which fans out to 6,144 staging bits (+325 ps in the unit), and the noise transform's stage-6 add (+276 ps in the unit). The upper 32-bit increments of the timebase counters are 29 to 32 logic levels deep, though about 530 ps from the clock in the unit run. |
| Layout at reduced sizes | The tap controller (one slice for each build), delay memory and Farrow bank were laid out as one slice each, noise source 1 was not laid out (it differs from source 0 only in its addend), and no build was laid out whole. The Farrow lane was laid out with the two inputs of the Duplex bank, and the Array's one-input lane, which is the same lane with one input fewer, was not laid out. The combiner meets timing only with repair margins of 40 ps setup and 15 ps hold set for it alone in `pnr/units.mk`. Hold slack at BC is 1 to 10 ps on every unit (1 ps on the Duplex tap slice and 3 ps on the Array tap slice). |
| Three sequencer properties bounded | That the drain after a stop ends inside the 15-clock hold, that a cancel drops only a host commit, and that no host write shares a bank with the fetch are proved to depth 80 only, and the local and fetch proofs assume them. The unbounded proof that a group reaches the pending set in time (task time of `formal/hce_seq.sby`) did not finish in 20 minutes and is not in CI. Two attempts at k-induction to depth 20 with invariants over the pending set, playback state, bank ownership, fetch state and stop hold passed the base case to depth 20, but induction failed on the lateness limit of the fetch after a start (first attempt: the first fetch waiting for its bank, second: the limit taken from the start time), and each run took about 15 minutes beside other jobs. The invariants run in simulation as assertions of the sequencer checker. |
| One sequencer branch not covered | 143 of 144 sequencer branches are hit (`make coverage`). |
| Mutants M12 and M32 waived | Reset values that no reachable state reads (dv/mutants/waivers.tsv). |
| Full-size synthesis needs about 16 GB | The Duplex run of the present RTL took 13 minutes on 6 threads with a peak of 16.0 GB, and the Array run 10 minutes on 6 threads with 7.7 GB (`make synth`). A Duplex run beside other large jobs on a 24 GB machine was killed for lack of memory, here as in earlier work. |
| CIR accumulator not yet covered, proved or laid out | Its line and branch coverage, formal proofs and layout are not made yet. Its units run under bound checkers in every CIR run, and its full-size synthesis is listed above. |
| CIR detector margin | The CIR accumulator meets 450 MHz by +33.2 ps in the timing report (`make synth SYNTH_BUILD=CIR`), on the detector's power add. The stamp's 36-bit operand subtracts missed by 31 ps in an earlier run of the whole block and are now formed in two halves. |
| CIR edge fraction is linear in power | The fraction g interpolates linearly between the powers of two taps, as specified. On the Gaussian pulse of `make cir-physical` the edge position lies 1.75 to 2.26 samples before the pulse peak, depending on the fractional delay, so it increases with the delay but its spread over one sample is 0.5 sample (about 280 ps at 1.8 GS/s). |

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, timeline, arithmetic, registers, commits, playback, reset, noise |
| doc/design.rst | Units and the contracts between them |
| doc/design_review.rst | Review findings, fixes and the tests that cover them, both blocks |
| sw/hce_regs.h | Register header for software |
| doc/cir_interface.rst | CIR accumulator: ports, timeline, arithmetic, registers, reset |
| doc/cir_design.rst | CIR accumulator: units, timeline and the contracts between them |
| sw/hce_cir_regs.h | CIR accumulator register header for software |
| tools/README.rst | The team tools, their versions and the step each one runs |

## Running

`make check` runs lint and the elaboration check on both builds and the CIR
accumulator, the self-tests of both reference models, the cross-check of the
CIR model against the NumPy model and the CIR physical cases, the unit
tests, the Duplex, Array and CIR top-level tests, the accuracy, latency and
noise measurements, line and branch coverage of the emulator, the formal
proofs of the sequencer and the mutants of both blocks. It is the
command that continuous integration runs. The steps run side by side on
`JOBS` job slots (the number of cores unless set), and each simulation,
build or proof task waits for a slot of its own. Every step writes its log
to `build/check`, which is printed when the step ends, and the closing line
counts the steps that passed. The target fails if any step fails or cannot
run. Single steps are `make lint`, `make elab`, `make unit`, `make test-top`,
`make test-array`, `make test-cir`, `make accuracy`, `make latency`,
`make noise-stats`, `make coverage`, `make formal` and `make mutants`, which
also run on `JOBS` slots, and a single top-level test is `make top-<name>`,
`make array-<name>` or `make cir-<name>`. `make cir-done-time` measures the
time to DONE of the CIR accumulator. In `make coverage` the `noise_power` test runs at a
quarter of its length, with windows of 32,768 output clocks at 3.0 LSB rms
and 8,192 at 300 and 6,000 LSB rms (`+NOISE_CLOCKS=32768`), and keeps every
check. It reaches the same lines, branches and cover points as the full
run, and the noise power figures come from the full-length simulator runs
(`make top-noise_power`, `make array-noise_power`). `make synth` (with
`SYNTH_BUILD=ARRAY` or `SYNTH_BUILD=CIR` for the other tops), `make pnr` and
`make gate-<test>` (after `make synth`) run outside CI, and tools/README.rst
gives their settings. The
tests need the simulator, Verilator, slang, Python 3 with NumPy and SciPy,
and Yosys with SymbiYosys and eqy.
