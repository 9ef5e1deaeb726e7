Configuration engine details
----------------------------

The configuration engine ``brn_cfg`` reads images from the SPI NOR flash, writes
them into the table banks over the configuration write bus, checks every CRC on
the way and reports the outcome to the system unit. It runs on the configuration
clock gate and holds ``busy`` high while it has work. It is built from the modules
below.

.. table:: Modules of the configuration engine

   ================ ===============================================================
   Module           Function
   ================ ===============================================================
   brn_cfg          boot, staging and region reload sequences, records, logs
   brn_cfg_seq      status polling with time-out, 03h read command, read-data FIFO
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
   clk, rst_n                            in     1      gated configuration clock, synchronous reset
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
   ===================================== ====== ====== =================================================

The engine has no ECC memory and gives no ``init_done`` of its own. The 18 region
CRCs of an image are kept in a flop array for the length of one read. An upset
there can only make a good image look bad, which falls back to the next image.

``brn_top`` must include ``boundary_pulse`` and ``half_closed_valid`` in the gate
request of the configuration clock, because the release tracking counts both
events while the engine is idle. ``busy`` is also low while a stage waits for the
shadow bank to be released, since only a close, a boundary or a reload request can
end that wait.

SPI timing
~~~~~~~~~~

The byte engine uses mode 0, most significant bit first. Every SCLK half period is
``SPI_DIV`` + 1 ticks. ``SPI_DIV`` is taken when chip select falls and holds for the
whole command. MOSI changes together with the falling SCLK edge, and MISO is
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

The sequencer is a command engine of opcode, address and data phases, so the
upload commands (06h write enable, 20h sector erase, 02h page program) are added as
further sequences that send instead of receive in the data phase. They are not
built yet.

At ``SPI_DIV`` = 1 the boot of a good image takes 336,994 ticks (5.27 ms) from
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
   format version, bytes 4 and 5                 2       after byte 7
   length, bytes 8 to 11, equal to 10,524         3       after byte 11
   region table word ``i`` against region ``i``  4       after the word
   image CRC                                     4       end of image
   all checks passed                             1       end of image
   ============================================= ======= ===============================

The reserved header word is ignored. Parameter words 0 to 153 are written to their
tables at the word index less the table's first word. Words 154 to 159 have no
owner and are not sent. Network row ``r`` is sent as words 0 to 17 at address
``{r, word}`` of table NETWORK. Every write goes out when its fourth byte has
arrived and is held on the bus until ``cfg_wr_ready``. The next byte is not taken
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
safe set, and ``BOOT_DONE`` (bit 9) stays set from the end of the boot until reset.
``cfg_busy`` is high from reset until the boot ends, and whenever a sequence runs
or waits, including the wait for the shadow bank and a queued REBOOT.

Staging into the shadow bank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``reboot_req`` pulse queues a stage of A, else B, into the shadow bank
(``~cur_bank``). A pulse that arrives while a sequence runs is kept and served
afterwards. The stage runs as listed below.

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
source. Region 0 is the parameter section and region ``i`` from 1 to 17 holds
network rows ``8(i-1)`` to ``8i-1``. One attempt is two read sequences, listed
below.

.. table:: Reads of one reload attempt

   ========================================= ================= ==============
   Read                                      Address in slot   Bytes
   ========================================= ================= ==============
   region table word ``i``                   10,448 + 4 ``i``  4
   region 0                                  16                640
   region ``i``, 1 to 17                     656 + 576 (i-1)   576
   ========================================= ================= ==============

The region's words are written to the bank as they arrive, and the region CRC is
compared with the table word at the end. A failed attempt (bad CRC or time-out) is
retried once. When the retry fails, or the bank's source is not A or B or its flash
copy is no longer intact, the bank's record is rewritten with ``bad`` set,
``reload_done_valid`` pulses with ``reload_done_ok`` low, IMAGE_BAD {source, result}
is logged (not in the case without a flash copy), and a stage of B alone is queued
unless a staged image for the other bank already waits. A good attempt pulses
``reload_done_valid`` with ``reload_done_ok`` high. Reload requests are taken only
after the boot, while the engine is idle or waiting for a release.

Safe set
~~~~~~~~

The safe set keeps every channel triggering and counting singles, with the
classifier disabled. Its field values are listed below (words 154 to 159 and all
reserved fields are 0).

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
   RULE         F1 and F2, no anticoincidence                    1 (classify)
   RULE         anticoincidence with any inner layer             2 (veto)
   RULE         every other pattern                              0
   GAIN         GAIN, OFFSET (every channel)                     4,096, 0
   THERMO       level ``i`` of every energy                      100 + 11 ``i``
   CLASSIFIER   MARGIN, ENABLE                                   0, 0
   PRESCALE     every class, token bucket                        1, 0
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
   FLASH_TIMEOUT  a status poll times out              0
   SAFE_MODE      the safe set was written             0
   FSM_RECOVER    an illegal state was found           1 (the engine's log source)
   ============== ==================================== ================================

Illegal states
~~~~~~~~~~~~~~

An illegal state in any of the engine's state machines stops the running sequence.
The engine waits for a write on the bus to be taken, restarts the byte engine and
the sequencer (chip select rises at once), logs FSM_RECOVER and returns to idle.
Work that was queued is not lost. An unfinished boot starts again from image A,
and an unfinished stage or reload starts again from its first step.
