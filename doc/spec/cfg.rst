Configuration engine details
----------------------------

The configuration engine ``brn_cfg`` reads images from the SPI NOR flash, writes
them into the table banks over the configuration write bus, checks every CRC on
the way and reports the outcome to the system unit. It holds ``busy`` high while it
has work. It is built from the modules below.

.. table:: Modules of the configuration engine

   ================ ===============================================================
   Module           Function
   ================ ===============================================================
   brn_cfg          sub-block wiring, long-lived state, log and register outputs
   brn_cfg_jobs     boot, stage and region reload sequences
   brn_cfg_load     image read and safe-set write of a boot or stage
   brn_cfg_upload   page buffer, erase, program and CRC commands
   brn_cfg_seq      status polling with time-out, read and write commands
   brn_cfg_spi      SPI mode 0 byte engine with chip-select timing
   brn_cfg_parse    image parser, table writes, region and image CRCs
   brn_cfg_safe     constant table of the safe set
   brn_cfg_banks    local bank records and shadow-bank release tracking
   ================ ===============================================================

Ports
~~~~~

The ports are listed below. Signals named in the unit interfaces keep their
meaning there; the others are described here.

.. table:: Ports of brn_cfg

   ===================================== ====== ====== =================================================
   Port                                  Dir    Width  Function
   ===================================== ====== ====== =================================================
   clk_free                              in     1      free-running clock, for the clock gate and the triplicated state
   tick_en                               in     1      the configuration gate request, enable of the clock gate
   rst_n                                 in     1      synchronous reset
   init_done                             in     1      all ECC memories initialized, starts the boot
   busy                                  out    1      gate request, high while any work is held
   cfg_busy                              out    1      STATUS.CFG_BUSY, see below
   spi_div                               in     4      SPI_DIV register
   flash_timeout                         in     16     FLASH_TIMEOUT register
   cur_bank, cur_parity, boundary_pulse  in     1      period state from the system unit
   half_closed_valid, half_closed_parity in     1      close of a histogram half
   spi_sclk, spi_cs_n, spi_mosi          out    1      flash pins
   spi_miso                              in     1      flash data
   cfg_wr_valid                          out    1      configuration write bus
   cfg_wr_ready                          in     1
   cfg_wr_bank, cfg_wr_table             out    1, 4   bank and table id of the write
   cfg_wr_addr, cfg_wr_data              out    13, 32 table address and data
   rec_wr_valid, rec_wr_bank             out    1      bank record write, one-tick pulse
   rec_wr_source, rec_wr_version         out    2, 16
   rec_wr_intact, rec_wr_bad             out    1
   activate_valid                        out    1      activation, held until ready
   activate_ready                        in     1
   activate_bank, activate_safe          out    1      bank to activate, safe set flag
   swap_set_valid, swap_clear_valid      out    1      one-tick pulses to the pending swap
   reboot_req                            in     1      REBOOT command or watchdog expiry, pulse
   boot_status                           out    10     BOOT_STATUS bits 9:0
   boot_done_pulse                       out    1      a boot or stage ended (IRQ_STATUS.BOOT_DONE)
   reload_req_valid                      in     1      region reload request
   reload_req_ready                      out    1
   reload_req_bank, reload_req_region    in     1, 5
   reload_done_valid, reload_done_ok     out    1      reload result, one-tick pulse
   m_log_valid, m_log_data               out    1, 32  event log entries
   m_log_ready                           in     1
   log_drop_pulse                        out    1      a log entry was dropped
   upl_cmd_*, pb_req_*, pb_rsp_*         --     --     upload links, see the unit interfaces
   upload_status, flash_crc              out    32, 32 UPLOAD_STATUS and FLASH_CRC values
   upload_busy, upload_done_pulse        out    1      STATUS.UPLOAD_BUSY, IRQ_STATUS.UPLOAD_DONE
   s_scrub_*, scrub_rsp_*, fn_*          --     --     scrub client of memory kind 9
   ===================================== ====== ====== =================================================

The engine is clocked by the output of its own clock gate, which gates ``clk_free``
with ``tick_en`` and is forced on while ``rst_n`` is low. Its triplicated state and the
bank-release wait of the job unit run on ``clk_free`` itself (Long-lived state).

