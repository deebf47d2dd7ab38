==================================================
Hernani-CE CIR Accumulator: Microarchitecture
==================================================

.. sectnum::

Design
======

The CIR accumulator is built from seven units under ``hce_cir_top``. The host
side is the register unit ``hce_cir_regs`` and the run control
``hce_cir_ctrl``. The run control drives the data path units (accumulation,
correlator, CIR memory, detector and stamp) on a fixed timeline and keeps the
phase that the host reads. What the block does at its ports is given in the
CIR accumulator interface specification, which decides wherever the two
differ. Sizes, the timeline constants and the register map are the
``HCE_CIR_`` localparams of the include files.

The units are connected as shown below.

::

   adc --> hce_cir_accum --> hce_cir_corr --> hce_cir_mem --> hce_cir_detect --> hce_cir_stamp
              ^                  ^               ^   |              ^                 ^
              |  acc_valid       | corr_start    |   |  rd_data     | det_start       | stamp_start
              +------------------+---------------+---+--------------+-----------------+
              |   hce_cir_ctrl (run parameters, flush)                |
              |        ^  start, abort, configuration                 |
              |        v  outcome, phase, DONE                        |
   AXI4-Lite --> hce_cir_regs <-- host_rd_en / rd_data, results <-----+

The units are listed in the following table.

===============  ===============================================================
Unit             Contents
===============  ===============================================================
hce_cir_regs     AXI4-Lite front end (``hce_regs_axi``), timebase and trigger
                 capture (``hce_regs_timebase``), configuration registers,
                 STATUS, IRQ_EN, interrupt, result registers, CIR window
hce_cir_ctrl     start check and snapshot, run parameters, phase and
                 RESULT_VALID, wait for t0, word and symbol counters, unit
                 start pulses, abort flush
hce_cir_accum    input register, accumulation memory, read-modify-write
hce_cir_corr     residue-group reads, 127-tap ternary correlator, scale OR
hce_cir_mem      CIR memory, one write and one read port
hce_cir_detect   scale, power, peak, noise, threshold, edge pass
hce_cir_stamp    divider for the fraction, edge position, timestamp
===============  ===============================================================

The front end and the timebase are the channel emulator's modules. The CIR
instance of the front end sets ``RAM_READS`` to 0, because the CIR window
takes the top address bit and its reads keep the fixed latency of the
register reads.

Clocking and reset
==================

There is one clock. ``hce_reset_sync`` turns ``rst_n`` into ``rst_sync_n``
with two flops, and every unit with control state takes ``rst_sync_n`` as its
asynchronous active-low reset. Edge numbering follows the interface
specification, and clock m is the clock after edge E(m). The timebase count
is 4(m + 1) in clock m, and the register unit delays it by one register to
``regs_count_s0``, which is 4m in clock m.

Host pipeline
=============

Order of requests and events
----------------------------

A request accepted at E(k) moves through a fixed pipeline, one slot a clock.
Every state that the host can see, apart from the configuration registers,
is kept in the time of the requests: it changes at E(k + 3) with the events
of clock k and then the write of clock k, and a read of clock k takes it in
clock k + 3. An event of clock x (a phase change, DONE, a trigger capture)
therefore reaches this decision stage in clock x + 2, together with the
requests of clock x, and acts before them.

The configuration registers (CODE_LEN to CODE7, START_LO and START_HI) are
written at E(k + 1). A start accepted at clock k is checked in clocks k and
k + 1 from the live registers, which in both clocks hold exactly what the
writes before the start left, since the start itself writes none of them.
This gives the start check of the interface specification without a bypass,
and a configuration write in the clock before a start counts.

The pipeline is listed in the following table.

=======  =====================================================================
Clock    Step
=======  =====================================================================
k        Decode. Configuration written at E(k + 1). Start check: K times S,
         range flags, chunk differences of START_TIME and 4k, chunk sums of
         4k + 4 L0.
k + 1    Start check: window and length flags, LATE compare, t0 joined.
         Snapshot of the configuration at E(k + 2). Configuration, constant,
         COUNT and TRIG reads taken, COUNT_HI shadow written.
k + 2    Decision: events of clock k, then the write of clock k (start
         outcome, abort, STATUS clear, IRQ_EN). Phase, RESULT_VALID, STATUS,
         IRQ_EN, run parameters and result registers change at E(k + 3). A
         window read is issued to the CIR memory.
k + 3    STATE, STATUS, IRQ_EN and result reads taken. Window error and the
         tau >= P compare formed. Write response at E(k + 4).
