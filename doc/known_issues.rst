Known issues
============

A test listed in ``dv/known_failing.list`` is still run by ``make test`` and reported. Each line of the list gives the test name, a pattern in double quotes and the reason. The pattern is a Python regular expression that names the listed miss by its message. A failure of a listed test leaves the target passing only when the run exits with code 1, at least one error line of its log matches the pattern, and every other error line is the closing ``TEST FAILED`` line of the test or the ``$stop`` with which Verilator ends a run at its first error. An error line is a line that holds the word error or fatal, in any case. Every other failure of a listed test, such as a further check, a fired assertion, the cycle watchdog, a time-out or a crash, fails the target as it would for a test that is not listed. ``make coverage`` applies the same rule. It also reads ``dv/known_failing_verilator.list``, which lists in the same format the tests that fail only on the Verilator build (none at present), and leaves out the tests of ``dv/coverage/skip.list``, each with its reason.

Failing tests
-------------

- ``launch_train_25g`` (``dv/known_failing.list``) posts 24 MACsec frames of FRAME_LEN 1,996 on one launch-time class, with launch times 0.70 us apart and a fixed read latency of 1 us. "Limits of the pool" in the specification allows such a train one launch about every 0.68 us, but 3 of the 24 frames complete as LATE at the list seed (``make test TEST=launch_train_25g SEED=160``), and 4 to 9 at seeds 163 to 168 on the simulator. On Verilator (``SIM=verilator make test TEST=launch_train_25g SEED=160``) the test stops at its first error, a LATE frame. The testbench places each gather buffer after a random gap of up to 63 bytes, so about every other buffer crosses a 4 KB boundary and takes 9 reads instead of 8. The reads of consecutive frames overlap in time, and the DMA issues at most 16 reads at a time. A LATE frame takes 8 to 10 reads, which cannot all be issued at once while the reads of the frames before it still hold IDs, so its last beat comes too late for the frame to reach the store before its launch position. With every buffer aligned to 256 or 2,048 bytes (``+gather_align=256``) all 24 frames complete OK at 0.70 us, and also at 0.66 us. The 0.68 us figure of the specification counts one read round trip from the admission of a frame to its last beat. Not fixed.
- ``gcl_pool_close`` fails at seeds 171 to 175 on the simulator and at seed 171 on the Verilator build (``make test TEST=gcl_pool_close SEED=171``). Two gated classes that waited at the launch barrier of a higher class hold the whole pool while their gates are closed, and a class that streams 1,996-byte frames at a fixed read latency of 1 us meanwhile reaches 6.83 Gb/s, one frame every 2.365 us. "Limits of the pool" in the specification gives about 8.0 Gb/s from a frame life of about 2.05 us, and the test accepts down to 7.51 Gb/s. The measured period is close to that frame life plus the 126 beats (about 0.32 us) of the eight reads of a frame, which share one read data channel. Whether the specification or the design changes is not decided, so you should plan on about 6.8 Gb/s for such a stream.
- ``gate_closed_long`` fails at seeds 172 to 175 on the simulator (``make test TEST=gate_closed_long SEED=172``). A class streams 1,996-byte frames at a fixed read latency of 1 us, and the ring of a class whose gate closes for 100 us is started with 127 frames 0.5 us after it. Within about 5.5 us of its TAIL write, which is past the lower bound of 3.61 us but inside the start-up interval of 8.2 us, the stream leaves 28 to 180 bytes of idle wire after its first frame, 1,488 to 2,896 bytes after its third and, at seed 172, 268 bytes after its fourth, 1,880 to 2,948 bytes in all. It then runs at line rate to the end of the closed interval. Frames 1 to 139 take 35,080 to 35,214 cycles where line rate allows 34,845. The specification leaves the stream its 40 pages here, so the read IDs that the descriptor prefetches and data reads of the gated ring take during the first round trips of the stream are the likely cause. The test does not measure them. It checks the stream from 1,411 cycles after the TAIL write, so it asks more of the stream than the specification does. If you start a gated ring next to a stream, expect the stream to lose up to about 3,000 bytes of wire time, about one and a half of its 1,996-byte frames, in its first 6 us.
- ``tx_one_ring_periodic_1us`` (``dv/known_failing.list``) fails at its list seed (``make test TEST=tx_one_ring_periodic_1us SEED=191``) and at seeds 194 to 196 on the simulator, and passes at seeds 190, 192, 193 and 197. On the Verilator build of ``make coverage`` it passed at its list seed. It keeps ring 0 alone full with the periodic stream of 15 inline 64-byte frames and one 1,996-byte frame in three buffers at a fixed read latency of 1 us. Each failing run loses one start position of 572 to 932 bytes before a 1,996-byte frame 3,779 to 4,248 cycles after the first TAIL write, later than the 3,200-cycle start-up interval of the specification, and then keeps line rate to the end. The stream needs 15.0 of the 16 read IDs, and the wire first waits for the first long frame at about 1,950 cycles, when that frame's data comes back from its third round trip. From then on the DMA gains only about 34 cycles on the wire in each 16-frame period, while the long frame needs about 150 cycles of queued frames more than its reads take, for its drain into the page store and the release. Two changes were tried in copies of the RTL and not kept. Counting a ring as inline from reset, so that its first descriptor reads are not held to one block, moved the losses to other seeds without removing them. Starting the drain of a gathered frame into the page store before all its reads have returned cut the losses to 76 to 356 bytes at the same four seeds. It was not kept, because an inline frame of another class would then wait behind a gathered frame whose data is still in flight. If you start one unscheduled ring with such a stream at a latency of 1 us, expect it to lose one start position of up to about 1,000 bytes within its first 11 us.
- ``throughput`` fails at seed 111 on Verilator, a seed that is run outside CI (``make test SIM=verilator TEST=throughput SEED=111``). Its random-length stream took 29,223 cycles where the start positions of its frames allow 29,213 (24.965 Gb/s), all lost in one gap of 10 cycles before the 1,923-byte frame that follows the first measured frame, 1,626 cycles after the TAIL write. The rings of the stream last carried the inline frames of the test's 64-byte phase, so they do not count as gathered rings and their descriptor prefetches are not held to 8 read IDs. At the start of the stream the prefetches of rings 0, 1 and 2 took all 16 read IDs, and the stream was limited by read IDs until about 3,000 cycles after the TAIL write, with no frame queued ahead in the page store. The specification gives every stream 3,200 cycles to reach line rate, so the test, which measures from 1,411 cycles, asks more of it than the specification does. The cause was found with a trace in a copy of the testbench that is not committed. Whether the specification or the design changes is not decided. Every frame is sent and checked, so no data is lost.

