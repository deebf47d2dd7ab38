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
   AXI4-Lite --> hce_host (hce_regs <--> hce_seq, scenario RAM)

The units are listed in the following table.

===============  ===============================================================
Unit             Contents
===============  ===============================================================
hce_host         hce_regs and hce_seq with the host port between them, one
                 instance in each top and the layout unit of both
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
(12)                                                      registered
HCE_LAT_COMB (11)  interpolated samples registered        DAC word registered
HCE_LATENCY (34)   E(m)                                   DAC word of output
                                                          clock m, E(m + 34)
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
         E(k + 1), and the time differences are formed in 16-bit chunks.
k + 1    The chunks are joined into the time compares. Settings and
         timebase reads are taken.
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
output clock m arrive in clock m + 2 and need no delay. An event of clock k
that the clear of a write accepted at k removes is masked in clock k + 2 by
that write's clear, one slot ahead of the clear itself, so it never enters
STATUS and cannot raise ``irq``. The setting outputs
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

hce_seq holds the host port decision (``hce_seq_host``), the staging set, the
pending set and the scenario RAM. A write of clock k is decided in clock k + 2
and performed at E(k + 3), HCE_HOST_DEPTH. Its kind and playback request bits
are decoded in clock k + 1, because the decision reaches the whole staging set
through the staging clear. A cancel or a host commit from the two slots ahead
of a decision is not yet in the compare registers, so the decision uses the
margins the commit found at its own acceptance (T - 4j at least COMMIT_LEAD +
4 or + 8). A stop of running playback holds off command writes for
HCE_STOP_HOLD clocks, in which a kept group completes and a group still being
fetched drains.

A stop drops the group being fetched at once when the pending set holds a
group or when the completion floor of the fetched group lies outside the
stop's lead. The floor is the lateness limit, or the completion sample once
the fetch has found it. Otherwise the fetch finishes and the group is judged
in the pending set. The floor compare uses the floor of the stop's acceptance
clock, and the limit of a new playback is loaded three clocks after the
start's decision. A stop decided in the four clocks after a start would
therefore read the floor of the previous playback, so such a stop drops the
first group at once. That group completes no earlier than S0 + S_MIN, which
lies outside the lead of every stop accepted in the first 16 clocks after
the start. Without this rule a 12-record group, staged up to 14 clocks after
its fetch starts, could still be pending after the hold.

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
Two writes to one record in consecutive clocks meet at an edge where the read
result is undefined, so the second merges onto the record kept from the first.
Whether a write follows one to the same record is registered with the write,
because that select reaches all 512 bits of the merge. The host writes only
banks it owns and the fetch reads only banks the sequencer owns, so the two
never share a read port. A drain after a stop reads a bank that the stop has
already handed back, and the stop hold keeps host writes away until the drain
has ended. A host read waits for a clock in which the fetch leaves its bank
alone. The fetch reads at most 12 records in a row, so the read keeps the
32-clock bound, which the register checker asserts.
The fetch reads the last record of a group first, so the group time is known
after one read, and a group of n records is staged max(n + 2, 9) clocks
after its fetch starts. The LAST_GROUP flags of all 256 records are flops,
updated by every accepted CONTROL word write at its decision, so arming
checks the last record without a RAM read.

The group time T = S0 + offset and each new limit are summed in 16-bit chunks
for a carry in of zero and of one in one clock. In the next clock every chunk
takes the sum that its carry in selects, and the carries pass from chunk to
chunk through selects only, so no sum carries through more than one chunk in a
clock. The lateness compare of the fetch takes half the time width a clock.
The time compares of the host port and the playback control use 16-bit chunk
differences, joined by zero and one detects in the next clock. The chunk
functions are kept once in ``rtl/include/hce_time_chunk.vh``.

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
tc_sel       12 x 4 x 1              E(m + 10)       Farrow bank
tc_offset    OUTPUTS x 12 x 4 x 6    E(m + 11)       Farrow bank
tc_mu        OUTPUTS x 12 x 4 x 16   E(m + 11)       Farrow bank
tc_coef      OUTPUTS x 12 x 4 x 36   E(m + 23)       combiner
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

