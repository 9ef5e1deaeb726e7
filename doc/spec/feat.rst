Feature extraction details
--------------------------

``brn_feat`` turns one classified event at a time into the 128-bit feature vector
and the 108-bit raw record of the Feature extraction section. The work is split in
two stages that overlap, so one event gains its channels while the event before it
is compared with the thermometer levels. ``brn_feat`` holds the channel loop, the
GAIN table and the multiplier. ``brn_feat_thermo`` holds the energy sums, the log
codes, the THERMO table, the compares and the output register, and
``brn_feat_thermo_lane`` is one lane of the THERMO table.

Ports
~~~~~

The ports of ``brn_feat`` are listed below. Ports that the unit interfaces do not
list are marked as added.

.. table:: brn_feat ports

   ========================= === ====== ==============================================================
   Port                      Dir Width  Function
   ========================= === ====== ==============================================================
   clk_free, rst_n           in  1, 1   free-running clock, synchronous reset
   gate_request              in  1      enable of the feature clock gate
   init_done                 out 1      GAIN and THERMO tables initialized
   busy                      out 1      the unit holds work (gate request)
   s_evt_valid, _ready       --  1, 1   events from ``brn_coinc``
   s_evt_data                in  313    event, layout of the unit interfaces
   m_feat_valid, _ready      --  1, 1   feature records to ``brn_bnn``
   m_feat_data               out 542    {active[15:0], raw[363:0], features[127:0], tag[33:0]}
   m_feat_table_ue           out 2      with ``m_feat_data``: a GAIN (bit 0) or THERMO (bit 1) word read for the event failed (added)
   chan_active               in  16     enabled channels
   cfg_wr_*                  --  --     configuration write bus, tables 4 and 5
   ========================= === ====== ==============================================================

The unit is clocked by the output of its own clock gate, which gates ``clk_free`` with
``gate_request`` and is forced on while ``rst_n`` is low.

The unit also has the scrub client ports of memory kind 3 and the ``param_ue`` output, with the names, widths and timing of the Ingress details
section.

Processing
~~~~~~~~~~

An event is taken when the channel loop is idle. The hit mask is the member mask
ANDed with ``chan_active`` of the transfer tick, and only that masked mask is used
afterwards (sums, vector bits 114 to 127, raw record). ``chan_active`` of the
transfer tick is also kept with the event and sent as ``active`` in bits 541:526 of
the record, from which the classifier builds the care mask of the anomaly network.
A channel change after the transfer tick never reaches the record, so every hit bit
of the record is set in its ``active``.

The channel loop visits the masked channels 0 to 13 in ascending order, one a
tick, and skips the others, whose ``e_c`` is 0. Each visit reads the GAIN word of
the channel in the event's bank. The one 16x16 multiplier is pipelined as
register in, multiply, register out. GAIN is taken as unsigned Q4.12.

.. table:: Channel pipeline

   ====== ===============================================================
   Tick   Work
   ====== ===============================================================
   t      GAIN read of channel c
   t+2    decoded GAIN and OFFSET and the height of c registered
   t+3    product ``h_c GAIN_c`` registered
   t+4    ``e_c`` = product >> 12 plus OFFSET, clamped to 0 to 65535
   t+5    ``e_c`` added into E0 (channels 0 to 5) or E1 (6 to 11), or stored as E2 or E3
   ====== ===============================================================

When the last sum is in, the event moves to the second stage, which forms
``E4 = min(E0 + E1, 2^19 - 1)`` and ``E5 = min(E0 + E1 + E2 + E3, 2^19 - 1)``, the
same value as saturating E4 first, and then the six log codes. The log code uses
the leading one of the 19-bit energy and the four bits below it, zero-filled, so
it lies between 0 and 304. A level of 305 or more never sets its bit, and a level
of 0 always does.

The THERMO table is read in eight lanes at once. Table word ``w`` (levels ``2w``
and ``2w + 1``) sits in lane ``w mod 8`` at address ``{bank, w / 8}``. Eight reads
cover the 57 words, and every returned word is compared with the log code of the
energy its two levels belong to. Lanes 1 to 7 have no word at address 7, and
their results there are ignored.

.. table:: Feature unit timing

   ========================================================== ==============================
   Item                                                       Value
   ========================================================== ==============================
   transfer to ``m_feat_valid``, N gained channels (N >= 1)   N + 20 ticks
   transfer to ``m_feat_valid``, no gained channel            15 ticks
   events back to back, N >= 7                                one every N + 7 ticks
   events back to back, N < 7                                 one every 14 ticks
   ========================================================== ==============================

The worst case is therefore one event every 21 ticks, far inside the 146 ticks of
the classifier. The output register holds its record while ``m_feat_ready`` is
low, and the unit then fills both stages and stops taking events.

Tables
~~~~~~

The GAIN table is a 32-word ECC flop array, word ``{bank, c}`` with GAIN in bits
15:0 and OFFSET in bits 31:16. The THERMO table is eight 16-word ECC flop arrays
of 18 data bits, each word holding bits 8:0 and 24:16 of the written word. Table
addresses on the write bus are word indices within the table, 0 to 15 for GAIN
and 0 to 56 for THERMO. Writes to higher addresses are accepted and dropped.
``cfg_wr_ready`` is high for tables 4 and 5 once the tables are initialized, so
each write takes one tick.

An uncorrectable GAIN or THERMO word read for an event sets the matching bit of
``m_feat_table_ue`` with that event's record. The unit has no event log, so the
classifier ends the event as RELOAD, logs ``TABLE_UE`` and pauses the bank for a reload
of region 0. The vector and the log codes of such an event are not defined.

Scrub client
~~~~~~~~~~~~

Both tables are instances of the two-bank table primitive and follow the scrub client
rules of the Ingress details section. The client has 160 words, mapped as below.

.. table:: Feature scrub address map

   ============== ===================================================
   ``a``          Word
   ============== ===================================================
   0 to 31        GAIN word ``a``, that is ``{bank, c}``
   32 to 159      THERMO lane ``a[7:4] - 2``, word ``a[3:0]``, that is ``{bank, w / 8}``
   160 and above  none, answered with no flag set
   ============== ===================================================

A corrected word counts once per upset and is written back by the table, and an
uncorrectable word counts once until it is rewritten (two-bank table in the section on
the shared primitives).
The first functional read of a bad word and every uncorrectable scrub response raise the
bit of ``param_ue`` of the bank of the word, and the classifier pauses that bank and
requests a reload of region 0. The event that read the word is also flagged in its
record, as above. The gate request of the unit must include ``s_scrub_valid``, and
``busy`` stays high for three ticks after a scrub request is taken, which covers the
response and the write-back.

Recovery and activity
~~~~~~~~~~~~~~~~~~~~~

The channel loop (idle, reading, draining) and the second stage (six steps) return
to idle from an illegal encoding. The event they hold is lost without a record.

The compare step of the second stage waits for the response to THERMO word 7, which
comes in its ninth tick. A read sequence cut short by an upset would hold the step,
so the step ends after 16 ticks and the event goes on with the levels compared so
far. Only the class of that event can be wrong. It is not flagged as a table error,
because that would pause its bank for a reload.
``busy`` is high during initialization and while either stage or the output
register holds an event, or a GAIN read is in flight.
