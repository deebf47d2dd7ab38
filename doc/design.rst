==============================================
Hernani-CE Channel Emulator: Microarchitecture
==============================================

.. sectnum::

Overview
========

This document gives the units of the block and the contracts between them.
What the block does at its ports is given in the interface specification
(doc/interface.rst), which decides wherever the two differ. Widths, formats
and the pipeline budget are localparams in ``rtl/include/hce_params.vh``, the
register map in ``rtl/include/hce_regmap.vh`` and the tap record in
``rtl/include/hce_record.vh``.

The data flow of one output is shown below.

::

   adc --> hce_delay_mem --> hce_farrow_bank --> hce_combiner --> dac
            (12 replicas)     (12 taps x 4 lanes)   ^      ^
                 ^                  ^               |      |
              row address       sel, offset, mu    coef   noise
                 \                  |               |
                  +------------ hce_tap_ctrl -------+
                                    ^
   AXI4-Lite --> hce_regs <--> hce_seq (staging, pending, scenario RAM)

The units are listed in the following table.

===============  ===============================================================
Unit             Contents
===============  ===============================================================
hce_regs         AXI4-Lite front end, register file, sample count, trigger
                 capture, sticky status, interrupt
hce_seq          host port decision, staging and pending tap sets, commit
                 timing, scenario RAM and playback
hce_tap_ctrl     delay accumulators, NCOs, gain ramps, sine and cosine,
                 coefficients, block row and window selection per lane
hce_delay_mem    input register, head buffer, 12 replicas of 8 row banks, block
                 read, previous-block register, zero masking
hce_farrow_bank  window alignment, subfilters and Horner evaluation, 12 x 4
hce_combiner     coefficient multiply, 12-tap sum, attenuation, noise add,
                 rounding, saturation and counters, DAC format
hce_noise        Gaussian noise, 8 values a clock
hce_ram_1r1w     RAM wrapper, fakeregfile_128x64 tiles above 4,096 bits
hce_sync         two-flop synchronizer
hce_reset_sync   reset synchronizer, asynchronous assert
===============  ===============================================================

Clocking and reset
==================

There is one clock. ``hce_reset_sync`` turns ``rst_n`` into ``rst_sync_n``
with two flops, and every unit uses ``rst_sync_n`` as its asynchronous
active-low reset. Edge numbering follows the interface specification: the ADC
word m is captured at E(m), and the first edge out of reset is E(0).

Control state is reset. Datapath registers (sample pipelines, products, sums)
are not, and the design never depends on their initial values. The DAC
output registers are reset and carry zeros until E(L).

Pipeline budget
===============

Every unit meets its latency exactly, because the tap controller aligns its
outputs to it.

The pipeline budget is listed in the following table.

=================  =====================================  ======================
Localparam         From                                   To
=================  =====================================  ======================
HCE_LAT_APPLY (2)  ADC word m captured, E(m)              ``seq_apply`` of output
                                                          clock m high after
                                                          E(m + 2)
HCE_LAT_ROW (6)    E(m)                                   block row of clock m
                                                          registered at E(m + 6)
HCE_LAT_MEM (5)    row registered                         blocks registered
HCE_LAT_FARROW     blocks registered                      interpolated samples
(20)                                                      registered
HCE_LAT_COMB (10)  interpolated samples registered        DAC word registered
HCE_LATENCY (41)   E(m)                                   DAC word of output
                                                          clock m, E(m + 41)
=================  =====================================  ======================

A signal registered at E(x) is stable in the clock period after E(x) and is
sampled by the next unit at E(x + 1).

Unit contracts
==============

Flattened buses are tap-major, then lane: element (t, k) of width B sits at
``[(t * 4 + k) * B +: B]``. Where there is a per-output dimension it is
outermost: element (o, t, k) sits at ``[((o * 12 + t) * 4 + k) * B +: B]``.
Complex values carry I in the low half and Q in the high half of their
element.

hce_regs
--------

hce_regs contains the AXI4-Lite front end (``hce_regs_axi``), the register
file (``hce_regs_file``) and the timebase (``hce_regs_timebase``). The front
end drives AWREADY, WREADY and ARREADY from credit registers, so a write
enters the pipeline in the clock of its later handshake, and it keeps the B
and R queues of 8 entries each. A scenario RAM read holds all three ready
outputs low until its data is in the R queue, so it issues after every
earlier write without a bypass.

A request accepted at E(k) moves through a fixed pipeline, one slot a clock,
as listed in the following table.

=======  ==================================================================
Clock    Step
=======  ==================================================================
k        Decode. Settings, IRQ_EN, COMMIT_LO and COMMIT_HI are written at
         E(k + 1), and the low halves of the time compares are formed.
k + 1    High halves of the time compares. Settings and timebase reads are
         taken.