The page buffer is the engine's only ECC memory. Its zero pass takes 64 ticks after
reset and keeps ``busy`` high meanwhile. The region CRCs computed during a read are
kept as SECDED codewords in a 32-entry flop array, indexed by the 5-bit region number,
so no address can fall outside it. They live for one read (6.05 ms at the default
divider), which is far shorter than the scrub pass, so they are corrected at the
compare and are not a scrub client.

``brn_top`` must include ``boundary_pulse``, ``half_closed_valid``, ``upl_cmd_valid``,
``pb_req_valid`` and the scrub request of kind 9 in the gate request of the
configuration clock. ``busy`` is also low while a stage waits for the
shadow bank to be released, since only a close, a boundary or a reload request can
end that wait. The wait flag is registered on the free-running clock, so ``busy``
falls one tick after the wait starts and rises one tick after the release, and the
stage goes on one tick later than the release itself.

SPI timing
~~~~~~~~~~

The byte engine uses mode 0, most significant bit first. Every SCLK half period is
``SPI_DIV`` + 1 ticks. Until the boot ends, the engine takes the reset values of
``SPI_DIV`` and ``FLASH_TIMEOUT`` in place of the registers. ``SPI_DIV`` is taken
when chip select falls and holds for the whole command. MOSI changes together with the falling SCLK edge, and MISO is
sampled in the last tick of the high half period, just before the falling edge.
The timing rules are listed below.

.. table:: SPI timing, in half periods of SCLK

   ===================================================== ================
   Interval                                              Length
   ===================================================== ================
   chip select low to the first rising SCLK edge          1
   last falling SCLK edge to chip select high             at least 1
   chip select high between commands                      at least 8
   chip select high after reset before the first command  at least 8
   ===================================================== ================

The first half period of the chip select high time between commands has the length of
the command before, and so does the second when that command ran at ``SPI_DIV`` 0. Each
later one has the length that ``SPI_DIV`` gives when it starts, so a write to ``SPI_DIV``
between two commands shortens or lengthens the rest of the gap.

Bytes of one command follow each other without a gap while the parser keeps up,
so a byte takes 16 (``SPI_DIV`` + 1) ticks. When the read-data FIFO (two bytes)
cannot take another byte, the engine stops between bytes with SCLK low and chip
select low, and resumes when room appears. No byte is ever lost. While ``rst_n``
is low, ``spi_cs_n`` is high and ``spi_sclk`` and ``spi_mosi`` are low.

Flash sequences
~~~~~~~~~~~~~~~

Every read sequence starts with status polling. Each poll is a command of its own
(05h and one status byte). When bit 0 of the status is 0 the 03h command follows
with the 24-bit address, and the requested number of bytes is read continuously.
The time-out runs from the start of the sequence. A status byte with bit 0 set,
read once ``FLASH_TIMEOUT`` x 65,536 ticks have passed, ends the sequence with
result 5. A read that the parser stops early (bad header or bad CRC) ends after
the byte in flight, and chip select rises.

A write sequence (sector erase or page program) runs the steps below. Every poll
phase has its own time-out of ``FLASH_TIMEOUT`` x 65,536 ticks from its first poll.

.. table:: Steps of a write sequence

   ===== ==========================================================================
   Step  Action
   ===== ==========================================================================
   1     poll 05h until bit 0 is 0; a time-out ends the sequence with result 5 and
         nothing is written
   2     06h alone (write enable), then chip select high
   3     20h and the 24-bit sector address, or 02h, the 24-bit page address and
         256 data bytes, then chip select high
   4     poll 05h until bit 0 is 0; a time-out ends the sequence with result 5
   ===== ==========================================================================

Every write address lies in slot A, because the command values are limited to
sectors 0 to 15 and pages 0 to 255 of the slot. A page program always starts at
byte 0 of the page and sends exactly 256 bytes, so the part never wraps inside the
page. The engine never sends D8h.

At ``SPI_DIV`` = 1 the boot of a good image takes 387,170 ticks (6.05 ms) from
``init_done`` to the activation request, measured in the unit testbench.

Image parsing
~~~~~~~~~~~~~

The parser checks the header as it arrives and stops the read at once on a fault.
The checks and their results are listed in order below.