k + 4    Read data leaves the unit, CIR memory data selected by lane and
         part, and is queued at E(k + 5).
=======  =====================================================================

Every read leaves in clock k + 4 and every write response in clock k + 3,
so responses keep acceptance order with no reordering logic.

Start decision
--------------

In clock k + 2 the start is judged on the phase after the events of clock k
(``phase_seen``). The outcomes are listed in the following table, in the
order of the interface specification.

=========  ================================================  ==============
Outcome    Condition                                         Effect
=========  ================================================  ==============
BUSY       phase not IDLE or DONE                            SLVERR, BUSY
CONFIG     a range flag, or at time with START_TIME[1:0]     SLVERR, CONFIG
           not zero
LATE       at time and START_TIME - 4k < 4 L0, by the        SLVERR, LATE
           chunked compare
Accepted   otherwise                                         OKAY, snapshot
                                                             to the run
                                                             parameters,
                                                             ARMED,
                                                             RESULT_VALID
                                                             clear
=========  ================================================  ==============

The range flags are K = 0, S = 0 or S > 16, N = 0 or N > 4,096, NL > 10,
W = 0, KS outside 16 to 512, NS >= 4KS, 2^NL > 4KS and W > 2KS. The 64-bit
compares use the 16-bit chunk functions of ``hce_time_chunk.vh``, a chunk
difference in clock k and the zero and borrow detects in clock k + 1.

Two starts in consecutive clocks from IDLE give OKAY and BUSY, because the
first sets ARMED at E(k + 3), which the second reads in its own clock k + 3.

Register unit
=============

The register unit decodes every address into a select code in the
acceptance clock. Reads of configuration registers, constants, COUNT and
TRIG take their value in clock k + 1. Reads of STATE, STATUS, IRQ_EN and the
result registers take it in clock k + 3 from the registers written by the
decision stage. A write with a partial strobe, to a read-only register, to
the CIR window or to an unmapped address changes nothing and is answered
SLVERR. An unmapped read returns zero with SLVERR.

STATUS is updated at E(k + 3) as ``((status | events) & ~clear) | flags``,
where the events are DONE and TRIG of clock k, the clear is a STATUS write
of clock k, and the flags are BUSY, CONFIG and LATE of the start of clock k.
``irq`` is registered from ``status & irq_en``, so a flag or IRQ_EN change
of clock x reaches ``irq`` at E(x + 4).

The trigger capture leaves the timebase in clock t + 2 for a trigger time 4t
and is delayed by one register to ``regs_trig_ev``, the event of clock t + 1
at the decision stage. TRIG_LO and TRIG_HI are read in clock k + 1 from the
timebase, which holds the new time from clock t + 2 on.

The result registers take the detector and stamp outputs and t0 when
``ctrl_done_ev`` is high, that is at E(d + 3) for the DONE of clock d. The
detector and stamp hold their outputs until their next start, which comes
only after a later accepted start.

CIR window
----------

A read at ``0x4000`` and above is a window read. In clock k + 2 it is issued
to the CIR memory (``host_rd_en``, word ``addr[13:5]``) only when
RESULT_VALID holds after the events of clock k (``ctrl_valid_seen``). The
detector reads only between det_start and the end of its edge pass, well
before DONE, and RESULT_VALID is clear from an accepted start until the next
DONE, so the two never read in one clock. A start of the same clock k clears
RESULT_VALID after the read is issued. The response is therefore decided in
clock k + 3 from RESULT_VALID after the write of clock k: SLVERR with zero
data when it is clear, zero data for tau >= P, and otherwise the 32-bit word
``rd_data[32 * addr[4:2] +: 32]`` in clock k + 4.

Run control
===========

Phases and events
-----------------

The run control keeps the phase and RESULT_VALID in request time, as in
section 3.1, and runs the data path in clock time. The data path events are
registered pulses that reach the decision stage exactly two clocks after
their own clock. An abort in clock k + 2 clears every pulse register and
counter of the data path timeline at E(k + 3), so nothing of the aborted run
reaches the decision stage after the abort.

RESULT_VALID is set with DONE and cleared by an accepted start or an abort,
so it is set exactly in the DONE phase.

Wait for t0
-----------

