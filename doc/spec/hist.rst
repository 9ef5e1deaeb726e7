Histogram details
-----------------

``brn_hist`` keeps both halves of the counters in one SECDED-protected one-port memory
of 128 words of 32 data bits (39-bit codewords), addressed ``{half, counter}``. Every
access to it, whether a fate, a pending count, a scrub or a readout, is one
read-modify-write through a single pipeline, so no access can overwrite another. The
unit is built from ``brn_hist_pending`` (pending counts), ``brn_hist_close`` (half
ownership, close rule, readout sequencing), ``brn_hist_pipe`` (the pipeline, the memory
and the readout buffer) and the top module with the fate inputs, the port arbiter and
the log entry. A value "in tick n" is the value seen between the clock edge that starts
tick n and the edge that ends it.

Ports
~~~~~

The ports below are those of ``brn_hist``. Ports that the unit interfaces do not list
are marked as added. The fate links of the coincidence and classifier units arrive on
ports of their own.

.. table:: brn_hist ports

   ================================= === ========= =========================================================
   Port                              Dir Width     Function
   ================================= === ========= =========================================================
   clk_free, rst_n                   in  1, 1      free-running clock, synchronous reset
   gate_request                      in  1         enable of the histogram clock gate
   init_done                         out 1         counter memory initialized
   busy                              out 1         the unit holds work (gate request)
   boundary_pulse, cur_parity        in  1, 1      system bus
   trig_valid, trig_slot, trig_tag   in  4, 2, 34  channel triggers, counted as singles
   created_valid, created_parity     in  1, 1      a trigger was created
   created_deadtime                  in  1         that trigger has the fate dead time
   holds_parity                      in  2         a slot or the tracker holds parity p
   s_coinc_fate_valid, _ready, _data --  1, 1, 7   fate or NOCOINC from ``brn_coinc`` (``m_fate_*`` there)
   s_bnn_fate_valid, _ready, _data   --  1, 1, 8   {anomalous, fate} from ``brn_bnn`` (``m_fate_*`` there)
   classifier_paused                 in  1         stops the close time-out
   half_free                         out 2         half p is read out and cleared
   half_closed_valid, _parity        out 1, 1      pulse when half p closes
   m_half_valid, _ready              --  1, 1      a closed half is offered; ready starts the readout
   m_half_parity, m_half_flush       out 1, 1      its parity, closed by the time-out
   m_cnt_valid, _ready, _data        --  1, 1, 32  counters 0 to 63 in order
   m_cnt_last, m_cnt_invalid         out 1, 64     last on counter 63, invalid map
   s_scrub_valid, _ready, _addr      --  1, 1, 12  scrub client 7, word ``{half, counter}`` (added)
   scrub_rsp_valid, _addr            out 1, 12     scrub result of the request two ticks before (added)
   scrub_rsp_corrected               out 1         the scrubbed word had a corrected error (added)
   scrub_rsp_uncorrectable           out 1         the scrubbed word was uncorrectable (added)
   m_log_valid, _ready, _data        --  1, 1, 32  event-log entries of this unit
   log_drop_pulse                    out 1         an entry of this unit was dropped (added)
   sram_select                       out 1         counter memory chip select of the tick before
   fn_corrected, fn_uncorrectable    out 3, 3      functional accesses of this tick that found a corrected or uncorrectable word (added)
   ================================= === ========= =========================================================

The unit is clocked by the output of its own clock gate, which gates ``clk_free`` with
``gate_request`` and is forced on while ``rst_n`` is low.

The scrub port is scrub client 7 and has the timing of the scrub port of the ECC RAM
wrappers: a request is taken in a tick with ``s_scrub_valid`` and ``s_scrub_ready`` high,
and its result comes exactly two ticks later. Address ``a`` below 128 is counter word
``{half, counter}``, so the client has 128 words. An address of 128 or above is taken at
once, without a memory access, and answered two ticks later with no flag set.

