Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it and recomputed its budgets. The table keeps every fault they showed, the fix that went into the design, and the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A 250 us cycle keeps class 6 open for 200 us and a launch-time frame falls 125 us into the entry. An open time stored from the entry start and saturated at the longest frame time closes the gate 1.64 us after the entry starts, so the frame completes as GATE.
     - Serious
     - Store the open time after the entry ends, saturated, and add the exact end of the current entry from the cycle timer.
     - Top tests ``gate_long_entry`` and ``gate_long_entry_10g``; the gate-close proof in ``dv/formal/gate``.
   * - R2
     - Back-to-back 64-byte frames at offset 30 without SCI need 7 GHASH multiplies in 13.5 cycles of wire, more than one direction's multiplier slots.
     - Serious
     - Multiply the last data block by H squared and add L times H from a separate network for the length block.
     - Unit tests ``gcm_r2_density`` and ``gcm_r2_unpaced``; top test ``ghash_density``.
   * - R3
     - A 1,000-byte frame on SC 3 AN 1 followed by a frame on AN 2 reads the second frame's H before the first frame's last blocks are multiplied.
     - Serious
     - Two frame contexts per direction, selected by a bit that travels with every GHASH block.
     - Unit tests ``gcm_r3_contexts`` and ``secy_tx_b2b_25g``; top test ``b2b_sc_an``.
   * - R4
     - Random 64 to 2,000-byte frames at 200 ns to 1 us latency. Read IDs held until older reads drain give 17 to 19 M bursts/s against about 20 M/s needed.
     - Serious
     - Free each ID at RLAST and reserve each read's length in an 8 KB circular staging memory at issue.
     - Unit test ``txdma_rate_random``; top test ``throughput``.
   * - R5
     - 64-byte transmit frames need a data burst each plus descriptors, about 36 M reads/s against 26.7 M/s.
     - Serious
     - Carry frames of up to 192 bytes inline in the ring.
     - Unit tests ``txdma_rate_inline`` and ``txdma_rate_inline_1us``; top test ``throughput``.
   * - R6
     - 64-byte receive frames alternating between rings need separate data and completion bursts, 57.8 M/s against 26.7 M/s.
     - Serious
     - Per-ring write combining of data and completion records with a flush timeout.
     - Unit tests ``rxdma_line_rate`` and ``rxdma_line_rate_1us``; top test ``throughput``.
   * - R7
     - A best-effort frame that ends 1 ns before a launch time passes a plain end-before-launch test, but the next start position is then too late and the launch-time frame becomes LATE.
     - Serious
     - A frame is eligible only if its end, rounded up to the next position, is no later than the /S/ position of the earliest pending launch time.
     - Unit tests ``txsched_barrier_25g`` and ``txsched_barrier_10g``.
   * - R8
     - Offset 0 without SCI put word 0 at the XOR stage before its keystream, and counting to /S/ instead of the SFD made the latency vary up to 34 cycles.
     - Serious
     - The SFD word is the fixed point of L, the key read is issued in the cycle after release, data counter blocks go before E(J0), and lane-0 starts are delayed at the output.
     - Unit tests ``secy_tx_modes_25g`` and ``secy_tx_modes_10g`` (the SFD word is checked at exactly TX_LATENCY cycles); top test ``latency``.
   * - R9
     - Check mode delivered a replayed frame, delivered an encrypted frame with a bad ICV, and discarded a frame whose SA was replaced in flight even with C = 0.
     - Serious
     - Apply clause 10.6 of IEEE Std 802.1AE-2018 in full at the in-order commit, with the Late test before the ICV result.
     - Unit test ``secy_rx_cases``; top test ``rx_replay``; ``make model``.
   * - R10
     - A corrected gate list written while a change is pending fires on a half-written list.
     - Serious
     - An admin write while a change is pending cancels it with a status bit and an interrupt.
     - Unit test ``txsched_gcl_cancel``; top test ``gcl_admin_cancel``.
   * - R11
     - At +1000 ppm a fixed lane offset makes positions 1.28 and 1.28256 ns apart, and a launch time in the long gap misses by 0.64128 ns.
     - Serious
     - Scale the lane offset by the current increment everywhere. The residual quarter increment is a property of two start lanes and is listed as a known issue.
     - Unit tests ``txsched_launch_25g_p1000ppm`` and ``txsched_grid_25g_p1000ppm``; top test ``launch_exact``.
   * - R12
     - A flat time truncated to whole nanoseconds picks the wrong lane for a launch time between grid points.
     - Minor
     - Compare flat times with the fraction.
     - Unit test ``txsched_grid_25g``; top test ``launch_exact``.
   * - R13
     - A time read right after a step returned the old time, and nothing bounded the pending adjustments.
     - Minor
     - Hold the write response of an adjustment until it reaches time now.
     - Unit tests ``phc_step`` and ``csr_phc_hold``; top test ``step_read``.
   * - R14
     - A TX soft reset under load cut the frame on the wire and lost its completion.
     - Minor
     - Stop releases, wait for the AXI drain and the frame on the wire, then clear.
     - Top test ``tx_soft_reset``.
   * - R15
     - A counter read in the first cycle after reset returned old memory contents.
     - Minor
     - Sweep the counter memories after reset, hold receive input and counter reads until the sweep ends, and publish its length.
     - Unit test ``lib_cnt_bank``; top test ``counter_hard_reset``.
   * - R16
     - Committing SCI inclusion while frames of that SC are queued made each frame 8 bytes longer than its computed wire length.
     - Minor
     - Take every SC and SA setting from the active tables of the release cycle, which the register block shows the scheduler one cycle ahead. Judge the wire length, gates and barrier in both SecTAG forms and pick one in the decision cycle, and carry every setting in the release token so that the SecY reads no table.
     - Unit tests ``txsched_sectag_25g``, ``txsched_sectag_10g``, ``txsched_sc_moment_25g``, ``txsched_sc_moment_10g``, ``secy_tx_table_moment_25g`` and ``secy_tx_table_moment_10g``.
   * - R17
     - The receive records and the counters had no memory, and one single-port counter memory cannot serve both directions.
     - Minor
     - Size and name both, with separate transmit and receive counter memories.
     - ``make elab`` and ``make synth`` (every array over 4,096 bits maps to a macro).
   * - R18
     - A 64-bit flat nanosecond count covers less than the 48-bit seconds field, so a far launch time wraps the compares.
     - Minor
     - Accept launch and base times only below 2^33 seconds and refuse the rest.
     - Unit test ``txdma_malformed``; top test ``time_range``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A transmit SA taken out of use and committed in use again without a new key. If the commit reloads the next PN, PNs 1 to 5000 are sent again under the same key.
     - Serious
     - Only a key install loads the next PN. Table commits never write it, and an SA out of use keeps its value.
     - Top test ``sa_reenable_pn``.
   * - S2
     - A gate list committed with a past base time holds every Qbv gate closed while the modulo runs, so a launch-time frame due 100 ns later completes as GATE.
     - Serious
     - Run the modulo in the background while the running list keeps the gates, then schedule the change from its result.
     - Top tests ``gcl_past_base`` and ``gcl_past_base_10g``.
   * - S3
     - A forward step while a 2,000-byte frame is on the wire moves time now under its tail, so about 100 bytes leave after its gate has closed.
     - Serious
     - Hold a step or rate change until time ahead reaches the end of the last released frame, then apply it before the next release.
     - Unit tests ``txsched_hold_25g`` and ``txsched_hold_10g``; top tests ``step_under_frame`` and ``step_under_frame_10g``.
   * - S4
     - One receive ring without buffers holds the head of the frame buffer, which fills in about 10 us, and every later frame is dropped, PTP included.
     - Serious
     - Discard a frame whose ring has no posted buffer, count it in that ring's DROPS, and continue with the next frame.
     - Unit test ``rxdma_starved``; top test ``rx_ring_starved``.
   * - S5
     - Four prefetch entries per ring sustain two 64-byte frames per memory round trip, about 11% of line rate on one ring, and a single port cannot serve 8 writes and 8 reads per frame.
     - Serious
     - A 1R1W prefetch store of 32 blocks of 256 bytes, one reserved per ring and the rest shared, so one ring keeps up to 16 prefetches outstanding.
     - Unit test ``txdma_rate_inline`` (one busy ring); top test ``throughput``.
   * - S6
     - 65-byte receive frames for one ring need 17 single-port write-combining accesses in 14.1 cycles of wire.
     - Serious
     - A 1R1W write-combining memory with two data and two record buffers per ring, added to the budgets.
     - Unit test ``rxdma_line_rate_65``; top test ``throughput``.