Frame preemption not yet built
------------------------------

The transmit half of frame preemption (see "Frame preemption" in the specification) is built only in parts, each with a unit test of its own, and no top-level test runs it.

- The scheduler, the page store and the transmit SecY do not release a frame open-ended, cut it or resume it. Every frame therefore leaves as an express frame (SFD 0xD5) whatever MM_CTRL and MM_CLASS_MAP say, also while MM_STATUS.ACTIVE reads 1. The parts that exist are the cut planner ``ul_txsched_cut`` (``txsched_cut_*``), which no unit instantiates yet and which ``make lint`` and ``make elab`` read on its own, the mPacket framing of the transmit MAC (``txmac_mp_*``), the third transmit context and the saved GHASH accumulator of the AES-GCM engine (``gcm_suspend_*``) and the MAC merge registers (``csr_mm_*``).
- The verification unit does not exist. MM_STATUS.VERIFY_STATUS reads INITIAL while MM_CTRL.VERIFY_DISABLE is 0, so preemption can be active only with verification disabled, no verify or respond mPacket is sent, and IRQ_SYS_CAUSE bit 7 is never set.
- The receive MAC starts a frame only on SFD 0xD5. Preemptable, verify and respond mPackets from the link partner are not received, and the receive MAC merge counters (0x010 to 0x013) read zero. The transmit MAC merge counters (0x80A, 0x80B) read zero as well.
- The AES-GCM engine does not see a TX soft reset. Its saved GHASH accumulator needs no clearing, because an abandoned frame is never resumed, but the bound checker of the engine would report the suspend of the next preemptable frame as a second suspend without a resume. Nothing suspends a frame at the top level yet, so no test reaches this.
- TX_LATENCY is still 26 cycles. A continuation carries ciphertext from its first byte, and its first keystream block is not ready in time at that latency (review row F1), so the latency must grow, or continuations must be released earlier, before the SecY can send continuations.
- The mCRC inverts the first two octets of the FCS on the wire. This order was taken from the IEEE 802.3br mPacket dissector of Wireshark 4.4, which accepts it and reports the other order as a bad mCRC. The ``txmac_mp_*`` tests check every mPacket with that dissector. The text of IEEE Std 802.3 clause 99 was not at hand to compare, and no other implementation was checked.
- The Murphi models ``mm_messages.m`` and ``mm_tx_pipeline.m`` (``make model``) found five counterexamples, each removed by a rule that the specification now states (see ``dv/murphi/README.rst``). Their tests need the whole transmit path and do not exist yet: a TX soft reset with a suspended frame followed by a frame whose initial fragment is lost (assembly error, no joined frame), the timestamps of a whole preemptable frame and of a continuation released within the release-to-SFD latency, the overtake limit with three express frames of the suspended frame's SC queued (no hang), a key install into the slot of a frame between its first key read and its first cut (refused), and express traffic after an abandoned frame with preemption disabled (delivered, the assembly error counted at the next preemptable mPacket).
- The checker of the cut planner asserts that every cut is legal and in the right word, but not that every legal boundary is decided. A skipped boundary would be found only by the comparison with the reference model in ``txsched_cut_*``.