An accepted start loads t0 into ``run_t0``. A start now takes
t0 = 4k + 4 L0, and a start at time takes START_TIME. A trigger start waits
in ARMED for the trigger event and then loads t0 = 4t + 4 L1, computed from
the captured time over two clocks in chunk sums. The wait itself compares
``run_t0`` with a wait count that runs two clocks ahead of the sample count,
in four 16-bit equality chunks in one clock and their AND in the next, so
``acc_valid`` rises exactly in clock m0 = t0 / 4. The compare is armed one
clock after ``run_t0`` is loaded. The earliest m0 is k + 8 for a start at
clock k, and t + 8 for a trigger at time 4t, against k + 5 and t + 7 needed
by the pipeline.

Timeline
--------

From m0 the word and symbol counters run one word a clock, with ``acc_word``
wrapping at KS and ``acc_first`` high for the first symbol. After the last
word m_last a post counter runs from 1 in clock m_last + 1, and each unit
start or event is a registered compare of that counter with a value formed
once at the start decision. The pulses are listed in the following table,
with A = S(2K - 1) - K and B = KS + floor((W + 4) / 4).

=============  ==============================  =================================
Pulse          Clock                           Meaning
=============  ==============================  =================================
acc_valid      m0 to m_last                    Word m accumulated
corr_start     m_last + 5                      First correlator read
det_start      m_last + A + 139                First detector read (c1)
stamp_start    m_last + A + B + 172            Stamp start (c3)
accum_ev       m0 + 2                          ACCUMULATE at the decision stage
corr_ev        m_last + 3                      CORRELATE at the decision stage
det_ev         m_last + A + 141                DETECT at the decision stage
done_ev        m_last + A + B + 202            DONE at the decision stage
=============  ==============================  =================================

DONE is thereby an event of clock d = m_last + A + B + 200, which is the
T_DONE of the interface specification. The post counter is 11 bits wide, and
its largest value for a valid configuration is T_DONE + 1 = 1,945.

Abort
-----

An abort in clock k + 2 sets IDLE, clears RESULT_VALID and an armed trigger
start, and resets the wait, the counters and every pulse register at
E(k + 3). ``flush`` is high in clock k + 3, one clock after the decision, and
``acc_valid`` is low from that clock on. Every unit clears the valid bits of
its pipelines on ``flush``, so the words of the aborted run that were
already in flight are never written. A start accepted at clock k + 1 is
decided in clock k + 3 and its first word comes at clock k + 9 at the
earliest.

Interfaces
==========

The signals between the register unit and the run control are listed in the
following table.

==================  =====  ============================================================
Signal              Width  Meaning
==================  =====  ============================================================
regs_count_s0       64     Sample count 4k in clock k
regs_start_s0       1      Start of clock k, full strobe, ABORT clear, START not 0
regs_mode_s0        2      Its start mode
regs_abort_s0       1      Abort of clock k
regs_trig_ev        1      Trigger capture of clock t + 1, in clock t + 3
regs_trig_time      64     Captured trigger time
regs_k to regs_pf          Configuration registers, written at E(k + 1)
regs_start_time     64     START_TIME
regs_code           254    Code entries
ctrl_busy_s2        1      The start of the decision stage is refused as BUSY
ctrl_config_s2      1      Refused as CONFIG
ctrl_late_s2        1      Refused as LATE
ctrl_phase          3      Phase after the decision stage of clock k, in clock k + 3
ctrl_valid          1      RESULT_VALID, same timing
ctrl_valid_seen     1      RESULT_VALID after the events of the decision stage
ctrl_done_ev        1      DONE at the decision stage, publishes the results
==================  =====  ============================================================

The run control outputs to the data path units are listed in the following
table. Every one is driven from a register.

================  =====  ============================================================
Signal            Width  Meaning
================  =====  ============================================================
acc_valid         1      Word m accumulated, in clock m
acc_first         1      Word m is in the first symbol
acc_word          9      (m - m0) mod KS
corr_start        1      Pulse in clock c0
det_start         1      Pulse in clock c1
stamp_start       1      Pulse in clock c3
flush             1      Abort pulse, one clock
run_k, run_s      7, 5   K and S
run_code          254    Code entry i in bits [2i + 1 : 2i]
run_words         10     KS, so P = 4 run_words
run_ns, run_nl    11, 4  Noise window start and log2 length
run_w             10     Search-back length
run_nf, run_pf    16, 8  Noise and peak factors
run_t0            64     t0, loaded at the decision or, for a trigger start, at the
                         trigger
================  =====  ============================================================

The run parameters change only at an accepted start, and ``run_t0`` also at
the trigger of a trigger start.

Assertions
==========

