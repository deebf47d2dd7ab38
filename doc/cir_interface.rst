==============================================
Hernani-CE CIR Accumulator: Interface
==============================================

.. sectnum::

Design
======

The CIR accumulator is the channel estimator of a UWB receiver. It adds the
received preamble coherently over N symbols, correlates the accumulated
symbol with the ternary preamble code to give the channel impulse response
(CIR), finds the first path by a leading-edge search back from the strongest
path and stamps that edge with a 64-bit sample time and a 16-bit fraction.
The host programs a run and reads the CIR and the results over AXI4-Lite.

The block is usable on its own and shares its ADC bus format, AXI4-Lite front
end, timebase and trigger with the channel emulator. It has one clock domain
(``clk``) and one reset (``rst_n``). The ADC bus has no valid and is taken on
every clock. Nothing in the accumulation path stalls.

Every value defined in section 4 is an exact integer, so a reference model
predicts every CIR word and every result register bit for bit.

Ports
=====

Every port is synchronous to the rising edge of ``clk`` except ``rst_n`` and
``trigger``.

The ports of hce_cir_top are listed in the following table.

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
adc_i, adc_q         in     48     4 lanes of 12-bit two's complement
===================  =====  =====  ===========================================

Lane k of the ADC bus occupies bits [12k+11:12k] of ``adc_i`` and ``adc_q``.
Lane 0 is the earliest sample of the clock.

Timeline
========

Reset and the first clock
-------------------------

``rst_n`` is synchronized inside the block by two flops. Let the first rising
edge of ``clk`` at which ``rst_n`` is sampled high be edge 1. The block leaves
reset at edge 3, which is called E(0), and the edge m clocks later is E(m).
The ADC word sampled at E(m) carries input samples 4m to 4m + 3 (lane k is
sample 4m + k), and x(n) denotes input sample n. The sample count at E(m) is
4m.

While ``rst_n`` is low, and until E(0), every AXI ready and valid output is
low and ``irq`` is low. The first AXI handshake can complete at E(0).

Host requests
-------------

A write is accepted at the clock k at whose edge the later of its AW and W
handshakes completes. A read is accepted at the clock of its AR handshake.
The slave accepts up to one write and one read in every clock, and AWREADY,
WREADY and ARREADY are driven from registers. Once the AW handshake of a
write has completed, no further AW is taken until its W handshake has
completed, and the same holds for W.

Requests act in the order of their acceptance, and no outcome depends on the
internal timing of the block. The outcome of a write accepted at clock k (its
response, the flags it sets and what it changes) and the value returned by a
read accepted at clock k are those of the following sequence, taken one clock
at a time:

#. the events of clock k (section 3.4),
#. the write accepted at clock k,
#. the read accepted at clock k.

So a start is judged on the configuration, START_TIME and phase that every
earlier accepted write leaves, however close that write was to the start, and
a read accepted at clock k sees every write accepted before k and the write
accepted at k.

The data of every read accepted at clock k, of a register or of the CIR
window, is ready at E(k + 5), and reads are accepted back to back. The B
response of a write accepted at clock k is ready at E(k + 4) at the earliest.
Responses leave in acceptance order on each channel. Up to 8 writes are
outstanding between acceptance and their B handshake, and up to 8 reads
between acceptance and their R handshake. A master that holds BREADY or
RREADY low stops the acceptance on that channel once these are reached, and
no response is lost. With BREADY and RREADY held high, writes and reads are
accepted on every clock.

Runs
----

A run is started by a write of CTRL (section 5.3) in one of three modes. The
first accumulated sample t0 is always a multiple of 4.

The start modes are listed in the following table, for a start accepted at
clock k.

==========  ============================================  ==================
Mode        First accumulated sample t0                   Refused when
==========  ============================================  ==================
Now (1)     4(k + L0)                                     BUSY, CONFIG
At time     START_TIME                                    BUSY, CONFIG, LATE
(2)
Trigger     4(t + L1), for the first trigger whose        BUSY, CONFIG
(3)         trigger time 4t has t >= k
==========  ============================================  ==================

