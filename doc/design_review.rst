=====================================
Beroun-BNN Design Review Record
=====================================

.. sectnum::

Scope
=====

The plan was reviewed twice before unit design, by reviewers who had only the
requirements and the plan. Each finding below was shown with a concrete failing case.
The table gives the case, its severity, the fix that is now part of the Interface
Specification, and the test or run that covers it. A covering test marked "not built"
names a part of the design that does not exist yet; the rule is in the specification
and the case is in the test plan.

First review
============

The first review worked through ordinary operation, limits and mode changes, and the
budgets.

.. table:: First review findings

   ==== ============================================================== ======== ================================================================ ==========================================
   ID   Failing case                                                   Severity Fix                                                              Covered by
   ==== ============================================================== ======== ================================================================ ==========================================
   R1   A trigger stamped just before a boundary is created after it;  high     Half p closes only after a guard of 4,112 ticks, with no slot,   TBD
        the half closes early and the late fate lands in a cleared              tracker or pending count of p, and created triggers equal
        half, and the bank is released while still read.                       retired fates. The close releases the bank.
   R2   Three hits of one proton in one tick open three events.        high     Triggers of one tick that join no open event open one event;     TBD
                                                                                a slot opened at tick t is bypassed into the match at t+1.
   R3   Per-tick table reads starve configuration writes and scrub.    high     Tables read every tick have a read port of their own and a      TBD
                                                                                second port for writes and scrub.
   R4   A header built from the bank at readout names an image         medium   Source and version are copied into the period's triplicated     TBD
        loaded after the period ended.                                          record at the boundary; the header uses the copy.
   R5   Nothing clears a half, and a clear outside the counter         medium   Readout is a read-and-clear through the counter pipeline; a      TBD
        pipeline races the scrub write-back.                                    half is free when its last clear retires.
   R6   A bank whose flash copy is gone reads a bad word; the          high     Events of a bank marked bad end as reload pause without a pass. TBD
        classifier pauses for good and histograms stop.
   R7   A latch-up inside a mask window is taken as the new baseline.  high     The reference through mask and settle is the held baseline plus TBD
                                                                                the expected steps; re-acquisition is accepted only within the
                                                                                tolerance.
   R8   A reset during a sector erase makes both images read bad.      medium   Every flash read sequence polls the status until the part is    TBD
                                                                                idle, with a time-out.
   R9   With all slots held, one proton counts three dead-time fates   high     One overflow tracker applies the rule table to slotless         TBD
        and a lone anticoincidence hit counts one.                              triggers and adds one dead-time count per classify or veto.
   R10  Rows never written decode as uncorrectable and start reloads   high     Every ECC memory writes the zero codeword to every word after   TBD
        that can never clear them.                                              reset, before scrub or event processing.
   R11  A second stage overwrites a staged bank just before the        high     Starting a stage clears the pending swap; only a fully good     TBD
        boundary, which then activates a mixed image.                           stage sets it; the flag is triplicated with bank and parity.
   R12  Threshold bits carried no check bits.                          high     Each network row is four (137,128) codewords and one (72,64)    TBD
                                                                                codeword, 620 bits in ten 64-bit macros.
   R13  The three-trip window compared 32-bit ticks modulo 2^32 and    medium   Intervals of a second or more are counted in second ticks by    TBD
        windows over 33.5 s could not be set.                                   saturating counters.
   ==== ============================================================== ======== ================================================================ ==========================================

Second review
=============

The second review read the plan against the requirements again and found the cases
below.

.. table:: Second review findings

   ==== ============================================================== ======== ================================================================ ==========================================
   ID   Failing case                                                   Severity Fix                                                              Covered by
   ==== ============================================================== ======== ================================================================ ==========================================
   S1   An upset in the classifier sequencer loses one event, so       high     A half that has not closed 2^20 unpaused ticks after its guard  TBD
        created and counted triggers never match, the half never                closes anyway; the difference goes to RELOAD and FLUSHED and is
        closes and every later period is deferred.                              logged.
   S2   A rail's maximum step must cover power-up, so a latch-up       high     Expected steps are programmed per rail turn-on, channel enable  TBD
        during a small channel-enable step stays under the masked               and notice; the masked limit and the acceptance use their sum
        limit and becomes the baseline.                                         plus a small tolerance.
   S3   Synthesis merges the three copies of a triplicated register,   high     The copies and voters carry keep attributes.                    TBD
        and no planned check notices.
   S4   An upset in a shaper running sum offsets every later height    medium   The running sums are triplicated with voting; an uncorrectable  TBD
        of that channel until the next setting change.                          delay word restarts the channel and flags its triggers settle.
   S5   A bank marked bad just after a swap leaves the other bank's    high     After a bank is marked bad, its events end as reload pause and  TBD
        queued events unclassified; the old period never closes.                the classifier resumes for the other bank.
   S6   A particle split between the overflow tracker and a freed      medium   While its window is open, the tracker takes every trigger that  TBD
        slot is counted nowhere.                                                joins no open slot, even when a slot has become free.
   ==== ============================================================== ======== ================================================================ ==========================================
