=====================================
Beroun-BNN Interface Specification
=====================================

.. sectnum::
   :depth: 3

Design overview
===============

Beroun-BNN is the event processor of a silicon-telescope particle spectrometer. Sixteen
14-bit detector channels are sampled at 16 MS/s each and arrive on four interleaved
streams. Every channel is shaped by a trapezoidal filter, channel triggers are gathered
into coincidence events, each event is reduced to a 128-bit feature vector, and a
binarized neural network of 128-256-128-32 neurons assigns one of 32 species-and-energy
classes. Classified events and every other trigger outcome are counted in 32-bit
counters that are read out once per integration period as a histogram packet on an
AXI4-Stream master. A latch-up supervisor watches four front-end power rails. The
configuration comes from one of two images in an external SPI NOR flash.

The block runs on one 64 MHz clock (``clk``, one tick is 15.625 ns), four times the
per-channel sample rate. All numbers in this document are in ticks unless a unit is
given.

The channel map is fixed. Stream ``s`` carries channels ``4s`` to ``4s+3`` in slot order.

.. table:: Channel map

   ======== ============================ ========== ===========
   Channels Detector                     Layer      Layer index
   ======== ============================ ========== ===========
   0 to 5   front layer 1, pads 0 to 5   F1         0
   6 to 11  front layer 2, pads 0 to 5   F2         1
   12       back layer 1                 B1         2
   13       back layer 2                 B2         3
   14       anticoincidence 1            AC1        4
   15       anticoincidence 2            AC2        5
   ======== ============================ ========== ===========

Ports
=====

The top level is ``brn_top``. All inputs are sampled on the rising edge of ``clk`` and
all outputs change only after it, except ``pps``, which is asynchronous.

.. table:: Top-level ports

   ===================== ===== ====== ==========================================================
   Port                  Dir   Width  Function
   ===================== ===== ====== ==========================================================
   clk                   in    1      64 MHz clock
   rst_n                 in    1      synchronous reset, active low, deasserted synchronously
   adc_data              in    56     four 14-bit samples, stream ``s`` in bits ``14s+13:14s``
   adc_frame             in    1      high on the tick that carries slot 0 of every stream
   sense_data            in    12     current-sense sample
   sense_rail            in    2      rail of ``sense_data``
   sense_strobe          in    1      ``sense_data`` and ``sense_rail`` valid this tick
   pps                   in    1      spacecraft 1 PPS, asynchronous, rising edge marks the second
   spi_sclk              out   1      SPI clock, mode 0
   spi_cs_n              out   1      SPI chip select, active low
   spi_mosi              out   1      SPI data to the flash
   spi_miso              in    1      SPI data from the flash
   s_axil_awvalid        in    1      AXI4-Lite write address
   s_axil_awready        out   1
   s_axil_awaddr         in    12     byte address, bits 1:0 ignored
   s_axil_wvalid         in    1      AXI4-Lite write data
   s_axil_wready         out   1
   s_axil_wdata          in    32
   s_axil_wstrb          in    4      only ``4'hF`` writes; any other strobe gives SLVERR
   s_axil_bvalid         out   1      AXI4-Lite write response
   s_axil_bready         in    1
   s_axil_bresp          out   2      OKAY or SLVERR
   s_axil_arvalid        in    1      AXI4-Lite read address
   s_axil_arready        out   1
   s_axil_araddr         in    12
   s_axil_rvalid         out   1      AXI4-Lite read data
   s_axil_rready         in    1
   s_axil_rdata          out   32
   s_axil_rresp          out   2      OKAY or SLVERR
   m_axis_tvalid         out   1      AXI4-Stream packet master
   m_axis_tready         in    1
   m_axis_tdata          out   32     byte 0 of the stream in bits 7:0
   m_axis_tlast          out   1      last word (the CRC) of a packet
   rail_en               out   4      front-end rail enables
   chan_en               out   16     front-end channel enables
   irq                   out   1      interrupt, level, active high
   ===================== ===== ====== ==========================================================

The ADC samples are unsigned offset binary, 0 to 16383. The current-sense samples are
unsigned, 0 to 4095. Each rail is sampled at 1 MS/s, so a rail's samples are 64 ticks
apart and the four rails share ``sense_strobe`` in any order.

Clock, reset and initialization
===============================

There is one clock and one reset, so a reset always resets the whole block. While
``rst_n`` is low every register takes its reset value, every clock gate is held open so
that the reset reaches gated logic, and no port accepts a transfer.

.. table:: Outputs during reset

   ================================== =================================
   Output                             Value in reset
   ================================== =================================
   s_axil_awready, wready, arready    0
   s_axil_bvalid, rvalid              0
   m_axis_tvalid, m_axis_tlast        0
   spi_cs_n                           1
   spi_sclk, spi_mosi                 0
   rail_en, chan_en                   0
   irq                                0
   ================================== =================================

After ``rst_n`` rises, every ECC memory writes the all-zero codeword into every word.
This initialization takes 520 ticks at most (the network memory has 512 words). Until it
ends, the AXI4-Lite ready signals stay low, ``STATUS.INIT_DONE`` reads 0 (it cannot be
read earlier), the stream master stays idle and the flash engine does not start. An
AXI4-Lite transfer presented in the first tick after reset is therefore accepted on the
first tick after initialization and completes normally.

When initialization ends, the configuration engine boots (section 8). Event processing
stays off until the first activation of an image: ingress raises no channel triggers,
no singles are counted and no period runs.

Time and periods
================

Local tick counter
------------------

``LOCAL_TICK`` is a 32-bit counter that is 0 in the tick after reset ends and increments
every tick. It is never loaded and rolls over every 67.1 s. Event timestamps are local
tick values. Timestamps are compared modulo 2^32, which is valid for intervals under
2^31 ticks. Every interval of one second or more is counted in second ticks.

Mission time
------------

Mission time is a 64-bit count of ticks. It is 0 after reset and increments every tick.
Software writes ``TIME_LOAD_LO`` and ``TIME_LOAD_HI`` and then sets ``TIME_CTRL.ARM``.
At the next recognized PPS edge mission time takes the load value (mission time equals
the load value in the PPS edge tick), ``ARM`` clears and an event-log entry
``TIME_LOADED`` is written. A PPS edge recognized in the same tick as the ``ARM`` write
does not load; the following edge does.

PPS and the second tick
-----------------------

``pps`` passes through a two-stage synchronizer. A rising edge is recognized in the tick
three ticks after the tick that ends with the first clock edge to sample ``pps`` high
(edge tick). The flywheel counter ``F`` counts ticks since the last second tick. With
``E`` = 64,000,000 and ``T`` = ``PPS_TOL``, the rules below apply in every tick.

.. table:: Second-tick rules

   ========================================= ===================================================
   Condition in the tick                     Action
   ========================================= ===================================================
   PPS edge and ``E - T <= F``               second tick, ``F := 0``
   PPS edge and ``F <= T``                   re-align only: ``F := 0``, no second tick
   PPS edge and ``T < F < E - T``            PPS jump: second tick, ``F := 0``, log ``PPS_JUMP``
   no PPS edge and ``F = E - 1``             flywheel second tick, ``F := 0``
   otherwise                                 ``F := F + 1``
   ========================================= ===================================================

The flywheel starts at ``F = 0`` after reset. Note that a PPS that arrives late by up to
``T`` follows a flywheel second tick and only re-aligns. A jump never touches
``LOCAL_TICK``. ``PPS_STATUS`` counts jumps.

Periods and the boundary
------------------------

