Coincidence details
-------------------

``brn_coinc`` gathers the channel triggers of the Coincidence section into events, closes
their windows, looks up the rule of each layer pattern and decides the fate of every
created trigger. It holds 16 assembly slots and the overflow tracker in flops. A trigger
group is matched against every open slot in one tick and allocated in the next, so the
unit takes four triggers every tick without stalling. Closed events pass one a tick
through a rule lookup. An event leaves on the event link to the feature unit, and every
other outcome leaves on the fate link to the histogram unit. Events may leave in any
order.

Ports
~~~~~

The ports below are those of the module as built. Widths use the include file names.

.. table:: brn_coinc ports

   ==================== ===== ====== ==============================================================
   Port                 Dir   Width  Function
   ==================== ===== ====== ==============================================================
   clk, rst_n           in    1      clock, synchronous reset
   local_tick           in    32     system bus
   bank_usable          in    2      system bus
   cfg_wr_valid         in    1      configuration write bus
   cfg_wr_ready         out   1      high for tables 2 and 3 once the table's memory is initialized
   cfg_wr_bank          in    1
   cfg_wr_table         in    4
   cfg_wr_addr          in    13
   cfg_wr_data          in    32
   trig_valid           in    4      trigger link from the ingress unit
   trig_slot            in    2
   trig_tag             in    34
   pk_valid             in    4      result link from the shaper
   pk_channel           in    16
   pk_tag               in    136
   pk_height            in    64
   pk_pileup            in    4
   pk_settle            in    4
   m_evt_valid          out   1      event link to the feature unit
   m_evt_ready          in    1
   m_evt_data           out   313    event, packed as in the Event links table
   m_fate_valid         out   1      fate link to the histogram unit
   m_fate_ready         in    1
   m_fate_data          out   7      ``{parity, counter index}``
   created_valid        out   1      a trigger was created
   created_parity       out   1
   created_deadtime     out   1      the trigger came from the overflow tracker and has the fate dead time
   holds_parity         out   2      an event or tracker trigger of parity p is held or not yet sent
   m_log_valid          out   1      event-log entries
   m_log_ready          in    1
   m_log_data           out   32
   log_drop_pulse       out   1      an entry was dropped
   init_done            out   1      both table memories are initialized
   ==================== ===== ====== ==============================================================

The unit also has the scrub client ports of memory kind 2 and the ``param_ue`` output, with the names, widths and timing of the Ingress details
section.

The parameter ``INGRESS_LATENCY`` (default 4) is the fixed number of ticks from the time
of a trigger to the tick in which it is on the trigger link. A trigger with tag time
``t`` must be on the link in the tick in which ``local_tick`` is ``t + INGRESS_LATENCY``.
The bound checker asserts this.

``slot_high_water`` (added port, 5 bits) holds the largest number of busy assembly slots
(0 to 16) seen since reset or since the tick of the last ``hk_snapshot_pulse`` (added
input). In the tick after that pulse it restarts from the number of that tick.

Pipeline
~~~~~~~~

The trigger path has three stages. Ticks in the table below count from the tick ``a`` in
which a trigger group is on the trigger link.

.. table:: Trigger pipeline

   ===== ======= ===================================================================================
   Tick  Stage   Work
   ===== ======= ===================================================================================
   a     port    ``trig_*`` registered
   a+1   P1      ``t - t0`` formed once per slot and for the tracker, compared with the window of each lane's layer in the slot's bank (64 slot compares, 4 tracker compares, 4 bypass compares)
   a+2   P2      oldest hit per lane, tracker joins, allocation of one slot or the tracker, member writes
   a+3   --      the new slot or tracker is visible to the P1 compare
   ===== ======= ===================================================================================

The P1 difference is not formed as one 32-bit subtract. Its low 12 bits are subtracted,
and its high 20 bits are zero when the high bits of ``t`` equal those of ``t0`` plus the
borrow of the low part. This gives the same result as the full difference.

The P1 compare of a group does not see a slot that P2 opens in the same tick. P1 therefore
also compares the group with the time and bank of the group in P2, and P2 adds that hit to
the slot or tracker that the previous group opened. A trigger one tick after the opening
triggers thus joins their event.

