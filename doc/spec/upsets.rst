Control state under single upsets
=================================

Every register that holds control state for longer than one event is protected in one
of four ways: it is a self-correcting triplicated register (TMR), its state machine
recovers from an illegal encoding to idle and logs ``FSM_RECOVER`` (recovery), a wait on
another unit or on a response ends after a fixed number of ticks (time-out), or it is
rewritten for each event, packet, access or command (rewritten). One upset may change
the fate of one event, one packet or one register read. It must never hang a unit, stop
the packet stream, leave a channel stuck, leave a count wrong for good or leave a bus
access unanswered. Data registers of the event path, whose upset changes one event at
most, are not listed. The time-outs and their log arguments are given in the unit
sections.

The triplicated registers of the classifier, anomaly, histogram and telemetry units run
on the unit's gated clock, so a copy upset while the gate is closed is repaired only when the
gate next opens. The gate request of each of these units includes a pending scrub request
for the unit's memory, so every gate opens at least once in each scrub pass, and a copy is repaired
at the latest by the end of the next pass. Two upsets in different copies of one register
within one pass interval (``SCRUB_PERIOD``) are therefore the limit of this protection.
The configuration engine's copies run on the free-running clock and are repaired in the
next tick, apart from the initialization flag of its page buffer. The feature unit holds
no triplicated register but the initialization flags of its table memories. Every ECC
memory primitive triplicates its initialization flag on the clock of its memory, so
these flags follow the rule of their unit's gate.

The table below gives each group of long-lived control registers, its protection and the
worst effect of one upset in it.

