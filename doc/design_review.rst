=============
Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each worked concrete cases through the plan
and reported only faults they could show. A second reading of the plan
found six more cases (R2 rows), which the specification now settles. The table keeps each failing case, its
severity, what was done about it, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 6 36 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-01
     - high
     - The pattern start rule counted only unread lines, so the last pattern
       of a program could never reach its level and the job hung.
     - Committed lines are counted from the line holding the PATTERN word,
       against min(L, START_LEVEL, lines to the end).
     - interp_random, chanpath_random, top_boundary_waits, top_main_path
   * - DR-02
     - high
     - A burst returning early freed its slot, the slot was reused, and the
       older burst's commit then named the new burst.
     - Completion state lives in the channel's in-order list; a slot holds
       its channel and list entry.
     - fetch_random, fetch_delivery_spread, top_random_programs
   * - DR-03
     - high
     - A full log ring held queued records that could neither be written
       nor dropped, so DRAIN and software waited on each other.
     - Ring space is reserved when a record is accepted; a record that
       cannot reserve is dropped and counted.
     - faillog_ring_fill, faillog_backpressure, top_log_overflow
   * - DR-04
     - high
     - UpdateWR changed on the same edges that sample it.
     - UpdateWR is launched where WRCK rises and the other inputs where it
       falls; SelectWIR changes only while UpdateWR is low.
     - port_divides, port_wir, top_main_path (wrapper model check)
   * - DR-05
     - high
     - A ring in one bank lost its reads to write runs of bank-mates and
       the line buffer ran dry inside a pattern.
     - Rings are striped across four banks by line, with a line buffer of
       at least three lines.
     - fetch_bank_runs, fetch_delivery_spread, top_delivery; the worst bank run of the analysis is not reached (see the known issues)
   * - DR-06
     - high
     - An OCC or PRM that never answered held its channel, and its weight,
       for ever.
     - Every handshake wait has a timeout; the weight is released on entry
       to DRAIN.
     - iso_random, sched_random, top_handshakes
   * - DR-07
     - high
     - A read waiting for ARREADY escaped discard on abort and wrote a
       restarted job's ring; a stale error aborted the next job.
     - Every slot of the channel is marked discard, including a pending
       request; discarded slots never write, commit or raise errors.
     - fetch_flush_pending_ar, fetch_rlast_flush_edge, fetch_stale_error, top_abort_reads
   * - DR-08
     - high
     - A timed job whose start time had passed waited in ARMED for ever.
     - START_MISSED in any state before RUN; times compared in a form that
       cannot underflow; periodic catch-up.
     - sched_random, top_timed, top_abort_states
   * - DR-09
     - high
     - Acknowledges left high across a block reset were taken as fresh.
     - Four-phase rules in every state and after reset.
     - iso_random, port_occ, top_reset_traffic, top_handshakes
   * - DR-10
     - high
     - START_LEVEL above 48 could never be met.
     - START_LEVEL limited to RING_LINES − MAX_BURST_BEATS, PSLVERR above;
       reset value 24.
     - regs_random, top_reg_map
   * - DR-11
     - medium
     - Which bit-mode records landed depended on bus timing.
     - After a channel's first dropped record it logs nothing more in the
       job, so the log is an exact prefix.
     - faillog_backpressure, faillog_bus_error, top_log_overflow
   * - DR-12
     - medium
     - An abort on the edge of admission leaked the weight or was lost.
     - Aborts and drops are taken before admission in the same cycle.
     - sched_random, top_power
   * - DR-13
     - medium
     - A budget write passed its check while an admission on the same edge
       took the sum over the new budget.
     - No admission in the cycle of a budget write.
     - sched_random
   * - DR-14
     - medium
     - A periodic job still busy at its next start had no rule and its
       series stopped.
     - That occurrence is START_MISSED and START_TIME always advances.
     - sched_random, top_periodic
   * - R2-1
     - high
     - Reads still outstanding after END or START_MISSED were not discarded,
       because only aborts marked slots discard, so a restarted job could
       run words of the old program.
     - Every exit from PREP, ARMED or RUN discards the channel's reads and
       empties its ring; a new job fetches only after they have returned.
     - fetch_flush_in_flight, fetch_restart_stale, top_r2_stale_reads
   * - R2-2
     - high
     - A timed job aborted in WAIT entered WAIT again on the next cycle,
       because nothing disarmed the timed start.
     - An ABORT write clears TIMED_EN in every state; a one-shot clears it
       on entry to WAIT; a periodic occurrence that ends without dispatch
       advances START_TIME.
     - regs_random, sched_random, sched_period_ctrl, top_r2_abort_timed,
       top_periodic_abort
   * - R2-3
     - high
     - Launch-off-shift could not work, because nothing switched the shift
       enable between the OCC pulses and the launch had no shift record.
     - The OCC drives the core's at-speed shift enable during the window;
       an LOS capture carries one shift record, driven with ShiftWR high.
     - interp_random, port_occ, top_r2_los
   * - R2-4
     - medium
     - First fills of newly admitted channels could take every read slot
       and starve running channels inside a pattern.
     - Channels in RUN are served first; channels in PREP and ARMED hold at
       most FILL_SLOTS read IDs together.
     - fetch_bank_runs, top_r2_fill_starve
   * - R2-5
     - medium
     - A bit-mode pattern faster than memory stalled mid-shift and still
       posted a verdict from a moved schedule.
     - An underrun aborts the job with UNDERRUN; the specification gives
       the smallest safe divide for each record width.
     - port_underrun, top_r2_underrun
   * - R2-6
     - medium
     - The capture window bounded only the rise of the OCC acknowledge, so
       a late fall could hold back the next request.
     - The acknowledge must rise and fall within the window, or the job
       aborts with CAPTURE_TIMEOUT; a handshake that closes in the last
       cycle of a window lets the next window raise its request on time.
     - port_occ, top_r2_occ_late_fall