Third review
------------

The gate-list engine, the release rules with gates and shapers, the clock-change hold, the time pins, the per-class transmit admission and the counters were reviewed from their specification drafts before they were merged.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A pending list change is cancelled, or replaced, 400 ns before its change time T while a 2,052-byte frame released under the new list's open gate is still on the wire, and the old list closes its class 100 ns after T. About 1,300 bytes leave after the close.
     - Serious
     - Lock a known change once time ahead reaches T minus the old list's extension minus 4,096 ns. After the lock a write cancels nothing and a commit waits for the swap.
     - Unit test ``txsched_gcl_straddle``; top tests ``gcl_cancel_after_lock``, ``gcl_cancel_after_lock_10g``, ``gcl_commit_replace`` and ``gcl_commit_replace_10g``.
   * - T2
     - An increment of 2.6 ns was accepted, while every frame-end bound assumes at most +1000 ppm, so a frame ends 9.6 ns after the bound.
     - Serious
     - Refuse INCR_NS and INCR_FRAC writes outside the range that ADJ_PPB gives at +/-1,000,000 ppb.
     - Unit tests ``phc_regs`` and ``csr_refusals``.
   * - T3
     - A GCL_ADMIN_GATES write that clears an open gate while no list runs closes it under a frame released with no close time.
     - Serious
     - A write that closes a gate takes effect 4,096 ns after its time ahead, and the engine reports that time as the close until then.
     - Unit test ``txsched_gcl_nolist``; top tests ``gcl_nolist_gates_write`` and ``gcl_nolist_gates_write_10g``.
   * - T4
     - A backward step of 1 ms would leave the end of the last frame in the old time base, so the wire reads busy and the next held adjustment is never granted.
     - Serious
     - No change needed: the scheduler keeps the wire occupancy in word positions, not in time. An assertion checks that the wire is empty when a step reaches time ahead.
     - Unit tests ``txsched_step_back_25g`` and ``txsched_step_back_10g``.
   * - T5
     - 99 entries of 1 ns ahead of a 1,000 ns window make the engine report the opening about 400 ns late, so a frame that is not too long never fits and its class waits for ever.
     - Serious
     - Not fixed. Entries shorter than 6 ns and cycles shorter than 16 ns are a stated limit, listed in the known issues. The gates stay safe, only late. Superseded by the fifth review, where such lists are refused at commit.
     - Unit test ``txsched_gcl_random`` checks that the engine stays safe with short entries. The wait itself has no test.
   * - T6
     - Launch-time frames due after a pending change, on a class that only the new list opens, complete as TOO_LONG against the old list's windows.
     - Serious
     - While a change is pending the engine reports the larger of the two lists' longest windows.
     - Unit test ``txsched_gcl_pending_window``; top tests ``gcl_swap_toolong_launch`` and ``gcl_swap_toolong_launch_10g``.
   * - T7
     - Holding every rate write until the wire is empty stops release decisions for up to 670 cycles, so a servo's rate updates turn launch-time frames LATE.
     - Serious
     - Apply rate changes without a hold. The frame-end bound already assumes +1000 ppm and time now replays time ahead. Steps, sets and slews keep the hold.
     - Unit tests ``phc_rate_unheld``, ``txsched_servo_25g`` and ``txsched_servo_10g``.
   * - T8
     - The slew term of the frame-end bound applied for a whole slew, so a slew of 1 ns over 1 ms makes long frames TOO_LONG or hold them for the whole slew.
     - Serious
     - The clock exports the nanoseconds the slew will still add, and the bound adds the smaller of that and the frame's span in cycles. TOO_LONG has no slew term.
     - Unit tests ``txsched_slew_slow_25g`` and ``txsched_slew_slow_10g``.
   * - T9
     - Re-deriving the list position after a step takes far longer than the 80 cycles stated, and nothing told the scheduler, so a launch-time frame due 400 ns after a step completes as GATE.
     - Serious
     - The engine raises a settling flag until it has caught up (at most 384 cycles, asserted), and the scheduler takes no decision for a gated class meanwhile.
     - Unit tests ``txsched_gcl_settle``, ``txsched_settle_25g`` and ``txsched_settle_10g``; top tests ``qbv_random_steps_*`` and ``step_pending_launch``.
   * - T10
     - The clock asserted a hold of at most 645 cycles while the scheduler stated 650.
     - Minor
     - One bound of 650 cycles, asserted by the clock's checker.
     - Unit test ``phc_hold_bound``.
   * - T11
     - The release margins assumed an engine delay of at most 6 cycles that the engine did not state, and at 9 cycles the TOO_LONG margin fails.
     - Minor
     - The engine delay is one constant of 7 cycles, asserted by the engine's checker, and the TOO_LONG margin (35 ns) and the launch lead after an opening are derived from it.
     - Unit tests ``txsched_margin_25g`` and ``txsched_margin_10g``.
   * - T12
     - A counter read in the first cycle after reset both waits for the 1,024-cycle sweep and times out with SLVERR after 64 cycles.
     - Minor
     - The 64-cycle rule counts from the end of the sweep.
     - Top test ``counter_hard_reset``.
   * - T13
     - The counter memories had no update budget, while back-to-back receive runts need one update per cycle.
     - Minor
     - Frame updates go through a small queue, checked for overflow, and the MAC and per-class counters collect in flop accumulators that are written in spare slots.
     - Unit test ``lib_cnt_bank``; top test ``counters_line_rate``.
   * - T14
     - Two full classes can take the whole shared pool of 64 pages, leaving a third class its 8 reserved pages.
     - Minor
     - Not fixed, listed in the known issues. Superseded by W1.
     - Top test ``tx_class_isolation`` covers one full class only.
   * - T15
     - The shaper draft froze credit on the true gate state, and the scheduler fed it the engine's report, which is 7 cycles late.
     - Minor
     - The shaper is specified on the engine's report.
     - Top tests ``cbs_gate`` and ``cbs_gate_10g``.
   * - T16
     - A negative CBSn_HI_CREDIT held the frames of its class without a launch time for ever.
     - Minor
     - Refuse a negative HI_CREDIT and a positive LO_CREDIT with SLVERR.
     - Unit test ``csr_refusals``.
   * - T17
     - Setting CTRL.QBV while a frame of the class is on the wire leaves its tail outside the class's windows.
     - Minor
     - Specified: the gate rule covers frames whose decision saw QBV set, from cycle w + 6 of the CTRL write.
     - Unit test ``txsched_modes``; top tests ``qbv_mode_change`` and ``qbv_mode_change_10g``.
   * - T18
     - A launch time 3 to 25 ns after a gate opens completes as GATE because the engine reports the opening late.
     - Minor
     - Not fixed. The lead is stated (29 ns at 25 Gb/s, 34 ns at 10 Gb/s) and listed in the known issues.
     - Unit tests ``txsched_margin_25g`` and ``txsched_margin_10g``.
   * - T19
     - The engine and release drafts gave different TOO_LONG rules.
     - Minor
     - One rule, in the release rules.
     - Unit tests ``txsched_margin_25g`` and ``txsched_margin_10g``.
   * - T20
     - No cycle was given for when a CTRL mode change reaches the scheduler, and ADJUST_PENDING could never be read as 1.
     - Minor
     - Specified: decisions from cycle w + 6 use the new bits, and ADJUST_PENDING reads 0.
     - Unit tests ``txsched_modes`` and ``phc_regs``.