L0 and L1 are constants of the design, L0 = L1 = 8, readable in the LEADS
register. A start at time is refused with LATE when START_TIME is below
4(k + L0), and with CONFIG when START_TIME is not a multiple of 4.

With N the number of symbols and P the symbol length in samples (section 4),
the run accumulates input samples t0 to t0 + N P - 1. These are carried by
the ADC words of clocks m0 = t0 / 4 to m_last = m0 + N P / 4 - 1. Input taken
before or after those words is ignored.

DONE is an event of clock d = m_last + T_DONE, where

   T_DONE = 3 K S - S - K + floor((W + 4) / 4) + F

with K, S and W of the run (section 4) and F = 200, a constant of the design
readable in the DONE_FIXED register. T_DONE depends on K, S and W only, never
on the data, and is at most 1,944 clocks.

Phases and events
-----------------

The phase of the block is readable in STATE. Each change is an event of the
clock listed in the following table, for a run with t0 and m_last as above
and c = m_last + S (2K - 1) - K + 139.

==============  ==================================================
Phase           From the events of clock
==============  ==================================================
IDLE (0)        reset, or the clock of an accepted abort
ARMED (1)       the clock of the accepted start
ACCUMULATE (2)  m0
CORRELATE (3)   m_last + 1
DETECT (4)      c
DONE (5)        d
==============  ==================================================

A phase change caused by a write accepted at clock k (start, abort) is the
write's own effect and is seen by a read accepted at clock k. A phase change
that is an event of clock x is seen by a read accepted at clock x or later,
and not by a read accepted before x. A start or abort accepted at clock x
acts after the events of clock x, so a start at clock m0 of a run's own
ACCUMULATE event, for example, is refused as BUSY.

The events of a clock x are, in this order: the phase changes listed above,
the publication of the results together with RESULT_VALID and the DONE flag
at x = d, and the capture of a trigger edge whose trigger time is 4(x - 1)
(section 5.4), which sets TRIG and, where a trigger start is armed, starts
the run.

Abort
-----

A write of CTRL with ABORT set, accepted at clock k, returns the block to
IDLE from any phase, clears RESULT_VALID and cancels an armed start. With a
full write strobe it is always accepted with OKAY. A start accepted at clock k + 1 or later is judged
in IDLE and runs as if no earlier run had been made: nothing of the aborted
run reaches its CIR, its results or its scale.

Arithmetic
==========

Run parameters
--------------

The run parameters are taken from the configuration registers (section 5.5)
when a start is accepted, so a configuration write made during a run acts at
the next start. They are listed in the following table, with the range that
a start checks. A start with a parameter out of range is refused with CONFIG.

=========  ======================================  ===========================
Parameter  Range                                   Meaning
=========  ======================================  ===========================
K          1 to 127                                Code length
c(i)       -1, 0, +1 for i = 0 to K - 1            Ternary code
S          1 to 16                                 Pulse spacing in bus words,
                                                   D = 4 S samples
P = K D    64 to 2,048                             Symbol length in samples
N          1 to 4,096                              Symbols accumulated
NS         0 to P - 1                              Noise window start, taps
NL         0 to 10, with 2^NL <= P                 Noise window length is 2^NL
W          1 to min(1,023, P / 2)                  Search-back length, taps
NF         0 to 65,535                             Noise factor, 2^-8 units
PF         0 to 255                                Peak factor, 2^-8 units
=========  ======================================  ===========================

Accumulation
------------

With x(n) = xI(n) + j xQ(n) the input samples, the accumulated symbol is

   A(n) = sum over s = 0 .. N - 1 of x(t0 + s P + n),   n = 0 .. P - 1

for I and Q separately. Each part is a 24-bit signed integer and never
overflows.

Correlation
-----------

With D = 4 S, the CIR is

   h(tau) = sum over i = 0 .. K - 1 of c(i) A((tau + i D) mod P),
   tau = 0 .. P - 1