Decompressor control
====================

The plan for compressed cores (release 1.1) was reviewed before its design by
a reviewer who had only the requirements, the plan and the released
specification. The reviewer worked the decompressor control outputs through
steps that meet at a capture, boundary waits, aborts and the isolation
gating, and found no serious fault in this part, so it adds no row to the
table above. The rules it checked are covered by ``port_dcmp``,
``chanpath_random``, ``top_dcmp_follow``, ``top_dcmp_abort`` and the proof
``strobe``.

Memory BIST dispatch
====================

The plan for memory BIST dispatch (release 1.2) was reviewed before its
design by a reviewer who had only the requirements, the plan and the
released specification. Its five findings are fixed in the specification
and covered as follows.

.. list-table::
   :header-rows: 1
   :widths: 6 6 36 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-15
     - high
     - POLL's expected value and mask rode in a shift record, whose lanes at
       or above W are masked. A serial POLL for a DONE bit at bit 2 then
       compared nothing and matched while the March was still running. The
       small build's records are only four lanes wide.
     - Fill, expected value and mask are 32-bit fields in shift-bit order in
       a per-channel POLL register filled at decode, never lane-masked and
       independent of MAX_PORT_W.
     - top_poll_serial_done, top_small_poll_serial_done, interp_poll,
       port_poll
   * - DR-16
     - high
     - Four channels collecting 4,096-bit registers at 32 lanes and D = 2
       made about one DATA record per cycle against the writer's 0.85. A
       full staging register dropped a record and, by the prefix rule, the
       rest of every dump.
     - DATA records are never dropped for rate. A sampled SHIFT holds WRCK
       low at k = 0 of a period while the response queue is full, and the
       held cycles are counted in HOLD_COUNT.
     - top_bist_collect_load, top_collect_hold, port_hold, rsp_wait,
       rsp_pace
   * - DR-17
     - medium
     - A bit-mode SHIFT with EXP and COLLECT whose failing cycle also closed
       a DATA record made two records in one cycle against one staging
       register, so one was dropped and the rest of the log was lost.
     - The staging holds two records per channel, and the fail record is
       staged first. A collected cycle is taken only when the staging has
       room for all of its records.
     - top_collect_bit_records, rsp_pair, faillog_cap_dump
   * - DR-18
     - medium
     - With W = 32, D = 2, N = 1 and I = 0 the next attempt was selected
       before the matching response was sampled and compared, so the engine
       saw one more WRCK capture and the schedule differed from the model.
     - Every attempt ends with a decision gap of G_POLL = 4 cycles. The step
       ends with the matching attempt's gap, and the interval follows the
       gap only after a mismatch.
     - top_poll_last_bit, port_poll, port_poll_random
   * - DR-19
     - medium
     - A collecting job run with LOG_CTRL.EN clear logged and counted
       nothing, so it ended DONE and PASS with no repair data in memory and
       no sign of the loss.
     - With EN clear every DATA record is counted in OVERFLOW_COUNT and sets
       TRUNCATED, and LOG_TRUNCATED is posted. Fail records keep the
       released rule.
     - top_collect_log_off, top_bist_log_off, faillog_data_disabled

