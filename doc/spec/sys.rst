System unit details
-------------------

``brn_sys`` holds the register file, the AXI4-Lite slave, the timebases, the period
scheduler with the bank switch, the watchdog, the interrupt logic and the activity
counters. It is built from eleven modules: ``brn_sys_axil`` (bus channels),
``brn_sys_regs`` (address decode, write checks), ``brn_sys_ctrl_regs``
(control, telemetry, scrub and time-load registers), ``brn_sys_rail_regs`` (latch-up
supervisor registers), ``brn_sys_status`` (interrupts, dropped-entry count, telemetry
totals, housekeeping schedule), ``brn_sys_command`` (command decode, command pulses,
upload commands, page buffer accesses), ``brn_sys_read`` (read multiplexer),
``brn_sys_time`` (local tick, mission time, PPS, flywheel, watchdog), ``brn_sys_period``
(periods, bank records, period records), ``brn_sys_log`` (event-log entries) and
``brn_sys_power`` (activity counters). Timing below is given in ticks
relative to named ticks. A value "in tick n" is the value seen between the clock edge
that starts tick n and the edge that ends it.

Ports
~~~~~

The ports below are those of ``brn_sys``. Ports that the unit interfaces do not list
are marked as added.

.. table:: brn_sys ports

   ============================== === ======== ==========================================================
   Port                           Dir Width    Function
   ============================== === ======== ==========================================================
   clk, rst_n                     in  1, 1     clock, synchronous reset
   pps                            in  1        spacecraft PPS, asynchronous
   init_done                      in  1        AND of the units' memory initialization flags
   irq                            out 1        interrupt
   s_axil_*                       --  --       AXI4-Lite slave as listed for ``brn_top``
   local_tick                     out 32       local tick counter
   mission_time                   out 64       mission time
   second_tick                    out 1        one-tick pulse on every second tick
   cur_parity, cur_bank           out 1, 1     parity and bank in force this tick
   processing_en                  out 1        high from the first activation on
   boundary_pulse                 out 1        high in the boundary tick
   bank_usable                    out 2        bank b holds image A or B and is not marked bad
   chan_active                    out 16       ``CHAN_EN & ~latchup_mask`` of the tick before
   log_en                         out 1        ``CTRL.LOG_EN`` for the telemetry unit (added)
   rec_wr_*                       in  --       bank record write, one-tick pulse, always taken
   activate_valid                 in  1        activation request
   activate_ready                 out 1        high in the boundary tick of the activation
   activate_bank, _safe           in  1, 1     activation payload, held with ``activate_valid``
   swap_set_valid, _clear_valid   in  1, 1     one-tick pulses, always taken
   reboot_req                     out 1        one-tick pulse
   cfg_busy                       in  1        a flash sequence runs
   boot_status                    in  10       ``BOOT_STATUS`` bits 9:0
   boot_done_pulse                in  1        a boot or stage ended, good or bad (added)
   spi_div, flash_timeout         out 4, 16    register values
   half_free                      in  2        half p is read out and cleared
   classifier_paused              in  1        ``STATUS.PAUSED``
   weight_ue_pulse                in  1        an uncorrectable network or table word was read (added)
   hist_sent_pulse                in  1        a histogram packet was sent in full (added)
   hdr_parity                     in  1        parity of the record to show
   hdr_record, hdr_chan_mask      out 224, 16  record of the period of parity ``hdr_parity``, a tick late
   scrub_status                   in  32       ``SCRUB_STATUS`` (added)
   mem_err_counts                 in  352      ``MEM_ERRk`` in bits 32k+31:32k (added)
   scrub_pass_ticks, scrub_passes in  32, 32   ``SCRUB_PASS_TICKS``, ``SCRUB_PASSES`` (added)
   scrub_slow_pulse               in  1        a scrub pass took more than 50 ms (added)
   scrub_period                   out 6        ``SCRUB_PERIOD`` (added)
   upl_cmd_valid                  out 1        an upload command, in the tick after its execution tick (added)
   upl_cmd_op, upl_cmd_value      out 8, 16    opcode and value of the command (added)
   upl_cmd_accept                 in  1        the engine accepts the command, read with ``upl_cmd_valid`` (added)
   pb_req_valid, _ready           --  1, 1     page buffer access (added)
   pb_req_we, _addr, _wdata       out 1, 6, 32 write flag, word, write data (added)
   pb_rsp_valid, pb_rsp_data      in  1, 32    read data of an accepted read (added)
   upload_status, flash_crc       in  32, 32   ``UPLOAD_STATUS``, ``FLASH_CRC`` (added)
   upload_busy, upload_done_pulse in  1, 1     ``STATUS.UPLOAD_BUSY``, ``IRQ_STATUS.UPLOAD_DONE`` (added)
   raw_en, raw_rate, raw_burst    out 1, 16, 8 ``CTRL.RAW_EN``, ``RAW_RATE``, ``RAW_BURST`` (added)
   bank_records                   out 40       bank record b in bits 20b+19:20b (added)
   raw_cnt_valid, raw_cnt_sent    in  1, 1     a raw event was sent (1) or dropped (0) (added)
   hk_due                         out 1        a housekeeping packet is due (added)
   hk_skip_pulse                  in  1        a housekeeping packet was skipped (added)
   hk_data                        out 1344     housekeeping payload (added)
   queue_high_water               in  5        classifier queue high-water mark (added)
   slot_high_water                in  5        assembly slot high-water mark (added)
   rail_current, rail_baseline    in  48, 48   rail r in bits 12r+11:12r (added)
   rail_trips                     in  32       trips of rail r in bits 8r+7:8r (added)
   rail_en_req, chan_en_req       out 4, 16    ``RAIL_EN`` and ``CHAN_EN``
   rail_delta, rail_on_step       out 48, 48   rail r in bits 12r+11:12r
   rail_chmask                    out 64       rail r in bits 16r+15:16r
   chan_step                      out 192      channel c in bits 12c+11:12c
   rail_tol to rail_base_shift    out --       register values, widths as in the unit interfaces
   cmd_clear_valid, _notice_valid out 1, 1     one-tick command pulses
   cmd_rail, cmd_value            out 2, 12    argument and value of the last command
   latchup_mask, rail_status      in  16, 32   from the latch-up supervisor
   rail_dead_pulse                in  1        a rail was turned off for good
   m_log_valid, _ready, _data     --  1, 1, 32 event-log entries of this unit
   log_drop_pulse                 in  9        one bit per entry dropped elsewhere (added)
   gate_request                   in  6        gate requests in gate order, for the activity counters
   sram_select                    in  4        network, queue, counter and anomaly chip selects, one tick late
   ============================== === ======== ==========================================================

