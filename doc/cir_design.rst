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