Maintenance of release 1.2
==========================

Release 1.2 left open two behaviours that a user would take for faults,
and the stricter boundary checks written to close them found three more
points where the design, the decode budget and the specification
disagreed. They are fixed as follows (R3 rows). For R3-1 and R3-2 the
release 1.2 design was run with the new tests, and they fail on it.

.. list-table::
   :header-rows: 1
   :widths: 6 6 36 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R3-1
     - high
     - A SHIFT or LOS capture late behind a PATTERN boundary ended the job
       in UNDERRUN, because the port engine took the step before its
       first record was there, although a boundary is a legal stall point.
     - A SHIFT or LOS capture behind a boundary is not taken until its
       first record is in hand. It waits at the boundary, counted in
       BWAIT_COUNT, and begins four cycles after that record's issue.
     - port_late_first_record, chanpath_lone_long, top_lone_long,
       chanpath_budget. On the release 1.2 design 34 of the 60 cases of
       port_late_first_record, 28 of the 180 programs of
       chanpath_lone_long and 24 of the 32 of top_lone_long end in
       UNDERRUN.
   * - R3-2
     - high
     - A fail record dropped for want of staging ended the channel's log
       for the job, so the repair dump that the same job collected later
       was lost and only counted.
     - After a dropped fail record the job logs no further fail records,
       which stay an exact prefix, but its DATA records are still logged
       under their own rules. The first dropped DATA record ends the log.
     - faillog_drop_data, top_bist_dump_after_drop. On the release 1.2
       design neither test finds a DATA record behind the drop.
   * - R3-3
     - medium
     - A run of PATTERNs pushed on its own took one of the eight places of
       the step queue, so a program within the decode budget waited up to
       four cycles at a boundary.
     - The step queue has a ninth place, its room counts steps only, and
       at most one boundary entry is queued.
     - interp_boundary_places, chanpath_queue_bounds,
       chanpath_lone_commit, top_boundary_run_gaps, top_lone_bounds
   * - R3-4
     - medium
     - A PATTERN pushed fewer than three cycles before the step behind it
       is due ended the job in UNDERRUN, where the boundary rule gave a
       wait.
     - The specification states that a boundary is a step-queue entry that
       must be pushed in time like a step, and that a late one underruns.
     - top_boundary_late_pattern, chanpath_late_pattern
   * - R3-5
     - medium
     - The decode behind the first timed step at dispatch depends on when
       the handshakes and the first fill end, so whether a program waited
       could not be told from the specification.
     - The specification bounds that decode by an earliest and a latest
       start, and a program is within the budget with the latest.
     - top_lone_long in both simulators, chanpath_lone_bounds
   * - R3-6
     - low
     - A fail-log record that moved into the record queue in the cycle in
       which LOG_CTRL.EN rose got no place in the ring, so later records
       were written one place off. The register file refuses LOG_CTRL
       writes while a channel is busy, so the top level cannot reach it.
     - That record takes the first place of the new log.
     - faillog_enable_move