k + 2    Sequencer decision against its state as of E(k + 2). SEQ_STATE
         and START reads are taken with the decision of the same slot.
k + 3    Sequencer state, pending set and LAST_GROUP flags changed at
         E(k + 3). Write response and flags enter the register file, STATUS
         and CLAMP reads are taken with the same slot's clear applied.
k + 4    STATUS and CLAMP updated and the B response queued at E(k + 4).
         Register read data leaves the unit and is queued at E(k + 5).
=======  ==================================================================

Data path events (``tc_clamp_ev``, ``comb_sat_ev``, ``regs_trig``) are
delayed by two registers before STATUS, so a read or clear of clock k, which
acts at E(k + 4), meets the events up to clock k. The sequencer events of
output clock m arrive in clock m + 2 and need no delay. The setting outputs
(``regs_att``, ``regs_format``, ``regs_noise_*``, ``regs_sat_clear``) carry
a write of clock k from E(k + 2).

The host port is listed in the following table. The slot signals are
registered at the acceptance edge E(k), and ``host_count`` is 4k in clock k.

=================  =====  =================================================
Signal             Width  Meaning
=================  =====  =================================================
host_wr_valid      1      Write of clock k to the sequencer, full strobe
host_wr_addr       15     Word address
host_wr_data       32     Write data
host_rd_valid      1      Read of clock k from the sequencer or its RAM
host_rd_addr       15     Word address
host_count         64     Sample count 4k of the slot
host_wr_err        1      SLVERR of the write of clock k, in clock k + 3
host_wr_late       1      LATE of that write
host_wr_busy       1      BUSY of that write
host_wr_prog_err   1      PROG_ERR of that write
host_wr_bank_free  2      BANKb_FREE set by that write (a stop)
host_rd_data       32     Register read data of clock k, in clock k + 4
host_rd_err        1      SLVERR of that read
host_ram_done      1      Scenario RAM read data valid, one clock
host_ram_data      32     Scenario RAM read data
=================  =====  =================================================

hce_seq
-------

hce_seq holds the host port decision (``hce_seq_host``), the staging set,
the pending set and the scenario RAM. A write of clock k is decided in clock
k + 2 and performed at E(k + 3), HCE_HOST_DEPTH. A cancel or a host commit
from the two slots ahead of a decision is not yet in the compare registers,
so the decision uses the margins the commit found at its own acceptance (T -
4j at least COMMIT_LEAD + 4 or + 8). A stop of running playback holds off
command writes for HCE_STOP_HOLD clocks, in which a kept group completes and
a group still being fetched drains.

Elaboration fails when HCE_HOST_DEPTH + HCE_LAT_APPLY exceeds COMMIT_LEAD /
4, because a winning cancel or stop must reach the pending set before the
tap controller takes it.

The commit port is listed in the following table.

====================  ===========  ============================================
Signal                Width        Meaning
====================  ===========  ============================================
seq_pend_fields       12 x 341     Tap fields, layout HCE_TF_* in hce_record.vh
seq_pend_mask         12           Taps of the pending commit
seq_pend_valid        1            A commit is pending, fields stable
seq_apply             1            One-clock pulse, commit takes effect now
seq_apply_lane        2            Commit lane j = T mod 4
====================  ===========  ============================================

For a commit at T, ``seq_apply`` is registered high at E(floor(T / 4) +
HCE_LAT_APPLY). ``seq_pend_fields``, ``seq_pend_mask`` and ``seq_pend_valid``
are stable from at least 8 clocks before that edge until the edge after it, so
the tap controller can precompute from them. A group completes with the
apply compare at E(m + 1), so its playback state changes and its events are
registered at E(m + 2), together with the apply pulse.

The scenario RAM is two hce_ram_1r1w instances of 128 records of 512 bits,
one per bank. A host write of one word reads its record in the decision
clock, merges the word in the next clock and stores the record at E(k + 4).
Two writes to one record in consecutive clocks meet at an edge where the
read result is undefined, so the second merges onto the record kept from the
first. The host writes only banks it owns and the fetch reads only banks the
sequencer owns, so the two never share a read port. A host read waits for a
clock in which the fetch leaves its bank alone. The fetch reads at most 12
records in a row, so the read keeps the 32-clock bound, which the register
checker asserts.
The fetch reads the last record of a group first, so the group time is known
after one read, and a group of n records is staged max(n + 2, 9) clocks
after its fetch starts. The LAST_GROUP flags of all 256 records are flops,
updated by every accepted CONTROL word write at its decision, so arming
checks the last record without a RAM read.

hce_tap_ctrl
------------

hce_tap_ctrl has the parameter ``OUTPUTS`` (1 in the Duplex build, where both
directions share one set, and 2 in the Array build). For output clock m it
processes the commit pulse at E(m + 2) and registers its outputs as listed in
the following table.

