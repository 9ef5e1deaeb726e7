Shared primitives
-----------------

Every unit builds its memories, clock gates, synchronizers, CRCs and triplicated
registers from one library of primitives. The library is plain Verilog-2005 with
one clock (``clk``) and a synchronous active-low reset (``rst_n``). The RAM
wrappers and the clock gate have two versions with the same module name and
ports. The behavioral version is used in simulation, and the version under
``rtl/lib/macro`` maps to IHP SG13G2 cells in synthesis.

SECDED code
~~~~~~~~~~~

``brn_secded_enc`` and ``brn_secded_dec`` implement an extended Hamming code for
any data width ``DATA_W``. The code has r check bits, the smallest r with
2^r >= ``DATA_W`` + r + 1, and one overall parity bit. Both modules are purely
combinational. The codeword widths used in the design are listed below.

======== =========== ==========
DATA_W   Check bits  CODE_W
======== =========== ==========
16       5           22
32       6           39
64       7           72
128      8           137
======== =========== ==========

The codeword is laid out as follows.

=============================== =============================================
Bits                            Content
=============================== =============================================
``[DATA_W-1:0]``                data, unchanged
``[DATA_W+r-1:DATA_W]``         Hamming check bits, check bit j at bit DATA_W+j
``[CODE_W-1]``                  overall parity (XOR of all other bits)
=============================== =============================================

In Hamming numbering, check bit j sits at position 2^j and the data bits take
the remaining positions 3, 5, 6, 7, 9 and so on in ascending order of data bit.
Check bit j is the XOR of the data bits whose position has bit j set. The three
functions of this geometry (``check_bits``, ``data_position`` and ``check_mask``)
are defined once, in the include file ``brn_secded.vh``, which the encoder, the
decoder and both ECC RAM wrappers include in their module bodies. The
all-zero data word encodes to the all-zero codeword, which is the word every ECC
memory is initialized to.

The decoder forms the syndrome s from the check bits and the parity p over the
whole codeword. Its outputs follow the table below.

============================= ============= ================= =====================
Condition                     ``corrected`` ``uncorrectable`` ``data``
============================= ============= ================= =====================
s = 0, p = 0                  0             0                 as stored
p = 1, s from 0 to DATA_W+r   1             0                 single error repaired
s != 0, p = 0                 0             1                 not valid
p = 1, s past DATA_W+r        0             1                 not valid
============================= ============= ================= =====================

A single flipped bit, wherever it is in the codeword, is always corrected and
every double error is flagged uncorrectable. Three or more errors can be
miscorrected, as with any SECDED code.

RAM wrappers
~~~~~~~~~~~~

``brn_ram_1p`` has one port and ``brn_ram_2p`` has a read-only port A and a
read/write port B. Both read synchronously with a latency of one cycle. The read
data appears in the cycle after the read and holds until the next read on that
port, so writes and idle cycles leave it unchanged. The ports are listed below.

==================== ==== ==================================================
Port                 Dir  Description
==================== ==== ==================================================
``cs``               in   one-port select (``brn_ram_1p``)
``we``               in   write when ``cs`` is asserted, else read
``addr``             in   word address, ``ADDR_W`` bits
``wdata``            in   write data, ``WIDTH`` bits
``rdata``            out  read data, valid the cycle after ``cs && !we``
``a_rd_en``          in   port A read (``brn_ram_2p``)
``a_rd_addr``        in   port A address
``a_rd_data``        out  port A data, valid the cycle after ``a_rd_en``
``b_cs``, ``b_we``   in   port B select and write enable
``b_addr``           in   port B address
``b_wdata``          in   port B write data
``b_rdata``          out  port B data, valid the cycle after ``b_cs && !b_we``
==================== ==== ==================================================

A read on port A and a write on port B to the same address in one cycle return
the old word on port A (read-first). The behavioral memory array is named
``mem`` so that testbenches can reach every word through public signal access.

The synthesis version keeps arrays of at most 4,096 bits in flops. Larger arrays
are tiled in width over the macros below. Unused data columns are written with
zero and ignored on read, unused address bits are tied low, and the BIST pins
are tied off.