Bit s of ``log_drop_pulse`` (s = 1 to 8) is the drop pulse of log source s. Bit 0, the
position of this unit, carries the drop pulse of the telemetry log FIFO, because this
unit counts its own drops internally. Any number of bits may be high in one tick, and
each counts one entry.

Bus slave
~~~~~~~~~

The write channel accepts an address and data in either order or together. The
request executes in the tick after the later of the two handshakes, and the response
is offered from the tick after execution until ``bready``. No new address or data is
accepted until that response has been taken, so exactly one write is outstanding. The
read channel works the same way with one read outstanding. Ready signals depend only
on the slave state, never combinationally on a valid.

.. table:: Bus timing, with h the tick of the last address or data handshake

   ========================================= ============
   Event                                     Tick
   ========================================= ============
   request executes (checks, register write) h + 1
   register reads the new value              h + 2
   ``bvalid`` or ``rvalid`` first high       h + 2
   next address accepted                     tick after the response handshake
   ========================================= ============

A read returns the register value in its execution tick, so a read and a write that
execute in the same tick return the value before the write. The ready signals are low
in reset and rise in the tick after ``init_done`` is first seen high, after which
``init_done`` is not looked at again.

A write is refused with SLVERR, and changes nothing, when the strobe is not ``4'hF``,
the address is unmapped, the register is read-only, or the value is out of range or a
refused command. A register with a range is checked on the whole 32-bit word, so a
value with any bit set outside the field is out of range. On a register without a
range, bits outside the fields are ignored and read as 0. A read of an unmapped
address returns SLVERR with data 0. Write-only registers read as 0 with OKAY.

