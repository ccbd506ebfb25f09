// Gate-list, launch-time and clock-change tests

  // Frame of these tests, with what the model needs to judge it
  class qbv_frame;
    tb_tx_post post;
    int wire_length;
    // Gate rules in force at its decision: 1 on, 0 off, -1 either (mode changed near it)
    int gated;
    int launch_mode;
    // Status a directed test expects, -1 to take the model's
    int expect_status;
    string label;
    // /S/ wire time a directed test expects, zero for none
    mtime_t expect_start;
    // Place relative to an opening, for the cover points
    opening_case_e opening_case;
  endclass

  // Adjustment written during traffic, with the legal cycles in which it reaches time ahead
  class qbv_adjustment;
    string kind;
    longint value;
    // Time loaded by a set, and the SLEW_CYCLES of a slew
    mtime_t target;
    longint slew_cycles;
    longint write_cycle;
    longint response_cycle;
    longint ahead_cycle;
    longint earliest;
    longint latest;
    // Cycles within the window that the receive timestamps allow, and all they allow
    longint ahead_first;
    longint ahead_last;
    longint fits_first;
    longint fits_last;
  endclass

  ul_gate_schedule qbv_sched = new();
  qbv_frame qbv_frames[$];
  qbv_adjustment qbv_adjustments[$];
  // Clock model before the first held adjustment, to replay the adjustments from
  ul_clock_model::segment_t qbv_clock_segments[$];
  ul_clock_model::slew_t qbv_clock_slews[$];
  // Receive frames and their records, for the adjustment cycles and timestamps
  rx_stim_frame qbv_rx_sent[$];
  tb_rx_result qbv_rx_got[$];
  // Time reads: time now in a cycle, as the register block returned it
  longint qbv_read_cycles[$];
  mtime_t qbv_read_values[$];
  logic [7:0] qbv_enabled;
  logic [7:0] launch_enabled;
  int qbv_loose_cases;
  longint qbv_worst_launch;
  real qbv_nearest_after_open;
  int qbv_starts_checked;
  // Commits seen refused by the list check, by reason
  list_refusal_e qbv_refusals[$];
  // Register polls across a refusal so far, which sets the start cycle of the next, and the
  // cycles from the start of a poll to its first address handshake
  int qbv_refusal_polls;
  longint qbv_poll_lag;
  // Reads of those polls: register, address handshake relative to the commit, value, PENDING
  // after the refusal, and the offsets from the handshake that every read's window allows
  int qbv_poll_registers[$];
  longint qbv_poll_handshakes[$];
  logic [31:0] qbv_poll_values[$];
  bit qbv_poll_pending_after[$];
  longint qbv_poll_lowest;
  longint qbv_poll_highest;
  int qbv_decisions_checked;
  int qbv_bytes_checked;

  // Response of a GCL_COMMIT that the list check refuses
  localparam logic [1:0] QBV_REFUSE_RESP = AXI_RESP_OKAY;
  // Cycles from the commit's data handshake to the time ahead that sets its reference time
  localparam int QBV_COMMIT_DELAY = 2;
  // Cycles from a GCL_ADMIN_GATES write to the time ahead the engine compares it with, and to
  // the lead time at which a gate it sets opens its window
  localparam int QBV_ADMIN_GATES_DELAY = 2;
  localparam int QBV_GATES_OPEN_DELAY = 1;
  // Cycles from an admin write to the time ahead that decides whether it cancels
  localparam int QBV_CANCEL_DELAY = 1;
  // Cycles from the engine report that a release uses to the release
  localparam longint QBV_REPORT_AGE = 10;
  // Register reads of a poll across a refusal, and the cycles by which the first read is
  // offered ahead of the PENDING edge
  localparam int QBV_POLL_READS = 14;
  localparam int QBV_POLL_LEAD = 12;
  // Cycles between the address handshakes of back-to-back reads, and the most refused commits
  // that aim their reads
  localparam int QBV_POLL_SPACING = 5;
  localparam int QBV_POLL_ROUNDS = 12;
  // Slew of each round of gcl_nolist_step under +slew, which runs about 7.7 us and so spans
  // the step or set 5 us later
  localparam longint QBV_NOLIST_SLEW_NS = 300;
  localparam longint QBV_NOLIST_SLEW_CYCLES = 3_000;
  // Longest time from an adjustment write to its response: the grant by w + 656, time now
  // four cycles and A cycles later, and the response
  localparam longint QBV_RESPONSE_MAX = 656 + 4 + AHEAD_CYCLES + 4;
  // Cycles after a step reaches time ahead in which a Qbv class may still take no decision:
  // settling plus the 9 cycles after it falls
  localparam longint QBV_SETTLE_MAX = GCL_SETTLE_DECISIONS;

  // Tests of this group, one process each
  `TB_TEST(qbv_gate)
  `TB_TEST(gate_long_entry)
  `TB_TEST(gcl_past_base)
  `TB_TEST(step_under_frame)
  `TB_TEST(gcl_admin_cancel)
  `TB_TEST(gcl_commit_replace)
  `TB_TEST(gcl_cycle_extension)
  `TB_TEST(gate_too_long)
  `TB_TEST(gate_launch_closed)
  `TB_TEST(gcl_swap_pending_launch)
  `TB_TEST(step_pending_launch)
  `TB_TEST(qbv_mode_change)
  `TB_TEST(qbv_random)
  `TB_TEST(gcl_cancel_after_lock)
  `TB_TEST(gcl_nolist_gates_write)
  `TB_TEST(gcl_nolist_step)
  `TB_TEST(gcl_swap_toolong_launch)
  `TB_TEST(gate_launch_at_open)
  `TB_TEST(gate_exact_fit)
  `TB_TEST(gcl_commit_refused)
  `TB_TEST(gcl_cancel_closed)

  // ---------------------------------------------------------------------
  // Set-up and stimulus
  // ---------------------------------------------------------------------
  task automatic qbv_start();
    start();
    qbv_sched.reset();
    qbv_frames.delete();
    qbv_adjustments.delete();
    qbv_rx_sent.delete();
    qbv_rx_got.delete();
    qbv_read_cycles.delete();
    qbv_read_values.delete();
    qbv_worst_launch = 0;
    qbv_nearest_after_open = -1.0;
    qbv_starts_checked = 0;
    qbv_refusals.delete();
    qbv_refusal_polls = 0;
    qbv_poll_lag = 4;
    qbv_poll_registers.delete();
    qbv_poll_handshakes.delete();
    qbv_poll_values.delete();
    qbv_poll_pending_after.delete();
    qbv_enabled = '0;
    launch_enabled = '0;
    // This group checks gates with its own model
    qbv_classes = '0;
    pn_order_by_record = 1;
  endtask

  task automatic qbv_ring(int cls, bit launch, bit qbv);
    tb_top.sw.setup_tx_ring(cls, launch, qbv);
    qbv_enabled[cls] = qbv;
    launch_enabled[cls] = launch;
  endtask

  // Change a class's LAUNCH and QBV enables in place, ring kept
  task automatic qbv_mode(int cls, bit launch, bit qbv);
    tb_top.sw.csr_write(REG_TXR_BASE + 16'(TXR_STRIDE * cls) + TXR_CTRL,
                        (1 << TXR_CTRL_ENABLE) | (32'(launch) << TXR_CTRL_LAUNCH)
                        | (32'(qbv) << TXR_CTRL_QBV));
    qbv_enabled[cls] = qbv;
    launch_enabled[cls] = launch;
  endtask

  function automatic mtime_t qbv_now();
    return clock_model.now(tb_top.cycle);
  endfunction

  function automatic mtime_t ns_after(mtime_t t, longint ns);
    return mtime_add(t, ns <<< 32);
  endfunction

  // Round a time up to a whole microsecond, for readable base times
  function automatic mtime_t round_us(mtime_t t);
    longint unsigned ns;
    ns = t[95:32];
    ns = ((ns + 999) / 1000) * 1000;
    return {ns, 32'h0};
  endfunction

  task automatic qbv_wait_until(mtime_t t);
    while (clock_model.now(tb_top.cycle) < t) @(posedge clk);
  endtask

  function automatic ul_gate_list qbv_list(mtime_t base, longint unsigned cycle_ns,
                                           logic [7:0] gates[$], longint unsigned intervals[$],
                                           longint unsigned extension_ns = 0);
    ul_gate_list l;
    l = new();
    l.base = base;
    l.cycle_ns = cycle_ns;
    l.extension_ns = extension_ns;
    l.length = gates.size();
    foreach (gates[i]) begin
      l.gates[i] = gates[i];
      l.interval_ns[i] = intervals[i];
    end
    return l;
  endfunction

  // Write a list into the admin registers. The first write cancels a pending change.
  task automatic qbv_load(ul_gate_list l);
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    ptp_time_t p;
    mtime_t ahead;
    p = ptp_of_mtime(l.base);
    tb_top.sw.csr_write(REG_GCL_ADMIN_BASE_NS, 32'(p.ns));
    ahead = clock_model.now(tb_top.csr.write_cycle + QBV_CANCEL_DELAY + AHEAD_CYCLES);
    if (qbv_sched.pending(ahead)) begin
      if (qbv_sched.cancel(ahead, tb_top.csr.write_cycle)) begin
        $display("%s: admin write in cycle %0d cancels the pending change", name, tb_top.csr.write_cycle);
      end else begin
        $display("%s: admin writes while the pending change is locked, nothing cancelled", name);
      end
    end
    addrs = '{REG_GCL_ADMIN_BASE_SEC_L, REG_GCL_ADMIN_BASE_SEC_H, REG_GCL_ADMIN_CYCLE_NS,
              REG_GCL_ADMIN_EXT_NS, REG_GCL_ADMIN_LEN};
    values = '{p.sec[31:0], 32'(p.sec[47:32]), 32'(l.cycle_ns), 32'(l.extension_ns), 32'(l.length)};
    for (int i = 0; i < int'(l.length); i++) begin
      addrs = {addrs, REG_GCL_ADMIN_LIST + 16'(8 * i), REG_GCL_ADMIN_LIST + 16'(8 * i + 4)};
      values = {values, 32'(l.gates[i]), 32'(l.interval_ns[i])};
    end
    tb_top.sw.csr_write_list(addrs, values);
  endtask

  // Commit the admin list; returns the change time the model expects
  task automatic qbv_commit(ul_gate_list l, output mtime_t change);
    logic [1:0] resp;
    logic [31:0] status;
    mtime_t ahead;
    bit waits;
    if (l.refusal() != LIST_ACCEPTED) begin
      qbv_commit_refused(l);
      change = '1;
      return;
    end
    tb_top.csr.write(REG_GCL_COMMIT, 1, resp);
    if (resp !== AXI_RESP_OKAY) fail($sformatf("GCL_COMMIT returned %0d for %s", resp, l.describe()));
    ahead = clock_model.now(tb_top.csr.write_cycle + QBV_COMMIT_DELAY + AHEAD_CYCLES);
    change = qbv_sched.commit(l, ahead, tb_top.csr.write_cycle, waits);
    $display("%s: commit in cycle %0d, time ahead %s, change at %s%s (%s)", name,
             tb_top.csr.write_cycle, mtime_str(ahead), mtime_str(change),
             waits ? ", after the locked change" : "", l.describe());
    $display("%s: longest windows by class, 7 to 0: %s", name, qbv_windows_text(l));
    // +show_lists prints every entry
    if ($test$plusargs("show_lists")) begin
      for (int n = 0; n < int'(l.length); n++) $display("%s:   entry %0d: %02h/%0d", name, n, l.gates[n], l.interval_ns[n]);
    end
    tb_top.sw.csr_read(REG_GCL_STATUS, status);
    if (status[GCL_STATUS_ERROR]) fail($sformatf("GCL_STATUS %08h, ERROR after a valid commit", status));
    if (!status[GCL_STATUS_PENDING]) fail($sformatf("GCL_STATUS %08h right after the commit, PENDING not set", status));
  endtask

  // Cycle from which irq_sys stays high, watched from the current cycle up to a limit, -1 when
  // it does not rise. A drop after the rise counts as a failure of the caller's check.
  task automatic qbv_watch_irq(longint limit, output longint rise, output bit dropped);
    rise = -1;
    dropped = 0;
    while (tb_top.cycle <= limit) begin
      @(posedge clk);
      if (irq_sys_level() === 1'b1 && rise < 0) rise = tb_top.cycle;
      if (irq_sys_level() !== 1'b1 && rise >= 0) dropped = 1;
    end
  endtask

  // Specified value of a polled bit t cycles after the commit of a refused list: register 0 is
  // GCL_STATUS, with PENDING clear from w + 275 and ERROR set in w + 276, and register 1 is
  // IRQ_SYS_CAUSE, whose bit 2 is set in w + 277
  function automatic bit qbv_refusal_bit(int register, int position, longint t, bit pending_after);
    if (register == 1) return t >= GCL_REFUSE_CAUSE;
    if (position == GCL_STATUS_PENDING) return (t < GCL_REFUSE_PENDING) ? 1'b1 : pending_after;
    return t >= GCL_REFUSE_ERROR;
  endfunction

  // A kept poll read shows the specified bits if it samples k cycles after its address handshake
  function automatic bit qbv_poll_read_fits(int i, longint k);
    logic [31:0] value;
    longint t;
    value = qbv_poll_values[i];
    t = qbv_poll_handshakes[i] + k;
    if (qbv_poll_registers[i] == 1) return value[IRQ_SYS_GCL_ERROR] == qbv_refusal_bit(1, IRQ_SYS_GCL_ERROR, t, 1'b0);
    return value[GCL_STATUS_PENDING] == qbv_refusal_bit(0, GCL_STATUS_PENDING, t, qbv_poll_pending_after[i])
        && value[GCL_STATUS_ERROR] == qbv_refusal_bit(0, GCL_STATUS_ERROR, t, qbv_poll_pending_after[i]);
  endfunction

  // Read offsets from the address handshake under which every poll read of the test so far
  // shows the specified bits
  function automatic void qbv_poll_offsets(output longint fits[$]);
    fits.delete();
    for (longint k = qbv_poll_lowest; k <= qbv_poll_highest; k++) begin
      bit all_fit;
      all_fit = 1;
      foreach (qbv_poll_values[i]) if (!qbv_poll_read_fits(i, k)) all_fit = 0;
      if (all_fit) fits.push_back(k);
    end
  endfunction

  // Next read that a poll should place, at a handshake cycle relative to the commit, so that the
  // offset is fixed by the cause edge and every edge is then read in the cycle before it and in
  // its own cycle. Returns 0 when nothing is left to place.
  function automatic bit qbv_poll_next(output int register, output longint handshake);
    longint fits[$];
    longint k;
    int registers[5];
    longint samples[5];
    qbv_poll_offsets(fits);
    register = 1;
    handshake = -1;
    if (fits.size() == 0) return 0;
    if (fits.size() > 1) begin
      handshake = GCL_REFUSE_CAUSE - fits[$];
      return 1;
    end
    k = fits[0];
    registers = '{1, 1, 0, 0, 0};
    samples = '{GCL_REFUSE_CAUSE - 1, GCL_REFUSE_CAUSE, GCL_REFUSE_PENDING - 1, GCL_REFUSE_PENDING, GCL_REFUSE_ERROR};
    foreach (samples[n]) begin
      bit seen;
      seen = 0;
      foreach (qbv_poll_values[i]) begin
        if (qbv_poll_registers[i] == registers[n] && qbv_poll_handshakes[i] + k == samples[n]) seen = 1;
      end
      if (!seen) begin
        register = registers[n];
        handshake = samples[n] - k;
        return 1;
      end
    end
    return 0;
  endfunction

  // Poll GCL_STATUS and IRQ_SYS_CAUSE, in turn and back to back, across the refusal of a commit
  // written in cycle w. The specification does not give the cycle in which a register read
  // samples, so two checks are made. The first takes each read to sample any cycle from the
  // first in which its address is offered to the one before its data, which comes from a flop,
  // so a read wholly before an edge must show the old value and a read wholly after it the new
  // one. The second assumes that every read of these two registers samples in the same cycle
  // relative to its address handshake, and needs one such offset under which every read of
  // the test shows the specified values. A poll can aim one of its reads at a handshake cycle
  // relative to w (register 0 GCL_STATUS, 1 IRQ_SYS_CAUSE), and otherwise starts one cycle later
  // than the poll before.
  task automatic qbv_poll_refusal(longint write_cycle, bit pending_after, string what, int aim_register = 0,
                                  longint aim = -1);
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    logic [1:0] resps[$];
    longint offers[$];
    longint handshakes[$];
    longint last_cycles[$];
    longint start;
    longint fits[$];
    longint edges[3];
    int registers[3];
    int bits[3];
    string names[3];
    string text;
    for (int i = 0; i < QBV_POLL_READS; i++) addrs.push_back((i % 2 == 0) ? REG_GCL_STATUS : REG_IRQ_SYS_CAUSE);

    // Start so that read 2 (GCL_STATUS) or read 3 (IRQ_SYS_CAUSE) has its handshake at the aim
    if (aim >= 0) start = write_cycle + aim - QBV_POLL_SPACING * (2 + aim_register) - qbv_poll_lag;
    else start = write_cycle + GCL_REFUSE_PENDING - QBV_POLL_LEAD + longint'(qbv_refusal_polls % 5) - 2;
    while (tb_top.cycle < start) @(posedge clk);
    qbv_refusal_polls++;
    tb_top.csr.read_batch(addrs, values, resps);
    offers = tb_top.csr.batch_offer_cycles;
    handshakes = tb_top.csr.batch_ar_cycles;
    last_cycles = tb_top.csr.batch_data_cycles;
    foreach (last_cycles[i]) last_cycles[i]--;
    if (handshakes[0] >= 0) qbv_poll_lag = handshakes[0] - start;

    // Show the reads relative to the commit
    text = "";
    foreach (values[i]) begin
      text = {text, $sformatf(" %s %0d/%0d-%0d:%0h", (i % 2 == 0) ? "S" : "C", offers[i] - write_cycle,
                              handshakes[i] - write_cycle, last_cycles[i] - write_cycle, values[i][3:0])};
    end
    $display("%s: %s, GCL_STATUS (S) and IRQ_SYS_CAUSE (C), w + offer/address-last cycle:value%s", name, what, text);
    foreach (values[i]) begin
      if (resps[i] !== AXI_RESP_OKAY || $isunknown(values[i]) || offers[i] < 0) begin
        fail($sformatf("%s: read %0d of the poll returned %0h with response %0d", what, i, values[i], resps[i]));
        return;
      end
    end

    // Judge every edge with the widest sampling window
    edges = '{GCL_REFUSE_PENDING, GCL_REFUSE_ERROR, GCL_REFUSE_CAUSE};
    registers = '{0, 0, 1};
    bits = '{GCL_STATUS_PENDING, GCL_STATUS_ERROR, IRQ_SYS_GCL_ERROR};
    names = '{"GCL_STATUS.PENDING", "GCL_STATUS.ERROR", "IRQ_SYS_CAUSE[2]"};
    foreach (edges[e]) begin
      bit old_value;
      bit new_value;
      bit before_seen;
      bit after_seen;
      bit new_seen;
      old_value = qbv_refusal_bit(registers[e], bits[e], edges[e] - 1, pending_after);
      new_value = qbv_refusal_bit(registers[e], bits[e], edges[e], pending_after);
      before_seen = 0;
      after_seen = 0;
      new_seen = 0;
      for (int i = registers[e]; i < values.size(); i += 2) begin
        bit value;
        value = values[i][bits[e]];
        if (last_cycles[i] - write_cycle < edges[e]) begin
          before_seen = 1;
          if (value != old_value) begin
            fail($sformatf("%s: %s read %0d in cycles w + %0d to w + %0d, before w + %0d, expected %0d", what,
                           names[e], value, offers[i] - write_cycle, last_cycles[i] - write_cycle, edges[e],
                           old_value));
          end
        end else if (offers[i] - write_cycle >= edges[e]) begin
          after_seen = 1;
          if (value != new_value) begin
            fail($sformatf("%s: %s read %0d in cycles w + %0d to w + %0d, from w + %0d on, expected %0d", what,
                           names[e], value, offers[i] - write_cycle, last_cycles[i] - write_cycle, edges[e],
                           new_value));
          end
        end
        // The bit changes once, so a read after one that showed the new value shows it too
        if (new_seen && value != new_value) fail($sformatf("%s: %s went back to %0d in read %0d", what, names[e], value, i));
        if (value == new_value && old_value != new_value) new_seen = 1;
      end
      if (!before_seen || !after_seen) begin
        fail($sformatf("%s: the poll from w + %0d to w + %0d has no read of %s wholly %s cycle w + %0d", what,
                       offers[0] - write_cycle, last_cycles[$] - write_cycle, names[e],
                       before_seen ? "from" : "before", edges[e]));
      end
    end

    // Keep the reads for the common offset, which lies within every read's window
    foreach (values[i]) begin
      qbv_poll_registers.push_back(i % 2);
      qbv_poll_handshakes.push_back(handshakes[i] - write_cycle);
      qbv_poll_values.push_back(values[i]);
      qbv_poll_pending_after.push_back(pending_after);
      if (qbv_poll_values.size() == 1 || offers[i] - handshakes[i] > qbv_poll_lowest) qbv_poll_lowest = offers[i] - handshakes[i];
      if (qbv_poll_values.size() == 1 || last_cycles[i] - handshakes[i] < qbv_poll_highest) qbv_poll_highest = last_cycles[i] - handshakes[i];
    end
    qbv_poll_offsets(fits);
    text = "";
    foreach (fits[n]) text = {text, $sformatf(" %0d", fits[n])};
    $display("%s: read offsets from the address handshake that fit every poll so far:%s", name,
             (fits.size() == 0) ? " none" : text);
    if (fits.size() == 0) begin
      fail($sformatf("%s: no read offset from the address handshake (%0d to %0d cycles) gives the specified cycles w + %0d, w + %0d and w + %0d in every poll",
                     what, qbv_poll_lowest, qbv_poll_highest, GCL_REFUSE_PENDING, GCL_REFUSE_ERROR, GCL_REFUSE_CAUSE));
    end
  endtask

  // Commit a loaded list that the list check refuses. The write is answered with OKAY, the check
  // ends in cycle w + 274, ERROR is set in w + 276 and IRQ_SYS_CAUSE[2] in w + 277, which raises
  // irq_sys with the cause unmasked. The commit still replaces a change that is not locked, so
  // none is pending after it, and the list in force keeps running.
  task automatic qbv_commit_refused(ul_gate_list l, int aim_register = 0, longint aim = -1);
    logic [1:0] resp;
    logic [31:0] status;
    logic [31:0] cause;
    logic [31:0] mask;
    longint write_cycle;
    longint rise;
    bit dropped;
    list_refusal_e reason;
    bit was_pending;
    int errors_before;
    errors_before = errors + tb_top.sw.errors;
    reason = l.refusal();
    if (reason == LIST_ACCEPTED) fail($sformatf("the model accepts %s, the test needs a refused list", l.describe()));

    // Unmask the cause, with every other cause clear, so that irq_sys shows when it is set
    tb_top.sw.csr_read(REG_IRQ_SYS_MASK, mask);
    tb_top.sw.csr_write(REG_IRQ_SYS_MASK, mask | 32'(1 << IRQ_SYS_GCL_ERROR));
    tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, '1);
    tb_top.csr.write(REG_GCL_COMMIT, 1, resp);
    write_cycle = tb_top.csr.write_cycle;
    qbv_sched.refuse(clock_model.now(write_cycle + QBV_COMMIT_DELAY + AHEAD_CYCLES),
                     clock_model.now(write_cycle + GCL_CHECK_END + AHEAD_CYCLES), write_cycle);
    was_pending = qbv_sched.pending(clock_model.now(write_cycle + GCL_CHECK_END + AHEAD_CYCLES));
    if (resp !== QBV_REFUSE_RESP) begin
      fail($sformatf("GCL_COMMIT of a list refused for %s returned %0d, expected %0d", reason.name(), resp,
                     QBV_REFUSE_RESP));
    end
    fork
      qbv_watch_irq(write_cycle + GCL_REFUSE_CAUSE + 8, rise, dropped);
      qbv_poll_refusal(write_cycle, was_pending, $sformatf("commit refused for %s", reason.name()), aim_register, aim);
    join
    tb_top.sw.csr_read(REG_GCL_STATUS, status);
    tb_top.sw.csr_read(REG_IRQ_SYS_CAUSE, cause);
    $display("%s: commit in cycle %0d refused for %s, irq_sys from cycle %0d, GCL_STATUS %08h, IRQ_SYS_CAUSE %08h (%s)",
             name, write_cycle, reason.name(), rise, status, cause, l.describe());
    if (rise != write_cycle + GCL_REFUSE_CAUSE || dropped) begin
      fail($sformatf("commit in cycle %0d of a list refused for %s: irq_sys rises in cycle %0d%s, expected cycle %0d",
                     write_cycle, reason.name(), rise, dropped ? " and drops again" : "",
                     write_cycle + GCL_REFUSE_CAUSE));
    end
    if (!status[GCL_STATUS_ERROR] || status[GCL_STATUS_CANCELLED] || status[GCL_STATUS_PENDING] != was_pending) begin
      fail($sformatf("commit of a list refused for %s: GCL_STATUS %08h, expected ERROR, no CANCELLED and PENDING %0d",
                     reason.name(), status, was_pending));
    end
    if (cause != 32'(1 << IRQ_SYS_GCL_ERROR)) begin
      fail($sformatf("commit of a list refused for %s: IRQ_SYS_CAUSE %08h, expected the gate-list error alone",
                     reason.name(), cause));
    end

    // Clear the status bit and the cause, which drops the interrupt
    tb_top.sw.csr_write(REG_GCL_STATUS, 32'(1 << GCL_STATUS_ERROR));
    tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, 32'(1 << IRQ_SYS_GCL_ERROR));
    tb_top.sw.csr_read(REG_GCL_STATUS, status);
    tb_top.sw.csr_read(REG_IRQ_SYS_CAUSE, cause);
    if (status[GCL_STATUS_ERROR] || cause[IRQ_SYS_GCL_ERROR] || irq_sys_level() !== 1'b0) begin
      fail($sformatf("after clearing: GCL_STATUS %08h, IRQ_SYS_CAUSE %08h, irq_sys %b", status, cause,
                     irq_sys_level()));
    end
    tb_top.sw.csr_write(REG_IRQ_SYS_MASK, mask);
    if (errors + tb_top.sw.errors == errors_before) qbv_refusals.push_back(reason);
  endtask

  // Longest window of each class for messages, "-" for always open
  function automatic string qbv_windows_text(ul_gate_list l);
    string text;
    text = "";
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      bit always_open;
      longint unsigned longest;
      longest = l.window_max(c, always_open);
      text = {text, always_open ? "-" : $sformatf("%0d", longest), (c > 0) ? " " : ""};
    end
    return text;
  endfunction

  // Load and commit in one go
  task automatic qbv_install(ul_gate_list l, output mtime_t change);
    qbv_load(l);
    qbv_commit(l, change);
  endtask

  // Load and commit with no boundary of the running list within 1.5 us after the commit, so
  // that the cycle-time extension does not depend on when the change time becomes known
  task automatic qbv_install_clear(ul_gate_list l, output mtime_t change);
    mtime_t ahead;
    ul_gate_list running;
    qbv_load(l);
    forever begin
      mtime_t boundary;
      ahead = clock_model.now(tb_top.cycle + AHEAD_CYCLES);
      running = qbv_sched.oper_at(ahead);
      if (running == null || running.cycle_ns < 4_000) break;
      boundary = ul_gate_schedule::first_boundary(running, ahead);
      if (mtime_diff(boundary, ahead) > (longint'(1_500) <<< 32)) break;
      qbv_wait_until(ns_after(boundary, 200));
    end
    qbv_commit(l, change);
  endtask

  // Wait until a change has happened at the pins and the list runs
  task automatic qbv_wait_change(mtime_t change);
    qbv_wait_until(ns_after(change, 200));
  endtask

  // GCL_STATUS and the OPER registers against the model, at a time clear of any change
  task automatic qbv_check_oper(string when);
    logic [31:0] status;
    logic [31:0] value;
    mtime_t ahead;
    ul_gate_list l;
    ptp_time_t p;
    bit pending;
    logic [31:0] expect_regs[5];
    logic [15:0] regs[5];
    string names[5];

    // Wait for a change due while the registers are read, because a read may straddle it
    foreach (qbv_sched.changes[i]) begin
      mtime_t change;
      change = qbv_sched.changes[i];
      ahead = clock_model.now(tb_top.cycle + AHEAD_CYCLES);
      if (change > ahead && change < ns_after(ahead, 10_000)) qbv_wait_change(change);
    end
    ahead = clock_model.now(tb_top.cycle + AHEAD_CYCLES);
    l = qbv_sched.oper_at(ahead);
    pending = qbv_sched.pending(ahead);
    tb_top.sw.csr_read(REG_GCL_STATUS, status);
    if (status[GCL_STATUS_RUNNING] != (l != null) || status[GCL_STATUS_PENDING] != pending) begin
      fail($sformatf("%s: GCL_STATUS %08h, model RUNNING %0d PENDING %0d", when, status, l != null,
                     pending));
    end
    regs = '{REG_GCL_OPER_BASE_NS, REG_GCL_OPER_BASE_SEC_L, REG_GCL_OPER_BASE_SEC_H,
             REG_GCL_OPER_CYCLE_NS, REG_GCL_OPER_LEN};
    names = '{"GCL_OPER_BASE_NS", "GCL_OPER_BASE_SEC_L", "GCL_OPER_BASE_SEC_H", "GCL_OPER_CYCLE_NS",
              "GCL_OPER_LEN"};
    expect_regs = '{0, 0, 0, 0, 0};
    if (l != null) begin
      p = ptp_of_mtime(l.base);
      expect_regs = '{32'(p.ns), p.sec[31:0], 32'(p.sec[47:32]), 32'(l.cycle_ns), 32'(l.length)};
    end
    foreach (regs[i]) begin
      tb_top.sw.csr_read(regs[i], value);
      if (value != expect_regs[i]) fail($sformatf("%s: %s reads %0d, model %0d", when, names[i], value, expect_regs[i]));
    end
    for (int n = 0; n < ((l == null) ? 2 : int'(l.length) + 1) && n < GCL_ENTRIES; n++) begin
      logic [31:0] gates;
      logic [31:0] interval;
      logic [31:0] expect_gates;
      logic [31:0] expect_interval;
      expect_gates = 0;
      expect_interval = 0;
      if (l != null && n < int'(l.length)) begin
        expect_gates = 32'(l.gates[n]);
        expect_interval = 32'(l.interval_ns[n]);
      end
      tb_top.sw.csr_read(REG_GCL_OPER_LIST + 16'(8 * n), gates);
      tb_top.sw.csr_read(REG_GCL_OPER_LIST + 16'(8 * n + 4), interval);
      if (gates != expect_gates || interval != expect_interval) begin
        fail($sformatf("%s: GCL_OPER entry %0d reads %02h/%0d, model %02h/%0d", when, n, gates,
                       interval, expect_gates, expect_interval));
        break;
      end
    end
    $display("%s: %s: GCL_STATUS %08h, OPER registers checked", name, when, status);
  endtask

  // Post a frame and keep it for the checks
  task automatic qbv_send(int cls, bit launch, mtime_t launch_time, int frame_len, bit macsec,
                          int sc, output qbv_frame f, input int expect_status = -1,
                          input string label = "");
    byte unsigned frame[$];
    tb_tx_post post;
    random_frame(frame_len, -1, 0, frame);
    // Give the IPv4 header its true total length. With a random one, tshark takes the rest of
    // the frame for a trailer, decodes it as PRP and can report it malformed.
    frame[16] = 8'((frame_len - 14) >> 8);
    frame[17] = 8'(frame_len - 14);
    tb_top.sw.tx_send(cls, launch, launch_time, sc, macsec, frame,
                      (frame_len > INLINE_MAX) ? 1 : -1, post);
    f = new();
    f.post = post;
    f.wire_length = wire_bytes(frame_len, macsec, secy_model.tx_sc[sc].include_sci);
    f.gated = qbv_enabled[cls];
    f.launch_mode = launch_enabled[cls];
    f.expect_status = expect_status;
    f.label = label;
    f.expect_start = '0;
    f.opening_case = OPENING_NONE;
    qbv_frames.push_back(f);
  endtask

  // Launch time whose lane-0 frame has its /S/ at a time
  function automatic mtime_t launch_for_start(mtime_t start);
    return start + 96'(7 * byte_time(INCR_NOMINAL, rate10));
  endfunction

  // Frame length for a wire length in bytes
  function automatic int frame_for_wire(int bytes);
    return bytes - FCS_BYTES - PREAMBLE_BYTES - GAP_BYTES;
  endfunction

  // Longest plain frame whose span is at most a number of ns
  function automatic int frame_for_span(longint ns);
    int bytes;
    bytes = 4;
    while (wire_units(bytes + 4, rate10) <= (ns <<< 32)) bytes += 4;
    return frame_for_wire(bytes);
  endfunction

  // Span of a plain frame, in 2^-32 ns
  function automatic mtime_t span_of(int frame_len);
    return 96'(wire_units(wire_bytes(frame_len, 0, 0), rate10));
  endfunction

  // ---------------------------------------------------------------------
  // Clock adjustments under traffic
  // ---------------------------------------------------------------------
  // Cycles in which a held adjustment written in cycle w can reach time ahead, from the end
  // of the last frame released up to w + 5 as the monitor saw it
  function automatic void qbv_hold_window(longint w, output longint earliest, output longint latest);
    longint last_end;
    last_end = -64'sd1 <<< 40;
    foreach (tb_top.pcs_tx.frames[i]) begin
      tb_wire_frame f;
      longint stop;
      f = tb_top.pcs_tx.frames[i];
      if (f.sfd_cycle - longint'(TX_LATENCY) > w + ADJUST_REQUEST) continue;
      stop = lane_index(f.start_cycle, f.start_lane, rate10, tb_top.pcs_tx.phase0)
           + longint'(PREAMBLE_BYTES + f.data.size() + GAP_BYTES);
      if (stop > last_end) last_end = stop;
    end
    hold_ahead_window(w, last_end, rate10, tb_top.pcs_tx.phase0, earliest, latest);
    // +show_hold prints the wire end the hold waits for
    if ($test$plusargs("show_hold")) begin
      $display("%s: hold for the write in cycle %0d: last frame ends at lane %0d, the lane-4 /S/ of a release in %0d is at lane %0d",
               name, w, last_end, earliest - 4,
               lane_index(earliest - 5 + longint'(TX_LATENCY), 4, rate10, tb_top.pcs_tx.phase0));
    end
  endfunction

  // Legal cycles for an adjustment: a rate change is never held and reaches time ahead in
  // w + 10, a step or set waits for the wire
  function automatic void qbv_adjust_window(qbv_adjustment a);
    if (a.kind == "rate") begin
      a.earliest = a.write_cycle + ADJUST_DELAY;
      a.latest = a.earliest;
    end else begin
      qbv_hold_window(a.write_cycle, a.earliest, a.latest);
    end
    a.ahead_first = a.earliest;
    a.ahead_last = a.latest;
    a.fits_first = a.earliest;
    a.fits_last = a.latest;
  endfunction

  // Apply an adjustment to the clock model so that it reaches time ahead in a cycle
  function automatic void qbv_apply(qbv_adjustment a, longint ahead_cycle);
    if (a.kind == "step") clock_model.write_step(ahead_cycle - ADJUST_DELAY, a.value);
    else if (a.kind == "set") clock_model.write_set(ahead_cycle - ADJUST_DELAY, ptp_of_mtime(a.target));
    else if (a.kind == "slew") clock_model.write_slew(ahead_cycle - ADJUST_DELAY, a.value, a.slew_cycles);
    else clock_model.write_incr(ahead_cycle - ADJUST_DELAY, incr_of_ppb(a.value));
  endfunction

  // Write STEP_NS, ADJ_PPB, SLEW_NS (over slew_cycles) or a set to value ns after time now
  // during traffic, and put the
  // change into the clock model at the latest legal cycle until the receive timestamps tell
  // the actual one
  task automatic qbv_adjust(string kind, longint value, longint slew_cycles = 0);
    logic [1:0] resp;
    qbv_adjustment a;
    a = new();
    a.kind = kind;
    a.value = value;
    a.slew_cycles = slew_cycles;
    if (qbv_adjustments.size() == 0) begin
      qbv_clock_segments = clock_model.segments;
      qbv_clock_slews = clock_model.slews;
    end
    if (kind == "set") begin
      ptp_time_t p;
      a.target = {64'(ns_after(qbv_now(), value) >> 32), 32'h0};
      p = ptp_of_mtime(a.target);
      tb_top.sw.csr_write_list('{REG_PHC_SET_FRAC, REG_PHC_SET_NS, REG_PHC_SET_SEC_L, REG_PHC_SET_SEC_H},
                               '{p.frac, 32'(p.ns), p.sec[31:0], 32'(p.sec[47:32])});
      tb_top.csr.write(REG_PHC_CTRL, 32'(1 << PHC_CTRL_SET), resp);
    end else if (kind == "slew") begin
      tb_top.sw.csr_write(REG_PHC_SLEW_CYCLES, 32'(slew_cycles));
      tb_top.csr.write(REG_PHC_SLEW_NS, 32'(value), resp);
    end else begin
      tb_top.csr.write((kind == "step") ? REG_PHC_STEP_NS : REG_PHC_ADJ_PPB, 32'(value), resp);
    end
    a.write_cycle = tb_top.csr.write_cycle;
    a.response_cycle = tb_top.csr.b_cycle;
    if (resp !== AXI_RESP_OKAY) fail($sformatf("%s %0d returned %0d", kind, value, resp));
    if (kind == "step" || kind == "set") qbv_sched.step_idle(clock_model.now(a.write_cycle + AHEAD_CYCLES));
    // A first guess for the frames posted next; the receive timestamps settle it at the end
    repeat (8) @(posedge clk);
    qbv_adjust_window(a);
    a.ahead_cycle = a.latest;
    qbv_apply(a, a.ahead_cycle);
    if (kind == "step" || kind == "set") begin
      qbv_sched.step_list(clock_model.now(a.ahead_cycle - 1 + AHEAD_CYCLES),
                          clock_model.now(a.ahead_cycle + AHEAD_CYCLES));
    end
    qbv_adjustments.push_back(a);
    $display("%s: %s %0d written in cycle %0d, response in cycle %0d", name, kind, value,
             a.write_cycle, a.response_cycle);
    if (a.response_cycle - a.write_cycle > QBV_RESPONSE_MAX) begin
      fail($sformatf("%s %0d: write response %0d cycles after the write, the specification allows %0d",
                     kind, value, a.response_cycle - a.write_cycle, QBV_RESPONSE_MAX));
    end
  endtask

  // Choose for every adjustment the cycle that the receive timestamps show, replaying them in
  // order from the clock before the first, and check that it lies in the legal window
  function automatic void qbv_resolve_adjustments();
    for (int k = 0; k < qbv_adjustments.size(); k++) begin
      qbv_adjustment a;
      longint fits[$];
      longint stop_cycle;
      int evidence;
      a = qbv_adjustments[k];
      stop_cycle = (k + 1 < qbv_adjustments.size()) ? qbv_adjustments[k+1].write_cycle
                                                    : 64'h7FFF_FFFF_FFFF_FFFF;
      // Legal window from every frame on the wire, timed by the clock before the adjustment
      qbv_replay(k, -1);
      qbv_adjust_window(a);
      evidence = 0;
      for (longint x = a.earliest - 80; x <= a.latest + 80; x++) begin
        int misses;
        qbv_replay(k, x);
        misses = 0;
        evidence = 0;
        foreach (qbv_rx_sent[i]) begin
          tb_wire_frame w;
          w = qbv_rx_sent[i].sent;
          if (w.sfd_cycle < a.write_cycle || w.sfd_cycle >= stop_cycle) continue;
          evidence++;
          if (clock_model.sfd_time(w.sfd_cycle, w.sfd_lane, rate10) != qbv_rx_got[i].timestamp) misses++;
        end
        foreach (qbv_read_cycles[i]) begin
          if (qbv_read_cycles[i] < a.write_cycle || qbv_read_cycles[i] >= stop_cycle) continue;
          evidence++;
          if (clock_model.now(qbv_read_cycles[i]) != qbv_read_values[i]) misses++;
        end
        if (misses == 0) fits.push_back(x);
      end
      if (evidence == 0) begin
        fail($sformatf("%s %0d: no receive frame or time read shows when it reached the clock", a.kind, a.value));
      end else if (fits.size() == 0) begin
        fail($sformatf("%s %0d written in cycle %0d: no cycle from %0d to %0d fits the receive timestamps",
                       a.kind, a.value, a.write_cycle, a.earliest - 80, a.latest + 80));
      end else begin
        longint pick;
        pick = fits[0];
        foreach (fits[i]) if (fits[i] >= a.earliest && fits[i] <= a.latest) begin
          pick = fits[i];
          break;
        end
        a.ahead_first = pick;
        a.ahead_last = pick;
        a.fits_first = fits[0];
        a.fits_last = fits[$];
        foreach (fits[i]) if (fits[i] > a.ahead_last && fits[i] <= a.latest) a.ahead_last = fits[i];
        if (pick < a.earliest || pick > a.latest) begin
          fail($sformatf("%s %0d written in cycle %0d reached time ahead in cycle %0d (to %0d by the timestamps), the hold allows %0d to %0d",
                         a.kind, a.value, a.write_cycle, fits[0], fits[$], a.earliest, a.latest));
        end else begin
          $display("%s: %s %0d reached time ahead in cycle %0d, %0d cycles after the write (window %0d to %0d, timestamps allow %0d to %0d)",
                   name, a.kind, a.value, pick, pick - a.write_cycle, a.earliest, a.latest, fits[0], fits[$]);
        end
        a.ahead_cycle = pick;
      end
      if (a.response_cycle < a.ahead_cycle + AHEAD_CYCLES) begin
        fail($sformatf("%s %0d: write response in cycle %0d, before the change reached time now in cycle %0d",
                       a.kind, a.value, a.response_cycle, a.ahead_cycle + AHEAD_CYCLES));
      end
    end
    qbv_replay(qbv_adjustments.size(), 0);
  endfunction

  // Clock model with adjustments before index k at their cycles, and adjustment k at cycle x
  // unless x is negative
  function automatic void qbv_replay(int k, longint x);
    clock_model.segments = qbv_clock_segments;
    clock_model.slews = qbv_clock_slews;
    for (int i = 0; i < k; i++) qbv_apply(qbv_adjustments[i], qbv_adjustments[i].ahead_cycle);
    if (k < qbv_adjustments.size() && x >= 0) qbv_apply(qbv_adjustments[k], x);
  endfunction

  // No frame is released from the request of a step or set until 11 cycles after it reached
  // time ahead: no decision in cycles w + 5 to s + 10
  function automatic void qbv_check_stops();
    foreach (qbv_adjustments[k]) begin
      qbv_adjustment a;
      a = qbv_adjustments[k];
      if (a.kind == "rate") continue;
      foreach (tb_top.pcs_tx.frames[i]) begin
        longint released;
        released = tb_top.pcs_tx.frames[i].sfd_cycle - longint'(TX_LATENCY);
        if (released - 1 >= a.write_cycle + ADJUST_REQUEST && released - 1 < a.ahead_first + ADJUST_RESUME) begin
          fail($sformatf("%s %0d: a frame was released in cycle %0d, while decisions stop from cycle %0d to %0d (the step reached time ahead in cycle %0d by the hold rule, %0d to %0d by the timestamps)",
                         a.kind, a.value, released, a.write_cycle + ADJUST_REQUEST,
                         a.ahead_first + ADJUST_RESUME - 1, a.ahead_first, a.fits_first, a.fits_last));
        end
      end
    end
  endfunction

  // Recompute every SFD time from its cycle and lane, after the clock model has changed
  function automatic void qbv_retime();
    foreach (tb_top.pcs_tx.frames[i]) begin
      tb_wire_frame w;
      w = tb_top.pcs_tx.frames[i];
      w.sfd_time = clock_model.sfd_time(w.sfd_cycle, w.sfd_lane, rate10);
    end
    foreach (qbv_rx_sent[i]) begin
      tb_wire_frame w;
      w = qbv_rx_sent[i].sent;
      w.sfd_time = clock_model.sfd_time(w.sfd_cycle, w.sfd_lane, rate10);
    end
  endfunction

  // Receive frames of a minimum length back to back, to show time now every few cycles
  function automatic void qbv_rx_load(int count);
    for (int i = 0; i < count; i++) void'(rx_send_plain(60 + int'($urandom_range(40)), -1, 0, 1, 0));
  endfunction

  // Read the record of every receive frame sent to ring 0
  task automatic qbv_rx_collect();
    while (tb_top.pcs_rx.busy()) @(posedge clk);
    while (rx_expected[0].size() > 0) begin
      rx_stim_frame f;
      tb_rx_result got;
      bit found;
      f = rx_expected[0].pop_front();
      tb_top.sw.rx_expect(0, got, found, 3000);
      if (!found) begin
        fail($sformatf("no receive record for the frame with SFD in cycle %0d", f.sent.sfd_cycle));
        rx_expected[0].delete();
        break;
      end
      qbv_rx_sent.push_back(f);
      qbv_rx_got.push_back(got);
    end
    $display("%s: %0d receive records read", name, qbv_rx_got.size());
  endtask

  // Read time now and keep it to show when an adjustment reached the clock
  task automatic qbv_read_time();
    mtime_t value;
    longint first;
    longint last;
    tb_top.sw.phc_read(value, first, last);
    qbv_read_cycles.push_back(first + 1);
    qbv_read_values.push_back(value);
  endtask

  // Resolve the adjustments from the receive timestamps, then check those frames
  task automatic qbv_check_clock();
    qbv_rx_collect();
    qbv_resolve_adjustments();
    qbv_retime();
    foreach (qbv_rx_sent[i]) rx_compare(qbv_rx_sent[i], qbv_rx_got[i]);
    foreach (qbv_read_cycles[i]) begin
      if (clock_model.now(qbv_read_cycles[i]) != qbv_read_values[i]) begin
        fail($sformatf("time read in cycle %0d returned %s, model %s", qbv_read_cycles[i],
                       mtime_str(qbv_read_values[i]), mtime_str(clock_model.now(qbv_read_cycles[i]))));
      end
    end
    qbv_check_stops();
  endtask

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------
  // Launch position of a launch time. A backward step or a set repeats time, and a frame
  // decided before the step's request leaves at the first occurrence of its launch time. A frame
  // posted after the step's write can only leave at the last occurrence.
  function automatic void qbv_position(mtime_t launch, longint posted, output longint sfd_cycle,
                                       output int lane, output bit first);
    launch_position(clock_model, launch, rate10, tb_top.pcs_tx.phase0, sfd_cycle, lane);
    first = 0;
    foreach (qbv_adjustments[k]) begin
      qbv_adjustment a;
      longint early_cycle;
      int early_lane;
      a = qbv_adjustments[k];
      if (a.kind == "rate" || sfd_cycle - longint'(AHEAD_CYCLES) < a.ahead_cycle) continue;
      if (posted >= a.write_cycle) continue;
      qbv_replay(k, -1);
      launch_position(clock_model, launch, rate10, tb_top.pcs_tx.phase0, early_cycle, early_lane);
      qbv_replay(qbv_adjustments.size(), 0);
      if (early_cycle - longint'(TX_LATENCY) <= a.write_cycle + ADJUST_REQUEST) begin
        sfd_cycle = early_cycle;
        lane = early_lane;
        first = 1;
      end
    end
  endfunction

  // A frame sent at the first occurrence of a repeated launch time is checked here, and left
  // out of the common check, which places it at the last occurrence
  function automatic void qbv_check_repeated_launches();
    tb_wire_frame by_time[string];
    foreach (tb_top.pcs_tx.frames[i]) begin
      by_time[$sformatf("%h", tb_top.pcs_tx.frames[i].sfd_time)] = tb_top.pcs_tx.frames[i];
    end
    foreach (qbv_frames[i]) begin
      tb_tx_post p;
      longint sfd_cycle;
      int lane;
      bit first;
      string key;
      p = qbv_frames[i].post;
      if (!p.done || !p.launch || p.status != TX_ST_OK) continue;
      qbv_position(p.launch_time, p.post_cycle, sfd_cycle, lane, first);
      if (!first) continue;
      key = $sformatf("%h", p.cpl_time);
      if (by_time.exists(key) && (by_time[key].sfd_cycle != sfd_cycle || by_time[key].sfd_lane != lane)) begin
        fail($sformatf("cookie %0d: launch %s before a backward step, SFD in cycle %0d lane %0d, model cycle %0d lane %0d",
                       p.cookie, mtime_str(p.launch_time), by_time[key].sfd_cycle, by_time[key].sfd_lane,
                       sfd_cycle, lane));
      end
      p.launch = 0;
    end
  endfunction

  function automatic string status_name(int status);
    tx_status_e s;
    s = tx_status_e'(status);
    return s.name();
  endfunction

  // LATE for a launch position released in a cycle: 2 when a step or set stops decisions
  // then (decision in w + 5 to s + 10), 1 where it may (s not pinned down to one cycle, a Qbv
  // class while the list settles, or errors queued ahead of the frame in its class, which
  // retire one every 8 cycles once decisions resume), 0 otherwise
  function automatic int qbv_late_by_hold(longint released, bit gated, int errors_ahead);
    int verdict;
    longint decision;
    decision = released - 1;
    verdict = 0;
    foreach (qbv_adjustments[k]) begin
      qbv_adjustment a;
      longint tail;
      a = qbv_adjustments[k];
      if (a.kind == "rate") continue;
      // A slew needs no re-derivation of the list, so nothing settles after it
      tail = ((gated && a.kind != "slew") ? QBV_SETTLE_MAX : 0) + longint'(errors_ahead * ERROR_RETIRE_CYCLES);
      if (decision >= a.write_cycle + ADJUST_REQUEST && decision < a.ahead_first + ADJUST_RESUME) return 2;
      if (decision >= a.ahead_first + ADJUST_RESUME && decision < a.ahead_last + ADJUST_RESUME + tail) verdict = 1;
    end
    return verdict;
  endfunction

  // Held adjustments for messages: write cycle and the cycles it reached time ahead
  function automatic string qbv_adjust_text();
    string text;
    text = "";
    foreach (qbv_adjustments[k]) begin
      if (qbv_adjustments[k].kind == "rate") continue;
      text = {text, $sformatf("; %s written in %0d, time ahead in %0d to %0d", qbv_adjustments[k].kind,
                              qbv_adjustments[k].write_cycle, qbv_adjustments[k].ahead_first,
                              qbv_adjustments[k].ahead_last)};
    end
    return text;
  endfunction

  // Frames of the same class queued ahead of frame i that completed with an error and whose
  // launch time lies within 2 us before its own
  function automatic int qbv_errors_ahead(int index);
    int n;
    n = 0;
    for (int i = 0; i < index; i++) begin
      tb_tx_post p;
      p = qbv_frames[i].post;
      if (p.cls != qbv_frames[index].post.cls || !p.done || p.status == TX_ST_OK || !p.launch) continue;
      if (p.launch_time + 96'(64'd2_000 << 32) >= qbv_frames[index].post.launch_time) n++;
    end
    return n;
  endfunction

  // Decision of every frame against the model
  function automatic void qbv_check_decisions();
    foreach (qbv_frames[i]) begin
      qbv_frame f;
      tb_tx_post p;
      int status;
      int other;
      bit loose;
      int late;
      string why;
      f = qbv_frames[i];
      p = f.post;
      if (!p.done) continue;
      why = "";
      loose = 0;
      late = 0;

      if (p.launch && f.launch_mode == 1) begin
        longint sfd_cycle;
        int lane;
        bit first;
        mtime_t sfd;
        mtime_t start;
        longint report_cycle;
        qbv_position(p.launch_time, p.post_cycle, sfd_cycle, lane, first);
        report_cycle = sfd_cycle - longint'(TX_LATENCY) - QBV_REPORT_AGE;
        sfd = position_sfd(clock_model, sfd_cycle, lane, rate10);
        start = position_start(clock_model, sfd_cycle, lane, rate10, tb_top.pcs_tx.phase0);
        late = qbv_late_by_hold(sfd_cycle - longint'(TX_LATENCY), f.gated == 1, qbv_errors_ahead(i));
        if (f.gated == 1) begin
          bit loose_late;
          string why_late;
          qbv_sched.use_late = 0;
          status = int'(qbv_sched.decide(p.cls, start, sfd, position_ahead(clock_model, sfd_cycle, lane),
                                         report_cycle, f.wire_length, rate10, 0, loose, why));
          qbv_sched.use_late = 1;
          other = int'(qbv_sched.decide(p.cls, start, sfd, position_ahead(clock_model, sfd_cycle, lane),
                                        report_cycle, f.wire_length, rate10, 0, loose_late, why_late));
          qbv_sched.use_late = 0;
          loose |= loose_late;

          // After a step or a set, a window open across the cycle start at which the engine
          // ends its catch-up opens at that cycle start, so GATE is also valid for a /S/ shortly
          // after the change
          foreach (qbv_adjustments[k]) begin
            mtime_t stepped_to;
            if (qbv_adjustments[k].kind == "rate" || qbv_adjustments[k].kind == "slew") continue;
            stepped_to = clock_model.now(qbv_adjustments[k].ahead_cycle);
            if (start >= stepped_to && start < ns_after(stepped_to, GCL_RESTART_REACH_NS)) loose = 1;
          end
        end else begin
          status = TX_ST_OK;
          other = status;
          why = "class not gated";
        end
        // A frame is judged too long from the cycle it reaches the head of its queue, so a
        // window reported while it waited can also make it TOO_LONG
        if (f.gated == 1 && status != TX_ST_TOO_LONG
            && qbv_too_long_while_waiting(f, clock_model.now(sfd_cycle))) begin
          other = TX_ST_TOO_LONG;
        end
        if (late == 2 && status != TX_ST_TOO_LONG) begin
          status = TX_ST_LATE;
          other = status;
          why = "decisions stopped for an adjustment";
        end
        why = {why, $sformatf(", position released in cycle %0d%s", sfd_cycle - longint'(TX_LATENCY),
                              qbv_adjust_text())};
      end else if (f.gated == 1) begin
        bit can_fit;
        bit can_refuse;
        qbv_best_effort_outcomes(f, can_fit, can_refuse, why);
        status = (can_refuse && !can_fit) ? TX_ST_TOO_LONG : TX_ST_OK;
        other = (can_fit && can_refuse) ? TX_ST_TOO_LONG : status;
      end else begin
        status = TX_ST_OK;
        other = status;
      end

      // A directed expectation must agree with the model, or the test itself is wrong
      if (f.expect_status >= 0 && f.expect_status != status && f.expect_status != other) begin
        fail($sformatf("%s: the test expects %s and the model says %s (%s)", f.label,
                       status_name(f.expect_status), status_name(status), why));
      end
      if (f.gated == -1 || f.launch_mode == -1) continue;
      qbv_decisions_checked++;
      if (p.status == status || p.status == other) continue;
      if ((loose && p.status == TX_ST_GATE && status == TX_ST_OK) || (late == 1 && p.status == TX_ST_LATE)) begin
        qbv_loose_cases++;
        continue;
      end
      fail($sformatf("%scookie %0d class %0d (%0d wire bytes%s) completed %s, model %s: %s",
                     f.label == "" ? "" : {f.label, ": "}, p.cookie, p.cls, f.wire_length,
                     p.launch ? {", launch ", mtime_str(p.launch_time)} : "", status_name(p.status),
                     status_name(status), why));
    end
  endfunction

  // The window reported between the posting of a frame and a time makes it too long
  function automatic bit qbv_too_long_while_waiting(qbv_frame f, mtime_t decided_at);
    bit can_refuse;
    bit can_fit;
    qbv_sched.too_long_between(f.post.cls, clock_model.now(f.post.post_cycle + AHEAD_CYCLES),
                               decided_at, f.wire_length, rate10, can_refuse, can_fit);
    return can_refuse;
  endfunction

  // Every launch-time frame sent leaves within the launch bound: a quarter increment at
  // 25 Gb/s, and at 10 Gb/s half the largest distance between positions, the lane-0 position
  // of a word and the lane-4 position of the word three cycles later
  function automatic void qbv_check_launch_bound();
    foreach (qbv_frames[i]) begin
      tb_tx_post p;
      longint distance;
      longint bound;
      longint incr;
      p = qbv_frames[i].post;
      if (!p.done || !p.launch || p.status != TX_ST_OK || qbv_frames[i].launch_mode != 1) continue;
      distance = mtime_diff(p.cpl_time, p.launch_time);
      if (distance < 0) distance = -distance;
      incr = longint'(clock_model.incr_at(clock_model.cycle_before(p.cpl_time)));
      bound = rate10 ? (3 * incr - 4 * longint'(byte_time(incr_t'(incr), 1'b1)) + 1) / 2 : incr - 6 * (incr / 8);
      bound += launch_slew_allowance(clock_model.cycle_before(p.cpl_time));
      if (distance > qbv_worst_launch) qbv_worst_launch = distance;
      if (distance > bound) begin
        fail($sformatf("cookie %0d: SFD %.5f ns from its launch time, bound %.5f ns", p.cookie,
                       units_to_ns(distance), units_to_ns(bound)));
      end
    end
  endfunction

  // Outcomes a frame without launch time can have under the windows reported since it was
  // posted, up to its SFD when it was sent, and up to the end of the run otherwise
  function automatic void qbv_best_effort_outcomes(qbv_frame f, output bit can_fit,
                                                   output bit can_refuse, output string why);
    mtime_t posted;
    mtime_t done;
    posted = clock_model.now(f.post.post_cycle + AHEAD_CYCLES);
    done = (f.post.status == TX_ST_OK) ? f.post.cpl_time : clock_model.now(tb_top.cycle + AHEAD_CYCLES);
    if (done < posted) done = posted;
    qbv_sched.too_long_between(f.post.cls, posted, done, f.wire_length, rate10, can_refuse, can_fit);
    why = $sformatf("posted at %s, span %.3f ns, the windows reported up to %s %s", mtime_str(posted),
                    units_to_ns(wire_units(f.wire_length, rate10)), mtime_str(done),
                    can_refuse ? (can_fit ? "allow both" : "make it too long") : "let it through");
  endfunction

  // Every byte of a gated frame, from its /S/ to the end of its gap, lies in one window of its
  // class. The /S/ wire time is checked against the opening, the end of the gap against the
  // close.
  function automatic void qbv_check_wire();
    tb_wire_frame by_time[string];
    foreach (tb_top.pcs_tx.frames[i]) begin
      by_time[$sformatf("%h", tb_top.pcs_tx.frames[i].sfd_time)] = tb_top.pcs_tx.frames[i];
    end
    foreach (qbv_frames[i]) begin
      qbv_frame f;
      tb_wire_frame w;
      mtime_t start;
      mtime_t first;
      mtime_t last;
      mtime_t close;
      mtime_t open;
      string key;
      bit in_window;
      f = qbv_frames[i];
      if (!f.post.done || f.post.status != TX_ST_OK || f.gated != 1) continue;
      key = $sformatf("%h", f.post.cpl_time);
      if (!by_time.exists(key)) continue;
      w = by_time[key];
      start = clock_model.now(w.start_cycle)
            + 96'(w.start_lane) * 96'(byte_time(clock_model.incr_at(w.start_cycle), rate10));
      first = {start[95:32], 32'h0};
      last = clock_model.now(w.end_cycle)
           + 96'(w.end_lane + GAP_BYTES) * 96'(byte_time(clock_model.incr_at(w.end_cycle), rate10));
      qbv_bytes_checked += w.data.size() + PREAMBLE_BYTES + GAP_BYTES;
      qbv_starts_checked++;
      in_window = 0;
      for (int v = 0; v < 2 && !in_window; v++) begin
        qbv_sched.use_late = v[0];
        if (qbv_sched.window_close(f.post.cls, first, last + 1) > last) in_window = 1;
      end
      qbv_sched.use_late = 0;
      close = qbv_sched.window_close(f.post.cls, first, last + 1);
      if (!in_window && close == first) begin
        fail($sformatf("cookie %0d class %0d: /S/ at %s (cycle %0d lane %0d) while its gate is closed, next opening %s",
                       f.post.cookie, f.post.cls, mtime_str(start), w.start_cycle, w.start_lane,
                       mtime_str(qbv_sched.open_from(f.post.cls, first, ns_after(first, 1_000_000)))));
        continue;
      end
      if (!in_window) begin
        fail($sformatf("cookie %0d class %0d: the gap ends at %s, %.3f ns after the gate closed at %s (/S/ at %s, %0d bytes)",
                       f.post.cookie, f.post.cls, mtime_str(last), units_to_ns(mtime_diff(last, close)),
                       mtime_str(close), mtime_str(start), w.data.size()));
        continue;
      end

      // Nearest /S/ after an opening, for the report
      open = qbv_sched.open_from(f.post.cls, ns_after(first, -20), first + 1);
      if (open > ns_after(first, -20) && open <= first) begin
        real after_open;
        after_open = units_to_ns(mtime_diff(start, open));
        if (qbv_nearest_after_open < 0.0 || after_open < qbv_nearest_after_open) qbv_nearest_after_open = after_open;
      end
    end
  endfunction

  // Within a class, completions and wire order follow ring order
  function automatic void qbv_check_order();
    tb_wire_frame by_time[string];
    foreach (tb_top.pcs_tx.frames[i]) begin
      by_time[$sformatf("%h", tb_top.pcs_tx.frames[i].sfd_time)] = tb_top.pcs_tx.frames[i];
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int last_serial;
      longint last_sfd;
      int last_cookie;
      last_serial = -1;
      last_sfd = -1;
      last_cookie = -1;
      foreach (qbv_frames[i]) begin
        tb_tx_post p;
        p = qbv_frames[i].post;
        if (p.cls != c || !p.done) continue;
        if (p.cpl_serial <= last_serial) begin
          fail($sformatf("class %0d: cookie %0d completed as record %0d, before cookie %0d (record %0d) posted ahead of it",
                         c, p.cookie, p.cpl_serial, last_cookie, last_serial));
        end
        last_serial = p.cpl_serial;
        last_cookie = p.cookie;
        if (p.status == TX_ST_OK && by_time.exists($sformatf("%h", p.cpl_time))) begin
          longint sfd_cycle;
          sfd_cycle = by_time[$sformatf("%h", p.cpl_time)].sfd_cycle;
          if (sfd_cycle <= last_sfd) begin
            fail($sformatf("class %0d: cookie %0d left in cycle %0d, not after the frame posted before it",
                           c, p.cookie, sfd_cycle));
          end
          last_sfd = sfd_cycle;
        end
      end
    end
  endfunction

  // Wait for every completion and every frame, then run all checks of this group
  task automatic qbv_check_all();
    int ok;
    mtime_t last_launch;
    last_launch = '0;
    foreach (qbv_frames[i]) begin
      if (qbv_frames[i].post.launch && qbv_frames[i].post.launch_time > last_launch) last_launch = qbv_frames[i].post.launch_time;
    end
    $display("%s: waiting for the last launch time %s", name, mtime_str(last_launch));
    qbv_wait_until(ns_after(last_launch, 3_000));

    // A frame without launch time can wait up to a whole cycle for a window that fits it
    begin
      ul_gate_list l;
      mtime_t horizon;
      l = qbv_sched.oper_at(clock_model.now(tb_top.cycle + AHEAD_CYCLES));
      horizon = ns_after(qbv_now(), 20_000 + ((l == null) ? 0 : longint'(l.cycle_ns)));
      while (qbv_now() < horizon) begin
        int open;
        open = 0;
        foreach (qbv_frames[i]) if (!qbv_frames[i].post.done) open++;
        if (open == 0) break;
        tb_top.sw.tx_poll();
        repeat (100) @(posedge clk);
      end
    end
    tb_top.sw.tx_wait_all();
    ok = 0;
    foreach (tb_top.sw.posts[i]) begin
      if (tb_top.sw.posts[i].done && !tb_top.sw.posts[i].checked && tb_top.sw.posts[i].status == TX_ST_OK) ok++;
    end
    for (int i = 0; i < 20000 && tb_top.pcs_tx.frames.size() < ok; i++) @(posedge clk);
    repeat (200) @(posedge clk);
    if (qbv_adjustments.size() > 0) qbv_check_clock();
    qbv_retime();
    qbv_check_decisions();
    qbv_check_wire();
    qbv_check_order();
    qbv_check_launch_bound();
    qbv_check_repeated_launches();
    tx_check_all(1'b0);
    qbv_report();
  endtask

  function automatic void qbv_report();
    int counts[8];
    foreach (qbv_frames[i]) if (qbv_frames[i].post.done) counts[qbv_frames[i].post.status % 8]++;
    $display("%s: %0d frames: %0d OK, %0d LATE, %0d GATE, %0d TOO_LONG; %0d decisions checked, %0d where the rules allow either outcome, %0d gated frames and %0d wire bytes checked against the windows from /S/ to the end of the gap, worst SFD distance from launch %.5f ns, nearest /S/ after an opening %s",
             name, qbv_frames.size(), counts[TX_ST_OK], counts[TX_ST_LATE], counts[TX_ST_GATE],
             counts[TX_ST_TOO_LONG], qbv_decisions_checked, qbv_loose_cases, qbv_starts_checked,
             qbv_bytes_checked, units_to_ns(qbv_worst_launch),
             (qbv_nearest_after_open < 0.0) ? "none within 20 ns" : $sformatf("%.5f ns", qbv_nearest_after_open));
  endfunction

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  // A gate list on one class, frames of several lengths throughout its windows
  task automatic test_qbv_gate();
    mtime_t change;
    ul_gate_list l;
    set_memory_random(0);
    qbv_start();
    qbv_ring(5, 1'b0, 1'b1);
    l = qbv_list(round_us(ns_after(qbv_now(), 30_000)), 20_000, '{8'h21, 8'h01, 8'h20, 8'h01},
                 '{8000, 4000, 6000, 2000});
    qbv_install(l, change);
    for (int i = 0; i < 40; i++) begin
      qbv_frame f;
      qbv_send((i % 3 == 0) ? 0 : 5, 1'b0, '0, (i % 4 == 0) ? 60 : 60 + int'($urandom_range(1440)),
               1'b0, 0, f);
    end
    qbv_check_all();
    qbv_check_oper("after the frames");
  endtask

  // Review case R1: a long entry keeps its gate open for a launch deep inside it
  task automatic test_gate_long_entry();
    mtime_t change;
    mtime_t cycle0;
    mtime_t b;
    ul_gate_list l;
    qbv_frame f;
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);
    qbv_ring(5, 1'b0, 1'b1);

    // Class 6 open 200 us, closed 40 us, open 10 us and on into the next cycle
    l = qbv_list(round_us(ns_after(qbv_now(), 20_000)), 250_000, '{8'h60, 8'h00, 8'h40},
                 '{200_000, 40_000, 10_000});
    qbv_install(l, change);
    cycle0 = change;
    b = 96'(byte_time(INCR_NOMINAL, rate10));
    $display("%s: cycle starts at %s", name, mtime_str(cycle0));

    // Launch 125 us into the entry
    qbv_send(6, 1'b1, ns_after(cycle0, 125_000), 1500, 1'b0, 0, f, TX_ST_OK, "125 us into the entry");

    // Best-effort frames of class 5 inside and across the window
    for (int i = 0; i < 12; i++) begin
      qbv_frame g;
      qbv_send(5, 1'b0, '0, 200 + 100 * i, 1'b0, 0, g);
    end

    // A frame ending 10 ns before the close
    qbv_send(6, 1'b1, launch_for_start(ns_after(cycle0, 200_000) - span_of(1500)
                                       - 96'(64'd10 << 32)), 1500, 1'b0, 0, f, TX_ST_OK,
             "ends 10 ns before the close");

    // Launch in the closed entry
    qbv_send(6, 1'b1, ns_after(cycle0, 220_000), 200, 1'b0, 0, f, TX_ST_GATE, "closed entry");

    // Across the cycle end, open on both sides
    qbv_send(6, 1'b1, ns_after(cycle0, 250_000 - 300), 1996, 1'b0, 0, f, TX_ST_OK,
             "across the cycle end");
    qbv_send(6, 1'b1, ns_after(cycle0, 250_000 + 125_000), 1000, 1'b0, 0, f, TX_ST_OK,
             "125 us into the second cycle");

    // A frame ending 10 ns after the close of the second cycle
    qbv_send(6, 1'b1, launch_for_start(ns_after(cycle0, 450_000) - span_of(1500)
                                       + 96'(64'd10 << 32)), 1500, 1'b0, 0, f, TX_ST_GATE,
             "ends 10 ns after the close");
    tb_top.max_cycles = 2_000_000;
    qbv_check_all();
    qbv_check_oper("second cycle");
  endtask

  // Review case S2: a commit with a past base time keeps the running gates while the first
  // boundary is found, so a class 6 frame due 100 ns later leaves on time
  task automatic test_gcl_past_base();
    mtime_t change;
    mtime_t due;
    mtime_t commit_at;
    ul_gate_list first;
    ul_gate_list second;
    qbv_frame f;
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);

    // Class 6 always open under the first list
    first = qbv_list(round_us(ns_after(qbv_now(), 15_000)), 10_000, '{8'h40}, '{10_000});
    qbv_install(first, change);
    qbv_wait_change(change);
    qbv_check_oper("first list running");

    // Second list on a grid from 17 ns after zero, class 6 open for the first 5 us of each
    // cycle. The commit goes in where the change is 1 to 3 us past the reference time.
    second = qbv_list(mtime_of_ns(17), 7_777, '{8'h40, 8'h00}, '{5_000, 2_777});
    qbv_load(second);
    commit_at = ns_after(qbv_now(), 20_000);
    forever begin
      mtime_t reference;
      mtime_t boundary;
      reference = ns_after(commit_at, AHEAD_CYCLES * 3 + GCL_REFERENCE_NS);
      boundary = ul_gate_schedule::first_boundary(second, reference);
      if (mtime_diff(boundary, reference) > (longint'(1_000) <<< 32)
          && mtime_diff(boundary, reference) < (longint'(3_000) <<< 32)) break;
      commit_at = ns_after(commit_at, 500);
    end
    due = ns_after(commit_at, 100);
    qbv_send(6, 1'b1, due, 300, 1'b0, 0, f, TX_ST_OK, "due 100 ns after the commit");

    // Commit so that its data handshake is 100 ns before the launch time
    qbv_wait_until(ns_after(commit_at, -8));
    qbv_commit(second, change);
    $display("%s: commit handshake %.2f ns before the launch time", name,
             units_to_ns(mtime_diff(due, clock_model.now(tb_top.csr.write_cycle))));

    // After the change, frames in the open and closed parts of the second list
    qbv_send(6, 1'b1, ns_after(change, 7_777 + 1_000), 300, 1'b0, 0, f, TX_ST_OK, "second list open");
    qbv_send(6, 1'b1, ns_after(change, 7_777 + 6_000), 300, 1'b0, 0, f, TX_ST_GATE, "second list closed");
    qbv_send(6, 1'b1, launch_for_start(ns_after(change, 2 * 7_777 + 5_000) - span_of(1000) - 96'(64'd4 << 32)),
             1000, 1'b0, 0, f, TX_ST_OK, "ends 4 ns before the close of the second list");
    qbv_send(6, 1'b1, launch_for_start(ns_after(change, 3 * 7_777 + 5_000) - span_of(1000) + 96'(64'd4 << 32)),
             1000, 1'b0, 0, f, TX_ST_GATE, "ends 4 ns after the close of the second list");
    qbv_check_all();
    qbv_check_oper("second list running");
  endtask

  // Review case S3: a step written under a long frame waits until it ends. A rate change under
  // the next frame is not held, and its bytes still stay inside the window.
  task automatic test_step_under_frame();
    mtime_t change;
    ul_gate_list l;
    longint cycle_ns;
    int frame_len;
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    cycle_ns = 20_000;
    frame_len = 1996;

    // Class 6 open for the first half of each cycle
    l = qbv_list(round_us(ns_after(qbv_now(), 15_000)), cycle_ns, '{8'h40, 8'h00},
                 '{10_000, 10_000});
    qbv_install(l, change);

    // Step under the frame of one cycle, rate change under the frame of the next
    for (int round = 0; round < 2; round++) begin
      mtime_t close;
      mtime_t start;
      qbv_frame f;
      close = ns_after(change, (2 * round + 1) * cycle_ns + 10_000);
      start = close - 96'(longint'(wire_bytes(frame_len, 0, 0)) * longint'(byte_time(clock_model.incr_at(tb_top.cycle), rate10)))
            - 96'(64'd5 << 32);
      qbv_send(6, 1'b1, launch_for_start(start), frame_len, 1'b0, 0, f, TX_ST_OK,
               (round == 0) ? "frame under the step" : "frame under the rate change");
      qbv_wait_until(ns_after(close, -2_000));
      qbv_rx_load(rate10 ? 60 : 140);
      qbv_wait_until(ns_after(close, -300));
      $display("%s: %s 300 ns before the close at %s, the frame ends 5 ns before it", name,
               (round == 0) ? "step of 40 ns" : "rate of +1000 ppm", mtime_str(close));
      if (round == 0) qbv_adjust("step", 40);
      else qbv_adjust("rate", 1_000_000);
      qbv_read_time();
      qbv_send(6, 1'b1, ns_after(close, cycle_ns - 2_000), 500, 1'b0, 0, f, TX_ST_OK,
               "launch in the next open window");
    end
    qbv_check_all();
    check_time_read();
  endtask

  // Review case R10: a write to any admin register while a change is pending cancels it
  task automatic test_gcl_admin_cancel();
    mtime_t change;
    ul_gate_list running;
    ul_gate_list next;
    logic [15:0] addrs[$];
    logic [31:0] status;
    logic [31:0] cause;
    qbv_frame f;
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);
    tb_top.sw.csr_write(REG_IRQ_SYS_MASK, 32'h2);

    running = qbv_list(round_us(ns_after(qbv_now(), 10_000)), 5_000, '{8'h40}, '{5_000});
    qbv_install(running, change);
    qbv_wait_change(change);

    // A write while nothing is pending does not set CANCELLED
    tb_top.sw.csr_write(REG_GCL_ADMIN_GATES, 8'h00);
    tb_top.sw.csr_read(REG_GCL_STATUS, status);
    if (status[GCL_STATUS_CANCELLED]) fail($sformatf("GCL_STATUS %08h after an admin write with nothing pending", status));

    addrs = '{REG_GCL_ADMIN_BASE_NS, REG_GCL_ADMIN_BASE_SEC_L, REG_GCL_ADMIN_BASE_SEC_H,
              REG_GCL_ADMIN_CYCLE_NS, REG_GCL_ADMIN_EXT_NS, REG_GCL_ADMIN_LEN,
              REG_GCL_ADMIN_GATES, REG_GCL_ADMIN_LIST, REG_GCL_ADMIN_LIST + 16'h4,
              REG_GCL_ADMIN_LIST + 16'(8 * 127 + 4)};
    foreach (addrs[i]) begin
      logic [31:0] value;
      mtime_t cancelled_change;
      next = qbv_list(round_us(ns_after(qbv_now(), 40_000)), 5_000, '{8'h00}, '{5_000});
      qbv_install(next, cancelled_change);
      tb_top.sw.csr_read(REG_GCL_STATUS, status);
      if (!status[GCL_STATUS_PENDING]) fail($sformatf("GCL_STATUS %08h right after the commit, PENDING not set", status));

      // Write back the value the register holds, which still cancels
      tb_top.sw.csr_read(addrs[i], value);
      tb_top.sw.csr_write(addrs[i], value);
      void'(qbv_sched.cancel(clock_model.now(tb_top.csr.write_cycle + QBV_CANCEL_DELAY + AHEAD_CYCLES),
                             tb_top.csr.write_cycle));
      tb_top.sw.csr_read(REG_GCL_STATUS, status);
      tb_top.sw.csr_read(REG_IRQ_SYS_CAUSE, cause);
      if (status[GCL_STATUS_PENDING] || !status[GCL_STATUS_CANCELLED]) begin
        fail($sformatf("admin write to %04h while a change is pending: GCL_STATUS %08h, expected CANCELLED and not PENDING",
                       addrs[i], status));
      end
      if (!cause[IRQ_SYS_GCL_CANCEL] || irq_sys_level() !== 1'b1) begin
        fail($sformatf("admin write to %04h: IRQ_SYS_CAUSE %08h, irq_sys %b", addrs[i], cause,
                       irq_sys_level()));
      end
      tb_top.sw.csr_write(REG_GCL_STATUS, 32'(1 << GCL_STATUS_CANCELLED));
      tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, 32'(1 << IRQ_SYS_GCL_CANCEL));
      tb_top.sw.csr_read(REG_GCL_STATUS, status);
      if (status[GCL_STATUS_CANCELLED]) fail($sformatf("GCL_STATUS %08h, CANCELLED did not clear", status));

      // The running list keeps running past the cancelled change time
      qbv_send(6, 1'b1, ns_after(cancelled_change, 2_000), 400, 1'b0, 0, f, TX_ST_OK,
               $sformatf("after the change cancelled by %04h", addrs[i]));
      qbv_wait_until(ns_after(cancelled_change, 3_000));
      qbv_check_oper($sformatf("after the change cancelled by %04h", addrs[i]));
    end

    // An admin write once time ahead has reached the change time cancels nothing
    begin
      logic [31:0] status;
      logic [31:0] value;
      next = qbv_list(round_us(ns_after(qbv_now(), 20_000)), 5_000, '{8'h40, 8'h00}, '{2_500, 2_500});
      qbv_install(next, change);
      qbv_wait_until(ns_after(change, 20 - longint'(AHEAD_CYCLES) * 2));
      tb_top.sw.csr_read(REG_GCL_ADMIN_GATES, value);
      tb_top.sw.csr_write(REG_GCL_ADMIN_GATES, value);
      $display("%s: admin write with time ahead %.1f ns past the change time", name,
               units_to_ns(mtime_diff(clock_model.now(tb_top.csr.write_cycle + AHEAD_CYCLES), change)));
      tb_top.sw.csr_read(REG_GCL_STATUS, status);
      if (status[GCL_STATUS_CANCELLED]) fail($sformatf("GCL_STATUS %08h, an admin write after the change time cancelled it", status));
      qbv_send(6, 1'b1, ns_after(change, 5_000 + 3_000), 400, 1'b0, 0, f, TX_ST_GATE, "list changed despite the late admin write");
      qbv_wait_until(ns_after(change, 2_000));
      qbv_check_oper("after an admin write past the change time");
    end

    // Commits with bad parameters are refused and change nothing
    qbv_check_refused();

    // A new commit takes effect
    next = qbv_list(round_us(ns_after(qbv_now(), 20_000)), 5_000, '{8'h00, 8'h40}, '{2_500, 2_500});
    qbv_install(next, change);
    qbv_send(6, 1'b1, ns_after(change, 5_000 + 500), 400, 1'b0, 0, f, TX_ST_GATE, "new list closed");
    qbv_send(6, 1'b1, ns_after(change, 5_000 + 3_000), 400, 1'b0, 0, f, TX_ST_OK, "new list open");
    qbv_check_all();
    qbv_check_oper("new list running");
  endtask

  // Each bad admin value makes GCL_COMMIT return SLVERR, set ERROR and IRQ_SYS_CAUSE[2], and
  // leave the list in force
  task automatic qbv_check_refused();
    logic [15:0] addrs[5] = '{REG_GCL_ADMIN_LEN, REG_GCL_ADMIN_LEN, REG_GCL_ADMIN_CYCLE_NS,
                              REG_GCL_ADMIN_CYCLE_NS, REG_GCL_ADMIN_BASE_NS};
    logic [31:0] values[5] = '{0, 129, 0, 1_000_000_001, 1_000_000_000};
    ul_gate_list good;
    mtime_t change;
    good = qbv_list(round_us(ns_after(qbv_now(), 10_000)), 5_000, '{8'h40}, '{5_000});
    qbv_load(good);
    foreach (addrs[i]) begin
      logic [31:0] status;
      logic [31:0] cause;
      logic [31:0] old_value;
      tb_top.sw.csr_read(addrs[i], old_value);
      tb_top.sw.csr_write(addrs[i], values[i]);
      tb_top.sw.csr_write(REG_GCL_COMMIT, 1, AXI_RESP_SLVERR);
      tb_top.sw.csr_read(REG_GCL_STATUS, status);
      tb_top.sw.csr_read(REG_IRQ_SYS_CAUSE, cause);
      if (!status[GCL_STATUS_ERROR] || status[GCL_STATUS_PENDING] || !cause[IRQ_SYS_GCL_ERROR]) begin
        fail($sformatf("commit with %0d in %04h: GCL_STATUS %08h, IRQ_SYS_CAUSE %08h, expected ERROR and no change pending",
                       values[i], addrs[i], status, cause));
      end
      tb_top.sw.csr_write(REG_GCL_STATUS, 32'(1 << GCL_STATUS_ERROR));
      tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, 32'(1 << IRQ_SYS_GCL_ERROR));
      tb_top.sw.csr_write(addrs[i], old_value);
      $display("%s: commit with %0d in %04h refused", name, values[i], addrs[i]);
    end
    qbv_check_oper("after the refused commits");
  endtask

  function automatic logic irq_sys_level();
    return tb_top.irq_sys;
  endfunction

  // A commit while a change is pending and not locked replaces it, with its own reference time
  task automatic test_gcl_commit_replace();
    mtime_t change;
    mtime_t first_change;
    mtime_t probe;
    ul_gate_list a;
    ul_gate_list b;
    ul_gate_list c;
    qbv_frame f;
    logic [31:0] status;
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);

    a = qbv_list(round_us(ns_after(qbv_now(), 10_000)), 4_000, '{8'h40}, '{4_000});
    qbv_install(a, change);
    qbv_wait_change(change);

    // B, 30 us ahead, closes class 6 for 9 us of 10 us. C, on a past grid from 333 ns, opens
    // it for 9 us of 10 us. C is committed 1 us after B, long before B's lock time, so it
    // replaces B and takes its change time from its own reference time.
    b = qbv_list(round_us(ns_after(qbv_now(), 30_000)), 10_000, '{8'h00, 8'h40}, '{9_000, 1_000});
    qbv_install(b, first_change);
    qbv_wait_until(ns_after(qbv_now(), 1_000));
    c = qbv_list(mtime_of_ns(333), 10_000, '{8'h40, 8'h00}, '{9_000, 1_000});
    qbv_load(c);
    qbv_commit(c, change);
    if (change >= first_change) fail("C does not change before B would have, the test needs an earlier reference time");
    tb_top.sw.csr_read(REG_GCL_STATUS, status);
    if (status[GCL_STATUS_PENDING] == 0) fail($sformatf("GCL_STATUS %08h after the replacing commit, PENDING not set", status));

    // A launch time after B's change time where B is closed and C open
    probe = ns_after(first_change, 1_000);
    while (!qbv_sched.open_throughout(6, ns_after(probe, -500), ns_after(probe, 500))) probe = ns_after(probe, 250);
    qbv_send(6, 1'b1, probe, 300, 1'b0, 0, f, TX_ST_OK, "at the replaced change, open in C");
    qbv_send(6, 1'b1, ns_after(first_change, 9_500), 300, 1'b0, 0, f, -1, "after the replaced change, C decides");
    qbv_wait_until(ns_after(change, 2_000));
    qbv_check_oper("after the change of the replacing commit");
    qbv_wait_until(ns_after(first_change, 2_000));
    qbv_check_oper("after the replaced change time");

    // A future base time committed twice keeps its change time
    a = qbv_list(round_us(ns_after(qbv_now(), 20_000)), 4_000, '{8'h40}, '{4_000});
    qbv_load(a);
    qbv_commit(a, first_change);
    repeat (800) @(posedge clk);
    qbv_commit(a, change);
    if (change != first_change) fail("the model moved a future change time");
    probe = ns_after(change, -1_000);
    // C's closed entry lasts 1 us, so closed at both ends means closed throughout
    while (qbv_sched.open_at(6, ns_after(probe, -100)) || qbv_sched.open_at(6, ns_after(probe, 400))) begin
      probe = ns_after(probe, -100);
    end
    qbv_send(6, 1'b1, probe, 300, 1'b0, 0, f, TX_ST_GATE, "before the change of A, closed in C");
    qbv_send(6, 1'b1, ns_after(change, 1_000), 300, 1'b0, 0, f, TX_ST_OK, "after the change of A");
    qbv_wait_until(ns_after(change, 2_000));
    qbv_check_oper("after the change of A");
    qbv_check_all();
  endtask

  // The last cycle before a change is stretched when the rest is within the extension, and cut
  // otherwise
  task automatic test_gcl_cycle_extension();
    mtime_t change;
    ul_gate_list a;
    ul_gate_list next;
    qbv_frame f;
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);

    // Class 6 open in the first half of each 10 us cycle, extension 3 us
    a = qbv_list(round_us(ns_after(qbv_now(), 10_000)), 10_000, '{8'h40, 8'h00}, '{5_000, 5_000},
                 3_000);
    qbv_install(a, change);
    qbv_wait_change(change);

    // Rest of 2 us: the cycle before is stretched and class 6 stays closed in the rest
    begin
      mtime_t boundary;
      mtime_t new_change;
      boundary = ul_gate_schedule::first_boundary(a, ns_after(qbv_now(), 40_000));
      next = qbv_list(ns_after(boundary, 2_000), 7_000, '{8'h00, 8'h40}, '{1_000, 6_000}, 3_000);
      qbv_install(next, new_change);
      qbv_send(6, 1'b1, ns_after(boundary, 500), 300, 1'b0, 0, f, TX_ST_GATE, "stretched cycle, 0.5 us past the boundary");
      qbv_send(6, 1'b1, ns_after(new_change, 2_000), 300, 1'b0, 0, f, TX_ST_OK, "new list open");
      qbv_wait_until(ns_after(new_change, 3_000));
      qbv_check_oper("after the stretched cycle");
      change = new_change;
    end

    // Rest of 4 us, beyond the extension: a short first cycle opens class 6 and the change
    // closes it
    begin
      mtime_t boundary;
      mtime_t new_change;
      boundary = ul_gate_schedule::first_boundary(next, ns_after(qbv_now(), 40_000));
      a = qbv_list(ns_after(boundary, 5_000), 10_000, '{8'h00, 8'h40}, '{5_000, 5_000});
      qbv_install(a, new_change);
      qbv_send(6, 1'b1, ns_after(boundary, 2_000), 300, 1'b0, 0, f, TX_ST_OK, "cut cycle, class 6 open");
      qbv_send(6, 1'b1, launch_for_start(ns_after(new_change, -200)), 800, 1'b0, 0, f, TX_ST_GATE,
               "across the change that closes class 6");
      qbv_send(6, 1'b1, ns_after(new_change, 6_000), 300, 1'b0, 0, f, TX_ST_OK, "new list open");
      qbv_wait_until(ns_after(new_change, 7_000));
      qbv_check_oper("after the cut cycle");
    end
    qbv_check_all();
  endtask

  // Frames longer than every open window of their class complete as TOO_LONG without holding
  // the frames behind them
  task automatic test_gate_too_long();
    mtime_t change;
    ul_gate_list l;
    int fits;
    int too_long;
    int wrap_fits;
    int edge_wire;
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);
    qbv_ring(4, 1'b0, 1'b1);
    qbv_ring(5, 1'b0, 1'b1);
    qbv_ring(1, 1'b0, 1'b1);

    // Class 6 and 4: windows of 300 ns and 200 ns that wrap into one of 500 ns. Class 5 open
    // throughout, so it has no longest window. Class 1 has one window of 292 ns.
    l = qbv_list(round_us(ns_after(qbv_now(), 15_000)), 1_500, '{8'h72, 8'h70, 8'h20, 8'h70},
                 '{292, 8, 1_000, 200});
    qbv_install(l, change);
    // Launched 40 ns into a window, so the whole span must fit the rest of it
    fits = frame_for_span(300 - 40 - 12);
    wrap_fits = frame_for_span(500 - 40 - 12);
    too_long = wrap_fits + 4;
    while (!too_long_for(wire_bytes(too_long, 0, 0), rate10, 500)) too_long += 4;
    $display("%s: frames of %0d (fits 300 ns), %0d (fits the wrapped 500 ns) and %0d bytes (too long)",
             name, fits, wrap_fits, too_long);

    for (int i = 0; i < 12; i++) begin
      qbv_frame f;
      mtime_t cycle_start;
      cycle_start = ns_after(change, 1_500 * (4 + 3 * i));
      case (i % 4)
        0: qbv_send(6, 1'b1, launch_for_start(ns_after(cycle_start, 40)), fits, 1'b0, 0, f,
                    TX_ST_OK, "fits the first window");
        1: qbv_send(6, 1'b1, launch_for_start(ns_after(cycle_start, 1_300 + 40)), wrap_fits, 1'b0, 0, f,
                    TX_ST_OK, "fits the wrapped window");
        2: qbv_send(6, 1'b1, launch_for_start(ns_after(cycle_start, 1_300 + 40)), too_long, 1'b0, 0, f,
                    TX_ST_TOO_LONG, "longer than every window");
        default: qbv_send(6, 1'b1, launch_for_start(ns_after(cycle_start, 500)), too_long, 1'b0, 0, f,
                          TX_ST_TOO_LONG, "too long and launched while closed");
      endcase
    end

    // Class 1 at the edge of the rule: the longest wire length whose span plus the margin is within
    // 292 ns is sent, one position more is too long
    edge_wire = 64;
    while (!too_long_for(edge_wire + 1, rate10, 292)) edge_wire++;
    $display("%s: class 1 edge at %0d wire bytes, span %.3f ns", name, edge_wire,
             units_to_ns(wire_units(edge_wire, rate10)));
    for (int i = 0; i < 6; i++) begin
      qbv_frame f;
      qbv_send(1, 1'b0, '0, frame_for_wire(edge_wire + ((i % 2) ? 1 : 0)), 1'b0, 0, f,
               (i % 2) ? TX_ST_TOO_LONG : TX_ST_OK,
               (i % 2) ? "one position over the edge" : "at the edge of the longest window");
    end
    for (int k = 1; k <= 3; k++) begin
      qbv_frame f;
      qbv_send(1, 1'b0, '0, frame_for_wire(edge_wire - 4 * k), 1'b0, 0, f, TX_ST_OK,
               $sformatf("%0d positions inside the edge", k));
    end

    // Best effort: the too-long frames retire and the rest follow in order
    for (int i = 0; i < 16; i++) begin
      qbv_frame f;
      qbv_send(4, 1'b0, '0, (i % 3 == 1) ? too_long : fits, 1'b0, 0, f,
               (i % 3 == 1) ? TX_ST_TOO_LONG : TX_ST_OK, $sformatf("class 4 frame %0d", i));
      qbv_send(5, 1'b0, '0, 1996, 1'b0, 0, f, TX_ST_OK, "class 5, always open");
    end
    tb_top.max_cycles = 1_000_000;
    qbv_check_all();
  endtask

  // Launch times in closed entries, frames that would cross a close, and the admin gates
  // before any list runs
  task automatic test_gate_launch_closed();
    mtime_t change;
    ul_gate_list l;
    qbv_frame f;
    mtime_t span;
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);
    qbv_ring(7, 1'b1, 1'b0);

    // No list yet: GCL_ADMIN_GATES closes class 6, then opens it
    qbv_send(6, 1'b1, ns_after(qbv_now(), 6_000), 200, 1'b0, 0, f, TX_ST_GATE, "admin gates closed");
    qbv_send(7, 1'b1, ns_after(qbv_now(), 6_500), 200, 1'b0, 0, f, TX_ST_OK, "class 7 not gated");
    qbv_wait_until(ns_after(qbv_now(), 8_000));
    tb_top.sw.csr_write(REG_GCL_ADMIN_GATES, 32'h40);
    qbv_idle_gates(8'h40);
    qbv_send(6, 1'b1, ns_after(qbv_now(), 6_000), 200, 1'b0, 0, f, TX_ST_OK, "admin gates open");
    qbv_wait_until(ns_after(qbv_now(), 8_000));
    qbv_check_oper("no list");
    tb_top.sw.csr_write(REG_GCL_ADMIN_GATES, 32'h00);
    qbv_idle_gates(8'h00);

    // Class 6 open 2 us in a 5 us cycle
    l = qbv_list(round_us(ns_after(qbv_now(), 20_000)), 5_000, '{8'h00, 8'h40, 8'h00},
                 '{1_000, 2_000, 2_000});
    qbv_install(l, change);
    span = span_of(1000);
    for (int i = 0; i < 10; i++) begin
      mtime_t cycle_start;
      mtime_t open;
      mtime_t close;
      cycle_start = ns_after(change, 5_000 * (2 + i));
      open = ns_after(cycle_start, 1_000);
      close = ns_after(cycle_start, 3_000);
      case (i % 5)
        0: qbv_send(6, 1'b1, ns_after(cycle_start, 500), 1000, 1'b0, 0, f, TX_ST_GATE, "before the window");
        1: qbv_send(6, 1'b1, launch_for_start(ns_after(open, 40)), 1000, 1'b0, 0, f, TX_ST_OK, "40 ns into the window");
        2: qbv_send(6, 1'b1, qbv_neighbour_sfd(open, -1), 1000, 1'b0, 0, f, TX_ST_GATE, "one position before the window");
        3: qbv_send(6, 1'b1, launch_for_start(close - span - 96'((rate10 ? 64'd10 : 64'd3) << 32)), 1000, 1'b0, 0,
                    f, TX_ST_OK, "span ends just before the close");
        default: qbv_send(6, 1'b1, launch_for_start(close - span + 96'(64'd3 << 32)), 1000, 1'b0, 0, f,
                          TX_ST_GATE, "span ends 3 ns after the close");
      endcase
      qbv_send(7, 1'b1, ns_after(cycle_start, 4_000), 1000, 1'b0, 0, f, TX_ST_OK, "class 7 in the closed entry");
    end

    // An entry of the shortest length a commit accepts closes class 6 and splits its open time
    // into windows of 500 ns and 492 ns. The list follows the frames above, which class 6 sends
    // first.
    begin
      ul_gate_list split;
      mtime_t cycle_start;
      int too_long;
      qbv_wait_change(change);
      split = qbv_list(ns_after(change, 70_000), 5_000, '{8'h40, 8'h00, 8'h40, 8'h00},
                       '{500, GCL_ENTRY_MIN_NS, 500 - GCL_ENTRY_MIN_NS, 4_000});
      qbv_install(split, change);
      too_long = frame_for_span(500 - 40);
      while (!too_long_for(wire_bytes(too_long, 0, 0), rate10, 500)) too_long += 4;
      cycle_start = ns_after(change, 10_000);
      qbv_send(6, 1'b1, launch_for_start(ns_after(cycle_start, 50)), frame_for_span(500 - 50 - 12), 1'b0, 0, f,
               TX_ST_OK, "fits before the short closing entry");
      cycle_start = ns_after(cycle_start, 5_000);
      qbv_send(6, 1'b1, launch_for_start(ns_after(cycle_start, 400)), frame_for_span(300), 1'b0, 0, f,
               TX_ST_GATE, "crosses the short closing entry");
      cycle_start = ns_after(cycle_start, 5_000);
      qbv_send(6, 1'b1, launch_for_start(ns_after(cycle_start, 550)), frame_for_span(1_000 - 550 - 12), 1'b0, 0,
               f, TX_ST_OK, "fits after the short closing entry");
      cycle_start = ns_after(cycle_start, 5_000);
      qbv_send(6, 1'b1, launch_for_start(ns_after(cycle_start, 50)), too_long, 1'b0, 0, f, TX_ST_TOO_LONG,
               "longer than either half");
      cycle_start = ns_after(cycle_start, 5_000);
      qbv_send(6, 1'b1, launch_for_start(ns_after(cycle_start, 50)), frame_for_span(200), 1'b0, 0, f,
               TX_ST_OK, "after the too-long frame");
    end
    qbv_check_all();
  endtask

  // Launch position of a launch time, with its SFD time
  function automatic mtime_t qbv_position_sfd(mtime_t launch, output longint cycle, output int lane);
    launch_position(clock_model, launch, rate10, tb_top.pcs_tx.phase0, cycle, lane);
    return position_sfd(clock_model, cycle, lane, rate10);
  endfunction

  // SFD time of the last launch position whose end bound lies at or before a close
  function automatic mtime_t qbv_last_fit(mtime_t close, int bytes);
    longint cycle;
    int lane;
    longint next_cycle;
    int next_lane;
    void'(qbv_position_sfd(close - 96'(wire_units(bytes, rate10)), cycle, lane));

    // Walk back while the end bound passes the close, then forward while the next fits
    while (end_bound(position_ahead(clock_model, cycle, lane), bytes, rate10, 0) > close) begin
      neighbour_position(cycle, lane, -1, rate10, tb_top.pcs_tx.phase0, cycle, lane);
    end
    forever begin
      neighbour_position(cycle, lane, 1, rate10, tb_top.pcs_tx.phase0, next_cycle, next_lane);
      if (end_bound(position_ahead(clock_model, next_cycle, next_lane), bytes, rate10, 0) > close) break;
      cycle = next_cycle;
      lane = next_lane;
    end
    return position_sfd(clock_model, cycle, lane, rate10);
  endfunction

  // SFD time of the position next to the one that owns a launch time
  function automatic mtime_t qbv_neighbour_sfd(mtime_t launch, int step);
    longint cycle;
    int lane;
    void'(qbv_position_sfd(launch, cycle, lane));
    neighbour_position(cycle, lane, step, rate10, tb_top.pcs_tx.phase0, cycle, lane);
    return position_sfd(clock_model, cycle, lane, rate10);
  endfunction

  // Set the clock rate from +ppb, with a time read to show when it took effect
  task automatic qbv_rate_from_plusarg();
    longint ppb;
    ppb = 0;
    void'($value$plusargs("ppb=%d", ppb));
    if (ppb != 0) begin
      qbv_adjust("rate", ppb);
      qbv_read_time();
    end
    while (rate10 && tb_top.pcs_tx.phase0 < 0) @(posedge clk);
    $display("%s: %s, rate %0d ppb", name, rate10 ? "10 Gb/s" : "25 Gb/s", ppb);
  endtask

  // First start position whose /S/ lies at or after a time: its /S/ time, and the launch times
  // it owns
  function automatic mtime_t qbv_first_start(mtime_t t, output mtime_t low, output mtime_t high,
                                             output mtime_t before_sfd);
    longint cycle;
    int lane;
    longint prev_cycle;
    int prev_lane;
    first_position_from(clock_model, t, rate10, tb_top.pcs_tx.phase0, cycle, lane);
    position_bounds(clock_model, cycle, lane, rate10, tb_top.pcs_tx.phase0, low, high);
    neighbour_position(cycle, lane, -1, rate10, tb_top.pcs_tx.phase0, prev_cycle, prev_lane);
    before_sfd = position_sfd(clock_model, prev_cycle, prev_lane, rate10);
    return position_start(clock_model, cycle, lane, rate10, tb_top.pcs_tx.phase0);
  endfunction

  // /S/ of every frame with an expected start against the wire
  function automatic void qbv_check_starts();
    tb_wire_frame by_time[string];
    foreach (tb_top.pcs_tx.frames[i]) begin
      by_time[$sformatf("%h", tb_top.pcs_tx.frames[i].sfd_time)] = tb_top.pcs_tx.frames[i];
    end
    foreach (qbv_frames[i]) begin
      qbv_frame f;
      tb_wire_frame w;
      mtime_t start;
      string key;
      f = qbv_frames[i];
      if (f.expect_start == '0) continue;
      key = $sformatf("%h", f.post.cpl_time);
      if (!f.post.done || f.post.status != TX_ST_OK || !by_time.exists(key)) begin
        fail($sformatf("%s: cookie %0d not on the wire, expected /S/ at %s", f.label, f.post.cookie,
                       mtime_str(f.expect_start)));
        continue;
      end
      w = by_time[key];
      start = clock_model.now(w.start_cycle)
            + 96'(w.start_lane) * 96'(byte_time(clock_model.incr_at(w.start_cycle), rate10));
      if (start != f.expect_start) begin
        fail($sformatf("%s: /S/ at %s (cycle %0d lane %0d), the first start position at or after the opening is at %s",
                       f.label, mtime_str(start), w.start_cycle, w.start_lane, mtime_str(f.expect_start)));
      end else begin
        $display("%s: %s: /S/ at %s, the first start position of the window", name, f.label, mtime_str(start));
      end
    end
  endfunction

  // Launch-time frames at an opening: a launch time at the opening, the earliest launch time of
  // the first position whose /S/ is at or after it, the position before that, and a launch time
  // the rule distance after the opening. With the end of the gap at the close, and one position
  // past it, in a window of two entries and one across the cycle boundary. Frames without a
  // launch time of another class wait for their window and start at its first position.
  task automatic test_gate_launch_at_open();
    mtime_t change;
    ul_gate_list l;
    int lengths[4] = '{60, 1496, 1996, 1996};
    bit secure[4] = '{0, 0, 0, 1};
    int waiting_lengths[4] = '{60, 300, 600, 600};
    string kinds[6] = '{"at the opening", "at the first launch time of the first position",
                        "at the position before the first", "the rule distance after the opening",
                        "ending at the close", "one position past the close"};
    tx_status_e expected[6] = '{TX_ST_GATE, TX_ST_OK, TX_ST_GATE, TX_ST_OK, TX_ST_OK, TX_ST_GATE};
    int count;
    qbv_frame at_close[$];
    mtime_t closes[$];
    set_memory_random(0);
    qbv_start();
    tx_macsec_all_scs();
    qbv_rate_from_plusarg();
    qbv_ring(6, 1'b1, 1'b1);
    qbv_ring(5, 1'b0, 1'b1);

    // Class 6 open from 3 us to 6 us over two entries, and from 8 us to 1 us of the next cycle.
    // Class 5 open from 1.5 us to 2.5 us.
    l = qbv_list(round_us(ns_after(qbv_now(), 20_000)), 10_000,
                 '{8'h40, 8'h00, 8'h20, 8'h00, 8'h40, 8'h41, 8'h00, 8'h40},
                 '{1_000, 500, 1_000, 500, 1_500, 1_500, 2_000, 2_000});
    qbv_install(l, change);

    count = 0;
    foreach (lengths[size]) begin
      int bytes;
      bytes = wire_bytes(lengths[size], secure[size], secy_model.tx_sc[0].include_sci);
      foreach (kinds[kind]) begin
        mtime_t open;
        mtime_t close;
        mtime_t launch;
        mtime_t first_start;
        mtime_t low;
        mtime_t high;
        mtime_t before_sfd;
        qbv_frame f;
        int cycle_index;
        cycle_index = 2 + count / 2;
        open = ns_after(change, 10_000 * cycle_index + ((count % 2) ? 8_000 : 3_000));
        close = ns_after(open, 3_000);
        first_start = qbv_first_start(open, low, high, before_sfd);
        case (kind)
          0: launch = open;
          1: launch = low;
          2: launch = before_sfd;
          3: launch = open + 96'(launch_after_open(clock_model.incr_at(clock_model.cycle_before(open)), rate10));
          4: launch = qbv_last_fit(close, bytes);
          default: launch = qbv_neighbour_sfd(qbv_last_fit(close, bytes), 1);
        endcase

        // Post each frame a few microseconds ahead, to keep the page store free
        qbv_wait_until(ns_after(open, -6_000));
        qbv_send(6, 1'b1, launch, lengths[size], secure[size], 0, f, expected[kind],
                 $sformatf("%0d wire bytes %s", bytes, kinds[kind]));
        if (kind == 1) begin
          f.opening_case = OPENING_FIRST;
          f.expect_start = first_start;
        end
        if (kind == 2) f.opening_case = OPENING_BEFORE;
        $display("%s: %0d wire bytes %s, window %s to %s, first /S/ at %s, launch %s", name, bytes,
                 kinds[kind], mtime_str(open), mtime_str(close), mtime_str(first_start),
                 mtime_str(launch));
        if (kind == 4) begin
          at_close.push_back(f);
          closes.push_back(close);
        end

        // A frame of class 5 posted while its gate is closed waits for the next window
        if (kind == 1) begin
          qbv_frame g;
          mtime_t wait_open;
          wait_open = ns_after(change, 10_000 * (cycle_index + 1) + 1_500);
          qbv_wait_until(ns_after(wait_open, -5_500));
          qbv_send(5, 1'b0, '0, waiting_lengths[size], secure[size], 0, g, TX_ST_OK,
                   $sformatf("class 5, %0d bytes, waiting for the window at %s", waiting_lengths[size],
                             mtime_str(wait_open)));
          g.expect_start = qbv_first_start(wait_open, low, high, before_sfd);
        end
        count++;
      end
    end
    qbv_check_all();
    qbv_check_starts();
    qbv_check_oper("after the frames");

    // Show how near the close the gap of each frame ends
    foreach (at_close[i]) begin
      foreach (tb_top.pcs_tx.frames[j]) begin
        tb_wire_frame w;
        mtime_t last;
        w = tb_top.pcs_tx.frames[j];
        if (!at_close[i].post.done || w.sfd_time != at_close[i].post.cpl_time) continue;
        last = clock_model.now(w.end_cycle)
             + 96'(w.end_lane + GAP_BYTES) * 96'(byte_time(clock_model.incr_at(w.end_cycle), rate10));
        $display("%s: %s: the gap ends %.3f ns before the close", name, at_close[i].label,
                 units_to_ns(mtime_diff(closes[i], last)));
      end
    end
  endtask

  // A window as long as a frame's span plus the margin of the too-long rule passes it at the
  // first start position whose /S/ is at or after the opening, for a launch-time frame and for
  // one without a launch time. A window 1 ns shorter makes both TOO_LONG.
  task automatic test_gate_exact_fit();
    mtime_t change;
    int lengths[4] = '{60, 1496, 1996, 1996};
    bit secure[4] = '{0, 0, 0, 1};
    set_memory_random(0);
    qbv_start();
    tx_macsec_all_scs();
    qbv_rate_from_plusarg();
    qbv_ring(6, 1'b1, 1'b1);
    qbv_ring(5, 1'b0, 1'b1);

    foreach (lengths[size]) begin
      int bytes;
      longint fit_ns;
      bytes = wire_bytes(lengths[size], secure[size], secy_model.tx_sc[0].include_sci);
      fit_ns = (wire_units(bytes, rate10) >>> 32) + too_long_margin_ns(rate10);
      for (int shorter = 0; shorter < 2; shorter++) begin
        ul_gate_list l;
        longint window;
        longint cycle_ns;
        tx_status_e outcome;
        string text;
        qbv_frame f;
        qbv_frame best_effort;
        mtime_t open;
        mtime_t first_start;
        mtime_t low;
        mtime_t high;
        mtime_t before_sfd;
        window = fit_ns - shorter;
        cycle_ns = 2 * window + 6_000;

        // Class 6 and class 5 each open for one window of the cycle. The base is moved by up to
        // 63 ns so that the end bound of the first position lies as far after the opening as
        // the clock allows.
        begin
          mtime_t base;
          longint reach;
          longint best;
          base = round_us(ns_after(qbv_now(), 15_000));
          best = -1;
          for (int k = 0; k < 64; k++) begin
            longint cycle;
            int lane;
            mtime_t opening;
            opening = ns_after(base, k + 2 * cycle_ns);
            first_position_from(clock_model, opening, rate10, tb_top.pcs_tx.phase0, cycle, lane);
            reach = mtime_diff(end_bound(position_ahead(clock_model, cycle, lane), bytes, rate10, 0), opening);
            if (reach > best) begin
              best = reach;
              l = qbv_list(ns_after(base, k), cycle_ns, '{8'h40, 8'h00, 8'h20, 8'h00},
                           '{window, 3_000, window, 3_000});
            end
          end
          $display("%s: the end bound of the first position lies %.5f ns after the opening, %.5f ns before the close",
                   name, units_to_ns(best), real'(window) - units_to_ns(best));
        end
        qbv_install(l, change);
        qbv_wait_change(change);
        outcome = too_long_for(bytes, rate10, window) ? TX_ST_TOO_LONG : TX_ST_OK;
        text = $sformatf("%0d wire bytes (span %.3f ns) in a window of %0d ns", bytes,
                         units_to_ns(wire_units(bytes, rate10)), window);
        $display("%s: %s, model %s", name, text, outcome.name());
        if (outcome != (shorter ? TX_ST_TOO_LONG : TX_ST_OK)) begin
          fail($sformatf("%s: the model gives %s, so the margin of the too-long rule is not %0d ns", text,
                         outcome.name(), too_long_margin_ns(rate10)));
        end
        open = ns_after(change, 2 * cycle_ns);
        first_start = qbv_first_start(open, low, high, before_sfd);
        qbv_send(6, 1'b1, low, lengths[size], secure[size], 0, f, outcome,
                 {"class 6 at the first position of the window, ", text});
        if (outcome == TX_ST_OK) f.expect_start = first_start;

        // Post the best-effort frame just after a class 5 window, so that it waits for the next
        qbv_wait_until(ns_after(change, cycle_ns + 2 * window + 3_000 + 100));
        qbv_send(5, 1'b0, '0, lengths[size], secure[size], 0, best_effort, outcome,
                 {"class 5 best effort, ", text});
        if (outcome == TX_ST_OK) begin
          best_effort.expect_start = qbv_first_start(ns_after(change, 2 * cycle_ns + window + 3_000), low,
                                                     high, before_sfd);
        end

        // The best-effort frame is sent in its first window, or refused, before the next list
        qbv_wait_until(ns_after(change, 4 * cycle_ns));
        tb_top.sw.tx_poll();
        if (!best_effort.post.done || best_effort.post.status != outcome) begin
          fail($sformatf("class 5 best effort, %s: %s after four list cycles, model %s", text,
                         best_effort.post.done ? status_name(best_effort.post.status) : "not completed",
                         outcome.name()));
        end
      end
    end
    qbv_check_all();
    qbv_check_starts();
  endtask

  // A list that the engine cannot follow at its fixed delay, for one reason of the list check,
  // based a whole number of cycles ahead
  function automatic ul_gate_list qbv_refused_list(list_refusal_e reason, mtime_t base);
    ul_gate_list l;
    case (reason)
      LIST_SHORT_ENTRY:
        l = qbv_list(base, 10_000, '{8'h20, 8'h40, 8'h00, 8'h20}, '{4_000, GCL_ENTRY_MIN_NS - 1, 3_000, 3_000});
      LIST_SHORT_CYCLE: l = qbv_list(base, GCL_CYCLE_MIN_NS - 1, '{8'h40}, '{GCL_CYCLE_MIN_NS - 1});
      default:
        l = qbv_list(base, 10_000, '{8'h40, 8'h00, 8'h40, 8'h00, 8'h20}, '{5_000, 0, 0, 0, 5_000});
    endcase
    return l;
  endfunction

  // The list just inside the rule for a reason, which the check accepts
  function automatic ul_gate_list qbv_edge_list(list_refusal_e reason, mtime_t base);
    ul_gate_list l;
    case (reason)
      LIST_SHORT_ENTRY:
        l = qbv_list(base, 10_000, '{8'h20, 8'h40, 8'h00, 8'h20}, '{4_000, GCL_ENTRY_MIN_NS, 3_000, 3_000});
      LIST_SHORT_CYCLE: l = qbv_list(base, GCL_CYCLE_MIN_NS, '{8'h40}, '{GCL_CYCLE_MIN_NS});
      // Zero-length entries that start at the cycle time are not executed
      default:
        l = qbv_list(base, 10_000, '{8'h40, 8'h20, 8'h00, 8'h40, 8'h00}, '{5_000, 5_000, 0, 0, 0});
    endcase
    return l;
  endfunction

  // Commits of lists that the engine cannot follow are refused with ERROR and its interrupt. The
  // list in force keeps running: the OPER registers and entries read it back and frames keep
  // leaving under its windows, across the time the refused list would have started. +reason
  // picks entry, cycle or zeros, and all by default. The list just inside each rule is taken.
  task automatic test_gcl_commit_refused();
    mtime_t change;
    ul_gate_list running;
    list_refusal_e reasons[$];
    string which;
    set_memory_random(0);
    qbv_start();
    tx_macsec_all_scs();
    qbv_rate_from_plusarg();
    qbv_ring(6, 1'b1, 1'b1);
    qbv_ring(5, 1'b0, 1'b1);
    tb_top.sw.csr_write(REG_IRQ_SYS_MASK, 32'(1 << IRQ_SYS_GCL_ERROR));
    which = "all";
    void'($value$plusargs("reason=%s", which));
    if (which == "entry" || which == "all") reasons.push_back(LIST_SHORT_ENTRY);
    if (which == "cycle" || which == "all") reasons.push_back(LIST_SHORT_CYCLE);
    if (which == "zeros" || which == "all") reasons.push_back(LIST_ZERO_RUN);
    if (reasons.size() == 0) fail($sformatf("+reason=%s names no reason of the list check", which));

    // Class 6 open in the first half of each 10 us cycle, class 5 in the second
    running = qbv_list(round_us(ns_after(qbv_now(), 15_000)), 10_000, '{8'h40, 8'h20}, '{5_000, 5_000});
    qbv_install(running, change);
    qbv_wait_change(change);
    qbv_check_oper("first list running");

    foreach (reasons[r]) begin
      ul_gate_list bad;
      mtime_t base;
      mtime_t cycle_start;
      qbv_frame f;
      base = ul_gate_schedule::first_boundary(running, ns_after(qbv_now(), 20_000));
      bad = qbv_refused_list(reasons[r], base);
      $display("%s: %s, model %s", name, bad.describe(), bad.refusal().name());
      qbv_load(bad);
      qbv_commit_refused(bad);
      qbv_check_oper($sformatf("after the commit refused for %s", reasons[r].name()));

      // Frames across the base of the refused list follow the list in force
      for (int k = 0; k < 3; k++) begin
        cycle_start = ns_after(base, 10_000 * k);
        qbv_send(6, 1'b1, launch_for_start(ns_after(cycle_start, 1_000)), 400, 1'b1, 0, f, TX_ST_OK,
                 $sformatf("class 6 open in the list in force, cycle %0d after the refused base", k));
        qbv_send(6, 1'b1, ns_after(cycle_start, 7_000), 400, 1'b1, 0, f, TX_ST_GATE,
                 $sformatf("class 6 closed in the list in force, cycle %0d after the refused base", k));
        qbv_send(5, 1'b0, '0, 600, 1'b0, 0, f, TX_ST_OK, $sformatf("class 5, round %0d", k));
      end
      qbv_wait_until(ns_after(base, 31_000));
      qbv_check_oper($sformatf("past the base of the list refused for %s", reasons[r].name()));
    end
    // An admin write that completes by cycle w + 272 cancels a commit under check, and a later
    // one leaves it to be refused. The edge is aimed at twice, and each outcome is judged from
    // the cycle in which the write actually completed.
    begin
      int lag;
      int edge_hits[2];
      lag = 3;
      edge_hits = '{0, 0};
      for (int target = GCL_CHECK_LAST_CANCEL - 1; target <= GCL_CHECK_LAST_CANCEL + 2; target++) begin
        ul_gate_list bad;
        logic [31:0] status;
        logic [31:0] cause;
        logic [31:0] value;
        logic [1:0] resp;
        longint commit_cycle;
        longint offset;
        bit cancels;
        bad = qbv_refused_list(reasons[0], ul_gate_schedule::first_boundary(running, ns_after(qbv_now(), 20_000)));
        qbv_load(bad);
        tb_top.sw.csr_read(REG_GCL_ADMIN_GATES, value);
        tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, '1);
        tb_top.csr.write(REG_GCL_COMMIT, 1, resp);
        commit_cycle = tb_top.csr.write_cycle;
        qbv_sched.refuse(clock_model.now(commit_cycle + QBV_COMMIT_DELAY + AHEAD_CYCLES),
                         clock_model.now(commit_cycle + GCL_CHECK_END + AHEAD_CYCLES), commit_cycle);
        while (tb_top.cycle < commit_cycle + target - 1 - lag) @(posedge clk);
        tb_top.sw.csr_write(REG_GCL_ADMIN_GATES, value);
        offset = tb_top.csr.write_cycle - commit_cycle;
        lag = int'(offset) - (target - lag);
        cancels = offset <= GCL_CHECK_LAST_CANCEL;
        if (offset == GCL_CHECK_LAST_CANCEL || offset == GCL_CHECK_LAST_CANCEL + 1) edge_hits[cancels ? 0 : 1]++;
        repeat (GCL_REFUSE_CAUSE + 10 - offset) @(posedge clk);
        tb_top.sw.csr_read(REG_GCL_STATUS, status);
        tb_top.sw.csr_read(REG_IRQ_SYS_CAUSE, cause);
        $display("%s: admin write %0d cycles after the commit of a refused list: GCL_STATUS %08h, IRQ_SYS_CAUSE %08h",
                 name, offset, status, cause);
        if (status[GCL_STATUS_CANCELLED] != cancels || status[GCL_STATUS_ERROR] == cancels || status[GCL_STATUS_PENDING]
            || cause[IRQ_SYS_GCL_CANCEL] != cancels || cause[IRQ_SYS_GCL_ERROR] == cancels) begin
          fail($sformatf("admin write %0d cycles after the commit of a refused list: GCL_STATUS %08h, IRQ_SYS_CAUSE %08h, expected %s",
                         offset, status, cause, cancels ? "CANCELLED alone" : "ERROR alone"));
        end
        tb_top.sw.csr_write(REG_GCL_STATUS, 32'((1 << GCL_STATUS_ERROR) | (1 << GCL_STATUS_CANCELLED)));
        tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, '1);
      end
      if (edge_hits[0] == 0 || edge_hits[1] == 0) begin
        fail($sformatf("the admin writes did not complete in cycles w + %0d and w + %0d", GCL_CHECK_LAST_CANCEL,
                       GCL_CHECK_LAST_CANCEL + 1));
      end
      qbv_check_oper("after the admin writes during the check");
    end

    // A second commit during the check replaces the first, which then sets no ERROR. Any admin
    // write between them would cancel, so the same refused list is committed twice, and only the
    // second check raises the interrupt.
    begin
      ul_gate_list bad;
      logic [31:0] status;
      logic [31:0] cause;
      logic [1:0] resp;
      longint first_cycle;
      longint second_cycle;
      longint rise;
      bit dropped;
      bad = qbv_refused_list(reasons[$], ul_gate_schedule::first_boundary(running, ns_after(qbv_now(), 20_000)));
      qbv_load(bad);
      tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, '1);
      tb_top.csr.write(REG_GCL_COMMIT, 1, resp);
      first_cycle = tb_top.csr.write_cycle;
      qbv_sched.refuse(clock_model.now(first_cycle + QBV_COMMIT_DELAY + AHEAD_CYCLES),
                       clock_model.now(first_cycle + GCL_CHECK_END + AHEAD_CYCLES), first_cycle);
      repeat (100) @(posedge clk);
      tb_top.csr.write(REG_GCL_COMMIT, 1, resp);
      second_cycle = tb_top.csr.write_cycle;
      qbv_sched.refuse(clock_model.now(second_cycle + QBV_COMMIT_DELAY + AHEAD_CYCLES),
                       clock_model.now(second_cycle + GCL_CHECK_END + AHEAD_CYCLES), second_cycle);
      fork
        qbv_watch_irq(second_cycle + GCL_REFUSE_CAUSE + 8, rise, dropped);
        qbv_poll_refusal(second_cycle, 1'b0, "second of two refused commits");
      join
      tb_top.sw.csr_read(REG_GCL_STATUS, status);
      tb_top.sw.csr_read(REG_IRQ_SYS_CAUSE, cause);
      $display("%s: refused list committed in cycles %0d and %0d: irq_sys from cycle %0d, GCL_STATUS %08h, IRQ_SYS_CAUSE %08h",
               name, first_cycle, second_cycle, rise, status, cause);
      if (rise != second_cycle + GCL_REFUSE_CAUSE || dropped || !status[GCL_STATUS_ERROR]
          || status[GCL_STATUS_PENDING] || status[GCL_STATUS_CANCELLED]) begin
        fail($sformatf("refused list committed in cycles %0d and %0d: irq_sys from cycle %0d, GCL_STATUS %08h, expected ERROR from the second check alone (cycle %0d)",
                       first_cycle, second_cycle, rise, status, second_cycle + GCL_REFUSE_CAUSE));
      end
      tb_top.sw.csr_write(REG_GCL_STATUS, 32'(1 << GCL_STATUS_ERROR));
      tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, '1);
      qbv_check_oper("after a refused commit replaced by another");
    end

    // Refuse more commits, each with one read aimed, until the cause edge fixes the read
    // offset and every edge has been read in the cycle before it and in its own cycle
    begin
      int register;
      longint handshake;
      longint fits[$];
      int rounds;
      rounds = 0;
      while (qbv_poll_next(register, handshake) && rounds < QBV_POLL_ROUNDS) begin
        ul_gate_list bad;
        bad = qbv_refused_list(reasons[rounds % reasons.size()],
                               ul_gate_schedule::first_boundary(running, ns_after(qbv_now(), 20_000)));
        $display("%s: refusal poll %0d aims a %s read at w + %0d", name, rounds, (register == 1) ? "IRQ_SYS_CAUSE" : "GCL_STATUS",
                 handshake);
        qbv_load(bad);
        qbv_commit_refused(bad, register, handshake);
        rounds++;
      end
      qbv_poll_offsets(fits);
      if (fits.size() != 1 || qbv_poll_next(register, handshake)) begin
        fail($sformatf("%0d aimed refusals did not read every edge of a refused commit in the cycle before it and in its own cycle",
                       rounds));
      end else begin
        $display("%s: reads sample %0d cycles after their address handshake, and PENDING, ERROR and the cause change in cycles w + %0d, w + %0d and w + %0d as read",
                 name, fits[0], GCL_REFUSE_PENDING, GCL_REFUSE_ERROR, GCL_REFUSE_CAUSE);
      end
    end
    qbv_check_all();

    // The list just inside each rule is taken and runs. A zero-length last entry that starts
    // before the cycle time runs up to it, so it is not too short.
    foreach (reasons[r]) begin
      ul_gate_list edge_lists[$];
      mtime_t base;
      base = ul_gate_schedule::first_boundary(running, ns_after(qbv_now(), 20_000));
      edge_lists.push_back(qbv_edge_list(reasons[r], base));
      if (reasons[r] == LIST_ZERO_RUN) edge_lists.push_back(qbv_list(base, 10_000, '{8'h40, 8'h20}, '{5_000, 0}));
      foreach (edge_lists[e]) begin
        if (edge_lists[e].refusal() != LIST_ACCEPTED) fail($sformatf("the model refuses the edge list %s", edge_lists[e].describe()));
        edge_lists[e].base = ul_gate_schedule::first_boundary(running, ns_after(qbv_now(), 20_000));
        qbv_install(edge_lists[e], change);
        qbv_wait_change(change);
        qbv_check_oper($sformatf("edge list of %s running", reasons[r].name()));
        running = edge_lists[e];
      end
    end
  endtask

  // A list change while launch-time frames are pending. Launch-time frames of one round never
  // overlap on the wire, so each is judged by the gates alone.
  task automatic test_gcl_swap_pending_launch();
    mtime_t change;
    ul_gate_list a;
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);
    qbv_ring(5, 1'b1, 1'b1);

    // A keeps classes 5 and 6 open
    a = qbv_list(round_us(ns_after(qbv_now(), 10_000)), 4_000, '{8'h60}, '{4_000});
    qbv_install(a, change);
    qbv_wait_change(change);

    // B closes class 6 for its first 2 us, and keeps class 5 open for only 300 ns
    for (int round = 0; round < 4; round++) begin
      ul_gate_list b;
      mtime_t swap;
      qbv_frame f;
      b = qbv_list(round_us(ns_after(qbv_now(), 40_000)), 6_000, '{8'h20, 8'h00, 8'h60},
                   '{300, 1_700, 4_000});
      qbv_install(b, swap);
      case (round)
        0: begin
          qbv_send(6, 1'b1, ns_after(swap, -2_000), 120, 1'b0, 0, f, TX_ST_OK, "2 us before the change");
          qbv_send(6, 1'b1, launch_for_start(ns_after(swap, -150)), frame_for_span(120),
                   1'b0, 0, f, TX_ST_OK, "ends 30 ns before the change");
          qbv_send(6, 1'b1, launch_for_start(swap), 200, 1'b0, 0, f, TX_ST_GATE, "at the change");
          qbv_send(6, 1'b1, ns_after(swap, 2_500), 300, 1'b0, 0, f, TX_ST_OK, "after the change");
        end
        1: qbv_send(6, 1'b1, launch_for_start(ns_after(swap, -300)), frame_for_span(480),
                    1'b0, 0, f, TX_ST_GATE, "old-list frame that would end across the change");
        2: qbv_send(5, 1'b1, launch_for_start(ns_after(swap, -100)), frame_for_span(520),
                    1'b0, 0, f, TX_ST_GATE, "class 5 ends 120 ns after the new list closes it");
        default: begin
          qbv_send(5, 1'b1, launch_for_start(ns_after(swap, -150)), frame_for_span(420),
                   1'b0, 0, f, TX_ST_OK, "class 5 ends inside the new list's first entry");
          qbv_send(5, 1'b1, launch_for_start(ns_after(swap, 6_000 + 50)), 100, 1'b0, 0, f, TX_ST_OK,
                   "class 5 in the first entry of the second cycle");
        end
      endcase
      qbv_wait_until(ns_after(swap, 7_000));
      qbv_check_oper($sformatf("round %0d, after the change", round));

      // Back to A for the next round
      a = qbv_list(round_us(ns_after(qbv_now(), 6_000)), 4_000, '{8'h60}, '{4_000});
      qbv_install(a, change);
      qbv_wait_change(change);
    end
    qbv_check_all();
  endtask

  // Forward and backward steps and a set while launch-time frames are pending, and a step
  // over a pending list change
  task automatic test_step_pending_launch();
    mtime_t change;
    ul_gate_list l;
    string kinds[4] = '{"step", "step", "set", "step"};
    longint values[4] = '{1_000, -1_000, 2_000, 1_000};
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);
    qbv_ring(7, 1'b1, 1'b0);
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);

    // Class 6 open 3 us of every 4 us
    l = qbv_list(round_us(ns_after(qbv_now(), 10_000)), 4_000, '{8'h40, 8'h00}, '{3_000, 1_000});
    qbv_install(l, change);
    qbv_wait_change(change);

    foreach (kinds[round]) begin
      mtime_t write_at;
      mtime_t boundary;
      qbv_frame f;
      boundary = ul_gate_schedule::first_boundary(l, ns_after(qbv_now(), 20_000));
      write_at = ns_after(boundary, 200);

      // The last round jumps over the change to a list that closes class 6 for 2 us of 4 us
      if (round == 3) begin
        ul_gate_list next;
        next = qbv_list(ns_after(write_at, 600), 4_000, '{8'h00, 8'h40}, '{2_000, 2_000});
        qbv_install(next, change);
      end

      // Due in the jumped or repeated time, while the list settles, and after it
      for (int k = 0; k < 7; k++) begin
        qbv_frame g;
        longint offset;
        offset = 100 + 60 + 300 * k;
        qbv_send(6, 1'b1, ns_after(write_at, offset), 120, 1'b0, 0, g, -1,
                 $sformatf("round %0d: class 6 due %0d ns after the %s write", round, offset, kinds[round]));
        qbv_send(7, 1'b1, ns_after(write_at, offset + 150), 120, 1'b0, 0, g, -1,
                 $sformatf("round %0d: class 7 due %0d ns after the %s write", round, offset + 150, kinds[round]));
      end
      qbv_send(6, 1'b1, ns_after(write_at, 3_000), 300, 1'b0, 0, f, -1,
               $sformatf("round %0d: class 6 due 3 us after the %s write", round, kinds[round]));
      qbv_wait_until(ns_after(write_at, -500));
      qbv_rx_load(rate10 ? 20 : 40);
      qbv_wait_until(write_at);
      $display("%s: round %0d, %s %0d with launch-time frames pending", name, round, kinds[round],
               values[round]);
      qbv_adjust(kinds[round], values[round]);
      qbv_wait_until(ns_after(write_at, 8_000));
      if (round == 3) begin
        qbv_check_oper("after the step over the change");
        l = qbv_sched.oper_at(clock_model.now(tb_top.cycle + AHEAD_CYCLES));
      end
    end
    qbv_check_all();
    check_time_read();
  endtask

  // A class's Qbv and launch-time enables change while its frames are queued
  task automatic test_qbv_mode_change();
    mtime_t change;
    ul_gate_list l;
    longint mode_cycle;
    qbv_frame ungated[$];
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);
    qbv_ring(5, 1'b0, 1'b1);

    // Class 5 and 6 open 2 us of every 10 us
    l = qbv_list(round_us(ns_after(qbv_now(), 10_000)), 10_000, '{8'h60, 8'h00}, '{2_000, 8_000});
    qbv_install(l, change);
    qbv_wait_change(change);

    // Launch frames queued far ahead, then LAUNCH cleared: the rest go when the gate lets them
    for (int i = 0; i < 8; i++) begin
      qbv_frame f;
      qbv_send(6, 1'b1, ns_after(change, 40_500 + 10_000 * i), 200 + 50 * i, 1'b0, 0, f);
    end
    qbv_wait_until(ns_after(change, 65_000));
    qbv_mode(6, 1'b0, 1'b1);
    mode_cycle = tb_top.csr.write_cycle;
    qbv_mark_mode(6, 1'b0, 1'b1);
    $display("%s: class 6 LAUNCH cleared in cycle %0d", name, mode_cycle);

    // Best-effort class 5 frames wait in a closed entry, then QBV is cleared and they go
    qbv_wait_until(ns_after(change, 132_500));
    for (int i = 0; i < (rate10 ? 3 : 6); i++) begin
      qbv_frame f;
      qbv_send(5, 1'b0, '0, 1000, 1'b0, 0, f);
      ungated.push_back(f);
    end
    qbv_wait_until(ns_after(change, 136_000));
    qbv_mode(5, 1'b0, 1'b0);
    mode_cycle = tb_top.csr.write_cycle;
    qbv_mark_mode(5, 1'b1, 1'b0);
    $display("%s: class 5 QBV cleared in cycle %0d", name, mode_cycle);

    // QBV and LAUNCH set again on class 6 with new frames
    qbv_mode(6, 1'b1, 1'b1);
    for (int i = 0; i < 4; i++) begin
      qbv_frame f;
      qbv_send(6, 1'b1, ns_after(change, 170_500 + 10_000 * i + 3_000 * (i % 2)), 300, 1'b0, 0, f,
               (i % 2) ? TX_ST_GATE : TX_ST_OK, "after LAUNCH and QBV were set again");
    end
    tb_top.max_cycles = 1_000_000;
    qbv_check_all();

    // The frames freed from the gate left before the next window opened
    foreach (ungated[i]) begin
      if (ungated[i].post.status == TX_ST_OK && ungated[i].post.cpl_time > ns_after(change, 140_000)) begin
        fail($sformatf("class 5 cookie %0d left at %s, after QBV was cleared it still waited for the window at %s",
                       ungated[i].post.cookie, mtime_str(ungated[i].post.cpl_time),
                       mtime_str(ns_after(change, 140_000))));
      end
    end
  endtask

  // Queued frames of a class whose mode changes may be decided under either mode
  function automatic void qbv_mark_mode(int cls, bit qbv_changed, bit launch_changed);
    foreach (qbv_frames[i]) begin
      qbv_frame f;
      f = qbv_frames[i];
      if (f.post.cls != cls || f.post.done) continue;
      if (qbv_changed) f.gated = -1;
      // Released as soon as the gate allows, so the launch placement is not checked
      if (launch_changed) begin
        f.launch_mode = -1;
        f.post.launch = 0;
      end
    end
  endfunction

  // Random lists, classes, lengths and launch times at a random rate
  task automatic test_qbv_random();
    longint ppb;
    int lists;
    bit steps;
    int at_openings;
    int gated_launches;
    mtime_t change;
    set_memory_random(0);
    qbv_start();
    at_openings = 0;
    gated_launches = 0;
    ppb = longint'($urandom_range(2_000_000)) - 1_000_000;
    void'($value$plusargs("ppb=%d", ppb));
    lists = 5;
    void'($value$plusargs("lists=%d", lists));
    // +steps adds a clock step in the middle of every list
    steps = $test$plusargs("steps");
    tx_macsec_all_scs();
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    qbv_adjust("rate", ppb);
    qbv_read_time();
    $display("%s: %s, rate %0d ppb, %0d lists", name, rate10 ? "10 Gb/s" : "25 Gb/s", ppb, lists);

    // Each class picks its enables
    for (int c = 0; c < NUM_CLASSES; c++) begin
      bit launch;
      bit qbv;
      launch = $urandom_range(1);
      qbv = $urandom_range(3) != 0;
      qbv_ring(c, launch, qbv);
    end
    $display("%s: LAUNCH enables %08b, QBV enables %08b", name, launch_enabled, qbv_enabled);

    for (int n = 0; n < lists; n++) begin
      ul_gate_list l;
      mtime_t window_end;
      mtime_t next_launch;
      bit stepped;
      l = qbv_random_list();

      // One list in three follows a commit that the list check refuses
      if ($urandom_range(2) == 0) begin
        ul_gate_list bad;
        bad = qbv_refused_list(list_refusal_e'(1 + $urandom_range(2)), l.base);
        qbv_load(bad);
        qbv_commit_refused(bad);
        qbv_check_oper($sformatf("list %0d, after a refused commit", n));
      end
      qbv_install_clear(l, change);
      $display("%s: list %0d, change at %s", name, n, mtime_str(change));
      window_end = ns_after(change, 120_000);
      next_launch = ns_after(change, 1_000);
      qbv_wait_until(ns_after(change, -4_000));
      stepped = !steps;
      // Feed frames in time, few enough that waiting frames never fill the page store and hold
      // the DMA, which would make launch-time frames of other classes late
      while (qbv_now() < ns_after(window_end, -20_000)) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          qbv_frame f;
          int length;
          int sc;
          bit macsec;
          if (qbv_outstanding(c) >= 2 || qbv_pages_outstanding() > 40) continue;
          if (launch_enabled[c] && next_launch > ns_after(qbv_now(), 12_000)) continue;
          length = ($urandom_range(3) == 0) ? 60 : 60 + int'($urandom_range(FRAME_MAX - 60));
          if ($urandom_range(4) == 0) length = FRAME_MAX;
          macsec = $urandom_range(1);
          sc = int'($urandom_range(7));
          if (launch_enabled[c]) begin
            mtime_t launch;
            // Launch times spaced by more than a frame, so launch-time frames never meet
            if (next_launch < ns_after(qbv_now(), 6_000)) next_launch = ns_after(qbv_now(), 6_000);
            launch = mtime_add(next_launch, longint'($urandom) <<< 4);

            // Put one launch time in four at the next opening of its class, alternately at the
            // opening itself and at the first launch time of the first position whose /S/ is at
            // or after it. A class that is always open has none, so the others catch up while
            // they fall behind that share.
            if (qbv_enabled[c]) gated_launches++;
            if (qbv_enabled[c] && 4 * at_openings < gated_launches) begin
              mtime_t opening;
              opening = qbv_sched.next_opening(c, next_launch, ns_after(window_end, -20_000));
              if (opening < ns_after(window_end, -20_000)) begin
                launch = opening;
                if (at_openings % 2) begin
                  mtime_t high;
                  mtime_t before_sfd;
                  void'(qbv_first_start(opening, launch, high, before_sfd));
                end
                next_launch = opening;
                at_openings++;
              end
            end
            qbv_send(c, 1'b1, launch, length, macsec, sc, f);
            next_launch = ns_after(next_launch, 2_000 + int'($urandom_range(3_000)));
          end else begin
            qbv_send(c, 1'b0, '0, length, macsec, sc, f);
          end
        end
        repeat (200) @(posedge clk);
        tb_top.sw.tx_poll();

        // Step forward or back while frames are queued, with receive frames to time it
        if (!stepped && qbv_now() > ns_after(change, 40_000)) begin
          longint amount;
          amount = 200 + longint'($urandom_range(2_800));
          if ($urandom_range(1) == 0) amount = -amount;
          qbv_rx_load(rate10 ? 20 : 40);
          repeat (100) @(posedge clk);
          qbv_adjust("step", amount);
          stepped = 1;
        end
      end
      qbv_wait_until(window_end);
    end

    // An open list lets the frames that still wait for a window of a long cycle drain
    begin
      ul_gate_list open;
      open = qbv_list(round_us(ns_after(qbv_now(), 10_000)), 10_000, '{8'hFF}, '{10_000});
      qbv_install_clear(open, change);
      $display("%s: open list from %s to drain the queues", name, mtime_str(change));
    end
    tb_top.max_cycles = 3_000_000;
    $display("%s: %0d of %0d launch times of gated classes placed at an opening of their class", name,
             at_openings, gated_launches);
    qbv_check_all();
    qbv_check_oper("end of the run");
  endtask

  // Wait until time ahead has reached a time
  task automatic qbv_wait_ahead(mtime_t t);
    while (clock_model.now(tb_top.cycle + AHEAD_CYCLES) < t) @(posedge clk);
  endtask

  // Give the model a GCL_ADMIN_GATES write that has just completed. A set gate opens its window
  // at the lead time of the cycle after the write.
  function automatic void qbv_idle_gates(logic [7:0] value);
    mtime_t opening;
    opening = clock_model.now(tb_top.csr.write_cycle + QBV_GATES_OPEN_DELAY + AHEAD_CYCLES);
    opening = {opening[95:32] + 64'(GCL_LEAD_NS), 32'h0};
    qbv_sched.set_idle(clock_model.now(tb_top.csr.write_cycle + QBV_ADMIN_GATES_DELAY + AHEAD_CYCLES),
                       opening, value);
  endfunction

  // Write GCL_ADMIN_GATES while no list runs; returns the close time of the gates it leaves
  // waiting
  task automatic qbv_gates_write(logic [7:0] value, output mtime_t close);
    tb_top.sw.csr_write(REG_GCL_ADMIN_GATES, 32'(value));
    qbv_idle_gates(value);
    close = qbv_sched.idle_close;
    $display("%s: GCL_ADMIN_GATES %02h written in cycle %0d, waiting gates %02h close at %s", name,
             value, tb_top.csr.write_cycle, qbv_sched.idle_waiting, mtime_str(close));
  endtask

  // Write back GCL_ADMIN_GATES and check whether it cancelled a change, as the model says
  task automatic qbv_admin_touch(string when, output bit cancelled);
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] cause;
    mtime_t ahead;
    int last;
    tb_top.sw.csr_read(REG_GCL_ADMIN_GATES, value);
    tb_top.sw.csr_write(REG_GCL_ADMIN_GATES, value);
    ahead = clock_model.now(tb_top.csr.write_cycle + QBV_CANCEL_DELAY + AHEAD_CYCLES);
    last = qbv_sched.changes.size() - 1;
    if (last >= 0 && !qbv_sched.lock_certain(last, ahead, ahead)) begin
      fail($sformatf("%s: the admin write at time ahead %s may come before or after the change time is known, the test must move it",
                     when, mtime_str(ahead)));
    end
    cancelled = qbv_sched.cancel(ahead, tb_top.csr.write_cycle);
    tb_top.sw.csr_read(REG_GCL_STATUS, status);
    tb_top.sw.csr_read(REG_IRQ_SYS_CAUSE, cause);
    $display("%s: %s: admin write at time ahead %s, GCL_STATUS %08h, model %s", name, when,
             mtime_str(ahead), status, cancelled ? "cancels" : "cancels nothing");
    if (status[GCL_STATUS_CANCELLED] != cancelled || cause[IRQ_SYS_GCL_CANCEL] != cancelled) begin
      fail($sformatf("%s: GCL_STATUS %08h, IRQ_SYS_CAUSE %08h, expected CANCELLED %0d", when, status,
                     cause, cancelled));
    end
    if (status[GCL_STATUS_PENDING] != qbv_sched.pending(clock_model.now(tb_top.cycle + AHEAD_CYCLES))) begin
      fail($sformatf("%s: GCL_STATUS %08h, model PENDING %0d", when, status,
                     qbv_sched.pending(clock_model.now(tb_top.cycle + AHEAD_CYCLES))));
    end
    if (cancelled) begin
      tb_top.sw.csr_write(REG_GCL_STATUS, 32'(1 << GCL_STATUS_CANCELLED));
      tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, 32'(1 << IRQ_SYS_GCL_CANCEL));
    end
  endtask

  // Review case T1: a longest frame of class 5 is released 500 ns before a change that keeps
  // class 5 open, while the old list closes it 100 ns after the change. An admin write or a
  // commit 400 ns before the change comes after its lock time and must not withdraw it. A
  // commit that waits for the locked change can itself be cancelled.
  task automatic test_gcl_cancel_after_lock();
    mtime_t change;
    ul_gate_list a;
    set_memory_random(0);
    qbv_start();
    qbv_ring(5, 1'b1, 1'b1);
    tb_top.sw.csr_write(REG_IRQ_SYS_MASK, 32'h2);

    for (int round = 0; round < 3; round++) begin
      mtime_t boundary;
      mtime_t swap;
      mtime_t later;
      ul_gate_list b;
      ul_gate_list d;
      qbv_frame f;
      bit cancelled;

      // A: class 5 open for the first 5.1 us of every 10 us
      a = qbv_list(round_us(ns_after(qbv_now(), 15_000)), 10_000, '{8'h20, 8'h00}, '{5_100, 4_900});
      qbv_install(a, change);
      qbv_wait_change(change);

      // B starts 5 us into a cycle of A and keeps class 5 open for 8 us
      boundary = ul_gate_schedule::first_boundary(a, ns_after(qbv_now(), 30_000));
      b = qbv_list(ns_after(boundary, 5_000), 10_000, '{8'h20, 8'h00}, '{8_000, 2_000});
      qbv_install(b, swap);
      qbv_send(5, 1'b1, ns_after(swap, -500), FRAME_MAX, 1'b0, 0, f, TX_ST_OK,
               $sformatf("round %0d: released 500 ns before the change", round));
      qbv_send(5, 1'b1, ns_after(swap, 2_000), 300, 1'b0, 0, f, TX_ST_OK,
               $sformatf("round %0d: open in B", round));

      // Past the lock time, with the change time known for long
      qbv_wait_ahead(ns_after(swap, -3_500));
      case (round)
        0: begin
          qbv_wait_ahead(ns_after(swap, -430));
          qbv_admin_touch("round 0, 400 ns before the change", cancelled);
          if (cancelled) fail("the model cancelled a locked change");
        end
        1: begin
          // D on a past grid, loaded after the lock and committed 400 ns before the change
          d = qbv_list(mtime_of_ns(777), 7_000, '{8'h00, 8'h20}, '{3_000, 4_000});
          qbv_load(d);
          qbv_wait_ahead(ns_after(swap, -430));
          qbv_commit(d, later);
          if (later < ns_after(swap, 4_096)) fail("the model let the waiting commit change before the reference time");
          qbv_send(5, 1'b1, ns_after(later, 7_000 + 3_500), 300, 1'b0, 0, f, TX_ST_OK, "open in D");
          qbv_send(5, 1'b1, ns_after(later, 2 * 7_000 + 1_000), 300, 1'b0, 0, f, TX_ST_GATE, "closed in D");
          qbv_wait_until(ns_after(swap, 2_000));
          qbv_check_oper("round 1, B runs and D waits");
          qbv_wait_until(ns_after(later, 2_000));
          qbv_check_oper("round 1, D runs");
        end
        default: begin
          // E waits for the locked change and is cancelled before it, so B stays
          d = qbv_list(mtime_of_ns(555), 5_000, '{8'h00}, '{5_000});
          qbv_load(d);
          qbv_wait_ahead(ns_after(swap, -2_000));
          qbv_commit(d, later);
          qbv_send(5, 1'b1, ns_after(later, 1_000), 300, 1'b0, 0, f, -1, "round 2: after the cancelled change");
          qbv_wait_ahead(ns_after(swap, -1_000));
          qbv_admin_touch("round 2, while a commit waits for the locked change", cancelled);
          if (!cancelled) fail("the model kept a waiting commit after an admin write");
          qbv_wait_until(ns_after(later, 2_000));
          qbv_check_oper("round 2, B runs after the cancelled commit");
        end
      endcase
      qbv_wait_until(ns_after(swap, 3_000));
      qbv_check_oper($sformatf("round %0d, after the change", round));
    end
    qbv_check_all();
  endtask

  // Review case T3: while no list runs, GCL_ADMIN_GATES clears the gate of a class with a frame
  // on the wire. The gate closes 4,096 ns after the write, so the frame ends inside its window,
  // and a frame that would end after that close waits or completes as GATE.
  task automatic test_gcl_nolist_gates_write();
    qbv_frame f;
    mtime_t t0;
    mtime_t close;
    longint busy;
    int count;
    int seen;
    set_memory_random(0);
    qbv_start();
    qbv_ring(5, 1'b1, 1'b1);
    qbv_ring(4, 1'b0, 1'b1);
    qbv_gates_write(8'hFF, close);

    // Launch-time frames of class 5, the first on the wire when class 5 is cleared
    t0 = ns_after(qbv_now(), 8_000);
    qbv_send(5, 1'b1, t0, FRAME_MAX, 1'b0, 0, f, TX_ST_OK, "class 5 on the wire at the write");
    qbv_send(5, 1'b1, ns_after(t0, 2_500), 300, 1'b0, 0, f, -1, "class 5 ending before the close");
    qbv_send(5, 1'b1, ns_after(t0, 4_200), 1000, 1'b0, 0, f, -1, "class 5 near the close");
    qbv_send(5, 1'b1, ns_after(t0, 6_000), 300, 1'b0, 0, f, TX_ST_GATE, "class 5 after the close");
    qbv_wait_until(ns_after(t0, 200));
    qbv_gates_write(8'hDF, close);
    qbv_wait_until(ns_after(t0, 8_000));

    // Best-effort frames of class 4, the first on the wire when class 4 is cleared. Those that
    // cannot end before the close wait until the gate opens again.
    count = rate10 ? 4 : 8;
    busy = tb_top.pcs_tx.busy_words;
    seen = tb_top.pcs_tx.frames.size();
    for (int i = 0; i < count; i++) qbv_send(4, 1'b0, '0, FRAME_MAX, 1'b0, 0, f, TX_ST_OK, $sformatf("class 4 frame %0d", i));
    for (int i = 0; i < 20_000 && tb_top.pcs_tx.busy_words == busy; i++) @(posedge clk);
    if (tb_top.pcs_tx.busy_words == busy) fail("no class 4 frame reached the wire");
    qbv_wait_until(ns_after(qbv_now(), 200));
    qbv_gates_write(8'hCF, close);
    qbv_wait_until(ns_after(close, 3_000));

    // Those frames take longer than the 4,096 ns to the close, so the last must still wait
    seen = tb_top.pcs_tx.frames.size() - seen;
    $display("%s: %0d of %0d class 4 frames sent before the gate closed", name, seen, count);
    if (seen >= count) fail($sformatf("all %0d class 4 frames left, though the last cannot end before the close", count));
    qbv_gates_write(8'hFF, close);

    // Clearing class 4 1 us after class 5 moves the close of both. Setting class 4 again keeps
    // it open, and class 5 closes at the moved time.
    t0 = ns_after(qbv_now(), 10_000);
    qbv_send(5, 1'b1, ns_after(t0, 4_800), 300, 1'b0, 0, f, TX_ST_OK, "class 5 after the first close time, before the moved one");
    qbv_send(5, 1'b1, ns_after(t0, 7_000), 300, 1'b0, 0, f, TX_ST_GATE, "class 5 after the moved close");
    qbv_wait_until(ns_after(t0, 200));
    qbv_gates_write(8'hDF, close);
    qbv_wait_until(ns_after(t0, 1_200));
    qbv_gates_write(8'hCF, close);
    qbv_wait_until(ns_after(t0, 2_000));
    qbv_gates_write(8'hDF, close);
    qbv_wait_until(ns_after(t0, 8_000));
    for (int i = 0; i < 2; i++) qbv_send(4, 1'b0, '0, 500, 1'b0, 0, f, TX_ST_OK, $sformatf("class 4 kept open, frame %0d", i));
    qbv_check_all();
    qbv_check_oper("no list");
  endtask

  // After a cancel or replace of a change whose time is known, every gate reads closed in the
  // reports of cycles w + 3 to w + 7, which the releases of cycles w + 13 to w + 17 use. Each
  // round places a launch-time frame of a class that the running list keeps open at a release
  // cycle near that span, and both edges of the span must be reached from both sides, once
  // with an admin write and once with a replacing commit.
  task automatic test_gcl_cancel_closed();
    mtime_t change;
    ul_gate_list running;
    longint targets[8] = '{12, 13, 17, 18, 11, 15, 19, 14};
    int hits[string];
    longint lag;
    int misses;
    logic [31:0] status;
    set_memory_random(0);
    qbv_start();
    qbv_rate_from_plusarg();
    qbv_ring(6, 1'b1, 1'b1);

    // Class 6 open throughout the running list
    running = qbv_list(round_us(ns_after(qbv_now(), 10_000)), 10_000, '{8'h40}, '{10_000});
    qbv_install(running, change);
    qbv_wait_change(change);

    // Cycles from the planned cycle to the write handshake, refined each round. A round whose
    // write missed its target is run again, up to twice.
    lag = 4;
    misses = 0;
    for (int round = 0; round < 2 * $size(targets); round++) begin
      ul_gate_list next;
      mtime_t pending_change;
      mtime_t launch;
      longint target;
      longint planned;
      longint release_cycle;
      longint sfd_cycle;
      longint offset;
      int lane;
      bit replace;
      string kind;
      string write_name;
      qbv_frame f;
      mtime_t ahead;
      bit waits;
      logic [1:0] resp;
      target = targets[round % $size(targets)];
      replace = round >= $size(targets);

      // Name the write with plain assignments, because a choice between two string literals of
      // different lengths is padded on the left by some simulators
      if (replace) begin
        kind = "replace";
        write_name = "replacing commit";
      end else begin
        kind = "cancel";
        write_name = "admin write";
      end

      // A change 60 us ahead, whose time is known long before the write and which is not locked
      next = qbv_list(round_us(ns_after(qbv_now(), 60_000)), 10_000, '{8'h00, 8'h40}, '{5_000, 5_000});
      qbv_install(next, pending_change);
      qbv_wait_until(ns_after(qbv_now(), 3_000));
      tb_top.sw.csr_write(REG_GCL_STATUS, 32'(1 << GCL_STATUS_CANCELLED));

      // Plan the write and a class 6 release target cycles after it, on a valid word
      planned = tb_top.cycle + 1_200;
      release_cycle = planned + lag + target;
      while (!word_valid(release_cycle + longint'(TX_LATENCY), rate10, tb_top.pcs_tx.phase0)) begin
        planned++;
        release_cycle++;
      end
      launch = position_sfd(clock_model, release_cycle + longint'(TX_LATENCY), 7, rate10);
      qbv_send(6, 1'b1, launch, 100, 1'b0, 0, f, -1,
               $sformatf("round %0d, release aimed %0d cycles after the %s", round, target, write_name));
      while (tb_top.cycle < planned) @(posedge clk);

      // Cancel with an admin write, or replace with a commit of the same list
      if (replace) begin
        tb_top.csr.write(REG_GCL_COMMIT, 1, resp);
        if (resp !== AXI_RESP_OKAY) fail($sformatf("GCL_COMMIT returned %0d", resp));
        ahead = clock_model.now(tb_top.csr.write_cycle + QBV_COMMIT_DELAY + AHEAD_CYCLES);
        void'(qbv_sched.commit(next, ahead, tb_top.csr.write_cycle, waits));
      end else begin
        tb_top.csr.write(REG_GCL_ADMIN_GATES, 32'h0, resp);
        ahead = clock_model.now(tb_top.csr.write_cycle + QBV_CANCEL_DELAY + AHEAD_CYCLES);
        if (!qbv_sched.cancel(ahead, tb_top.csr.write_cycle)) fail("the model cancelled nothing at the admin write");
      end
      lag = tb_top.csr.write_cycle - planned;

      // Judge the round by the cycle the write actually completed in
      launch_position(clock_model, launch, rate10, tb_top.pcs_tx.phase0, sfd_cycle, lane);
      offset = sfd_cycle - longint'(TX_LATENCY) - tb_top.csr.write_cycle;
      hits[$sformatf("%s %0d", kind, offset)]++;
      $display("%s: round %0d, %s written in cycle %0d, class 6 position released %0d cycles later", name, round,
               write_name, tb_top.csr.write_cycle, offset);
      qbv_wait_until(ns_after(launch, 1_000));
      tb_top.sw.csr_read(REG_GCL_STATUS, status);
      if (status[GCL_STATUS_CANCELLED] == replace || !status[GCL_STATUS_PENDING] == replace) begin
        fail($sformatf("round %0d: GCL_STATUS %08h after the %s", round, status, write_name));
      end
      tb_top.sw.csr_write(REG_GCL_STATUS, 32'(1 << GCL_STATUS_CANCELLED));
      tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, '1);
      if (offset != target && misses < 2) begin
        misses++;
        round--;
      end else begin
        misses = 0;
      end
    end

    // Drop the change that the last replacing commit left pending
    qbv_load(running);
    qbv_wait_until(ns_after(qbv_now(), 2_000));
    qbv_check_all();
    qbv_check_oper("after the cancels and replaces");

    // Both edges of the closed reports, from both sides, for both kinds of write
    begin
      string kinds[2];
      longint edges[4];
      kinds = '{"cancel", "replace"};
      edges = '{QBV_REPORT_AGE + GCL_DISTURB_FIRST - 1, QBV_REPORT_AGE + GCL_DISTURB_FIRST,
                QBV_REPORT_AGE + GCL_DISTURB_LAST, QBV_REPORT_AGE + GCL_DISTURB_LAST + 1};
      foreach (kinds[k]) begin
        foreach (edges[e]) begin
          if (!hits.exists($sformatf("%s %0d", kinds[k], edges[e]))) begin
            fail($sformatf("no class 6 position was released %0d cycles after a %s write", edges[e], kinds[k]));
          end
        end
      end
    end
  endtask

  // Review case U2: while no list runs, a step or set leaves every open admin gate open, so
  // launch-time frames due just after the new time ahead are sent at their positions. Frames
  // the step jumps over complete as LATE, and a class whose admin gate is closed as GATE.
  // With +slew each round first starts a slew that still runs when the step or set comes.
  task automatic test_gcl_nolist_step();
    string kinds[$];
    longint values[$];
    longint offsets[$];
    longint offsets_forward[9] = '{10, 14, 17, 20, 23, 27, 33, 45, 60};
    longint offsets_back[6] = '{12, 16, 20, 26, 33, 50};
    longint offsets_set[6] = '{10, 15, 20, 26, 33, 50};
    qbv_frame opened[$];
    int adjust_index[$];
    mtime_t close;
    longint write_lag;
    int in_window[string];
    bit slew;
    slew = $test$plusargs("slew");
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);
    qbv_ring(5, 1'b1, 1'b1);
    qbv_ring(4, 1'b1, 1'b1);
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    qbv_rate_from_plusarg();

    // Open classes 6 and 4, close class 5
    qbv_gates_write(8'h50, close);
    qbv_wait_until(ns_after(close, 1_000));

    // Forward step, backward step and set, each with the class 6 frame at several distances
    // from the new time ahead
    foreach (offsets_forward[i]) begin
      kinds.push_back("step");
      values.push_back(40);
      offsets.push_back(offsets_forward[i]);
    end
    foreach (offsets_back[i]) begin
      kinds.push_back("step");
      values.push_back(-20);
      offsets.push_back(offsets_back[i]);
    end
    foreach (offsets_set[i]) begin
      kinds.push_back("set");
      values.push_back(2_000);
      offsets.push_back(offsets_set[i]);
    end

    // Cycles from the start of the adjustment call to its write handshake, refined each round
    write_lag = 4;
    foreach (kinds[round]) begin
      mtime_t write_at;
      mtime_t ahead;
      longint predicted;
      longint called;
      string label;
      qbv_frame f;
      qbv_frame g;

      // Start the slew before the prediction, so that the clock model holds it
      if (slew) begin
        qbv_adjust("slew", (round % 2 == 0) ? QBV_NOLIST_SLEW_NS : -QBV_NOLIST_SLEW_NS, QBV_NOLIST_SLEW_CYCLES);
      end
      write_at = ns_after(qbv_now(), 5_000);

      // Predict the new time ahead, taking the write to reach time ahead 10 cycles after its
      // handshake on the idle wire
      predicted = clock_model.cycle_before(write_at) + 1 + write_lag;
      if (kinds[round] == "set") begin
        ahead = ns_after(clock_model.now(predicted - write_lag), values[round]);
        ahead = {ahead[95:32], 32'h0};
      end else begin
        ahead = ns_after(clock_model.now(predicted + ADJUST_DELAY + AHEAD_CYCLES), values[round]);
      end
      label = $sformatf("round %0d, %s %0d", round, kinds[round], values[round]);

      // Post the frames: class 6 near the new time ahead, class 4 where the jump passes over
      // it, class 5 behind its closed gate. A class 6 position decided up to 10 cycles after
      // the change completes as LATE, which reaches about 18 ns at 10 Gb/s.
      qbv_send(6, 1'b1, ns_after(ahead, offsets[round]), 100, 1'b0, 0, f,
               (offsets[round] >= 20) ? TX_ST_OK : -1,
               $sformatf("%s: class 6 due %0d ns after the new time ahead", label, offsets[round]));
      opened.push_back(f);
      if (values[round] > 0) begin
        qbv_send(4, 1'b1, ns_after(ahead, (kinds[round] == "set") ? -500 : -20), 100, 1'b0, 0, g,
                 TX_ST_LATE, $sformatf("%s: class 4 jumped over", label));
      end
      qbv_send(5, 1'b1, ns_after(ahead, 100), 100, 1'b0, 0, g, TX_ST_GATE,
               $sformatf("%s: class 5 behind its closed gate", label));

      // Adjust the clock with the frames waiting and receive traffic across the change
      qbv_wait_until(ns_after(write_at, -500));
      qbv_rx_load(rate10 ? 20 : 40);
      qbv_wait_until(write_at);
      called = tb_top.cycle;
      $display("%s: %s with launch-time frames waiting, predicted new time ahead %s", name, label,
               mtime_str(ahead));
      qbv_adjust(kinds[round], values[round]);
      adjust_index.push_back(qbv_adjustments.size() - 1);
      if (kinds[round] == "step") write_lag = tb_top.csr.write_cycle - called;
      qbv_wait_until(ns_after(qbv_now(), 3_000));
    end
    qbv_check_all();

    // Distance of every class 6 frame from the new time ahead, with the cycle the timestamps
    // gave the adjustment
    foreach (opened[i]) begin
      qbv_adjustment a;
      mtime_t ahead;
      real distance;
      a = qbv_adjustments[adjust_index[i]];
      ahead = clock_model.now(a.ahead_cycle + AHEAD_CYCLES);
      distance = units_to_ns(mtime_diff(opened[i].post.launch_time, ahead));
      $display("%s: %s %0d reached time ahead in cycle %0d, class 6 due %.2f ns after it completed %s",
               name, a.kind, a.value, a.ahead_cycle, distance, status_name(opened[i].post.status));
      if (opened[i].post.status == TX_ST_OK && distance >= 13.0 && distance <= 33.0) begin
        in_window[$sformatf("%s %0d", a.kind, a.value)]++;
      end
    end

    // The window of the review finding must have been hit after every kind of change
    foreach (kinds[round]) begin
      string key;
      key = $sformatf("%s %0d", kinds[round], values[round]);
      if (!in_window.exists(key)) begin
        fail($sformatf("no class 6 frame due 13 to 33 ns after the new time ahead of a %s was sent", key));
        in_window[key] = -1;
      end
    end
  endtask

  // Review case T6: launch-time frames due after a pending change reach the head before it. The
  // longest window is the larger of the old and the new list's until the change, and the new
  // list's from then on.
  task automatic test_gcl_swap_toolong_launch();
    mtime_t change;
    mtime_t swap;
    ul_gate_list old_list;
    ul_gate_list new_list;
    set_memory_random(0);
    qbv_start();
    qbv_ring(6, 1'b1, 1'b1);

    for (int round = 0; round < 3; round++) begin
      qbv_frame f;
      case (round)
        // Class 6 has a 300 ns window, then none at all, and the new list opens it for 20 us
        0: old_list = qbv_list(round_us(ns_after(qbv_now(), 15_000)), 10_000, '{8'h40, 8'h00}, '{300, 9_700});
        1: old_list = qbv_list(round_us(ns_after(qbv_now(), 15_000)), 10_000, '{8'h00}, '{10_000});
        // Class 6 open 9 us of 10, and the new list opens it for 300 ns only
        default: old_list = qbv_list(round_us(ns_after(qbv_now(), 15_000)), 10_000, '{8'h40, 8'h00}, '{9_000, 1_000});
      endcase
      qbv_install(old_list, change);
      qbv_wait_change(change);
      if (round < 2) new_list = qbv_list(round_us(ns_after(qbv_now(), 30_000)), 25_000, '{8'h40, 8'h00}, '{20_000, 5_000});
      else new_list = qbv_list(round_us(ns_after(qbv_now(), 30_000)), 10_000, '{8'h40, 8'h00}, '{300, 9_700});
      qbv_install(new_list, swap);

      // Posted once the pending list's windows are known
      qbv_wait_until(ns_after(qbv_now(), 2_000));
      if (round < 2) begin
        qbv_send(6, 1'b1, ns_after(swap, 1_000), 1500, 1'b0, 0, f, TX_ST_OK, $sformatf("round %0d: 1 us after the change", round));
        qbv_send(6, 1'b1, ns_after(swap, 4_000), 1500, 1'b0, 0, f, TX_ST_OK, $sformatf("round %0d: 4 us after the change", round));
        qbv_send(6, 1'b1, ns_after(swap, 19_700), 1500, 1'b0, 0, f, TX_ST_GATE, $sformatf("round %0d: across the close", round));
      end else begin
        qbv_send(6, 1'b1, ns_after(swap, 100), 1500, 1'b0, 0, f, TX_ST_TOO_LONG, "round 2: longer than the new window");
        qbv_send(6, 1'b1, ns_after(swap, 10_000 + 100), 1500, 1'b0, 0, f, TX_ST_TOO_LONG, "round 2: a cycle later");
        qbv_send(6, 1'b1, launch_for_start(ns_after(swap, 2 * 10_000 + 50)), 200, 1'b0, 0, f, TX_ST_OK, "round 2: fits the new window");
      end
      qbv_wait_until(ns_after(swap, 22_000));
      qbv_check_oper($sformatf("round %0d, after the change", round));
    end
    qbv_check_all();
  endtask

  // Pages of the page store that frames without a completion can hold
  function automatic int qbv_pages_outstanding();
    int n;
    n = 0;
    foreach (qbv_frames[i]) if (!qbv_frames[i].post.done) n += qbv_frames[i].post.frame.size() / 256 + 1;
    return n;
  endfunction

  // Frames of a class without a completion yet
  function automatic int qbv_outstanding(int cls);
    int n;
    n = 0;
    foreach (qbv_frames[i]) if (qbv_frames[i].post.cls == cls && !qbv_frames[i].post.done) n++;
    return n;
  endfunction

  // A random list that the list check accepts
  function automatic ul_gate_list qbv_random_list();
    ul_gate_list l;
    do l = qbv_random_shape(); while (l.refusal() != LIST_ACCEPTED);
    return l;
  endfunction

  // A random list: 1 to 128 entries, cycle 1 us to 1 ms, some entries shorter than a frame
  function automatic ul_gate_list qbv_random_shape();
    ul_gate_list l;
    int length;
    longint unsigned cycle_ns;
    int shape;
    int share[NUM_CLASSES];
    shape = int'($urandom_range(3));
    case (shape)
      0: cycle_ns = 1_000 + longint'($urandom_range(9_000));
      1: cycle_ns = 10_000 + longint'($urandom_range(90_000));
      2: cycle_ns = 100_000 + longint'($urandom_range(900_000));
      default: cycle_ns = 1_000 + longint'($urandom_range(999_000));
    endcase
    length = 1 + int'($urandom_range(127));
    if ($urandom_range(2) == 0) length = 1 + int'($urandom_range(7));
    l = new();
    l.cycle_ns = cycle_ns;
    l.length = length;
    l.extension_ns = ($urandom_range(1) == 0) ? 0 : longint'($urandom_range(int'(cycle_ns)));
    // Each class is open in a share of the entries: always, mostly, half or rarely. A gated
    // launch-time class is never open always, so that it has openings to launch at.
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int shares[4] = '{100, 90, 50, 20};
      share[c] = shares[$urandom_range(3)];
      if (launch_enabled[c] && qbv_enabled[c]) share[c] = shares[1 + $urandom_range(2)];
    end
    for (int n = 0; n < length; n++) begin
      logic [7:0] g;
      longint unsigned mean;
      for (int c = 0; c < NUM_CLASSES; c++) g[c] = int'($urandom_range(99)) < share[c];
      l.gates[n] = g;
      mean = cycle_ns / longint'(length);
      l.interval_ns[n] = ($urandom_range(4) == 0) ? GCL_ENTRY_MIN_NS + longint'($urandom_range(600))
                       : GCL_ENTRY_MIN_NS + longint'($urandom_range(int'(2 * mean)));
    end
    // The base is a future time on the microsecond grid, or a past one on an odd grid whose
    // first boundary after the commit is as near, so that no run waits a whole long cycle
    l.base = round_us(ns_after(qbv_now(), 30_000 + longint'($urandom_range(20_000))));
    if ($urandom_range(3) == 0) begin
      longint unsigned target;
      target = (l.base >> 32) + longint'($urandom_range(999));
      l.base = mtime_of_ns(target - (target / cycle_ns) * cycle_ns);
    end
    return l;
  endfunction
