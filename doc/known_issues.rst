Known issues
============

Each line names an open point and its reason. A test listed in ``dv/known_failing.list`` is still run by ``make test`` and reported, but does not fail the target.

Not built yet
-------------

- The gate-list engine (cycle timer, list change, background modulo for a past base time, guard band), the credit-based shapers, and the GATE and TOO_LONG decisions are not built. Every gate reads as open, the operational gate-list registers read as zero, and no GCL change is ever pending. The rules are specified in the interface specification so that the list engine can be added without changing the ports.
- The hold of a step or rate change until the last released frame has left the wire is not built, so a step can still move time now under the tail of a frame. It only matters once gates close.
- The 802.1AE and MAC counters are not built. Counter window reads return zero, and the counter sweep after reset only delays receive input and counter reads.
- Capture inputs, the PPS output and the periodic outputs are not built. They are tied low and the CAP registers read zero.
- The transmit soft reset and the counter read after a hard reset have no top-level test yet.

Limits of the design
--------------------

- With a positive rate adjustment, lane 0 and lane 4 starts cannot hold +/-0.64 ns. The bound is a quarter of the increment, and ``make test TEST=txsched_launch_25g_p1000ppm`` measured 0.640640 ns at +1000 ppm.
- An adjustment reaches time ahead 6 cycles after its register write instead of in the next cycle, because the carries of the clock adders are pipelined. The write response is held until it reaches time now, so software does not see the difference.
- The transmit DMA handles frames in one ordered pipeline. A class whose pages or record queue are full (for example 16 launch-time frames waiting for a late launch time) holds up the DMA for every other class until one of its frames leaves.
- The scheduler keeps best-effort frames away from a pending launch time with a wire time taken at +1000 ppm, so it can lose up to one start position before a launch-time frame.

Layout
------

- ul_txbuf does not close layout. The router leaves 395 DRC violations at the pin edge of one mirrored register-file macro, and hold repair adds enough buffers on one input path to miss setup by 11.5 ps. Only ul_phc, ul_txmac, ul_rxmac and ul_txbuf have been laid out.
- The equivalence script does not yet pass the macro libraries to its reference step, so units with macros are checked by hand.

Verification gaps
-----------------

- Two mutant rows are waived (12 in ``ul_ghash`` and 28 in ``ul_txbuf``), with their reasons in ``dv/mutants/waived.tsv``. Rows 23 and 27 in ``ul_secy_rx_parse`` change the parse state only between frames, where the receive MAC never delivers a word, so they are caught by a bound assertion on the parse state and not by a difference at the ports.
- ``qbv_gate`` fails because the gate-list engine is not built. It is listed in ``dv/known_failing.list``.
- The top-level testbench is slow to build on Verilator. An earlier version built in about eight minutes and ran; the current one had not finished compiling after 25 minutes, so CI runs only the unit testbenches of ``dv/tests/verilator.list`` on Verilator.
- No make target measures line and branch coverage yet, and the proofs in ``dv/formal`` are run by ``make formal`` outside CI.
- Every test runs on one fixed seed in CI. The top-level tests were also run on two more seeds each outside CI. That run found a race in the ``rx_soft_reset`` check of DROPS and a receive FIFO checker that missed a clear, both fixed.