A ``PAGE_BUFFER`` access stays in its execution state until the configuration engine
has answered it. With E the execution tick, ``pb_req_valid`` is high from E until the
tick of ``pb_req_ready``, with ``pb_req_addr`` the word (byte address bits 7:2),
``pb_req_we`` and ``pb_req_wdata`` held. The write response is offered from the tick
after that handshake, and a read response from the tick after ``pb_rsp_valid``, with
``pb_rsp_data`` as read data and OKAY. A page-buffer write with a strobe other than
``4'hF`` is refused with SLVERR and not forwarded, and so is any page-buffer write
in a tick E whose ``upload_status`` of tick E - 1 has bit 3 set and bits 2:0 equal to 2
(a PROGRAM runs). The status is registered before this check, so that the request
depends on no input of the same tick. A page-buffer write executes at least three
ticks after the PROGRAM write that precedes it, so the check is never late. The engine
must take a request and answer a read within a bounded time, because the bus waits for
it.

The engine answers within a few ticks, so a page-buffer access that is still waiting
in tick E + 255 (a write not taken, a read not taken or not answered) has lost its
handshake to a fault. It ends in that tick: ``pb_req_valid`` falls from E + 256, nothing
is written, and the response is SLVERR with read data 0, offered from E + 256. A read
answer that arrives after that tick is ignored. Each channel has its own wait count,
so a read that waits behind a write counts from its own execution tick.

Both channel state machines are triplicated, and so are the write address, data and
strobe, the ready enable after initialization, the page-read issued flag and both
page-buffer wait counts. An illegal
encoding returns the channel to idle in the next tick and writes ``FSM_RECOVER`` with
argument bits 7:0 the unit code 0 and bit 8 (write channel) or bit 9 (read channel) set.

Register effects
~~~~~~~~~~~~~~~~

With W the execution tick of an accepted write, the effects are as follows.

.. table:: Tick of each register effect

   ======================================== ===================================================
   Write                                    Effect
   ======================================== ===================================================
   any read-write register                  reads the new value and drives the unit ports from W + 1
   COMMAND                                  ``reboot_req``, ``cmd_clear_valid`` or ``cmd_notice_valid`` high in W + 1 only
   WDOG_KICK                                the watchdog count is 0 in W + 1
   ACT_CLEAR                                every activity counter is 0 in W + 1 and tick W is not counted
   LOG_DROPPED                              reads the drops of tick W in W + 1
   IRQ_STATUS                               bits written 1 are clear in W + 1 unless set again in tick W
   MTIME_LO read                            latches mission time bits 63:32 of the execution tick
   ======================================== ===================================================

COMMAND checks ``cfg_busy`` and ``rail_status`` in tick W. An upload command (opcode
0x20 to 0x23) with the full strobe is passed to the engine before it executes. With E
its first tick in the execution state, ``upl_cmd_op`` (bits 7:0) and
``upl_cmd_value`` (bits 31:16) are driven from E, ``upl_cmd_valid`` is high in E + 1
only, and ``upl_cmd_accept`` is registered in E + 1. The write waits in the execution
state until W = E + 2, where it is answered OKAY if ``upl_cmd_accept`` was high in
E + 1 and SLVERR otherwise. Its response therefore comes two ticks later than that of
another write. The command leaves registers and the accept enters one, so no path
runs through both units in one tick. The engine acts only on a tick
with ``upl_cmd_valid`` and ``upl_cmd_accept`` both high. The three flags of this
exchange are triplicated, because a flip could issue a command.
Its argument bits 15:8 are ignored. REBOOT ignores its argument
and value. RAIL_NOTICE passes value bits 11:0 as ``cmd_value`` and ignores bits 15:12.
``cmd_rail`` and ``cmd_value`` keep their values after the pulse.

