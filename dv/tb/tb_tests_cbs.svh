// Shaper and class isolation tests

  // Tests of this group, one process each
  `TB_TEST(cbs_rate)
  `TB_TEST(cbs_gate)
  `TB_TEST(cbs_limits)
  `TB_TEST(tx_class_isolation)
  `TB_TEST(cbs_launch)
  `TB_TEST(cbs_clear)
  `TB_TEST(cbs_same_class)
  `TB_TEST(cbs_slope_change)

  // Frame as the shaper tests see it on the wire
  class cbs_wire;
    longint release_cycle;
    longint start_cycle;
    int start_lane;
    int cls;
    int bytes;
    bit launch;
  endclass

  // Cycles a release may follow the credit it needed, beyond the decision delay
  localparam int CBS_SLACK = 8;
  // Cycles the DMA gets to fill the queues before the line use is measured, 2.5 us. The DMA
  // fills the queues in no class order, so cbs_rate measures the line use and the shaped
  // classes from four times that on.
  localparam int CBS_FILL_CYCLES = 1000;
  // Post-to-SFD cycles of a frame whose shaper was just cleared, at short memory latency
  localparam int CBS_CLEAR_WAIT = 1_000;
  // Longest wire length of a frame, 1,996 bytes with FCS, MACsec, preamble and gap
  localparam int CBS_MAX_WIRE = FRAME_MAX + FCS_BYTES + PREAMBLE_BYTES + GAP_BYTES + SECTAG_BYTES
                                + SCI_BYTES + ICV_BYTES;

  ul_cbs_model cbs_models[2];
  int cbs_class[2];
  cbs_wire cbs_frames[$];

  // ---------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------
  task automatic cbs_setup(int shaper, int cls, real share, longint hi_bytes, longint lo_bytes);
    longint idle;
    longint send;
    logic [15:0] base;
    real line;
    line = rate_10g ? 10.0e9 : 25.0e9;
    idle = cbs_idle_slope(share * line);
    send = cbs_send_slope(idle, rate_10g);
    base = shaper == 0 ? REG_CBS0_IDLE_SLOPE : REG_CBS1_IDLE_SLOPE;
    tb_top.sw.csr_write_list('{base, base + 16'h4, base + 16'h8, base + 16'hC},
                             '{32'(idle), 32'(send), 32'(hi_bytes), 32'(lo_bytes)});
    cbs_models[shaper] = new();
    cbs_models[shaper].configure(idle, send, hi_bytes, lo_bytes, rate_10g);
    cbs_class[shaper] = cls;
    tb_top.sw.csr_write(REG_CBS_CLASS, 32'(cbs_class[0]) | (32'(cbs_class[1]) << 8));
    $display("%s: shaper %0d on class %0d, %.1f%% of the line, idle slope %0d, send slope %0d, credit %0d to %0d bytes",
             name, shaper, cls, 100.0 * share, idle, send, lo_bytes, hi_bytes);
  endtask

  // Post random frames on a class
  task automatic cbs_post(int cls, int count, int min_len, int max_len, bit launch = 0,
                          mtime_t first_launch = '0, longint spacing_ns = 0, bit macsec = 0);
    for (int i = 0; i < count; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(min_len + int'($urandom_range(max_len - min_len)), -1, 0, frame);
      tb_top.sw.tx_send(cls, launch, mtime_add(first_launch, (longint'(i) * spacing_ns) <<< 32), 0,
                        macsec, frame, -1, post);
    end
  endtask

  // Wire frames with their classes, from the completions, in release order
  task automatic cbs_collect();
    tb_tx_post by_time[string];
    tb_top.sw.tx_wait_all();
    for (int i = 0; i < 20000 && tb_top.pcs_tx.frames.size() < count_ok(); i++) @(posedge clk);
    repeat (100) @(posedge clk);
    foreach (tb_top.sw.posts[i]) begin
      if (tb_top.sw.posts[i].done && tb_top.sw.posts[i].status == TX_ST_OK) begin
        by_time[$sformatf("%h", tb_top.sw.posts[i].cpl_time)] = tb_top.sw.posts[i];
      end
    end
    cbs_frames.delete();
    foreach (tb_top.pcs_tx.frames[i]) begin
      cbs_wire f;
      tb_wire_frame w;
      string key;
      w = tb_top.pcs_tx.frames[i];
      key = $sformatf("%h", w.sfd_time);
      if (!by_time.exists(key)) continue;
      f = new();
      f.release_cycle = w.sfd_cycle - TX_LATENCY;
      f.start_cycle = w.start_cycle;
      f.start_lane = w.start_lane;
      f.cls = by_time[key].cls;
      f.bytes = w.data.size() + PREAMBLE_BYTES + GAP_BYTES;
      f.launch = by_time[key].launch;
      cbs_frames.push_back(f);
    end
    $display("%s: %0d frames on the wire matched to their classes", name, cbs_frames.size());
  endtask

  // Wire cycles of a frame in the release-time domain, rounded up
  function automatic longint cbs_wire_cycles(int bytes);
    return rate_10g ? longint'((5 * bytes + 15) / 16) : longint'((2 * bytes + 15) / 16);
  endfunction

  // ---------------------------------------------------------------------
  // Credit trace and checks
  // ---------------------------------------------------------------------
  // Run a shaper over the releases of its class from one cycle to another. The class waits from
  // first to its last release, and its gate follows the gate model when gated is set. With
  // carry set, the left-over fraction starts from the earlier releases of the class.
  function automatic ul_cbs_trace cbs_trace(int shaper, longint first, longint last, bit gated,
                                            bit carry = 1'b0);
    bit waiting[$];
    bit gate_open[$];
    int release_bytes[$];
    ul_cbs_model m;
    longint last_release;
    int k;
    m = new();
    m.configure(cbs_models[shaper].idle_slope, cbs_models[shaper].send_slope,
                cbs_models[shaper].hi / CBS_UNITS_PER_BYTE, cbs_models[shaper].lo / CBS_UNITS_PER_BYTE,
                rate_10g);
    // Carry the sixteenths that the earlier frames of the class left over
    if (carry) begin
      foreach (cbs_frames[i]) begin
        if (cbs_frames[i].cls == cbs_class[shaper] && cbs_frames[i].release_cycle < first) begin
          void'(m.send_cycles(cbs_frames[i].bytes));
        end
      end
    end
    last_release = first;
    foreach (cbs_frames[i]) begin
      if (cbs_frames[i].cls == cbs_class[shaper]) last_release = cbs_frames[i].release_cycle;
    end
    k = 0;
    for (longint c = first; c <= last; c++) begin
      int bytes;
      bytes = 0;
      while (k < cbs_frames.size() && cbs_frames[k].release_cycle <= c) begin
        if (cbs_frames[k].release_cycle == c && cbs_frames[k].cls == cbs_class[shaper]) bytes = cbs_frames[k].bytes;
        k++;
      end
      waiting.push_back(c < last_release);
      gate_open.push_back(!gated || cbs_gate_open(cbs_class[shaper], c));
      release_bytes.push_back(bytes);
    end
    return cbs_run(m, first, waiting, gate_open, release_bytes);
  endfunction

  // Gate of a class in force at time ahead of a cycle, from the gate-list model
  function automatic bit cbs_gate_open(int cls, longint c);
    return gcl_model.open_at(cls, clock_model.now(c + AHEAD_CYCLES));
  endfunction

  // Each release of a shaped class without a launch time found credit of zero or more, and no
  // lower class was released once the shaped class had credit and its gate open
  //
  // The credit the class gathered while its first frame waited for the wire is not seen from
  // outside, so the trace starts at zero and the checks add the smallest offset that makes every
  // release legal. That offset must not exceed what the class could have gathered before its
  // first release (max_offset).
  function automatic void cbs_check_releases(int shaper, ul_cbs_trace trace, longint first,
                                             longint last, bit gated, longint max_offset,
                                             output int checked);
    int cls;
    longint tolerance;
    longint previous_end;
    longint offset;
    real worst;
    cls = cbs_class[shaper];
    tolerance = CBS_SLACK * cbs_models[shaper].idle_slope;
    offset = 0;
    foreach (cbs_frames[i]) begin
      longint credit;
      if (cbs_frames[i].cls != cls || cbs_frames[i].launch || cbs_frames[i].release_cycle <= first
          || cbs_frames[i].release_cycle > last) continue;
      credit = trace.credit_after(cbs_frames[i].release_cycle - CBS_ALLOW_DELAY + 1);
      if (-credit > offset) offset = -credit;
    end
    $display("%s: class %0d: the trace needs %.1f bytes of credit from before its first release, at most %.1f could gather",
             name, cls, real'(offset) / 65536.0, real'(max_offset) / 65536.0);
    if (offset > max_offset + tolerance) begin
      fail($sformatf("class %0d was released with %.1f bytes less credit than the shaper rules give",
                     cls, real'(offset - max_offset) / 65536.0));
    end
    if (offset > max_offset) offset = max_offset;
    previous_end = first;
    checked = 0;
    worst = 0.0;
    foreach (cbs_frames[i]) begin
      cbs_wire f;
      longint credit;
      longint eligible;
      f = cbs_frames[i];
      if (f.cls != cls || f.release_cycle <= first || f.release_cycle > last) continue;
      checked++;
      credit = trace.credit_after(f.release_cycle - CBS_ALLOW_DELAY + 1) + offset;
      if (!f.launch && credit < -tolerance) begin
        fail($sformatf("class %0d frame released in cycle %0d with credit %.1f bytes %0d cycles before",
                       cls, f.release_cycle, real'(credit) / 65536.0, CBS_ALLOW_DELAY - 1));
      end
      if (real'(credit) / 65536.0 > worst) worst = real'(credit) / 65536.0;

      // First cycle after the previous frame at which the class could go
      eligible = -1;
      for (longint c = previous_end; c < f.release_cycle; c++) begin
        if (!trace.sending(c) && trace.credit_after(c) + offset >= 0 && (!gated || cbs_gate_open(cls, c + CBS_ALLOW_DELAY))) begin
          eligible = c + CBS_ALLOW_DELAY;
          break;
        end
      end
      // A launch-time frame at the head waits for its time, not for credit
      if (eligible >= 0 && !gated && !f.launch) begin
        foreach (cbs_frames[j]) begin
          if (cbs_frames[j].cls < cls && cbs_frames[j].release_cycle > eligible + CBS_SLACK
              && cbs_frames[j].release_cycle < f.release_cycle) begin
            fail($sformatf("class %0d frame released in cycle %0d while class %0d had credit from cycle %0d and waited until %0d",
                           cbs_frames[j].cls, cbs_frames[j].release_cycle, cls, eligible, f.release_cycle));
            break;
          end
        end
      end
      previous_end = f.release_cycle + 1;
    end
    $display("%s: class %0d: %0d releases checked against the credit, highest credit at a release %.1f bytes",
             name, cls, checked, worst);
    if (checked == 0) fail($sformatf("class %0d: no release to check", cls));
  endfunction

  // Wire bytes of a class against its idle slope over the window, and over every sub-window
  // from one of its releases to another
  function automatic void cbs_check_rate(int shaper, longint first, longint last,
                                         longint open_cycles, longint bound_bytes);
    longint bytes;
    real expected;
    real deviation;
    longint starts[$];
    longint sizes[$];
    real idle;
    real hi;
    int cls;
    cls = cbs_class[shaper];
    idle = real'(cbs_models[shaper].idle_slope) / 65536.0;
    hi = real'(cbs_models[shaper].hi) / 65536.0;
    bytes = 0;
    foreach (cbs_frames[i]) begin
      if (cbs_frames[i].cls != cls || cbs_frames[i].release_cycle < first
          || cbs_frames[i].release_cycle >= last) continue;
      bytes += cbs_frames[i].bytes;
      starts.push_back(cbs_frames[i].release_cycle);
      sizes.push_back(cbs_frames[i].bytes);
    end
    expected = idle * real'(open_cycles);
    deviation = real'(bytes) - expected;
    $display("%s: class %0d sent %0d wire bytes in %0d cycles (%0d with its gate open), idle slope gives %.1f, off by %.1f bytes (bound %0d)",
             name, cls, bytes, last - first, open_cycles, expected, deviation, bound_bytes);
    if (deviation > real'(bound_bytes) || deviation < -real'(bound_bytes)) begin
      fail($sformatf("class %0d sent %0d wire bytes where its idle slope gives %.1f, more than %0d bytes apart",
                     cls, bytes, expected, bound_bytes));
    end

    // Bursts: no run of releases beats the slope by more than the high credit and a frame
    foreach (starts[i]) begin
      longint run;
      run = 0;
      for (int j = i; j < starts.size(); j++) begin
        real allowed;
        run += sizes[j];
        allowed = idle * real'(starts[j] - starts[i]) + hi + real'(CBS_MAX_WIRE);
        if (real'(run - sizes[j]) > allowed) begin
          fail($sformatf("class %0d sent %0d bytes from cycle %0d to %0d, above slope and high credit (%.1f)",
                         cls, run - sizes[j], starts[i], starts[j], allowed));
          return;
        end
      end
    end
  endfunction

  // Cycles in a span in which the gate of a class is open
  function automatic longint cbs_open_cycles(int cls, longint first, longint last, bit gated);
    longint n;
    if (!gated) return last - first;
    n = 0;
    for (longint c = first; c < last; c++) if (cbs_gate_open(cls, c)) n++;
    return n;
  endfunction

  function automatic longint cbs_first_release(int cls);
    foreach (cbs_frames[i]) if (cbs_frames[i].cls == cls) return cbs_frames[i].release_cycle;
    return -1;
  endfunction

  function automatic longint cbs_last_release(int cls);
    for (int i = cbs_frames.size() - 1; i >= 0; i--) if (cbs_frames[i].cls == cls) return cbs_frames[i].release_cycle;
    return -1;
  endfunction

  // Byte position of a start on the wire, counting valid words only
  function automatic longint cbs_position(longint cycle, int lane);
    longint offset;
    longint words;
    if (!rate_10g) return cycle * 8 + lane;
    offset = cycle - tb_top.pcs_tx.phase0;
    words = 2 * (offset / 5) + ((offset % 5 > 0) ? 1 : 0) + ((offset % 5 > 2) ? 1 : 0);
    return words * 8 + lane;
  endfunction

  // Wire use of all classes from one release to another, with the largest idle gaps reported
  function automatic real cbs_line_use(longint first, longint last);
    longint busy;
    longint idle;
    longint gaps[$];
    int after[$];
    busy = 0;
    idle = 0;
    for (int i = 0; i + 1 < cbs_frames.size(); i++) begin
      longint gap;
      if (cbs_frames[i].release_cycle < first || cbs_frames[i].release_cycle >= last) continue;
      busy += (cbs_frames[i].bytes + 3) / 4 * 4;
      gap = cbs_position(cbs_frames[i+1].start_cycle, cbs_frames[i+1].start_lane)
          - cbs_position(cbs_frames[i].start_cycle, cbs_frames[i].start_lane)
          - (cbs_frames[i].bytes + 3) / 4 * 4;
      idle += gap;
      if (gap > 0) begin
        gaps.push_back(gap);
        after.push_back(i);
      end
    end
    $display("%s: %0d idle bytes between frames, %0d gaps", name, idle, gaps.size());
    for (int n = 0; n < 5 && gaps.size() > 0; n++) begin
      int pick;
      pick = 0;
      foreach (gaps[k]) if (gaps[k] > gaps[pick]) pick = k;
      $display("%s: idle gap of %0d bytes after a class %0d frame released in cycle %0d, before class %0d released in cycle %0d",
               name, gaps[pick], cbs_frames[after[pick]].cls, cbs_frames[after[pick]].release_cycle,
               cbs_frames[after[pick]+1].cls, cbs_frames[after[pick]+1].release_cycle);
      gaps.delete(pick);
      after.delete(pick);
    end
    return real'(busy) / real'(busy + idle);
  endfunction

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  // Two shaped classes against best-effort traffic that fills the rest of the line
  task automatic test_cbs_rate();
    int scale;
    longint first;
    longint last;
    longint best_effort_last;
    real busy_share;
    set_memory_random(1);
    tb_top.mem.stall_r = 0;
    tb_top.mem.stall_w = 0;
    start();
    scale = rate_10g ? 1 : 2;
    tx_macsec_all_scs();
    tb_top.sw.setup_tx_ring(6, 1'b0, 1'b0, 1'b1);
    tb_top.sw.setup_tx_ring(5, 1'b0, 1'b0, 1'b1);
    cbs_setup(0, 6, 0.20, 3_000, -4_000);
    cbs_setup(1, 5, 0.05, 3_000, -4_000);

    // Class 6 sends MACsec frames with an SCI, so 32 bytes of each are charged on top
    tb_top.sw.hold_tail = 1;
    cbs_post(6, 45 * scale, 60, 1500, 1'b0, '0, 0, 1'b1);
    cbs_post(5, 12 * scale, 60, 1500);
    for (int c = 0; c < 5; c++) cbs_post(c, 22 * scale, 60, 1996);
    tb_top.sw.hold_tail = 0;
    $display("%s: %0d frames posted, starting every ring", name, tb_top.sw.posts.size());
    tb_top.sw.tx_flush_tails();
    cbs_collect();

    // Window in which the best-effort classes still fill the line
    best_effort_last = 0;
    foreach (cbs_frames[i]) if (cbs_frames[i].cls < 5) best_effort_last = cbs_frames[i].release_cycle;
    for (int shaper = 0; shaper < 2; shaper++) begin
      ul_cbs_trace trace;
      int checked;
      int cls;
      cls = cbs_class[shaper];
      first = cbs_first_release(cls);
      last = cbs_last_release(cls);
      if (first < 0) begin
        fail($sformatf("no frame of class %0d on the wire", cls));
        continue;
      end
      if (last > best_effort_last) $display("%s: class %0d ran past the best-effort traffic, to cycle %0d", name, cls, last);
      // Start after the queue of the class has filled. The class waits only while a frame is at
      // the head of its queue, and its first frames can come from the DMA long after the others.
      foreach (cbs_frames[i]) begin
        if (cbs_frames[i].cls == cls && cbs_frames[i].release_cycle >= first + 4 * CBS_FILL_CYCLES) begin
          first = cbs_frames[i].release_cycle;
          break;
        end
      end
      $display("%s: class %0d checked from its release in cycle %0d", name, cls, first);
      // Bound the credit at that release by zero and the high limit
      trace = cbs_trace(shaper, first, last, 1'b0, 1'b1);
      cbs_check_releases(shaper, trace, first, last, 1'b0, cbs_models[shaper].hi, checked);
      cbs_check_rate(shaper, first, last, last - first, CBS_MAX_WIRE);
    end
    // Line use once the best-effort rings have had time to fill their queues
    first = -1;
    foreach (cbs_frames[i]) begin
      if (cbs_frames[i].cls < 5) begin
        first = cbs_frames[i].release_cycle + 4 * CBS_FILL_CYCLES;
        break;
      end
    end
    busy_share = cbs_line_use(first, best_effort_last);
    $display("%s: the line was busy %.2f%% of cycles %0d to %0d", name, 100.0 * busy_share, first, best_effort_last);
    if (busy_share < 0.995) fail($sformatf("the line was busy only %.2f%% while best-effort frames waited", 100.0 * busy_share));
    tx_check_all();
  endtask

  // A shaped class under a gate list gains credit only while its gate is open
  task automatic test_cbs_gate();
    logic [7:0] gates[$];
    longint unsigned intervals[$];
    ptp_time_t base;
    mtime_t base_time;
    longint first;
    longint last;
    ul_cbs_trace trace;
    int checked;
    longint flush_cycle;
    set_memory_random(0);
    start();
    tb_top.sw.setup_tx_ring(6, 1'b0, 1'b1, 1'b1);
    qbv_classes[6] = 1'b1;
    cbs_setup(0, 6, 0.20, 1_000, -2_000);

    // Class 6 open for 4 us of every 10 us, the others always
    base_time = mtime_add(clock_model.now(tb_top.cycle), longint'(40_000) <<< 32);
    base_time = {base_time[95:32] / 1000 * 1000, 32'h0};
    base = ptp_of_mtime(base_time);
    gates = '{8'hFF, 8'hBF};
    intervals = '{4_000, 6_000};
    tb_top.sw.gcl_load(base, 10_000, gates, intervals);
    tb_top.sw.gcl_commit();
    $display("%s: gate list from %s, class 6 open 4 of every 10 us", name, mtime_str(base_time));

    tb_top.sw.hold_tail = 1;
    cbs_post(6, 30, 60, 1200);
    cbs_post(0, 60, 1000, 1996);
    cbs_post(1, 60, 1000, 1996);
    tb_top.sw.hold_tail = 0;
    while (clock_model.now(tb_top.cycle) < mtime_add(base_time, -(longint'(2_000) <<< 32))) @(posedge clk);
    flush_cycle = tb_top.cycle;
    tb_top.sw.tx_flush_tails();
    cbs_collect();

    first = cbs_first_release(6);
    last = cbs_last_release(6);
    if (first < 0) begin
      fail("no frame of class 6 on the wire");
      return;
    end
    trace = cbs_trace(0, first, last, 1'b1);
    cbs_check_releases(0, trace, first, last, 1'b1,
                       cbs_models[0].idle_slope * cbs_open_cycles(6, flush_cycle, first, 1'b1),
                       checked);
    cbs_check_rate(0, first, last, cbs_open_cycles(6, first, last, 1'b1), CBS_MAX_WIRE + 1_000);
    tx_check_all();
  endtask

  // Credit clipped at the high limit while a higher class holds the wire, and at the low
  // limit after a long frame
  task automatic test_cbs_limits();
    localparam int SHORT_FRAME = 200;
    ul_cbs_trace trace;
    longint first;
    longint last;
    longint class7_last;
    int burst;
    int checked;
    int model_burst;
    longint gap;
    longint model_gap;
    int long_index;
    set_memory_random(0);
    start();
    tb_top.sw.setup_tx_ring(6, 1'b0, 1'b0, 1'b1);
    cbs_setup(0, 6, 0.20, 400, -600);

    // Class 7 takes the wire first, and class 6 waits behind it
    cbs_post(7, 30, 1996, 1996);
    while (tb_top.pcs_tx.frames.size() == 0) @(posedge clk);
    tb_top.sw.hold_tail = 1;
    cbs_post(6, 8, SHORT_FRAME, SHORT_FRAME);
    cbs_post(6, 1, 1996, 1996);
    cbs_post(6, 4, SHORT_FRAME, SHORT_FRAME);
    tb_top.sw.hold_tail = 0;
    tb_top.sw.tx_flush_tails();
    cbs_collect();

    // The wait clips the credit at the high limit, so the trace starts there
    class7_last = cbs_last_release(7);
    first = cbs_first_release(7);
    last = cbs_last_release(6);
    trace = cbs_trace(0, first, last, 1'b0);
    cbs_check_releases(0, trace, first, last, 1'b0, 0, checked);

    // Burst after class 7: the high limit allows this many short frames back to back
    begin
      ul_cbs_model m;
      m = new();
      m.configure(cbs_models[0].idle_slope, cbs_models[0].send_slope, 400, -600, rate_10g);
      m.credit = m.hi;
      model_burst = 0;
      while (m.credit >= 0 && model_burst < 8) begin
        longint n;
        m.step(1'b1, 1'b1, SHORT_FRAME + FCS_BYTES + PREAMBLE_BYTES + GAP_BYTES);
        n = m.send_left;
        repeat (n) m.step(1'b1, 1'b1, 0);
        model_burst++;
      end
    end
    burst = 0;
    long_index = -1;
    begin
      longint previous;
      int previous_bytes;
      previous = -1;
      foreach (cbs_frames[i]) begin
        if (cbs_frames[i].cls != 6) continue;
        // The high limit is only reached if class 7 kept the wire until it was done
        if (cbs_frames[i].release_cycle < class7_last) begin
          fail($sformatf("class 6 frame released in cycle %0d before class 7 finished, so the wait did not run", cbs_frames[i].release_cycle));
        end
        if (previous >= 0 && cbs_frames[i].release_cycle - previous > cbs_wire_cycles(previous_bytes) + CBS_SLACK) break;
        burst++;
        previous = cbs_frames[i].release_cycle;
        previous_bytes = cbs_frames[i].bytes;
      end
    end
    $display("%s: %0d short frames back to back after class 7, the high limit allows %0d", name, burst, model_burst);
    if (burst != model_burst) fail($sformatf("burst of %0d frames after the wait, credit clipped at 400 bytes allows %0d", burst, model_burst));

    // Gap after the long frame: the debit is clipped at the low limit
    foreach (cbs_frames[i]) if (cbs_frames[i].cls == 6 && cbs_frames[i].bytes > 1000) long_index = i;
    if (long_index < 0 || long_index + 1 >= cbs_frames.size()) begin
      fail("the long class 6 frame or the frame after it is missing");
    end else begin
      longint clipped_cycles;
      gap = cbs_frames[long_index + 1].release_cycle - cbs_frames[long_index].release_cycle;
      clipped_cycles = (600 * CBS_UNITS_PER_BYTE + cbs_models[0].idle_slope - 1) / cbs_models[0].idle_slope;
      model_gap = cbs_wire_cycles(cbs_frames[long_index].bytes) + clipped_cycles + CBS_ALLOW_DELAY;
      $display("%s: %0d cycles from the long frame to the next, %0d expected with the debit clipped at -600 bytes",
               name, gap, model_gap);
      if (gap > model_gap + CBS_SLACK || gap < model_gap - CBS_SLACK - 4) begin
        fail($sformatf("next class 6 frame %0d cycles after the long one, credit clipped at -600 bytes gives %0d",
                       gap, model_gap));
      end
    end
    tx_check_all();
  endtask

  // Launch-time frames of a shaped class leave at their positions whatever the credit, and their
  // wire time is charged to the frames behind them
  task automatic test_cbs_launch();
    mtime_t t0;
    longint first;
    longint last;
    ul_cbs_trace trace;
    int checked;
    int launches;
    set_memory_random(0);
    start();
    tb_top.sw.setup_tx_ring(6, 1'b1, 1'b0, 1'b1);
    cbs_setup(0, 6, 0.20, 1_000, -2_000);

    // Pairs of launch-time frames, the second due while the credit is negative, and plain
    // frames between them
    t0 = mtime_add(clock_model.now(tb_top.cycle), longint'(30_000) <<< 32);
    tb_top.sw.hold_tail = 1;
    launches = 0;
    for (int k = 0; k < 8; k++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      mtime_t launch;
      launch = mtime_add(t0, (longint'(k) * 6_000) <<< 32);
      random_frame(k % 2 == 1 ? 1500 : 800, -1, 0, frame);
      tb_top.sw.tx_send(6, 1'b1, launch, 0, 1'b0, frame, -1, post);
      launches++;
      if (k % 2 == 1) begin
        random_frame(600, -1, 0, frame);
        tb_top.sw.tx_send(6, 1'b1, mtime_add(launch, longint'(700) <<< 32), 0, 1'b0, frame, -1, post);
        launches++;
      end
      for (int n = 0; n < 2; n++) begin
        random_frame(400, -1, 0, frame);
        tb_top.sw.tx_send(6, 1'b0, '0, 0, 1'b0, frame, -1, post);
      end
    end
    cbs_post(0, 40, 800, 1996);
    tb_top.sw.hold_tail = 0;
    tb_top.sw.tx_flush_tails();
    $display("%s: %0d launch-time and 16 plain class 6 frames from %s", name, launches, mtime_str(t0));
    cbs_collect();

    // The first frame waits for its launch time long enough to clip the credit at the high limit
    first = tb_top.sw.posts[0].post_cycle + CBS_FILL_CYCLES;
    last = cbs_last_release(6);
    trace = cbs_trace(0, first, last, 1'b0);
    cbs_check_releases(0, trace, first, last, 1'b0, 0, checked);
    foreach (cbs_frames[i]) begin
      if (cbs_frames[i].cls == 6 && cbs_frames[i].launch && trace.credit_after(cbs_frames[i].release_cycle - 1) < 0) begin
        $display("%s: launch-time frame released in cycle %0d with credit %.1f bytes", name,
                 cbs_frames[i].release_cycle, real'(trace.credit_after(cbs_frames[i].release_cycle - 1)) / 65536.0);
      end
    end
    tx_check_all();
  endtask

  // Post one frame on a class and return the cycles from the post to its SFD
  task automatic cbs_one_frame(int cls, int length, output longint delay);
    byte unsigned frame[$];
    tb_tx_post post;
    int seen;
    longint posted;
    seen = tb_top.pcs_tx.frames.size();
    random_frame(length, -1, 0, frame);
    posted = tb_top.cycle;
    tb_top.sw.tx_send(cls, 1'b0, '0, 0, 1'b0, frame, -1, post);
    for (int i = 0; i < 40_000 && tb_top.pcs_tx.frames.size() == seen; i++) @(posedge clk);
    if (tb_top.pcs_tx.frames.size() == seen) begin
      fail($sformatf("class %0d frame of %0d bytes never left", cls, length));
      delay = -1;
      return;
    end
    delay = tb_top.pcs_tx.frames[seen].sfd_cycle - posted;
  endtask

  // After a long frame the credit is far below zero. A clear of the shaper lets the next frame
  // go at once, anything else leaves it waiting for the credit.
  task automatic cbs_clear_round(string how, bit expect_clear);
    longint delay;
    logic [31:0] ctrl;
    logic [15:0] ring_ctrl;
    longint seen;
    ring_ctrl = REG_TXR_BASE + 16'(TXR_STRIDE * 6) + TXR_CTRL;
    cbs_one_frame(6, FRAME_MAX, delay);
    repeat (20) @(posedge clk);
    case (how)
      "CTRL.CBS": begin
        tb_top.sw.csr_write(ring_ctrl, 1 << TXR_CTRL_ENABLE);
        tb_top.sw.csr_write(ring_ctrl, (1 << TXR_CTRL_ENABLE) | (1 << TXR_CTRL_CBS));
      end
      "CBS_CLASS": begin
        tb_top.sw.csr_write(REG_CBS_CLASS, 32'(5) | (32'(cbs_class[1]) << 8));
        tb_top.sw.csr_write(REG_CBS_CLASS, 32'(6) | (32'(cbs_class[1]) << 8));
      end
      "RX soft reset": begin
        tb_top.sw.csr_read(REG_CTRL, ctrl);
        tb_top.sw.csr_write(REG_CTRL, ctrl | (1 << CTRL_RX_SOFT_RESET));
        wait_soft_reset(STATUS_RX_IN_RESET, seen);
      end
      "TX soft reset": begin
        tb_top.sw.csr_read(REG_CTRL, ctrl);
        tb_top.sw.csr_write(REG_CTRL, ctrl | (1 << CTRL_TX_SOFT_RESET));
        wait_soft_reset(STATUS_TX_IN_RESET, seen);
        tb_top.sw.tx_after_soft_reset();
        tb_top.sw.posts.delete();
        tb_top.sw.by_cookie.delete();
        tb_top.pcs_tx.clear();
        tb_top.pcs_tx.pcap_close();
        tb_top.pcs_tx.pcap_open({tb_top.out_dir, "/tx.pcap"});
      end
      default: ;
    endcase
    cbs_one_frame(6, 100, delay);
    $display("%s: after %s the next class 6 frame left %0d cycles after its post", name, how, delay);
    if (expect_clear && delay > CBS_CLEAR_WAIT) begin
      fail($sformatf("%s did not clear the shaper: the next frame waited %0d cycles", how, delay));
    end
    if (!expect_clear && delay < 3 * CBS_CLEAR_WAIT) begin
      fail($sformatf("after %s the next frame left %0d cycles after its post, its credit was still far below zero", how, delay));
    end
  endtask

  // Clears of a shaper: CTRL.CBS off and on, a change of CBS_CLASS, and a TX soft reset. An RX
  // soft reset and no action leave the credit as it is.
  task automatic test_cbs_clear();
    set_memory_random(0);
    start();
    tb_top.sw.setup_tx_ring(6, 1'b0, 1'b0, 1'b1);
    cbs_setup(0, 6, 0.05, 0, -2_000);
    cbs_clear_round("nothing", 1'b0);
    cbs_clear_round("CTRL.CBS", 1'b1);
    cbs_clear_round("CBS_CLASS", 1'b1);
    cbs_clear_round("RX soft reset", 1'b0);
    tx_check_all();
    cbs_clear_round("TX soft reset", 1'b1);
    tx_check_all();
  endtask

  // Both shapers name class 6. Shaper 0 serves it, so the credit after a long frame comes back
  // at its idle slope and not at that of shaper 1.
  task automatic test_cbs_same_class();
    longint delay;
    longint debit;
    longint expected;
    set_memory_random(0);
    start();
    tb_top.sw.setup_tx_ring(6, 1'b0, 1'b0, 1'b1);
    cbs_setup(0, 6, 0.20, 0, -2_000);
    cbs_setup(1, 6, 0.05, 0, -2_000);
    for (int round = 0; round < 3; round++) begin
      cbs_one_frame(6, FRAME_MAX, delay);
      cbs_one_frame(6, 100, delay);

      // The short frame is posted as the long one has left, so it waits out the debit
      debit = cbs_models[0].frame_cycles(FRAME_MAX + FCS_BYTES + PREAMBLE_BYTES + GAP_BYTES)
            * cbs_models[0].send_slope;
      expected = (debit + cbs_models[0].idle_slope - 1) / cbs_models[0].idle_slope;
      $display("%s: the frame after a long one waited %0d cycles, shaper 0 alone gives about %0d",
               name, delay, expected);
      if (delay > expected + CBS_CLEAR_WAIT || delay < expected - CBS_CLEAR_WAIT) begin
        fail($sformatf("the frame after a long one waited %0d cycles, shaper 0 at 20%% gives about %0d and shaper 1 at 5%% about %0d",
                       delay, expected, 4 * expected));
      end
    end
    tx_check_all();
  endtask

  // Release cycle the model gives for a frame that waits from a long frame's release on, with
  // the idle slope changed in cycle change
  function automatic longint cbs_release_after(longint long_release, int long_bytes, longint change,
                                               longint new_idle);
    ul_cbs_model m;
    longint c;
    m = new();
    m.configure(cbs_models[0].idle_slope, cbs_models[0].send_slope,
                cbs_models[0].hi / CBS_UNITS_PER_BYTE, cbs_models[0].lo / CBS_UNITS_PER_BYTE, rate_10g);
    m.step(1'b1, 1'b1, long_bytes);
    c = long_release;
    while (m.send_left > 0 || m.credit < 0) begin
      c++;
      if (c == change) m.idle_slope = new_idle;
      m.step(1'b1, 1'b1, 0);
    end
    return c + CBS_ALLOW_DELAY;
  endfunction

  // The idle slope is raised while a class waits for its credit, and the rest of the wait
  // follows the new slope
  task automatic test_cbs_slope_change();
    longint new_idle;
    logic [1:0] resp;
    set_memory_random(0);
    start();
    tb_top.sw.setup_tx_ring(6, 1'b0, 1'b0, 1'b1);
    new_idle = cbs_idle_slope(0.20 * (rate_10g ? 10.0e9 : 25.0e9));
    for (int round = 0; round < 3; round++) begin
      longint delay;
      longint long_release;
      int long_bytes;
      longint write_cycle;
      longint response_cycle;
      longint earliest;
      longint latest;
      longint seen;
      byte unsigned frame[$];
      tb_tx_post post;
      int count;
      cbs_setup(0, 6, 0.05, 0, -2_000);
      cbs_one_frame(6, FRAME_MAX, delay);
      long_release = tb_top.pcs_tx.frames[$].sfd_cycle - TX_LATENCY;
      long_bytes = tb_top.pcs_tx.frames[$].data.size() + PREAMBLE_BYTES + GAP_BYTES;

      // A short frame waits behind the debit while the slope is raised
      count = tb_top.pcs_tx.frames.size();
      random_frame(100, -1, 0, frame);
      tb_top.sw.tx_send(6, 1'b0, '0, 0, 1'b0, frame, -1, post);
      repeat (500 + 500 * round) @(posedge clk);
      tb_top.csr.write(REG_CBS0_IDLE_SLOPE, 32'(new_idle), resp);
      write_cycle = tb_top.csr.write_cycle;
      response_cycle = tb_top.csr.b_cycle;
      while (tb_top.pcs_tx.frames.size() == count) @(posedge clk);
      seen = tb_top.pcs_tx.frames[count].sfd_cycle - TX_LATENCY;
      earliest = cbs_release_after(long_release, long_bytes, write_cycle, new_idle);
      latest = cbs_release_after(long_release, long_bytes, response_cycle + 1, new_idle);
      $display("%s: slope raised in cycle %0d (response %0d), next frame released in cycle %0d, the model gives %0d to %0d, %0d without the change",
               name, write_cycle, response_cycle, seen, earliest, latest,
               cbs_release_after(long_release, long_bytes, -1, new_idle));
      if (seen < earliest - 2 || seen > latest + CBS_SLACK) begin
        fail($sformatf("after the idle slope was raised in cycle %0d the next frame was released in cycle %0d, the model gives %0d to %0d",
                       write_cycle, seen, earliest, latest));
      end
      repeat (200) @(posedge clk);
    end
    tx_check_all();
  endtask

  // A class full of far launch times holds up no other class
  task automatic test_tx_class_isolation();
    mtime_t launch;
    int first;
    int last;
    set_memory_random(1);
    tb_top.mem.stall_r = 0;
    tb_top.mem.stall_w = 0;
    start();
    tb_top.sw.setup_tx_ring(6, 1'b1);

    // Class 6 fills its 40 pages at once with 16 frames due 200 us ahead, eight of
    // 3 pages and eight of 2, and more wait in its ring
    launch = mtime_add(clock_model.now(tb_top.cycle), longint'(200_000) <<< 32);
    for (int i = 0; i < 24; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(i >= 16 ? 600 + int'($urandom_range(1396)) : (i % 2 == 0 ? 700 : 500), -1, 0, frame);
      tb_top.sw.tx_send(6, 1'b1, mtime_add(launch, (longint'(i) * 1_500) <<< 32), 0, 1'b0, frame, -1,
                        post);
    end
    $display("%s: 24 class 6 frames due from %s", name, mtime_str(launch));
    repeat (3000) @(posedge clk);

    // Classes 0 to 5 at line rate behind it
    tb_top.sw.hold_tail = 1;
    for (int c = 0; c < 6; c++) cbs_post(c, 40, 60, 1996);
    tb_top.sw.hold_tail = 0;
    first = tb_top.pcs_tx.frames.size();
    tb_top.sw.tx_flush_tails();
    while (clock_model.now(tb_top.cycle) < mtime_add(launch, -(longint'(20_000) <<< 32))) begin
      repeat (500) @(posedge clk);
    end
    last = tb_top.pcs_tx.frames.size() - 1;
    $display("%s: %0d frames of classes 0 to 5 on the wire before the first launch time", name,
             last - first + 1);
    if (last - first + 1 < 240) fail($sformatf("only %0d of 240 frames of classes 0 to 5 left before the launch times", last - first + 1));
    else isolation_window(first + 8, last);
    tx_check_all();
  endtask

  // Frames back to back start every roundup(wire length, 4) bytes, and a lane-4 start at either
  // end of a window counted in whole cycles adds at most 4 bytes
  task automatic isolation_window(int first, int last);
    longint span;
    longint cycles;
    span = 0;
    for (int i = first; i < last; i++) begin
      span += (tb_top.pcs_tx.frames[i].data.size() + PREAMBLE_BYTES + GAP_BYTES + 3) / 4 * 4;
    end
    cycles = tb_top.pcs_tx.frames[last].start_cycle - tb_top.pcs_tx.frames[first].start_cycle;
    $display("%s: frames %0d to %0d took %0d cycles, line rate allows %0d", name, first, last,
             cycles, (span + 4) / 8);
    if (8 * cycles > span + 4) begin
      fail($sformatf("classes 0 to 5 took %0d cycles for frames %0d to %0d, line rate allows %0d",
                     cycles, first, last, (span + 4) / 8));
    end
  endtask