Each tap is one instance of hce_tap_accum (delay path), hce_tap_window
(block row and window offsets) and hce_tap_coef (coefficient path). The
modules of the delay and coefficient paths are listed in the following table.

====================  ==========================================================
Module                Contents
====================  ==========================================================
hce_tap_accum         accumulator A and the selects that close its loop, Array
                      offsets of the pending record
hce_tap_steps         rates R and R', multiples of R, and every step sum of the
                      accumulator as one named hce_tap_split_add
hce_tap_restart       D + d R' after a load and the bound plus d R' after a
                      restart, for d = 0 to 8
hce_tap_loop_sums     the 22 two-clock sums from A(m - 1) of the loop, the
                      clamp predictions and the ten lane sums
hce_tap_carry_pick    middle part and upper step for both low carries, picked
                      by the registered carry, for the loop sums and the old
                      lanes of the clock after a commit
hce_tap_lanes         lane sums at E(m + 3), lane delays at E(m + 4), integer
                      delay and fraction at E(m + 5)
hce_tap_split_add     two-clock add, low half first
hce_tap_coef          record queue, NCO, two gain ramps, and hce_tap_rotate for
                      every output and lane
hce_tap_nco           NCO steps, loads and lane phases
hce_tap_gain          gain ramp steps, ramp count, ramp flags and lane gains
hce_tap_split_loop    loop held as two halves with its load, and its ten lane
                      sums, for the NCO and both gain ramps
====================  ==========================================================

The single-cycle loops are the delay accumulator, the NCO and the gain ramp.
The commit clock may use values precomputed while the commit is pending, and
the result must equal the interface specification in every case, including a
commit that loads a delay at a clamp bound.

Commit handling
~~~~~~~~~~~~~~~

The commit pulse and lane reach every tap through a wide fan-out, so they only
select among finished sums. For the delay accumulator with state A (lane 0 of
clock m), old rate R and new rate R', lane k under commit lane j is A + k R
for k < j and A + j R + (k - j) R' from j onwards. No delay sum is formed in
one clock. Each is summed from A(m - 1) over two clocks. Clock m - 1 adds the
low 24 bits and, for both carries out of them, the next 12 bits, and it
decides for both carries whether the upper bits step up, step down or clamp.
Clock m only selects by the registered carry, among the upper bits of
A(m - 1) stepped by one either way in advance, so the loop has no adder in
the clock that closes it. Between commits
A(m) = A(m - 1) + 4 R, and a sum that clamps after two steps in one
direction clamps exactly where their total does.

The loop itself forms A(m + 1) from A(m - 1): A(m - 1) + 8 R without a
commit, A(m - 1) + V(j) with V(j) = (4 + j) R + (4 - j) R' at a commit, and
A(m - 1) + P(j) with P(j) = j R + (8 - j) R' in the clock after a commit,
whose sum starts from A(m) in the commit clock. The ten lane sums of clock m
are registered at E(m + 3) as A(m - 1) + 4 R plus their step, and the next
clock only selects among them. The old lanes of the clock after a commit are
summed from A(m - 2) with the sixteen steps V(j) + k R'. The lane delays drop
the low 24 bits, so only the carries of the sixteen low parts are registered.
In the next clock the commit lane chooses one carry and one step, whose next
12 bits are added for both carries, and the third clock selects by the
carry.

A commit that loads a delay D gives D + d R' instead, and one whose A + j R
clamps restarts from the bound that was hit, which gives the bound plus d R'.
Both are precomputed for d = 0 to 8, each sum over three clocks. A commit at
lane 0 also restarts when A(m) was itself clamped, because V(0) assumes that
A(m) = A(m - 1) + 4 R. Whether A(m) and A(m) + j R clamp is predicted from
A(m - 2) + (8 + j) R, summed like the loop, which needs the two clocks before
a commit to run on the same rate. This holds because commits are at least
COMMIT_LEAD / 4 = 16 clocks apart. Lane 0 of an old set never sets its clamp
flag, and where A(m) was clamped the flag of every other old lane is set, as
the interface specification requires.

