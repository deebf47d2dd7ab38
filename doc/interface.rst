==============================================
Hernani-CE Channel Emulator: Interface
==============================================

.. sectnum::

Design
======

Hernani-CE is a 12-tap complex-baseband channel emulator. It takes four
complex samples per clock from an ADC bus, passes each input stream through
12 taps, each with its own delay, delay rate, Doppler rotation and gain, adds
calibrated Gaussian noise and drives four complex samples per clock onto a DAC
bus. At 450 MHz this is 1.8 GS/s. The delay of each tap reaches 8,192 samples
(4.55 us). Tap sets are loaded at exact sample times, either by the host or
from a scenario RAM that the host refills during playback.

The block has one clock domain (``clk``) and one reset (``rst_n``). The sample
buses have no valid or ready and are taken and driven on every clock. Nothing
in the sample path stalls.

Two builds are delivered. They have the same register map and the same tap
behaviour.

The builds are listed in the following table.

========  ================  =================  =============================
Build     Top module        Inputs             Outputs
========  ================  =================  =============================
Duplex    hce_duplex_top    adc_a, adc_b       dac_b (from a), dac_a (from b)
Array     hce_array_top     adc                dac_0, dac_1 (both from adc)
========  ================  =================  =============================

In the Duplex build one tap set serves both directions. Output 0 is the A to
B direction (``dac_b``) and output 1 is the B to A direction (``dac_a``). In
the Array build both outputs are driven from the one input, and each output
adds its own per-tap delay offset and phase offset from the tap record.

Ports
=====

Every port is synchronous to the rising edge of ``clk`` except ``rst_n`` and
``trigger``.

The ports of hce_duplex_top are listed in the following table.

===================  =====  =====  ===========================================
Port                 Dir    Width  Description
===================  =====  =====  ===========================================
clk                  in     1      Clock, 450 MHz
rst_n                in     1      Reset, active low, asynchronous assert
s_axi_awaddr         in     15     AXI4-Lite write address
s_axi_awprot         in     3      Ignored
s_axi_awvalid        in     1
s_axi_awready        out    1
s_axi_wdata          in     32
s_axi_wstrb          in     4
s_axi_wvalid         in     1
s_axi_wready         out    1
s_axi_bresp          out    2      OKAY (0) or SLVERR (2)
s_axi_bvalid         out    1
s_axi_bready         in     1
s_axi_araddr         in     15     AXI4-Lite read address
s_axi_arprot         in     3      Ignored
s_axi_arvalid        in     1
s_axi_arready        out    1
s_axi_rdata          out    32
s_axi_rresp          out    2      OKAY (0) or SLVERR (2)
s_axi_rvalid         out    1
s_axi_rready         in     1
trigger              in     1      Asynchronous, rising edge active
irq                  out    1      Level, active high
adc_a_i, adc_a_q     in     48     Input A, 4 lanes of 12-bit two's complement
adc_b_i, adc_b_q     in     48     Input B
dac_a_i, dac_a_q     out    64     Output 1 (B to A), 4 lanes of 16 bits
dac_b_i, dac_b_q     out    64     Output 0 (A to B)
===================  =====  =====  ===========================================

hce_array_top has the same clock, reset, AXI4-Lite, trigger and interrupt
ports, and the sample ports listed in the following table.

===================  =====  =====  ===========================================
Port                 Dir    Width  Description
===================  =====  =====  ===========================================
adc_i, adc_q         in     48     Input, 4 lanes of 12-bit two's complement
dac_0_i, dac_0_q     out    64     Output 0
dac_1_i, dac_1_q     out    64     Output 1
===================  =====  =====  ===========================================

Lane k of a sample bus occupies bits [12k+11:12k] of an ADC port and bits
[16k+15:16k] of a DAC port. Lane 0 is the earliest sample of the clock.

Timeline
========

Reset and the first clock
-------------------------

``rst_n`` is synchronized inside the block by two flops. Let the first rising
edge of ``clk`` at which ``rst_n`` is sampled high be edge 1. The block leaves
reset at edge 3, which is called E(0), and the edge m clocks later is E(m).
The ADC word sampled at E(m) carries input samples 4m to 4m + 3 (lane k is
sample 4m + k). The sample count at E(m) is 4m.

While ``rst_n`` is low, and until E(0), every AXI ready and valid output is
low, ``irq`` is low and every DAC port is zero. The first AXI handshake can
complete at E(0).

Latency
-------

Output sample n is the sample whose zero-delay tap carries input sample n. The
DAC word carrying output samples 4m to 4m + 3 (lane k is sample 4m + k) is
launched from the output register at edge E(m + L) and is seen by a monitor
at E(m + L + 1). L is a constant of the design, the same in both builds and
for every register setting, and is readable in the LATENCY register. In this
release L is 34 clocks.