Every tick carries one tag, so the P1 stage holds the triggers of time
``local_tick - INGRESS_LATENCY - 1`` whether or not a trigger is present. The window
close and the result time-out use this stage time, so they run in ticks without
triggers as well.

Matching and allocation
~~~~~~~~~~~~~~~~~~~~~~~

A slot is open from its allocation until its windows close. A trigger of layer ``L`` hits
an open slot when ``(t - t0) mod 2^32 <= WINDOW[L]`` of the slot's bank. Slots are
allocated in time order, at most one a tick, so an age order kept per slot pair gives the
oldest ``t0`` among the hits. Slot numbers play no part in the choice. One register per
pair holds which of the two slots is older, so the order stays complete and antisymmetric
after an upset. An upset can still leave a cycle in which every requesting slot is older
than another one. The lowest-numbered request then wins, so the allocation, close and
output choices never stall while a request waits.

In P2 each trigger goes, by the first rule that applies:

1. to the oldest open slot it hits;
2. to the tracker, if the tracker is open and the trigger falls in the tracker's window
   for its layer, even when a slot is free;
3. to the group of openers of the tick.

The openers open one event in the free slot with the lowest number. With no slot free they
open the tracker if it is free, and are otherwise lost (they count only in singles). A
slot freed by an output transfer in tick ``x`` can be allocated by the P2 stage of tick
``x + 1``.

A trigger for a channel that is already a member marks the event as double hit and keeps
the member's first trigger time. The second trigger's result then matches no member and
is dropped.

Window close
~~~~~~~~~~~~

``Wmax`` is the largest of the six windows of the event's bank. A slot stops taking
triggers after the P2 stage of trigger time ``t0 + Wmax``, which is local tick
``t0 + Wmax + INGRESS_LATENCY + 2``. From then on it waits for the results of its members.

The tracker closes the same way. At the end of the P2 tick of ``t0 + Wmax`` its pattern,
bank, parity and bad-table flag move to a close record, and the tracker is free for the
group of time ``t0 + Wmax + 1``. The record goes to the rule lookup in the next tick,
ahead of every slot. It waits only before the rule memory is initialized or while 12
tracker reload fates of one parity are pending. While it waits, the tracker stays open
with its windows closed, so overflow triggers of that time are lost.

Shaper results
~~~~~~~~~~~~~~

A result on lane ``l`` must name a channel of that lane (``4l`` to ``4l+3``); any other
result is dropped and the checker flags it. Results pass two registers and are matched
two ticks after the port. A result must therefore reach the port at least one tick after
its trigger reached the trigger port. The shaper gives at least 17 ticks.

A result matches the member entry with its channel and its full 32-bit trigger time that
has no result yet. Bank and parity of the result tag are not compared. The entry keeps
the low 12 bits of the time and one carry into the high bits of ``t0``, which is exact
because a member's time lies within 4,095 ticks after ``t0``. The match stores the
height, and the pile-up and settle flags of all members are ORed per event.

A slot that still misses a result when its age seen by P1 reaches 12,288 ticks is closed
without it, and the event ends as reload pause. With every window at most 4,095 ticks and
a shaper latency of a few hundred ticks, this happens only when a result is lost.

Fate decision
~~~~~~~~~~~~~

One close is issued per tick. The tracker record goes first, then the oldest slot whose
windows are closed and whose results are all in. The rule word ``{bank, pattern[5:4]}`` is
read in the issue tick and arrives two ticks later, when the decision is made. The
``bank_usable`` bit of the event's bank is sampled in that tick. A slot event ends by the
first row of the table below that applies.

.. table:: Slot event outcomes

   ===== ===================================================== ============ ============= =========================
   Order Condition                                             Trigger      Output        Counter
   ===== ===================================================== ============ ============= =========================
   1     rule word uncorrectable                               created      fate          RELOAD
   2     rule 0 or 3                                           none         fate          NOCOINC
   3     bank not usable, a member settle-flagged, a result    created      fate          RELOAD
         missing, or a window word of the bank uncorrectable
         while the event was open
   4     rule veto                                             created      fate          VETO
   5     a member pile-up-flagged, or a double hit             created      fate          PILEUP
   6     otherwise (classify)                                  created      event         --
   ===== ===================================================== ============ ============= =========================