Limits of the design
--------------------

- With a positive rate adjustment the start positions lie more than 1.28 ns of clock time apart, so the launch bound is a quarter of the increment, 0.64064 ns at +1000 ppm, instead of 0.64 ns (see "Launch rounding" in the specification). ``make test TEST=txsched_launch_25g_p1000ppm`` checks every launch against that bound and measured a worst error of 0.625 ns at its list seed.
- While a forward slew adds a nanosecond between two words, the boundary between their start positions lies half a nanosecond further out (see "Launch rounding"), so the launch bound grows by 0.5 ns for each nanosecond that the slew adds around the SFD. ``gcl_nolist_step_slew`` measured 0.68 ns at its list seed, and ``gcl_nolist_step_slew_slow_10g`` 2.50 ns against the 2.24 ns bound of 10 Gb/s, both at the position that the rounding rule gives. The testbench widens its launch bounds by that amount only where the clock model has slewed nanoseconds within a cycle (three at 10 Gb/s) of the SFD word.
- A rate change, and a step, set or slew on an idle wire, reaches time ahead 10 cycles after its register write, because the carries of the clock adders are pipelined. The write response is held until the change has reached time now, so you do not see the delay from software.
- A commit refuses a gate list with an executed entry shorter than 8 ns (which includes a zero-length entry before the cycle end, other than the last entry) or with a cycle shorter than 22 ns, although IEEE Std 802.1Q allows such lists. The gate-list engine takes one entry every two cycles and cannot follow shorter entries at its fixed delay.
- A lane-4 start is judged at its close with the end bound of the lane-0 start of the same slot, because one end bound serves both start positions of a slot. The close check is therefore conservative by the wire time of four bytes (up to 4.48 ns at 10 Gb/s), and the too-long margin is 4 ns at 25 Gb/s and 9 ns at 10 Gb/s, where an end bound taken from /S/ would need 3 ns and 6 ns.
- The gate lead (LEAD_NS, see "Gate timing at the scheduler" in the specification) does not cover every case of a running slew. While a forward slew runs and the gate-list engine takes a cycle start or a list change late, a launch-time frame whose /S/ lies less than 10.44 ns after the opening can complete as GATE. While a backward slew runs, a frame of at most 88 wire bytes at 25 Gb/s that ends less than 1.6 ns before its close can complete as GATE or wait.
- After a step or set while a list runs, the fall of the gate-list settling flag is bounded (384 cycles) but not given to the cycle, so the outcomes of Qbv classes in that time are not defined exactly. A window that is open across the cycle start at which the engine ends its catch-up opens at that cycle start, so a frame whose /S/ lies before it waits or completes as GATE, also after settling has fallen.
- The transmit DMA has 16 read IDs, so a stream that needs N reads in flight with N above 16 (see "Transmit reads and line rate" in the specification) runs at 25 Gb/s x 16 / N at most. Random frames of 64 to 1,996 bytes in 1 to 4 unaligned buffers need N = 19.0 at a fixed latency of 1 us and run at 21.0 Gb/s at most, and N = 11.9 at the random latency of 200 ns to 1 us that the block is specified for. These figures are computed from the stream layout, not measured.
- Descriptor prefetches of gathered rings hold at most 8 read IDs (see "Transmit reads and line rate"). Aligned 256-byte frames at a fixed 1 us, which need 1.25 reads a frame, therefore deliver 26.7 Gb/s at worst over seeds 23 and 101 to 110 on both simulators on the release RTL (``make test TEST=txdma_rate_blocks_256_1us SEED=110``). This is above line rate but about 2 Gb/s below what the same test gave without the bound, in a run on earlier RTL. The hold was kept because the lower bound on the start-up interval in the specification counts one descriptor round trip for the first block of each ring.
- A transmit stream loses start positions while the read path fills after an idle period. ``throughput`` therefore measures each stream from the first frame whose /S/ lies at least 1,411 cycles after the first TAIL write. That is the lower bound on the start-up interval in "Transmit reads and line rate" of the specification, so the test holds both of its streams to less than the 3,200 cycles that the specification allows. Within those 1,411 cycles the random-length stream lost up to 638 cycles at seed 105 on the simulator, as counted on earlier RTL by a monitor in a copy of the testbench that is not committed. No committed test measures that loss. After them ``throughput`` lost no start position at seeds 7 and 101 to 120 on the simulator and at the same seeds but 111 on Verilator, on the release RTL (``make test TEST=throughput SEED=101`` and so on, and the same with ``SIM=verilator``).
- The page store never takes back the pages of an admitted frame, so the shares of "Page store" in the specification bound what a class takes, not what it keeps. A gated class that waits only for the wire or a higher class while its gate is open is not held, and it can carry up to 32 pool pages into its closed interval. An unscheduled class can hold 56 pool pages, and it keeps them when its ring gets CTRL.QBV or CTRL.CBS, so the specification asks you to set those bits only on a drained ring. No test sets them on a ring with frames queued beyond 32 pool pages. Two such classes can hold the whole pool for that interval, and a class that streams meanwhile has its own 8 pages (about 8 Gb/s at a 1 us read latency). ``gcl_pool_close`` measures this case and finds less than that estimate (see "Failing tests").
- A train of 1,996-byte launch-time frames keeps at most 24 pages under the timed share of the page store, which allows one launch about every 0.68 us at a 1 us read latency, so closer launch times can complete as LATE. ``launch_train_close_25g`` sends such a train 0.66 us apart at a fixed 1 us and logs the frames that complete as LATE. On the simulator it logged 13 of 24 at its list seed (``make test TEST=launch_train_close_25g SEED=161``) and 13 to 15 at seeds 163 to 168, and on Verilator 12 at the list seed on earlier RTL.
- A shaped class is always held and keeps at most 16 pages, which sustain about 16 Gb/s of 1,996-byte frames at a 1 us read latency. With seven classes held, a streaming class also has 16 pages (about 16 Gb/s).
- Classes that wait only for a higher class are not held, so two lower classes with full rings, or one lower unscheduled class, can hold the whole pool but 8 pages when the higher class starts, and the start-up interval does not hold then. ``pool_higher_start`` measures this case at a fixed 1 us with the unscheduled classes 1 and 2 full and class 6 starting. At its list seed on the simulator (``make test TEST=pool_higher_start SEED=162``) class 6 sent 12.3 Gb/s in its first 20 us and 23.5 Gb/s after them, and over seeds 163 to 168 it sent 11.4 to 13.1 Gb/s and then 23.6 to 25.0 Gb/s. On earlier RTL, with 32 records a class and 32 pool pages for every class that is not held, a trace in a copy of the testbench that is not committed found the first class 6 frame 2,278 cycles after its TAIL write at the list seed, and its first data read issued at 1,469 cycles, with reads of classes 1 and 2 issued in between.
- The transmit DMA fills the class queues in admission and read order, not by class, so a class can have no frame at the head of its queue while its ring holds frames, and a shaped class gains no credit meanwhile. ``cbs_rate`` therefore checks each shaped class from its first release that follows its first one by 10 us or more.
- The launch barrier keeps a frame of another class clear of a pending launch time by its end bound E (see "Release rules" in the specification), which takes every position at +1000 ppm and a lane-4 start at the end of its slot's lane-0 start. Such a frame can therefore be held back from the last start positions before a launch-time frame. For the longest frame at -1000 ppm the margin is about 2.6 ns at 25 Gb/s and 9.1 ns at 10 Gb/s, by the arithmetic of that section. No test measures the positions lost.
- OutPktsTooLong never counts, because a frame too long for the SecY is refused earlier as DESC_ERROR.
- A receive frame is decrypted with the SCI that its SC holds when the engine starts on it, and a change of RX_SC_SCI does not move the generation number. If you commit a new SCI for an SC while its frames are in flight, those frames can fail their ICV check. No test covers this case.
- A MACsec frame of 25 to 31 bytes with an SCI holds one line of the receive frame buffer until the next record is taken. Such frames are always discarded as too short, so nothing else is affected.
- SA_PN reads 0 both for a receive SA whose next PN is 2^64 and for one installed with KEY_INIT_PN 0 that has accepted no frame since. No status bit tells the two apart.