An integration period is ``PERIOD_LEN`` seconds (1 to 60). Each period has a 32-bit
number and a parity bit (the number's bit 0), which selects the histogram half. The
first activation after reset starts period 0 at once (forced boundary). A scheduled
boundary happens in the tick after the second tick at which the current period has seen
``PERIOD_LEN`` second ticks, provided the other half is free (read out); that second
tick still belongs to the ending period. Otherwise the boundary is deferred to the tick
after the first later second tick at which that half is free, and the period's true
length is reported. A deferral writes the log entry ``BOUNDARY_DEFER``
once per deferred boundary.

An activation of a boot image or of the safe set forces a boundary at once, in the tick
after the activation, provided the other half is free; if it is not, the boundary waits
for the tick at which it becomes free. A staged image (a pending swap) waits for the
next scheduled boundary.

In the boundary tick ``tb`` the period number increments, the parity toggles, the bank
switch takes the pending swap (if any), and the new period's record is written: number,
start mission time, start local tick, image source and version of the bank in force,
and the channel mask in force. Every channel trigger stamped at tick ``tb`` or later
carries the new parity and bank. The bank switch, the pending-swap flag and the parity
are one triplicated register, so no period mixes images.

Register map
============

The AXI4-Lite slave has a 12-bit byte address space. Registers are 32 bits wide at
word addresses; byte address bits 1:0 are ignored. One read and one write can be
outstanding, and read and write channels are independent. A read of a write-only
register returns 0. An access to an unmapped address, a write with ``wstrb`` other than
``4'hF``, a write to a read-only register, a value out of range and a refused command
return SLVERR and change nothing. Every read-write control register is triplicated with
voters and self-correction.

.. table:: Register map

   ======= ================= ====== ============= ===========================================================
   Offset  Name              Access Reset         Fields
   ======= ================= ====== ============= ===========================================================
   0x000   ID                RO     0x42524E4E    ASCII "BRNN"
   0x004   VERSION           RO     0x00010001    format 1.1
   0x008   STATUS            RO     0             see below
   0x00C   CTRL              RW     0             [0] WDOG_EN, [1] LOG_EN, [2] RAW_EN
   0x010   IRQ_STATUS        W1C    0             see below
   0x014   IRQ_ENABLE        RW     0             same bits as IRQ_STATUS
   0x018   COMMAND           WO     --            [7:0] opcode, [15:8] argument, [31:16] value
   0x01C   SPI_DIV           RW     1             [3:0] DIV, SCLK = 64 MHz / (2 (DIV + 1))
   0x020   FLASH_TIMEOUT     RW     512           [15:0] status-poll time-out in units of 65,536 ticks, 1 to 65535
   0x024   PERIOD_LEN        RW     10            [5:0] seconds, 1 to 60
   0x028   PERIOD_NUM        RO     0             current period number
   0x02C   PPS_TOL           RW     6400          [23:0] PPS tolerance ``T`` in ticks, 1 to 1,000,000
   0x030   TIME_LOAD_LO      RW     0             mission time load value, bits 31:0
   0x034   TIME_LOAD_HI      RW     0             mission time load value, bits 63:32
   0x038   TIME_CTRL         RW     0             [0] ARM, cleared by hardware when the load is taken
   0x03C   MTIME_LO          RO     --            mission time bits 31:0; the read latches bits 63:32
   0x040   MTIME_HI          RO     --            bits 63:32 latched by the last MTIME_LO read
   0x044   LOCAL_TICK        RO     --            local tick counter
   0x048   PPS_STATUS        RO     0             [15:0] PPS jumps, saturating; [16] a PPS edge was seen
   0x04C   WDOG_LIMIT        RW     60            [7:0] seconds, 1 to 255
   0x050   WDOG_KICK         WO     --            any write restarts the watchdog
   0x054   CHAN_EN           RW     0             [15:0] channel enables (drive ``chan_en``)
   0x058   RAIL_EN           RW     0             [3:0] software rail enables
   0x05C   RAIL_STATUS       RO     0             [4r+2:4r] state of rail r, [16+r] rail r off for good
   0x060   LATCHUP_MASK      RO     0             [15:0] channels masked by rails off for good
   0x064   BANK0_RECORD      RO     0             [1:0] source, [2] intact, [3] bad, [31:16] version
   0x068   BANK1_RECORD      RO     0             as BANK0_RECORD
   0x06C   BOOT_STATUS       RO     0             [2:0] result A, [6:4] result B, [8] safe mode, [9] boot done
   0x070   LOG_DROPPED       RW     0             event-log entries dropped, saturating; any write clears
   0x074   ACT_TICKS         RO     0             ticks since the last activity clear
   0x078   ACT_FEAT          RO     0             enabled ticks of the feature gate
   0x07C   ACT_BNN           RO     0             enabled ticks of the classifier gate
   0x080   ACT_HIST          RO     0             enabled ticks of the histogram gate
   0x084   ACT_TLM           RO     0             enabled ticks of the telemetry gate
   0x088   ACT_CFG           RO     0             enabled ticks of the configuration gate
   0x08C   SEL_NETWORK       RO     0             ticks with the network memory selected
   0x090   SEL_QUEUE         RO     0             ticks with the event queue memory selected
   0x094   SEL_COUNTERS      RO     0             ticks with the counter memory selected
   0x098   ACT_CLEAR         WO     --            any write clears ACT_TICKS to SEL_COUNTERS, ACT_ANOM and SEL_ANOMALY
   0x09C   SCRUB_STATUS      RO     0             all memory kinds: [15:0] single-bit upsets, [31:16] uncorrectable, saturating
   0x0A0   RAIL_DELTA0..3    RW     200           [11:0] trip delta above the reference, at 0x0A0 + 4r
   0x0B0   RAIL_ON_STEP0..3  RW     0             [11:0] expected current step at rail turn-on, unsigned, at 0x0B0 + 4r
   0x0C0   RAIL_CHMASK0..3   RW     see below     [15:0] channels powered by rail r, at 0x0C0 + 4r
   0x0D0   CHAN_STEP0..7     RW     0             [11:0] expected step of channel 2i, [27:16] of channel 2i+1, both unsigned, at 0x0D0 + 4i
   0x0F0   RAIL_TOL          RW     32            [11:0] tolerance on expected steps and re-acquisition
   0x0F4   RAIL_HOLDOFF      RW     10            [6:0] hold-off in ms, 1 to 100
   0x0F8   RAIL_SETTLE       RW     200           [11:0] settle after power-on in us (samples), 1 to 4095
   0x0FC   RAIL_MASK_TIME    RW     500           [11:0] mask window after a commanded step in us, 1 to 4095
   0x100   RAIL_WINDOW       RW     60            [7:0] three-trip window in seconds, 1 to 255
   0x104   RAIL_BASE_SHIFT   RW     4             [3:0] baseline filter shift, 1 to 8
   0x108   SCRUB_PASS_TICKS  RO     0             ticks taken by the last complete scrub pass, saturating
   0x10C   SCRUB_PASSES      RO     0             complete scrub passes since reset
   0x110   MEM_ERR0..9       RO     0             memory kind k at 0x110 + 4k: [15:0] single-bit upsets, [31:16] uncorrectable, saturating
   0x138   SCRUB_PERIOD      RW     32            [5:0] scrub pass start interval in units of 65,536 ticks, 1 to 40
   0x13C   MEM_ERR10         RO     0             memory kind 10 (anomaly memory), fields as MEM_ERR0
   0x140   FLASH_CRC         RO     0             CRC-32 of the range of the last good FLASH_CRC command
   0x144   UPLOAD_STATUS     RO     0             [2:0] command, [3] busy, [6:4] result, [31:16] value
   0x150   RAW_RATE          RW     10            [15:0] token rate in raw events per second, 0 to 65535
   0x154   RAW_BURST         RW     16            [7:0] token bucket size in raw events, 1 to 255
   0x158   HK_PERIOD         RW     0             [7:0] housekeeping period in second ticks, 0 (off) to 255
   0x15C   RAW_SENT_TOTAL    RO     0             raw events sent since reset, saturating
   0x160   RAW_DROPPED_TOTAL RO     0             raw events dropped since reset, saturating
   0x164   HK_SKIPPED        RO     0             housekeeping packets skipped since reset, saturating
   0x168   HIGH_WATER        RO     0             [4:0] event queue high-water mark, [12:8] assembly slot high-water mark
   0x16C   ACT_ANOM          RO     0             enabled ticks of the anomaly gate
   0x170   SEL_ANOMALY       RO     0             ticks with the anomaly memory selected
   0x400   PAGE_BUFFER       RW     0             64 words at 0x400 + 4i, one flash page, byte 0 in bits 7:0 of word 0
   ======= ================= ====== ============= ===========================================================

``RAIL_CHMASK`` resets to ``0x003F``, ``0x0FC0``, ``0x3000`` and ``0xC000`` for rails 0
to 3. The scrub unit section gives the reset value, unit and range of ``SCRUB_PERIOD``,
and the configuration engine section the fields of ``FLASH_CRC`` and
``UPLOAD_STATUS``. The system unit section gives the values that ``ACT_FEAT`` to
``SEL_COUNTERS``, ``ACT_ANOM`` and ``SEL_ANOMALY`` hold when initialization has ended. Offsets 0x148, 0x14C, 0x174
to 0x3FC and 0x500 to 0xFFC are unmapped.

``PAGE_BUFFER`` accesses are passed to the configuration engine. A write completes when
the engine takes it, and a read returns the word that the engine sends back, so both
can take longer than a register access (system unit section). A write is refused with
SLVERR, and changes nothing, while ``UPLOAD_STATUS`` shows a PROGRAM running. An access
that the engine has not completed 255 ticks after its execution tick ends with SLVERR
(read data 0), so the bus always answers.

The high-water marks hold the largest occupancy of the classifier queue (0 to 16) and
of the assembly slots (0 to 16) since the start of the last housekeeping packet, or
since reset. ``RAW_SENT_TOTAL``, ``RAW_DROPPED_TOTAL`` and ``HK_SKIPPED`` are
triplicated, so a single upset never changes them.

.. table:: STATUS fields

   ===== ============= ==========================================================
   Bit   Name          Meaning
   ===== ============= ==========================================================
   0     INIT_DONE     memory initialization finished
   1     ACTIVE        an image or the safe set has been activated
   2     SAFE_MODE     both images failed, the safe set is active
   3     CFG_BUSY      the engine runs, waits for or has queued a sequence or command
   5:4   SOURCE        source of the bank in force (0 none, 1 A, 2 B, 3 safe set)
   6     PAUSED        the classifier is paused
   7     PARITY        current period parity
   8     BANK          bank in force
   9     SWAP_PENDING  a verified staged image waits for the next boundary
   10    DEFERRED      a scheduled boundary is being deferred
   11    SCRUB_SLOW    copy of ``IRQ_STATUS.SCRUB_SLOW``, cleared with it
   12    UPLOAD_BUSY   an erase, program, stage or CRC command runs
   ===== ============= ==========================================================

.. table:: IRQ_STATUS fields

   ===== ============ ===========================================
   Bit   Name         Set when
   ===== ============ ===========================================
   0     WATCHDOG     the watchdog expires
   1     BOOT_DONE    a boot or stage ends, good or bad
   2     SAFE_MODE    safe mode is entered
   3     RAIL_OFF     a rail is turned off for good
   4     LOG_DROP     an event-log entry is dropped
   5     PPS_JUMP     a PPS jump is recognized
   6     WEIGHT_UE    an uncorrectable network or table word is read
   7     HIST_READY   a histogram packet has been sent in full
   8     SCRUB_SLOW   a scrub pass has run longer than 50 ms
   9     UPLOAD_DONE  an erase, program, stage or CRC command ends
   ===== ============ ===========================================

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.

.. table:: COMMAND opcodes

   ====== ============ ============ ==================================================================
   Opcode Name         Argument     Action, and when it is refused (SLVERR)
   ====== ============ ============ ==================================================================
   0x01   REBOOT       --           boot A, else B, into the shadow bank for the next boundary; refused while CFG_BUSY
   0x10   RAIL_CLEAR   rail 0 to 3  re-arm a rail turned off for good; refused if the rail is not off for good
   0x11   RAIL_NOTICE  rail 0 to 3  announce a signed load step of ``value[11:0]`` codes on the rail (mask window starts)
   0x20   ERASE        --           erase sector ``value`` (0 to 15) of slot A; refused while CFG_BUSY
   0x21   PROGRAM      --           program page ``value`` (0 to 255) of slot A from the page buffer; refused while CFG_BUSY
   0x22   STAGE        --           load A into the shadow bank for the next boundary (``value`` 0); refused while CFG_BUSY
   0x23   FLASH_CRC    --           CRC-32 of ``value[15:8]`` + 1 pages of slot A from page ``value[7:0]``; refused while CFG_BUSY
   ====== ============ ============ ==================================================================

Opcodes 0x20 (ERASE), 0x21 (PROGRAM), 0x22 (STAGE) and 0x23 (FLASH_CRC) are upload
commands. The configuration engine section gives their arguments and refusal rules. A
write of one of them is passed to the engine in the tick after its execution tick and
is accepted only when the engine accepts it there. Its response comes two ticks later
than that of another register write.
Any other opcode, or an argument out of range, is refused.

Simultaneous requests on one register
-------------------------------------

The outcomes below hold where a software access and a hardware update meet in one tick.

.. table:: Outcomes of simultaneous requests

   ================================================ ===============================================================
   Case                                             Outcome
   ================================================ ===============================================================
   W1C of an IRQ_STATUS bit and a hardware set      the bit stays set
   read and write of one register in the same tick  the read returns the value before the write
   TIME_CTRL.ARM write and a PPS edge in one tick   no load at this edge; the load is taken at the next edge
   PERIOD_LEN write during a period                 applies to the current period from the next second tick on
   ACT_CLEAR write and an active tick               the counters read 0 after the write; that tick is not counted
   RAIL_EN write and a trip of that rail            the trip wins; the write takes effect when the rail is back on
   RAIL_CLEAR and a new trip in the same tick       cannot happen: the rail is off for good and cannot trip
   REBOOT or upload command while CFG_BUSY          refused with SLVERR
   WDOG_KICK in the tick the watchdog expires       the expiry is taken; the kick restarts the count afterwards
   LOG_DROPPED write and a drop in one tick         the counter reads 1 afterwards
   page-buffer write and read waiting together      the write is passed to the engine first
   page-buffer write while a PROGRAM runs           refused with SLVERR, nothing is passed
   upload command while the engine cannot take it   refused with SLVERR, no command is passed
   HK_PERIOD write and a second tick in one tick    the second tick is counted against the old period
   housekeeping packet due while one is pending     the new one is skipped and counted in HK_SKIPPED
   ================================================ ===============================================================

Configuration image
===================

An image is a fixed byte layout, little-endian throughout. Image A is at flash address
0x000000 and image B at 0x010000, each in a 64 KiB slot. The block never erases or
programs B's slot.

.. table:: Image layout

   ============= ======= =====================================================
   Byte offset   Bytes   Content
   ============= ======= =====================================================
   0             4       magic 0x4E4E5242 ("BRNN" in byte order)
   4             2       format version, 2
   6             2       image version
   8             4       length in bytes of the whole image, 12,092
   12            4       reserved, 0
   16            640     parameter section, 160 words
   656           9,792   network section, 136 rows of 72 bytes
   10,448        1,536   anomaly section, 64 rows of 24 bytes
   11,984        104     region table, 26 CRC-32 words
   12,088        4       image CRC-32 over bytes 0 to 12,087
   ============= ======= =====================================================

Region 0 is the parameter section, regions 1 to 17 are network rows ``8(i-1)`` to
``8i - 1`` and regions 18 to 25 are anomaly rows ``8(i-18)`` to ``8(i-18) + 7``.
Region table word ``i`` is the CRC-32 of region ``i``'s bytes. The boot accepts format
version 2 only, so an image of any other version fails its header check. All CRCs are
zlib's ``crc32()`` (reflected polynomial 0xEDB88320, initial value and final XOR
0xFFFFFFFF). An image is good when the magic, the format version and the length match,
every region CRC matches and the image CRC matches.