A bad table word leaves the pattern or the rule of the event unknown. The event therefore
makes one trigger, and the veto and pile-up rules are not applied to it.

The tracker record ends by the table below. A tracker trigger of a bank that is not
usable ends as reload pause, because in safe mode every trigger ends as reload pause.

.. table:: Tracker outcomes

   ====================================================== ============ ===================================
   Condition                                              Trigger      Output
   ====================================================== ============ ===================================
   rule word readable, rule 0 or 3                        none         none
   rule word uncorrectable, or rule 1 or 2 with a window  created      fate ``{parity, RELOAD}``,
   word of the bank uncorrectable or the bank not usable               ``created_deadtime`` = 0
   rule 1 or 2 otherwise                                  created      ``created_deadtime`` = 1
   ====================================================== ============ ===================================

Outputs
~~~~~~~

``created_valid`` is high for one tick per created trigger, in the tick after the
decision, so at most once a tick. The decided slot holds its event or fate until the
transfer. Its slot is free from the next tick. The event and fate outputs each present the
oldest decided slot and hold it, with the data unchanged, until the transfer. Tracker
reload fates wait as a count per parity and go ahead of slot fates. In events on the link
the heights of non-member channels are 0 and bit 312 is always 0.

``holds_parity[p]`` is high while any slot (open, waiting, in the lookup or holding an
unsent event or fate, NOCOINC included) has parity ``p``. It is also high while the
tracker or its close record has parity ``p``, while a tracker reload fate of ``p`` is
pending, and in the tick of a created pulse of ``p``.

.. table:: Latencies

   ================================================ ===========================================
   Quantity                                         Value (local tick, ``L`` = INGRESS_LATENCY)
   ================================================ ===========================================
   slot or tracker allocated by a trigger of time t end of tick ``t + L + 2``
   last join of an event                            trigger time ``t0 + Wmax``
   created pulse, all results in early              tick ``t0 + Wmax + L + 6``
   event or fate valid, no output backpressure      tick ``t0 + Wmax + L + 7``
   created pulse, last result on port in tick r     tick ``r + 6`` at the earliest
   result time-out                                  close issued from tick ``t0 + 12,288 + L + 2``
   ================================================ ===========================================

Tables
~~~~~~

WINDOW (table 2) and RULE (table 3) each sit in a two-port ECC memory of both banks.
WINDOW words are addressed ``{bank, addr[2:0]}`` and store bits 11:0. RULE words are
addressed ``{bank, addr[1:0]}``. Writes to WINDOW addresses 8 and up and to RULE addresses
4 and up are accepted and ignored. Writes are taken in any tick once the memory is
initialized, 16 ticks (WINDOW) and 8 ticks (RULE) after reset.

The P1 compare needs all twelve windows in every tick. They are kept in a flop copy that
port A refreshes one word a tick, over the six layers of both banks in turn. A WINDOW
write in tick ``w`` is in the copy by tick ``w + 15`` and in ``Wmax`` by tick ``w + 17``.
A RULE write in tick ``w`` is used by lookups issued from tick ``w + 1`` on. The
configuration engine writes only a bank that no event uses, so these delays are not
visible.

Both memories are instances of the two-bank table primitive and follow the scrub client
rules of the Ingress details section. The client has 24 words, mapped as below.

.. table:: Coincidence scrub address map

   ============= ================================================
   ``a``         Word
   ============= ================================================
   0 to 15       WINDOW word ``a``, that is ``{bank, addr[2:0]}``
   16 to 23      RULE word ``a - 16``, that is ``{bank, addr[1:0]}``
   24 and above  none, answered with no flag set
   ============= ================================================

A functional read counts a corrected or uncorrectable word once, as in the ingress
unit, for the refresh and the rule lookups alike.

Uncorrectable table words
~~~~~~~~~~~~~~~~~~~~~~~~~

An uncorrectable window word sets a flag of its bank when the refresh reads it. The flag
stays set until a refresh reads the word clean, which takes a rewrite. Every slot or
tracker of that bank that is open while the flag is set ends as reload pause. The garbled
value is still used for matching and close, so such events may take more or fewer
triggers. ``TABLE_UE`` with argument 2 is logged once when the flag sets, not on every
refresh.

