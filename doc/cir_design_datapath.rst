==============================================
Hernani-CE CIR Accumulator: Datapath Units
==============================================

.. sectnum::

Design
======

The datapath of the CIR accumulator is three units. hce_cir_accum registers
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

Timing and size
===============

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

Assertions
==========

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

Verification
============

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