for I and Q separately, a 32-bit signed integer that never overflows.

Scale and power
---------------

For a 32-bit signed value v let m(v) = v XOR (v >>> 31), its one's-complement
magnitude. Let b be the bit length of the OR of m(hI(tau)) and m(hQ(tau)) over
every tau from 0 to P - 1 (b = 0 when the OR is zero). The scale is
s = max(0, b - 17), and the scaled CIR h'(tau) = h(tau) >>> s (arithmetic
shift, I and Q) is an 18-bit signed value. The power is

   p(tau) = h'I(tau)^2 + h'Q(tau)^2

which is at most 2^35.

Peak, noise and threshold
-------------------------

The peak power p_pk is the largest p(tau), and the peak index tau_pk is the
lowest tau with p(tau) = p_pk. The noise mean is

   q = (sum over u = 0 .. 2^NL - 1 of p((NS + u) mod P)) >> NL

and the threshold is

   T = max(floor(NF q / 256), floor(PF p_pk / 256))

a 44-bit value.

Edge
----

The search window holds the W + 1 taps (tau_pk - W + u) mod P for
u = 0 .. W, in increasing u. The edge index tau_e is the tap of the first u
with p >= T. No edge is found (NOT_FOUND) when p_pk = 0 or T > p_pk. In every
other case the peak itself satisfies the condition, so tau_e exists.

The power before the edge is p_b = p((tau_e - 1) mod P). When p_b < T the
fraction is

   g = floor(2^16 (p(tau_e) - T) / (p(tau_e) - p_b))

which lies from 0 to 2^16 - 1. Otherwise tau_e is the first tap of the
window, g = 0 and EDGE_AT_START is set.

Timestamp
---------

The edge position is e = (tau_e 2^16 - g) mod (P 2^16), and the timestamp is
the 80-bit unsigned value TS = t0 2^16 + e, with 64 integer and 16 fraction
bits. A path that arrives at sample t0 + delta + j P appears at
tau = delta mod P, so TS is the time of the edge within the first accumulated
symbol.

When NOT_FOUND is set, tau_e, p(tau_e), p_b, g and TS read as zero and
EDGE_AT_START is clear, while s, t0, tau_pk, p_pk, q and T are reported as
defined above.

Registers
=========

Map
---

The register map is 32 KiB of 32-bit registers, addressed in bytes. Address
bits [1:0] are ignored. A write with WSTRB other than 4'b1111 is refused with
SLVERR, changes nothing and sets no flag, ahead of every other rule of this
document. An access to an unmapped address returns SLVERR, and a read of it
returns zero. Reserved fields read as zero and ignore writes.

Access types are RO (read only, writes refused with SLVERR), RW, W1C (sticky,
write one to clear) and WT (write triggers an action, reads return zero).

Global and timebase registers
-----------------------------

The global and timebase registers are listed in the following table.

=======  ===========  ======  ============  ===================================
Offset   Name         Access  Reset         Fields
=======  ===========  ======  ============  ===================================
0x0000   ID           RO      0x48434952    Block identifier
0x0004   LEADS        RO      0x0808        [7:0] L0, [15:8] L1 in clocks
0x0008   DONE_FIXED   RO      200           [15:0] F in clocks
0x0020   STATUS       W1C     0             Sticky flags, section 5.4
0x0024   IRQ_EN       RW      0             [4:0] interrupt enable per STATUS bit
0x0030   COUNT_LO     RO      0             Sample count, low word
0x0034   COUNT_HI     RO      0             Sample count, high word
0x0038   TRIG_LO      RO      0             Trigger time, low word
0x003C   TRIG_HI      RO      0             Trigger time, high word
=======  ===========  ======  ============  ===================================

A read of COUNT_LO returns the low word of the sample count 4k of the clock k
at which the read is accepted, and stores the high word of the same count. A
read of COUNT_HI returns that stored word, so a read of COUNT_LO followed by
COUNT_HI gives one 64-bit value.

Run control
-----------

The run control registers are listed in the following table.