.. list-table:: Long-lived control state
   :header-rows: 1
   :widths: 10 34 20 36

   * - Unit
     - Register group
     - Protection
     - Worst effect of one upset
   * - scrub
     - sequencer pass flags, kind, word, response timer, pass timer, ``SCRUB_PASS_TICKS``,
       ``SCRUB_PASSES``
     - TMR, walk restart on an illegal kind or word, response time-out (16 ticks)
     - none in one copy; an illegal kind or word in every copy restarts the walk, so the
       pass ends within the bound of the scrub section
   * - scrub
     - error counts
     - TMR
     - none
   * - scrub
     - count pipeline: registered scrub response flags and functional counts, increments
       per kind and totals
     - TMR, written every tick
     - none
   * - all units with a memory
     - error report of the unit, of every two-bank table and of the counter pipeline
       (``fn_corrected``, ``fn_uncorrectable``), map of the uncorrectable table words
       already counted
     - TMR, written every tick
     - none
   * - all units with a memory
     - read stage of a memory wrapper (stage valids and the codeword registered before the
       decoder)
     - rewritten per access
     - the flags of one read: a clean word counted once as corrected, or one detection
       counted twice or left to the next read that finds the word
   * - sys
     - bus channel states, ready flag, write address, data and strobe, page-read flag,
       page-buffer wait counts
     - TMR, recovery, page-buffer time-out (255 ticks)
     - none; a lost answer of the configuration engine ends the access with SLVERR
   * - sys
     - control registers, rail registers, status, time, PPS, watchdog, period state, bank
       and period records, activity counters, log drop count
     - TMR
     - none
   * - sys
     - read address and read data, log slots, ``MTIME_HI`` latch
     - rewritten per access or entry
     - one read value or one log entry
   * - ingress
     - slot counter
     - rewritten by every ``adc_frame``
     - samples of up to three ticks go to the wrong channels
   * - ingress
     - baseline, trigger history, re-arm and hold state
     - rewritten per sample, hold counts down
     - heights offset while the baseline converges again, tracking held for at most
       65,535 samples, one trigger added or lost
   * - shaper
     - filter stage registers between the delay memories and the running sums
     - shadow compare, restart of the flagged channel at its next sample
     - the results of one channel (or of the four channels of a lane) until that restart
   * - shaper
     - running sums, pending restart mask, capture open flags, result queue pointers,
       count and not-full flag
     - TMR
     - none
   * - shaper
     - capture and pile-up distances
     - saturating, a distance past the window ends the capture
     - one result
   * - shaper
     - settings in force
     - compared with the table on every sample
     - one restart of the lane
   * - coinc
     - slot states
     - recovery, ``LOOKUP`` time-out (3 ticks)
     - one event decided twice or late
   * - coinc
     - slot age order
     - one register per slot pair, grant of the lowest request when age gives none
     - events of the slots involved leave out of age order
   * - coinc
     - close pipeline stage valid, tracker flag, slot number, parity and rule index,
       created trigger with its parity and dead-time flag, presented event slot and fate,
       tracker reload counts, tracker open and record flags, tracker tag, pattern and
       bad-table flag, record parity, pattern, bank and bad-table flag
     - TMR
     - none
   * - coinc
     - close pipeline bank and event flags
     - rewritten per close
     - one event or tracker trigger given a wrong fate in its own half
   * - feat
     - loop and compare steps
     - recovery, compare time-out (16 ticks)
     - one event with wrong levels
   * - bnn
     - queue pointers and count
     - TMR
     - none
   * - bnn
     - sequencer and staging state, finish entry
     - recovery, staging time-out (4 ticks), finish time-out (256 ticks)
     - one event lost or ended as reload pause
   * - bnn
     - reload requests, region and bank marks, held parameter reports
     - TMR
     - none
   * - bnn
     - anomaly pass count, pass numbers and result-expected flags of the event in its pass
       and of the finish entry, held result, taken score and flag, held cancel
     - rewritten per event; a held result that names neither the event in its pass nor
       the finishing event is dropped in the next tick; the count needs no repair,
       because the anomaly unit only returns the number it was given
     - one or two events counted without the flag and logged as ``ANOM_MISSED``, or one
       event given the score and flag of a stray result
   * - anom
     - pass sequencer state
     - recovery
     - one pass makes no result, so its event is counted without the flag
   * - anom
     - result buffer entries and ages
     - held result dropped after 256 ticks
     - one result lost, or a stray result held for at most 256 ticks
   * - anom
     - row write pending flag
     - TMR
     - none
   * - hist
     - close sequencer state, close timer, flush flag
     - TMR, recovery, clear time-out (16 ticks), timer held at 0 when idle
     - none
   * - hist
     - readout index, flush step and flush amount
     - TMR
     - none
   * - hist
     - active and closing half, created and retired counts
     - TMR
     - none
   * - hist
     - pending counts, pipeline, fate holds, invalid map
     - rewritten per access or period
     - one counter of one period off, absorbed by the close time-out flush
   * - tlm
     - packetizer state, index and counts
     - recovery, source time-out (1,024 ticks) that closes the packet with its CRC word
     - one short packet
   * - tlm
     - packet number
     - TMR
     - none
   * - tlm
     - housekeeping snapshot
     - SECDED per word, corrected at the front of the snapshot
     - none; two upsets in one word give one wrong word in one packet
   * - tlm
     - CRC, header, arbiter turn, prescale counts, token bucket, housekeeping request
     - rewritten per packet or bounded by its own limit
     - one packet with a bad CRC, one raw-event decision, one housekeeping packet
   * - cfg
     - byte engine, flash sequencer, upload stepping, parser, engine state, banks, release
       tracking
     - TMR on the free-running clock, written only in gated ticks, so a copy is repaired
       in the next tick while the gate is closed
     - none, so no upset can turn a read of image B into an erase or move a write into
       B's slot
   * - cfg
     - region reload result pulse
     - TMR on the free-running clock, written only in gated ticks
     - none, so the classifier never waits for a lost result
   * - cfg
     - received bytes, CRC registers, poll counters, load and reload results
     - rewritten per command or attempt
     - one failed CRC check, which is retried once before the bank is marked bad
   * - sel
     - every rail, step, mask, trip and log register
     - TMR
     - none
   * - lib
     - FIFO pointers and count
     - both pointers return to slot 0 whenever the FIFO empties
     - words of one fill misordered, lost or repeated
   * - lib
     - FIFO pointers, count and not-full flag with the ``TMR`` option
     - TMR
     - none
   * - lib
     - clock-gate enable latches
     - three latches a gate, majority of the gated clocks, reloaded in every low phase
     - none