The record fields that these sums use are captured while ``seq_pend_valid``
is high, and all values derived from them settle in seven clocks, within the
eight clocks for which the sequencer holds the record stable. Every sum of
steps takes two clocks, the low half and its carry first, and none is more
than two sums deep. HCE_LAT_APPLY therefore stays at 2.

The NCO and the two gain ramps use the same scheme for their lanes, on their
delayed copy of the record. Lane k of the NCO is P + j F + (k - j) F', or
P' + d F' after a phase load. Lane k of a gain ramp is L + j S + (k - j) S'
when the old ramp is still running at lane j, and T + d S' from the old
target T when it has ended. Only the top 16 bits of a lane sum are
registered. The delayed commit is known a clock ahead inside the unit, so
these two loops register the step or the load value of the next clock in
advance and hold one sum and one choice.

The phase P and the gain level L are each held as two 16-bit halves. The low
half adds the low half of the step, and the high half adds the high half of
the step and the low carry a clock later, so neither loop holds a 32-bit
carry chain. The lane sums follow the same split. The carries of their low
halves are registered with the high halves of their steps, and the high
halves are added a clock later from the high half of the loop. The lane
selects and ramp flags are delayed by one clock to meet them.

Pipeline
~~~~~~~~

The delay path is registered as listed in the following table.

==========  ====================================================================
Edge        Registered
==========  ====================================================================
E(m + 1)    low carries of the old lanes after a commit, from A(m - 1)
E(m + 2)    ``seq_apply`` and ``seq_apply_lane``, in hce_seq, low parts of the
            loop and lane sums from A(m - 1) with their middle parts and
            upper step flags for both carries, the old lane carries and
            middle parts chosen by the previous commit lane
E(m + 3)    accumulator, predicted clamp flags, the ten lane sums, commit lane
            and load selects, Array offsets of each lane
E(m + 4)    lane delays and lane clamp flags
E(m + 5)    integer delay and fraction of each output, with the Array offset,
            the integer part summed for both carries of the fraction, and in
            the Array build a flag per lane for the output with the larger
            offset
E(m + 6)    ``tc_row`` from the first lane of the new set, in the output with
            the larger offset, both starts formed beside the flag select
E(m + 7)    window offsets, modulo 64
E(m + 10)   ``tc_sel``, through a delay line
E(m + 11)   ``tc_offset`` and ``tc_mu``, through delay lines
==========  ====================================================================

Both outputs of the Array build add their offsets to the same lane delay, so
the output with the larger offset never has the smaller integer delay. Where
the integer delays are equal both starts are equal, and the offset flag
therefore gives the row of the output with the larger delay.

The NCO and gain loops run LATE = HCE_LAT_ROW + HCE_LAT_MEM + HCE_LAT_FARROW -
8 - (HCE_LAT_APPLY + 1) clocks behind the commit pulse, 12 with the present
budget, from a two-entry queue of captured records. The coefficient path is
registered as listed in the following table, whose edges hold for
HCE_LAT_FARROW = 20 and move with it.

==========  ====================================================================
Edge        Registered
==========  ====================================================================
E(m + 22)   delayed commit pulse and lane, head of the record queue, next loop
            steps
E(m + 23)   low halves of the NCO and gain loops, low carries and high step
            halves of their lane sums, lane selects, ramp flags
E(m + 24)   high halves of the loops and lane sums, enable and Array phase
            offset of each lane
E(m + 25)   lane phases and gains
E(m + 26)   quadrant and folded table index of the angle rounded to 12 bits
E(m + 27)   sine and cosine magnitudes and signs, gI + gQ
E(m + 28)   product operands, with the quadrant signs on the gains
E(m + 29)   real and imaginary parts, each as a sum and a carry vector
E(m + 30)   bit 16 of each part and the carry out of it, high bits held
E(m + 31)   ``tc_coef``, rounded
==========  ====================================================================