===========  ======================  ==============  ============
Signal       Element                 Registered at   Consumer
===========  ======================  ==============  ============
tc_row       12 x 14                 E(m + 6)        delay memory
tc_sel       12 x 4 x 1              E(m + 11)       Farrow bank
tc_offset    OUTPUTS x 12 x 4 x 6    E(m + 11)       Farrow bank
tc_mu        OUTPUTS x 12 x 4 x 16   E(m + 11)       Farrow bank
tc_coef      OUTPUTS x 12 x 4 x 36   E(m + 31)       combiner
tc_clamp_ev  12                      any             registers
===========  ======================  ==============  ============

``tc_row`` is the absolute index, modulo 2^14, of the first of 8 rows (64
samples, sample ``8 * row + p`` at block position p). The block of clock m
covers every window of clock m that uses the tap set in effect at the end of
clock m, and every window of clock m + 1 under that set, for every output.
``tc_sel`` chooses for each lane the block of clock m (0) or of clock m - 1
(1). The lanes before a commit lane take the previous block. ``tc_offset`` is
the block position of the oldest window sample ``w(W - 1)``, so ``w(i)`` sits
at position ``offset + W - 1 - i``. ``tc_coef`` is the 18-bit cI in the low
half and cQ in the high half.

The single-cycle loops are the delay accumulator, the NCO and the gain ramp.
The commit clock may use values precomputed while the commit is pending, and
the result must equal the interface specification in every case, including a
commit that loads a delay at a clamp bound.

hce_delay_mem
-------------

hce_delay_mem captures the ADC word (48-bit I and Q ports) at E(m) and writes
it into its history. A row request registered at E(m' + 6) addresses a block
whose used samples lie between ``4m' - 8216`` and ``4m' + 14`` (the window
reaches ``H = W/2 - 1 <= 7`` samples past the newest lane of clock m' + 1).
Block positions newer than ``4m' + 14`` are never used and may hold any
value. HCE_LAT_MEM clocks later the unit returns the 64-sample block (``mem_block``, 12 x 1536 bits) and the
block of the previous request of that tap (``mem_block_prev``). Each sample is
24 bits with I in [11:0] and Q in [23:12]. Samples older than the first
written since reset read as zero. A row is read from the head buffer while it
is being written to a macro, because the macro's read-during-write result is
undefined.

Each of the 12 replicas holds 8 banks of 128 rows of 8 samples (192 bits, 3
fakeregfile_128x64 macros a bank), and the head buffer of flops holds the
newest rows for all replicas.

hce_farrow_bank
---------------

hce_farrow_bank serves one output. It takes ``mem_block``, ``mem_block_prev``,
``tc_sel``, ``tc_offset`` and ``tc_mu`` at E(m + 11), selects each window,
applies the subfilters and the Horner evaluation exactly as the interface
specification defines, and registers ``fb_y`` (12 x 4 x 36, 18-bit I low, Q
high) at E(m + 31). The window select is a 64-to-1 choice of position per
window sample.

hce_combiner
------------

hce_combiner serves one output. It takes ``fb_y`` and ``tc_coef`` at
E(m + 31) and the noise samples ``noise_i`` and ``noise_q`` (4 x 24 bits) at
E(m + 35), and registers the DAC word at E(m + 41). An attenuation or format
value first sampled from hce_regs at E(k + 3) applies to the DAC word launched
at E(k + 8). It owns the saturation counters, cleared by ``regs_sat_clear``,
and pulses ``comb_sat_ev`` on any saturation. It holds its outputs at zero
until E(HCE_LATENCY) with a reset counter.

hce_noise
---------

hce_noise serves one output (parameter ``OUTPUT_INDEX``). It takes
``regs_noise_level``, ``regs_noise_reseed`` and ``regs_seed`` from hce_regs
and registers ``noise_i`` and ``noise_q`` (lane k at ``[24k +: 24]``) for
output clock m at E(m + 35). Each lane of the LCG is a ring of 4 registers
that leaps 32 values a clock, and each lane of the MRG a ring of 8 registers
that computes a block of 8 values from the block 8 clocks earlier, so no loop
holds more than one constant multiply and a short add tree. A restart fills
the rings from the seed through two serial step engines, which is why a
reseed takes effect about 495 clocks after it is written.

hce_ram_1r1w
------------

hce_ram_1r1w has parameters DEPTH and WIDTH. A write with ``wr_en`` at an
edge stores ``wr_data``. A read with ``rd_en`` at an edge presents the word on
``rd_data`` after that edge, held until the next read. Reading and writing one
address at one edge gives an undefined word. Arrays of more than 4,096 bits
are built from fakeregfile_128x64 tiles (128 words of 64 bits), which needs
DEPTH a multiple of 128 and WIDTH a multiple of 64, and smaller ones from
flops.