Fourth review
-------------

The gate check against absolute window times, the gate lead, the exact error retirement and the split of the gate-list engine were reviewed from their specification draft before the RTL was merged.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A launch time equal to the opening passes the check at 25 Gb/s and +1000 ppm with T 2.7 ns before the opening, so /S/ and the preamble leave 2.7 ns before it and the SFD and the first data byte also lead it. The draft said only that the first byte could lead, and nothing of /S/ and the preamble.
     - Serious
     - Gate times refer to the SFD, as launch times and timestamps do. "Byte time and SFD time" gives every byte that can start before the opening with its largest lead, the proof checks the span from U to E, and the bound checker asserts the allowance of every release. The departure from the literal invariant is in the known-issues list. Superseded by the fifth review, where gate times are wire times and the opening is checked against /S/.
     - Top tests ``gate_launch_at_open`` (six lines, both rates, -1000, 0 and +1000 ppm), whose wire monitor measures the lead of /S/ and the SFD; bound assertion ``a_gate_opening``; the proof in ``dv/formal/gate``.
   * - U2
     - With no list running and an admin gate open, a clock step moved the opening to the lead time of the step cycle, so launch-time frames due in the first 13 to 33 ns after the step completed as GATE although the gate never closed.
     - Serious
     - A step or set gives every open no-list gate the opening 0 from the report of the cycle after the step.
     - Top tests ``gcl_nolist_step`` and its nine other lines (both rates, -1000, 0 and +1000 ppm, and steps and sets during a slew).
   * - U3
     - In ``step_pending_launch_10g`` the retirement rule and the clock-change rule gave different cycles for the LATE completions, the fall of ``settling`` was only bounded, and the completion-queue depth was given nowhere.
     - Serious
     - One list of every condition that blocks a decision, with exact cycles and the 16-entry completion queue. Outcomes of Qbv classes in the first 393 cycles after a step while a list runs are not exact, and no test depends on them. The fifth review (V1) keeps the 393 cycles.
     - Top tests ``step_pending_launch`` and ``step_pending_launch_10g``.
   * - U4
     - A zero-length entry that closes a class did not split its window under the whole-nanosecond definition, while the engine split it, so window_max said 600 ns where the engine reported 300 ns windows, and a 10 Gb/s frame of 501 ns was neither refused nor sent.
     - Serious
     - A window is a run of executed open entries, and an entry that closes the class ends it also with an interval of 0. window_max uses the same rule. Since the fifth review a commit refuses a zero-length entry that starts before the cycle end, unless it is the last entry of the list.
     - Unit tests ``txsched_gcl_basic`` and ``txsched_gcl_random`` with zero-length entries; top tests ``qbv_random_*``, whose random lists can hold them.
   * - U5
     - A cycle start taken up to four cycles late after a change time becomes known made a launch at the opening complete as GATE or OK depending on an unspecified cycle, and the closed reports after a cancel had no anchor cycle.
     - Serious
     - The lead is 44 ns, so a late cycle start changes no decision when no slew runs. The closed reports after a cancel or replace seen in cycle w + 2 are those of cycles w + 3 to w + 7.
     - Top tests ``qbv_random_*`` (commits and cancels while lists run), ``gcl_cancel_closed`` and ``gcl_cancel_closed_10g`` (releases w + 11 to w + 19 after a cancel and after a replace); bound assertion ``a_gate_lead``.
   * - U6
     - At 10 Gb/s a gate opened by a GCL_ADMIN_GATES write could still be reported closed when a launch at its opening was judged.
     - Minor
     - Specified: the first report that shows the gate is that of cycle w + 8, which belongs to the lead time of cycle w + 1.
     - Top tests ``gcl_nolist_gates_write`` and ``gcl_nolist_gates_write_10g``.
   * - U7
     - Neither the proof nor the bound assertion checks the relation between the lead time and the judged slot, so a wrong lead would show only as GATE outcomes.
     - Minor
     - The bound checker asserts that every Qbv release was judged on a report whose lead time lies 17 to 29 ns after its slot (``a_gate_lead``), and checks the opening against the SFD allowance (``a_gate_opening``). Since the fifth review ``a_gate_opening`` checks the opening against the /S/ time.
     - Bound assertion ``a_gate_lead`` under every test.
   * - U8
     - Entries shorter than the engine can follow delay every cycle's window by the same amount, so a frame that is not too long can wait indefinitely.
     - Minor
     - Stated in the specification and the known-issues list. Superseded by the fifth review, where such lists are refused at commit.
     - None (a limit of the design).

Fifth review
------------

The gate opening against the /S/ time, the too-long margin, the shortest entry and cycle that a commit accepts and the refusal of other lists were reviewed from their specification draft before the RTL changed.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - 128 entries of 8 ns, which the new bounds accept, and a forward step that leaves the lead time 767 ns after a cycle boundary. The engine restarts 951 ns behind and gains under 3 ns an entry, so it is still 571 ns behind when the catch-up stopped after 264 cycles. A launch time 10 ns into the class's window about 500 cycles after the step completed as GATE.
     - Serious
     - The engine does not walk the whole list. It takes a cycle start as soon as the lead time reaches it and leaves the rest of that cycle unloaded, which the draft did not say. A model of that pace gives at most 272 cycles of catch-up for 128 entries of 8 ns at +1000 ppm with a forward slew, so ``settling`` still falls within 384 cycles. The catch-up limit is raised from 264 to 320 cycles so that ``settling`` lasts until the engine has caught up, and the specification states the unloaded entries and the later opening that they give.
     - Unit test ``txsched_gcl_settle_short`` (128 entries of 8 ns, steps at -1000, 0 and +1000 ppm, exact checks from the fall of ``settling``); bound assertion ``a_settle_bounded`` (384 cycles).
   * - V2
     - A commit of a list that is refused, met by an admin write at w + 100 or by a second commit at w + 50, or made while no list runs and an admin gate is open. The refusal cycle was given only as a bound, so CANCELLED or ERROR, the ERROR of a replaced list and the close of the open admin gate after the refusal were undefined.
     - Minor
     - The check of every commit ends in cycle w + 274. An admin write or commit that completes by cycle w + 272 cancels or replaces the change, and the refused list sets no ERROR. After a refusal the gates and closes are as without the commit.
     - Unit test ``txsched_gcl_limits`` (refusals at each bound and of a list that replaces a pending change); top tests ``gcl_refuse_short_entry``, ``gcl_refuse_short_cycle``, ``gcl_refuse_zero_run`` and ``gcl_refuse_all_fast_10g``, which also read PENDING, ERROR and IRQ_SYS_CAUSE[2] across each refusal (see the known issues for the read timing that this assumes).
   * - V3
     - The proof table gave ``a_gate_lead`` as 17 to 29 ns after the slot, while a forward slew puts the lead time of a correct release 7.37 ns after it, and the 7.84784 ns in LEAD_NS no longer followed from any rule.
     - Minor
     - The table gives the asserted range, whose lower bound applies only without a forward slew. A late cycle start does not move the lead time that the assertion reads. The 7.84784 ns are stated as kept, so that the lead time lies at least 17.37 ns after T.
     - Bound assertion ``a_gate_lead`` under every test, with slews in ``txsched_slew_25g`` and ``txsched_slew_10g``.
   * - V4
     - A cycle time of 21 ns was in the range of the register table and of "Cycles and entries" while the new bound refuses it.
     - Minor
     - The cycle time of a list that runs is 22 ns to 10^9 ns, and 1 to 21 ns is answered OKAY and refused after the check.
     - Unit test ``txsched_gcl_limits``; top test ``gcl_refuse_short_cycle``.
   * - V5
     - At 10 Gb/s a lane-4 frame ends 1.92 ns earlier than the lane-0 frame of its slot for some lengths, while the text said the close side was conservative by T - B, which can be 4.48 ns.
     - Minor
     - The margin is stated as the wire time of four bytes, at most 4.48448 ns at 10 Gb/s.
     - The proof in ``dv/formal/gate`` (``a_fit4_rule``, end bound unchanged).
   * - V6
     - The README, the known-issues list and the earlier review rows still gave the SFD reference, the 1 ns margin and the 6 ns and 16 ns limits.
     - Minor
     - The README features and the known-issues list state the new rule, the earlier rows say that they are superseded, and the measured results of ``gate_launch_at_open`` and ``gate_exact_fit`` are replaced when those tests run under the new rule.
     - None (documents).
   * - V7
     - The last entry of a list with an interval of 0 that starts before the cycle end (cycle 10,000 ns, entries 5,000 and 0) was both held to the cycle end and called always too short.
     - Minor
     - The last executed entry lasts from its start to the cycle end, so such an entry is refused only when that is under 8 ns.
     - Unit test ``txsched_gcl_limits``; top test ``gcl_refuse_zero_run``.