Parameter section
-----------------

The parameter section is a sequence of 32-bit words, split into tables. Word ``w`` of the
section goes to table and table address as listed. Unused bits and reserved words must
be 0 and are ignored.

.. table:: Parameter tables

   ========= =========== ============ ======= ======================================================
   Words     Table       Table id     Entries Entry fields
   ========= =========== ============ ======= ======================================================
   0-31      INGRESS     0            32      channel c at 2c: [13:0] THRESH, [29:16] REARM;
                                              at 2c+1: [3:0] BASE_SHIFT (4 to 12), [7:4] GAP (1 to 8), [23:8] HOLD
   32-47     SHAPER      1            16      lane l at 4l: [6:0] RISE (8 to 64), [13:8] FLAT (4 to 32), [23:16] PILEUP_PRE;
                                              4l+1: [23:0] PZ (Q8); 4l+2: [15:0] NORM_GAIN, [21:16] NORM_SHIFT; 4l+3 reserved
   48-55     WINDOW      2            8       layer i at i (0 to 5): [11:0] window in ticks; 6, 7 reserved
   56-59     RULE        3            4       pattern p at word p/16, bits 2(p mod 16)+1 : 2(p mod 16)
   60-75     GAIN        4            16      channel c: [15:0] GAIN (Q4.12), [31:16] OFFSET (signed)
   76-132    THERMO      5            57      level k = 19j + i of energy j at word k/2, bits [8:0] (k even) or [24:16] (k odd)
   133-136   CLASSIFIER  6            4       word 0: [15:0] MARGIN, [16] ENABLE, [17] ANOM_ENABLE, [31:24] ANOM_THRESH; 1 to 3 reserved
   137-153   PRESCALE    7            17      class c at c/2, [15:0] (c even) or [31:16] (c odd); word 16: [15:0] ambiguous prescale,
                                              [31:16] ANOMALY prescale
   154-159   --          --           6       reserved
   ========= =========== ============ ======= ======================================================