``hce_cir_ctrl_checker`` is bound into ``hce_cir_ctrl`` and checks one
outcome for every start, BUSY exactly outside IDLE and DONE, the t0 of each
start mode, the phase order of every event, RESULT_VALID exactly in DONE, the
abort effects and the flush, stable run parameters, the word sequence and
first symbol, the word count of a run, and the clocks of corr_start,
det_start, stamp_start and DONE against the timeline of the interface
specification. ``hce_cir_regs_checker`` is bound into ``hce_cir_regs`` and
checks the fixed read and write latencies, zero data with SLVERR, window
reads only with a valid result, the interrupt register, and that STATUS
flags rise only by an event or a refused start and fall only by a clear.

Data path
=========

The data path of the CIR accumulator is three units. hce_cir_accum registers
the ADC bus and adds N symbols into the accumulation memory. hce_cir_corr reads
the accumulated symbol in residue-group order, correlates it with the ternary
code in four lanes of 127 taps and writes the CIR. hce_cir_mem holds the CIR
for the detector and the host. Sizes and timeline constants are the
localparams of ``hce_cir_params.vh``.

Clock m is the clock after edge E(m). The ADC word sampled at E(m) is held by
the input register during clock m. A read issued in clock c returns its data
registered in clock c + 2 in both memories. Neither memory is reset, and
nothing reads a word before a run writes it.

The memories are listed in the following table.

=====================  =====  =====  =========  ===============================
Memory                 Words  Width  Macros     Word w holds
=====================  =====  =====  =========  ===============================
Accumulation memory    512    192    12         A(4w) to A(4w + 3), lane l at
                                                [48l + 47 : 48l], I in the low
                                                24 bits
CIR memory             512    256    16         h(4w) to h(4w + 3), lane l at
                                                [64l + 63 : 64l], I in the low
                                                32 bits
=====================  =====  =====  =========  ===============================

Both are hce_ram_1r1w instances of fakeregfile_128x64 tiles.

hce_cir_accum
=============

Operation
---------

During accumulation the run control marks every clock m from m0 to m_last
with ``acc_valid`` and gives the word index ``acc_word`` = (m - m0) mod KS.
Each word is read, added to the input lanes and written back, one word a
clock with no stall. Words of the first symbol (``acc_first``) are written
without a read, so the memory needs no clear. The read data of such a word is
masked to zero in the add.

The steps of word m are listed in the following table.

=======  ==================================================================
Clock    Step
=======  ==================================================================
m        Input register holds word m, read of word ``acc_word`` issued
         unless ``acc_first``
m + 1    Memory output
m + 2    Read data registered, 24-bit sum of each part with the
         sign-extended input sample
m + 3    Write of the sum to word ``acc_word``
=======  ==================================================================

The write of word m is issued in clock m + 3. A word returns after KS >= 16
clocks, so its next read always follows its write and the pipeline needs no
bypass. The last write of a run is issued in clock m_last + 3, so a
correlator read from clock m_last + 5 on sees every word.

The read port is shared. In clock c the correlator read (``corr_rd_en``)
takes the port, and the read data register in clock c + 2 is both the
operand of the add and ``corr_rd_data``. The correlator never reads while the
read-modify-write is busy.

A ``flush`` clears the valid bits of the three pipeline stages, so no write
of an aborted run is issued from the next clock on.

Ports
-----

The ports of hce_cir_accum are listed in the following table.

==============  =====  =====  ===============================================
Port            Dir    Width  Description
==============  =====  =====  ===============================================
clk             in     1
rst_n           in     1      Synchronized reset, active low
adc_i, adc_q    in     48     ADC bus, registered at every edge
acc_valid       in     1      Word m is accumulated in this clock
acc_first       in     1      Word m is in the first symbol
acc_word        in     9      Word index of word m
flush           in     1      Abort pulse
corr_rd_en      in     1      Correlator read
corr_rd_addr    in     9      Its word address
corr_rd_data    out    192    Read data, two clocks after the read
==============  =====  =====  ===============================================

hce_cir_corr
============

Read order
----------

With D = 4S and tau = qD + r, the correlation splits into D cyclic
correlations of length K over a_r(m) = A(mD + r). The four residues 4g to
4g + 3 lie in word mS + g, one in each lane, so the unit handles a group of
four residues at once.

Starting in the clock of ``corr_start`` (c0), group g = 0 to S - 1 reads
m = 0 to K - 1 and then m = 0 to K - 2 at word mS + g, one word a clock,
and the groups follow back to back. The reads take the clocks c0 to
c0 + S(2K - 1) - 1. The sequencer (hce_cir_corr_seq) steps a word address by
S and holds the group, the read index and a first-pass flag. Its first read
is taken from ``corr_start`` in the same clock.