``fn_corrected`` and ``fn_uncorrectable`` are 0 or 1, in the tick after the compute
stage (tick I + 4) of a fate, pending count, flush or readout access whose word was not
forwarded. Every access writes its word back, so an upset is counted once by whichever
access reads it first. A scrub access reports a corrected or uncorrectable word only
when its read was not overtaken, that is when no older access to the same word is in
the compute, write or written stage in the tick of its response. An overtaken scrub
read returned a word that the older access rewrites, and that access counts what its
own read found.

Read-modify-write pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~

An access is issued in tick I: the memory read is started and the access enters the
pipeline. Its memory word is decoded in tick I + 2, the new value is computed in tick
I + 3 and written in tick I + 4. The memory has one port, so a read is issued only in a
tick without a write. The stages are given below.

.. table:: Pipeline stages

   ===== ======= ===============================================================================
   Tick  Stage   Work
   ===== ======= ===============================================================================
   I     issue   arbitration, memory read started
   I + 1 read    memory output registered in the wrapper
   I + 2 decode  SECDED decode, word and flags registered, forwarding decided
   I + 3 compute forwarding, new value (old + amount, or 0 for a readout)
   I + 4 write   new value written; a fate is counted as retired in this tick
   ===== ======= ===============================================================================

Accesses issued in I - 1, I - 2 and I - 3 write their words in I + 3, I + 2 and I + 1,
after the read of tick I. The compute stage therefore takes the old value from the
newest of these accesses that has the same address, else from the memory. No access
can be issued in I - 4, because its write would take the port in tick I. Back-to-back
increments of one word are thereby exact. Scrub results leave the decode stage, so
they keep the two-tick timing of the wrapper's scrub port.

Access kinds
~~~~~~~~~~~~

The table below lists what each access adds and what it reports.

.. table:: Access kinds

   ============== ===================== ========== ====================================================
   Access         Counter               Amount     Also
   ============== ===================== ========== ====================================================
   fate           the fate's counter    1          retired count of its parity, except for NOCOINC
   flagged fate   its class or          1, 1       retired count of its parity, with the ANOMALOUS
                  AMBIGUOUS counter,               write only
                  then ANOMALOUS
   pending count  SINGLES, TRIGGER,     the count  retired count of its parity, for DEADTIME only
                  DEADTIME, RAW_SENT,
                  RAW_DROPPED
   flush          RELOAD, then FLUSHED  flushed    --
   scrub          any word              0          scrub result
   readout        counter k of the half --         old value to ``m_cnt``, word written as 0
   ============== ===================== ========== ====================================================

An uncorrectable word (not forwarded) restarts its counter from the access: an
increment writes its amount, a scrub writes 0, a readout sends 0 and writes 0. The
counter's bit is set in the invalid map of its half and ``COUNTER_UE`` is logged with
``{half, counter}``. A half's invalid map is cleared in the boundary tick that starts a
period in that half. A corrected word is written back corrected by the same access.

Flagged fates
~~~~~~~~~~~~~

A classifier fate is flagged when bit 7 (``BRN_FATE_ANOMALOUS``) is set and its counter
is a class counter (0 to 31) or ``AMBIGUOUS``. The flag on any other fate is ignored, and
the checker asserts that the classifier never sends one. A flagged fate stays in its fate
register for two grants of the classifier requester. The first grant writes its class or
``AMBIGUOUS`` counter and the second writes ``ANOMALOUS`` of the same half. Each write is
a normal fate access with a grant of its own, and only the ``ANOMALOUS`` write adds to
the retired count. The pipeline retires accesses in issue order, so the fate counts as
retired for the close rule only when both writes have retired.