Out-of-range parameter values are used clamped to their range (for example a RISE of 5
acts as 8).

Network section
---------------

Row ``r`` (0 to 135) is 72 bytes. Bytes 0 to 63 hold weight bits 0 to 511 (bit ``i`` is
bit ``i mod 8`` of byte ``i / 8``). Bytes 64 to 71 hold four 16-bit threshold words
``TH0`` to ``TH3``. A weight bit 1 stands for +1 and 0 for -1. Section 7.5 gives the use
of each row.

Anomaly section
---------------

Row ``r`` (0 to 63) is 24 bytes. Bytes 0 to 15 hold weight bits 0 to 127 in the byte
order of the network rows, and bytes 16 to 23 hold ``TH0`` to ``TH3``. Rows 0 to 31 are
the encoder and rows 32 to 63 the decoder (section 7.6). An encoder row uses ``TH0``
only, and its ``TH1`` to ``TH3`` are ignored. The rows go to table 9 (ANOMALY) in the
format of the anomaly unit section.

Event processing
================

Ingress
-------

A slot counter runs over 0, 1, 2, 3 and is forced to 0 on every tick with
``adc_frame`` high. On each tick, lane ``s`` takes sample ``x`` of channel
``c = 4s + slot`` from ``adc_data[14s+13:14s]``. Each channel thus sees one sample every
four ticks; ``n`` below counts a channel's samples and ``t(n)`` is the local tick at
which sample ``n`` was on the port.

The fast trigger uses the difference ``d[n] = x[n] - x[n - GAP]``. Every channel has an
``armed`` flag (set after reset) and a hold counter ``h``.

* If ``armed`` and ``d[n] >= THRESH``, a channel trigger fires on sample ``n`` and
  ``armed`` clears.
* If not ``armed`` and ``d[n] < REARM``, ``armed`` sets and ``h := HOLD``.
* Otherwise, if ``h > 0``, ``h := h - 1``.

The baseline ``B`` is a 22-bit accumulator with 8 fractional bits. It is updated as
``B := B + (((x << 8) - B) >>> BASE_SHIFT)`` on every sample with ``armed`` set and
``h = 0`` before the sample is used, and held otherwise. The first sample after reset,
and the first sample after the channel becomes enabled, seeds ``B := x << 8``. The
sample passed to the shaper is ``v[n] = x[n] - (B >> 8)`` (signed 15 bits), using ``B``
before the update on that sample.

A channel is enabled when ``CHAN_EN`` has its bit set and ``LATCHUP_MASK`` has not.
The system unit registers the mask before the ingress registers it again, so an enable
change takes effect from the second tick after the register shows it. A disabled channel, and every channel
before the first activation, raises no trigger and keeps ``armed`` set, while its
difference history keeps running.

Each channel trigger carries the tag {bank, parity, time}: ``time = t(n)``, and the
period parity and bank in force in tick ``t(n)``. It goes to the shaper (as a mark on
the sample), to the coincidence unit and, as a singles count, to the histogram unit.
Up to four channel triggers occur in one tick, one per lane.

Shaper
------

Every lane time-shares one trapezoidal filter over its four channels, with the lane's
setting: ``k = RISE``, ``m = FLAT``, ``l = k + m``, ``M = PZ`` and the normalization
``G = NORM_GAIN``, ``S = NORM_SHIFT``. All arithmetic is exact integer arithmetic:

* ``e[n] = v[n] - v[n-k] - v[n-l] + v[n-k-l]``
* ``p[n] = p[n-1] + e[n]``
* ``r[n] = 256 p[n] + M e[n]``
* ``q[n] = q[n-1] + r[n]``

``v`` of samples before a filter start counts as 0. For a preamplifier step of height
``A`` with decay constant ``tau`` samples and ``M = 256 / (exp(1/tau) - 1)``, the flat
top of ``q`` is about ``256 A k (M/256 + 1)``.

For a channel trigger on sample ``nt``, the peak is ``Q = max q[n]`` over
``nt + k <= n <= nt + l``. The height is
``H = min(65535, max(0, (Q G + 2^(S-1)) >> S))`` (for ``S = 0`` no rounding term). The
result carries the trigger's channel and tag and is produced after sample ``nt + l``
of that channel has been filtered.