Sixth review
------------

The pool admission rule of the page store, which replaced the fixed limit of 32 pool pages per class, was reviewed from its specification draft and the port lists of ``ul_txbuf`` before the RTL was merged. The draft had a dynamic threshold with alpha = 1 alone. The rule judged on page counts alone and was not kept. With the fixes below it cut the pages of a class that streams next to one full class from 40 to 24, and ``tx_class_isolation`` missed line rate. It is superseded by the rule of the seventh review, and the rows below are kept as they were.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Classes A and B fill with 1,996-byte frames one after the other and never drain. A takes 32 pool pages and B 16, so 16 stay free, and a streaming class S with 1,996-byte frames is then refused its second pool frame (8 + 8 <= 8 - 8 fails). S holds 16 pages, two frames, and a wire model of 16 read IDs at 200 ns to 1 us gives 19.5 Gb/s. Filling in turns leaves S 16 pages as well.
     - Serious
     - A class may take pool pages up to a share of 16 while the pool has them (G <= F and Q_c + G <= max(16, F - G)). Two waiting classes then hold at most 48 pool pages in any order, so S can hold 24 pages, and a lone class still reaches 40. With three or more waiting classes S can be left with its own 8 pages, which the specification and the known issues state as a limit. Next to one full class S now gets 24 pages where the former limit gave it 40, which ``tx_class_isolation`` shows (see the known issues).
     - Unit tests ``txbuf_pool`` and ``txbuf_full`` (grants against the rule, counts from the model); bound assertions ``a_grant_rule`` and ``a_refusal_rule`` under every test of ``ul_txbuf``; top tests ``cbs_rate``, which still misses its line share at seed 81, and ``tx_class_isolation``, which now misses line rate (see the known issues). The unit test of two filling classes and one streaming class is written from the specification separately.
   * - W2
     - The draft stated that k waiting classes hold at most 64k / (k + 1) pool pages. Filling one after the other gives 32, then 16, then 8 more, so at k = 2 only 16 stay free (draft 21) and at k = 3 only 8 (draft 16).
     - Minor
     - The specification gives the bounds of the new rule in a table: 32 pool pages for one class, 48 for two in any order, and the whole pool for three or more.
     - ``txbuf_pool`` (40, 24 and 24 pages for classes 0, 1 and 2 filled in turn).
   * - W3
     - A class holding 10 pages asks for 2 while 3 of its pages are returned in the same cycle. Taking G for the grant and returning the pool share of the old count leaves F one page low for ever, and repeated it drains the pool.
     - Minor
     - The store keeps U_c per class and derives Q_c and F from the new counts in one step, returned pages first and the grant on top. Returned pages count two cycles after their event, which keeps the chain and enqueue inputs out of the pool sum, and the specification gives the cycle of each event.
     - Bound assertions ``a_pool_sum`` (F plus the pool pages of every class is 64) and ``a_pages_off_list_held`` (pages off the free list never exceed the pages held) under every unit and top-level test that includes ``ul_txbuf``. No test aims a return of pages at the grant cycle of the same class.

Seventh review
--------------

