=================================================
Hernani-CE CIR Accumulator: Detector and Stamp
=================================================

.. sectnum::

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

Abort
=====

``flush`` clears the read sequence and the valid bits of the tag pipeline
and of the finish sequence in the next clock, and stops the stamp's step
counter. No read leaves after the clock of ``flush``, and neither unit loads
its results again before its next start, so the outputs keep the values of
the last run that reached c3 or c4.

Checkers
========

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

Verification
============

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

Synthesis
=========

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