Time
~~~~

``LOCAL_TICK``, mission time and the flywheel count are 0 in the first tick after
reset. The PPS input goes through three two-stage synchronizers whose outputs are
voted, so that one upset stage cannot fake an edge. With s the tick that ends with the
first clock edge to sample ``pps`` high, the voted level is high in s + 2 and the edge
is recognized in tick s + 3, the edge tick. A ``pps`` that is high when reset ends gives
an edge three ticks after reset. The second-tick rules are applied in every tick with
the flywheel count ``F`` and ``PPS_TOL`` of that tick, and ``second_tick`` is high in the
tick of the rule.

The mission time load is taken at an edge in tick te when ``TIME_CTRL.ARM`` reads 1 in
te. Mission time then equals the value that ``TIME_LOAD_HI`` and ``TIME_LOAD_LO`` hold
in te, ARM reads 0 from te + 1, and ``TIME_LOADED`` is logged. The edge is seen one
tick early at the synchronizer output for this purpose. An ARM write executed in te
therefore does not load at that edge, while one executed in te - 1 does, and a load
value written in te - 1 is the one taken. An ARM write in te wins over the clear.

``PPS_JUMP`` carries ``F`` bits 23:0 of the edge tick. The jump count saturates at
65,535.

Periods
~~~~~~~

Every boundary is decided in a decision tick d and takes effect in the boundary tick
tb = d + 1, in which ``boundary_pulse`` is high and the period number, parity, bank and
pending swap already hold their new values. A boundary is decided in d when a request
is present and the half of the new period is free in d, that is ``half_free[p]`` with
p the new parity (parity 0 for the first activation).

.. table:: Boundary requests in the decision tick

   =================== ================================================================
   Request             Condition in tick d
   =================== ================================================================
   forced              ``activate_valid`` high and ``activate_ready`` low
   scheduled           ``second_tick`` high, processing enabled, and the second ticks of
                       the period including this one reach ``PERIOD_LEN``
   =================== ================================================================

The second tick that triggers a scheduled boundary belongs to the ending period, so
a period of N seconds with a steady PPS spans exactly N x 64,000,000 ticks from one
boundary tick to the next. A second tick in a boundary tick belongs to the new period.
``PERIOD_LEN`` is compared with ``>=``, so lowering it ends a longer period at its next
second tick.

When a scheduled request finds the half not free, the boundary is deferred:
``STATUS.DEFERRED`` reads 1 from d + 1 and ``BOUNDARY_DEFER`` is logged with the current
period number. The request is taken again at every later second tick. The deferral
ends at the first of them at which the half is free, or at a forced boundary. If
``PERIOD_LEN`` is raised above the elapsed seconds meanwhile, the next second tick
ends the deferral without a boundary.

A forced boundary sets the bank to ``activate_bank`` and clears any pending swap, so an
activation supersedes a staged image. ``activate_ready`` is high in tb, where the
handshake completes, and ``ACTIVATE`` is logged with the bank and its source as they
read in tb. A forced activation of the safe set (``activate_safe``) sets
``IRQ_STATUS.SAFE_MODE``. A scheduled boundary toggles the bank when a swap is pending.
The pending flag of decision tick d includes a ``swap_set_valid`` pulse of tick d, and a
``swap_clear_valid`` pulse of tick d cancels the swap, because it means that the shadow
bank is being rewritten. A clear wins over a set in the same tick.