Program CRC check, ring ECC and compare self-test
=================================================

The plan for the last three items of the later hardware work was reviewed
before their design by a reviewer who had only the requirements and the
plan. Release 1.3 builds the program CRC check and covers DR-21 to DR-23.
Release 1.4 builds ECC on the prefetch RAM and covers DR-20 and DR-24.
Release 1.5 builds the compare self-test, for which the review found no
fault.

.. list-table::
   :header-rows: 1
   :widths: 6 6 36 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-20
     - high
     - ECC encoding delays the bank write by a cycle while RLAST still sets
       the burst's done bit, so a one-line burst at a 4 KB split could be
       read before its beat and check bits are in the RAM.
     - The done bit and the commit follow the bank write of the burst's
       last beat; the slot may still be freed at RLAST. The check bits are
       encoded in the stage that registers the beat for its bank write, so
       no cycle is added, and the done pulse leaves the read manager with
       that write.
     - top_ecc_dr20, top_ecc_small_dr20, fetch_ecc_commit,
       fetch_ecc_small_commit, and the assertions read_written_a and
       done_with_write_a
   * - DR-21
     - medium
     - A program passed its CRC pass and was then changed in memory or
       corrupted on the bus before the run read it again, so the core got
       other stimulus and reported a believable verdict.
     - The CRC unit also runs over the lines the run takes, END must be
       the program's last word, and a mismatch at END ends the job ABORTED
       with CRC_ERROR and no verdict.
     - top_crc_changed, top_crc_end_early, top_crc_periodic,
       interp_crc_run
   * - DR-22
     - medium
     - Two periodic weight-8 jobs under a budget of 10, one with a long CRC
       program: a pass that held its weight could not finish before the
       start time, so one job was missed every period.
     - VERIFY comes before WAIT and holds no weight. A timed job enters it
       VERIFY_LEAD cycles ahead of its PREP_LEAD, and enters WAIT by the
       released rule after a match.
     - top_crc_budget, top_crc_budget_s2, sched_random
   * - DR-23
     - medium
     - The pass time had no bound, passes shared the fill IDs, and with
       twelve channels running above the bus rate every freed ID went to
       RUN, so fills and passes stalled until those jobs ended.
     - FILL_SLOTS is a reserve as well as a cap: RUN never takes the
       reserved IDs, and fills and passes share them round robin. The
       specification bounds the pass time.
     - top_crc_reserve, top_crc_reserve_s2, top_crc_pass_bound,
       fetch_reserve, fetch_pass_bound, top_crc_delivery
   * - DR-24
     - low
     - ECC_INJECT could take two stored bits in different codewords of a
       line, both were corrected, and a key-on check concluded that
       detection was broken.
     - ECC_INJECT names one codeword and up to two positions within it.
     - top_ecc_inject, top_ecc_small_inject, fetch_ecc_inject, regs_ecc

Work on ring ECC found two more faults in the plan, which it leaves open.
They are fixed as follows (R4 rows).

.. list-table::
   :header-rows: 1
   :widths: 6 6 36 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R4-1
     - high
     - The plan keeps an uncorrectable line out of the line buffer but
       does not stop the lines behind it in the ring, which are still read
       and delivered. The interpreter
       then takes the next line as the continuation of the program and
       decodes words of the wrong offset in the cycles before the abort
       reaches the port engine.
     - After an uncorrectable line the channel reads no further line and
       asks for no further burst until its job ends. Lines already being
       read are dropped unchecked and not counted.
     - fetch_ecc_double, fetch_ecc_small_double, top_ecc_double,
       top_ecc_small_double, and the assertions bad_line_kept_out_a,
       stopped_no_push_a and stopped_no_alloc_a
   * - R4-2
     - medium
     - A job with CRC_EN has a line corrected in its pass. A per-job
       ECC_CORRECTED flag cleared as OUTCOME is, on entry into WAIT, is
       cleared again after the match, so the job posts DONE without
       ECC_CORRECTED although its RAM corrected an error.
     - The flag is cleared only when a job enters VERIFY or WAIT from
       IDLE, and a correction in the posting cycle still counts.
     - top_ecc_crc, top_ecc_small_crc, top_ecc_inject, regs_ecc