=======  ===========  ======  ============  ===================================
Offset   Name         Access  Reset         Fields
=======  ===========  ======  ============  ===================================
0x0010   CTRL         WT      0             [1:0] START (0 none, 1 now,
                                            2 at START_TIME, 3 at trigger),
                                            [4] ABORT
0x0014   STATE        RO      0             [2:0] phase (section 3.4),
                                            [8] RESULT_VALID
=======  ===========  ======  ============  ===================================

A CTRL write with ABORT set aborts (section 3.5) and its START field is
ignored. A CTRL write with START = 0 and ABORT clear does nothing and is
answered OKAY. A start is checked in this order, and the first rule that
applies decides its outcome:

#. the phase is not IDLE or DONE: SLVERR, BUSY is set,
#. a run parameter is out of range, or the mode is at time and START_TIME is
   not a multiple of 4: SLVERR, CONFIG is set,
#. the mode is at time and START_TIME < 4(k + L0): SLVERR, LATE is set,
#. otherwise OKAY: the parameters are taken, RESULT_VALID is cleared and the
   phase becomes ARMED.

A refused start changes nothing else. RESULT_VALID is set at DONE and cleared
by an accepted start or an abort.

STATUS
------

Each flag is set by its event and stays set until the host writes one to it.
A clear accepted at clock k clears the flags of events of clocks up to k and
of writes accepted before k, and an event of a later clock sets the flag
again.

The STATUS bits are listed in the following table.

====  ==========  ==========================================================
Bit   Name        Set when
====  ==========  ==========================================================
0     DONE        A run reached DONE
1     BUSY        A start was refused as BUSY
2     CONFIG      A start was refused as CONFIG
3     LATE        A start was refused as LATE
4     TRIG        A rising edge was seen on ``trigger``
====  ==========  ==========================================================

The interrupt is the OR of ``STATUS & IRQ_EN``. A flag set or cleared at
clock x (by an event of clock x or a write accepted at x), and an IRQ_EN
write accepted at clock x, act on ``irq`` from an edge between E(x + 1) and
E(x + 6), the same edge for every x.

``trigger`` passes through a two-flop synchronizer. When ``trigger`` is seen
high at edge E(t) by the first flop after being seen low at E(t - 1), the
trigger time 4t is captured as an event of clock t + 1: from then on TRIG_LO
and TRIG_HI hold 4t and TRIG is set. In simulation an input changed away
from the clock edge is seen at the next edge.

``trigger`` must be high for at least 2.4 ns and then low for at least
2.4 ns before the next pulse. This is one clock period at 450 MHz plus the
largest setup and hold time of the synchronizer's first register at the slow
corner. A shorter pulse or gap may be missed or merged with its neighbour.

Configuration registers
-----------------------

The configuration registers are RW at any time and act at the next start.
They are listed in the following table.

=======  ===========  ======  ============  ===================================
Offset   Name         Access  Reset         Fields
=======  ===========  ======  ============  ===================================
0x0040   CODE_LEN     RW      1             [6:0] K
0x0044   SPACING      RW      16            [4:0] S
0x0048   SYMBOLS      RW      1             [12:0] N
0x004C   NOISE_WIN    RW      0             [10:0] NS, [19:16] NL
0x0050   SEARCH       RW      1             [9:0] W
0x0054   THRESH       RW      0x00400300    [15:0] NF, [23:16] PF
0x0058   START_LO     RW      0             START_TIME, low word
0x005C   START_HI     RW      0             START_TIME, high word
0x0060   CODE0 to     RW      0             Code, 2 bits an entry, section
to       CODE7                              5.6
0x007C
=======  ===========  ======  ============  ===================================

The reset values give a valid run (K = 1, S = 16, P = 64, N = 1, W = 1,
NF = 3.0, PF = 0.25) with the code c(0) = 0 until CODE0 is written.

Code
----

