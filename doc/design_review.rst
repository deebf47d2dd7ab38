=============================================
Hernani-CE Channel Emulator: Design Review
=============================================

.. sectnum::

Findings
========

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. A second set of cases was raised
later from the plan and the requirements. Each finding that held is listed
below with the fix that the specification and the RTL now carry, and the test
or run that covers it. A test named here is a top-level test of
``make test`` unless it is marked as a unit test or a make target.

The findings are listed in the following table.

====  =========================================  ========  ======================================  =================================
ID    Failing case                               Severity  Fix                                     Covered by
====  =========================================  ========  ======================================  =================================
R1    A commit in lane 1, 2 or 3 that moves a    high      64-sample block read per tap and clock  commit_jump, random_commits,
      delay far needs two windows in one clock           covering this and the next clock, and   unit tap_ctrl
                                                         a previous-block register for the
                                                         lanes before the commit lane
R2    A rate-only or frequency-only commit had   high      Base rule: lane j takes the loaded or   commit_rate_only, unit tap_ctrl
      no defined value for its own lane                  the old lane-j value, later lanes
                                                         advance by the new rate
R3    Host and sequencer shared the staging set  high      The sequencer owns staging and pending  not built yet (playback); rule in
                                                         from arming to the end of playback      the specification, section 8
R4    The 13.40 accumulator wrapped through the  high      Saturation inside the loop at both      clamp_bounds, unit tap_ctrl
      clamp bounds                                       bounds, per-lane sums clamped
R5    An 8,192-sample ring could not hold an     high      8,192 samples in macros plus a flop     max_delay, unit delay_mem
      8,192-sample response                              head buffer, full range readable
R6    Underrun and lateness depended on fetch    high      Rules stated in sample times only       commit_lead (host part); playback
      timing                                                                                     not built yet
R7    Noise power missed 0.1 dB below 1.9 LSB    low       Smallest nonzero level 2 LSB rms,       register refusal in reg_access;
      rms                                                lower writes refused                    noise not built yet
R8    Playback cannot be sustained at the burst  low       Sustained rate stated as refill bound,  not built yet (playback)
      spacing                                            S_MIN bounds bursts only
C1    A group after a late group passes the      high      Lateness limit that grows by S_MIN on   not built yet; rule in the
      lateness test though its time has gone             a late group                            specification, section 8.3
C2    Playback never ends if the last group of   high      A late group completes at its limit     not built yet; rule in the
      a bank or scenario is late                         and runs the end-of-bank checks         specification, section 8.4
C3    A commit loading a delay near a bound      high      Saturation in the commit clock decided  clamp_bounds, unit tap_ctrl
      wraps the accumulator                              from the new base and step
C4    Playback can start while a host commit     high      Start or arm refused with BUSY while a  not built yet; rule in the
      occupies the pending set                           host commit is pending                  specification, section 8.2
C5    An 8-tap Farrow filter misses -50 dB at    high      Designed for the peak error over every  make accuracy, band-edge tones
      the band edge                                      in-band tone and fraction (W = 10,
                                                         M = 4)
C6    A pending commit or armed playback can be  medium    Cancel for host commits, stop for       commit_cancel; stop not built yet
      left only by reset                                 playback, both bounded by the lead
====  =========================================  ========  ======================================  =================================