The coefficient is formed from three products, cI = k1 - k3 and
cQ = k1 + k2 with k1 = C (gI + gQ), k2 = gI (S - C) and k3 = gQ (S + C), so
that every sine, cosine and gain operand feeds a single product. S - C and
S + C are the sum or the difference of the table magnitudes, and the
quadrant signs are put on the gains, with the sign of k3 as well, so that no
product needs a negation after it. The sums are exact, so the result equals
cI and cQ as the interface specification defines them.

No stage holds a multiply and its final add. The 19 partial products of each
product, one for each magnitude bit, are biased to be positive and reduced
with a constant to a sum and a carry vector, and k1 is added to k2 and to
k3 in the same clock, all modulo 2^34 and without a carry chain. k1 carries
the rounding half of both parts. The low 17 bits of each part are added in
the next clock, which keeps bit 16 and the carry out of it, and the high
bits are added with that carry in the clock after.

Elaboration fails unless 8 <= LATE <= 30. The record copy and its
precompute need 8 clocks before the delayed commit, and the queue must drain
before a third commit, which comes no sooner than 32 clocks after the first.
HCE_LAT_FARROW can therefore lie between 8 and 30 clocks. The unit testbench
passes with HCE_LAT_FARROW set to 8, 18 and 30 (``make unit-tap_ctrl``).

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

hce_farrow_bank has the parameter ``INPUTS``. Each input is one delay
memory, and all inputs share ``tc_sel``, ``tc_offset`` and ``tc_mu``. The
Duplex build has one bank with two inputs, because both directions use one
tap set, and the Array build has one bank of one input for each output,
because the outputs have their own offsets and fractions. Input i takes its
blocks at ``[i * 12 * 1536 +: 12 * 1536]`` of ``mem_block`` and
``mem_block_prev`` and drives ``fb_y`` at ``[i * 48 * 36 +: 48 * 36]``.

The bank takes ``tc_sel`` at E(m + 10) and its other inputs at E(m + 11),
selects each window, applies the subfilters and the Horner evaluation exactly
as the interface specification defines, and registers ``fb_y`` (12 x 4 x 36,
18-bit I low, Q high) at E(m + 23). The window select is a 64-to-1 choice of
position per window sample. Each lane holds one centered fraction chain for
all its inputs.

Each input of a lane registers its own copy of the lane's ``tc_sel`` bit at
E(m + 11), beside the 1536 block muxes that it drives. A single register
would otherwise drive the muxes of every input from the tap controller. The
copies carry the ``keep`` attribute, because synthesis joins equal registers
and would undo them. The fraction copies of the second input, described
below, carry it too.

The stages of a lane are listed in the following table.

======  ===========================================================
Stage   Work
======  ===========================================================
1       block select, coarse window shift by ``offset[5:2]``
2       fine shift by ``offset[1:0]``, pair sums and differences
3       coefficient digit terms of each order reduced to two
        carry-save rows
4       row sum, rounding to b(m)
5, 6    Horner step m = 3: partial products of h and u reduced to
        two carry-save rows, then their sum with b(3)
7, 8    Horner step m = 2
9, 10   Horner step m = 1
11, 12  Horner step m = 0, ``fb_y`` registered
======  ===========================================================

Each coefficient is taken in canonical signed digits, which are found from
the table during elaboration. A nonzero digit adds the pair value shifted to
the digit, with its sign bit inverted so that the term needs no sign
extension, and a digit of -1 adds the complement instead. The offsets that
this leaves and the rounding constant form one constant term. An order has
16 to 28 terms, and stage 3 reduces them in carry-save form (hce_csa,
modulo 2^30) to two 30-bit rows. Stage 4 holds the only carry-propagate add
of the subfilter.

Each product h * u is taken as 16 partial products, h * u[j] shifted by j,
the one of u[15] with weight -2^15. Their sign offsets and the rounding
constant 2^15 form one more row. The first clock of a step reduces the 17
rows to two in carry-save form modulo 2^34. The second clock adds b(m) at
bit 16 with one carry-save level, adds the two rows and registers bits 33 to
16 as the new h. No clock holds both a multiply and its carry-propagate add.
In a bank of two inputs the second input takes its own copy of the fraction
at each step. The lane has no padding: HCE_LAT_FARROW must equal its 12
stages, and elaboration fails otherwise.