Chains
------

Each of the eight parts (four lanes, I and Q) is one hce_cir_corr_chain, a
127-tap transposed FIR with R_0 = c(0) x and R_i = R_(i-1) delayed + c(i) x.
A tap adds x, the complement of x with a carry in, or zero. Taps from K on
add zero whatever the code register holds there, so the last tap gives h(q)
a fixed time after the read of m = q for every K.

Every partial sum is 32 bits wide and is added as two 16-bit halves. The
carry out of the low half is registered and enters the high half of the
same tap one clock later, so the high halves run one clock behind the low
halves and a final register aligns the low half of the last tap. No add in
the chain is longer than 16 bits plus a carry in. The high half takes the
upper eight input bits from a second copy one clock later and reads the code
register one clock later than the low half, which is exact because the code
does not change within a run.

The input word fans out to 127 taps. Each chain registers its own copy of
its 24 input bits for every 16 taps, its own late copy of the upper eight
bits and its own copy of the code. The copies carry the ``keep`` attribute,
because synthesis joins equal registers.

The stages from a read in clock c are listed in the following table.

=========  ================================================================
Clock      Step
=========  ================================================================
c          Read of m = q issued
c + 2      Read data registered in hce_cir_accum
c + 3      Input copies
c + 4      Low half of tap 0
c + 4 + i  Low half of tap i, high half of tap i - 1
c + 131    High half of tap 126 and aligned low half, h(q) written
=========  ================================================================

Write order and scale OR
------------------------

The CIR words of a clock are written whole, h(q) of the four residues of
group g to word qS + g. Because the write follows the read of m = q by a
fixed 131 clocks, a second sequencer replays the read order from clock
c0 + 131 and enables the write on its first pass only. The first write is
issued in clock c0 + 131 and the last in clock c0 + S(2K - 1) - K + 131,
which is c1 - 3 with c1 = c0 + S(2K - 1) - K + 134 the detector's first
read. Elaboration fails if the chain is lengthened past that budget.

``cir_or`` is the OR of h XOR (h >>> 31) over the eight parts of every word
written since ``corr_start``. It is cleared in the clock after
``corr_start`` and is final from clock c1 - 2.

A ``flush`` stops both sequencers and the pending start of the write
sequencer, and holds ``cir_or``, so from the next clock no write is issued and
``cir_or`` does not change until the next ``corr_start``. A ``flush`` and a
``corr_start`` in the same clock leave the unit stopped. The chains need no
clear, because h(q) of a run depends only on the words that the run reads.

Ports
-----

The ports of hce_cir_corr are listed in the following table.

==============  =====  =====  ===============================================
Port            Dir    Width  Description
==============  =====  =====  ===============================================
clk             in     1
rst_n           in     1      Synchronized reset, active low
corr_start      in     1      Pulse in clock c0, the clock of the first read
run_k           in     7      K
run_s           in     5      S
run_code        in     254    Code entry i at [2i + 1 : 2i], bit 0 nonzero,
                              bit 1 negative
flush           in     1      Abort pulse
corr_rd_en      out    1      Accumulation memory read
corr_rd_addr    out    9      Its word address
corr_rd_data    in     192    Read data, two clocks after the read
cir_wr_en       out    1      CIR memory write
cir_wr_addr     out    9      Its word address
cir_wr_data     out    256    CIR word
cir_or          out    32     Scale OR of the run
==============  =====  =====  ===============================================

The run parameters must be stable from two clocks before ``corr_start``,
because the derived limits and the code copies are registered.

hce_cir_mem
===========

The CIR memory has one write port, driven by the correlator, and one read
port shared by the detector and the host. The host reads only while the
block is idle or done, so the two reads never meet and the port needs no
arbitration. The read data is registered two clocks after the read.

The ports of hce_cir_mem are listed in the following table.

==============  =====  =====  ===============================================
Port            Dir    Width  Description
==============  =====  =====  ===============================================
clk             in     1
wr_en           in     1      Write from the correlator
wr_addr         in     9      Its word address
wr_data         in     256    CIR word
det_rd_en       in     1      Detector read
det_rd_addr     in     9      Its word address
host_rd_en      in     1      Host read
host_rd_addr    in     9      Its word address
rd_data         out    256    Read data, two clocks after the read
==============  =====  =====  ===============================================

Data path timing and size
=========================