The page store rule with held classes (a held share of 8 and an open share of 32 pool pages, with the held bit taken from the scheduler) was reviewed from its specification draft by a reviewer who had not seen the RTL. Rates in the table are the reviewer's estimates from the lifetime of a 1,996-byte frame (about 2.05 us at a fixed 1 us latency). The review led to the timed share, to the held bit being taken from the shaper and gate configuration and otherwise only from waiting verdicts, and to the limits in "Page store" of the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - A class fills before any of its heads is judged, so it takes the open share. Two launch-time classes 200 us ahead took 32 pool pages each, and a streaming class was left 8 pages (about 8.0 Gb/s). Shaped and gated classes that post a burst from an empty queue do the same.
     - Fault
     - Fixed. A launch time is no longer a held reason. The DMA marks a request ``rsv_timed``, and a timed request of a class that is not held is judged with the share max(8, F - G). The separate unit test ``txbuf_pool_share`` showed that two far-ahead trains then took 32 and 16 pool pages and left a streaming class 24 pages with idle gaps, so the share was halved to max(8, floor((F - G) / 2)). Two far-ahead trains of 8-page frames now take 16 pool pages each and leave a streaming class 40 pages. The same test showed the same for a shaped and a gated class that post a burst at once, so a class is now also held while a shaper serves it and while its gate is closed, before any head is judged. A shaped class therefore keeps at most 16 pages, about 16 Gb/s of 1,996-byte frames at 1 us, which is a stated limit.
     - Bound assertions ``a_grant_rule`` and ``a_refusal_rule`` (timed share) under every test with ``ul_txbuf``. The transmit DMA bench checks ``rsv_timed`` of every admission. ``txbuf_pool_share`` for the burst, ``cbs_rate`` and the other tests of ``top_cbs.list`` for the shaped classes. ``txbuf_pool_share_timed`` checks the 16 and 16 pool pages of two far-ahead trains against the model and the line rate of a class that streams next to them, and ``txbuf_pool_share_held`` does the same for one such train next to a class that keeps 32 pool pages under a closed gate. ``tx_class_isolation_two`` fills the rings of two launch-time classes with 8-page frames due 200 us ahead while a third class streams 1,996-byte frames at a fixed read latency of 1 us. It checks the stream for line rate after its start-up interval, and every launch-time frame for its position and for one OK completion. The stream held line rate at its list seed on both simulators and at seeds 173 to 175 on the simulator.
   * - H2
     - The held bit fell at every release and rose only at the verdict on the next frame, so a shaped class showed the open share for about 8 cycles per frame and could reach 40 pages.
     - Fault
     - Fixed. The bit changes only at a verdict that keeps the head waiting. A release, an error and a cycle without a verdict keep it.
     - Bound assertion ``a_held_grant_share`` (a grant made while held leaves the class at most 8 pool pages), ``cbs_rate`` at its list seed and seeds 101 to 110. ``txbuf_held_gap`` keeps the ring of a shaped class full over 24 releases, with the scheduler stopped at random points, and checks the held bit of every class in every cycle against a model of "Held classes", every grant made while the class is held against the held share, and the page counts against the model. It then stops the shaper while the head waits for credit and no verdict is taken, and checks that the bit stays set across the next release and falls exactly eight cycles after the release command, at the verdict on the next head, which waits for the wire.
   * - H3
     - The gate part of the held reason was undefined in a slot with no free lane and in cycles without a valid word, so a gated class could read not held while another class sent.
     - Spec gap
     - Fixed. The gate is judged at both lane positions whether or not they are free, and a cycle without a valid word keeps the bit.
     - ``gate_closed_long`` fills the ring of a class whose gate is closed for 100 us, before and during that interval, while another class streams 1,996-byte frames at a fixed read latency of 1 us. It checks the stream for line rate after its start-up interval, and the gated frames for ring order and their windows once the gate opens. It fails, see the known issues.
   * - H4
     - A held launch-time class kept 16 pages, so a train 0.7 us apart at 25 Gb/s would complete frames as LATE.
     - Fault
     - Partly fixed by H1. A launch-time frame is never held, but under the halved timed share a lone train of 8-page frames keeps 16 pool pages (24 pages), which allows one 1,996-byte launch about every 0.68 us at 1 us. Closer launch times are a stated limit.
     - ``launch_train_25g`` posts 24 MACsec frames of FRAME_LEN 1,996 on one launch-time class, launch times 0.70 us apart, at a fixed 1 us read latency, and checks that every frame completes OK within the launch bound and in ring order. It fails, with 5 of the 24 frames LATE at its list seed (see the known issues). ``launch_train_close_25g`` sends the same train 0.66 us apart, checks that each frame completes once as OK or LATE, in ring order and within the bound when sent, and logs the LATE count.
   * - H5
     - A gated class that waits only for the wire or a higher class while its gate is open is not held, and carries up to 32 pool pages into its closed interval. Two such classes leave a streaming class 8 pages.
     - Limit
     - Stated in "Page store" of the specification and in the known issues. Pages cannot be taken back once admitted.
     - ``gcl_pool_close`` lets two gated classes wait at the launch barrier of a higher class until they hold the pool, closes their gates for 60 us and measures a class that streams meanwhile at a fixed read latency of 1 us. It checks every completion and window and the stream against the 8-page rate of the specification less a twentieth (7.51 Gb/s). It fails, see the known issues.
   * - H6
     - With k classes held before they filled, a streaming class has 40 pages for k up to 4, then 32, 24 and 16.
     - Limit
     - The table is in the specification.
     - ``txbuf_held_share`` holds k = 1 to 7 classes before they fill, two by the shapers and the others by a closed gate because a shaper serves one class, and then streams 1,996-byte frames on another class. It checks every grant and the pages of every class against the model, the pages of the streaming class against the table (40, 40, 40, 40, 32, 24 and 16), and line rate for k up to 5. At the testbench's fixed 1 us read latency the stream ran at 24.6 Gb/s for k = 6 and 16.9 Gb/s for k = 7 at the list seed. ``txbuf_pool_share`` covers one and two held classes.
   * - H7
     - The draft said a stream needs about 24 pages. Three 8-page frames give about 23.9 Gb/s at a fixed 1 us.
     - Spec gap
     - The specification gives 32 pages at 25 Gb/s and 1 us, and 16 at 10 Gb/s.
     - ``tx_class_isolation``.
   * - H8
     - Lower classes that wait only for a higher class are not held and can hold the whole pool when the higher class starts. The start-up interval then does not hold.
     - Limit
     - Stated in "Page store" and in the known issues.
     - ``pool_higher_start`` fills the store from full rings of classes 1 and 2 and then starts a stream of 1,996-byte frames on class 6, at a fixed 1 us read latency. It checks that every frame leaves once with status OK, each ring in ring order, and that no lower class is released more than 400 cycles after the last read of a waiting higher frame. It logs the rate of class 6, 13.1 Gb/s in its first 20 us and 24.2 Gb/s after them at its list seed on the simulator.
   * - H9
     - At 10 Gb/s 16 pages are enough, but the cases of H1 and H5 still leave a stream 8 pages (about 5.4 Gb/s).
     - Limit
     - Stated in "Page store".
     - ``txbuf_held_share_10g`` runs the case of seven held classes at 10 Gb/s and checks that the streaming class keeps line rate on its 16 pages. No test runs the cases of H1 and H5 at 10 Gb/s.
   * - H10
     - The room could exceed the rule in the cycle in which the store's held copy rises, depending on which bit the zero follows.
     - Spec gap
     - The room of a class is 0 in the cycle in which the store's copy takes a new value, which the RTL already did, and now also after a refused request with a new ``rsv_timed``. The specification says so.
     - Bound assertions ``a_room_not_optimistic`` (room against the rule on the counts, held copy and timed value of the same cycle) and ``a_room_zero_after_held_change``.
   * - H11
     - The draft did not define the held bit for every decision, nor its cycle, reset value or port.
     - Spec gap
     - "Held classes" gives the bit in cycle t + 1 for every outcome of cycle t, its reset, its port, and the 393 cycles after a step in which either share is accepted.
     - The unit testbench of ``txbuf_pool_share`` and ``txbuf_held_gap`` predicts the bit of every class in every cycle from "Held classes" and compares it where the verdicts are known. No bound assertion compares the bit with a model, so the top-level tests do not check it.
   * - H12
     - The draft weakened the event table and stated FRAME_LEN with the FCS.
     - Spec gap
     - The event table and the single admission port are kept, and FRAME_LEN is at most 1,996, so P is at most 8.
     - ``txbuf_pool``, ``txbuf_full``, ``a_pool_sum``, ``a_grant_rule`` and ``a_refusal_rule``.

Eighth review
-------------