A flagged fate is dropped, like any fate, when its half counts nothing at the time of
its first grant. Once the first write is granted, the ``ANOMALOUS`` write is never
dropped. If the close wait of its half runs out between the two writes, the flush waits
for the ``ANOMALOUS`` write to retire, so the trigger is counted in its class and in
``ANOMALOUS`` and not flushed. ``ANOMALOUS`` of a half therefore never exceeds the sum
of its class and ``AMBIGUOUS`` counters, and the conservation rule of the Histograms
section is unchanged.

A flagged fate holds the fate register for two grants, so the classifier link then takes
at most one fate every four ticks. That is far above the classifier's rate of one event
every 143 ticks.

Port budget
~~~~~~~~~~~

Every access holds the port for two ticks, so the pipeline sustains one access every
two ticks (32 million a second). Up to four reads can be issued on consecutive ticks,
after which their writes hold the port for up to four ticks, so a waiting requester
gets the port within five ticks. The flush of a timed-out half goes first. The other
five requesters (readout, pending counts, coincidence fates, classifier fates, scrub)
take turns in round-robin order, so each waits for at most four other grants and the
two accesses of a flush. The two writes of a flagged fate are two separate turns of the
classifier requester, so the bound holds for every requester with flagged fates. Each of these holds the port for two ticks after at most four
ticks of writes already under way, so a waiting requester is granted within
4 + 2 x 6 = 16 ticks. This is the starvation bound ``BRN_SCRUB_MAX_WAIT`` (16) of the
shared wrappers, kept by the arbiter, so the scrub needs no other priority here.

A fate is held in one register per link. ``s_*_fate_ready`` is low while that register
is full, so each link takes at most one fate every two ticks.

Pending counts
~~~~~~~~~~~~~~

Singles, created triggers, overflow-tracker dead time and the raw-event outcomes of
the telemetry unit (``raw_cnt_valid``) are not presented as accesses but added to 40
pending counts of 10 bits: for each parity, one per channel, one for TRIGGER, one for
DEADTIME, one for RAW_SENT and one for RAW_DROPPED. Up to four singles, one trigger,
one dead time and one raw outcome are added in a tick. A round-robin pick among the
non-zero counts offers one count to the arbiter; when it is granted the whole count goes
into one access and the count restarts from the arrivals of that tick, so nothing is
lost or moved between halves. A count is picked within 40 pending grants. The next pick
is offered in the tick after a grant, so the grants are at most 17 ticks apart and a
count is picked within 680 ticks. It
gains at most one a tick, so it stays below 1,023. The checker asserts that no count wraps.

Halves
~~~~~~

A half is active from the boundary tick that starts its period (``cur_parity`` becomes
p) until the boundary tick that ends it. In that boundary tick its closing starts: the
guard runs until the tick 4,112 ticks after the boundary tick, tb + 4,112, and the half
may close in that tick at the earliest. A half counts (accepts counts of its parity)
while it is active and while its guard or close wait runs. Counts of a parity whose half
does not count are dropped; the checker asserts that this happens only for a half last
closed by the time-out. A fate waiting in a fate register was taken before the boundary
tick, so it can never belong to the period that tick starts. It is therefore counted or
dropped on the registered half state alone, and ``s_scrub_ready`` depends on no input
other than the scrub request.

Half p closes in a tick of the close wait in which all of the following hold:

* ``holds_parity[p]`` and ``raw_holds_parity[p]`` are low;
* no trigger, created trigger, fate or NOCOINC message of parity p is presented on an
  input or waits in a fate register (a NOCOINC message is no trigger, so it is covered
  only by this rule and by ``holds_parity``);
* no pending count of parity p is non-zero;
* the triggers created with parity p equal the fates of parity p retired.

The created and retired counts are free-running 32-bit counts per parity, compared for
equality. ``half_closed_valid`` and ``m_half_valid`` rise in the tick after the close,
so at tb + 4,113 at the earliest. The coincidence unit must keep ``holds_parity[p]`` high
until every NOCOINC message of parity p has been presented on its fate link.