Logic BIST and test access port
===============================

The plan for the logic BIST pattern source of release 1.6 and the test
access port of release 1.7 was reviewed before their design by a reviewer
who had only the requirements and the plan. Release 1.6 covers DR-27 and
DR-28. DR-25, DR-26 and DR-29 belong to the test access port of the next
release, which is not built yet, so no test covers them.

.. list-table::
   :header-rows: 1
   :widths: 6 6 36 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-25
     - high
     - Each end of the test access port's request and acknowledge toggles
       was reset by its own domain alone. After an odd number of accesses a
       START written through the port set the request to 0, ``rst_ni`` fell
       before the clk side took it and cleared that side to 0, so the port
       reported an access done that was never made. With an even count the
       same steps gave an error, an idle ``rst_ni`` could replay the held
       write, and TRST_N alone read as a new request.
     - Either reset clears both toggles and every synchronizer flop of the
       crossing, released through each domain's reset synchronizer. The
       held write data is never reset by the port. An access in flight at a
       crossing reset is made in full or not at all and reports the error
       flag, and an Update-DR while the crossing is in reset sets the error
       flag at once.
     - none yet, test access port of release 1.7
   * - DR-26
     - medium
     - TIMER_HI returned the value latched by the last TIMER_LO read of
       either host. The test access port read TIMER_LO at 0x6_FFFF_FFF0,
       the host read TIMER_LO after the carry, and the port's TIMER_HI read
       gave 7, so a START_TIME came 2\ :sup:`32` cycles (13.4 s) late.
     - One TIMER_HI latch per host, set only by that host's TIMER_LO read.
     - none yet, test access port of release 1.7
   * - DR-27
     - low
     - PRPG_LO and PRPG_HI could be read at any time while the PRPG steps
       every second cycle, so a pair came from two states.
     - A PRPG_LO read latches the high half for the next PRPG_HI read.
     - top_prpg_torn_read
   * - DR-28
     - low
     - A collecting LBIST block at W = 32 and D = 2 under a long WREADY
       stall is lengthened by the collect hold, so the block did not take
       exactly the cycles of its sequence.
     - The exact length is stated for blocks without COLLECT. A collecting
       block is held as a collecting SHIFT is, and the held cycles are
       counted in HOLD_COUNT.
     - top_lbist_collect_hold, top_lbist_timing
   * - DR-29
     - low
     - The safety controller was to judge a job from IRQ_STATUS, which shows
       only the causes enabled in the host's CAUSE_EN. Enabling them
       interrupts the host for jobs it did not start, and the host's clear
       removes them.
     - The safety controller judges a job from the channel's STATUS
       (outcome, verdict and cause), which no host clears. IRQ_STATUS and
       CAUSE_EN stay the host's.
     - none yet, test access port of release 1.7

The review found the LBIST step rate within the decode account (three
entries for every four-cycle pattern at L = 1 and D = 2), the PRPG step
and the three-input phase shifter within the clock, and the ILLEGAL_INSTR
list complete.

Maintenance of release 1.6
==========================

Release 1.6 left three faults in the RTL, two assertions that fired on
legal input, and constraints that timed less than the specification asks.
They are fixed as follows (R5 rows). For R5-1 to R5-3 the release 1.6
design was run with the new tests, and they fail on it. R5-6 is a fault of
the fix of R5-1, and its tests fail on the design with that fix.