The transmit RTL of the release candidate (``ul_txdma``, ``ul_txbuf`` and the held and sweep parts of ``ul_txsched``) was read line by line against the specification by a reviewer who had not written it. Findings X4, X5 and X7 change rate or a wait bound only, so the specification was corrected to state what the RTL does.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - With TXC_SIZE 100 and TXC_HEAD = TXC_TAIL = 60, TX_ENABLE cleared and TXC_SIZE written to 50, the next five records were written to indices 60 to 64, outside the ring, and TXC_TAIL read 15. A descriptor ring shrunk below HEAD = TAIL in the same way never fetched again until a TX soft reset. Records still in flight after TX_ENABLE was cleared could also pick up a new TXC_ADDR or TXC_SIZE.
     - Fault
     - Fixed. A SIZE at or below TAIL is refused. TXC_ADDR_L, TXC_ADDR_H and TXC_SIZE are also refused unless TXC_HEAD equals TXC_TAIL and every record taken from the scheduler has been written, and a TXC_SIZE at or below TXC_TAIL is refused. The completion writer reports a registered busy flag to the register block and raises it a cycle before it takes a record from an idle state, and it takes the new size without delay for the ring position of the next record.
     - ``csr_ring_size`` (each refused and accepted write). ``txdma_cpl_resize`` resizes the completion ring whenever the writer is idle, also in cycles in which a record is offered and taken in the next cycle, down to TXC_TAIL + 1, and checks the flag in every cycle and every burst against the ring. Bound assertions ``cpl_busy_take`` and ``cpl_busy_unwritten``. At the top level ``ring_resize`` checks the refused writes of both rings after traffic has wrapped them, a record that waits to join a burst included, and single-byte size writes. It then grows, shrinks and moves both rings around their indices and checks that the block reads and writes only the rings as configured. The write in the cycle in which TXC_TAIL reaches the last record taken is not tested at the top level.
   * - X2
     - A descriptor with SC 9 (or a bad buffer sum, too many buffers, no buffers without INLINE, an inline FRAME_LEN above 192 or a bad launch time) and FRAME_LEN 1,500 asked for 6 pages, so it could be refused and hold its ring while the specification admits it at once, and its pages counted against the pool until it was enqueued.
     - Fault
     - Fixed. The parser reads descriptor beats 2 and 3 first and applies the check of the malformed list that the decode uses (one function), so every malformed descriptor asks for 0 pages. The admission request moved one cycle later, to the last descriptor beat, and the entry is popped only when the request is granted.
     - ``txdma_malformed_pool_full`` (FRAME_LEN 1,500 with SC 9 or a bad buffer sum, with a store that admits only requests of 0 pages), ``txdma_malformed`` (0 pages for each of the nine kinds). ``desc_error_no_pages`` fills the page store of the top behind closed gates and checks that the same two descriptors pass HEAD while a one-page frame is refused, and that they complete as DESC_ERROR in ring order.
   * - X3
     - A DESC_ERROR record for SC 9 reported SC 1, because the frame record kept SC [2:0].
     - Fault
     - Fixed. The frame record carries the whole SC byte to the completion record. The page store and the scheduler index the SA tables with its low three bits, which is the whole SC of every frame that is sent.
     - ``txsched_desc_error_sc`` (SC 9, 255 and random values above 7), ``txdma_malformed`` (the SC byte of every DESC_ERROR frame record), ``desc_error_no_pages`` (SC 9 in the completion record at the top).
   * - X4
     - With 5 IDs free and a data read granted in cycle t - 1, a prefetch for a ring with two or more blocks was granted in cycle t with 4 IDs free, because the count is taken in the previous cycle.
     - Spec gap
     - The specification gives the count of free IDs at the start of the previous cycle. The RTL is unchanged, because only the rate is affected.
     - Not tested. The rate tests of ``txdma.list`` pass, and ``throughput`` passes at its list seed and at every sweep seed but 111 on Verilator.
   * - X5
     - The ring hold was released by a data read that was offered and granted at once, not only by one that waited.
     - Spec gap
     - The specification says a data read offered in the previous cycle, whether or not it was issued. The RTL is unchanged.
     - Not tested separately. The rate tests of ``txdma.list`` pass.
   * - X6
     - The layout and synthesis figures of the README predate later RTL changes of ``ul_txdma``, ``ul_txsched`` and ``ul_top``.
     - Risk
     - Fixed at the release. One synthesis run left an adder on the staging RAM address pins at -41.3 ps, so the staging write address is now counted per read ID. The README figures come from one ``make pnr`` over all eleven units and from ``make synth_top`` on the release RTL.
     - ``make pnr``, ``make synth_top``.
   * - X7
     - TXC_COALESCE did not bound the wait of a record that arrives during a burst, because the count restarts while a burst is written, also under ``m_axi_wready`` backpressure.
     - Spec gap
     - The specification states that such a record can wait for the rest of the burst and then TXC_COALESCE cycles. The RTL is unchanged.
     - Not measured by a test.
   * - X8
     - The comment on the reservation under TX stop said the DMA stops asking, which it does not.
     - Comment
     - Fixed. The comment says that the DMA keeps admitting until the clear.
     - Nothing to test.
   * - X9
     - Page counts, the TXC_COALESCE width and the descriptor fields of beat 2 were written as bare bit ranges, and PAGE_COUNT_W was defined twice.
     - Style
     - Fixed. PAGE_COUNT_W is defined once in the common package, COALESCE_W names the coalescing width, and beat 2 is read through ``tx_desc_t``.
     - Lint.
   * - X10
     - Some comments of the ring prefetch, the read port and the page store told history or ran long.
     - Style
     - Fixed. They are a sentence or two.
     - Nothing to test.
   * - X11
     - ``rate_10g_q`` and ``slew_left_a`` to ``slew_left_c`` of ``ul_txsched`` had no reset. ``ul_txbuf`` infers the rate from the word enable.
     - Style
     - The scheduler registers are reset. The rate inference of ``ul_txbuf`` is unchanged.
     - ``txsched.list``.

Ninth review
------------

The release RTL of ``ul_rxmac``, ``ul_secy_rx`` and ``ul_rxdma``, with the receive refusals of the register block and the RX soft reset sequence, was read line by line against the specification by a reviewer who had not written it. Each fault of Y1 to Y10 was shown by a directed unit run, and Y11 and Y12 were found later by tests. The rows below give the fixes that went into the RTL and the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y1
     - An RX soft reset 0 to 20 cycles after an encrypted frame let keystream blocks and tags that the engine returned after the clear into the cleared FIFOs. Every later frame was then delivered as OK with wrong plaintext from byte 42 on, or the GHASH FIFO overflowed.
     - Fault
     - Fixed. The engine drops every receive keystream block and tag of a request made before a clear (see Y11). "Resets" of the specification gives what the RX soft reset does and how long it takes.
     - ``secy_rx_clear`` clears 0, 3, 6, 10, 20 and 60 cycles after a 1,000-byte encrypted frame, sends the next frames from the cycle after the clear and checks every later record, plaintext, engine start and counter.
   * - Y2
     - With a ring disabled, CPL_SIZE shrunk below CPL_TAIL made the DMA write records outside the completion ring. BUF_SIZE below BUF_HEAD would stop the receive path.
     - Fault
     - Fixed. A base or size write is taken only while the ring is disabled and empty, with the DMA holding none of its buffers or records (a registered status from ``ul_rxdma``), and a size at or below the ring's tail is refused. A buffer ring that has taken a frame can be resized only after an RX soft reset.
     - ``csr_rx_ring_rules`` for the refusals, ``rxdma_resize`` for the status and for rings shrunk after a soft reset, and the bound assertions ``a_buf_busy`` and ``a_cpl_busy``, which check that the status never reads empty while the DMA holds part of the ring.
   * - Y3
     - A frame with SC = 0 and ES = 0 went to the SC whose SCI is its source address and port 1, not to the lowest-numbered enabled SC.
     - Fault
     - Fixed. No SCI is compared for such a frame.
     - ``secy_rx_lowest_sc``, with an SC that holds the SCI of the source address, SC 0 disabled and enabled, and an SC with no SA in use.
   * - Y4
     - With MAX_FRAME at 2,037 or more, a frame longer than 2,040 bytes (FCS included) that ends in its last word passed with no length error.
     - Fault
     - Fixed. The MAC also applies the 2,040-byte limit at the frame end.
     - ``rxmac_long_frames`` (MAX_FRAME 4000) and ``rxmac_limit_frames`` (MAX_FRAME 2037), at both start lanes and four clock settings.
   * - Y5
     - A clear in the decide cycle of the commit moved the next PN of a frame that got no record and no count.
     - Fault
     - Fixed. The clear holds the next PN in that cycle. The fix of Y1 does not prevent such a clear, because the commit goes on while the DMA drains.
     - ``secy_rx_clear`` aims a clear at the decide cycle of two valid frames and reads the next PN back.
   * - Y6
     - UNTAGGED and NO_SA records carried whatever the parse found in SC, AN and PN.
     - Spec gap
     - Fixed. These fields are 0 for UNTAGGED and NO_SA, as the completion record table now says.
     - The ``tb_secy_rx`` record check, in ``secy_rx_lowest_sc`` and ``secy_rx_cases``.
   * - Y7
     - A commit that changes RX_SC_SCI while frames of that SC are in flight fails their ICV, because the IV takes the SCI at engine start.
     - Limit
     - Stated in the known issues.
     - No test.
   * - Y8
     - A MACsec runt of 25 to 31 bytes with an SCI holds one frame buffer line until the next record.
     - Limit
     - Stated in the known issues. Such frames are always discarded.
     - No test.
   * - Y9
     - After a valid XPN frame with PN 2^64 - 1 the next PN wraps to 0.
     - Fault
     - Fixed under Y12. The review took it for a limit, and Y12 shows that a replayed frame was accepted.
     - ``secy_rx_xpn_wrap``.
   * - Y10
     - Unnamed constants, a repeated comment and FLAGS bits 5 and 6 set only on frames that get no record.
     - Style
     - Fixed. The constants are named, the comment is rewritten, and the two bits and the unused record fields are removed.
     - ``make lint`` and the unit lists.
   * - Y11
     - Found by the top-level tests of Y1 after the review. An RX soft reset 0 to 20 cycles after an encrypted frame left the receive state of the AES-GCM engine in place: its requests in flight, its loaded contexts and the E(J0) blocks of dropped frames. The GHASH check ``a_ej0_of_frame`` then fired on later frames, and the request-hold checks of the engine and of ``ul_secy_rx`` fired at the clear. Data, verdicts, counters and next PNs were right, because ``ul_secy_rx`` discarded the returns.
     - Fault
     - Fixed. ``ul_gcm`` takes the receive clear. It accepts no receive request in the clear cycle, drops receive keystream and E(J0) for KS_LATENCY (16) cycles from it, drops the receive blocks and tags in the GHASH pipeline and the context loads in flight, and marks both receive contexts unloaded. Transmit work and the derivation of H and H squared go on. The discard in ``ul_secy_rx`` is removed. The request-hold assertions of both units let a clear withdraw a request, and the E(J0) count of the GHASH checker restarts at the clear.
     - ``gcm_rx_clear`` clears the receive side six times with keystream blocks, a context load and a tag in flight, each time in the cycle of a context start, and twice during an H derivation. It runs the unfinished frames again and checks every keystream block, tag, H and H squared against the vectors. ``rx_soft_reset_macsec`` and ``rx_soft_reset_macsec_check`` at the top level, and ``secy_rx_clear``.
   * - Y12
     - After a valid XPN frame with PN 2^64 - 1 the receive next PN wrapped to 0, so the lowest acceptable PN fell back to 1 and a replayed frame first sent with a PN below 2^32 was accepted again.
     - Fault
     - Fixed. The receive next PN has a 65th bit and reaches 2^64. The lowest acceptable PN, the XPN recovery and the Late test are computed in 65 bits, in the parse stage and in the commit alike, and a recovery past 2^64 - 1 stays Late. SA_PN reads the low 64 bits, so 2^64 reads as 0.
     - ``secy_rx_xpn_wrap`` (windows 0 and 16, replays with small PNs and PNs just below 2^64, Check and Strict, replay protection on and off, next PN readback), the ``pn`` proof over next PNs up to 2^64, and the transaction-level model.