The period record of the new parity is written in tb with the period number, mission
time, local tick, the source and version of the bank in force in tb, the safe flag
(source is the safe set) and ``chan_active`` of tb, and with both lengths and the
mask-changed flag 0. In every later tick of the period the mask-changed flag is set
when ``chan_active`` differs from the recorded mask. In the last tick of the period
(the next decision tick) the count of its second ticks is written, saturating at
2^32 - 1. In the next boundary tick the length in ticks is written as that boundary
tick minus the start tick, modulo 2^32. Each field is readable from the tick after
its write. ``STATUS.SOURCE`` and ``STATUS.SAFE_MODE`` follow the record of the bank in
force and read 0 before the first activation.

The system unit assumes that ``half_free[p]`` is low in every tick in which p is the
current parity, apart from the boundary tick that starts the period in p, and that the
configuration engine holds ``activate_valid`` and its payload until ``activate_ready``.

Watchdog
~~~~~~~~

The watchdog count is held at 0 while ``CTRL.WDOG_EN`` is 0. Otherwise each second
tick adds one, and the second tick at which the count reaches ``WDOG_LIMIT`` is the
expiry tick e. In e, ``IRQ_STATUS.WATCHDOG`` is set (reads 1 from e + 1), ``WATCHDOG``
is logged and the count restarts at 0. ``reboot_req`` is high in e + 1 when
``cfg_busy`` is low in e. A REBOOT command accepted in the same tick gives one pulse.
Because the pulse follows the check by one tick, the configuration engine must keep a
request that arrives in the tick it starts another sequence.

Interrupts
~~~~~~~~~~

Each ``IRQ_STATUS`` bit is set by the source below and reads 1 from the tick after.

.. table:: Interrupt sources

   ===== ============ =====================================================
   Bit   Name         Source
   ===== ============ =====================================================
   0     WATCHDOG     watchdog expiry tick
   1     BOOT_DONE    ``boot_done_pulse``
   2     SAFE_MODE    boundary tick of a forced activation with ``activate_safe``
   3     RAIL_OFF     ``rail_dead_pulse``
   4     LOG_DROP     any entry counted in ``LOG_DROPPED``
   5     PPS_JUMP     PPS edge tick of a jump
   6     WEIGHT_UE    ``weight_ue_pulse``
   7     HIST_READY   ``hist_sent_pulse``
   8     SCRUB_SLOW   ``scrub_slow_pulse``
   9     UPLOAD_DONE  ``upload_done_pulse``
   ===== ============ =====================================================

``STATUS.SCRUB_SLOW`` reads ``IRQ_STATUS.SCRUB_SLOW``, so it stays set until that bit
is cleared.

Telemetry registers
~~~~~~~~~~~~~~~~~~~

``RAW_SENT_TOTAL`` and ``RAW_DROPPED_TOTAL`` add each ``raw_cnt_valid`` and
``HK_SKIPPED`` each ``hk_skip_pulse``, and read the new value in the next tick. The
three totals and the housekeeping second count are triplicated.

The housekeeping second count S is 0 after reset and held at 0 while ``HK_PERIOD`` is
0. At every second tick with ``HK_PERIOD`` not 0, S becomes S + 1, or 0 when
S + 1 >= ``HK_PERIOD``, and in that case ``hk_due`` is high in the next tick. A write of
``HK_PERIOD`` does not restart S, so lowering it below S makes the next second tick
due.

``hk_data`` carries the housekeeping payload words 0 to 41 of the interface section.
Words 1, 6 to 24, 34 and 39 come from other units and are registered here first, so they
hold the values of the tick before. The other words are as their registers read in
the same tick.

Event log
~~~~~~~~~

Each of the six codes of this unit has one slot. An entry waits in its slot until
the output register is free, which takes the lowest code first. An entry reaches
``m_log_valid`` two ticks after its event at the earliest. An event whose slot is still
occupied in its tick is dropped, so entries of different codes never displace each
other. Such a drop is counted in ``LOG_DROPPED`` and ``IRQ_STATUS.LOG_DROP`` one tick
after the event, while ``log_drop_pulse`` bits count in their own tick.