Pile-up. The pre interval is ``P = max(PILEUP_PRE, l)``. A trigger on sample ``nt``
is flagged pile-up if the same channel had another trigger within the ``P`` samples
before it, or has one on samples ``nt + 1`` to ``nt + l``. A flagged trigger gets height
0; a trigger flagged by the pre interval produces its result at once, and the capture
of a trigger flagged by a later one is closed at once. At most one capture per channel is
therefore open.

Restart and settle. When a boundary changes the active bank and any of the lane's
RISE, FLAT or PZ differs between the two banks, the lane restarts: all four channels'
sums and histories are cleared, every open capture ends at once with the settle flag,
and every trigger on the lane's channels in the next ``2k + m`` samples is flagged
settle. A settle-flagged trigger ends as reload pause. An uncorrectable word read from
a delay memory restarts that channel's filter the same way.

Coincidence
-----------

An event is opened at tick ``t0`` by one or more channel triggers with time ``t0``
that join no open event. A trigger of layer ``L`` with time ``t`` joins an open event
when ``(t - t0) mod 2^32 <= WINDOW[L]``. Where several open events qualify, it joins the
one with the oldest ``t0`` (lowest slot number if equal). Triggers of one tick that join
no open event open exactly one event together. A trigger for a channel that is already a
member of the event joins it and marks the event as piled up. The event's tag is the tag
of its opening triggers.

An event's windows close when triggers of time ``t0 + Wmax + 1`` could arrive, where
``Wmax`` is the largest of the six windows of the event's bank. Its layer pattern
(bit ``i`` set when a channel of layer ``i`` is a member) then indexes the rule table of
the event's bank, which gives 0 (not a coincidence), 1 (classify) or 2 (veto); 3 acts as
0. When the rule is 0, the event counts in ``NOCOINC`` and no trigger is created. When
the rule is 1 or 2, one trigger is created: it counts in ``TRIGGER`` and, once every
member's shaper result has arrived, in exactly one fate by the order of section 7.7.

There are 16 assembly slots. When triggers open an event and no slot is free, they go
to the overflow tracker, which keeps only a pattern, the opening time ``t0`` and the
tag. While the tracker's window is open, every trigger that joins no open event and
falls inside the tracker's window for its layer joins the tracker, even if a slot has
become free. When the tracker's window closes, a pattern whose rule is classify or veto
creates one trigger with the fate dead time; any other pattern creates none. A trigger
that joins no event, finds no slot and falls outside the tracker's window counts only
in its channel's singles.

Feature extraction
------------------

For a classified event, with ``hit`` the member channels less those disabled in the
tick the feature unit starts the event, and ``h_c`` the height:

* ``e_c = min(65535, max(0, ((h_c GAIN_c) >> 12) + OFFSET_c))`` for ``c`` in ``hit``, else 0.
* ``E0 = e0 + ... + e5``, ``E1 = e6 + ... + e11``, ``E2 = e12``, ``E3 = e13``,
  ``E4 = E0 + E1``, ``E5 = E4 + E2 + E3``, each saturated to ``2^19 - 1``.
* Log code: ``L(0) = 0``; otherwise with ``j`` the position of the leading one and
  ``f`` the four bits below it (zero-filled), ``L(E) = 16 j + f + 1``.
* Feature bit ``19 j + i`` (``j`` 0 to 5, ``i`` 0 to 18) is ``L(Ej) >= THERMO[19 j + i]``.
* Bits 114 to 125 are ``hit`` of channels 0 to 11, bit 126 of channel 14 and bit 127 of
  channel 15.

The raw record is ``t0`` in bits 31:0, ``hit`` in 47:32, the pattern in 53:48,
``L(Ej)`` in bits ``54 + 9j + 8 : 54 + 9j`` and ``h_c`` of every channel in ``hit`` in
bits ``108 + 16c + 15 : 108 + 16c``. The height field of every other channel is 0, and
this includes a member channel that was disabled in the tick the feature unit started
the event.

Classifier
----------

Feature bit ``i`` is the input ``x_i`` (1 for +1, 0 for -1). A neuron with weight bits
``w`` over ``N`` inputs has ``pc = popcount(XNOR(x, w))``.

.. table:: Network rows

   ========= ===================================== ==============================================
   Rows      Neurons                               Use of weights and threshold words
   ========= ===================================== ==============================================
   0-63      layer 1, neuron ``4r + g``            weights ``128g`` to ``128g+127`` over the feature bits, ``THg``
   64-127    layer 2, neuron ``2(r-64) + g``       weights ``256g`` to ``256g+255`` over layer-1 outputs, ``THg`` (g = 0, 1)
   128-135   class ``4(r-128) + g``                weights ``128g`` to ``128g+127`` over layer-2 outputs, ``THg`` as offset
   ========= ===================================== ==============================================

A hidden neuron outputs ``(pc >= TH[14:0]) XOR TH[15]``; weight bit ``i`` of a group
applies to input ``i``. A class score is ``pc + TH`` with ``TH`` signed. The winning class
is the highest score, the lowest class number among equal scores. The runner-up score is
the highest score among the other classes. The event is ambiguous when the winning score
minus the runner-up score is less than ``MARGIN``. A bank whose CLASSIFIER ``ENABLE`` is
0 classifies nothing: its events end as reload pause.

Anomaly network
---------------

Every event whose classifier pass starts while ``ANOM_ENABLE`` of its bank is set also
runs through the anomaly network, a 128-32-128 autoencoder. Its result changes no fate,
except that an uncorrectable anomaly row ends the event as reload pause (rule 5 of the
fate order). A flagged event is counted in its class or ``AMBIGUOUS`` counter as before
and once more in ``ANOMALOUS``.

* Encoder row ``n`` (0 to 31) gives hidden bit ``h_n = (pc >= TH0[14:0]) XOR TH0[15]``,
  with ``pc`` the XNOR popcount of its 128 weights and the feature vector ``x``.
* Decoder row ``k`` (anomaly row ``32 + k``) holds the weights ``w_kj`` from ``h_k`` to
  output ``j``. Output ``j`` counts ``c_j = popcount over k of XNOR(h_k, w_kj)`` (0 to
  32) and is ``x_hat_j = (c_j >= TH[14:0]) XOR TH[15]``, with ``TH`` the word ``TH(j mod 4)``
  of decoder row ``j / 4``.
* The score is ``popcount((x XOR x_hat) AND care)``, 0 to 128.
* The event is flagged when the score is at least ``ANOM_THRESH`` of its bank.

The care mask leaves out every feature bit that a masked channel forces to zero or
shifts. A channel is masked when it is not in ``CHAN_EN & ~LATCHUP_MASK`` in the tick the
feature unit starts the event, which is the mask that gives ``hit``.

.. table:: Care mask

   ============== ===================================================
   Feature bits   Left out when any of these channels is masked
   ============== ===================================================
   0-18 (E0)      0 to 5
   19-37 (E1)     6 to 11
   38-56 (E2)     12
   57-75 (E3)     13
   76-94 (E4)     0 to 11
   95-113 (E5)    0 to 13
   114 + c        channel ``c`` (``c`` 0 to 11)
   126, 127       channel 14, channel 15
   ============== ===================================================

Each event uses the anomaly rows, ``ANOM_ENABLE`` and ``ANOM_THRESH`` of its own bank,
so a swap between images with different networks splits exactly at the boundary. An
event whose bank has ``ANOM_ENABLE`` clear, or that ends without a classifier pass, gets
no anomaly pass, and its score and flag are 0. So does an event whose anomaly result the
classifier does not get (classifier section), which is logged as ``ANOM_MISSED``.