.. table:: Image checks

   ============================================= ======= ===============================
   Check                                         Result  When the read stops
   ============================================= ======= ===============================
   magic, bytes 0 to 3                           2       after byte 3
   format version, bytes 4 and 5, equal to 2     2       after byte 7
   length, bytes 8 to 11, equal to 12,092        3       after byte 11
   region table word ``i`` against region ``i``  4       after the word
   image CRC                                     4       end of image
   all checks passed                             1       end of image
   ============================================= ======= ===============================

The reserved header word is ignored. Parameter words 0 to 153 are written to their
tables at the word index less the table's first word. Words 154 to 159 have no owner
and are not sent. Network row ``r`` is sent as words 0 to 17 at address ``{r, word}``
of table NETWORK, and anomaly row ``r`` as words 0 to 5 at address ``{r, word}`` of
table ANOMALY. An image of format version 1, which has no anomaly section, is refused
at its format field like any other version. Every write goes out when its fourth byte
has arrived and is held on the bus until ``cfg_wr_ready``. The next byte is not taken
while a write waits.

Boot
~~~~

The boot starts in the first tick with ``init_done`` after reset. Each load first
writes the record of its target bank as {none}, so the record never names an image
that is being overwritten. The boot steps are listed below.

.. table:: Boot steps

   ===== =========================================================================
   Step  Action
   ===== =========================================================================
   1     load A into bank 0; good: record {A, version, intact}, log BOOT_GOOD, go to 4
   2     A bad: log IMAGE_BAD {A, result}; load B into bank 0; good: record {B, version,
         intact}, log BOOT_GOOD, go to 4
   3     B bad: log IMAGE_BAD {B, result}; write the safe set into bank 0, record {safe
         set}, log SAFE_MODE, activate with ``activate_safe``
   4     hold ``activate_valid`` with bank 0 until ``activate_ready``
   5     set ``BOOT_STATUS.BOOT_DONE``, pulse ``boot_done_pulse``
   ===== =========================================================================

A sequence that ends with result 5 logs FLASH_TIMEOUT before IMAGE_BAD. The entry
ACTIVATE is written by the system unit in the forced boundary tick, so the engine
writes none. A reset restarts the boot from step 1.

``BOOT_STATUS`` gives the results of the last boot or stage. A stage clears both
result fields when it starts. ``SAFE_MODE`` (bit 8) is set when the boot wrote the
safe set, and ``BOOT_DONE`` (bit 9) at the end of the boot. Both stay set until reset,
also when a later stage or REBOOT leaves safe mode.
``cfg_busy`` is high from reset until the boot ends, and whenever a sequence runs
or waits, including the wait for the shadow bank and a queued REBOOT.

Staging into the shadow bank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``reboot_req`` pulse queues a stage of A, else B, into the shadow bank
(``~cur_bank``). A pulse that arrives while a sequence runs is kept and served
afterwards. The STAGE command queues a stage of A alone, in which a bad A ends the
stage at step 5 with result B left at 0. The stage runs as listed below.

.. table:: Stage steps

   ===== =========================================================================
   Step  Action
   ===== =========================================================================
   1     pulse ``swap_clear_valid``
   2     wait until the shadow bank is released; the target is ``~cur_bank`` then
   3     load A (or B after a bad A) into the target as in the boot
   4     good: record {source, version, intact}, log BOOT_GOOD, pulse ``swap_set_valid``
   5     both bad: nothing more; the target record stays {none}
   6     pulse ``boot_done_pulse``
   ===== =========================================================================

A bank is released when no open period uses it. The engine keeps, for each
histogram half, whether its period is open and the bank it uses. At
``boundary_pulse`` the half ``cur_parity`` becomes open with bank ``cur_bank``, and
``half_closed_valid`` closes half ``half_closed_parity``. Since the pending swap is
cleared in step 1 and only this engine sets it, ``cur_bank`` cannot change during
the load. These flags and the local copy of the bank records are triplicated.
A reload request that arrives during step 2 is served first, and the stage starts
again afterwards.

Region reload
~~~~~~~~~~~~~

