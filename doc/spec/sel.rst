Latch-up supervisor details
---------------------------

``brn_sel`` supervises the four rails with one state machine per rail
(``brn_sel_rail``), a channel-enable pipeline that computes the expected step of
every rail (``brn_sel_steps``) and an event-log stage (``brn_sel_log``). Every
register of the unit, pipeline registers included, is a ``brn_tmr_reg``, so an
upset in one copy is outvoted in the same tick and repaired at the next edge. A
value "in tick n" is the value seen between the edge that starts tick n and the
edge that ends it.

Ports
~~~~~

The ports below are those of ``brn_sel``. Ports that the unit interfaces do not list
are marked as added. Per-rail and per-channel fields are packed with rail r (or
channel c) in the lowest bits first.

.. table:: brn_sel ports

   ================================== === ======= ==========================================================
   Port                               Dir Width   Function
   ================================== === ======= ==========================================================
   clk, rst_n                         in  1, 1    clock, synchronous reset
   sense_strobe, sense_rail           in  1, 2    current-sense sample valid, its rail
   sense_data                         in  12      current-sense sample
   rail_en_req, chan_en_req           in  4, 16   ``RAIL_EN`` and ``CHAN_EN``
   rail_delta, rail_on_step           in  48, 48  rail r in bits 12r+11:12r
   rail_chmask                        in  64      rail r in bits 16r+15:16r
   chan_step                          in  192     channel c in bits 12c+11:12c
   rail_tol, rail_holdoff_ms          in  12, 7   register values
   rail_settle, rail_mask_time        in  12, 12  register values, in samples
   rail_window, rail_base_shift        in  8, 4    register values
   cmd_clear_valid, cmd_notice_valid  in  1, 1    RAIL_CLEAR and RAIL_NOTICE pulses
   cmd_rail, cmd_value                in  2, 12   rail and value of the command
   second_tick                        in  1       one-tick pulse on every second tick
   rail_en                            out 4       front-end rail enables
   chan_en                            out 16      front-end channel enables
   latchup_mask                       out 16      channels of the rails that are off for good
   rail_status                        out 32      ``RAIL_STATUS`` layout
   rail_dead_pulse                    out 1       a rail went off for good
   m_log_valid, m_log_ready           --  1, 1    event-log entries of this unit
   m_log_data                         out 32      ``{code, argument}``
   log_drop_pulse                     out 1       an entry was dropped (added)
   ================================== === ======= ==========================================================

