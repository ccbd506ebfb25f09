Known issues
============

Each line names an open point and its reason. A test listed in ``dv/known_failing.list`` is still run by ``make test`` and reported, but does not fail the target.

Failing tests
-------------

- None on the simulator. ``dv/known_failing.list`` is empty.
- ``time_pins_traffic`` (seed 77) fails on the Verilator build of ``make coverage`` and passes on the simulator. The two simulators draw different random streams from the same seed. The cause is not found, and a race in the testbench is possible.
- It is listed with its reason in ``dv/known_failing_verilator.list``, which only ``make coverage`` reads.
- ``throughput`` passes at its list seed on both simulators, but two of the ten extra Verilator seeds run outside CI fail. Seed 109 misses line rate (25,846 cycles where 25,773 are allowed), and at seed 105 the rate holds but the capture check fails because tshark reports a decrypted PTP frame as malformed (``eth:ethertype:ptp:prp``).

Limits of the design
--------------------

- With a positive rate adjustment, lane 0 and lane 4 starts cannot hold +/-0.64 ns. The bound is a quarter of the increment, and ``make test TEST=txsched_launch_25g_p1000ppm`` measured 0.640640 ns at +1000 ppm.
- A rate change, and a step, set or slew on an idle wire, reaches time ahead 10 cycles after its register write instead of in the next cycle, because the carries of the clock adders are pipelined. The write response is held until the change reaches time now, so software does not see the difference.
- The gate-list engine advances by at most one entry every two cycles. Entries shorter than 6 ns or cycles shorter than 16 ns make it fall behind. The gates then stay safe but open late, so a frame that is not too long for its class can wait for many list cycles, or indefinitely when the short entries come before its longest window in every cycle, and a launch-time frame near the start of such a window can complete as GATE.
- Gate times refer to the SFD, as launch times do, so /S/ and the preamble of a frame at the first start position of a window can leave before its gate opens, by less than 2.88288 ns at 25 Gb/s and 8.48848 ns at 10 Gb/s (3.38288 ns and 11.48848 ns during a forward slew). Bytes from the end of the launch times that the start position owns onward always lie in the window.
- While a forward slew runs, a launch-time frame at 10 Gb/s less than 2 ns after its opening can complete as GATE, and after a cycle start that the gate-list engine takes late, one less than 11 ns (25 Gb/s) or 17 ns (10 Gb/s) after it. While a backward slew runs, a frame of at most 88 wire bytes at 25 Gb/s that ends less than 1.6 ns before its close can complete as GATE or wait.
- After a step or set while a list runs, the fall of the gate-list settling flag is bounded (384 cycles) but not exact, so the outcomes of Qbv classes in that time are not predicted to the cycle.
- The transmit DMA keeps at most 16 reads in flight, so a stream whose reads in flight N (see "Transmit reads and line rate" in the specification) is above 16 runs below 25 Gb/s. Random frames of 64 to 1,996 bytes in 1 to 4 unaligned buffers at a fixed latency of 1 us need N = 19.0 and run at 21.0 Gb/s at most by that arithmetic. At the random latency of 200 ns to 1 us that the requirements name, the same stream needs N = 11.9.
- Two full classes can hold the whole shared pool of the page store (2 x 32 pages), and a third class then streams with its own 8 pages only. ``make test TEST=cbs_rate`` saw the line idle for 6,712 bytes in the first 5 us while two shaped classes filled the pool, and full rate after that.
- The scheduler keeps best-effort frames away from a pending launch time with a wire time taken at +1000 ppm, so it can lose up to one start position before a launch-time frame.
- OutPktsTooLong never counts, because a frame too long for the SecY is refused earlier as DESC_ERROR. A transmit frame released or completed during the counter sweep after the hard reset is not counted.

- Synthesis of ul_txdma alone misses the clock by 17.5 ps (static timing), on the path from the transmit ring tails (``cfg.txr_tail``) through the count of posted entries to the prefetch candidate (``u_ring.cand_entries``). Registering the tails met it with +72.4 ps, but the extra cycle changed the random-length stream of ``throughput`` at seed 7 enough that it missed line rate on the simulator (26,636 cycles where 26,567 are allowed), so that change was taken back.
- The random-length stream of ``throughput`` is at line rate with no position to spare on the simulator at seeds 7 and 101 to 110, and a small change of timing made seed 7 lose 69 cycles. Verilator seed 109 loses 73 cycles. The cause of these losses is not found, so the stream may miss line rate on other draws.

Layout
------

- Layout is unit by unit. ul_top is synthesized and timed but not laid out, and each unit's ports are timed with a minimum delay of 120 ps that stands for the clock insertion delay of the far-side register, so hold across unit boundaries is checked by no layout.
- The router's own DRC count is the only rule check of the layouts. No KLayout DRC or LVS of the GDS is run, because the ASAP7 platform has no sign-off deck beyond the flow's.
- Hold repair still adds thousands of buffers in some units (9,530 in ul_csr at the clock-tree step). The cause was not analysed.
- The equivalence proofs start from a two-cycle reset with the registers free, and the macros are boxes compared at their pins, so their contents are not covered.
- ``make pnr`` has been run as one command for ul_txmac only. The other ten units were laid out and proved with the same scripts one unit at a time.