A region reload rewrites region ``i`` of a bank from the flash slot of the bank's
source. Region 0 is the parameter section, region ``i`` from 1 to 17 holds
network rows ``8(i-1)`` to ``8i-1`` and region ``i`` from 18 to 25 holds anomaly rows
``8(i-18)`` to ``8(i-18)+7``. One attempt is two read sequences, listed below.

.. table:: Reads of one reload attempt

   ========================================= ================= ==============
   Read                                      Address in slot   Bytes
   ========================================= ================= ==============
   region table word ``i``                   11,984 + 4 ``i``  4
   region 0                                  16                640
   region ``i``, 1 to 17                     656 + 576 (i-1)   576
   region ``i``, 18 to 25                    10,448 + 192      192
                                             (i-18)
   ========================================= ================= ==============

The region's words are written to the bank as they arrive, and the region CRC is
compared with the table word at the end. A failed attempt (bad CRC or time-out) is
retried once. When the retry fails, or the bank's source is not A or B, its flash copy
is no longer intact or the region number is above 25, the bank's record is rewritten
with ``bad`` set, ``reload_done_valid`` pulses with ``reload_done_ok`` low, IMAGE_BAD
{source, result} is logged (not in the cases without a flash read), and a stage of B
alone is queued unless a staged image for the other bank already waits. A good attempt
pulses ``reload_done_valid`` with ``reload_done_ok`` high. Reload requests are taken
only after the boot, while the engine is idle or waiting for a release, and not while
an accepted upload command waits for its turn or runs.

A reload request for a released bank (not ``cur_bank`` and used by no open period,
usually the shadow bank holding a staged image) reads nothing. The bank's record is
rewritten with intact low and ``bad`` set, a pending swap to it is cancelled with
``swap_clear_valid``, SWAP_CANCELLED is logged if a swap was pending, and
``reload_done_valid`` pulses with ``reload_done_ok`` low. No stage of B is queued,
because the image in force is not affected. Region 0 is reloaded the same way as the
network regions when a parameter table reports an uncorrectable word, and regions 18 to
25 when an anomaly row does.

A request for the bank that a stage is loading is held until the load ends. If the
stage was good, the request is answered with ``reload_done_ok`` high and nothing else
happens, because the stage has rewritten every word of the bank and the fresh swap
must stand. After a bad stage it is answered as for a released bank.

Uploads
~~~~~~~

Software writes a new image A into slot A one page at a time. It fills the page
buffer (``PAGE_BUFFER``, 64 words at 0x400 to 0x4FF, byte 0 of the page in bits 7:0
of word 0), erases each 4 KiB sector with ERASE, programs each page with PROGRAM,
may check the result with FLASH_CRC, and then issues STAGE. A good stage sets the
pending swap, and the image swaps in at the next scheduled boundary. The first
histogram packet of that period names source A and the new version. The commands
are listed below. ``value`` is COMMAND bits 31:16, and the argument field is
ignored.

.. table:: Upload commands

   ====== ========== ============================= ===========================================
   Opcode Name       Value                         Action
   ====== ========== ============================= ===========================================
   0x20   ERASE      sector 0 to 15                erase slot A bytes 4096 ``value`` to 4096 ``value`` + 4095
   0x21   PROGRAM    page 0 to 255                 program slot A page ``value`` (address 256 ``value``) from the page buffer
   0x22   STAGE      0                             load slot A into the shadow bank with every check
   0x23   FLASH_CRC  [7:0] first page, [15:8]      CRC-32 of ``(value[15:8] + 1)`` pages from page ``value[7:0]``
                     page count minus 1
   ====== ========== ============================= ===========================================

A command is refused (``upl_cmd_accept`` low, SLVERR, nothing changes) while
``cfg_busy`` is high, that is until the boot has ended and while a boot, stage,
reload, REBOOT or upload command runs, waits or is queued. It is also refused when
``value`` is out of range: ERASE above 15, PROGRAM above 255, STAGE other than 0, and
FLASH_CRC with ``value[7:0] + value[15:8]`` above 255. Uploads are accepted in safe
mode. ``upl_cmd_accept`` is combinational from the engine state, ``upl_cmd_op`` and
``upl_cmd_value``. The system unit drives the command from registers and registers
the accept, so the decode has most of the tick. A command in the tick of a REBOOT or watchdog ``reboot_req`` is
accepted as well, and runs first.