The two-input lane (hce_pnr_farrow_lane) was synthesized alone at the ASAP7
slow corner with
``make synth SYNTH_TOP=hce_pnr_farrow_lane SYNTH_F=dv/unit/farrow_bank/rtl.f
SYNTH_SDC=syn/hce_unit.sdc SYNTH_UNITS=""``. It meets the 2,222 ps clock
without relaxing it, and its worst path is the stage 4 row sum. Both select
copies and all 64 bits of the fraction copies are in the netlist, and every
path from a select copy to the stage 1 window registers has at least 941 ps
of slack. The results are listed in the following table.

=====================================  ===========
Figure                                 Value
=====================================  ===========
Worst slack, timing report             +393 ps
Worst slack, layout estimate           +345 ps
Worst slack, Horner steps              +698 ps
Worst slack, border input              +941 ps
Cells                                  36,053
Registers                              4,926
Area                                   5,279 um2
=====================================  ===========

hce_combiner
------------

hce_combiner serves one output. It takes ``fb_y`` and ``tc_coef`` at
E(m + 23) and the noise samples ``noise_i`` and ``noise_q`` (4 x 24 bits) at
E(m + 29), and registers the DAC word at E(m + 34). An attenuation or format
value first sampled from hce_regs at E(k + 3) applies to the DAC word launched
at E(k + 8). It owns the saturation counters, cleared by ``regs_sat_clear``,
and pulses ``comb_sat_ev`` on any saturation. The counts leave the unit from
their own output registers, one clock behind the counters. It holds its
outputs at zero until E(HCE_LATENCY) with a reset counter.

No stage holds both a multiply and an add, and no add is wider than 29 bits.
A coefficient product is formed as 18 partial product rows, one for each
sample bit, each holding the coefficient with its sign bit complemented. The
row of the sample sign bit and every row of cQ yQ are complemented whole, so
that the rows are non-negative, and the constants this leaves add up to
-(2^18 - 1)^2 for the real part and one more for the imaginary part. The 36
rows of each part are reduced in carry-save form to 6 vectors in stage 2, and
with the constant to a pair modulo 2^40 in stage 3. The 24 vectors of a lane
and component are reduced to 2 in stage 4, which is exact because every tap
product lies within +-2^35. The attenuation is formed the same way, as 16
rows of the sum and a constant, and the 6 vectors left are reduced with the
noise term. The carry-save levels are those of the noise source (hce_csa).
Each of the eight scale units samples its own copy of ATT.

The stages are listed in the following table.

======  ===========================================================
Stage   Work
======  ===========================================================
1       ``fb_y`` and ``tc_coef`` registered at the unit border
2       partial product rows of the real and imaginary parts,
        carry-save reduction of 36 rows to 6
3       carry-save reduction with the constant to a pair
4       carry-save reduction of 24 vectors to 2
5       add of sum bits 19 to 0
6       add of sum bits 39 to 20 with the low carry, beside which
        ATT and OUT_CTRL are sampled
7       attenuation as 16 rows and a constant, carry-save reduction
        to 6, beside which the noise is taken with the rounding
        constant
8       carry-save reduction of the 6 vectors and the noise term to
        2, carry out of the 29 dropped bits
9       add of value bits 13 to 0 with that carry
10      add of value bits 27 to 14 with the low carry
11      saturation, format, DAC word and saturation flags
======  ===========================================================

The unit synthesized alone at the ASAP7 slow corner (``make synth`` with
``SYNTH_TOP=hce_combiner``, ``SYNTH_UNITS=""``, ``SYNTH_THREADS=2`` and
``syn/hce_unit.sdc``) meets the 2,222 ps clock in the timing report and by the
layout estimate, without relaxing it. The worst internal path is the
saturation counter increment, the worst datapath path the stage 6 add, and
the worst path from a port the noise into stage 7. The results are listed in
the following table.