=================================== ============================================
Geometry                            Implementation
=================================== ============================================
one port, up to 64 words            ``RM_IHPSG13_1P_64x64`` tiles
one port, up to 256 words, <= 48 b  one ``RM_IHPSG13_1P_256x48``
one port, up to 256 words, wider    ``RM_IHPSG13_1P_256x64`` tiles
one port, up to 512 words           ``RM_IHPSG13_1P_512x64`` tiles
one port, up to 1,024 / 2,048 words ``RM_IHPSG13_1P_1024x64`` / ``2048x64`` tiles
two ports, 65 to 1,024 words        ``RM_IHPSG13_2P_<depth>x<8, 16 or 32>`` tiles
any other geometry                  flops
=================================== ============================================

For example, the 512 x 640 network memory becomes ten 512x64 macros, and a
128 x 39 or 256 x 39 memory becomes one 256x48 macro. Macro port A of a two-port
macro only reads. The behavioral model and the kit's functional two-port model
both read first on a same-address collision.

ECC RAM wrappers
~~~~~~~~~~~~~~~~

``brn_ecc_ram_1p`` and ``brn_ecc_ram_2p`` put the SECDED code around a RAM
wrapper and add zero initialization and a scrub port. The ports of the one-port
wrapper are listed below.

=========================== ==== =====================================================
Port                        Dir  Description
=========================== ==== =====================================================
``init_done``               out  initialization complete, stays high until reset
``s_req_valid``             in   functional request
``s_req_ready``             out  equal to ``init_done``
``s_req_we``                in   write (1) or read (0)
``s_req_addr``              in   word address
``s_req_wdata``             in   write data, ``DATA_W`` bits
``rsp_valid``               out  read response, exactly two cycles after the read
``rsp_data``                out  corrected read data
``rsp_corrected``           out  a single error was corrected and this read took the write-back
``rsp_uncorrectable``       out  the word has an uncorrectable error
``s_scrub_valid``           in   scrub read request
``s_scrub_ready``           out  scrub read granted
``s_scrub_addr``            in   word to scrub
``scrub_rsp_valid``         out  scrub result, exactly two cycles after the grant
``scrub_rsp_addr``          out  word the result belongs to
``scrub_rsp_corrected``     out  single error found, write-back scheduled
``scrub_rsp_uncorrectable`` out  uncorrectable error found, no write-back
``scrub_waiting``           out  scrub access blocked by a functional request
``scrub_urgent``            out  the next cycle must be left free for the scrub
``cs_active``               out  RAM chip select, for activity counting
=========================== ==== =====================================================

The two-port wrapper has a read-only port A (``a_rd_en``, ``a_rd_addr``,
``a_rsp_valid``, ``a_rsp_data``, ``a_rsp_corrected``, ``a_rsp_uncorrectable``)
with the same two-cycle latency. Its port B carries the functional writes
(``s_wr_valid``, ``s_wr_ready``, ``s_wr_addr``, ``s_wr_data``), the
initialization, the scrub reads and the write-backs. It reports ``a_cs_active``
and ``b_cs_active``. Port A has no ready signal. A port A read before
``init_done`` is dropped and gets no response.

**Initialization.** While ``rst_n`` is low the RAM is not selected and every
ready output is low. From the first cycle after reset the wrapper writes the
zero codeword to one word per cycle, from address 0 up to ``DEPTH``-1, and
``init_done`` rises in cycle ``DEPTH`` after reset. A request presented during
initialization waits and is accepted in the first cycle with ``init_done``.

**Reads.** A functional read accepted in cycle t is presented to the RAM in
cycle t. The raw codeword leaves the RAM in cycle t+1 and is registered, and the
decoded result is valid in cycle t+2. Requests are accepted every cycle after
initialization, so reads and writes run at full rate.

============ ================================================================
Cycle        Event
============ ================================================================
t            request accepted, RAM selected
t+1          RAM output valid, registered at the end of the cycle
t+2          ``rsp_valid`` (or ``scrub_rsp_valid``) with decoded data and flags
t+3 or later write-back, in the first cycle without a functional request
============ ================================================================

**Scrub.** Functional requests always win the port. ``s_scrub_ready`` is high
only in a cycle without a functional request (``s_req_valid`` or
``s_wr_valid`` low), after initialization, and while no earlier scrub read or
its write-back is outstanding, so one scrub access is in flight at a time. Note
that ``s_scrub_ready`` depends combinationally on the functional valid. A scrub
read that finds a correctable error writes the corrected codeword back in the
first cycle from t+3 on without a functional request. Uncorrectable words are
reported and never written back.