ERASE and PROGRAM first rewrite the record of every bank whose source is A and whose
intact flag is set, with intact low (source, version and bad unchanged), so no region reload reads the slot
while it changes. They then run one write sequence. PROGRAM first reads the 64 buffer
words once to check them, and a word with an uncorrectable error ends the command
with result 6 before any flash command is sent. FLASH_CRC runs one read sequence of
256 (``value[15:8]`` + 1) bytes from address 256 ``value[7:0]`` and computes zlib's
CRC-32 of the bytes. A good result is written to ``FLASH_CRC``, which otherwise keeps
its value (0 after reset). STAGE runs the stage below with image A alone.

``UPLOAD_STATUS`` holds the state and result of the last upload command. Its fields
are listed below. It reads 0 after reset.

.. table:: UPLOAD_STATUS fields

   ======= ========= ===================================================================
   Bits    Name      Meaning
   ======= ========= ===================================================================
   2:0     COMMAND   last accepted command: 0 none, 1 ERASE, 2 PROGRAM, 3 STAGE, 4 FLASH_CRC
   3       BUSY      the command runs (also STATUS bit 12, UPLOAD_BUSY)
   6:4     RESULT    0 running, 1 good, 2 bad header, 3 bad length, 4 bad CRC,
                     5 flash time-out, 6 page buffer uncorrectable, 7 aborted
   15:7    --        0
   31:16   VALUE     ``value`` of the command
   ======= ========= ===================================================================

Results 2 to 4 are given by STAGE only, and result 6 by PROGRAM only. Result 7
follows an illegal state (see Illegal states) and writes no UPLOAD_DONE, because
FSM_RECOVER is logged for it. When a command ends, ``BUSY``
clears, ``RESULT`` is written, ``upload_done_pulse`` pulses (IRQ_STATUS bit 9) and a
log entry is written: UPLOAD_DONE for ERASE, PROGRAM and FLASH_CRC, and BOOT_GOOD or
IMAGE_BAD for STAGE. A STAGE also pulses ``boot_done_pulse`` and sets
``BOOT_STATUS`` result A (result B reads 0), as a stage after REBOOT does.

Page buffer
~~~~~~~~~~~

The page buffer is a one-port SECDED memory of 64 words of 32 bits. The register
side reaches it through ``pb_req_valid``, ``pb_req_we``, ``pb_req_addr`` (word 0 to
63), ``pb_req_wdata`` and ``pb_req_ready``. A read returns ``pb_rsp_valid`` and
``pb_rsp_data`` exactly 2 ticks after the request is taken, with the corrected data.
A word with an uncorrectable error is returned as decoded and keeps its error until
software writes it. ``pb_req_ready`` is low during the zero pass after reset and in
every tick in which the engine reads the buffer, so any access waits at most one tick
after the zero pass.

A page-buffer write must not be offered while ``UPLOAD_STATUS`` shows a PROGRAM
running (``BUSY`` set with ``COMMAND`` 2), so the page written to the flash is the
buffer content at acceptance. The engine does not check this itself. The system unit
refuses such a write with SLVERR and passes nothing, and the checker asserts that no
such write reaches the engine. The write is refused rather than held because
AXI4-Lite has no time-out, and a held write would stall the bus for the whole
program, which lasts longer than 256 x 16 (``SPI_DIV`` + 1) ticks and more if the
part is busy. No page-buffer access is therefore held longer than the 64-tick zero
pass after reset.

The buffer is scrub client 9 with 64 words. Scrub word ``w`` (0 to 63) is buffer word
``w``, and address bits above bit 5 are ignored. A scrub request is taken in a tick
without a functional request, and its response follows 2 ticks later. The engine
reads the buffer at most every other tick and the register side at most once per
access, so the buffer needs no ``scrub_urgent`` stall. A corrected
word is written back unless a functional write hits it first. ``fn_corrected`` and
``fn_uncorrectable`` count the register reads and program reads of the previous tick
that corrected a bit or found an uncorrectable word (0 or 1 each).

Meetings
~~~~~~~~

The outcomes below hold where two requests meet in the engine.

