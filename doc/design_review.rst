=============================================
Hernani-CE Channel Emulator: Design Review
=============================================

.. sectnum::

Findings
========

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. A second set of cases (C1 to C7)
was raised later from the plan and the requirements, and a third (H1 to H6)
from the revised host path, whose writes pass a pipeline of D clocks. Each
finding that held is listed below with the fix that the specification and the
RTL carry, and the test or run that covers it. A name in the last column is a top-level test
of ``make test-top`` unless it is marked as a unit testbench or a make
target.

The findings are listed in the following table.

==  ============================================  ========  =========================================  ====================================
ID  Failing case                                  Severity  Fix                                        Covered by
==  ============================================  ========  =========================================  ====================================
R1  A commit in lane 1, 2 or 3 that moves a       high      A 64-sample block read per tap and clock   delay_jump, random, unit tap_ctrl,
    delay far needs two windows in one clock                covering this and the next clock, and a    array offset_commit
                                                            previous-block register for the lanes
                                                            before the commit lane
R2  A rate-only or frequency-only commit had no   high      Base rule: lane j takes the loaded or the  partial, unit tap_ctrl
    defined value for its own lane                          old lane-j value, later lanes advance by
                                                            the new rate
R3  Host and sequencer shared the staging set     high      The sequencer owns staging and pending     play_ownership, unit seq, make
                                                            from arming to the end of playback, and    formal
                                                            starting clears staging
R4  The 13.40 accumulator wrapped through the     high      Saturation inside the loop at both         clamp, unit tap_ctrl
    clamp bounds                                            bounds, per-lane sums clamped
R5  An 8,192-sample ring could not hold an        high      8,192 samples in macros plus a flop head   max_delay (both builds), unit
    8,192-sample response                                   buffer, the whole range readable           delay_mem
R6  Underrun and lateness depended on the fetch   high      Rules stated in sample times only          commit_late, play_late, unit seq
    timing
R7  Noise power missed 0.1 dB below 1.9 LSB rms   low       Smallest nonzero level 3 LSB rms, lower    registers (refusal), noise_power,
    and, at 2.0, left less margin than the                  writes refused. The rounding then adds     make noise-stats
    scatter of a 2^20-sample estimate                       0.040 dB
R8  Playback cannot be sustained at the burst     low       Sustained rate stated as the refill        play_swaps, play_swaps_fast,
    spacing                                                 bound, S_MIN bounds bursts only, with the  play_underrun
                                                            host path pipelined to one write a clock
C1  A group after a late group passes the         high      A lateness limit that grows by S_MIN on a  play_late, unit seq
    lateness test although its time has gone                late group
C2  Playback never ends when the last group of a  high      A late group completes at its limit and    play_late, play_underrun, unit seq
    bank or of the scenario is late                         runs the end-of-bank checks
C3  A commit loading a delay near a bound wraps   high      Saturation in the commit clock decided     clamp, unit tap_ctrl
    the accumulator                                         from the new base and step, precomputed
                                                            while the commit is pending
C4  Playback can start while a host commit        high      Start or arm refused with BUSY while a     play_ownership, unit seq
    occupies the pending set                                host commit is pending
C5  An 8-tap Farrow filter misses -50 dB at the   high      Designed for the peak error over every     make accuracy (tones at +-0.3 fs and
    band edge                                               in-band tone and fraction, W = 10, M = 4   0.295 fs)
C6  A pending commit or armed playback can be     medium    Cancel of a host commit and stop of        busy_cancel, play_stop, unit seq
    left only by reset                                      playback, both bounded by the commit lead
C7  A late group whose own time lies inside a     low       A stop judges a late group by its limit,   stop_late, array stop_late, make
    stop's lead but whose limit does not had no             where it completes, so that group is       model-selftest
    defined LATE outcome                                    dropped and sets no LATE
H1  Arming read LAST_GROUP from the RAM before    high      One LAST_GROUP flag per record in flops,   arm_last_group, host_stress
    the pipeline wrote the CONTROL word accepted            set by every accepted CONTROL write at
    one clock earlier, so a valid bank was                  its decision stage, and arming decided
    refused or a bad one armed                              from it
H2  A refill at one record per 16 clocks left no  high      Rate stated as 128 records per 2,048 + 1   play_swaps, play_swaps_fast
    room for the arm write, the host's reaction             + D + COMMIT_LEAD / 4 + h clocks, tested
    and the commit lead, so every host underran             with h = 100 (2,168 clocks)
H3  A cancel decided at acceptance but performed  high      Cancel and stop keep the lead rule, and D  cancel_race
    later could lose to the hand-over of the                plus the hand-over lead fit in
    commit it cancelled                                     COMMIT_LEAD / 4 clocks
H4  Without a read queue and credit a held        medium    In-order R queue of 8 with registered      read_queue, host_stress, array
    RREADY lost responses, and a RAM read could             credit. Scenario RAM reads are served one  read_queue, array host_stress
    pass an earlier write to the same word                  at a time, with AWREADY, WREADY and
                                                            ARREADY low from the AR handshake until
                                                            the data is ready (at most 32 clocks).
                                                            The specification states this as the
                                                            behaviour, with no RAM read throughput,
                                                            because refill uses writes only
H5  A handshake completed into skid registers     medium    Ready from registered credit, so the       bready_commit, host_stress
    made acceptance an internal clock, so a                 handshake clock is the acceptance clock
    commit near the lead turned late with the
    queue depth
H6  A W1C clear performed D clocks after its      low       A clear accepted at k clears the events    clear_window
    acceptance erased events raised in between              of output clocks up to k only
==  ============================================  ========  =========================================  ====================================

CIR accumulator
===============

The plan of the CIR accumulator was reviewed in the same way, by a reviewer
who had only the requirements and the plan. The findings are listed in the
following table. A name in the last column is a top-level test of
``make test-cir`` unless it is marked as a unit testbench or a make target.

===  ============================================  ========  =========================================  ====================================
ID   Failing case                                  Severity  Fix                                        Covered by
===  ============================================  ========  =========================================  ====================================
CA1  A start was judged on range flags and a       high      A start decides BUSY, CONFIG and LATE and  config_before_start, start_busy,
     START_TIME that did not yet hold the writes             takes its snapshot from the state that     late_start, random_mix
     of the clocks just before it, so an invalid             every earlier accepted write leaves, and
     K was accepted, a past time armed and two               a read sees every earlier write
     starts back to back both passed
CA2  A search window near a whole period started   medium    W limited to min(1,023, P / 2), an edge    search_limit, done_time, make
     on the peak's own tail, and the edge pass               pass of exactly floor((W + 4) / 4) + 1     cir-done-time, unit cir_detect
     length moved DONE with the data                         words, every pass and divider step run in
                                                             every run
CA3  An abort left the correlator's output tail    medium    Abort clears the valid bits of every       abort_phases, unit cir_corr
     running into the next run's CIR and scale               pipeline that writes a memory or feeds a
                                                             result
CA4  Two divider steps per clock did not fit the   low       One restoring step a clock, 16 clocks      make synth of hce_cir_top, unit
     clock                                                   inside the DONE bound                      cir_detect
===  ============================================  ========  =========================================  ====================================