A functional write to the scrubbed address accepted after the scrub read
(cycle t+1 or later) and before the write-back cancels the write-back, so the
newer data is never overwritten. A write to any other address does not affect
it. A functional read of the scrubbed word before the write-back returns the
corrected data with ``rsp_corrected`` low, because the scrub reports the error.

**Write-back of functional reads.** The wrapper has one write-back slot, which
holds the address and corrected data of one word. A corrected scrub read loads it
as described above. A functional read accepted in cycle t whose response in cycle
t+2 is corrected loads it too, when all of the following hold:

* no write-back is pending and no scrub read is granted in cycle t, t+1 or t+2,
* the word was not written after the read, that is in cycle t+1 or t+2, and on
  the two-port wrapper also on port B in cycle t (read-first).

Exactly the read that loads the slot has ``rsp_corrected`` (``a_rsp_corrected``)
high. Every other read returns the corrected data with the flag low. The
write-back of a functional read follows the scrub write-back rules: it is made in
the first cycle from t+3 on without a functional request (``s_req_valid`` or
``s_wr_valid``), a functional write to the word before then cancels it, and
``scrub_waiting`` and ``scrub_urgent`` cover it as they cover a scrub
write-back. No scrub read is granted while the slot is taken.

With ``SCRUB_EN`` = 0 the slot is never loaded, and every corrected response has
``rsp_corrected`` high.

``scrub_waiting`` is high in a cycle where a functional request holds the port
while either a write-back is pending or a scrub request could otherwise be
granted. It is combinational from the functional valid, so an owner that yields
a cycle must register it first.

**Waiting bound.** ``scrub_urgent`` is a register. It is high in cycle c+1 when
``scrub_waiting`` was high in each of the ``BRN_SCRUB_MAX_WAIT`` (16) cycles
c-15 to c. In a cycle with ``scrub_urgent`` high the owner must present no
functional request (``s_req_valid`` of the one-port wrapper, ``s_wr_valid`` of
the two-port wrapper), so the waiting scrub read or write-back takes that
cycle, and ``scrub_urgent`` is low again in the next cycle. A scrub read
therefore waits at most 16 cycles for the port, and a write-back at most 16
cycles after it is due. An owner whose functional requests never fill 16
consecutive cycles can leave ``scrub_urgent`` unconnected. A functional request
presented while ``scrub_urgent`` is high still wins the port, and the checker
flags it.

With ``SCRUB_EN`` = 0, ``s_scrub_ready``, ``scrub_waiting``, ``scrub_urgent``
and the scrub responses are held low.

A reset in mid-operation drops every outstanding response and write-back and
starts a new initialization pass.

Error counting
~~~~~~~~~~~~~~

Every unit counts the corrected flags of its memories (``rsp_corrected``,
``a_rsp_corrected`` and ``scrub_rsp_corrected``) as ``fn_corrected`` and
``scrub_rsp_corrected`` for the scrub unit. The unit registers ``fn_corrected`` and
``fn_uncorrectable`` once more at its output in a ``brn_err_report``, so they come one
tick after the flags of its memories. With the write-back slot above, a
single upset of one word is flagged once, by the first read that finds it, and
the word is written back. The outcomes for an upset of word ``a`` are listed
below.

.. table:: Corrected flags of one single-bit upset

   ================================================ =========================================
   Case                                             Flags
   ================================================ =========================================
   first functional read of ``a``, slot free        1 (functional), write-back of ``a``
   later reads of ``a`` up to the write-back, and   0
   reads in flight while the write-back is made
   scrub read of ``a`` after the write-back         0, the word is clean
   scrub read of ``a`` first, functional reads      1 (scrub), functional reads 0
   before its write-back
   functional read of ``a`` while the slot holds    0, the word stays damaged and the next read
   another word or a scrub read is in flight        or the scrub read that finds it flags it
   functional write to ``a`` before the write-back  the flag stands, the write-back is
                                                    cancelled and the written data is kept
   read of ``a`` while a write to ``a`` is made     0, the write replaced the upset word
   ================================================ =========================================

An upset in a word that is rewritten before any read finds it is never counted.
Uncorrectable words are never written back, and every uncorrectable response is
flagged. The owner rewrites such a word or stops reading it (see the unit
sections), and the two-bank table below counts it once until it is rewritten.