An uncorrectable rule word is reported by the lookup of each event that reads it, and
``TABLE_UE`` with argument 3 is logged for each such lookup.

The first functional read that finds a word uncorrectable, and every uncorrectable scrub
response, raise the bit of ``param_ue`` of the bank of the word. The classifier pauses that
bank and requests a reload of region 0, which rewrites both tables of the bank.

Event log
~~~~~~~~~

The entries of the unit are listed below, highest first. One entry waits for
``m_log_ready``. An entry that finds it taken, or that arrives in the same tick as a
higher entry, is dropped. Every slot that recovers raises an ``FSM_RECOVER`` entry of its
own. Of the identical entries of slots that recover in one tick, at most one is kept and
the others are dropped. Every dropped entry gives one tick of ``log_drop_pulse``. The
drops wait in a count of up to 63 and leave one a tick, from the tick after the drop
(the lost-entry count of the shared primitives).

.. table:: Event-log entries of brn_coinc

   ================= ============================ ===============================================
   Code              Argument                     Written when
   ================= ============================ ===============================================
   ``FSM_RECOVER``   7 (log source of this unit)  a slot held an illegal state and becomes free, or lost its lookup and waits again
   ``TABLE_UE``      3                            a rule lookup read an uncorrectable word
   ``TABLE_UE``      2                            a window word turned uncorrectable
   ================= ============================ ===============================================

A slot recovered from an illegal state loses the event it held. If that event had
already created its trigger, the half closes by the close time-out.

The decision for a slot in the lookup arrives in its second lookup tick. A slot still in
the lookup one tick later has lost its place in the close pipeline to an upset. It
returns to waiting, raises an ``FSM_RECOVER`` entry and is closed again, so its event
still gets exactly one outcome.

The control fields of both close pipeline stages (valid, tracker record, slot number and
parity) and the created trigger with its parity and dead-time flag are triplicated
registers, voted before use. One upset in one copy therefore neither decides another
slot, nor leaves a slot without its decision, nor adds or loses a created trigger. The
lookup time-out above is not needed for such an upset. The rule index (pattern bits 3
to 0) of both stages is triplicated as well, because for a tracker record it decides
whether a trigger is created at all. The bank and the event flags that travel with a close
are single registers. An upset in them changes only the fate of that one event or tracker
trigger, which is still created once and counted in its own half.

The presented event slot, the presented fate (valid, tracker flag, slot, parity and
counter) and both tracker reload counts are triplicated as well. A held word is repaired
from its vote in every tick while it waits for the transfer. One upset in them can
therefore not free a second slot, present a slot twice, move a fate to another counter,
or add or lose a reload-pause fate. The tracker's open flag, its close record flag and
the record parity are triplicated too, so one upset in them neither adds nor loses a
tracker trigger. The tracker's tag, pattern and bad-table flag, and the record's pattern,
bank and bad-table flag, are triplicated in the same way. One upset in one copy therefore
neither moves the tracker's window close or half nor changes the rule of its record, so
it adds, loses or moves no dead-time trigger. The tracker's copies are written in every
tick and the record's copies take the vote while the record waits, so an upset copy is
repaired in the next tick.

Verification
~~~~~~~~~~~~

The unit testbench drives the trigger, result and configuration links. It runs every
output with random backpressure and checks against a model of the Coincidence and Fates
sections written from the specification. Events are compared as a multiset with their
heights, and fates and created triggers as counts per parity and counter. The model takes
only the slot transfers seen on the outputs, to know when a slot is free. The bound
checker runs in every case. Its assertions cover stable handshakes, conservation of
created triggers against events, fates and held slots, one allocation a tick into a free
slot, joins into open slots only, at most one match per result, ``holds_parity`` and
the input timing.