DAC words launched before E(L) carry zeros (code 0 in two's complement).

Input history
-------------

The sample x(j) seen by a tap is input sample j of the input stream, or zero
for j < 0. Every delay of the full range can be read at any time, so samples
never leave the history before their delay is reached.

Signal path
===========

Every output sample is the superposition of the 12 taps, each applied to the
input samples named by that tap's delay at that sample. The arithmetic is
defined exactly in this section, and the reference model follows it bit for
bit. The following notation is used:

* ``rnd(a, k) = floor((a + 2^(k-1)) / 2^k)``, rounding half up, for k >= 1.
* ``clampd(a) = min(max(a, 0), DMAX)`` with ``DMAX = 2^53 - 1``.
* All phase arithmetic is modulo 2^32, and all gain accumulator arithmetic is
  modulo 2^32 in two's complement.

I and Q are processed independently by the interpolator and together by the
coefficient multiply.

Tap state
---------

Each tap t holds the state listed in the following table. Reset sets every
field to zero, so every tap is disabled.

============  =========  ===========================================
State         Width      Meaning
============  =========  ===========================================
A             53         Delay, unsigned 13.40 samples
R             32         Delay rate, signed, 2^-40 samples per sample
P             32         Doppler phase, turns
F             32         Doppler frequency, signed turns per sample
G_I, G_Q      32         Gain accumulator, signed, scale 2^-30
GT_I, GT_Q    16         Gain target, signed, scale 2^-14
ST_I, ST_Q    32         Gain step, signed, scale 2^-30 per sample
N, C          16         Ramp length and ramp start sample (internal)
E             1          Enable
O_0, O_1      20         Array delay offsets, 4.16 samples, at most 8.0
Q_0, Q_1      16         Array phase offsets, 2^-16 turns
============  =========  ===========================================

Delay and phase per lane
------------------------

In a clock m without a commit for the tap, lane k (k = 0 to 3) uses

* delay ``d(k) = clampd(A + k * R)``,
* phase ``p(k) = P + k * F``,

and the state advances to ``A = clampd(A + 4 * R)`` and ``P = P + 4 * F``.

A commit with time T, in clock ``m = floor(T / 4)`` at lane ``j = T mod 4``,
applies a tap record with load bits (section 6). Lanes k < j use the old state
as above. For lanes k >= j the base values are

* ``bd = LD_DELAY ? DELAY : clampd(A + j * R)``,
* ``R' = LD_RATE ? RATE : R``,
* ``bp = LD_PHASE ? PHASE : P + j * F``,
* ``F' = LD_FREQ ? FREQ : F``,

the lanes use ``d(k) = clampd(bd + (k - j) * R')`` and
``p(k) = bp + (k - j) * F'``, and the state advances to
``A = clampd(bd + (4 - j) * R')``, ``R = R'``, ``P = bp + (4 - j) * F'`` and
``F = F'``. A commit that changes only the rate or the frequency therefore
keeps the delay and phase continuous.

The CLAMP flag of the tap is set in every clock where one of the sums above,
taken without the clamp, lies outside 0 to DMAX. The delay never wraps.

Gain ramp
---------

The gain of output sample s is defined from the last commit of the tap that
loaded the gain, at sample T with ramp length N, start value G0 and step ST:

* ``G(s) = G0 + (s - T) * ST`` for ``T <= s < T + N``,
* ``G(s) = GT * 2^16`` for ``s >= T + N``.

G0 is the gain accumulator value ``G(T)`` given by the previous gain load. A
load with N = 0 therefore sets the target at T. A commit that does not load
the gain leaves the ramp running. After reset G(s) = 0. Software computes
``ST = (GT * 2^16 - G0) / N`` itself, so the ramp ends on the target.

The gain used by the coefficient is ``g = floor(G(s) / 2^16)``, a 16-bit
signed value with scale 2^-14, for I and Q alike.

Enable
------

A record with LD_ENABLE sets E to its ENABLE bit from the commit lane on. A
disabled tap contributes exactly zero, and its delay, phase and gain keep
evolving.

Per-output delay, fraction and phase
------------------------------------

For output o, lane k uses the delay ``D = d(k) + O_o * 2^24`` and the phase
``Q = p(k) + Q_o * 2^16``. In the Duplex build ``O_o = Q_o = 0`` for both
outputs. The integer delay is ``n = floor(D / 2^40)`` (0 to 8,199) and the
fraction is ``mu = floor(D / 2^24) mod 2^16``.

Sine and cosine
---------------

The phase is rounded to 12 bits, ``a = floor((Q + 2^19) / 2^20) mod 4096``,
split into the quadrant ``q = floor(a / 1024)`` and the index
``i = a mod 1024``. With the table ``TRIG(i) = floor(65536 * sin(pi * i / 2048) + 0.5)``
for i = 0 to 1,024, ``s = TRIG(i)`` and ``c = TRIG(1024 - i)``, the cosine and
sine are listed in the following table.

====  =======  =======
q     cos      sin
====  =======  =======
0     c        s
1     -s       c
2     -c       -s
3     s        -c
====  =======  =======

Both are 18-bit signed values with scale 2^-16. The table is generated and
given in the repository with its generator.

Coefficient
-----------

The complex coefficient of the tap for the sample is

* ``cI = rnd(gI * cos - gQ * sin, 16)``,
* ``cQ = rnd(gI * sin + gQ * cos, 16)``,

18-bit signed values with scale 2^-14. A disabled tap has ``cI = cQ = 0``.

Interpolator
------------

Each tap interpolates its window with a fixed-coefficient Farrow structure of
W samples and order M. The centered fraction is ``u = mu - 32768``, and the
window is ``w(i) = x(s - n + H - i)`` for i = 0 to W - 1 with ``H = W/2 - 1``,
where s is the output sample. With the integer table ``CF(m, i)`` of scale
2^-CFB, for m = 0 to M,

* ``v(m) = sum over i of CF(m, i) * w(i)``,
* ``b(m) = rnd(v(m), CFB - 4)``,
* ``h = b(M)``, then for m = M - 1 down to 0, ``h = rnd(h * u, 16) + b(m)``.

The interpolated sample is ``y = h``, an 18-bit signed value in units of 2^-4
ADC LSB. W, M, CFB and the table are generated together and given in the
repository with their generator.

Combiner
--------

For output o and each lane, the tap products are

* ``pI = cI * yI - cQ * yQ``,
* ``pQ = cI * yQ + cQ * yI``,

and their exact sums over the 12 taps are S_I and S_Q, with scale 2^-14 DAC
LSB. With the attenuation ATT (scale 2^-15) and the noise sample nu (24-bit
signed, scale 2^-8 DAC LSB) of the output, each component is

* ``v = rnd(S * ATT + nu * 2^21, 29)``,
* ``z = min(max(v, -32768), 32767)``.

A value outside the 16-bit range is saturated and counted (section 5.4). In
two's complement format the DAC code is z, and in offset binary it is
``z + 32768``. One ADC LSB at unity gain and unity attenuation is 16 DAC LSB.

Noise
-----

The noise sample nu of each output is defined in section 11. It is zero when
the output's NOISE_LEVEL is zero.

Registers
=========

The register map is 32 KiB of 32-bit registers, addressed in bytes. Address
bits [1:0] are ignored. A write with WSTRB other than 4'b1111 is refused with
SLVERR, changes nothing and sets no status flag, ahead of every other rule of
this document. An access to an unmapped address returns SLVERR,
and a read of it returns zero. Reserved fields read as zero and ignore writes.

Access types are RO (read only, writes refused with SLVERR), RW, WO (reads
return zero), W1C (sticky, write one to clear) and WT (write triggers an
action, reads return zero).

Global and timebase registers
-----------------------------

The global and timebase registers are listed in the following table.

=======  ===========  ======  ============  ===================================
Offset   Name         Access  Reset         Fields
=======  ===========  ======  ============  ===================================
0x0000   ID           RO      0x48434531    Block identifier
0x0004   CONFIG       RO      see fields    [3:0] build (0 Duplex, 1 Array),
                                            [15:8] taps (12), [23:16] W,
                                            [31:24] M
0x0008   LATENCY      RO      34            [7:0] L in clocks
0x000C   COMMIT_LEAD  RO      64            Commit lead in samples
0x0010   S_MIN        RO      128           Group spacing in samples
0x0020   STATUS       W1C     0             Sticky flags, section 5.2
0x0024   IRQ_EN       RW      0             Interrupt enable per STATUS bit
0x0028   CLAMP        W1C     0             [11:0] clamp flag per tap
0x0030   COUNT_LO     RO      0             Sample count, low word
0x0034   COUNT_HI     RO      0             Sample count, high word
0x0038   TRIG_LO      RO      0             Trigger time, low word
0x003C   TRIG_HI      RO      0             Trigger time, high word
=======  ===========  ======  ============  ===================================

A read of COUNT_LO returns the low word of the sample count 4k of the clock k
whose edge completes the read address handshake, and stores the high word of
the same count. A read of COUNT_HI returns that stored word, so a read of
COUNT_LO followed by COUNT_HI gives one 64-bit value.

STATUS
------

Each flag is set by its event and stays set until the host writes one to it.
A clear accepted at clock k takes effect in the request order of section 5.7:
it clears the flags of events of output clocks up to k and of writes accepted
before k, and an event of a later output clock sets the flag again.

The interrupt is the OR of ``STATUS & IRQ_EN``. A flag that is first seen by
a read accepted at clock k changes ``irq`` at E(k + 4). A flag set or cleared
by a write accepted at clock k changes ``irq`` at E(k + 5), and a write to
IRQ_EN accepted at clock k acts on ``irq`` from E(k + 2).

The STATUS bits are listed in the following table.

====  ==========  ==========================================================
Bit   Name        Set when
====  ==========  ==========================================================
0     LATE        A host commit or a scenario group is late (sections 7 and 8)
1     BUSY        A write is refused as busy (sections 7 and 8)
2     PROG_ERR    A write is refused as a programming error
3     UNDERRUN    Playback underran (section 8)
4     CLAMP       Any tap's CLAMP bit is set
5     SAT         An output sample was saturated
6     TRIG        A rising edge was seen on ``trigger``
7     COMMIT      A commit took effect
8     BANK0_FREE  Scenario bank 0 returned to the host
9     BANK1_FREE  Scenario bank 1 returned to the host
10    PLAY_END    Playback ended at the last record of the scenario
====  ==========  ==========================================================

CLAMP (0x0028) holds one sticky bit per tap. STATUS bit 4 is set with any of
them and is cleared independently.

The clock at which each flag is set is listed in the following table. A read
accepted at or after the latest clock sees the flag, and a read accepted
before the earliest clock does not.

=====================================  ==================  =================
Event                                  Earliest            Latest
=====================================  ==================  =================
LATE, BUSY or PROG_ERR of a write      E(k)                E(k)
accepted at clock k, BANKb_FREE of a
stop accepted at clock k
COMMIT, group completion (LATE,        E(floor(c/4))       E(floor(c/4))
UNDERRUN, BANKb_FREE, PLAY_END) at
sample c
PROG_ERR and BANKb_FREE of a group of  E(m)                E(m)
more than 12 records ending playback
at output clock m (section 8.2)
CLAMP of output clock m                E(m)                E(m + 10)
SAT of a DAC word launched at E(x)     E(x - 4)            E(x + 4)
TRIG for trigger time 4k               E(k)                E(k + 4)
=====================================  ==================  =================

For CLAMP, SAT and TRIG, whose clock is given as a window, the clock of the
event in the clear rule above is the clock of the first read that sees the
flag. A clear accepted at clock k thus removes exactly what a read accepted
at k would otherwise see.

SAT_I and SAT_Q read at clock k count every saturated sample of the DAC words
launched up to E(k - 4) and none launched after E(k + 4).

Trigger
-------

``trigger`` passes through a two-flop synchronizer. When ``trigger`` is seen
high at edge E(k) by the first flop after being seen low at E(k - 1), the
trigger time 4k is stored in TRIG_LO and TRIG_HI and TRIG is set. In
simulation an input changed away from the clock edge is seen at the next edge.

``trigger`` must be high for at least 2.4 ns and then low for at least
2.4 ns before the next pulse. This is one clock period at 450 MHz plus the
largest setup and hold time of the synchronizer's first register at the slow
corner. A shorter pulse or gap may be missed or merged with its neighbour.

Per-output registers
--------------------

The per-output registers of output o start at 0x0100 + 0x40 * o. They are
listed in the following table.

======  ===========  ======  ======  ========================================
Offset  Name         Access  Reset   Fields
======  ===========  ======  ======  ========================================
0x00    OUT_CTRL     RW      0       [0] format (0 two's complement,
                                     1 offset binary)
0x04    ATTEN        RW      0x8000  [15:0] ATT, scale 2^-15
0x08    NOISE_LEVEL  RW      0       [15:0] mantissa, [19:16] exponent
0x0C    NOISE_CTRL   WT      0       [0] reseed
0x10    SEED0        RW      note    Noise seed, word 0
0x14    SEED1        RW      note    Noise seed, word 1
0x18    SEED2        RW      note    Noise seed, word 2
0x1C    SEED3        RW      note    Noise seed, word 3
0x20    SAT_I        RO      0       Saturated I samples, saturating count
0x24    SAT_Q        RO      0       Saturated Q samples, saturating count
0x28    SAT_CLEAR    WT      0       [0] clears SAT_I and SAT_Q
======  ===========  ======  ======  ========================================

A write to OUT_CTRL or ATTEN accepted at clock k applies to every DAC word
launched at E(k + 8) and later. A clear of the saturation counters accepted at
clock k acts at E(k + 2). Saturations in DAC words launched within two clocks
of that edge may be counted before or after the clear, and the order is free.
A read of SAT_I or SAT_Q accepted at clock k to k + 2 may return the count
from before a clear accepted at clock k, and a read accepted at k + 3 or
later returns the count after it.

The noise standard deviation is ``mantissa * 2^(exponent - 12)`` DAC LSB rms.
A nonzero value below 3.0 is refused with SLVERR and PROG_ERR. The seed
registers, their reset values and the reseed action are defined in section
11.

Staging tap set and commits
---------------------------

The staging tap set holds one 16-word record per tap at
``0x1000 + 0x40 * tap + 4 * word`` (RW, reset 0). The commit registers are
listed in the following table.

=======  ============  ======  =====  =======================================
Offset   Name          Access  Reset  Fields
=======  ============  ======  =====  =======================================
0x0200   COMMIT_LO     RW      0      Commit time T, low word
0x0204   COMMIT_HI     RW      0      Commit time T, high word
0x0208   COMMIT_CTRL   WT      0      [11:0] tap mask, [31] cancel
0x020C   SEQ_STATE     RO      0      [0] commit pending, [1] playback
                                      armed, [2] playback running,
                                      [4], [5] bank 0, 1 owned by the
                                      sequencer
0x0300   PLAY_CTRL     WT      0      [0] start, [1] arm for trigger,
                                      [2] stop
0x0304   BANK0_ARM     WT      0      [7:0] entry count, 1 to 128
0x0308   BANK1_ARM     WT      0      [7:0] entry count, 1 to 128
0x0310   START_LO      RO      0      Playback start time, low word
0x0314   START_HI      RO      0      Playback start time, high word
=======  ============  ======  =====  =======================================

Scenario RAM
------------

The scenario RAM holds 256 records at ``0x4000 + 0x40 * record + 4 * word``.
Records 0 to 127 form bank 0 and records 128 to 255 form bank 1. The RAM is
not cleared by reset. Its behaviour is given in section 8.

Host requests
-------------

A write is accepted at the clock k at whose edge the later of its AW and W
handshakes completes. A read is accepted at the clock of its AR handshake.
The slave accepts up to one write and one read in every clock, including a
write and a read in the same clock, and AWREADY, WREADY and ARREADY are
driven from registers. Once the AW handshake of a write has completed, no
further AW is taken until its W handshake has completed, and the same holds
for W.

Requests act in the order of their acceptance, and no outcome depends on the
internal timing of the block. The outcome of a write accepted at clock k (its
response, the flags it sets and what it changes) and the value returned by a
read accepted at clock k are those of the following sequence, taken one clock
at a time:

#. the events of output clock k, which are the commits taking effect at a
   sample from 4k to 4k + 3, the groups completing there (with the bank
   returns, underrun and end of playback that follow), the start of playback
   armed for the trigger (section 8.2) and the end of playback for a group of
   more than 12 records (section 8.2),
#. the write accepted at clock k,
#. the read accepted at clock k.

So a host commit for time T is pending for a request accepted at clock k
when it was accepted before k, has not been cancelled and floor(T / 4) > k.
A bank whose last group completes at sample c belongs to the host for a
request accepted at clock floor(c / 4) or later. A read returns the sample
count, the trigger time and the saturation counters as stated for those
registers.

Inside the block every write passes a fixed pipeline of D = 3 clocks
(decode, decision, perform), and commands travel in it together with data
writes. D shows only in the times of the following table. Every other effect
follows from the order above.

The times of the effects of a write accepted at clock k are listed in the
following table.

=========================================  ==================================
Effect                                     Time
=========================================  ==================================
Commit pending or cancelled, bank armed,   Sequencer state changed at
playback started, armed or stopped,        E(k + 3). A commit takes effect at
staging and scenario RAM words written     its time T, and a start has
                                           S0 = 4k.
OUT_CTRL, ATTEN, NOISE_LEVEL, NOISE_CTRL,  As stated for each register
SAT_CLEAR                                  (sections 5.4 and 11)
IRQ_EN                                     ``irq`` from E(k + 2)
A flag set or cleared by the write         ``irq`` from E(k + 5)
B response                                 BVALID at E(k + 4) at the
                                           earliest
=========================================  ==================================

The data of a register read accepted at clock k is ready at E(k + 5).
Scenario RAM reads are served one at a time. The data of a scenario RAM read
is ready within 32 clocks of its AR handshake, and from that handshake until
its data is ready AWREADY, WREADY and ARREADY are low, so no other write or
read is accepted in that time. No throughput is specified for scenario RAM
reads. The refill of section 8.6 uses writes only, and its rate assumes that
the host does not read the scenario RAM while it refills. Responses leave in
acceptance order on each channel, so a response is given once its data is
ready and every earlier response of its channel has been taken.

Up to 8 writes are outstanding between acceptance and their B handshake, and
up to 8 reads between acceptance and their R handshake. A master that holds
BREADY or RREADY low stops the acceptance on that channel once these are
reached, and no response is lost. With BREADY and RREADY held high, writes
and register reads are accepted on every clock.

Tap record
==========

A tap record is 16 words. The same layout is used in the staging set and the
scenario RAM.

The record words are listed in the following table.

====  ===========  ==========================================================
Word  Name         Fields
====  ===========  ==========================================================
0     CONTROL      [0] LD_DELAY, [1] LD_RATE, [2] LD_PHASE, [3] LD_FREQ,
                   [4] LD_GAIN, [5] LD_ENABLE, [6] LD_OFFSET, [8] ENABLE,
                   [19:16] TAP, [30] LAST_GROUP, [31] LAST_SCENARIO
1     DELAY_LO     DELAY[31:0]
2     DELAY_HI     [20:0] DELAY[52:32], unsigned 13.40 samples
3     RATE         Signed, 2^-40 samples per sample
4     PHASE        Turns
5     FREQ         Signed turns per sample
6     GAIN         [15:0] GT_I, [31:16] GT_Q, scale 2^-14
7     STEP_I       ST_I, signed, scale 2^-30 per sample
8     STEP_Q       ST_Q
9     RAMP         [15:0] N, samples
10    OFFSET0      [19:0] O_0, 4.16 samples
11    OFFSET1      [19:0] O_1, 4.16 samples
12    POFFSET      [15:0] Q_0, [31:16] Q_1, 2^-16 turns
13    RESERVED     Stored, not used
14    TIME_LO      Scenario records: group time offset, low word
15    TIME_HI      Scenario records: group time offset, high word
====  ===========  ==========================================================

LD_GAIN loads GT, ST and N together and restarts the ramp at the commit
sample. LD_OFFSET loads O_0, O_1, Q_0 and Q_1 and is ignored in the Duplex
build. An offset above 0x80000 (8.0 samples) is taken as 0x80000. TAP, the
group flags and the time words are used only in scenario records, and in the
staging set the tap is given by the address. A scenario record whose TAP is
12 to 15 applies nothing and counts toward the 12 records of its group.
Every field is applied from the commit lane on, together with every other
field and every other tap of the commit, so an output sample is built
entirely from the old set or entirely from the new one.

Commits
=======

Host commit
-----------

The host writes records into the staging set, writes the commit time T and
then writes COMMIT_CTRL with a tap mask and bit 31 clear. Let k be the clock
at which that write is accepted (section 5.7). The write is handled as listed
in the following table, in order of priority, with the state that the order
of section 5.7 gives at clock k.

=========================================  ======================================
Condition at clock k                       Outcome
=========================================  ======================================
A stop ended playback at k - 15 to k - 1    SLVERR, BUSY, nothing else
(section 8.5)
Playback armed or running                  SLVERR, PROG_ERR, nothing else
A commit is pending                        SLVERR, BUSY, pending commit kept
T < 4k + COMMIT_LEAD                       SLVERR, LATE, not applied
Otherwise                                  OKAY, the masked staging records
                                           are copied into the pending set
=========================================  ======================================

A pending commit takes effect at output sample T exactly, in every output, for
every tap in its mask, as defined in section 4. Taps outside the mask keep
running unchanged. When it takes effect COMMIT is set and the commit is no
longer pending. A mask of zero is accepted and applies nothing at T. The
staging set keeps its contents after a commit.

A staging write accepted after the commit write is not part of that commit.
A staging write while playback is armed or running is refused with SLVERR and
PROG_ERR. While playback is armed or running, and in the 15 clocks after a
stop that ended it, a read of the staging set returns an undefined value.
When playback ends the staging set is cleared.

Cancel
------

A write to COMMIT_CTRL with bit 31 set, accepted at clock k, cancels a pending
commit whose time T is at least 4k + COMMIT_LEAD. A commit with an earlier
time can no longer be cancelled and takes effect. The cancel always returns
OKAY. A commit accepted in an earlier clock is pending for the cancel even
while the write that made it pending is still in the pipeline.

Scenario playback
=================

Banks and ownership
-------------------

Each bank of the scenario RAM belongs to the host until it is armed and to the
sequencer from arming until it has been played out. A write to BANKb_ARM with
count c arms bank b with records 0 to c - 1 of the bank. Arming is refused with
SLVERR and PROG_ERR when the bank already belongs to the sequencer, when c is
0 or above 128, or when record c - 1 of the bank does not have LAST_GROUP set.
The LAST_GROUP bit that arming checks is the one written by the last
CONTROL word write to that record accepted before the arming write, so a
bank can be armed in the clock after its last record was written. A host
write to a record of a bank that belongs to the sequencer is refused with
SLVERR and PROG_ERR. Host reads of the RAM are always allowed, return every
word written by a write accepted before them or in the same clock, and have
their data ready within 32 clocks of the read address handshake.

Playback
--------

Playback starts with bank 0. A write of PLAY_CTRL bit 0 (start) accepted at
clock k starts playback with start time S0 = 4k. A write of bit 1 arms
playback, and it starts at the next trigger with S0 equal to the trigger time.
For a trigger time 4t the start is an event of output clock t + 1. Only a
trigger with t > k starts playback armed by a write accepted at clock k.
START_LO and START_HI hold the S0 of the latest start, or zero after reset.
While playback is armed for the trigger they still hold the previous S0. Where
one write sets several PLAY_CTRL bits, stop is performed and the others are
ignored, and start is performed ahead of arm. A PLAY_CTRL write with bits 0
to 2 clear does nothing and returns OKAY. A start or arm is refused with
SLVERR and PROG_ERR when playback is already armed or running or bank 0 is
not armed. When none of these applies, it is refused with SLVERR and BUSY
if a host commit is pending. Starting or arming clears the staging set.

Records are played in order. Consecutive records form a group, which ends at a
record with LAST_GROUP set. The group time is S0 plus the time offset of its
last record. All taps named in the group take effect together at the group
time as one commit, with the load bits of their records. A record naming a tap
that an earlier record of the same group named replaces it. A group of more
than 12 records is a programming error. PROG_ERR is set and playback ends,
with both banks returned to the host, as an event of the output clock in
which the group before it completes, or of output clock floor(S0 / 4) + 16
when it is the first group of the playback. After bank b's last group,
playback continues with record 0 of the other bank.

Lateness
--------

The sequencer keeps a limit, S0 + S_MIN at the start. A group whose time is
below the limit is late: it is not applied, LATE is set, it completes at the
sample equal to the limit, and the limit grows by S_MIN. A group that is not
late takes effect exactly at its time, completes there, and sets the limit to
its time plus S_MIN. Lateness depends only on these sample times and never on
the sequencer's fetch timing. A late group has no effect at its own time, so
a stop judges it by its completion sample (section 8.5).

End of bank and end of playback
-------------------------------

When the last group of a bank completes, the bank returns to the host and
BANKb_FREE is set. Then, in this order:

* If the group's last record has LAST_SCENARIO set, playback ends and
  PLAY_END is set.
* Otherwise, if the other bank was armed by a write accepted at a clock k with
  4k + COMMIT_LEAD at most the completion sample, playback goes on.
* Otherwise UNDERRUN is set and playback ends.

When playback ends, for any reason, the taps keep running with their state
and both banks return to the host, with BANKb_FREE set for each bank that
belonged to the sequencer. A group whose last record has LAST_SCENARIO set
ends playback even in the middle of a bank.

Stop
----

A write of PLAY_CTRL bit 2 accepted at clock k disarms or ends playback. A
pending group that would complete at a sample of at least 4k + COMMIT_LEAD
is dropped and sets no flag. One that completes at an earlier sample still
completes, with COMMIT when it takes effect and LATE when it is late, and
sets no other flag, also when it is the last group of its bank or its last
record has LAST_SCENARIO set. A late group completes at its limit
(section 8.3), so a late group whose own time is below 4k + COMMIT_LEAD but
whose limit is not is dropped, and LATE is not set for it. Both banks return to the host, and BANKb_FREE is set for each
bank that belonged to the sequencer. Stop always returns OKAY.

A group kept by a stop takes effect within COMMIT_LEAD / 4 clocks. When the
stop ends running playback, every command write accepted at clocks k + 1 to
k + 15 is therefore refused with SLVERR and BUSY, ahead of any other refusal
but that of a partial write strobe, and whether a group was kept or not. The command writes are a host commit
(COMMIT_CTRL with bit 31 clear), a start or arm (PLAY_CTRL with bit 0 or 1
set and bit 2 clear), BANKb_ARM, and writes to the staging set and the
scenario RAM. A stop that only disarms playback armed for the trigger, or
meets no playback, has no such effect.

Sustained rate
--------------

A bank returns to the host when its last group completes, and the other
bank must then be refilled and armed COMMIT_LEAD samples before its own last
group completes. The host writes 16 words for each record and one arming
word, each accepted in its own clock. BANKb_FREE of a group completing at
output clock m raises ``irq`` at E(m + 4), which is 1 + D clocks after the
event. Let h be the host reaction time, from the rising edge of ``irq`` to
the acceptance of the first refill write. Playback is sustained without
underrun when the last groups of consecutive banks complete at least
P = 2,048 + 1 + D + COMMIT_LEAD / 4 + h clocks apart, which is 128 records
per P clocks with full banks. The rate is
specified for h = 100 clocks, so P = 2,168 clocks (8,672 samples) for 128
records, or one record every 67.75 samples, with a host that writes on every
clock and holds BREADY high. Bursts may be faster, down to one group every
S_MIN samples, for as many records as the armed banks hold.

Simultaneous requests
=====================

Where two requests meet on one register or resource, the outcome is listed in
the following table.

=============================================  ==============================
Requests                                       Outcome
=============================================  ==============================
AXI read and write accepted in the same clock  The write is performed first
Write or read and an event of the same         The event comes first
output clock (section 5.7)
W1C clear at clock k and a status event        Events of output clocks up to
                                               k are cleared, later ones set
                                               the flag again
Host commit while a commit is pending          Refused, BUSY
Command write in the 15 clocks after a stop    Refused, BUSY
of running playback (section 8.5)
Cancel or stop and a commit inside the lead    The commit takes effect
Stop and a late group whose time is inside     The group is dropped, LATE is
the lead and whose limit is not (section 8.5)  not set
Commit and accumulator step in one clock       Section 4 defines the result
Arming write and a CONTROL word write to the   The write accepted first decides
last record of the bank                        the LAST_GROUP bit that arming
                                               sees
Host RAM read and an earlier RAM write         The read returns the written
                                               word
Host RAM read and sequencer fetch              Sequencer first, host read
                                               within 32 clocks
Host RAM write and sequencer fetch             Never on one bank
Saturation count and its clear                 Order free within two clocks
=============================================  ==============================

Reset
=====

``rst_n`` resets the whole block. Every register returns to its reset value,
every tap to its reset state (disabled, delay 0), the staging and pending sets
are cleared, playback is idle, both banks belong to the host and the sample
count restarts at E(0). The input history restarts, so every sample before
the first word taken after reset reads as zero. The scenario RAM keeps no
defined contents. Reset empties the write pipeline and the B and R queues.
An AXI transfer in progress when reset is asserted is abandoned, with the
writes still in the pipeline and the responses not yet taken, and no AXI
channel accepts a transfer until E(0). A transfer accepted at E(0) is
handled as at any other clock.

Noise source
============

Design
------

Each output has its own noise source. It draws one 64-bit uniform value
Z(n) per noise sample from a combined generator, turns it into the magnitude
and sign of a unit Gaussian value by an inverse distribution function, and
scales the magnitude by the standard deviation programmed in NOISE_LEVEL. The
result is the noise sample nu added by the combiner (24-bit signed, scale
2^-8 DAC LSB). Eight values are used per clock, I and Q of the four lanes.

The combined generator follows the combined multiple recursive generator of
*Hardware Accelerated Scalable Parallel Random Number Generators*, section
3.1.3. A 64-bit linear congruential generator with prime addend is added to
an order-5 multiple recursive generator with prime modulus. The sequence is
defined here value by value. How the hardware computes several values per
clock does not change it.

The arithmetic below is exact integer arithmetic. ``rnd(a, k)`` is the
rounding defined in section 4,
``floor`` rounds towards minus infinity, and ``x[i:j]`` are bits i down to j
of a non-negative integer x.

Uniform sequence
----------------

The sequence Z(n), n = 0, 1, 2 and so on, is formed from two recurrences:

* ``X(n) = (a * X(n-1) + c) mod 2^64``,
* ``Y(n) = (a1 * Y(n-1) + a5 * Y(n-5)) mod p`` with ``p = 2^31 - 1``,
* ``Z(n) = (X(n) + Y(n) * 2^32) mod 2^64``.

The state after seeding is X(-1) and Y(-1) to Y(-5), as given under Seeds,
so Z(0) is formed from the first values after one step of each recurrence.

The constants are listed in the following table.

========  ===========================  ======================  ============
Constant  Decimal                      Hexadecimal             Used by
========  ===========================  ======================  ============
a         2,862,933,555,777,941,757    0x27BB2EE687B0B0FD      both outputs
c         11,400,714,819,323,198,549   0x9E3779B97F4A7C55      output 0
c         7,046,029,254,386,353,139    0x61C8864680B583F3      output 1
a1        107,374,182                  0x06666666              both outputs
a5        104,480                      0x00019820              both outputs
p         2,147,483,647                0x7FFFFFFF              both outputs
========  ===========================  ======================  ============

Both addends are odd primes and a = 1 mod 4, so X has the full period 2^64
for every seed. The polynomial ``x^5 - a1 x^4 - a5`` is primitive modulo p,
so Y has the period p^5 - 1 for every state other than all zero. The pair of
states repeats after 2^63 (p^5 - 1) values, about 2^218.

Only bits 63 to 32 of Z(n) depend on Y. Bits 31 to 0 are the low half of the
linear congruential generator, in which bit i has the period 2^(i+1).

Seeds
-----

The four seed registers of an output hold the 128-bit seed
``S = SEED3 * 2^96 + SEED2 * 2^64 + SEED1 * 2^32 + SEED0``. A restart (see
Timing) sets the state from S as listed in the following table.

=========  ==========================================================
State      Value
=========  ==========================================================
X(-1)      ``S[63:0]``, that is SEED1 in the high and SEED0 in the low
           word
Y(-1)      ``S[94:64] mod p``
Y(-2)      ``S[126:96] mod p``
Y(-3)      ``2 * S[127] + S[95]``
Y(-4)      0
Y(-5)      1
=========  ==========================================================

A field of 31 ones therefore gives zero. Y(-5) is always 1, so the state of
Y is never all zero and no seed is refused.

The reset values of the seed registers are listed in the following table.
They are the first 256 bits of the fraction of pi in hexadecimal.

========  ==========  ==========
Register  Output 0    Output 1
========  ==========  ==========
SEED0     0x243F6A88  0xA4093822
SEED1     0x85A308D3  0x299F31D0
SEED2     0x13198A2E  0x082EFA98
SEED3     0x03707344  0xEC4E6C89
========  ==========  ==========

Gaussian transform
------------------

Noise value n is formed from ``Z = Z(n)`` as follows.

#. The sign is ``s = Z[63]`` and the uniform part is ``U = Z[62:0]``.
#. ``L`` is the number of leading zeros of U as a 63-bit word, 0 to 63, and
   63 when U is zero.
#. ``F = (U * 2^(L+1)) mod 2^63`` holds the bits below the leading one,
   aligned to the top of a 63-bit word.
#. The segment is ``g = F[62:60]``, the position is ``t = F[59:45]`` and
   ``tt = 2 * t + 1``.
#. Entry ``A = 8 * L + g`` of the table gives the coefficients C0 (unsigned
   24 bits), C1 (signed 16 bits) and C2 (signed 12 bits).
#. ``h = floor(C2 * tt / 2^16)``, then ``r = C1 + h``, then
   ``y = C0 + floor(r * tt / 2^14)``.
#. The magnitude is ``G = floor(y / 2^4)``, 0 to 2^20 - 1, scale 2^-16.

The table has 512 entries. With ``u = U / 2^64``, entry A covers u from
``2^-(L+2) * (1 + g / 8)`` to ``2^-(L+2) * (1 + (g + 1) / 8)``, and its
polynomial approximates ``2^16 * Q^-1(u)`` at the centre of each position,
``u = 2^-(L+2) * (1 + (g + tt / 2^16) / 8)``. Q^-1 is the inverse of the upper
tail probability of the unit normal distribution, so ``P(|g| >= x) = 2 Q(x)``
for ``|g| = G / 2^16``. C0 includes the rounding constant 8. The table
is generated by ``rtl/gen/hce_noise_gen.py``, which writes
``rtl/include/hce_noise_table.vh`` for the hardware and
``dv/model/hce_noise_table.h`` for models. These files define the table.

For every U with L at most 44 (magnitudes up to 7.6), G differs from
``2^16 * Q^-1(u)`` at the centre of its position by at most 1.2, and y is
never negative. The largest
magnitude is G = 600,001 (9.16) for U = 0.

Scaling
-------

The noise sample of value n is formed from G and s with the mantissa
``M = NOISE_LEVEL[15:0]`` and the exponent ``E = NOISE_LEVEL[19:16]`` in effect
for its output clock (see Timing):

* ``v = rnd(G * M, 20 - E)``,
* ``w = min(v, 2^23 - 1)``,
* ``nu = -w`` when s is 1, and ``nu = w`` when s is 0.

This gives a standard deviation of ``M * 2^(E - 12)`` DAC LSB, as defined for
NOISE_LEVEL, and nu never takes the value -2^23. A level of zero gives
nu = 0 for every value. The rounding of the combiner to the DAC code adds
1/12 LSB^2 to the delivered power. At the smallest accepted level of 3.0 this
is 0.040 dB, which leaves 0.06 dB of the 0.1 dB limit for the scatter of a
power estimate (about 0.006 dB over 2^20 samples).

Timing
------

Samples of an output clock
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each sequence has a start output clock m0. In output clock m >= m0, lane k
(k = 0 to 3) uses the noise value of index ``8 * (m - m0) + 2 * k`` for I and
``8 * (m - m0) + 2 * k + 1`` for Q. The combiner takes these samples with the
word of output clock m, and the DAC word carrying them is launched at
E(m + L).

Reset and reseed
~~~~~~~~~~~~~~~~

Reset starts a sequence from the seed reset values with m0 = 533 - L, and
every output clock before it has nu = 0. This is the same as a reseed accepted
at clock k = -3.

A write of one to NOISE_CTRL bit 0 accepted at clock k is a reseed. It
restarts the sequence from the seed registers as they are after every write
accepted before clock k, with ``m0 = k + 536 - L``, so that its first DAC
word is launched at E(k + 536). Output clocks before m0 keep the previous
sequence, so the noise has no gap. A reseed accepted at clock k' with
``k < k' <= k + 513`` cancels the reseed at k, and only the later one takes
effect. A write to the seed registers without a reseed changes nothing.

Level changes
~~~~~~~~~~~~~

A write to NOISE_LEVEL accepted at clock k applies to every output clock
``m >= k + 14 - L``, which is every DAC word launched at E(k + 14) and later.
All eight samples of an output clock use one level.

The timing rules are summarized in the following table.

==========================================  ===================================
Event                                       Effect
==========================================  ===================================
Reset                                       nu = 0 before output clock
                                            533 - L, sequence from the reset
                                            seed from output clock 533 - L
Reseed accepted at clock k                  New sequence from output clock
                                            k + 536 - L
Reseed at k' after a reseed at k,           The reseed at k is cancelled
k < k' <= k + 513
NOISE_LEVEL write accepted at clock k       Output clocks k + 14 - L and later
==========================================  ===================================