Tenth review
------------

The plan for the transmit half of frame preemption (IEEE Std 802.3, clause 99), in which the scheduler plans every cut, was reviewed before any design work by a reviewer who had no part in it. Each finding was checked against the plan, and the plan and the specification carry each fix. Most of the tests that the findings name do not exist yet, and the rows say so.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A 1,000-byte MACsec frame at offset 0 is cut at stream byte 100. The continuation has no header, so its first ciphertext word reaches the XOR stage 17 cycles after its release, while its first keystream block is ready only in cycle 18 or 19. Every preempted MACsec frame would leave with wrong ciphertext and ICV.
     - Serious
     - The data delay of every segment grows until a continuation's first keystream block is ready in time, or continuations get a longer release lead of their own. TX_LATENCY stays one constant of at most 32 for every segment kind, with preemption active or not ("Segments" and "Release-to-SFD latency" of the specification).
     - None yet; planned: continuations cut in the ciphertext at offsets 0, 30 and 50, with and without SCI, decrypted by the independent implementation, with the SMD word of every segment checked at exactly TX_LATENCY cycles. The unit tests ``gcm_suspend_aad``, ``gcm_suspend_cipher``, ``gcm_suspend_multi`` and ``gcm_suspend_rx_stall`` cover the engine's part of a continuation (keystream restart, saved GHASH sum, tags from AESGCM), not its latency.
   * - F2
     - A 2,000-byte preemptable frame is released while no express head waits. An express frame queued 40 ns later waits about 0.6 us, and a launch-time express frame whose head arrives after the release completes as LATE, because the cut was fixed at the release.
     - Serious
     - A preemptable frame is released open-ended, and the scheduler decides at each legal boundary, one release lead ahead of the wire, whether it continues or is cut there. The cut is a command of its own. The specification gives the decision rule and the longest wait of an express frame without a launch time.
     - Partly by the unit tests of the cut planner (``txsched_cut_*``, decisions against the reference model). Otherwise none yet; planned: express frames, launch-time and not, queued at random times after a preemptable frame's release, with no LATE completion and every express wait within the bound of "Wait of an express frame".
   * - F3
     - Class 2 is open for 40.96 ns a cycle. A 200-byte MACsec frame cut greedily at byte 100 leaves 124 bytes that fit no window and cannot be cut, so the preemptable MAC never finishes the frame.
     - Serious
     - A preemptable frame is TOO_LONG when the longest window of its class cannot hold its longest piece that cannot be cut, with preamble and gap. A suspended frame whose class loses such a window at a list change is abandoned and completes as ABORTED. The plan gave the piece as 138 + 64 x addFragSize bytes with MACsec. Recomputed from the cut rule it is 141 bytes at addFragSize 0, because a frame of FRAME_LEN 105 with SCI and offset 50 has no legal boundary and is sent whole, and 137 + 64 x addFragSize above. Without MACsec it is 127 + 64 x addFragSize.
     - None yet; planned: that schedule, a window just long enough and one nanosecond short, and a list change that shortens the window while a frame is suspended.
   * - F4
     - A class 2 frame is cut at its close at 99.8 us and resumed at 250 us while class 7 sends a 64-byte frame every 34.6 ns. About 4,300 completions wait behind its record in the in-order queue, or its timestamp is paired with the wrong frame.
     - Serious
     - The one preemptable frame in progress keeps its completion in a side record with the SFD time of its initial fragment. The record enters the completion queue when the final segment ends or the frame is abandoned.
     - Partly by the Murphi model of the transmit suspend and resume pipeline (``dv/murphi/mm_tx_pipeline.m``) (completion order and the pairing of timestamps with records). Otherwise none yet; planned: that schedule, with every completion and timestamp compared with the model.
   * - F5
     - Classes 7 and 2 share SC 3. An express frame with PN 501 cuts the preemptable frame with PN 500 and commits first, so a receiver with a replay window of 0 discards the preemptable frame as Late.
     - Serious
     - The specification states the reordering. The scheduler counts the express frames of the in-progress frame's SC that overtake it, and at MM_OVERTAKE_LIMIT further ones may not cut it. The plan set the limit to the partner's replay window, but a receiver that has accepted k overtaking frames needs a window of k + 1, so the specification asks for a window of at least MM_OVERTAKE_LIMIT + 1.
     - Partly by the Murphi model of the transmit suspend and resume pipeline (``dv/murphi/mm_tx_pipeline.m``) (no more overtaking frames than the limit). Otherwise none yet; planned: shared and separate SCs, the limit at 0 and above it, received by the block itself in loopback with replay windows 0, equal to the limit (the overtaken frame counts as Late once the limit is reached) and one above it.
   * - F6
     - A planner that turns the time to the next express launch into bytes would divide by the byte time, and the RTL rules allow no divide on signals.
     - Minor
     - The planner works in start positions and bytes. It compares the time of the next /S/ after each candidate end, a count of positions times the span constant, with the demand time.
     - The unit tests of the cut planner (``txsched_cut_*``).
   * - F7
     - The key slot of a suspended frame is taken out of use and a new key installed. The continuation then reloads the new key, and the frame leaves with a wrong ICV.
     - Minor
     - A key install into the slot of a preemptable frame in progress is refused like an install into a slot in use, until the frame's record enters the completion queue.
     - Partly by the Murphi model of the transmit suspend and resume pipeline (``dv/murphi/mm_tx_pipeline.m``) (no continuation reloads a changed key) and by the unit test ``csr_mm_key_refused``, which drives the suspended slot at the register block and checks the refusal and the accepted install after it. Otherwise none yet; planned: a key write to that slot while a frame is suspended at the top level.
   * - F8
     - A boundary of the GHASH input can fall on any byte of an 8-byte word (aad_len 50 puts ciphertext block 0 at byte 2 of a word), so a continuation cannot restart at a word boundary. The lane rounding of the next /S/ adds up to 3 bytes to each cut.
     - Minor
     - The read stream realigns every continuation to its cut byte. The cost of a cut and the wait of an express frame count the rounding.
     - Partly by the unit tests of the cut planner (``txsched_cut_*``, the rounding of the next /S/). The realignment has no test yet; planned: continuations at every byte of a word, compared with the model.