Verification gaps
-----------------

- One mutant row is waived (36 in ``ul_txsched_gcl_change``), with its reason in ``dv/mutants/waived.tsv``. Its fault only makes a change time known 69 cycles later, within the bound of 420 cycles that the specification gives, which no test from the model can observe. Rows 23 and 27 in ``ul_secy_rx_parse`` change the parse state only between frames, where the receive MAC never delivers a word, so they are caught by a bound assertion on the parse state and not by a difference at the ports.
- The second draw of mutant rows (32 to 43) fell on the gate-list engine, the credit-based shaper and the counter bank. No mutant row lies in ``ul_txsched_gate``, the counter paths of the SecYs or the time pins of ``ul_phc``.
- The two-state runs did not catch a read one past the end of an array in the counter bank, so ``lib_cnt_bank_four_state`` runs that test again in four states from X. Every other test runs from a two-state random start only.
- ``.ci/run`` took 32 minutes on an 8-core machine and 184 CPU minutes in all (``make coverage`` 133 of them, with 7.5 minutes of wall time for the top-level Verilator build on 8 jobs and 9 minutes for the longest test, ``rx_replay_bad_icv``, which Verilator runs about seven times slower than the simulator). A 2-core machine therefore needs about 95 minutes, above the budget of about 2.5 CPU hours that would keep it well inside two hours.
- No bound checker asserts the 16-bit Karatsuba split on its own. ``ul_gf128_mul_chk`` (``a_product``) checks the whole 128-bit product that the split builds.
- Coverage exclusions are empty, so unreachable code (the ``rcon`` function of ``ul_aes_stage``, which runs only at elaboration, and the ``default`` arms of complete state cases) counts as uncovered.
- The SFD timestamp carry into the seconds in ``ul_txmac_ts`` is reached by no test.
- The credit limits of shaper 1 are reached only by the unit tests of the shaper (``txsched_cbs_limits``), not at the top level.
- Transmit completion status 7 (ABORTED) is in the completion record, but no rule of the specification produces it, so it has no cover point.
- The cover point for a gate closing at the end of a gap counts a gated frame whose span ends within two words of the close. The bytes on the wire end earlier by the span margin.
- ``b2b_sc_an`` commits its AN change before the first frame of SC 3 is released, so every SC 3 frame leaves with AN 2. ``cover_an_switch`` covers an AN switch between back-to-back frames.
- The common transmit PN check takes each frame's PN from the encoding SA as it is when the check runs, so it cannot check an SC that switches back to an AN it used before. ``cover_an_switch`` checks its PNs per SA.
- The specification does not say whether receive descriptors fetched before a ring is disabled are kept when it is enabled again. The design keeps them.
- The include fragments (``.svh``) are not formatted, because the formatter reads each file alone and would take away the indentation of the module body they belong to.
- The gate-level run (``make gatesim``) uses the synthesized ``ul_top`` netlist with cell timing off, not a routed netlist. Only ``smoke``, ``smoke_10g``, ``macsec_bidir`` and ``hard_reset`` were run on it, outside CI. Its check covers valids, readies, ``wlast``, ``wstrb``, ``xgmii_txc``, ``xgmii_tx_valid``, interrupts and time pins, not addresses, data or response codes.
- The RTL regression starts from a two-state random state, so RTL that relies on ``if (X)`` taking the else branch is found only by the gate-level run. Two such places were fixed (``ul_axi_arb`` write strobes and last, and ``ul_txdma_cpl`` retire), and logic that the four gate-level tests do not reach may hold others. Synthesis gives a fixed power-up value to 1,183 register bits that no reset sets and that hold a constant, so the gate-level run cannot show X on them.
- ``qbv_random`` aims one gated launch time in four at an opening of its class, but lists that give the class no opening before the end of a run leave fewer. The listed seeds placed 182 of 933 (about 20 %).
- The test model accepts either outcome for Qbv decisions in the 393 cycles after a step or set while a list runs, and within about 40 ns of time ahead around a cancel or replace of a known change. It does not use the exact report cycles w + 3 to w + 7 of a cancel or replace.
- The test model does not model a forward or backward slew in the gate check, and no top-level test runs a slew with gated frames, so the slew allowance K and the slew distances of the release rules are not checked at the top level (the unit tests ``txsched_slew_*`` run slews through the scheduler).
- The shaper tests judge the gate at the time ahead of the slot, not at the lead time of cycle t - 7 that the shaper sees.
- ``gcl_nolist_step`` and ``gcl_nolist_step_10g`` run at the nominal rate only, without a slew. A step or set while no list runs is not tested with a rate offset or while a slew runs.
- Every test runs on one fixed seed in CI. The top-level gate-list, shaper, time-pin and counter tests were also run on a few more seeds outside CI.
- The top-level tests cannot reach a counter near 2^32 or 2^64, or the 64-cycle SLVERR of a counter read. The unit test ``lib_cnt_bank`` covers the carry between the two halves.
- A register access in the first cycle after a soft reset ends is not provable at the top level, because software sees the end of a soft reset only by polling STATUS. The tests offer the next access back to back after that read.