The queue holds 16 events, and up to three more are held beyond it: one staged for
the next pass, one in its pass and one finishing its argmax. An event that arrives when
the 16 queue entries are taken ends as reload pause while the classifier is paused and as
dead time otherwise.

Fates and counters
------------------

Every created trigger ends in exactly one fate counter of its period's half, by the
first rule that applies.

.. table:: Fate order

   ===== ============== ========================================================================
   Order Counter        Rule
   ===== ============== ========================================================================
   1     RELOAD         the bank of the tag is not usable (no image, safe set, marked bad), a member is settle-flagged,
                        a rule or window word of the bank read uncorrectable, a member result is still missing
                        12,288 ticks after ``t0``, or the event reaches a full queue while the classifier is paused
   2     VETO           the rule is veto
   3     PILEUP         a member is flagged pile-up, or a channel fired twice in the event
   4     DEADTIME       overflow tracker (whether its rule is classify or veto), or a full queue while the
                        classifier is not paused
   5     RELOAD         an uncorrectable network, anomaly or table word was read for the event, the bank's
                        ENABLE is 0, or the bank was marked bad while the event was queued
   6     AMBIGUOUS      winning score minus runner-up below MARGIN
   7     CLASS0..31     the winning class
   ===== ============== ========================================================================

A half holds 64 counters of 32 bits, which wrap.

.. table:: Counters of a half

   ======= =============== =================================================
   Index   Name            Counts
   ======= =============== =================================================
   0-31    CLASS0..31      events of class 0 to 31
   32      VETO            fate veto
   33      PILEUP          fate pile-up
   34      AMBIGUOUS       fate ambiguous
   35      DEADTIME        fate dead time
   36      RELOAD          fate reload pause
   37      TRIGGER         triggers created
   38-53   SINGLES0..15    channel triggers of channel 0 to 15
   54      NOCOINC         events whose rule was 0
   55      RAW_SENT        raw events of the half sent
   56      RAW_DROPPED     raw events of the half dropped
   57      FLUSHED         triggers ended by a close time-out (also counted in RELOAD)
   58      ANOMALOUS       flagged events (also counted in their class or AMBIGUOUS)
   59-63   --              0
   ======= =============== =================================================

Conservation: in every half, ``TRIGGER`` equals the sum of counters 0 to 36, and
``ANOMALOUS`` never exceeds the sum of counters 0 to 31 and 34. A flagged fate writes
its class or ``AMBIGUOUS`` counter and ``ANOMALOUS``, each write with its own grant of the
counter port, and the fate counts as retired for the close rule only when both writes
have retired.

Closing a half
--------------

Half ``p`` closes when all of the following hold: at least 4,112 ticks have passed
since the boundary that ended period ``p`` (guard time: longest window 4,095 plus the
ingress-to-coincidence latency), no assembly slot or overflow tracker holds an event of
parity ``p``, no singles, created-trigger or dead-time count of parity ``p`` is pending,
and the triggers created with parity ``p`` equal the fates of parity ``p`` whose counter
write has retired. The close releases the bank that period used.

If a half has not closed 2^20 ticks after its guard time ended, counting only ticks in
which the classifier is not paused, it closes anyway: the difference between created
triggers and counted fates is added to ``RELOAD`` and to ``FLUSHED``, and the log entry
``CLOSE_FLUSH`` is written. A fate that arrives for a half after it closed is dropped.

A closed half is sent as a histogram packet and then cleared; it is free once its last
clear has retired.

Configuration engine
====================

SPI and flash sequences
-----------------------

The SPI master uses mode 0 (SCLK idle low, data changes on the falling edge, sampled
on the rising edge), most significant bit first. SCLK is 64 MHz / (2 (``SPI_DIV`` + 1)),
16 MHz by default and at most 32 MHz. Chip select is high for at least 4 SCLK periods
between commands.

Every flash read sequence (boot, stage, region reload) begins with status polling:
command 05h is sent and the status byte read, repeatedly, until bit 0 (write in
progress) is 0. If it is still 1 after ``FLASH_TIMEOUT`` x 65,536 ticks, the sequence
fails as a bad image would, with result 5 and the log entry ``FLASH_TIMEOUT``. Data is
then read with command 03h and a 24-bit address, in one continuous read of the image.

Boot
----

Boot starts when initialization ends. Every command and status poll of the boot runs at
the reset values of ``SPI_DIV`` and ``FLASH_TIMEOUT`` until ``BOOT_STATUS.BOOT_DONE`` is
set, whatever is written to them meanwhile. It loads image A into bank 0, writing every table
and network row as the data arrives and computing every CRC on the way. If A is good,
bank 0's record becomes {A, version, intact} and bank 0 is activated. If not, image B is
loaded the same way; a good B is activated as {B, version, intact}. If both fail, the
safe set (a constant table with the classifier disabled) is written into bank 0 with
the record {safe set, version 0, not intact}, the block enters safe mode, and bank 0 is activated. In safe
mode every trigger ends as reload pause. Activation forces a boundary. The results are
reported in ``BOOT_STATUS`` (0 not tried, 1 good, 2 bad header, 3 bad length, 4 bad CRC,
5 flash time-out) and logged (``BOOT_GOOD``, ``IMAGE_BAD``, ``SAFE_MODE``,
``ACTIVATE``).

A REBOOT command, and a watchdog expiry, load A, else B, into the shadow bank (the bank
not in force) once that bank has been released, and set the pending swap for the next
scheduled boundary. Starting such a sequence clears any pending swap; only a sequence
that ends with a good image sets it.

Uploads rewrite image A's slot one 256-byte page at a time through the page buffer,
with the ERASE, PROGRAM and FLASH_CRC commands, and STAGE then loads A into the shadow
bank with every check. A good stage sets the pending swap, and the first histogram
packet after the next scheduled boundary names A and its new version. A bad stage
logs IMAGE_BAD, leaves the shadow bank's record not intact, and the image in force
runs on untouched. The engine never erases or programs B's slot.

Latch-up supervisor
===================

Each rail has a state and a baseline, all triplicated. ``RAIL_STATUS`` gives the state.

.. table:: Rail states

   ===== =========== =========================================================================
   Code  State       Behaviour
   ===== =========== =========================================================================
   0     OFF         rail enable low; left when ``RAIL_EN`` bit r is set
   1     SETTLE      rail enable high for RAIL_SETTLE samples; no trips except above the masked limit
   2     ACQUIRE     16 samples averaged; accepted within RAIL_TOL of the expected level
   3     ON          normal supervision
   4     HOLDOFF     rail enable low for RAIL_HOLDOFF ms after a trip
   5     DEAD        off for good until RAIL_CLEAR
   ===== =========== =========================================================================

In ON, sample ``i`` is over threshold when ``i > B + RAIL_DELTA``, with ``B`` the
baseline (12 bits, filtered as ``Bacc := Bacc + ((i << 8) - Bacc) >>> RAIL_BASE_SHIFT``
with 8 fractional bits). A commanded load step on a rail is a change of ``rail_en`` of
that rail, a change of any ``chan_en`` bit in the rail's ``RAIL_CHMASK``, or a
RAIL_NOTICE. Its expected step ``X`` is RAIL_ON_STEP at rail turn-on, the sum of
``CHAN_STEP`` of the channels switched on (negative for channels switched off), or the
notice's value (signed, -2048 to 2047). While a mask window (RAIL_MASK_TIME us after the step) or SETTLE runs,
the reference ``R`` is the baseline held from before the step (0 at turn-on) plus the
sum of expected steps outstanding, the baseline is not updated, and a sample is over
threshold when ``i > R + RAIL_TOL + RAIL_DELTA``. When the window ends, the mean of the
next 16 samples is accepted as the new baseline only if it lies within RAIL_TOL of
``R``; otherwise the rail trips.