Three added outputs feed the housekeeping packet: ``rail_current`` (48 bits, the last
current sample of rail r in bits 12r+11:12r), ``rail_baseline`` (48 bits, the baseline
of rail r, the filter accumulator's integer part, in the same layout) and ``rail_trips``
(32 bits, the trips of rail r since reset in bits 8r+7:8r, saturating at 255,
triplicated).

Timing
~~~~~~

A sample strobed in tick t is registered and judged in tick t+1 against the state of
its rail in that tick. Everything the sample causes (a trip, a state change, a new
baseline) is visible from tick t+2. The fixed latencies are listed below.

.. table:: Latencies

   ===================================================== ===============================================
   Cause in tick t                                       Effect
   ===================================================== ===============================================
   strobe of the third over-threshold sample             ``rail_en`` low and state HOLDOFF or DEAD in t+2
   strobe of the sample whose trip is the third          DEAD, ``latchup_mask`` and ``rail_dead_pulse`` in t+2
   ``rail_en_req[r]`` rises, rail OFF                    state SETTLE and ``rail_en[r]`` high in t+1
   ``rail_en_req[r]`` falls, rail in SETTLE, ACQUIRE, ON state OFF and ``rail_en[r]`` low in t+1
   ``chan_en_req`` changes                               ``chan_en`` changes in t+3, mask window from t+3
   RAIL_NOTICE pulse                                     mask window from t+1
   ``rail_chmask`` changes, rail DEAD                    ``latchup_mask`` changes in t+1
   hold-off count ends                                   state SETTLE (or OFF) in the next tick
   RAIL_CLEAR pulse, rail DEAD                           state OFF and channels unmasked in t+1
   strobe of a sample that causes a log event            entry offered from t+3 at the earliest
   ===================================================== ===============================================

The rail-off time from the strobe of the first over-threshold sample is therefore
128 + 2 = 130 ticks when the rail's samples are 64 ticks apart. ``rail_en[r]`` is a
registered output, high only in SETTLE, ACQUIRE and ON and only when
``rail_en_req[r]`` was high in the tick before.

Rail supervision
~~~~~~~~~~~~~~~~

Each rail keeps its baseline as a 20-bit accumulator ``Bacc`` with 8 fractional
bits (``B`` is bits 19:8) and a signed count ``S`` of expected steps not yet absorbed
into the baseline. The reference is ``R = B + S``. Only samples of a rail in SETTLE,
ACQUIRE or ON are judged; samples of a rail in OFF, HOLDOFF or DEAD are ignored.

A sample ``i`` is over threshold when the condition below holds.

.. table:: Over-threshold rule

   ============================================ =================================
   Rail                                         Over threshold when
   ============================================ =================================
   ON, no mask window                           ``i > B + RAIL_DELTA``
   ON with a mask window, SETTLE, ACQUIRE       ``i > R + RAIL_TOL + RAIL_DELTA``
   ============================================ =================================

The count of consecutive over-threshold samples is cleared by every sample under the
limit and by every change to OFF, HOLDOFF or DEAD. It is kept across the start or end
of a mask window. The third consecutive over-threshold sample trips the rail.

In ON without a mask window, a sample under the limit updates the baseline as
``Bacc := Bacc + (((i << 8) - Bacc) >>> RAIL_BASE_SHIFT)`` with an arithmetic shift
(rounding toward minus infinity). Over-threshold samples do not update it, and
nothing else moves it except an accepted acquisition.

Commanded steps
~~~~~~~~~~~~~~~

A commanded step of ``X`` codes reaches a rail in the following cases.

* A change of ``chan_en_req`` bits in the rail's ``RAIL_CHMASK``. ``X`` is the sum of
  ``CHAN_STEP`` of the channels switched on minus that of the channels switched off,
  with ``RAIL_CHMASK`` and ``CHAN_STEP`` taken in the tick of the change.
* RAIL_NOTICE for the rail. ``cmd_value`` is a two's-complement value from -2048 to
  2047, so a notice can announce a load that is removed.
* Both reaching the rail in one tick, which gives the sum.

The channel step passes a three-stage pipeline. The signed step of every switched
channel is registered together with ``RAIL_CHMASK`` in the tick of the change, two
sums of eight channels per rail are formed in the next tick, and they are added in
the tick in which the rail takes the step. A channel step therefore reaches the rail
two ticks later than a RAIL_NOTICE of the same tick.

A step reaches the rail's state as follows.

.. table:: Effect of a commanded step

   ============================ ==============================================================
   Rail                         Effect
   ============================ ==============================================================
   ON, no mask window           ``S := X`` (``B`` is held from now on), mask window of RAIL_MASK_TIME samples
   ON with a mask window        ``S := S + X``, the window restarts with RAIL_MASK_TIME samples
   ACQUIRE                      ``S := S + X``, the acquisition is dropped, and the rail returns to ON
                                (``RAIL_STATUS`` 3) with a new mask window of RAIL_MASK_TIME samples
   SETTLE                       ``S := S + X``, SETTLE lasts at least RAIL_MASK_TIME more samples
   HOLDOFF                      ``S := S + X``
   OFF, DEAD                    ignored
   ============================ ==============================================================

``S`` saturates at -8192 and 8191. A sample and a step in the same tick are applied in
that order, so a step in the tick that completes an acquisition sets ``S := X`` on
top of the new baseline. Note that a channel enabled in the tick a rail is turned on
reaches the rail inside SETTLE as a step of its own, so RAIL_ON_STEP should hold the
load of the channels already enabled before the turn-on.

Turn-on, trip and re-power
~~~~~~~~~~~~~~~~~~~~~~~~~~

The transitions of one rail are listed below in order of priority. Steps are applied
afterwards as described above.

.. table:: Rail transitions

   ================= ======================================= ======================================================
   State             Condition                               Next state and action
   ================= ======================================= ======================================================
   OFF               ``rail_en_req``                         SETTLE, ``Bacc := 0``, ``S := RAIL_ON_STEP``
   SETTLE to ON      trip                                    HOLDOFF for RAIL_HOLDOFF x 64,000 ticks, or DEAD
   SETTLE to ON      ``rail_en_req`` low                     OFF
   SETTLE            RAIL_SETTLE samples judged              ACQUIRE
   ON                mask window of RAIL_MASK_TIME samples   ACQUIRE
   ACQUIRE           16th sample, mean accepted              ON, ``Bacc := sum << 4``, ``S := 0``
   HOLDOFF           hold-off over, ``rail_en_req`` high     SETTLE, log RAIL_REPOWER
   HOLDOFF           hold-off over, ``rail_en_req`` low      OFF
   DEAD              RAIL_CLEAR for the rail                 OFF, trip history cleared, log RAIL_CLEARED
   6, 7              always                                  OFF, log FSM_RECOVER
   ================= ======================================= ======================================================

A trip is the third over-threshold sample or a refused acquisition. It leads to DEAD
when it is the third inside the trip window, and RAIL_TRIP (or ACQUIRE_FAIL) and
RAIL_PERM_OFF are then both logged.

The acquisition sums 16 consecutive samples. The mean ``M`` is the sum shifted right
by 4, and it is accepted when ``R - RAIL_TOL <= M <= R + RAIL_TOL``. The new baseline
keeps the 4 fractional bits of the mean. A refused mean is a trip and is logged as
ACQUIRE_FAIL with the mean as argument instead of RAIL_TRIP. A trip in the sample
that completes an acquisition is logged as RAIL_TRIP only.

The baseline and ``S`` are kept through HOLDOFF, so the rail re-powers with the
reference it had before the trip (the pre-trip baseline plus the steps not yet
absorbed, plus the steps commanded during the hold-off). RAIL_ON_STEP is not added
again at a re-power, because the pre-trip baseline already includes the load the
rail draws once powered. A trip wins over a fall of ``rail_en_req`` judged in the same
tick. The hold-off then ends in OFF.

Timing registers of 0, which the register file refuses, are taken as 1.
RAIL_BASE_SHIFT is taken within 1 to 8.

Trip window
~~~~~~~~~~~

Each rail keeps the ages of its last two trips in second ticks, in saturating 8-bit
counters (255 means no trip). A second tick increments every age below 255. A trip is
the third inside the window when the older age is below RAIL_WINDOW, that is, when
fewer than RAIL_WINDOW second ticks have come strictly between the tick of the trip
before last and the tick of this one. A second tick in the tick of a trip counts for
the older trips only. Otherwise the older age takes the newer one (with that tick's
second tick) and the newer age restarts at 0. Local tick values are never compared,
so the window is unaffected by the local tick rollover and ages saturate after 255 s.

Log entries
~~~~~~~~~~~

Every rail event sets a pending flag of its kind and rail. One pending entry is loaded
into the output register in each tick in which the register is empty or taken, rail
0 first and, within a rail, in the order FSM_RECOVER, RAIL_TRIP, ACQUIRE_FAIL,
RAIL_PERM_OFF, RAIL_REPOWER, RAIL_CLEARED. An event whose flag is still set is
dropped. Every dropped event gives one tick of ``log_drop_pulse``. The drops wait in a
triplicated count of up to 63 and leave one a tick, from the tick after the drop.
``m_log_data`` holds while ``m_log_valid`` is high and ``m_log_ready`` low.

.. table:: Log arguments

   ================= ==============================================
   Entry             Argument
   ================= ==============================================
   RAIL_TRIP         [23:12] the third over-threshold sample, [1:0] rail
   ACQUIRE_FAIL      [23:12] refused mean, [1:0] rail
   RAIL_PERM_OFF     [1:0] rail
   RAIL_REPOWER      [1:0] rail
   RAIL_CLEARED      [1:0] rail
   FSM_RECOVER       [7:0] unit code 2, [9:8] rail
   ================= ==============================================

Verification
~~~~~~~~~~~~

The rail-off bound is proved by k-induction on the whole unit at depth 8 (an
unbounded proof). The harness counts consecutive over-threshold samples of each rail
against the rule above and asserts that ``rail_en`` of the rail is low at most 4
ticks after the strobe of the third. The unit testbench compares every output with a
tick model in every tick and measures the rail-off time of random latch-ups.