Activity counters
~~~~~~~~~~~~~~~~~

``ACT_TICKS`` counts every tick from the tick after reset or after the ``ACT_CLEAR``
tick. The gate counters count the ticks in which ``gate_request[i]`` is high, and the
select counters the ticks in which ``sram_select[i]`` is high. The units register their
selects, so every memory access is counted in the tick after it. All eleven stop when
``ACT_TICKS`` reaches 0xFFFFFFFF (after 67.1 s), so every ratio stays exact over the
window. The clock gates sit in the gated units (see the unit interfaces). Each passes
the clock edge that ends a tick in which its request is high, so outside reset a gate
counter counts the clock edges of its unit.

The counters also count the memory initialization after reset, which ends before the
first register read can complete. Tick 0 below is the first tick after reset. An ECC
memory of D words writes one word a tick from tick 0 and sets its ``init_done`` in tick
D, apart from the network memory, which starts in tick 1 and sets it in tick 513, and the
anomaly memory, which starts in tick 1 and sets it in tick 129. A unit requests its gate
until all of its memories are initialized, and the classifier, anomaly and histogram
units hold it one more tick while their registered selects fall. When
``STATUS.INIT_DONE`` first reads 1, the counters hold the values below.

.. table:: Activity counts after initialization

   ============ ========== ==================================================================
   Register     First read Ticks counted
   ============ ========== ==================================================================
   ACT_FEAT     32         0 to 31, the GAIN table of 32 words (a THERMO lane has 16)
   ACT_BNN      514        0 to 513, the network memory of 512 words and its last select
   ACT_HIST     129        0 to 128, the counter memory of 128 words and its last select
   ACT_TLM      64         0 to 63, the PRESCALE memory of 64 words
   ACT_CFG      ACT_TICKS  every tick, because the boot holds the gate from reset until it ends
   SEL_NETWORK  512        2 to 513, one for each network memory word
   SEL_QUEUE    16         1 to 16, one for each queue entry, the three queue arrays together
   SEL_COUNTERS 128        1 to 128, one for each counter word
   ACT_ANOM     130        0 to 129, the anomaly memory of 128 words and its last select
   SEL_ANOMALY  128        2 to 129, one for each anomaly memory word
   ============ ========== ==================================================================

``ACT_CFG`` reads the same as ``ACT_TICKS`` until the boot ends. The other counters keep
these values until their unit first takes an event, a table write, a scrub request or a
log entry. The scrub reaches the feature unit only after the 120 words of kinds 0 to 2
and the anomaly unit only after the 1,116 words of kinds 0 to 9, and the boot writes no
table before it has read an image header.

Upset protection
~~~~~~~~~~~~~~~~

Every read-write register and every long-lived control state of the unit is a
self-correcting triplicated register: the bus channel states, the command pulses, the
local tick, mission time with its low-word carry, the PPS edge detector, the flywheel
with the registered second tick, the PPS jump limit ``E - T``, ``PPS_STATUS``, the
watchdog count, the period state word (number, bank, pending swap, flags), the period
second count, both bank records, both period records, ``IRQ_STATUS``,
``LOG_DROPPED`` with the registered drop count of this unit's log, the eleven activity
counters, and the bus state listed in the bus slave section. One upset in one copy is
voted out in the same tick and corrected at the next clock edge.

The registers below are not triplicated, because each is rewritten for every transfer,
entry, read or clock cycle, so an upset changes at most that one event and never a count.

.. table:: Registers without triplication

   ================================================ ================================================
   Register                                         Worst effect of one upset
   ================================================ ================================================
   read address, read data and response registers   one transfer returns a wrong value or response
   log slots and the log output register            one entry lost, altered or added
   ``MTIME_HI`` latch                               one ``MTIME_HI`` read returns a wrong value
   ================================================ ================================================