Three consecutive over-threshold samples of one rail trip it. ``rail_en`` of that rail
goes low at most 4 ticks after the tick with the strobe of the third sample, so at most
132 ticks after the first. After RAIL_HOLDOFF ms the rail re-powers (SETTLE, then
ACQUIRE with ``R`` = the pre-trip baseline plus any expected steps not yet absorbed;
RAIL_ON_STEP is not added again, because the pre-trip baseline already holds it). When a trip is the third
within RAIL_WINDOW seconds (counted in second ticks), the rail goes to DEAD, its
``RAIL_CHMASK`` channels enter ``LATCHUP_MASK`` from the next tick, and the log entry
``RAIL_PERM_OFF`` is written. RAIL_CLEAR returns a DEAD rail to OFF and clears its
channels from ``LATCHUP_MASK`` unless another dead rail powers them. A write of
``RAIL_CHMASK`` reaches ``LATCHUP_MASK`` one tick after the register shows it.

``rail_en[r]`` is high in SETTLE, ACQUIRE and ON only. ``chan_en`` follows ``CHAN_EN``
whatever the rail states; a dead rail's channels are masked through ``LATCHUP_MASK``,
and their front ends are unpowered because the rail is off.

Telemetry packets
=================

Packets are sequences of 32-bit words on ``m_axis``, one at a time, never interleaved.
``tdata`` and ``tlast`` are stable while ``tvalid`` is high and ``tready`` low. The byte
stream is the words in order, each word least significant byte first.

.. table:: Packet frame

   ======== ==========================================================================
   Word     Content
   ======== ==========================================================================
   0        [31:24] type, [23:16] format 1, [15:0] payload length ``N`` in words
   1        sequence number (all types, +1 per packet, 0 after reset)
   2, 3     mission time low, high, in the tick the packet's first word was offered
   4..3+N   payload
   4+N      CRC-32 (zlib) of the bytes of words 0 to 3+N, with ``tlast``
   ======== ==========================================================================

.. table:: Packet types

   ==== ============= ===============================================================
   Type Name          Payload
   ==== ============= ===============================================================
   1    histogram     74 words, below
   2    raw event     19 words, below
   3    housekeeping  42 words, below
   4    event log     ``K`` entries (1 to 16) of 3 words: {code[31:24], arg[23:0]}, mission time low, high
   ==== ============= ===============================================================

.. table:: Histogram payload

   ======= =================================================================================
   Word    Content
   ======= =================================================================================
   0       period number
   1, 2    start mission time low, high
   3       start local tick
   4       length in second ticks
   5       length in local ticks (end tick minus start tick, modulo 2^32)
   6       [15:0] image version, [17:16] image source, [24] safe mode, [25] channel mask changed
           during the period, [26] close time-out flush
   7       [15:0] channel mask in force at the start of the period (``CHAN_EN & ~LATCHUP_MASK``)
   8-71    counters 0 to 63
   72, 73  invalid-counter map, bit i for counter i, low word first
   ======= =================================================================================

A packet starts only when the previous one has been loaded. When several are waiting,
a histogram packet goes first, then a housekeeping packet, and raw-event and event-log
packets take turns. At most one packet of another type (53 words, an event-log packet
of 16 entries, is the longest) is sent ahead of a histogram packet, so with ``tready``
high its first word is offered within 56 ticks of the half being closed and offered.

Raw events
----------

Every classified or ambiguous event is offered to the telemetry unit with its raw
record and is never held up by it. While ``CTRL.RAW_EN`` is 1, an event is selected in
two steps, and the event's half counts the outcome in ``RAW_SENT`` or ``RAW_DROPPED``.

#. Prescale. The PRESCALE table of the event's bank gives ``N``, the entry of its class,
   or word 16 bits 15:0 for an ambiguous event. The unit keeps 34 prescale counts ``P``
   (one per class, one for ambiguous events and one for flagged events), all 0 after
   reset. With ``N = 0`` the count is not advanced and selects nothing. Otherwise it
   selects when ``P = 0``, and ``P`` becomes ``P + 1``, or 0 when ``P + 1 >= N``. The first
   event of each class is thus selected, then one in every ``N``. A flagged event also
   advances the anomaly count with ``N`` the ANOMALY prescale (word 16 bits 31:16) by the
   same rule, and it is selected when either count selects it. Both counts advance in
   the same tick, and the token bucket below is tested once for the event. An ANOMALY
   prescale of 0 therefore adds no events, and a class prescale of 0 still lets the
   anomaly count select flagged events of that class.
#. Token bucket. A selected event with trigger time ``t0`` first adds credit
   ``d x RAW_RATE`` to the bucket level ``B``, where ``d = (t0 - t_last) mod 2^32``, or
   ``d = 0`` when that difference is 2^31 or more, and ``t_last`` is the trigger time of
   the previous selected event. ``t_last`` then takes ``t0`` unless ``d`` was forced to 0.
   ``B`` is counted in 1/64,000,000 of a token and is capped at
   ``RAW_BURST x 64,000,000``. The event is sent when ``B >= 64,000,000`` and the raw
   buffer has room, and ``B`` then loses 64,000,000. Otherwise it is dropped and ``B``
   keeps its value.

Events are offered in the order of their transfers on the event link from the coincidence
unit to the feature unit, because the feature unit, the classifier queue and the passes
keep that order. The link carries at most one event a tick. Its output holds the oldest
decided event until the feature unit takes it and chooses the next one in the tick of
that transfer (Coincidence details, Outputs). An event decided while a younger one waits
on the link therefore goes after it. Two events that complete in the same tick are
decided one after the other, the earlier trigger time first, and are offered in that order.

While ``RAW_EN`` is 0 nothing is selected or counted, the prescale counts keep their
values, and the bucket is held full (``B`` at the cap) with no ``t_last``, so the first
selected event after ``RAW_EN`` is set gets ``d = 0`` and ``t_last`` takes its ``t0``.
``RAW_RATE`` and ``RAW_BURST`` are read when an event is selected. An uncorrectable
PRESCALE word reads as ``N = 0`` until region 0 of its bank is reloaded.

A raw event with trigger time more than 2^31 ticks (33.5 s) after the previous selected
event gets no credit, so with a low ``RAW_RATE`` and rare events it can be dropped while
the bucket is below one token.

.. table:: Raw-event payload

   ======= =================================================================================
   Word    Content
   ======= =================================================================================
   0       trigger time ``t0`` (local tick)
   1, 2    mission time of the trigger, low, high
   3       [15:0] hit mask, [21:16] layer pattern, [28:24] winning class, also for an ambiguous event,
           [29] ambiguous, [30] bank, [31] period parity
   4       winning score, signed, sign-extended
   5       runner-up score, signed, sign-extended
   6       margin, winning score minus runner-up score
   7       [15:0] image version, [17:16] image source, of the event's bank; [25:18] anomaly score,
           [26] anomalous
   8-15    height of channel ``2i`` in [15:0] and of channel ``2i+1`` in [31:16]
   16-18   log codes ``L(E2i)`` in [8:0] and ``L(E2i+1)`` in [24:16]
   ======= =================================================================================