The slot is loaded only by a read that found an upset, so write-backs come at the
rate of the upsets found, and at most one every two cycles in one memory. A
write-back waits for a cycle without a functional request, and the waiting bound
gives it one cycle after 16 waiting cycles. The cost of one upset to the owner is
therefore at most one cycle in which its request waits, and no access is dropped.

**Two-bank table.** ``brn_table_2bank`` holds ``MEMS`` two-port wrappers read
together on port A. Its ``fn_corrected`` output is the number of memories that
flagged a corrected word in the response of the previous cycle, saturated at 7.
Its ``fn_uncorrectable`` output counts an uncorrectable word at the first read
that finds it and not again until a configuration write to the word is taken
(cleared two cycles after the write, so that a read beside the write is not
counted twice). Both counts leave a ``brn_err_report``, and the map of the words
already counted is a triplicated register written in every cycle. Configuration
writes to a memory whose scrub access or write-back has waited 16 cycles are held
for one cycle (``wr_ready`` low).

FIFO
~~~~

``brn_fifo`` is a first-word-fall-through FIFO of ``DEPTH`` words on flops.
``m_valid`` is high whenever the FIFO holds a word and ``m_data`` is the oldest
word. ``count`` is the number of stored words and must be ``COUNT_W`` bits wide
enough to hold ``DEPTH``.

``s_ready`` is a registered not-full flag. A full FIFO does not accept a word in
the cycle it pops one, so ``s_ready`` never depends on ``m_ready``. A FIFO of two
or more words sustains one transfer per cycle in and out, and a one-word FIFO
moves one word every second cycle. ``s_ready`` is low while ``rst_n`` is low and
in the first cycle after reset.

Both pointers return to slot 0 in every cycle in which the FIFO becomes or stays
empty. This changes nothing in operation, because an empty FIFO holds no word.
After an upset in a pointer the words come out in the wrong order only until the
FIFO next empties, and an upset in the count is repaired the same way, at the
cost of at most ``DEPTH`` words lost or repeated.

With ``TMR`` = 1 the write pointer, the read pointer, the count and the registered
not-full flag are each held in a triplicated register (``brn_tmr_reg``) that
reloads all copies from the vote in every cycle. An upset in one copy then never
changes the FIFO's behaviour, and the copies agree again in the next cycle. The
default, ``TMR`` = 0, keeps single registers. The shaper's result queues use
``TMR`` = 1.

Clock gate
~~~~~~~~~~

``brn_clock_gate`` holds (``enable`` OR ``force_on``) in three latches, each
transparent while ``clk`` is low, and gates ``clk`` with each of them. ``gclk`` is
the majority of the three gated clocks, so in normal operation ``gclk`` = ``clk``
AND the latched enable. Changes of the enables while ``clk`` is high take effect
from the next rising edge. The synthesis version is built of three ``sg13g2_lgcp_1``
cells and the majority gate. Its latches are the only latches in the design.

The three latches are loaded from the same enable in every low phase, so the three
gated clocks rise and fall together. The majority is positive unate, so it gives no
glitch while they switch. A latch upset in either phase is outvoted, and the latch is
loaded again in the next low phase, so one upset moves no edge of ``gclk``. With a
single latch, an upset of a closed gate while ``clk`` is high would give the unit an
extra rising edge in mid-period. The three cells have the same inputs and must not be
merged by synthesis.

Synchronizer
~~~~~~~~~~~~

``brn_sync`` is a chain of ``STAGES`` flops per bit of ``WIDTH``, reset to
``RESET_VALUE``. A change of ``d`` appears on ``q`` ``STAGES`` cycles later.
``RESET_VALUE`` is ``WIDTH`` bits wide and should be given as a sized constant.

CRC-32
~~~~~~

``brn_crc32`` computes one combinational CRC-32 update of ``DATA_W`` bits (8 and
32 are used) with the reflected polynomial 0xEDB88320 of zlib. Data bit 0 is
shifted in first, so a 32-bit word carries the byte stream in little-endian
order (``data[7:0]`` first). The caller keeps the CRC register, starts it at
0xFFFFFFFF, and sends the inverted final value.

TMR register
~~~~~~~~~~~~

``brn_tmr_reg`` holds three copies (``copy_a_reg``, ``copy_b_reg``,
``copy_c_reg``) of a ``WIDTH``-bit register, reset to ``RESET_VALUE``. Every
cycle each copy loads ``wdata`` when ``we`` is high and the bitwise majority of
the three copies otherwise. ``q`` is the majority, so an upset in one copy never
changes ``q`` and is repaired on the next clock edge. ``mismatch`` is high while
any copy differs. The copies and the voter carry ``keep`` and ``dont_touch``
attributes so that synthesis does not merge them.

