Anomaly network details
-----------------------

``brn_anom`` runs the anomaly network of section 7.6 for every event whose classifier
pass starts with the anomaly enable of its bank set. It owns the anomaly memory and the
ANOMALY table, reads one memory row a tick through its own XNOR and popcount lanes, and
returns one result per start to the classifier in pass order. It never holds up the
classifier, which starts it, takes its results and owns every reload request.

Ports
~~~~~

The ports of ``brn_anom`` are listed below.

.. table:: brn_anom ports

   ========================= === ====== ===============================================================
   Port                      Dir Width  Function
   ========================= === ====== ===============================================================
   clk_free, rst_n           in  1, 1   free-running clock, synchronous reset
   gate_request              in  1      enable of the anomaly clock gate
   init_done                 out 1      anomaly memory initialized
   busy                      out 1      the unit holds work (gate request)
   s_start_valid, _ready     --  1, 1   start of a pass from ``brn_bnn``
   s_start_data              in  268    {threshold[7:0], pass[2:0], bank, care[127:0], features[127:0]}
   m_result_valid, _ready    --  1, 1   results to ``brn_bnn``, in pass order
   m_result_data             out 13     {uncorrectable, flag, score[7:0], pass[2:0]}
   cancel_valid, cancel_pass in  1, 3   cancel the pass or the held result of that number (no ready)
   ue_valid                  out 1      an uncorrectable anomaly row was found (no ready)
   ue_from_pass, ue_bank     out 1, 1   found by a pass read (1) or by the scrub (0), and its bank
   ue_row                    out 6      its row, region ``18 + row / 8``
   recover_pulse             out 1      the sequencer left an illegal state
   cfg_wr_*                  --  --     configuration write bus, table 9
   s_scrub_valid, _ready     --  1, 1   scrub client 10
   s_scrub_addr              in  12     memory word ``a[6:0]`` = ``{bank, row}``
   scrub_rsp_valid           out 1      response, two ticks after the request is taken
   scrub_rsp_corrected       out 1
   scrub_rsp_uncorrectable   out 1
   fn_corrected              out 3      functional reads that corrected a row, registered
   fn_uncorrectable          out 3      functional reads that found a row uncorrectable, registered
   sram_select               out 1      anomaly memory chip select of the tick before (``sram_select`` bit 3)
   ========================= === ====== ===============================================================

The unit is clocked by the output of its own clock gate, which gates ``clk_free`` with
``gate_request`` and is forced on while ``rst_n`` is low.

``ue_valid``, ``ue_from_pass``, ``ue_bank``, ``ue_row`` and ``recover_pulse`` leave
registers, so no input of the unit reaches them in the same tick. The classifier
logs what the unit finds: ``WEIGHT_UE`` with bit 9 set for a report from a pass and
``FSM_RECOVER`` with the unit code 10 for ``recover_pulse``. A report from the scrub
is logged by the scrub unit only.

Pass
~~~~

A start is taken in the tick the classifier starts the pass of the same event (tick
S). The pass reads the rows of the start's bank in order, one row a tick from S + 1:
encoder rows 0 to 31, then decoder rows 0 to 31 (memory rows 32 to 63). Encoder row
``n`` gives hidden bit ``h_n = (pc >= TH0[14:0]) XOR TH0[15]``, with ``pc`` the XNOR
popcount of the row's 128 weights and the feature vector. Decoder row ``k`` adds
``XNOR(h_k, w_kj)`` to lane counter ``j`` for every output ``j``, so each of the 128
lane counters ends between 0 and 32. Decoder row ``k`` needs only ``h_k``, which is
ready long before it, so no bubble separates the two layers. Once the last decoder row
is counted, output ``j`` is ``x_hat_j = (cnt_j >= TH[14:0]) XOR TH[15]``, with ``TH``
the threshold ``TH(j mod 4)`` of decoder row ``j / 4``. The score is the popcount of
``(x XOR x_hat) AND care`` and the flag is ``score >= threshold``.

.. table:: Pass timing, S the tick the start is taken

   ==================================================== ====================
   Item                                                 Tick
   ==================================================== ====================
   encoder row 0 read                                   S + 1
   decoder row 31 read                                  S + 64
   next start can be taken, no result held              S + 65
   result offered, no tick taken by a write or scrub    S + 71
   ``ue_valid`` of a failed row read in tick t          t + 3
   result of a pass whose row read in tick t failed     t + 7
   ==================================================== ====================

Every tick that a table write or a scrub access takes from the pass delays the rows
after it, and so the result, by one tick. The write-back of a corrected row that the
pass itself found counts as such an access, so it delays the result when it falls due
while the pass still reads (a corrected row 45 or earlier). Since such an access waits
at most 16 ticks and then takes one tick, a pass takes at most 143 ticks from S to its
result even with a table write or scrub access in every sixteenth tick.

``s_start_ready`` is high when initialization has ended, the sequencer is idle (no row
of a pass is still to be read), and the results held plus the results still in the
pipeline are fewer than two. A result is in the pipeline from the read of its pass's
decoder row 31, or from the decode of its failed row, until it enters the buffer, and
rows dropped in the current tick no longer count. Once high, the ready stays high until
a start is taken, so in steady state it is high at every start. The start's pass number,
threshold, bank, care mask and features are kept with the pass until its result is
offered, and a pass may start while the previous one is still in the pipeline.

Results
~~~~~~~