The mission time of the trigger is the mission time of the tick in which the unit takes
the event, less ``(local tick - t0) mod 2^32`` of that tick, so a time load in between
shifts it. The image source and version are the bank record of that tick. The payload
has no pile-up flags because an event with a member flagged pile-up ends as pile-up and
is never classified.

Housekeeping
------------

While ``HK_PERIOD`` is not 0, a housekeeping packet is due at every ``HK_PERIOD``-th
second tick. The second ticks are counted from 0 after reset, the count is held at 0
while ``HK_PERIOD`` is 0, and it restarts at 0 at every due tick. A due packet waits
until the stream is free and is sent with the values of the tick in which it starts,
but for words 1, 6 to 24, 34 and 39, which hold the values of the tick before.
At most one packet is pending; a packet that becomes due while another is pending and
does not start in that tick is skipped and counted in ``HK_SKIPPED``.

.. table:: Housekeeping payload

   ======= =================================================================================
   Word    Content
   ======= =================================================================================
   0       period number
   1       ``BOOT_STATUS``
   2, 3    ``BANK0_RECORD``, ``BANK1_RECORD``
   4       ``PPS_STATUS``
   5       [7:0] watchdog count in second ticks
   6       ``RAIL_STATUS``
   7       ``LATCHUP_MASK``
   8, 9    last current sample strobed for rail ``2i`` in [11:0] and for rail ``2i+1`` in [27:16],
           in any rail state
   10, 11  baseline of rail ``2i`` in [11:0] and of rail ``2i+1`` in [27:16]
   12      trips of rail r since reset, refused acquisitions included, in [8r+7:8r], saturating at 255
   13      ``SCRUB_STATUS``
   14-23   ``MEM_ERR0`` to ``MEM_ERR9``
   24      ``SCRUB_PASSES``
   25-33   ``ACT_TICKS`` to ``SEL_COUNTERS``
   34      ``HIGH_WATER``
   35      ``LOG_DROPPED``
   36      ``RAW_SENT_TOTAL``
   37      ``RAW_DROPPED_TOTAL``
   38      ``HK_SKIPPED``
   39      ``MEM_ERR10``
   40      ``ACT_ANOM``
   41      ``SEL_ANOMALY``
   ======= =================================================================================

The high-water marks restart from the current occupancies in the tick after a
housekeeping packet starts.

Event log
---------

An event-log packet carries the entries present when it starts, up to 16. The log FIFO
holds 32 entries. An entry that finds it full is dropped, and every dropped entry is
counted once in ``LOG_DROPPED``, however many are dropped in one tick. A unit never
loses an entry because the FIFO is not ready after reset: in the first tick after reset
no entry is taken and a unit holds its entry until it is taken. Event-log packets are
sent only while ``CTRL.LOG_EN`` is set; entries wait otherwise.

A reset ends a packet in progress without ``tlast``. The receiver discards the partial
packet, which fails its CRC check, and the next packet has sequence number 0.

.. table:: Event-log codes

   ====== ================= ============================================
   Code   Name              Argument
   ====== ================= ============================================
   0x01   PPS_JUMP          flywheel count at the edge, bits 23:0
   0x02   TIME_LOADED       --
   0x03   WATCHDOG          --
   0x04   BOUNDARY_DEFER    period number, bits 23:0
   0x05   FSM_RECOVER       [7:0] unit code (the unit's log source number, 9 for telemetry, 10 for the anomaly unit)
   0x10   BOOT_GOOD         [1:0] source, [23:8] version
   0x11   IMAGE_BAD         [1:0] source, [4:2] result
   0x12   SAFE_MODE         --
   0x13   FLASH_TIMEOUT     --
   0x14   ACTIVATE          [0] bank, [2:1] source
   0x15   SWAP_CANCELLED    [0] bank
   0x16   UPLOAD_DONE       [15:0] value, [18:16] result, [21:19] command
   0x20   RAIL_TRIP         [1:0] rail, [23:12] sample
   0x21   RAIL_REPOWER      rail
   0x22   RAIL_PERM_OFF     rail
   0x23   RAIL_CLEARED      rail
   0x24   ACQUIRE_FAIL      [1:0] rail, [23:12] mean
   0x30   COUNTER_UE        [5:0] counter, [6] half
   0x31   CLOSE_FLUSH       [0] half, [23:8] triggers flushed
   0x40   WEIGHT_UE         [8:0] network memory row, or [9] set and [6:0] anomaly memory row
   0x41   TABLE_UE          table id
   0x42   QUEUE_UE          [3:0] classifier queue entry
   0x43   ANOM_MISSED       [2:0] pass number, [8] the anomaly unit refused the start
   0x50   SCRUB_CE          [3:0] memory kind, [23:4] word
   0x51   SCRUB_UE          [3:0] memory kind, [23:4] word
   0x52   SCRUB_SLOW        scrub pass ticks, bits 31:8
   0xFF   LOG_OVERFLOW      entries dropped
   ====== ================= ============================================

Memories and upsets
===================

Every memory is SECDED-protected through the shared primitives. A correctable error
is corrected on read, the word is written back, and the upset is counted once in
``MEM_ERRk`` of its memory kind and in ``SCRUB_STATUS``, by the first read that
finds it, whether functional or scrub. Reads of the word before the write-back lands
are not counted, and a word with several upsets counts once per repair. An
uncorrectable word is counted at each read that finds it until its owner rewrites it
or stops reading it (scrub unit section). The scrub unit reads every word of every memory except the shaper delay
lines at least once in 50 ms and has a corrected word written back. An uncorrectable counter word marks that counter
invalid in its half's packet, is logged, and the counter restarts from the increment.
An uncorrectable network, anomaly or table word read for an event ends that event as
reload pause, is logged (``WEIGHT_UE`` for a network or anomaly row, ``TABLE_UE`` for a
table word), and pauses the classifier for that bank until the region is reloaded
(region 0 for a parameter table, region ``18 + row / 8`` for an anomaly row). A single upset in one copy of a triplicated register, or in one bit of any
memory word, never changes a telemetered count.

The watchdog counts second ticks while ``CTRL.WDOG_EN`` is set. A kick restarts it. When
it reaches ``WDOG_LIMIT`` it expires: ``IRQ_STATUS.WATCHDOG`` sets, ``WATCHDOG`` is
logged, a REBOOT is started unless the engine is busy, and the count restarts.

Power
=====

The feature, classifier, histogram, telemetry, configuration and anomaly units each
gate the free-running clock with a clock gate of their own. Each gate is enabled only
while its unit holds work or a request for it is pending, and a request wakes it in the
same tick. Every SRAM chip select is active only on an access. The activity registers
count the enabled ticks of each gate and the selected ticks of the network, queue,
counter and anomaly memories, each selected tick one tick after the access.

.. include:: spec/units.rst

.. include:: spec/upsets.rst

Unit details
============

The sections below give each unit's pipeline, latencies and the rules that its designer
settled where the sections above leave a choice. They bind as much as the rest of this
document.

.. include:: spec/sys.rst

.. include:: spec/ingress.rst

.. include:: spec/shaper.rst

.. include:: spec/coinc.rst

.. include:: spec/cfg.rst

.. include:: spec/sel.rst

.. include:: spec/feat.rst

.. include:: spec/bnn.rst

.. include:: spec/anom.rst

.. include:: spec/hist.rst

.. include:: spec/tlm.rst

.. include:: spec/scrub.rst

.. include:: spec/primitives.rst