=====================================  ===========
Figure                                 Value
=====================================  ===========
Worst slack, timing report             +415 ps
Worst slack, stage 6 add               +533 ps
Worst slack, from or to a port         +1,163 ps
Worst slack, layout estimate           +515 ps
Cells                                  216,554
Registers                              28,044
Area                                   31,433 um2
=====================================  ===========

hce_noise
---------

hce_noise serves one output (parameter ``OUTPUT_INDEX``). It takes
``regs_noise_level``, ``regs_noise_reseed`` and ``regs_seed`` from hce_regs
and registers ``noise_i`` and ``noise_q`` (lane k at ``[24k +: 24]``) for
output clock m at E(m + 29). Each lane of the LCG is a ring of 4 registers
that leaps 32 values a clock, and each lane of the MRG a ring of 8 registers
that computes a block of 8 values from the block 8 clocks earlier. A restart
fills the rings from the seed through two serial step engines, which is why a
reseed takes effect about 495 clocks after it is written.

No stage holds a whole multiply. A constant product in a ring is formed as the
sum of shifted copies of the state, one for each non-zero digit of the
multiplier in non-adjacent form (21 for the LCG leap, and 51 to 57 for the
five coefficients of an MRG lane). Modulo 2^31 - 1 a shift is a rotation and a
digit of -1 a complement, so the MRG terms are reduced in carry-save form with
the carry out of bit 30 wrapped to bit 0, and only the last pair is added.
Modulo 2^64 the carry out of bit 63 is dropped and each complemented term is
corrected by a constant. The transform forms r tt as C1 tt + h tt, which
equals the specification's (C1 + h) tt exactly, so C1 tt is taken beside C2 tt
and the add of C1 and h is never made. The products C2 tt, C1 tt and h tt are
formed by hce_noise_product as one row for each bit of tt, with the sign bit
of the other factor complemented, and a constant row, reduced in carry-save
form. Each product is added a stage after its rows. h tt is kept as a pair
modulo 2^40 and reduced with C0 2^14 + C1 tt before the last add. Each MRG
lane keeps its own copy of the five history values and each scale lane its own
copy of the level.

The leading-zero search of U (Z without its sign bit, with a one appended) is
split between the first two transform stages. Stage 1 flags each non-zero byte
and counts the zeros inside each byte. The two top bytes depend on the carry
select of the upper half of Z, so they are searched for both upper halves.
Stage 2 uses the registered carry to choose the upper half and the flags and
counts of the two top bytes, then picks the first non-zero byte. A 25-bit
window of U that starts below that byte is shifted by the count inside the
byte, which leaves the segment and position bits at its top. The carry
therefore passes one 2:1 select, the byte pick and the window shift, rather
than the whole search.

The stages of one lane are listed in the following table. The step engines
of the restart use the same step modules.

===========  =====  ============================================================
Module       Stage  Contents
===========  =====  ============================================================
MRG step     1      copy of the five history values
             2      rotated terms, carry-save reduction to 6 vectors
             3      carry-save reduction to 2 vectors
             4      add of bits 15 to 0
             5      add of bits 30 to 16 with the low carry
             6      end-around carry into bits 15 to 0, test for the modulus
             7      end-around carry into bits 30 to 16, canonical residue
             8      ring value or loaded value
LCG step     1      shifted terms and constant, carry-save reduction to 2
             2      add of bits 21 to 0
             3      add of bits 42 to 22
             4      add of bits 63 to 43, ring value or loaded value
Transform    1      Z = X + Y 2^32, low half and both upper halves, byte
                    flags and leading zeros inside each byte of U
             2      upper half chosen, first non-zero byte, leading zeros of
                    U, bits below the leading one
             3      table entry
             4      rows of C2 tt and C1 tt, carry-save reduction to 6
             5      carry-save reduction to 2
             6      h and C1 tt
             7      rows of h tt reduced to 2, C0 2^14 + C1 tt from bit 14 up
             8      carry-save sum of h tt and C0 2^14 + C1 tt, carry out of
                    the bits below 2^14
             9      y and G