.. table:: Meeting requests

   ============================================================ =====================================================================
   Case                                                         Outcome
   ============================================================ =====================================================================
   page-buffer write while a PROGRAM runs                       refused with SLVERR by the system unit, the buffer is unchanged
   page-buffer read while a PROGRAM runs                        served, at most one tick after an engine read of the buffer
   page-buffer access in the first tick after reset             held through the 64-tick zero pass; the buffer then reads 0
   scrub and register access to the buffer in one tick          the register access is served and the scrub request waits
   upload command or REBOOT during boot, stage or release wait  refused with SLVERR
   upload command or REBOOT during reload, erase, program, CRC  refused with SLVERR
   STAGE while a swap is pending                                accepted; the swap is cleared at the start and set again only by a
                                                                good stage
   reload request while a stage loads                           held (``reload_req_ready`` low) until the load ends, then served
   reload request for the bank a stage loads                    held until the load ends; after a good stage answered good without
                                                                a read, and the swap stands
   reload request during the release wait of a stage            the reload is served first, then the stage starts again
   reload request in the tick an upload command is accepted     both are taken and the reload runs first
   reload request after an upload command is accepted           held until the command ends, then served
   scheduled boundary in the tick ``swap_set_valid`` pulses     the boundary takes the swap, so the new period runs on the staged bank
   STAGE and ``reboot_req`` in one tick                         the STAGE runs first, then the REBOOT stages A, else B, once more
   ``reboot_req`` while a REBOOT stage runs                     kept, and served by a second stage after the first one finishes
   ERASE or PROGRAM while a bank is sourced from A              that record loses intact at the start; a later reload of the bank
                                                                fails without a flash read and marks it bad
   uncorrectable word in a released bank                        no read; the bank is marked bad and a swap to it is cancelled
   reset during an erase or a program                           the part finishes on its own; the boot polls until it is idle, finds
                                                                A bad and boots B
   ============================================================ =====================================================================

Safe set
~~~~~~~~

The safe set keeps every channel triggering and counting singles, with the
classifier and the anomaly network disabled. It writes the parameter words only, so
no network or anomaly row is written, and the rows that the bank held stay unused
because ``ENABLE`` and ``ANOM_ENABLE`` are 0. Its field values are listed below (words
154 to 159 and all reserved fields are 0).

.. table:: Safe set values

   ============ ================================================ ============
   Table        Field                                            Value
   ============ ================================================ ============
   INGRESS      THRESH, REARM (every channel)                    60, 20
   INGRESS      BASE_SHIFT, GAP, HOLD                            6, 4, 300
   SHAPER       RISE, FLAT, PILEUP_PRE (every lane)              16, 8, 0
   SHAPER       PZ (decay of 100 samples)                        25,472
   SHAPER       NORM_GAIN, NORM_SHIFT                            41,735, 32
   WINDOW       layers 0 to 5                                    32 ticks
   RULE         F1 and F2, neither AC1 nor AC2, whatever         1 (classify)
                B1 and B2 (patterns 3, 7, 11 and 15)
   RULE         anticoincidence with any inner layer             2 (veto)
   RULE         every other pattern                              0
   GAIN         GAIN, OFFSET (every channel)                     4,096, 0
   THERMO       level ``i`` of every energy                      100 + 11 ``i``
   CLASSIFIER   MARGIN, ENABLE, ANOM_ENABLE, ANOM_THRESH         0, 0, 0, 0
   PRESCALE     every class, ambiguous, ANOMALY                  1, 0, 0
   ============ ================================================ ============

Event log
~~~~~~~~~

The entries of the engine are listed below. The engine keeps one entry waiting.
Where two entries follow each other the second waits until the first is taken; an
FSM_RECOVER entry that finds an entry waiting is dropped and counted with
``log_drop_pulse``.