Results enter a two-entry buffer in pass order and the oldest is offered on
``m_result``. A result of a pass that read an uncorrectable row has
``uncorrectable`` set, ``flag`` and ``score`` 0. A failed row read in tick t is decoded
in tick t + 2, and the pass reads no row from tick t + 3 on. The rows it read in ticks
t + 1 and t + 2 are dropped, and the failed row goes on through the pipeline alone, so
its result keeps its place in pass order and is offered in tick t + 7, no later than
the result the pass would have made without the error.

A result is dropped when it has been held 256 ticks since it entered the buffer, so a
result that the classifier never takes frees the buffer and the gate. The classifier
takes every result in the tick it is offered unless its own result register holds the
result of the event in its pass, so only an upset leaves a result here for long. Entries
leave the buffer only by being taken, by this drop or by a cancel, so the results left
keep their order.

A cancel names a pass number. In the tick after it, a pass of that number that is
still reading rows reads no further row, its rows in the pipeline are dropped, and a
held result of that number is removed and is no longer offered in that tick. A cancel
of a number that is neither running nor held is ignored. A result that enters the
buffer in the tick of its cancel is removed in the tick after. An uncorrectable report
of a row read before the cancel still stands, because a pass read found the word failed
and its region must be reloaded.

A result that finds both entries held and neither leaving is dropped. The start ready
rules this out, so only an upset pass can cause it.

Memory
~~~~~~

The anomaly memory is one 209-bit one-port RAM of 128 words, which synthesis builds
from four 256x64 macros. Word ``64 b + r`` holds row ``r`` of bank ``b``. Each word holds
two SECDED codewords, which the decoders correct on their own. The memory is the
instance ``u_anommem`` of ``brn_row_mem``, whose array is ``u_ram.mem``. A row is uncorrectable
when either codeword is.

.. table:: Anomaly memory word

   ============= =======================================================
   Bits          Content
   ============= =======================================================
   136:0         weights 0 to 127, (137,128) codeword
   208:137       ``TH3 TH2 TH1 TH0`` (TH0 in the low bits), (72,64) codeword
   ============= =======================================================

After reset every word is written with the zero codeword, one a tick from the second
tick after reset, so ``init_done`` rises 129 ticks after reset ends. The memory output
is registered before the decoders, and the decoded row is registered before the lanes.

Rows arrive on the write bus as table 9 at address ``{row[7:0], word[4:0]}``. Words 0 to
3 carry weights ``32w`` to ``32w + 31`` and words 4 and 5 carry ``TH0 | TH1 << 16`` and
``TH2 | TH3 << 16``. The words collect in a row buffer, and word 5 starts the write of
row ``{cfg_wr_bank, row}``. Until that write has its port tick, ``cfg_wr_ready`` stays
low for table 9. Words 6 to 31 of a row, and every word of rows 64 to 255, are accepted
and dropped.

Reads of a pass own the memory port. A row write, a scrub read or a scrub write-back
takes the first tick without a read. When it has waited 15 ticks behind reads, the next
tick is given to it and the pass stalls for one tick. The scrub port follows the scrub
rules of the shared ECC wrappers: one access in flight, a response two ticks after the
grant with the row's corrected and uncorrectable flags, and a write-back of a corrected
row only when neither codeword is uncorrectable and no write to that row came after the
read. A pass read that finds a corrected row loads the same write-back slot. A scrub
read is not granted while that slot is taken, so a scrub read that meets a write-back
waits for the write-back's own port tick first and is granted at most 32 ticks after
it is presented, inside the 64-tick client bound of the scrub section. Only bits
6:0 of ``s_scrub_addr`` are decoded, since the scrub asks for no word past 127.

Errors
~~~~~~

A corrected row is counted once per upset, by the first read that finds it, and is
written back. When that read is a pass read, it counts in ``fn_corrected``. When it is a
scrub read, it is reported on the scrub response, and the scrub unit counts it. An
uncorrectable row found by a pass read counts at every such read in
``fn_uncorrectable``, including the reads dropped behind a failed row or by a cancel.
Both counts come one tick after the decode.

Every uncorrectable row found by a pass read or by the scrub raises ``ue_valid`` with the
row and bank in the tick after the decode, apart from the result. The classifier
pauses the bank and requests region ``18 + row / 8`` under the rules of the classifier
section, so the bank is paused long before the next event of that bank can start
(that start comes at least 143 ticks after the failing pass started).

Sequencer recovery
~~~~~~~~~~~~~~~~~~

The pass sequencer has three states, encoded as idle (0), encoder (1) and decoder (2).
The fourth encoding returns it to idle and raises ``recover_pulse`` in the next tick.
The rows in the pipeline that carry the sequencer's pass number are dropped, so that
pass makes no result, and the classifier counts its event without the flag and logs
``ANOM_MISSED``. The result buffer needs no recovery, because every entry is dropped
within 256 ticks.

The row write pending flag of the table 9 row buffer is a triplicated register, because
an upset that set it would write the buffer over a good row. The error report
(``fn_corrected``, ``fn_uncorrectable``) is triplicated as in every unit with a memory.

Activity
~~~~~~~~

``busy`` is high during initialization and whenever the unit holds a pass, a result, a
registered cancel, a pending report or pulse, a row write, a scrub access or response
still due (three ticks after the grant), or a select output high. ``brn_top`` ORs it
with ``s_start_valid``, ``cancel_valid``, ``cfg_wr_valid`` and the scrub request of kind
10 into the gate request of the anomaly clock.
``sram_select`` is high in the tick after every tick with an anomaly memory access
(initialization, row read, row write, scrub read, write-back).