- A transmit ring whose SIZE is below 2 + ceil(min(FRAME_LEN, 192) / 64) can never hold every entry of an inline frame, so such a frame is never offered and its ring stops until a TX soft reset (see "Transmit reads and line rate"). No register write refuses such a SIZE.
- When the read of a descriptor block fails, each of its entries completes as a one-entry BUS_ERROR record. If the block ends inside an inline frame whose data entries lie in the next block, and that block reads without error, those data entries are parsed as descriptors. Payload bytes that form a well-formed descriptor then send a frame from addresses that software did not post.
- A frame whose entries are still being fetched waits for a free prefetch block like any other ring. While every block is held by rings whose classes cannot send (for example behind closed gates), it waits until one of them sends.
- A frame whose descriptor was fetched before its ring's ENABLE was cleared, and some of whose entries were not, waits with HEAD on its descriptor until ENABLE is set again or a TX soft reset, so the ring is not empty and its base and size cannot be changed meanwhile.

Verification gaps
-----------------

- A receive SFD word is placed in the last cycle of the old increment of a rate change on purpose only at 25 Gb/s, by ``rx_timestamp`` (lanes 7 and 3). At 10 Gb/s, and for a transmit SFD word at either rate, that cycle is reached only by the random traffic of the rate tests, as ``step_under_frame`` reached it at seed 11 on the simulator (``make test TEST=step_under_frame SEED=11``) and at seed 33 on Verilator.
- The gate proof at 10 Gb/s (``dv/formal/gate/gate_10g.sby``, k-induction at depth 16) holds the increment at one value through the run, so rate changes and slews at 10 Gb/s are not proved. With the increment free in every cycle the proof did not finish within its limit of 1,800 s. The 25 Gb/s proof (``gate.sby``, depth 14) takes a free increment in every cycle, and at 10 Gb/s the bound assertions ``a_gate_opening`` and ``a_gate_release`` check every gated release of the slew and rate tests.
- Mutant row 36 (``ul_txsched_gcl_change``) is waived, with its reason in ``dv/mutants/waived.tsv``. Its fault makes a change time known 69 cycles later, within the 420-cycle bound of the specification, which no test from the model can observe. Rows 23 and 27 (``ul_secy_rx_parse``) change the parse state only between frames, where the receive MAC delivers no word, so a bound assertion on the parse state catches them and not a difference at the ports.
- Five mutant rows of unit ``secy_rx`` (32, 33, 39, 42 and 43) lie in the counter bank that ``ul_secy_rx`` instantiates and are caught by the ``lib_cnt_bank`` tests, but no row lies in the counter event logic of ``ul_secy_rx`` itself. The top-level counter tests of ``dv/tests/regress/top_cnt.list`` compare its counters with the model.
- The 16-bit Karatsuba split is proved only by ``dv/formal/gcm/gcm_kara16.sby``. No bound assertion checks the split alone in simulation, where ``a_product`` of ``ul_gf128_mul_chk`` checks the whole 128-bit product that the split builds.
- The handshake checks of ``ul_rxdma_chk`` that hold across an RX soft reset (``a_aw_stable``, ``a_w_stable``, ``a_ar_stable`` and ``a_rd_stable``) are not reached by any test with a request waiting at the clear. ``rx_soft_reset_read`` places the clear on a receive buffer read at its list seed (2 of its 32 trials) and fails if none of its trials does, so another seed can make it fail without a fault.
- ``launch_train_25g`` stops at its first LATE frame on Verilator, so the ring order and decode checks that follow it in the test run only on the simulator.
- The unit testbench of the gate-list engine leaves 2 us after a cut cycle shorter than GCL_MIN_CYCLE_NS out of its exact checks of closes and openings, and checks only that a gate the model holds open reads open there. ``gcl_change_short_cut`` checks the frames of that span at the top level.
- ``dv/coverage/exclusions.txt`` holds no exclusion, so ``make coverage`` counts unreachable code as uncovered, such as the ``rcon`` function of ``ul_aes_stage``, which runs only at elaboration, and the ``default`` arms of complete state cases.
- The credit limits of shaper 1 are reached only by the unit test ``txsched_cbs_limits``, not at the top level.
- No top-level test runs the page store with seven held classes, and only ``gcl_pool_close`` runs gated classes that carry pool pages into their closed interval. The unit test ``txbuf_held_share`` runs one to seven held classes next to a streaming class. The rates of the page store limits above that name no test are estimates from the frame life at a 1 us read latency, not measurements.
- The cover point for a gate that closes at the end of a gap (``cg_gate_close.cp_gap_end.at_close``) counts a gated frame whose span ends within two words of the close. The last byte on the wire lies earlier than the end of the span by the span margin.
- ``b2b_sc_an`` commits its AN change before the first frame of SC 3 is released, so every SC 3 frame leaves with AN 2. ``cover_an_switch`` covers an AN switch between back-to-back frames.
- The common transmit PN check takes each frame's PN from the encoding SA as it is when the check runs, so it cannot check an SC that switches back to an AN it used before. ``cover_an_switch`` checks its PNs per SA.
- The gate-level run (``make gatesim`` and ``make gatesim_tests``) uses the synthesized ``ul_top`` netlist with cell timing off, not a routed netlist. Only ``smoke``, ``smoke_10g``, ``macsec_bidir``, ``hard_reset`` and ``gate_launch_at_open`` were run on it, outside CI, each at its list seed. Its check covers valids, readies, ``wlast``, ``wstrb``, ``xgmii_txc``, ``xgmii_tx_valid``, interrupts and time pins, not addresses, data or response codes.
- The RTL tests start from a random two-state state, so logic that relies on ``if (X)`` taking the else branch is found only by the gate-level run and by ``lib_cnt_bank_four_state``, which runs the counter bank test again in four states from X because a two-state run missed a read one past the end of an array there. The gate-level run found two such places (``ul_axi_arb`` write strobes and last, ``ul_txdma_cpl`` retire), which are fixed, and logic that its five tests do not reach may hold others. Synthesis gives a fixed power-up value to 2,623 register bits (``make synth_top`` on the current RTL) that no reset sets and that hold a constant, so the gate-level run cannot show X on them.
- ``qbv_random`` aims a share of the gated launch times at an opening of their class or at the first position after it, but a list that gives the class no opening before the end of a run leaves fewer. The twelve list lines place 187 of 919 gated launch times at an opening (about 20 %) at their list seeds on the simulator, as counted by ``make test``.
- The test model accepts either outcome for Qbv decisions in the 393 cycles after a step or set while a list runs, where the specification gives no exact cycle. After a cancel or replace of a change whose time was known it takes every gate as closed in the reports of cycles w + 3 to w + 7 exactly (releases w + 13 to w + 17), and accepts either outcome there only when the change time may not yet have been known at the write. ``gcl_cancel_closed`` and ``gcl_cancel_closed_10g`` place a launch-time frame of an open class at releases w + 11 to w + 19 after an admin write and after a replacing commit.
- The test model also accepts either OK or GATE for a gated frame whose /S/ lies within about 1.3 us after a step or set, because a window open across the cycle start at which the engine ends its catch-up opens at that cycle start.
- The specification does not give the cycle in which a register read samples its register, so the refusal tests check the clearing of GCL_STATUS.PENDING (w + 275), the setting of ERROR (w + 276) and of IRQ_SYS_CAUSE[2] (w + 277) by polls of back-to-back reads. Each read is first taken to sample any cycle from its address offer to the cycle before its data. To the cycle, the check assumes that every read of GCL_STATUS and IRQ_SYS_CAUSE samples at one fixed offset from its address handshake, and the polls are aimed until the cause edge, which ``irq_sys`` shows to the cycle, fixes that offset and every edge has been read in the cycle before it and in its own cycle. The offset was one cycle at every list seed on both simulators.
- The test model has no forward or backward slew in its gate check, and no top-level test runs a slew while a gate list runs, so the slew allowance K and the slew distances of the release rules are checked only by the unit tests ``txsched_slew_*``. The ``gcl_nolist_step_slew*`` lines step or set the clock during a slew while no list runs, where an open gate never closes.
- The shaper tests judge the gate at the time ahead of the slot, not at the lead time of cycle t - 7 that the shaper sees.
- Each list line runs at one fixed seed in CI, and only a few tests have a second line at another seed. The top-level gate-list, shaper, time-pin and counter tests were also run at more seeds outside CI.
- The top-level tests cannot reach a counter near 2^32 or 2^64, or the 64-cycle SLVERR of a counter read. The unit test ``lib_cnt_bank`` covers the carry between the two halves, and ``csr_hard_reset`` the SLVERR.
- A register access in the first cycle after a soft reset ends cannot be placed at the top level, because software sees the end of a soft reset only by polling STATUS, so the top-level tests offer the next access back to back after that read. The unit test ``csr_soft_reset`` offers a write in the first cycle after the clear.

