Known issues
============

Each line names an open point and its reason. A test listed in ``dv/known_failing.list`` is still run by ``make test`` and reported, but does not fail the target.

Failing tests
-------------

- The top-level gate-list and shaper tests that check the gate rules (``qbv_gate``, ``gate_too_long``, ``gate_launch_closed``, ``gate_long_entry``, ``qbv_mode_change``, ``cbs_gate_10g`` and the ``qbv_random`` family, each where it has a 10 Gb/s variant too) fail until the test model follows the opening rule, the 1 ns TOO_LONG margin and the bytes allowed before an opening.

Limits of the design
--------------------

- With a positive rate adjustment, lane 0 and lane 4 starts cannot hold +/-0.64 ns. The bound is a quarter of the increment, and ``make test TEST=txsched_launch_25g_p1000ppm`` measured 0.640640 ns at +1000 ppm.
- A rate change reaches time ahead 10 cycles after its register write, and a step, set or slew 11 cycles after it on an idle wire, instead of in the next cycle, because the carries of the clock adders are pipelined. The write response is held until the change reaches time now, so software does not see the difference.
- The gate-list engine advances by at most one entry every two cycles. Entries shorter than 6 ns or cycles shorter than 16 ns make it fall behind. The gates then stay safe but open late, so a frame that is not too long for its class can wait for many list cycles, or indefinitely when the short entries come before its longest window in every cycle, and a launch-time frame near the start of such a window can complete as GATE.
- Gate times refer to the SFD, as launch times do, so /S/ and the preamble of a frame at the first start position of a window can leave before its gate opens, by less than 2.88288 ns at 25 Gb/s and 8.48848 ns at 10 Gb/s (3.38288 ns and 11.48848 ns during a forward slew). Bytes from the end of the launch times that the start position owns onward always lie in the window.
- While a forward slew runs, a launch-time frame at 10 Gb/s less than 2 ns after its opening can complete as GATE, and after a cycle start that the gate-list engine takes late, one less than 11 ns (25 Gb/s) or 17 ns (10 Gb/s) after it. While a backward slew runs, a frame of at most 88 wire bytes at 25 Gb/s that ends less than 1.6 ns before its close can complete as GATE or wait.
- After a step or set while a list runs, the fall of the gate-list settling flag is bounded (384 cycles) but not exact, so the outcomes of Qbv classes in that time are not predicted to the cycle.
- Two full classes can hold the whole shared pool of the page store (2 x 32 pages), and a third class then streams with its own 8 pages only. ``make test TEST=cbs_rate`` saw the line idle for 6,712 bytes in the first 5 us while two shaped classes filled the pool, and full rate after that.
- The scheduler keeps best-effort frames away from a pending launch time with a wire time taken at +1000 ppm, so it can lose up to one start position before a launch-time frame.
- OutPktsTooLong never counts, because a frame too long for the SecY is refused earlier as DESC_ERROR. A transmit frame released or completed during the counter sweep after the hard reset is not counted.

Layout
------

- ul_txbuf did not close layout before this change: the router left 395 DRC violations at the pin edge of one mirrored register-file macro, and hold repair missed setup by 11.5 ps. ul_txbuf has changed since and has not been laid out again.
- Only ul_phc, ul_txmac, ul_rxmac and ul_txbuf have been laid out. ul_phc was laid out again after this change, ul_txmac and ul_rxmac are unchanged since their layout.
- The equivalence script does not pass the macro libraries to its reference step, so units with macros are checked by hand. The routed netlist of ul_phc was not checked again after this change, only its synthesized netlist.

Verification gaps
-----------------

- Two mutant rows are waived (12 in ``ul_ghash`` and 28 in ``ul_txbuf``), with their reasons in ``dv/mutants/waived.tsv``. Rows 23 and 27 in ``ul_secy_rx_parse`` change the parse state only between frames, where the receive MAC never delivers a word, so they are caught by a bound assertion on the parse state and not by a difference at the ports. No mutant row lies in the gate-list engine, the shapers or the counters yet.
- The top-level testbench builds on Verilator in about 9 minutes on 8 cores (19 CPU minutes), so CI runs only ``smoke``, ``macsec_bidir`` and ``launch_exact`` of the top-level tests on it.
- No make target measures line and branch coverage yet, and the proofs in ``dv/formal`` are run by ``make formal`` outside CI.
- Every test runs on one fixed seed in CI. The top-level gate-list, shaper, time-pin and counter tests were also run on a few more seeds outside CI.
- The top-level tests cannot reach a counter near 2^32 or 2^64, or the 64-cycle SLVERR of a counter read. The unit test ``lib_cnt_bank`` covers the carry between the two halves.
- A register access in the first cycle after a soft reset ends is not provable at the top level, because software sees the end of a soft reset only by polling STATUS. The tests offer the next access back to back after that read.