Scale        0      copy of NOISE_LEVEL
             1      G M as 16 rows, carry-save reduction to 2
             2      add of bits 17 to 0
             3      add of bits 35 to 18 with the low carry, 15 - E
             4      shift by 19 - E in four steps, saturation test
             5      rounding, sign, saturation and start mask
===========  =====  ============================================================

The MRG and LCG loops are exactly 8 and 4 stages deep, because the leap
constants of ``rtl/include/hce_noise_table.vh`` are made for those depths.
A level sampled into the scale at E(x) applies to the noise registered at
E(x + 5). NOISE_LEVEL passes one shared register in hce_noise before the
lane copies. This matches the ninth transform stage, so that a level write
still reaches the DAC words given by the interface specification.

The shift of the scale is a fixed shift by 4 followed by four steps of 1, 2,
4 and 8 bits, each selected by one bit of 15 - E registered in stage 3. Each
of these bits drives 32 selects, so E needs no decoder.

The unit synthesized alone at the ASAP7 slow corner (``make synth`` with
``SYNTH_TOP=hce_noise``, ``SYNTH_F`` a flat list of the unit's sources,
``SYNTH_UNITS=""``, ``SYNTH_THREADS=2`` and ``syn/hce_unit.sdc``) meets the
2,222 ps clock in the timing report and by the layout estimate, without
relaxing it. The worst internal path is the add of C1 tt in transform stage 6,
which synthesis builds as a ripple chain of 48 cells. Transform stage 2 is no
longer among the worst paths. The worst path from a port is the reseed input
into the restart engine. The results are listed in the following table.

=====================================  ===========
Figure                                 Value
=====================================  ===========
Worst slack, timing report             +276 ps
Worst slack, transform stage 2         +701 ps
Worst slack, scale stage 4             +1,233 ps
Worst slack, from or to a port         +940 ps
Worst slack, layout estimate           +312 ps
Cells                                  110,242
Registers                              20,288
Area                                   16,573 um2
=====================================  ===========

The unit was laid out alone with ``make pnr-noise PNR_CORES=2``, which routes
it, signs it off at the WC and BC corners and checks the routed netlist for
equivalence with the RTL. The worst setup path at WC is the last add of the
restart engine's LCG step. The results are listed in the following table.

=====================================  ===================
Figure                                 Value
=====================================  ===================
Die                                    187 x 187 um
Cells                                  124,871
Worst setup slack, WC                  +382 ps
Worst hold slack, WC                   +46 ps
Worst setup slack, BC                  +1,315 ps
Worst hold slack, BC                   +4 ps
Reset recovery and removal, WC         +1,083 ps, +201 ps
Reset recovery and removal, BC         +1,499 ps, +97 ps
Routing violations                     0
Routed nets                            149,634 of 149,634
Equivalence with the RTL               equal
=====================================  ===================

hce_ram_1r1w
------------

hce_ram_1r1w has parameters DEPTH and WIDTH. A write with ``wr_en`` at an
edge stores ``wr_data``. A read with ``rd_en`` at an edge presents the word on
``rd_data`` after that edge, held until the next read. Reading and writing one
address at one edge gives an undefined word. Arrays of more than 4,096 bits
are built from fakeregfile_128x64 tiles (128 words of 64 bits), which needs
DEPTH a multiple of 128 and WIDTH a multiple of 64, and smaller ones from
flops.

hce_csa
-------

hce_csa reduces ``INPUTS`` vectors of ``WIDTH`` bits to ``OUTPUTS`` vectors
with the same sum, modulo 2^WIDTH or, with ``END_AROUND`` set, modulo
2^WIDTH - 1. It is pure logic and is used by the Farrow bank, the combiner,
the tap rotation and the noise source. Each level groups the vectors in
threes from the lowest index, replaces every group by its sum and carry
vectors and passes the one or two vectors left over, until no more than
``OUTPUTS`` are left. The carry out of the top bit is dropped, or wrapped to
bit 0 modulo 2^WIDTH - 1.

Each level is an instance of its own that instantiates the next, so every
level drives a vector of its own. An earlier form kept all levels in one
vector, and the simulator's dataflow pass took minutes on a unit to break the
false cycles between its bits.