``half_free[p]`` is high when the memory is initialized, p is not the half in force and
p is not being closed or read out. It is decoded from registers only, so no input
reaches it in the same tick. The half a boundary starts is therefore still shown free in
its boundary tick, and ``half_free[p]`` is low in every later tick in which p is the
current parity. The period scheduler reads only the other half in a boundary tick, so
this never lets a boundary into a half in use.

Close time-out
~~~~~~~~~~~~~~

The close wait counts the ticks in which ``classifier_paused`` is low. When that count
reaches 2^20 without a close, the time-out is taken: from that tick on the half counts
nothing, the unit waits until no pending count of p is non-zero, no fate of p is in
the pipeline and no flagged fate of p waits for its ``ANOMALOUS`` write, and then takes
the flush count, created minus retired (0 if retired is
the larger, which only an upset can cause). RELOAD and FLUSHED are each incremented by
the flush count, ``CLOSE_FLUSH`` is logged in the next tick with the half and the flush
count (saturated to 16 bits), the retired count of p is set to the created count, and the half is
offered with ``m_half_flush`` high. ``half_closed_valid`` follows the time-out by 4 ticks
when nothing of p is pending.

Readout
~~~~~~~

The readout starts in the tick after the ``m_half`` handshake. Counters 0 to 63 of the
half are issued as read-and-clear accesses in order, each as soon as the arbiter grants
it and the 4-entry readout buffer has a free entry for it (buffer entries plus readouts
in flight below 4). A value leaves the memory only when it has a buffer entry, so no
counter is lost however long ``m_cnt_ready`` stays low. ``m_cnt_valid`` is first high in
the fifth tick after the handshake at the earliest, and counters follow at up to one
every two ticks. ``m_cnt_invalid`` holds the invalid map of the half, with bit k as
found by the read of counter k, while the last counter is offered. The half is free
(``half_free``) in the tick after the write of the clear of counter 63, which may come
before the last counters have been taken from the buffer.

Event log
~~~~~~~~~

The entries of the unit are listed below, all with log source number 3.