Each unit was synthesized alone by ``make synth SYNTH_TOP=<unit>
SYNTH_SDC=syn/hce_unit.sdc SYNTH_UNITS=``, with ``SYNTH_F`` naming a list of
``+incdir+rtl/include`` and the unit's own files (hce_ram_1r1w for the two
memories). The figures at the ASAP7 slow corner and 450 MHz are listed in the
following table. The clock was not relaxed in any run.

=============  ===========  ===========  =======  =========  =========  ==========
Unit           Slack,       Slack,       Failing  Cells      Registers  Area
               timing       layout       paths                          um2
               report ps    estimate ps
=============  ===========  ===========  =======  =========  =========  ==========
hce_cir_accum  +365.3       +334         0        2,295      713        3,653
hce_cir_corr   +397.5       +332         0        134,568    37,617     22,923
hce_cir_mem    +1,140.4     +1,240       0        1,078      258        4,560
=============  ===========  ===========  =======  =========  =========  ==========

The cell counts of the two memory units include their macros. An earlier
form of the correlator with whole 32-bit tap adds was built as ripple chains
and missed the clock by 371 ps in the timing report, which the split halves
removed.

Data path assertions
====================

Each unit has a checker in ``dv/checkers`` bound to it. The assertions are
listed in the following table.

=====================  ======================================================
Checker                Assertions
=====================  ======================================================
hce_cir_accum_checker  A word is read again only more than three clocks after
                       its last acceptance. The correlator never reads while
                       ``acc_valid`` is high or a pipeline stage is valid.
                       A first-symbol word issues no read. Every accepted
                       word is written to its address three clocks later
                       unless flushed, and every write has an accepted word.
                       A flush leaves no valid stage.
hce_cir_corr_checker   Reads fall in every clock from c0 to
                       c0 + S(2K - 1) - 1 in the residue-group order, and
                       writes after c0 and before c1 of an open run, both
                       below word KS. A run makes S(2K - 1) reads and KS
                       writes. ``cir_or`` is cleared by ``corr_start``, holds
                       after c1 and holds from a flush to the next
                       ``corr_start``.
hce_cir_mem_checker    Detector and host never read in the same clock. No
                       word is read in the clock in which it is written.
=====================  ======================================================

Data path verification
======================

``make unit-cir_corr`` runs the unit testbench of the correlator, with
hce_cir_accum, hce_cir_mem and the three checkers. It compares every CIR word
and ``cir_or`` with a model of the specification's accumulation and
correlation (sections 4.2 and 4.3), computed by plain loops over their
definitions. In direct runs a model of the accumulation memory returns any
24-bit symbol two clocks after the read and X for words that the run must not
read. The runs are listed in the following table.

=========================  ==================================================
Runs                       Contents
=========================  ==================================================
Corners                    K and S of 1 and 16, 2 and 16, 31 and 2, 31 and 16,
                           127 and 1, 127 and 2, and two more shapes, with
                           random, sparse, full-scale positive and negative,
                           and matched symbols, in which every term of
                           h(r) with q = 0 adds at full scale
Random                     40 random shapes with P from 64 to 2,048, random
                           ternary codes and symbols, back to back
Flush                      A K = 127, S = 2 run at full scale flushed after
                           the first read, in group 0, 40 reads into group 1,
                           in the writes of each group and before the last
                           write, each followed two clocks later by a run with
                           P = 64
Reset                      The same run reset in its reads and in its writes,
                           each followed by a run with P = 64
Accumulation               N = 1 (P = 248 and 2,032), N = 3 and 5, and
                           N = 4,096 at full scale of both signs with P = 64,
                           read through hce_cir_accum, and a run flushed in
                           mid-accumulation followed by a new run
=========================  ==================================================

Code entries from K on hold random bits in every run. Every word is also read
back through hce_cir_mem, alternately by the detector and the host port. The
run is on a fixed seed.

hce_cir_detect
==============