Eleventh review
---------------

The change that gives every transmit class 32 records, defers a frame whose ring entries are still in flight, lets a ring with up to three blocks alternate with data reads and paces reads to the R channel was reviewed from its specification by a reviewer who had no part in it. The specification carries each fix.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The start-up rule promises every start position after 3,200 cycles to every stream of the read table with N at most 16, and the periodic stream at a fixed 1 us (N 15.0) lost positions at three of ten seeds long after that.
     - Serious
     - The design now holds that stream at line rate: reads are paced to the R channel and a ring with up to three blocks alternates with data reads. The read table rates the row yes, and the specification gives the measured rates.
     - ``tx_mix_periodic_1us`` at seeds 180 to 189, ``tx_mix_periodic_long``.
   * - L2
     - Classes 1 to 7 are full behind closed gates and their rings hold every prefetch block but one. Ring 6 defers a 192-byte inline frame and, served like a ring that holds no block, takes the block kept for ring 0, whose class has room and an open gate. Ring 0 then sends nothing until a gate opens.
     - Serious
     - A deferred ring is served like a ring that holds no block only while its class has a free record and no frame of it was refused, and it then counts among the rings that hold none, so the reserve grows with it.
     - No test builds the closed-gate case. ``txdma_full_class_blocks`` covers a full class next to a streaming ring.
   * - L3
     - Ring 7's class holds 32 records behind a closed gate with more than 100 entries posted. It keeps fetching while blocks are free beyond the reserve, up to 26 blocks, and ring 0's stream of 64-byte inline frames at 1 us gets about two blocks, near 3.3 Gb/s.
     - Serious
     - A ring whose class has no free record gets a further block only while it holds fewer than 8.
     - ``txdma_full_class_blocks`` (ring 0 at 25.00 Gb/s, ring 7 at most 8 blocks).
   * - L4
     - ENABLE is cleared while an inline frame's descriptor has been fetched and its data entries have not. The frame waits, HEAD stays on its descriptor, and a drain sequence that waits for HEAD to reach TAIL never ends.
     - Minor
     - The ring is still fetched only while ENABLE is 1. The specification states that such a frame waits until ENABLE is set again or a TX soft reset, and the known issues list the case.
     - ``txdma_deferred_disable``.
   * - L5
     - A ring of SIZE 4 can never hold the four entries of a 192-byte inline frame, so the frame is deferred for ever without a record.
     - Minor
     - Not fixed. The specification and the known issues state the smallest SIZE for an inline frame.
     - None.
   * - L6
     - The rule did not say whether an entry whose read failed counts as returned, so a model could predict one BUS_ERROR record or four.
     - Minor
     - Such an entry counts as returned, and the inline frame completes with status BUS_ERROR and takes all its entries.
     - ``txdma_deferred_errors``.
   * - L7
     - A descriptor block fails and its last entry is an inline descriptor whose data entries lie in the next block, which reads without error. Those data entries are parsed as descriptors.
     - Minor
     - Not fixed, because it predates this change. Listed in the known issues.
     - None.
   * - L8
     - "Ring selection" still chose among rings that have a prefetched descriptor, which a deferred ring has.
     - Minor
     - The rule now names rings whose next frame has all its entries returned.
     - The text.
   * - L9
     - The cycle in which a returned block counts for a waiting frame is not stated, and it decides whether a ring may fetch a part block.
     - Minor
     - Not stated. A verifier can rely on the rules of whole and part blocks but not on the cycle of the switch.
     - None.

Twelfth review
--------------

The change that gives every transmit class 64 records and lets an unscheduled class take pool pages beyond the open share, so that a stream on one ring keeps line rate, was reviewed from its specification draft by a reviewer who had no part in it and did not read the RTL. The draft gave the larger share to every class without a gate or shaper. The specification carries each fix.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Class 2 has CTRL.LAUNCH set and no gate or shaper. Its head is a 1,996-byte frame due 200 us ahead, with frames without a launch time behind it. The class is not held, so those frames take 56 pool pages for the whole lead time, and a stream of class 5 at 1 us is left 16 pages, about 16 Gb/s instead of line rate.
     - Serious
     - Only an unscheduled class, whose ring has CTRL.LAUNCH, CTRL.QBV and CTRL.CBS clear, takes pool pages beyond 32.
     - ``txbuf_pool_keep_gated``: a class with CTRL.LAUNCH alone, and untimed frames behind a launch-time head that waits far ahead, each stop at 40 pages. Bound assertions ``a_grant_rule`` and ``a_refusal_rule`` judge every request on the copy of the three bits.
   * - M2
     - The unit bench of the page store still modelled 32 records and the open share of 32 for every class, so its rule checks fail on the new RTL, and no test covered growth to 56 pool pages, the 8 pages kept free or the late copy of the CTRL bits.
     - Serious
     - The bench models follow the new rule, and new unit tests cover it.
     - ``txbuf_pool_keep`` (56 pool pages alone, 8 left to a second class, 64 records), ``txbuf_pool_keep_gated``, ``txbuf_pool_keep_cfg`` and ``txbuf_pool_keep_reset``, with the earlier ``txbuf_*`` and ``txdma_*`` tests on the updated models.
   * - M3
     - An unscheduled class that holds 56 pool pages gets CTRL.QBV with its gate closed for 200 us. It keeps its pages through the closed interval, and a stream of another class runs at about 16 Gb/s meanwhile.
     - Minor
     - Pages are never taken back. The specification states the case among the limits of the pool and asks you to set CTRL.LAUNCH, CTRL.QBV and CTRL.CBS only on a drained ring. The known issues list it.
     - None.
   * - M4
     - The draft said that a class without a gate or shaper is never held. A class whose head last waited for its gate keeps its recorded wait after CTRL.QBV is cleared, and stays held until its next frame is judged.
     - Minor
     - The rows of the share table are taken in order, so a held class gets 8 whatever its CTRL bits, and the claim is gone.
     - Bound assertions ``a_grant_rule``, ``a_refusal_rule`` and ``a_room_not_optimistic`` judge every request on the held copy first.
   * - M5
     - The stated pages of a streaming class next to held classes (40 for k = 1 to 4) and next to one launch-time class (48 or 43) did not hold for an unscheduled stream, or held only for frames of the same size, and "gated or shaped" named a shaped class, which is always held.
     - Minor
     - The specification gives 56 and 48 pages for k = 1 and 2, names the frame sizes of the 48 and 43 pages, and speaks of a ring that is not unscheduled.
     - The text.
   * - M6
     - Measured figures in the specification and the known issues predated the change, the one-ring tests had no result, and the known issues still said that two lower classes are needed to hold the pool when a higher class starts.
     - Minor
     - The mixed-stream table, the known issues and the README give figures measured on the new RTL, and one lower unscheduled class is named beside two lower classes.
     - The ``tx_mix_*`` and ``tx_one_ring_*`` sweeps, ``pool_higher_start``, ``gate_closed_long``, ``launch_train_25g`` and ``launch_train_close_25g`` at the seeds that the documents give.
   * - M7
     - The draft said that a CTRL change applies within three cycles of the write without naming the cycle, so a model could not check the room shown around the change.
     - Minor
     - Requests up to cycle w + 2 of a CTRL write are judged on the old bits and from w + 3 on the new ones, and the class shows no room in cycle w + 3.
     - ``txbuf_pool_keep_cfg`` and ``txbuf_pool_keep_reset``, which drive the configuration copy directly, so the cycles from the register write to that copy are not checked by them.