Error report
~~~~~~~~~~~~

``brn_err_report`` holds the registered ``fn_corrected`` and ``fn_uncorrectable``
counts of a unit or a table. Each count is a ``brn_tmr_reg`` of ``WIDTH`` bits, reset
to 0 and written in every cycle in which ``we`` is high, so each output is its input of
the last such cycle, as from a plain register. An upset in one copy never changes an
output, and the copy is repaired on the next clock edge. Every unit ties ``we`` high,
except the configuration engine, which clocks its report from the free-running clock
and writes it in the ticks of its gated clock. The ports are listed below.

====================== ==== ========= ==================================================
Port                   Dir  Width     Description
====================== ==== ========= ==================================================
``clk``                in   1         clock
``rst_n``              in   1         synchronous reset, active low
``we``                 in   1         write enable
``corrected_next``     in   ``WIDTH`` corrected count of this cycle
``uncorrectable_next`` in   ``WIDTH`` uncorrectable count of this cycle
``corrected``          out  ``WIDTH`` corrected count of the last written cycle
``uncorrectable``      out  ``WIDTH`` uncorrectable count of the last written cycle
====================== ==== ========= ==================================================

``WIDTH`` is ``BRN_ERR_COUNT_W`` (3) by default. The network unit reports its three
memory kinds through one instance of three times that width.

Lost-entry count
~~~~~~~~~~~~~~~~

Every unit with an event-log port keeps one entry waiting at the port. Entries
that find it taken, and all but one of the entries raised in the same tick, are
lost, and each lost entry must reach the ``LOG_DROPPED`` count. ``brn_log_drop``
holds the number of lost entries that have not yet been reported and sends them
out as ``log_drop_pulse``, one a tick. Its parameters are listed below.

=========== ======= ==========================================================
Parameter   Default Meaning
=========== ======= ==========================================================
``COUNT_W`` 6       width of the waiting count
``LOST_W``  3       width of ``lost``, at most ``COUNT_W``
``TMR``     0       1 keeps the count in a ``brn_tmr_reg``
=========== ======= ==========================================================

In every tick the count c becomes c + ``lost`` - ``log_drop_pulse``, and
``log_drop_pulse`` is high exactly while c is not zero. A sum past
2^``COUNT_W`` - 1 leaves the count at 2^``COUNT_W`` - 1, so a burst of losses
larger than that is under-reported by the excess but never wraps to a small
count. After the losses stop, the pulse stays high for exactly c ticks. The
count resets to zero. With ``TMR`` = 1 the count is triplicated and voted as
in the TMR register, so an upset in one copy never changes a pulse. The units
use a 6-bit count, and the supervisor uses the triplicated version so that all
of its state stays voted.

Checkers
~~~~~~~~

Bound checkers attach to every ``brn_fifo``, ``brn_log_drop`` and ECC RAM
instance. Each rule below is a concurrent assertion and is disabled while
``rst_n`` is low. The ECC RAM checker also serves the classifier's network
memory, which has a port timing of its own. There it checks the write-back rules
only, and a free cycle is a side slot without a row write.

=============== =================================================================
Block           Rules
=============== =================================================================
``brn_fifo``    no push accepted when full, ``m_valid`` exactly when not empty,
                count within ``DEPTH`` and following push and pop, output word
                held until taken, a word pushed into an empty FIFO appears next
                cycle, source word held with ``s_valid`` until taken
ECC RAMs        no request, scrub or read accepted before ``init_done``,
                ``init_done`` never falls, response exactly two cycles after each
                read and never otherwise, scrub response with its address two
                cycles after each grant, scrub only in a cycle without a
                functional request, write-back only of the word in the slot
                (loaded by a corrected scrub read or a flagged functional read),
                never after a functional write to it, never beside a functional
                request, and always in the first free cycle, a functional read
                flagged only with the slot free, no scrub read in flight and its
                word not written since the read, no scrub read while the slot is
                taken, ``scrub_urgent`` exactly after 16 waiting cycles, and no
                functional request while ``scrub_urgent`` is high
Log-drop count  ``log_drop_pulse`` exactly while the count is not zero, and
                the count equal to the saturated sum of the last tick
=============== =================================================================