.. table:: Log entries of the engine

   ============== ==================================== ================================
   Entry          Written when                         Argument
   ============== ==================================== ================================
   BOOT_GOOD      a boot or stage image is good        [1:0] source, [23:8] version
   IMAGE_BAD      an image or a reload fails           [1:0] source, [4:2] result
   FLASH_TIMEOUT  a status poll of a boot, stage or    0
                  reload read times out
   SAFE_MODE      the safe set was written             0
   FSM_RECOVER    an illegal state was found           1 (the engine's log source)
   SWAP_CANCELLED a reload request cancels a swap      [0] bank
   UPLOAD_DONE    an erase, program or CRC ends        [15:0] value, [18:16] result, [21:19] command
   ============== ==================================== ================================

Long-lived state
~~~~~~~~~~~~~~~~

Every triplicated register of the engine is clocked by ``clk_free`` and takes a new
value only in ticks with ``tick_en`` high. In every other tick each copy reloads the
vote of the three copies. The registers therefore change exactly as registers on the
gated clock would, and an upset copy is repaired in the next tick whether the
configuration gate is open or not. Two upsets in different copies of one bit change the
value only when they fall in the same tick. Because ``tick_en`` also enables the
engine's clock gate, a register is written only in a tick that ends with a gated edge,
and the logic on the gated clock sees every value it takes. The registers are listed
below.

.. table:: Triplicated registers of the configuration engine

   ===================== ===== ===========================================================
   Register              Bits  Contents
   ===================== ===== ===========================================================
   u_spi.u_engine        32    byte engine: state, bit count, clock divider and phase,
                               chip-select gap, pin registers, transmit shifter
   u_seq.u_control       57    flash command sequencer: state, opcode, address, byte
                               counts, poll flags
   u_parse.u_parse_state 126   parser: state, section, counters, word assembly, version,
                               table write
   u_jobs.u_state        4     boot, stage and reload sequencing state
   u_jobs.u_persist      12    ``BOOT_STATUS`` fields, queued REBOOT, stage of A and B
   u_reload.u_state      4     region reload state
   u_reload.u_request    7     queued reload request
   u_reload.u_result     2     reload result pulse
   u_upload.u_state      3     upload command state
   u_upload.u_step       24    word stepping: buffer read address, answer count, read and
                               word flags, byte lane, outcome
   u_upload.u_keep       56    ``UPLOAD_STATUS``, ``FLASH_CRC``, queued upload command
   u_banks.u_records     40    local bank records
   u_banks.u_track       6     release tracking and staged flag
   ===================== ===== ===========================================================

One upset in any of these registers never changes a bit on the SPI pins, so a read can
never become an erase and no address can move into image B's slot. It never changes a
table word written behind a good region CRC either. Received bytes, the CRC registers,
the expected CRC and the status-poll time-out counters are not triplicated and stay on
the gated clock. An upset in them fails one CRC check or ends one poll early, and the
attempt is retried or reported as for a flash fault.

The repair costs clocked flops on the free-running clock. Counted in the RTL after
elaboration, 1,119 flops (373 bits in three copies) run on ``clk_free``, of which 756
(the byte engine, sequencer, parser, stepping, state and result registers) ran on the
gated clock before. On the gated clock remain the region CRC store (32 words of 39
bits), the two-byte read-data FIFO and the page buffer. While the engine is idle, the
copies on ``clk_free`` are clocked in every tick and each reloads its own vote. The
page buffer's initialization flag is triplicated inside the buffer and runs on the
gated clock with it, so an upset copy is repaired when the gate next opens, at the
latest at the buffer's scrub visit in each pass.

Illegal states
~~~~~~~~~~~~~~

An illegal state in any of the engine's state machines stops the running sequence.
The engine waits for a write on the bus to be taken, restarts the byte engine and
the sequencer (chip select rises), logs FSM_RECOVER and returns to idle. Work that
was queued is not lost. An unfinished boot starts again from image A, and an
unfinished stage or reload starts again from its first step. An unfinished erase,
program or CRC is not restarted and ends with result 7.

The restart waits until SCLK stays low, so chip select never rises with SCLK high.
From the 02h or 20h opcode until chip select rises, it also waits until the byte
engine is inside a byte, so that chip select rises before the eighth bit and the part
discards the command. The engine remembers that such a command is on the pins until
chip select rises, so the rule holds when the sequencer itself has failed. Whenever
the byte engine would stop between bytes meanwhile, 0xFF filler bytes are sent, which
program nothing. The wait therefore ends within one byte, 16 (``SPI_DIV`` + 1) ticks,
and no erase or program is ever left half done. A complete command whose chip select
has not yet risen is discarded the same way. A command that the part has already
taken finishes on its own, and the next sequence polls until the part is idle.