Tool and flow points
--------------------

- Layout is unit by unit. ul_top is synthesized and timed but not laid out, and each unit's ports are timed with a maximum delay of 512 ps and a minimum delay of 0 ps against the clock pin of one of the unit's own flip-flops, which stands for a far-side register on a balanced top-level tree, so hold across unit boundaries and the skew between units are checked by no layout.
- Some units have combinational paths from an input port to an output port (ul_gcm from ``key_port.wr_req`` and ``rx_ks.start`` to ``key_port.wr_grant``, ul_txdma from ``cfg.txc_size`` to ``tx_cpl.ready``, ul_phc from the clock register writes to ``cfg.phc_busy``, ul_txmac from ``cfg.rate_10g`` to ``xgmii_tx_valid``, and ul_secy_tx from ``release_bus.token`` to ``ks.start_pn``). Each unit's layout gives such a path the 512 ps budget of a registered far side, so a chain of them across units is timed only by ``make synth_top``.
- ``make synth_top`` gives the whole ``ul_top`` a static slack of +64.2 ps at the slow corner, before repair and with wires estimated by fan-out alone. The figure moves by about 100 ps between runs in which only other units change. Before the last change of ul_txsched, one path of that unit (the SCI span of its second stage) gave +15.7 ps, +10.6 ps and -83.5 ps on three states of the design that differed only in other units. A separate timing of the written netlist with the same constraints, outside ``make synth_top``, gave +0.4 ps on a path from the read pointer of the output FIFO of the transmit realigner (``u_txdma.u_align.u_out_fifo.read_ptr``) to the returned-page count of the page store (``u_txbuf.u_pages.returned``), where one inverter drives 21 loads. The unit layouts meet timing on that path with their port budgets, and the estimate after repair has 264 ps to spare. A registered head for that FIFO would take the path out of the page store's count. It was not made.
- The router's own DRC count is the only rule check of the layouts. No KLayout DRC or LVS of the GDS is run, because the ASAP7 platform has no sign-off deck beyond the flow's.
- Hold repair adds 433 to 4,967 buffers a unit in the current run of ``make pnr`` (3,056 in ul_csr, 4,967 in ul_txsched). An earlier analysis of ul_csr found them on short input paths, because each unit is timed against a far-side register on its own clock tree, so an input path must cover the hold time, the uncertainty and the repair margin by itself. A top-level layout with one balanced tree would likely need fewer, and none was run.
- The equivalence proofs start from a two-cycle reset with the registers free, and the macros are boxes compared at their pins, so their contents are not covered.
- ``make coverage`` leaves out the 47 tests of ``dv/coverage/skip.list``, which repeat a scenario of a kept test at another seed, rate offset or link rate, or measure a rate, so that ``.ci/run`` fits its budget of 150 CPU minutes. The release runs took 134 and 141 CPU minutes, and 72 minutes on two cores (step times in the README), more than the half hour that CI aims at. With every test the coverage step took about 7,500 CPU s instead of 5,450, and it covered 2 more lines (6,566 of 6,617) and 2 more branches (2,083 of 2,106), as read from one run of every test on Verilator on the release RTL, its data merged with and without the skip list. The Verilator build runs about 2,500 cycles a second whatever the traffic, and the ``tb_top`` build alone takes about 1,250 to 1,400 CPU s.
- The include fragments (``.svh``) are left out of ``make format`` and its check, because the formatter reads each file alone and would take away the indentation of the module body they belong to.
- The capture checks turn off tshark's PRP trailer heuristic, because tshark reported a decrypted PTP frame with a random body as malformed (``eth:ethertype:ptp:prp``) at Verilator seed 105 of ``throughput``. The block sends no PRP, and every decrypted byte is compared with the posted frame.