.. table:: Event-log entries of brn_hist

   ================= ================================ ===========================================
   Code              Argument                         When
   ================= ================================ ===========================================
   ``COUNTER_UE``    ``[6]`` half, ``[5:0]`` counter  an access read an uncorrectable word
   ``CLOSE_FLUSH``   ``[23:8]`` flushed, ``[0]`` half the close time-out is taken
   ``FSM_RECOVER``   3 (the unit's log source number) the close sequencer held an illegal state or
                                                      its clear wait ran out
   ================= ================================ ===========================================

One entry waits for ``m_log_ready``. An entry that finds it taken, or that loses to an
entry of the same tick (order ``FSM_RECOVER``, ``CLOSE_FLUSH``, ``COUNTER_UE``), is
dropped. Every dropped entry gives one tick of ``log_drop_pulse``. The drops wait in a
count of up to 63 and leave one a tick, from the tick after the drop.

Clock request and upsets
~~~~~~~~~~~~~~~~~~~~~~~~

``busy`` is high during memory initialization, while any access is in the pipeline, a
pending count is non-zero, a fate register is full, a half is closing, offered or read
out, a counter waits in the readout buffer, a log entry or a drop count is held, or
``sram_select`` is high. ``sram_select`` is registered and follows every access tick by
one tick, so no input reaches it in the same tick. The gate request of the unit must
also include ``boundary_pulse``, ``trig_valid``, ``created_valid``, both fate valids
and ``s_scrub_valid``; ``holds_parity`` and ``classifier_paused`` are read only while
the unit is busy.

The close sequencer state, the close timer and the flush flag live through a whole
close and are triplicated registers with voters (``brn_tmr_reg``). The voted values
drive the next-state logic and the outputs, so an upset in one copy never adds, loses
or delays a packet and never changes its flush flag. The copy is repaired on the next
clock edge of the unit.

The readout index, the flush step and the flush amount are triplicated in the same way.
An upset in one copy never changes the counter address of a readout, the counter that
a flush adds to or the amount it adds, and the ``CLOSE_FLUSH`` log entry carries the
voted amount.

The unit's clock is gated, so a copy upset while the unit is idle is repaired when the
gate next opens. A pending scrub request for the counter memory opens the gate, so the
copy is repaired at the latest by the end of the next scrub pass.

An illegal state can only follow upsets in two copies. The sequencer then recovers to
idle in the next tick and logs ``FSM_RECOVER``, and a half that was being closed is
lost. The close timer is held at 0 while the sequencer is idle, and the guard, the
close wait and the clear wait end when the timer reaches their limit or any larger
value, so even such a double upset delays a close by at most the close time-out. The
clear state waits for the clear of counter 63, which retires four ticks after its
grant. If it has not retired after 16 ticks in the state, the sequencer returns to
idle and logs ``FSM_RECOVER``.

The active half (``active_valid``, ``active_parity``) and the half being closed
(``close_parity``) live for a whole period and are triplicated registers, so an upset
in one copy never closes the wrong half.

The created and retired counts of both parities are triplicated registers with voters
(``brn_tmr_reg``). An upset in one copy never changes the voted count and is repaired on
the next clock edge, so it neither delays a close nor changes a flush amount. The voted
value is the one compared by the close rule and used for the flush.

Verification
~~~~~~~~~~~~

The unit testbench checks every counter against a model of the sections above. The cases
added for memory errors, upsets and log drops are listed below.

.. table:: Memory-error and log test cases of brn_hist

   ============================ ================================================================
   Case                         Content
   ============================ ================================================================
   count_copy_upset             one copy of the created or retired count of either parity
                                flipped during traffic, the half closes without a flush
   scrub_client                 every word scrubbed, a single and a double error, addresses past
                                the last word, functional error counts
   log_drops_same_tick          a close-sequencer recovery in the tick of a scrub that finds a
                                bad counter word, with the port taken (two drops) and free (one)
   counter_upset_counted_once   one single-bit upset per round in a counter word hit by fates
                                and scrub reads on nearly every tick, counted exactly once
   close_control_upsets         copies of the active and closing half flipped during traffic,
                                a clear state entered with no readout behind it
   close_state_copy_upsets      one copy of the close state, timer or flush flag flipped in
                                every state, through normal closes and a close by time-out
   close_field_copy_upsets      one copy of the readout index flipped during readouts, and of
                                the flush step and flush amount in every tick of two flushes,
                                with one bit or every bit inverted
   ============================ ================================================================

The cases for flagged fates are listed below. The unit testbench also binds the
histogram conservation checker, whose link rules include the two writes of a flagged fate.

.. table:: Flagged-fate test cases of brn_hist

   ================================== ==========================================================
   Case                               Content
   ================================== ==========================================================
   flagged_fates_both_writes          half of the class and ``AMBIGUOUS`` fates flagged under random
                                      readiness, pauses and scrubs, each counted in its counter and
                                      in ``ANOMALOUS``, the ``ANOMALOUS`` write always the later
   flagged_retired_after_both_writes  single flagged fates, the retired count moving once and only
                                      after the ``ANOMALOUS`` write
   flagged_boundary_between_writes    boundaries placed between the two writes of flagged fates
   flagged_timeout_between_writes     the first write granted in the last tick of the close wait,
                                      the ``ANOMALOUS`` write landing before the flush
   flagged_full_rate_requesters       every classifier fate flagged at full rate with singles,
                                      coincidence fates, raw outcomes, scrubs and readouts, no
                                      requester waiting for more than four other grants
   ================================== ==========================================================

The histogram checker asserts that ``ANOMALOUS`` of a half never leads the sum of its
class and ``AMBIGUOUS`` counts, both in the amounts issued since the period started and
in the values read out, unless one of the counters read was invalid.