The detector reads the CIR memory as a stream of one word a clock and makes
two passes over it. The statistics pass reads words 0 to KS - 1 and forms the
scale, the powers, the peak and the noise sum. The edge pass reads
floor((W + 4) / 4) + 1 words from the word that holds
(tau_pk - W - 1) mod P and finds the first tap of the search window with
p >= T. Both passes run in every run, whatever the data, so every output is
loaded in one fixed clock, c3 = c1 + KS + floor((W + 4) / 4) + 33, and held
until the next ``det_start``. The detector is built of hce_cir_detect with
the sub-modules hce_cir_detect_power (one lane's power) and
hce_cir_detect_product (the threshold products), and the shared hce_csa.

Schedule
--------

The clocks of a run are listed in the following table, with c1 the clock of
``det_start`` and L = c1 + KS - 1 the clock of the last statistics read.

=====================  ========================================================
Clock                  Step
=====================  ========================================================
c1 to L                Statistics reads of words 0 to KS - 1. The first read
                       leaves in the clock of ``det_start``, because the
                       address register rests at zero between passes.
c1                     s is taken from ``cir_or``
L + 7                  Last word in the running peak, noise sum complete in
                       carry-save form, low half of its final add
L + 8                  High half of the noise sum. Window start
                       (tau_pk - W - 1) mod P
L + 9                  q = sum >> NL
L + 8 to L + 10        PF p_pk
L + 10 to L + 12       NF q
L + 13                 T = max(floor(NF q / 256), floor(PF p_pk / 256))
L + 14                 NOT_FOUND
c1 + KS + 10 onwards   Edge reads, one word a clock
c3 - 1                 Results registered, valid in c3
=====================  ========================================================

Every read carries a tag (pass, last word, address and the lane masks of the
noise window and the search window) through the five clocks to the power
register. The masks depend on the address only and are formed in the read
clock from two offsets that step by 4 with the address.

Word pipeline
-------------

The stages of one word are listed in the following table, relative to the
clock r of its read.

======  =======================================================================
Clock   Step
======  =======================================================================
r       Address and lane masks
r + 2   Data from the memory, h >>> s kept as 18 bits
r + 3   Square rows of hI and hQ reduced to two rows by hce_csa
r + 4   36-bit add, p
r + 5   Lane pairs of the peak. Noise sum. Edge compare p >= T of every lane
r + 6   Peak of the word. First masked lane that reaches T
r + 7   Running peak
======  =======================================================================

A square of an 18-bit two's complement value is folded about its diagonal:
17 rows hold v(j) at 2^2j and v(j) v(k) at 2^(j+k+1), and one complemented
row holds the cross terms of the sign bit. Both squares of a lane and one
constant row, 2^19, form 37 rows modulo 2^36, reduced to two rows in the
first clock and added in the second.

The peak keeps the lowest index on ties. A later lane or word takes the peak
only when it is strictly larger, and the statistics pass runs in tau order.
The noise sum is kept as two carry-save rows of 46 bits, into which the four
masked powers of a word are reduced, so the loop holds no carry chain. After
the pass the two rows are added in two halves of 23 bits.

The threshold products are formed once per run by hce_cir_detect_product,
one row per factor bit reduced in one clock and added in two halves in the
next two. T is below 2^36 whenever it does not exceed p_pk, so the edge
compare uses its low 36 bits and a flag for the high bits.

Edge pass
---------

The search window is the W + 1 taps from tau_pk - W to tau_pk. The pass
starts one tap before the window, at a = (tau_pk - W - 1) mod P, and lane l
of pass word i is in the window when 0 <= 4i + l - (a mod 4) - 1 <= W. The
pass word addresses wrap at KS. Lanes outside the window are masked, so the
pass reads the same number of words for every tau_pk.

The first word with a masked lane at or above T gives tau_e (its address and
lowest such lane), p(tau_e), and the power and compare result of the tap
before it, which is the lane below or lane 3 of the previous word.
EDGE_AT_START is that compare result: p_b >= T can only hold at the window
start, because the tap before any later window tap lies in the window. With
NOT_FOUND set, tau_e, p(tau_e) and p_b are loaded as zero and EDGE_AT_START
is clear.

hce_cir_stamp
=============

The stamp forms g = floor(2^16 (p(tau_e) - T) / (p(tau_e) - p_b)) by 16
restoring steps, one a clock, then the edge position and the timestamp. Its
steps are listed in the following table, with c3 the clock of
``stamp_start``.

============  =================================================================
Clock         Step
============  =================================================================
c3            Detector results taken
c3 + 1        Low halves of the numerator p(tau_e) - T and the denominator
              p(tau_e) - p_b
c3 + 2        High halves with the registered borrows
c3 + 3        Low half of the first step
c3 + 4 to     One quotient bit a clock. The high half of 2r - d is formed
c3 + 19       with the registered borrow of its low half, and the low half
              of the next step is formed for both outcomes
c3 + 20       g, zero with NOT_FOUND or EDGE_AT_START. Edge position
              e = (tau_e 2^16 - g) mod (P 2^16)
c3 + 21       Low 32 bits of t0 plus the integer part of e
c3 + 22       High 32 bits with the carry
c3 + 23       Results registered, valid in c4 = c3 + 24
============  =================================================================

Each step is the 38-bit subtract 2r - d of a restoring division, split into
two halves of 19 bits. The low half of the next step depends on the current
step only through its outcome, so both candidates are formed from registers
in the current clock and one is kept. A clock then holds one 19-bit borrow
chain and its selects, where a whole 38-bit chain with the restore select
would not meet the clock.

With an edge found and p_b < T, the numerator is below the denominator, so
every remainder is below 2^36 and the quotient below 2^16. The fraction bits
of TS are -g modulo 2^16, and a nonzero g borrows one tap from tau_e, which
wraps to P - 1 when tau_e is zero. TS is zero with NOT_FOUND. All 16 steps
run in every run.

Detector and stamp abort
========================

``flush`` clears the read sequence and the valid bits of the tag pipeline
and of the finish sequence in the next clock, and stops the stamp's step
counter. No read leaves after the clock of ``flush``, and neither unit loads
its results again before its next start, so the outputs keep the values of
the last run that reached c3 or c4.

Detector and stamp assertions
=============================

The bound checkers are listed in the following table.

==============================  ===============================================
Checker                         Assertions
==============================  ===============================================
hce_cir_detect_checker          Statistics reads of words 0 to KS - 1 from
                                c1, one edge burst of consecutive words
                                wrapping at KS, KS + floor((W + 4) / 4) + 1
                                reads in all, reads only from c1 to c3 - 1
                                and none after ``flush``, outputs changed only
                                in c3, zero in reset, known after it, and the
                                relations of NOT_FOUND, EDGE_AT_START, T,
                                p(tau_e) and p_pk
hce_cir_stamp_checker           Exactly 16 divider steps from c3 + 3, inputs
                                stable from c3, outputs changed only in c4,
                                zero with NOT_FOUND, g zero with
                                EDGE_AT_START, TS fraction equal to -g
==============================  ===============================================

Detector and stamp verification
===============================

The unit testbench (``make unit-cir_detect``) runs the detector and the stamp
together against a CIR memory model with registered data two clocks after the
read. Its reference model follows the arithmetic of the interface
specification with plain loops. It checks every output in every clock from
``det_start`` to c4 + 12: unchanged before c3 and c4, equal to the model
from them. It also checks every read: the statistics pass from c1, the edge
pass words and a fixed offset of the edge pass from c1 + KS. The directed
runs cover P of 64 and 2,048, an all-zero CIR, T above p_pk, EDGE_AT_START,
windows that wrap below tau = 0, W of 1, P / 2 and 1,023, peak ties across
lanes and words, noise windows that wrap, NL of 0 and 10, NF and PF at 0 and
full scale, s of 0 and 14 with full-scale values of both signs, g near 0 and
2^16 - 1, tau_e = 0 with a nonzero g, and a carry between the halves of TS.
They are followed by 120 random runs, some of them flushed. Seed 1 gives 163
runs, 25 with NOT_FOUND, 7 with EDGE_AT_START and 123 with a fraction. The
testbench fails when a run with NOT_FOUND, EDGE_AT_START, s = 14, a window
that wraps, tau_e = 0 with a nonzero g, g from 1 to 16 or g = 2^16 - 1 was
not made. The same runs also pass when every register of both units starts at a
random value (seed 5), a case that the make target does not run.

Detector and stamp synthesis
============================

Each unit was synthesized alone at the ASAP7 slow corner with ``make synth
SYNTH_TOP=<unit> SYNTH_F=dv/unit/cir_detect/rtl.f SYNTH_SDC=syn/hce_unit.sdc
SYNTH_UNITS=``. Neither run relaxed the clock. The results are listed in the
following table.

=====================================  ==============  ==============
Figure                                 hce_cir_detect  hce_cir_stamp
=====================================  ==============  ==============
Worst slack, timing report             +113 ps         +10 ps
Worst slack, layout estimate           +137 ps         +1 ps
Failing endpoints                      0               0
Cells                                  12,984          1,846
Registers                              2,092           459
Area                                   1,858 um2       277 um2
=====================================  ==============  ==============

The detector's worst path is the carry-propagate add of a power. The stamp's
worst paths were the 36-bit subtracts of its operands, which synthesis built
as ripple chains. In the synthesis of the whole block they missed the clock
by 31 ps, so they are now formed in two halves over two clocks. A
divider step with the whole 38-bit subtract missed the clock by 16 ps in the
timing report, so the step is split in two halves as described for
hce_cir_stamp.
