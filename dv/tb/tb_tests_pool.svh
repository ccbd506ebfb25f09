// Page store limit tests

  // Tests of this group, one process each
  `TB_TEST(launch_train_25g)
  `TB_TEST(launch_train_close_25g)
  `TB_TEST(pool_higher_start)

  // Fixed read latency of the pool limits, 390 cycles (1 us)
  localparam int POOL_LATENCY = 390;
  // SC 3 sends without an SCI, 48 bytes of wire overhead as in the read arithmetic
  localparam int POOL_SC = 3;
  // 20 us in cycles of 2.56 ns
  localparam longint POOL_20US_CYCLES = 7_813;

  // A train of 1,996-byte frames keeps 24 pages, and each frame holds its pages about 2.05 us
  // at 1 us, so "Limits of the pool" allows a launch every 2.05 / 3 = 0.68 us
  localparam int LAUNCH_TRAIN_FRAMES = 24;
  localparam longint LAUNCH_TRAIN_SPACING_NS = 700;
  // Closer than 0.68 us and above the 0.654 us wire time of 1,996 + 48 bytes at 0.32 ns a byte
  localparam longint LAUNCH_TRAIN_CLOSE_NS = 660;
  // First launch time after the posts, far enough for the store to fill first
  localparam longint LAUNCH_TRAIN_AHEAD_NS = 20_000;

  // Classes 1 and 2 post more than the 32 records and 40 pages a class can take
  localparam int POOL_LOWER_FRAMES = 40;
  localparam int POOL_HIGHER_FRAMES = 48;
  localparam int POOL_HIGHER_CLASS = 6;
  // Cycles for classes 1 and 2 to fill the store, about twice the 1,411-cycle lower bound of the
  // start-up interval
  localparam int POOL_FILL_CYCLES = 3_000;
  // A frame is written to the store at 16 bytes a cycle once its reads are back (125 cycles at
  // 1,996 bytes), and a new head is judged 8 cycles after it is shown. Allowing two more frames
  // ahead of it on the write side gives 3 x 125 + 8 + 4, so a lower class released more than
  // 400 cycles after the last read of a waiting higher frame has been served out of order.
  localparam longint POOL_READY_MARGIN = 400;

  // ---------------------------------------------------------------------
  // Set-up and checks
  // ---------------------------------------------------------------------
  task automatic pool_memory_1us();
    tb_top.mem.latency_min = POOL_LATENCY;
    tb_top.mem.latency_max = POOL_LATENCY;
    tb_top.mem.stall_aw = 0;
    tb_top.mem.stall_w = 0;
    tb_top.mem.stall_ar = 0;
    tb_top.mem.stall_r = 0;
    tb_top.mem.stall_b = 0;
  endtask

  // Stop a run that passes its expected length several times over
  function automatic void pool_watchdog(longint cycles);
    tb_top.max_cycles = tb_top.edges + cycles;
    $display("%s: watchdog at %0d cycles from now", name, cycles);
  endfunction

  task automatic pool_post(int cls, bit launch, mtime_t launch_time, ref tb_tx_post posted[$]);
    byte unsigned frame[$];
    tb_tx_post post;
    random_frame(FRAME_MAX, -1, 0, frame);
    tb_top.sw.tx_send(cls, launch, launch_time, POOL_SC, 1'b1, frame, -1, post);
    posted.push_back(post);
  endtask

  // Wire frame of every post with status OK, found by its SFD time
  function automatic void pool_wire_index(ref int wire_of[int]);
    int by_time[string];
    wire_of.delete();
    foreach (tb_top.pcs_tx.frames[i]) by_time[$sformatf("%h", tb_top.pcs_tx.frames[i].sfd_time)] = i;
    foreach (tb_top.sw.posts[i]) begin
      tb_tx_post p;
      string key;
      p = tb_top.sw.posts[i];
      if (!p.done || p.status != TX_ST_OK) continue;
      key = $sformatf("%h", p.cpl_time);
      if (by_time.exists(key)) wire_of[p.cookie] = by_time[key];
    end
  endfunction

  // Records and wire frames of one ring follow its ring order
  function automatic void pool_check_ring_order(tb_tx_post posted[$], string label);
    tb_tx_post previous;
    tb_tx_post previous_sent;
    foreach (posted[i]) begin
      tb_tx_post p;
      p = posted[i];
      if (!p.done) continue;
      if (previous != null && p.cpl_serial <= previous.cpl_serial) begin
        fail($sformatf("%s: cookie %0d has record %0d, after cookie %0d with record %0d", label,
                       p.cookie, p.cpl_serial, previous.cookie, previous.cpl_serial));
      end
      if (p.status == TX_ST_OK) begin
        if (previous_sent != null && mtime_diff(p.cpl_time, previous_sent.cpl_time) <= 0) begin
          fail($sformatf("%s: cookie %0d left at %s, not after cookie %0d at %s", label, p.cookie,
                         mtime_str(p.cpl_time), previous_sent.cookie,
                         mtime_str(previous_sent.cpl_time)));
        end
        previous_sent = p;
      end
      previous = p;
    end
  endfunction

  // First read issue and last read beat of a post's buffer, from the memory's read log, or -1
  function automatic void pool_reads(tb_tx_post p, output longint first_issue,
                                     output longint last_beat);
    tx_desc_t d;
    logic [39:0] entry;
    logic [39:0] low;
    logic [39:0] high;
    entry = tb_top.sw.TX_RING_BASE + tb_top.sw.TX_RING_STRIDE * 40'(p.cls) + 40'(64 * p.desc_index);
    d = tx_desc_t'(tb_top.mem.read_word(entry, 64));
    low = d.buf0_addr[39:0] & ~40'hF;
    high = d.buf0_addr[39:0] + 40'(d.buf0_len);
    first_issue = -1;
    last_beat = -1;
    foreach (tb_top.mem.read_log[i]) begin
      if (tb_top.mem.read_log[i].addr >= low && tb_top.mem.read_log[i].addr < high) begin
        if (first_issue < 0 || tb_top.mem.read_log[i].issue_cycle < first_issue)
          first_issue = tb_top.mem.read_log[i].issue_cycle;
        if (tb_top.mem.read_log[i].last_cycle > last_beat)
          last_beat = tb_top.mem.read_log[i].last_cycle;
      end
    end
  endfunction

  function automatic longint pool_data_ready(tb_tx_post p);
    longint first_issue;
    longint last_beat;
    pool_reads(p, first_issue, last_beat);
    return last_beat;
  endfunction

  // Strict priority among ready heads: no frame of a lower class is released while a frame of
  // a higher class has had its data back for more than POOL_READY_MARGIN cycles
  function automatic void pool_check_priority(tb_tx_post sent[$], ref int wire_of[int]);
    longint release_cycle[$];
    longint ready[$];
    int inversions;
    longint worst_wait;
    longint latest_lower;
    inversions = 0;
    latest_lower = -1_000_000;
    worst_wait = 0;
    foreach (sent[i]) begin
      release_cycle.push_back(tb_top.pcs_tx.frames[wire_of[sent[i].cookie]].sfd_cycle - TX_LATENCY);
      ready.push_back(pool_data_ready(sent[i]));
      if (ready[i] < 0) fail($sformatf("cookie %0d: no read of its buffer in the memory log", sent[i].cookie));
      else if (release_cycle[i] - ready[i] > worst_wait) worst_wait = release_cycle[i] - ready[i];
    end
    foreach (sent[h]) begin
      if (ready[h] < 0) continue;
      foreach (sent[l]) begin
        if (sent[l].cls >= sent[h].cls) continue;
        if (release_cycle[l] < release_cycle[h] && release_cycle[l] - ready[h] > latest_lower)
          latest_lower = release_cycle[l] - ready[h];
        if (release_cycle[l] < release_cycle[h] && release_cycle[l] > ready[h] + POOL_READY_MARGIN) begin
          inversions++;
          if (inversions <= 10) begin
            fail($sformatf({"class %0d cookie %0d released in cycle %0d while class %0d cookie %0d, ",
                            "whose reads ended in cycle %0d, waited until cycle %0d"},
                           sent[l].cls, sent[l].cookie, release_cycle[l], sent[h].cls,
                           sent[h].cookie, ready[h], release_cycle[h]));
          end
        end
      end
    end
    $display("%s: %0d priority inversions, a lower class released up to %0d cycles after the last read of a waiting higher frame (margin %0d), longest wait from last read to release %0d cycles",
             name, inversions, latest_lower, POOL_READY_MARGIN, worst_wait);
  endfunction

  // ---------------------------------------------------------------------
  // Launch-time train
  // ---------------------------------------------------------------------
  // One class posts a train of 1,996-byte MACsec frames well ahead of their launch times
  task automatic launch_train(longint spacing_ns, bit expect_all_ok);
    mtime_t first;
    tb_tx_post train[$];
    int ok;
    int late;
    int align;
    pool_memory_1us();
    tb_top.mem.log_reads = 1;
    start();
    tx_macsec_all_scs();
    tb_top.sw.setup_tx_ring(POOL_HIGHER_CLASS, 1'b1);
    pool_watchdog(100_000);
    // +gather_align=N starts every buffer on a multiple of N bytes, to separate the read count
    // of a buffer from the page limit
    if ($value$plusargs("gather_align=%d", align)) begin
      tb_top.sw.gather_align = align;
      $display("%s: gather buffers aligned to %0d bytes", name, align);
    end

    // Post the whole train with one TAIL write
    first = mtime_add(clock_model.now(tb_top.cycle),
                      (LAUNCH_TRAIN_AHEAD_NS <<< 32) + longint'($urandom));
    tb_top.sw.hold_tail = 1;
    for (int i = 0; i < LAUNCH_TRAIN_FRAMES; i++) begin
      pool_post(POOL_HIGHER_CLASS, 1'b1, mtime_add(first, (longint'(i) * spacing_ns) <<< 32), train);
    end
    tb_top.sw.hold_tail = 0;
    tb_top.sw.tx_flush_tails();
    $display("%s: %0d frames of %0d bytes on class %0d, launch times %0d ns apart from %s", name,
             LAUNCH_TRAIN_FRAMES, FRAME_MAX, POOL_HIGHER_CLASS, spacing_ns, mtime_str(first));

    // Check every OK frame against the wire and its launch position
    tx_check_all(expect_all_ok);
    ok = 0;
    late = 0;
    foreach (train[i]) begin
      if (!train[i].done) continue;
      if (train[i].status == TX_ST_OK) ok++;
      else if (train[i].status == TX_ST_LATE) late++;
      else fail($sformatf("cookie %0d completed with status %0d", train[i].cookie, train[i].status));
    end
    pool_check_ring_order(train, $sformatf("class %0d", POOL_HIGHER_CLASS));
    launch_train_report(train);
    $display("%s: %0d ns spacing: %0d of %0d frames OK, %0d LATE, worst SFD distance %.4f ns", name,
             spacing_ns, ok, LAUNCH_TRAIN_FRAMES, late, units_to_ns(worst_launch_error));
  endtask

  // Log the reads and the launch position of every frame of the train, and the page life
  function automatic void launch_train_report(tb_tx_post train[$]);
    int wire_of[int];
    longint longest_life;
    longint least_slack;
    pool_wire_index(wire_of);
    longest_life = 0;
    least_slack = -1;
    foreach (train[i]) begin
      longint first_issue;
      longint last_beat;
      longint sfd_cycle;
      int lane;
      longint release_cycle;
      pool_reads(train[i], first_issue, last_beat);
      launch_position(clock_model, train[i].launch_time, rate10, tb_top.pcs_tx.phase0, sfd_cycle,
                      lane);
      release_cycle = sfd_cycle - TX_LATENCY;
      $display("%s: frame %0d status %0d, reads %0d to %0d, launch position cycle %0d, release %0d cycles after the last beat",
               name, i, train[i].status, first_issue, last_beat, sfd_cycle,
               release_cycle - last_beat);
      if (first_issue < 0) begin
        fail($sformatf("cookie %0d: no read of its buffer in the memory log", train[i].cookie));
        continue;
      end
      if (least_slack < 0 || release_cycle - last_beat < least_slack)
        least_slack = release_cycle - last_beat;
      // The first three frames are admitted at once and wait for their launch times
      if (i >= 3 && train[i].status == TX_ST_OK && wire_of.exists(train[i].cookie)) begin
        tb_wire_frame w;
        w = tb_top.pcs_tx.frames[wire_of[train[i].cookie]];
        if (w.end_cycle - first_issue > longest_life) longest_life = w.end_cycle - first_issue;
      end
    end
    $display("%s: longest life of a frame admitted behind the first three, from its first read to its end on the wire, %0d cycles (%.2f us), least time from last read to release %0d cycles",
             name, longest_life, real'(longest_life) * real'(CLK_PERIOD_PS) / 1.0e6, least_slack);
  endfunction

  // Launch times 0.70 us apart, on the side of the limit that the specification promises
  task automatic test_launch_train_25g();
    launch_train(LAUNCH_TRAIN_SPACING_NS, 1'b1);
  endtask

  // Launch times 0.66 us apart, where frames can complete as LATE
  task automatic test_launch_train_close_25g();
    launch_train(LAUNCH_TRAIN_CLOSE_NS, 1'b0);
  endtask

  // ---------------------------------------------------------------------
  // Higher class that starts while two lower classes hold the pool
  // ---------------------------------------------------------------------
  // Classes that wait only for a higher class are not held, so classes 1 and 2 take the pool
  // between them and class 6 starts on its own 8 pages and at most 8 pool pages. "Limits of the pool" gives no rate and no
  // start-up interval for this case, so the test checks strict priority, ring order and status
  // OK for every frame, and only logs the rate of class 6.
  task automatic test_pool_higher_start();
    tb_tx_post lower[$];
    tb_tx_post higher[$];
    tb_tx_post sent[$];
    tb_tx_post by_class[2][$];
    int wire_of[int];
    int higher_wire[$];
    longint tail_cycle;
    int lower_before;
    int lower_after;
    longint first_bytes;
    int first_count;
    int steady;
    real first_rate;
    real later_rate;
    longint first_issue;
    longint last_beat;
    pool_memory_1us();
    tb_top.mem.log_reads = 1;
    start();
    tx_macsec_all_scs();
    pool_watchdog(200_000);

    // Classes 1 and 2 fill the store from full rings
    tb_top.sw.hold_tail = 1;
    for (int i = 0; i < POOL_LOWER_FRAMES; i++) begin
      pool_post(1, 1'b0, '0, lower);
      by_class[0].push_back(lower[$]);
      pool_post(2, 1'b0, '0, lower);
      by_class[1].push_back(lower[$]);
    end
    tb_top.sw.hold_tail = 0;
    tb_top.sw.tx_flush_tails();
    repeat (POOL_FILL_CYCLES) @(posedge clk);

    // Class 6 posts its stream with one TAIL write
    tb_top.sw.hold_tail = 1;
    for (int i = 0; i < POOL_HIGHER_FRAMES; i++) pool_post(POOL_HIGHER_CLASS, 1'b0, '0, higher);
    tb_top.sw.hold_tail = 0;
    lower_before = tb_top.pcs_tx.frames.size();
    tail_cycle = tb_top.cycle;
    tb_top.sw.csr_write(REG_TXR_BASE + 16'(TXR_STRIDE * POOL_HIGHER_CLASS) + TXR_TAIL,
                        tb_top.sw.tx_tail[POOL_HIGHER_CLASS]);
    $display("%s: %0d frames of classes 1 and 2 sent before class %0d posted %0d frames in cycle %0d",
             name, lower_before, POOL_HIGHER_CLASS, POOL_HIGHER_FRAMES, tail_cycle);
    if (2 * POOL_LOWER_FRAMES - lower_before < 10) begin
      fail($sformatf("only %0d lower frames were left to hold the pool when class %0d started",
                     2 * POOL_LOWER_FRAMES - lower_before, POOL_HIGHER_CLASS));
    end

    // Every frame leaves once with status OK, each ring in its own order
    tx_check_all(1'b1);
    pool_check_ring_order(by_class[0], "class 1");
    pool_check_ring_order(by_class[1], "class 2");
    pool_check_ring_order(higher, $sformatf("class %0d", POOL_HIGHER_CLASS));

    // Strict priority among the heads whose data is in the store
    pool_wire_index(wire_of);
    foreach (lower[i]) if (wire_of.exists(lower[i].cookie)) sent.push_back(lower[i]);
    foreach (higher[i]) begin
      if (wire_of.exists(higher[i].cookie)) begin
        sent.push_back(higher[i]);
        higher_wire.push_back(wire_of[higher[i].cookie]);
      end
    end
    if (sent.size() != lower.size() + higher.size()) begin
      fail($sformatf("%0d of %0d frames matched to the wire", sent.size(),
                     lower.size() + higher.size()));
    end
    pool_check_priority(sent, wire_of);
    if (higher_wire.size() < 2) begin
      fail($sformatf("class %0d sent %0d frames", POOL_HIGHER_CLASS, higher_wire.size()));
      return;
    end

    // Measured figures: the rate of class 6 in its first 20 us and after them
    lower_after = 0;
    foreach (lower[i]) begin
      if (wire_of.exists(lower[i].cookie)
          && tb_top.pcs_tx.frames[wire_of[lower[i].cookie]].start_cycle > tail_cycle) begin
        lower_after++;
      end
    end
    first_bytes = 0;
    first_count = 0;
    steady = -1;
    foreach (higher_wire[k]) begin
      tb_wire_frame w;
      w = tb_top.pcs_tx.frames[higher_wire[k]];
      if (w.start_cycle < tail_cycle + POOL_20US_CYCLES) begin
        first_bytes += w.data.size() + PREAMBLE_BYTES + GAP_BYTES;
        first_count++;
      end else if (steady < 0) begin
        steady = k;
      end
    end
    first_rate = real'(first_bytes) * 8.0 / 20_000.0;
    later_rate = 0.0;
    if (steady >= 0 && steady < higher_wire.size() - 1) begin
      longint bytes;
      longint cycles;
      bytes = 0;
      for (int k = steady; k < higher_wire.size() - 1; k++) begin
        bytes += tb_top.pcs_tx.frames[higher_wire[k]].data.size() + PREAMBLE_BYTES + GAP_BYTES;
      end
      cycles = tb_top.pcs_tx.frames[higher_wire[$]].start_cycle
             - tb_top.pcs_tx.frames[higher_wire[steady]].start_cycle;
      later_rate = real'(bytes) * 8.0 / (real'(cycles) * real'(CLK_PERIOD_PS) / 1000.0);
    end
    pool_reads(higher[0], first_issue, last_beat);
    $display("%s: class %0d first frame: first data read %0d cycles, last beat %0d cycles and /S/ %0d cycles after its TAIL write (lower bound of the start-up interval 1,411 cycles)",
             name, POOL_HIGHER_CLASS, first_issue - tail_cycle, last_beat - tail_cycle,
             tb_top.pcs_tx.frames[higher_wire[0]].start_cycle - tail_cycle);
    $display("%s: class %0d %.1f Gb/s in its first 20 us (%0d frames), %.1f Gb/s after them (%0d frames)",
             name, POOL_HIGHER_CLASS, first_rate, first_count, later_rate,
             steady < 0 ? 0 : higher_wire.size() - steady);
    $display("%s: %0d frames of classes 1 and 2 sent after the TAIL write of class %0d", name,
             lower_after, POOL_HIGHER_CLASS);
  endtask