.. table:: Unit test cases

   ============================== ================================================================
   Case                           Covers
   ============================== ================================================================
   same_tick_one_event            channels 0, 8 and 12 in one tick make one event
   next_tick_joins                triggers one and two ticks after the opening join (bypass)
   window_edges                   ``W-1``, ``W`` and ``W+1`` for every layer, both banks
   rule_actions                   rules 0 to 3 on four patterns, different in each bank
   fate_order                     veto, pile-up, double hit, settle, bank not usable, NOCOINC
   window_rollover                events across the 2^32 wrap and a 4,096-tick boundary
   created_latency                created pulse and event valid ticks of the Latencies table
   oldest_event_wins              the older event wins although it sits in a higher slot
   slots_full_tracker             16 held slots, one dead-time trigger per particle, none for a lone AC hit, a lost trigger
   split_particle                 slots full at t, a slot free at t+1, the trigger at t+2 joins the tracker
   tracker_reload_unusable_bank   tracker trigger of a bank not usable ends as RELOAD
   result_match_exact             a result 4,096 ticks later does not match a waiting member
   result_timeout                 a missing result ends the event as RELOAD after 12,288 ticks
   table_ue                       rule and window words with two flipped bits, log backpressure
   log_drops_same_tick            a slot recovery in the tick of a bad rule lookup, with the port taken (two drops) and free (one drop), three slots recovering in one tick (two drops)
   fsm_recover                    illegal slot state forced, FSM_RECOVER, the slot reused
   lookup_lost_recovers           a waiting slot forced into the lookup, FSM_RECOVER, the event decided once
   age_order_cycle_drains         a cycle planted in the age order of three waiting events, all four events leave
   random_traffic                 100,000 ticks of particles, double hits, lone AC hits and noise, with bursts and stalls that overflow the slots
   reset_mid_traffic              reset with events held, a trigger and a write in the first tick after it
   cfg_other_bank_during_traffic  bank 1 rewritten during bank 0 traffic, then bank 1 traffic
   scrub_client                   every address, single and double errors, reports and counts
   close_slot_upsets              one slot-number bit of one copy of a close stage flipped in every lookup tick of 12,000 ticks of traffic, every event and fate once, no FSM_RECOVER
   output_register_upsets         one bit of one copy of the presented event slot or fate word flipped in every tick of 12,000 ticks of traffic with backpressure, then of a reload count while four tracker reload fates drain
   tracker_control_upsets         every slot held, twelve particles of both parities through the tracker, one bit of one copy of its control word flipped in every tick, one dead-time trigger each
   tracker_field_upsets           every slot held, twelve particles of both parities and twelve lone AC hits through the tracker, one bit or every bit of one copy of the tracker fields flipped in every open tick, then of a close rule index in every tick, one dead-time trigger per particle in its own half
   tracker_record_upsets          twelve tracker reload fates pending, one bit or every bit of one copy of the waiting record flipped in every tick for 200 ticks, one dead-time trigger once the fates drain
   close_index_upsets             one bit or every bit of one copy of a close rule index flipped in every tick of 9,000 ticks of traffic that overflows the slots, every event and fate as the model gives it
   ============================== ================================================================

The first 18 cases pass with base seeds 1 to 30, about 3 s a run. All cases pass with
seed 1, and the two upset cases added last have been run with that seed only. Each of
them fails on a copy of the RTL without its fix. Twenty-two single-line faults were
applied by hand to a copy of the RTL, and each made at least one case fail.
close_slot_upsets, output_register_upsets and tracker_control_upsets pass with base seeds
1 to 30. With the close pipeline held in single registers, close_slot_upsets fails
because two slots are decided in one tick and created triggers are counted twice.
output_register_upsets fails with the output registers held in single registers, because
events leave from slots that hold none, fates reach other counters and the tracker reload
fates are miscounted. tracker_control_upsets fails with the tracker flags held in single
registers. tracker_field_upsets, tracker_record_upsets and close_index_upsets pass with
base seeds 1 to 30. Each fails on a copy of the RTL whose tracker fields, record and
close rule index follow one copy without a vote, because tracker triggers are lost or
counted in the other half and slot events take another rule. The lint runs (Verilator
``-Wall`` and slang, checkers included) are clean.
Unit-level synthesis met the 15.625 ns clock before repair, with more than 7 ns of slack
on the P1 compare. It has not been run again since the close pipeline, the output
registers and the tracker state were triplicated.