.. list-table::
   :header-rows: 1
   :widths: 6 6 36 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R5-1
     - high
     - A PATTERN was released on the lines committed to the ring, and the
       step behind it began four cycles later, but a line committed in the
       release cycle reaches the decode only some cycles later. With W =
       32, D = 2 and a SHIFT whose records 1 to 5 came in a burst answered
       4,000 cycles late, the SHIFT began four cycles after the release
       and the job ended with UNDERRUN in its second period, although the
       program was within the decode budget.
     - A commit that finds the interpreter holding every earlier line
       holds the release of the PATTERN still being decoded until its
       lines are in the interpreter, and a negative lead holds it until the
       decode is no longer behind the account with the latest start (the
       form of R5-6). The interface specification gives both holds in
       Pattern boundaries.
     - chanpath_late_lines, top_refill_records, top_refill_steps,
       top_refill_random, top_small_refill_steps. On the release 1.6
       design 7 of the 25 cases of top_refill_records, all 12 of
       top_refill_steps and 4 to 7 of the 48 jobs of each
       top_refill_random seed end with UNDERRUN.
   * - R5-2
     - medium
     - A periodic occurrence aborted by a CTRL write of 0x2 in PREP or
       ARMED ended ABORTED with START_TIME unchanged, because the advance at
       its end read CTRL.PERIODIC, which the ABORT write had cleared. A
       re-armed job then missed its start.
     - The scheduler keeps whether an occurrence is periodic from the
       cycle of its timed entry, and a CTRL write changes TIMED_EN and
       PERIODIC for later occurrences only.
     - sched_period_ctrl, top_periodic_abort, top_small_periodic_abort
   * - R5-3
     - medium
     - verify_start_apart_a fired when a job with CRC_EN left VERIFY in its
       first cycle (START and ABORT in one CTRL write, or a timed entry with
       START_TIME already reached), and fast_is_exact_a fired when a flush
       met the last stage of a SHIFT's length check. Both stopped the
       simulation of legal input. In the first case CRC_RESULT was also
       cleared when the program sized before was empty.
     - The assertions leave out exactly the cycles in which the flush
       meets the start or the check. New assertions state that a start and
       a flush in one cycle leave nothing running for the channel.
       CRC_RESULT changes only with the result of a pass.
     - interp_crc_entry_exit, interp_crc_empty_run, interp_flush_check,
       chanpath_check_flush, top_crc_entry_exit, top_lbist_window_sweep
   * - R5-4
     - medium
     - The WRCK clock was created on the wrck_o port, so no output delay
       reached that port and the loop of WRCK out and the response back
       within one clk_i period at D = 2 was not constrained. No port had a
       drive or a load, and the clock had no uncertainty.
     - WRCK is generated on the output pin of its register and wrck_o is
       timed as data. The interface specification gives the loop budget,
       and the ports are constrained to it. Every port group has a drive or
       transition and a load, and the clocks a setup and a hold
       uncertainty, each with its reason.
     - make synth, make pnr (see the implementation document)
   * - R5-5
     - low
     - A PATTERN on the last word of a line has its line-count word in the
       line after the L_p lines that the release in front of it covers, so
       a late refill of that line ends the job with UNDERRUN.
     - The interface specification defines L_p up to and including the
       line that holds the next PATTERN's line-count word, or the END
       word, so a release covers that word. The RTL is unchanged.
     - top_refill_random (moves such PATTERNs off the line end)
   * - R5-6
     - medium
     - The hold of R5-1 held every release from a commit at the front until
       the decode had caught up. A program that fits the ring dispatches
       right behind its last commit, which often finds the interpreter
       waiting at the front, so programs within the decode budget waited at
       their boundaries. In the small build, with PROG_LEN 88 and the
       burst of lines 4 and 5 answered late, the CAPTURE behind PATTERN 1
       began two cycles after it was due (BWAIT_COUNT 2) in most of a sweep
       of that burst's latency.
     - Only the release of the PATTERN still being decoded is held: by a
       commit at the front until its lines are in the interpreter, and
       while the decode's lead over the account with the latest start is
       negative. The interface specification gives the lead in Delivery
       figures.
     - top_hold_worked, top_small_hold_worked, top_hold_shapes,
       top_small_hold_shapes, top_hold_random, top_small_hold_random,
       interp_release_holds, chanpath_late_lines, chanpath_lone_commit,
       chanpath_lone_bounds
