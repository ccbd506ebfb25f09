Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it and recomputed its budgets. The table keeps every fault they showed, the fix that went into the design, and the test or run that covers it. A test marked planned does not exist yet.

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
     - Planned: top test ``gate_long_entry`` and the gate-close proof.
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
     - Planned with the list engine: top test ``gcl_cancel``.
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
     - Planned with the counters: top test ``counter_after_reset``.
   * - R16
     - Committing SCI inclusion while frames of that SC are queued made each frame 8 bytes longer than its computed wire length.
     - Minor
     - Compute the wire length from the active table at decision time and carry the SecTAG form and AN in the release token.
     - Unit tests ``txsched_sectag_25g`` and ``txsched_sectag_10g``.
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
     - Planned with the list engine: top test ``gcl_past_base``.
   * - S3
     - A forward step while a 2,000-byte frame is on the wire moves time now under its tail, so about 100 bytes leave after its gate has closed.
     - Serious
     - Hold a step or rate change until time ahead reaches the end of the last released frame, then apply it before the next release.
     - Planned with the list engine: top test ``step_under_frame``.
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