Entry i of the code (i = 0 to 126) is held in CODE(i / 16), bits
[2(i mod 16) + 1 : 2(i mod 16)]. Bit 0 of an entry is set for a nonzero
value and bit 1 gives its sign, so 2'b01 is +1, 2'b11 is -1, and 2'b00 and
2'b10 are 0. Entries from K on are not used. Bits [31:30] of CODE7 are
reserved.

Results
-------

The result registers are RO. They are published together at DONE and keep
their values until the next DONE. They read zero after reset. They are
listed in the following table.

=======  ===============  =========================================
Offset   Name             Fields
=======  ===============  =========================================
0x0080   RESULT           [0] RESULT_VALID, [1] NOT_FOUND,
                          [2] EDGE_AT_START
0x0084   SCALE            [4:0] s
0x0088   T0_LO            t0, low word
0x008C   T0_HI            t0, high word
0x0090   PEAK_INDEX       [10:0] tau_pk
0x0094   PEAK_LO          p_pk, bits [31:0]
0x0098   PEAK_HI          p_pk, bits [35:32] in [3:0]
0x009C   NOISE_LO         q, bits [31:0]
0x00A0   NOISE_HI         q, bits [35:32] in [3:0]
0x00A4   THRESH_LO        T, bits [31:0]
0x00A8   THRESH_HI        T, bits [43:32] in [11:0]
0x00AC   EDGE_INDEX       [10:0] tau_e
0x00B0   EDGE_POWER_LO    p(tau_e), bits [31:0]
0x00B4   EDGE_POWER_HI    p(tau_e), bits [35:32] in [3:0]
0x00B8   BEFORE_LO        p_b, bits [31:0]
0x00BC   BEFORE_HI        p_b, bits [35:32] in [3:0]
0x00C0   EDGE_FRAC        [15:0] g
0x00C4   TS_FRAC          [15:0] fraction of TS
0x00C8   TS_LO            integer part of TS, low word
0x00CC   TS_HI            integer part of TS, high word
=======  ===============  =========================================

RESULT bit 0 is the same bit as STATE bit 8. Its other bits, and every other
result register, hold the values of the last run that reached DONE.

CIR window
----------

The CIR is read at ``0x4000 + 8 tau`` (hI(tau)) and ``0x4000 + 8 tau + 4``
(hQ(tau)) for tau = 0 to 2,047, each a 32-bit two's complement value. While
RESULT_VALID is set a read returns h(tau) of the last run for tau < P and
zero for tau >= P, with OKAY. While RESULT_VALID is clear a read returns
SLVERR with zero data. Writes to the window are refused with SLVERR.

Simultaneous requests
=====================

Where two requests meet on one register or resource, the outcome is listed in
the following table.

=============================================  ==============================
Requests                                       Outcome
=============================================  ==============================
AXI read and write accepted in the same clock  The write is performed first
Write or read and an event of the same clock   The event comes first
Two starts in consecutive clocks from IDLE     OKAY, then SLVERR and BUSY
Configuration write and a start after it       The start takes the written
                                               value, in any clock
Start and a CIR read after it                  The read returns SLVERR
W1C clear at clock k and a flag event          Events of clocks up to k are
                                               cleared, later ones set the
                                               flag again
Abort and DONE of the same clock               DONE first, then the abort:
                                               IDLE, RESULT_VALID clear,
                                               DONE flag set
Trigger start accepted at clock k and a        Started when t >= k, ignored
trigger with trigger time 4t                   when t < k
CIR memory read by the engine and by the host  Never in one clock, host reads
                                               are served only with
                                               RESULT_VALID set
=============================================  ==============================

Reset
=====

``rst_n`` resets the whole block. Every register returns to its reset value,
the phase is IDLE with RESULT_VALID clear, every flag is clear and the sample
count restarts at E(0). The accumulation and CIR memories keep no defined
contents, and nothing reads them before a run writes them. An AXI transfer in
progress when reset is asserted is abandoned, with the writes still in the
pipeline and the responses not yet taken, and no AXI channel accepts a
transfer until E(0). A transfer accepted at E(0) is handled as at any other
clock.
