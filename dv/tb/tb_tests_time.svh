// Time pin and reset tests

  // Tests of this group, one process each
  `TB_TEST(time_capture)
  `TB_TEST(time_pps)
  `TB_TEST(time_periodic)
  `TB_TEST(hard_reset_pins)
  `TB_TEST(tx_soft_reset_pins)
  `TB_TEST(rx_soft_reset_pins)
  `TB_TEST(time_pins_traffic)

  // Cycles after a PHC_CTRL write in which an enable may still be on its way
  localparam longint PIN_ENABLE_CYCLES = 40;
  // Mismatching cycles reported in full per pin
  localparam int PIN_REPORT_LIMIT = 6;
  localparam longint PIN_FOREVER = 64'h7FFF_FFFF_FFFF_FFFF;
  // Cycles from an edge's sampling cycle s until the capture registers show it
  localparam int CAPTURE_SHOW_CYCLES = 2;
  // Cycles the scheduler may hold an adjustment beyond w + 10
  localparam longint ADJUST_HOLD_MAX = 645;
  // Cycles after a held step by which its settling has surely ended
  localparam longint STEP_SETTLED_CYCLES = ADJUST_DELAY + AHEAD_CYCLES + ADJUST_HOLD_MAX + 400;

  ul_pin_model pin_model;
  logic [31:0] phc_ctrl_shadow;
  longint unsigned pps_width_shadow;
  mtime_t per_start_shadow[2];
  longint unsigned per_period_shadow[2];
  longint unsigned per_width_shadow[2];
  logic [31:0] per_start_sec_h_shadow[2];
  int pin_edge_first;
  int captures_checked;

  // A rate change may reach time ahead later than w + 10, so its delay is measured by a time
  // read and used for rates and slews. Steps are modelled at w + 10, which the captures across
  // steps check.
  longint adjust_extra;
  longint adjust_extra_seen[longint];

  // ---------------------------------------------------------------------
  // Set-up and register helpers
  // ---------------------------------------------------------------------
  task automatic time_start();
    start();
    pins_forget(0);
    captures_checked = 0;
    adjust_extra = 0;
    adjust_extra_seen.delete();

    // Measure the adjustment delay with a rate change there and back
    time_rate(1_000_000);
    time_rate(0);
  endtask

  // Model and register copies as after a hard reset, edges logged from an index on
  function automatic void pins_forget(int first_edge);
    pin_model = new(clock_model);
    phc_ctrl_shadow = '0;
    pps_width_shadow = PHC_PPS_WIDTH_RESET;
    for (int n = 0; n < 2; n++) begin
      per_start_shadow[n] = '0;
      per_period_shadow[n] = 0;
      per_width_shadow[n] = 0;
      per_start_sec_h_shadow[n] = '0;
    end
    pin_edge_first = first_edge;
  endfunction

  function automatic mtime_t time_now();
    return clock_model.now(tb_top.cycle);
  endfunction

  function automatic bit per_in_range(int n);
    return per_start_shadow[n][95:32] % NS_PER_SEC < NS_PER_SEC && per_start_sec_h_shadow[n] <= 1
           && per_width_shadow[n] >= PHC_PIN_MIN_NS
           && per_period_shadow[n] >= per_width_shadow[n] + PHC_PIN_MIN_NS;
  endfunction

  // Write PHC_CTRL and tell the pin model which outputs were switched
  task automatic phc_ctrl_write(logic [31:0] value);
    longint w;
    logic [31:0] changed;
    tb_top.sw.csr_write(REG_PHC_CTRL, value);
    w = tb_top.csr.write_cycle;
    changed = value ^ phc_ctrl_shadow;
    if (changed[PHC_CTRL_PPS_EN]) begin
      if (value[PHC_CTRL_PPS_EN]) pin_model.pps_enable(w, PIN_FOREVER, pps_width_shadow);
      else pin_model.close_span(PIN_PPS, w);
      pin_model.mask(PIN_PPS, w - 1, w + PIN_ENABLE_CYCLES);
    end
    for (int n = 0; n < 2; n++) begin
      if (!changed[PHC_CTRL_PER0_EN + n]) continue;
      if (value[PHC_CTRL_PER0_EN + n]) begin
        if (per_in_range(n)) begin
          pin_model.periodic_enable(n, w, PIN_FOREVER, per_start_shadow[n], per_period_shadow[n],
                                    per_width_shadow[n]);
        end
      end else begin
        pin_model.close_span(PIN_PERIODIC0 + n, w);
        pin_model.mask(PIN_PERIODIC0 + n, w - 1, w + PIN_ENABLE_CYCLES);
      end
    end
    phc_ctrl_shadow = value;
  endtask

  task automatic pps_width_write(longint unsigned width, logic [1:0] expect_resp = AXI_RESP_OKAY);
    tb_top.sw.csr_write(REG_PHC_PPS_WIDTH_NS, 32'(width), expect_resp);
    if (expect_resp == AXI_RESP_OKAY) pps_width_shadow = width;
  endtask

  // Settings of a periodic output, written while it is disabled
  task automatic periodic_write(int n, mtime_t start_time, longint unsigned period_ns,
                                longint unsigned width_ns);
    ptp_time_t p;
    logic [15:0] base;
    p = ptp_of_mtime(start_time);
    base = n == 0 ? REG_PHC_PER0_START_NS : REG_PHC_PER1_START_NS;
    tb_top.sw.csr_write_list('{base, base + 16'h4, base + 16'h8, base + 16'hC, base + 16'h10},
                             '{32'(p.ns), p.sec[31:0], 32'(p.sec[47:32]), 32'(period_ns),
                               32'(width_ns)});
    per_start_shadow[n] = drop_fraction(start_time);
    per_start_sec_h_shadow[n] = 32'(p.sec[47:32]);
    per_period_shadow[n] = period_ns;
    per_width_shadow[n] = width_ns;
  endtask

  // Cycle in which time now shows an adjustment written in cycle w
  function automatic longint now_cycle_of(longint w, bit step = 0);
    return clock_model.apply_cycle(step ? w : w + adjust_extra);
  endfunction

  task automatic adjust_write(logic [15:0] addr, longint value, output longint w);
    logic [1:0] resp;
    tb_top.csr.write(addr, 32'(value), resp);
    w = tb_top.csr.write_cycle;
    if (resp !== AXI_RESP_OKAY) fail($sformatf("adjustment write of %0d to %04h returned %0d", value, addr, resp));
    if (tb_top.csr.b_cycle < now_cycle_of(w)) begin
      fail($sformatf("adjustment response in cycle %0d, before the change reaches time now in cycle %0d",
                     tb_top.csr.b_cycle, now_cycle_of(w)));
    end
  endtask

  // Steps, with the cycle in which time now shows a step handed to the pin model
  task automatic time_step(longint ns);
    longint w;
    adjust_write(REG_PHC_STEP_NS, ns, w);
    clock_model.write_step(w, ns);
    pin_model.step_at(now_cycle_of(w, 1'b1));
    $display("%s: step %0d ns reaches time now in cycle %0d, time %s", name, ns,
             now_cycle_of(w, 1'b1), mtime_str(clock_model.now(now_cycle_of(w, 1'b1))));
  endtask

  // Set the clock with PHC_CTRL.SET, the enables kept; a set is handled as a step
  task automatic time_set(mtime_t value);
    longint w;
    ptp_time_t p;
    p = ptp_of_mtime(value);
    tb_top.sw.csr_write_list('{REG_PHC_SET_FRAC, REG_PHC_SET_NS, REG_PHC_SET_SEC_L, REG_PHC_SET_SEC_H},
                             '{p.frac, 32'(p.ns), p.sec[31:0], 32'(p.sec[47:32])});
    adjust_write(REG_PHC_CTRL, longint'(phc_ctrl_shadow | (32'(1) << PHC_CTRL_SET)), w);
    clock_model.write_set(w, p);
    pin_model.step_at(now_cycle_of(w, 1'b1));
    $display("%s: set to %s reaches time now in cycle %0d", name, mtime_str(value), now_cycle_of(w, 1'b1));
  endtask

  // A set with SET_NS of 10^9 is refused, and the enables of its write are not taken
  task automatic time_set_refused();
    logic [31:0] value;
    tb_top.sw.csr_write(REG_PHC_SET_NS, NS_PER_SEC);
    tb_top.sw.csr_write(REG_PHC_CTRL, 32'(1) << PHC_CTRL_SET, AXI_RESP_SLVERR);
    tb_top.sw.csr_read(REG_PHC_CTRL, value);
    if (value != phc_ctrl_shadow) fail($sformatf("PHC_CTRL %08h after a refused set, %08h before", value, phc_ctrl_shadow));
    check_time_read();
  endtask

  task automatic time_rate(longint ppb);
    longint w;
    ul_clock_model::segment_t segments[$];
    ul_clock_model::slew_t slews[$];
    mtime_t value;
    longint first;
    longint last;
    segments = clock_model.segments;
    slews = clock_model.slews;
    adjust_write(REG_PHC_ADJ_PPB, ppb, w);
    clock_model.write_incr(w + adjust_extra, incr_of_ppb(ppb));
    tb_top.sw.phc_read(value, first, last);
    if (value != clock_model.now(first + 1)) begin
      longint found;
      found = -1;
      for (longint extra = 0; extra <= 660 && found < 0; extra++) begin
        clock_model.segments = segments;
        clock_model.slews = slews;
        clock_model.write_incr(w + extra, incr_of_ppb(ppb));
        if (value == clock_model.now(first + 1)) found = extra;
      end
      if (found > ADJUST_HOLD_MAX) begin
        fail($sformatf("rate %0d ppb reached time now %0d cycles after the write, the hold allows %0d",
                       ppb, ADJUST_DELAY + found + AHEAD_CYCLES, ADJUST_DELAY + ADJUST_HOLD_MAX + AHEAD_CYCLES));
      end
      if (found < 0) begin
        clock_model.segments = segments;
        clock_model.slews = slews;
        clock_model.write_incr(w + adjust_extra, incr_of_ppb(ppb));
        fail($sformatf("rate %0d ppb: time read %s matches no cycle of change, model %s", ppb,
                       mtime_str(value), mtime_str(clock_model.now(first + 1))));
      end else begin
        adjust_extra = found;
      end
    end
    if (!adjust_extra_seen.exists(adjust_extra)) begin
      adjust_extra_seen[adjust_extra] = 1;
      $display("%s: an adjustment written in cycle w reaches time now in cycle w + %0d", name,
               ADJUST_DELAY + adjust_extra + AHEAD_CYCLES);
    end
    $display("%s: rate %0d ppb from cycle %0d", name, ppb, now_cycle_of(w));
  endtask

  task automatic time_slew(longint ns, int unsigned cycles);
    longint w;
    tb_top.sw.csr_write(REG_PHC_SLEW_CYCLES, cycles);
    adjust_write(REG_PHC_SLEW_NS, ns, w);
    clock_model.write_slew(w + adjust_extra, ns, longint'(cycles));
    $display("%s: slew %0d ns over %0d cycles from cycle %0d", name, ns, cycles, now_cycle_of(w));
  endtask

  // Step so that time now is a little before a target, within the given margin
  task automatic time_step_to(mtime_t target);
    mtime_t expected;
    longint lead;
    lead = 60;
    expected = clock_model.now(now_cycle_of(tb_top.cycle) + lead);
    time_step(mtime_diff(target, expected) >>> 32);
  endtask

  task automatic time_wait_until(mtime_t t);
    while (time_now() < t) @(posedge clk);
  endtask

  // Read a 64-bit counter, low word first
  task automatic time_counter(int index, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    tb_top.sw.csr_read(REG_COUNTERS + 16'(8 * index), low);
    tb_top.sw.csr_read(REG_COUNTERS + 16'(8 * index + 4), high);
    value = {high, low};
  endtask

  // ---------------------------------------------------------------------
  // Pin checks
  // ---------------------------------------------------------------------
  // Compare the logged level of every pin in cycles from..to with the model
  function automatic void pins_check(longint from, longint to, string what);
    void'(pins_compare(from, to, what, 1'b0));
  endfunction

  // The same, returning the number of cycles that differ; quiet reports nothing
  function automatic int pins_compare(longint from, longint to, string what, bit quiet);
    int total;
    logic level[PIN_COUNT];
    bit logged[PIN_COUNT];
    int bad[PIN_COUNT];
    int highs[PIN_COUNT];
    int k;
    foreach (level[p]) begin
      level[p] = 1'bx;
      logged[p] = 1'b0;
      bad[p] = 0;
      highs[p] = 0;
    end
    k = pin_edge_first;
    for (longint c = 0; c <= to; c++) begin
      while (k < tb_top.pin_edges.size() && tb_top.pin_edges[k].cycle <= c) begin
        if (tb_top.pin_edges[k].cycle == c) begin
          if (tb_top.pin_edges[k].level === 1'b1 && level[tb_top.pin_edges[k].pin] === 1'b0) begin
            highs[tb_top.pin_edges[k].pin]++;
          end
          level[tb_top.pin_edges[k].pin] = tb_top.pin_edges[k].level;
          logged[tb_top.pin_edges[k].pin] = 1'b1;
        end
        k++;
      end
      if (c < from) continue;
      for (int p = 0; p < PIN_COUNT; p++) begin
        bit want;
        if (pin_model.masked(p, c)) continue;
        want = pin_model.expected(p, c);
        // A level that was never logged is a mismatch on either simulator
        if (!logged[p] || level[p] !== want) begin
          bad[p]++;
          if (!quiet && bad[p] <= PIN_REPORT_LIMIT) begin
            fail($sformatf("%s: %s in cycle %0d is %b, model %b (span of time now %s to %s)", what,
                           pin_name(p), c, level[p], want, mtime_str(clock_model.now(c)),
                           mtime_str(clock_model.now(c + 1))));
          end
        end
      end
    end
    total = 0;
    for (int p = 0; p < PIN_COUNT; p++) begin
      total += bad[p];
      if (quiet) continue;
      if (bad[p] > PIN_REPORT_LIMIT) fail($sformatf("%s: %s differs from the model in %0d cycles", what, pin_name(p), bad[p]));
      $display("%s: %s: %s checked in cycles %0d to %0d, %0d rising edges, %0d cycles differ", name,
               what, pin_name(p), from, to, highs[p], bad[p]);
    end
    return total;
  endfunction

  function automatic string pin_name(int p);
    case (p)
      PIN_PPS: return "pps_out";
      PIN_PERIODIC0: return "periodic_out[0]";
      default: return "periodic_out[1]";
    endcase
  endfunction

  // Rising edges of a pin logged from a cycle on
  function automatic int pin_rises(int pin, longint from);
    int n;
    n = 0;
    for (int k = pin_edge_first; k < tb_top.pin_edges.size(); k++) begin
      if (tb_top.pin_edges[k].pin == pin && tb_top.pin_edges[k].cycle >= from
          && tb_top.pin_edges[k].level === 1'b1) n++;
    end
    return n;
  endfunction

  // IRQ_SYS_CAUSE bits against an expectation, then clear them
  task automatic irq_sys_expect(int bit_index, bit want, string what);
    logic [31:0] cause;
    tb_top.sw.csr_read(REG_IRQ_SYS_CAUSE, cause);
    if (cause[bit_index] !== want) begin
      fail($sformatf("%s: IRQ_SYS_CAUSE %08h, bit %0d should be %0d", what, cause, bit_index, want));
    end
    tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, 32'(1) << bit_index);
  endtask

  // ---------------------------------------------------------------------
  // Captures
  // ---------------------------------------------------------------------
  // Random phase inside a cycle, away from the clock edge itself
  function automatic int random_phase();
    return 20 + int'($urandom_range(int'(CLK_PERIOD_PS) - 40));
  endfunction

  // Pulse a capture input so that the rising edge is sampled at the edge beginning cycle s, or
  // as soon as possible when s is 0; returns s
  task automatic capture_pulse(int pin, longint want, output longint s);
    longint low_cycle;
    if (want > 0) while (tb_top.cycle < want - 3) @(posedge clk);
    tb_top.capture_drive(pin, 1'b1, random_phase(), s);
    if (want > 0 && s != want) $display("%s: capture %0d meant for cycle %0d sampled in cycle %0d", name, pin, want, s);
    repeat (2 + $urandom_range(3)) @(posedge clk);
    tb_top.capture_drive(pin, 1'b0, random_phase(), low_cycle);
    repeat (2) @(posedge clk);
  endtask

  // Read one capture and compare it with time now of its sampling cycle
  task automatic capture_check(int pin, longint s, string what, bit expect_overrun = 0,
                               mtime_t held = '0);
    logic [31:0] status;
    logic [31:0] ns;
    logic [31:0] sec_l;
    logic [31:0] sec_h;
    logic [15:0] base;
    ptp_time_t t;
    mtime_t got;
    mtime_t want;
    while (tb_top.cycle < s + CAPTURE_SHOW_CYCLES) @(posedge clk);
    base = pin == 0 ? REG_PHC_CAP0_NS : REG_PHC_CAP1_NS;
    tb_top.sw.csr_read(REG_PHC_CAP_STATUS, status);
    if (!status[PHC_CAP_STATUS_STRIDE * pin + PHC_CAP_STATUS_EVENT]) begin
      fail($sformatf("%s: capture %0d of the edge sampled in cycle %0d, CAP_STATUS %08h has no event",
                     what, pin, s, status));
    end
    if (status[PHC_CAP_STATUS_STRIDE * pin + PHC_CAP_STATUS_OVERRUN] !== expect_overrun) begin
      fail($sformatf("%s: capture %0d, CAP_STATUS %08h, overrun should be %0d", what, pin, status,
                     expect_overrun));
    end
    tb_top.sw.csr_read(base, ns);
    tb_top.sw.csr_read(base + 16'h4, sec_l);
    tb_top.sw.csr_read(base + 16'h8, sec_h);
    t.sec = {sec_h[15:0], sec_l};
    t.ns = ns[NS_W-1:0];
    t.frac = '0;
    got = mtime_of_ptp(t);
    want = expect_overrun ? held : drop_fraction(clock_model.now(s));
    captures_checked++;
    if (got != want) begin
      fail($sformatf("%s: capture %0d of the edge sampled in cycle %0d reads %s, model %s (%.2f cycles off)",
                     what, pin, s, mtime_str(got), mtime_str(want),
                     real'(mtime_diff(got, want)) / real'(INCR_NOMINAL)));
    end else begin
      $display("%s: %s: capture %0d in cycle %0d reads %s as the model", name, what, pin, s,
               mtime_str(got));
    end
    tb_top.sw.csr_write(REG_PHC_CAP_STATUS, 32'(3) << (PHC_CAP_STATUS_STRIDE * pin));
    irq_sys_expect(IRQ_SYS_CAPTURE0 + pin, 1'b1, what);
  endtask

  // No capture held for a pin
  task automatic capture_none(int pin, string what);
    logic [31:0] status;
    tb_top.sw.csr_read(REG_PHC_CAP_STATUS, status);
    if (status[PHC_CAP_STATUS_STRIDE * pin +: 2] != 0) begin
      fail($sformatf("%s: CAP_STATUS %08h shows a capture on input %0d", what, status, pin));
    end
  endtask

  // A few captures at random phases on either input
  task automatic capture_round(string what, int count);
    for (int i = 0; i < count; i++) begin
      longint s;
      int pin;
      pin = int'($urandom_range(1));
      repeat (5 + $urandom_range(200)) @(posedge clk);
      capture_pulse(pin, 0, s);
      capture_check(pin, s, what);
    end
  endtask

  // Captures on both inputs around the cycle c0 in which time now shows an adjustment, at
  // c0 + offset and c0 + offset + 1
  task automatic capture_across(string kind, longint value, longint offset);
    longint c0;
    longint s0;
    longint s1;
    fork
      begin
        if (kind == "step") time_step(value);
        else time_rate(value);
      end
      begin
        longint w;
        w = tb_top.csr.write_cycle;
        while (tb_top.csr.write_cycle == w) @(posedge clk);
        c0 = now_cycle_of(tb_top.csr.write_cycle, kind == "step");
        fork
          capture_pulse(0, c0 + offset, s0);
          capture_pulse(1, c0 + offset + 1, s1);
        join
      end
    join
    capture_check(0, s0, $sformatf("%s %0d", kind, value));
    capture_check(1, s1, $sformatf("%s %0d", kind, value));
    $display("%s: captures in cycles %0d and %0d around cycle %0d of the %s", name, s0, s1, c0, kind);
  endtask

  // Edges sampled a few cycles before and after the write that clears CAP0_EVENT. Whatever the
  // order, the edge is either held with EVENT set and no overrun, or reported as an overrun.
  task automatic capture_clear_race();
    longint lead;
    longint start_at;
    int loaded;
    int overrun;
    loaded = 0;
    overrun = 0;

    // Cycles from the call of a write to its data handshake, with the register block idle
    start_at = tb_top.cycle + 4;
    while (tb_top.cycle < start_at) @(posedge clk);
    tb_top.sw.csr_write(REG_IRQ_SYS_MASK, 0);
    lead = tb_top.csr.write_cycle - start_at;
    for (longint offset = -4; offset <= 4; offset++) begin
      longint s;
      longint s_new;
      longint w;
      logic [31:0] status;
      logic [31:0] ns;
      ptp_time_t want;
      capture_pulse(0, 0, s);
      repeat (8) @(posedge clk);
      start_at = tb_top.cycle + 20;
      fork
        begin
          while (tb_top.cycle < start_at) @(posedge clk);
          tb_top.sw.csr_write(REG_PHC_CAP_STATUS, 32'(1) << PHC_CAP_STATUS_EVENT);
          w = tb_top.csr.write_cycle;
        end
        capture_pulse(0, start_at + lead + offset, s_new);
      join
      repeat (4) @(posedge clk);
      tb_top.sw.csr_read(REG_PHC_CAP_STATUS, status);
      tb_top.sw.csr_read(REG_PHC_CAP0_NS, ns);
      if (w != start_at + lead) $display("%s: clear write landed in cycle %0d, not %0d", name, w, start_at + lead);
      if (status[PHC_CAP_STATUS_EVENT] && !status[PHC_CAP_STATUS_OVERRUN]) begin
        loaded++;
        want = ptp_of_mtime(clock_model.now(s_new));
        if (ns != 32'(want.ns)) begin
          fail($sformatf("edge sampled %0d cycles from the clear write: held capture %0d ns, model %0d",
                         s_new - w, ns, want.ns));
        end
      end else if (!status[PHC_CAP_STATUS_EVENT] && status[PHC_CAP_STATUS_OVERRUN]) begin
        overrun++;
      end else begin
        fail($sformatf("edge sampled %0d cycles from the clear write: CAP_STATUS %08h, the edge was lost",
                       s_new - w, status));
      end
      $display("%s: edge sampled %0d cycles from the clear write: CAP_STATUS %08h", name, s_new - w, status);
      tb_top.sw.csr_write(REG_PHC_CAP_STATUS, 32'h3);
      tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, 32'(1) << IRQ_SYS_CAPTURE0);
    end
    if (loaded == 0 || overrun == 0) fail($sformatf("the clear race saw %0d loads and %0d overruns, both outcomes expected", loaded, overrun));
  endtask

  task automatic test_time_capture();
    longint rates[3] = '{0, 1_000_000, -1_000_000};
    longint s;
    longint s_other;
    mtime_t held;
    logic [31:0] status;
    set_memory_random(0);
    time_start();
    phc_ctrl_write((1 << PHC_CTRL_CAP0_EN) | (1 << PHC_CTRL_CAP1_EN));
    capture_none(0, "after enable");
    capture_none(1, "after enable");

    // Random phases at each rate
    foreach (rates[r]) begin
      time_rate(rates[r]);
      check_time_read();
      capture_round($sformatf("rate %0d ppb", rates[r]), 8);
    end

    // During a forward and a backward slew
    time_slew(3000, 8000);
    capture_round("forward slew", 6);
    time_slew(-2000, 6000);
    capture_round("backward slew", 6);
    repeat (6000) @(posedge clk);
    check_time_read();

    // Across steps forward and back, and across a rate change
    capture_across("step", 5000, -1);
    capture_across("step", -5000, -2);
    capture_across("step", 1_000_000_000, 0);
    capture_across("step", -1_000_000_000, -1);
    capture_across("rate", 1_000_000, -1);
    capture_across("rate", 0, 0);
    check_time_read();

    // Both inputs in one cycle
    fork
      capture_pulse(0, tb_top.cycle + 10, s);
      capture_pulse(1, tb_top.cycle + 10, s_other);
    join
    if (s != s_other) fail($sformatf("both captures meant for one cycle were sampled in %0d and %0d", s, s_other));
    capture_check(0, s, "same cycle");
    capture_check(1, s_other, "same cycle");

    // A second edge before the first is read
    capture_pulse(0, 0, s);
    held = drop_fraction(clock_model.now(s));
    repeat (10) @(posedge clk);
    tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, 32'(1) << IRQ_SYS_CAPTURE0);
    capture_pulse(0, 0, s_other);
    capture_check(0, s_other, "overrun", 1'b1, held);
    capture_none(0, "overrun cleared");

    // Edges against the write that clears the event
    capture_clear_race();

    // Disabled input, and an input that is already high when it is enabled
    phc_ctrl_write(1 << PHC_CTRL_CAP1_EN);
    capture_pulse(0, 0, s);
    repeat (4) @(posedge clk);
    capture_none(0, "CAP0_EN clear");
    irq_sys_expect(IRQ_SYS_CAPTURE0, 1'b0, "CAP0_EN clear");
    tb_top.capture_drive(0, 1'b1, random_phase(), s);
    repeat (4) @(posedge clk);
    phc_ctrl_write((1 << PHC_CTRL_CAP0_EN) | (1 << PHC_CTRL_CAP1_EN));
    repeat (8) @(posedge clk);
    capture_none(0, "input high at enable");
    tb_top.capture_drive(0, 1'b0, random_phase(), s);
    repeat (4) @(posedge clk);
    capture_pulse(0, 0, s);
    capture_check(0, s, "after enable with input high");

    tb_top.sw.csr_read(REG_PHC_CAP_STATUS, status);
    if (status != 0) fail($sformatf("CAP_STATUS %08h at the end", status));
    foreach (adjust_extra_seen[extra]) begin
      if (extra != 0) begin
        fail($sformatf({"with the transmit side idle a rate change reached time now in cycle w + %0d, ",
                        "a step in w + %0d"}, ADJUST_DELAY + extra + AHEAD_CYCLES,
                       ADJUST_DELAY + AHEAD_CYCLES));
      end
    end
    $display("%s: %0d captures compared with the clock model", name, captures_checked);
    if (captures_checked < 40) fail($sformatf("only %0d captures were checked", captures_checked));
  endtask

  // ---------------------------------------------------------------------
  // PPS
  // ---------------------------------------------------------------------
  localparam longint unsigned PPS_TEST_WIDTH = 5000;

  // Let a second boundary pass and check the interrupt cause it leaves
  task automatic pps_cross(mtime_t boundary, bit expect_pulse, string what);
    time_wait_until(mtime_add(boundary, longint'(PPS_TEST_WIDTH + 2000) <<< 32));
    irq_sys_expect(IRQ_SYS_PPS, expect_pulse, what);
    $display("%s: %s passed %s", name, what, mtime_str(boundary));
  endtask

  task automatic test_time_pps();
    logic [31:0] value;
    mtime_t second;
    longint check_end;
    set_memory_random(0);
    time_start();

    // Width register range and refusal while enabled
    tb_top.sw.csr_read(REG_PHC_PPS_WIDTH_NS, value);
    if (value != PHC_PPS_WIDTH_RESET) fail($sformatf("PPS_WIDTH_NS reads %0d after reset", value));
    pps_width_write(PHC_PIN_MIN_NS - 1, AXI_RESP_SLVERR);
    pps_width_write(PHC_PPS_WIDTH_MAX + 1, AXI_RESP_SLVERR);
    pps_width_write(PHC_PPS_WIDTH_MAX);
    pps_width_write(PPS_TEST_WIDTH);
    phc_ctrl_write(1 << PHC_CTRL_PPS_EN);
    pps_width_write(4000, AXI_RESP_SLVERR);
    tb_top.sw.csr_read(REG_PHC_PPS_WIDTH_NS, value);
    if (value != PPS_TEST_WIDTH) fail($sformatf("PPS_WIDTH_NS reads %0d after a refused write", value));

    // Second 1 at the nominal rate
    second = SECOND_UNITS;
    time_step_to(mtime_add(second, -(longint'(20_000) <<< 32)));
    // The enable fell in the first microseconds of second 0, so that pulse may have set the cause
    tb_top.sw.csr_write(REG_IRQ_SYS_CAUSE, 32'(1) << IRQ_SYS_PPS);
    repeat (200) @(posedge clk);
    irq_sys_expect(IRQ_SYS_PPS, 1'b0, "before second 1");
    pps_cross(second, 1'b1, "nominal rate");

    // Backward step into the pulse repeats the rest of it
    time_step_to(mtime_add(second, longint'(2_000) <<< 32));
    pps_cross(second, 1'b1, "backward step into the pulse");

    // Forward step over second 2 lands after its pulse, over second 3 inside it
    time_step_to(mtime_add(2 * second, -(longint'(3_000) <<< 32)));
    time_step(10_000);
    pps_cross(2 * second, 1'b0, "forward step over the pulse");
    time_step_to(mtime_add(3 * second, -(longint'(1_000) <<< 32)));
    time_step(2_500);
    pps_cross(3 * second, 1'b1, "forward step into the pulse");

    // At +1000 and -1000 ppm
    time_rate(1_000_000);
    time_step_to(mtime_add(4 * second, -(longint'(10_000) <<< 32)));
    pps_cross(4 * second, 1'b1, "+1000 ppm");
    time_rate(-1_000_000);
    time_step_to(mtime_add(5 * second, -(longint'(10_000) <<< 32)));
    pps_cross(5 * second, 1'b1, "-1000 ppm");
    time_rate(0);

    // Slews across the boundary and across the end of the pulse
    time_step_to(mtime_add(6 * second, -(longint'(4_000) <<< 32)));
    time_slew(3_000, 3_000);
    pps_cross(6 * second, 1'b1, "forward slew");
    time_step_to(mtime_add(7 * second, -(longint'(3_000) <<< 32)));
    time_slew(-2_000, 4_000);
    pps_cross(7 * second, 1'b1, "backward slew");

    // Width at its smallest
    phc_ctrl_write(0);
    pps_width_write(PHC_PIN_MIN_NS);
    phc_ctrl_write(1 << PHC_CTRL_PPS_EN);
    time_step_to(mtime_add(8 * second, -(longint'(3_000) <<< 32)));
    pps_cross(8 * second, 1'b1, "width 4 ns");
    pps_width_write(PPS_TEST_WIDTH, AXI_RESP_SLVERR);

    // A set just before second 10, and a refused set that would disable the output
    time_set(mtime_add(10 * second, -(longint'(3_000) <<< 32)));
    pps_cross(10 * second, 1'b1, "set");
    time_set_refused();

    // A set to exactly a second boundary rises in the cycle that the set reaches
    time_set(11 * second);
    pps_cross(11 * second, 1'b1, "set to the boundary");

    // Enable during the high time, and disable during it
    phc_ctrl_write(0);
    pps_width_write(PPS_TEST_WIDTH);
    time_step_to(mtime_add(12 * second, -(longint'(1_000) <<< 32)));
    time_wait_until(mtime_add(12 * second, longint'(1_000) <<< 32));
    phc_ctrl_write(1 << PHC_CTRL_PPS_EN);
    time_wait_until(mtime_add(12 * second, longint'(3_000) <<< 32));
    phc_ctrl_write(0);
    time_wait_until(mtime_add(12 * second, longint'(PPS_TEST_WIDTH + 2000) <<< 32));

    check_time_read();
    check_end = tb_top.cycle - 2;
    pins_check(0, check_end, "pps");
    $display("%s: %0d rising edges of pps_out", name, pin_rises(PIN_PPS, 0));
  endtask

  // ---------------------------------------------------------------------
  // Periodic outputs
  // ---------------------------------------------------------------------
  // Start time a whole number of ns at least a given time after now
  function automatic mtime_t start_after(longint ns);
    return drop_fraction(mtime_add(time_now(), ns <<< 32)) + {64'd1, 32'h0};
  endfunction

  task automatic periodic_run(string what, longint ns);
    time_wait_until(mtime_add(time_now(), ns <<< 32));
    $display("%s: %s ran for %0d ns", name, what, ns);
  endtask

  task automatic test_time_periodic();
    logic [31:0] value;
    longint check_end;
    set_memory_random(0);
    time_start();

    // Settings out of range leave the output low and flag the error
    periodic_write(0, start_after(2_000), 100, PHC_PIN_MIN_NS - 1);
    phc_ctrl_write(1 << PHC_CTRL_PER0_EN);
    tb_top.sw.csr_read(REG_PHC_STATUS, value);
    if (!value[PHC_STATUS_PER0_ERROR]) fail($sformatf("PHC_STATUS %08h with width 3, PER0_ERROR not set", value));
    periodic_run("width out of range", 4_000);
    phc_ctrl_write(0);
    periodic_write(0, start_after(2_000), 103, 100);
    phc_ctrl_write(1 << PHC_CTRL_PER0_EN);
    tb_top.sw.csr_read(REG_PHC_STATUS, value);
    if (!value[PHC_STATUS_PER0_ERROR]) fail($sformatf("PHC_STATUS %08h with period below width + 4, PER0_ERROR not set", value));
    phc_ctrl_write(0);
    periodic_write(1, start_after(2_000) + {64'd1 << TIME_SEC_LIMIT_W, 32'h0} * 96'(NS_PER_SEC), 1_000, 100);
    phc_ctrl_write(1 << PHC_CTRL_PER1_EN);
    tb_top.sw.csr_read(REG_PHC_STATUS, value);
    if (!value[PHC_STATUS_PER1_ERROR]) fail($sformatf("PHC_STATUS %08h with start seconds of 2^33, PER1_ERROR not set", value));
    phc_ctrl_write(0);
    tb_top.sw.csr_read(REG_PHC_STATUS, value);
    if (value[PHC_STATUS_PER1_ERROR:PHC_STATUS_PER0_ERROR] != 0) fail($sformatf("PHC_STATUS %08h with both outputs disabled", value));

    // Both outputs running
    periodic_write(0, start_after(3_000), 1_000, 250);
    periodic_write(1, start_after(3_500), 777, 333);
    phc_ctrl_write((1 << PHC_CTRL_PER0_EN) | (1 << PHC_CTRL_PER1_EN));
    tb_top.sw.csr_write(REG_PHC_PER0_PERIOD_NS, 2_000, AXI_RESP_SLVERR);
    tb_top.sw.csr_write(REG_PHC_PER1_START_NS, 0, AXI_RESP_SLVERR);
    tb_top.sw.csr_read(REG_PHC_STATUS, value);
    if (value[PHC_STATUS_PER1_ERROR:PHC_STATUS_PER0_ERROR] != 0) fail($sformatf("PHC_STATUS %08h with valid settings", value));
    periodic_run("nominal rate", 12_000);

    // Rates, then slews
    time_rate(1_000_000);
    periodic_run("+1000 ppm", 10_000);
    time_rate(-1_000_000);
    periodic_run("-1000 ppm", 10_000);
    time_rate(0);
    time_slew(400, 2_000);
    periodic_run("forward slew", 8_000);
    time_slew(-300, 1_000);
    periodic_run("backward slew", 6_000);

    // Steps that skip edges and bring edges back, and a step while settling
    time_step(2_300);
    periodic_run("forward step", 4_000);
    time_step(-1_700);
    periodic_run("backward step", 4_000);
    time_step(137);
    time_step(-61);
    periodic_run("step while settling", 4_000);
    time_step(1_000_000_000);
    periodic_run("step of one second", 4_000);
    time_set(mtime_add(time_now(), -(longint'(3_333) <<< 32)));
    periodic_run("set back", 4_000);
    time_rate(1_000_000);
    time_step(-(longint'(40_000)));
    periodic_run("backward step at +1000 ppm", 6_000);
    time_rate(0);

    // Shortest pulse and gap at +1000 ppm with a forward slew, up to 3.57 ns a cycle
    phc_ctrl_write(1 << PHC_CTRL_PER0_EN);
    periodic_write(1, start_after(2_000), 2 * PHC_PIN_MIN_NS, PHC_PIN_MIN_NS);
    phc_ctrl_write((1 << PHC_CTRL_PER0_EN) | (1 << PHC_CTRL_PER1_EN));
    time_rate(1_000_000);
    periodic_run("period 8 ns", 3_000);
    time_slew(1_500, 1_500);
    periodic_run("period 8 ns with a forward slew", 4_000);
    time_rate(0);

    // A step back before the start time holds the output low until it comes again
    phc_ctrl_write(1 << PHC_CTRL_PER0_EN);
    periodic_write(1, start_after(2_000), 50, 20);
    phc_ctrl_write((1 << PHC_CTRL_PER0_EN) | (1 << PHC_CTRL_PER1_EN));
    periodic_run("short period", 4_000);
    time_step(-8_000);
    periodic_run("step back before the start", 12_000);
    phc_ctrl_write(0);
    periodic_run("disabled", 2_000);

    check_time_read();
    check_end = tb_top.cycle - 2;
    pins_check(0, check_end, "periodic");
  endtask

  // ---------------------------------------------------------------------
  // Pins with adjustments held under transmit traffic
  // ---------------------------------------------------------------------
  // Completed frames paired with their wire frames. Every frame completes OK, and records are
  // written in release order, which is the order on the wire.
  task automatic tx_pairs(output tb_tx_post posts[$], output tb_wire_frame wires[$]);
    tb_tx_post done[$];
    tb_top.sw.tx_poll();
    foreach (tb_top.sw.posts[i]) if (tb_top.sw.posts[i].done) done.push_back(tb_top.sw.posts[i]);
    done.sort() with (item.cpl_serial);
    posts.delete();
    wires.delete();
    foreach (done[i]) begin
      if (i >= tb_top.pcs_tx.frames.size()) break;
      posts.push_back(done[i]);
      wires.push_back(tb_top.pcs_tx.frames[i]);
    end
  endtask

  // Completion timestamps from a cycle on that differ from the clock model
  function automatic int timestamps_differ(const ref tb_tx_post posts[$],
                                           const ref tb_wire_frame wires[$], input longint from,
                                           input bit quiet);
    int bad;
    bad = 0;
    foreach (posts[i]) begin
      mtime_t want;
      if (wires[i].sfd_cycle < from) continue;
      want = clock_model.sfd_time(wires[i].sfd_cycle, wires[i].sfd_lane, rate10);
      if (posts[i].cpl_time != want) begin
        bad++;
        if (!quiet) begin
          fail($sformatf("cookie %0d with SFD in cycle %0d lane %0d: timestamp %s, model %s",
                         posts[i].cookie, wires[i].sfd_cycle, wires[i].sfd_lane,
                         mtime_str(posts[i].cpl_time), mtime_str(want)));
        end
      end
    end
    return bad;
  endfunction

  // A step that the scheduler may hold. Its cycle is not seen from outside, so the first delay
  // within the hold that explains every pin level and every transmit timestamp is taken, and
  // none is a failure.
  task automatic time_step_held(longint ns);
    longint w;
    longint found;
    longint best;
    int best_count;
    ul_clock_model::segment_t segments[$];
    ul_clock_model::slew_t slews[$];
    longint steps[$];
    tb_tx_post posts[$];
    tb_wire_frame wires[$];
    segments = clock_model.segments;
    slews = clock_model.slews;
    steps = pin_model.step_cycles;
    adjust_write(REG_PHC_STEP_NS, ns, w);
    while (tb_top.cycle < w + STEP_SETTLED_CYCLES) @(posedge clk);
    tx_pairs(posts, wires);
    found = -1;
    best = 0;
    best_count = -1;
    for (longint extra = 0; extra <= ADJUST_HOLD_MAX && found < 0; extra++) begin
      int count;
      clock_model.segments = segments;
      clock_model.slews = slews;
      clock_model.write_step(w + extra, ns);
      pin_model.step_cycles = steps;
      pin_model.step_at(clock_model.apply_cycle(w + extra));
      pin_model.settled_cycles.delete();
      count = pins_compare(w, tb_top.cycle - 2, "held step", 1'b1)
            + timestamps_differ(posts, wires, w, 1'b1);
      if (count == 0) found = extra;
      if (best_count < 0 || count < best_count) begin
        best_count = count;
        best = extra;
      end
    end
    if (found < 0) begin
      clock_model.segments = segments;
      clock_model.slews = slews;
      clock_model.write_step(w + best, ns);
      pin_model.step_cycles = steps;
      pin_model.step_at(clock_model.apply_cycle(w + best));
      pin_model.settled_cycles.delete();
      fail($sformatf("step %0d ns written in cycle %0d: no hold of up to %0d cycles explains the pins and timestamps, the best leaves %0d wrong",
                     ns, w, ADJUST_HOLD_MAX, best_count));
      void'(pins_compare(w, tb_top.cycle - 2, "held step", 1'b0));
      void'(timestamps_differ(posts, wires, w, 1'b0));
    end else begin
      $display("%s: step %0d ns written in cycle %0d, the pins and %0d timestamps fit a hold of %0d cycles",
               name, ns, w, posts.size(), found);
    end
  endtask

  task automatic test_time_pins_traffic();
    longint steps[6] = '{2_345, -1_111, 777, -3_003, 64, -5};
    set_memory_random(0);
    time_start();
    pps_width_write(3_000);
    periodic_write(0, start_after(2_000), 1_000, 400);
    periodic_write(1, start_after(2_000), 640, 100);
    phc_ctrl_write((1 << PHC_CTRL_PPS_EN) | (1 << PHC_CTRL_PER0_EN) | (1 << PHC_CTRL_PER1_EN));
    time_step_to(mtime_add(SECOND_UNITS, -(longint'(15_000) <<< 32)));

    // Long frames keep the wire busy, so every adjustment can be held
    tx_random_frames(90, 1000, 1996, 1'b0);
    repeat (1500) @(posedge clk);
    foreach (steps[i]) begin
      time_step_held(steps[i]);
      if (i % 2 == 1) time_rate(i % 4 == 1 ? 1_000_000 : -1_000_000);
      repeat (200 + $urandom_range(800)) @(posedge clk);
    end
    time_rate(0);

    // Frames and timestamps against the clock as the adjustments were resolved
    tb_top.sw.tx_wait_all();
    repeat (400) @(posedge clk);
    begin
      tb_tx_post posts[$];
      tb_wire_frame wires[$];
      tx_pairs(posts, wires);
      if (posts.size() != tb_top.sw.posts.size() || wires.size() != tb_top.pcs_tx.frames.size()) begin
        fail($sformatf("%0d frames posted, %0d completed, %0d on the wire", tb_top.sw.posts.size(),
                       posts.size(), tb_top.pcs_tx.frames.size()));
      end
      foreach (posts[i]) begin
        byte unsigned data[$];
        data = wires[i].data;
        repeat (4) void'(data.pop_back());
        if (posts[i].status != TX_ST_OK || data != posts[i].frame) begin
          fail($sformatf("cookie %0d completed with status %0d and %0d bytes, frame %0d on the wire has %0d",
                         posts[i].cookie, posts[i].status, posts[i].frame.size(), i, data.size()));
        end
      end
      $display("%s: %0d transmit timestamps compared with the clock model", name, posts.size());
      run_tx_post_check = 1;
      void'(timestamps_differ(posts, wires, 0, 1'b0));
    end
    time_wait_until(mtime_add(SECOND_UNITS, longint'(4_000) <<< 32));
    check_time_read();
    pins_check(0, tb_top.cycle - 2, "under traffic");
    if (pin_rises(PIN_PPS, 0) == 0) fail("pps_out never rose");
  endtask

  // ---------------------------------------------------------------------
  // Resets with the pins and counters running
  // ---------------------------------------------------------------------
  // PPS near a boundary, both periodic outputs and both captures enabled
  task automatic pins_running(longint lead_ns = 6_000);
    pps_width_write(3_000);
    periodic_write(0, start_after(2_000), 1_000, 400);
    periodic_write(1, start_after(2_000), 640, 100);
    phc_ctrl_write((1 << PHC_CTRL_CAP0_EN) | (1 << PHC_CTRL_CAP1_EN) | (1 << PHC_CTRL_PPS_EN)
                   | (1 << PHC_CTRL_PER0_EN) | (1 << PHC_CTRL_PER1_EN));
    time_step_to(mtime_add(SECOND_UNITS, -(lead_ns <<< 32)));
  endtask

  // Counters that count the traffic of both directions
  task automatic read_traffic_counters(output logic [63:0] tx_frames, output logic [63:0] rx_frames);
    time_counter(CNT_TX_FRAMES_OK, tx_frames);
    time_counter(CNT_RX_FRAMES_OK, rx_frames);
  endtask

  // Hard reset in mid-traffic with the pins running, and a read offered as it ends
  task automatic test_hard_reset_pins();
    logic [31:0] value;
    logic [1:0] resp;
    longint handshake;
    logic [63:0] tx_frames;
    logic [63:0] rx_frames;
    longint reset_cycle;
    longint low_cycle;
    int edges_after;
    set_memory_random(1);
    time_start();
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    pins_running(20_000);
    tx_random_frames(150, 60, 1996, 1'b0);
    for (int i = 0; i < 150; i++) void'(rx_send_plain(60 + int'($urandom_range(1900)), -1, 0, 1, 0));

    // Capture on input 1 and wait into the PPS pulse
    begin
      longint s;
      capture_pulse(1, 0, s);
    end
    time_wait_until(mtime_add(SECOND_UNITS, -(longint'(400) <<< 32)));
    read_traffic_counters(tx_frames, rx_frames);
    time_wait_until(mtime_add(SECOND_UNITS, longint'(1_000 + $urandom_range(1_500)) <<< 32));
    $display("%s: %0d frames sent and %0d received before the reset, %0d on the wire and %0d waiting to be received, time %s",
             name, tx_frames, rx_frames, tb_top.pcs_tx.frames.size(), tb_top.pcs_rx.pending.size(),
             mtime_str(time_now()));
    if (tx_frames == 0 || rx_frames == 0) fail("the counters did not count the traffic before the reset");
    if (tb_top.pcs_tx.frames.size() >= 150) fail("the transmit traffic ended before the reset");
    reset_cycle = tb_top.cycle;
    pins_check(0, reset_cycle - 2, "before the hard reset");

    // Reset with a read waiting for its end, and a capture edge while it is low
    tb_top.pcs_tx.enable_checks = 0;
    tb_top.csr.abort();
    fork
      begin
        tb_top.hard_reset(8);
        edges_after = tb_top.pin_edges.size();
      end
      begin
        wait (!tb_top.rst_n);
        tb_top.csr.read_at_reset_end(REG_PHC_TIME_FRAC, value, resp, handshake);
      end
      begin
        longint s;
        wait (!tb_top.rst_n);
        tb_top.capture_drive(0, 1'b1, random_phase(), s);
        repeat (3) @(posedge clk);
        tb_top.capture_drive(0, 1'b0, random_phase(), s);
      end
    join
    $display("%s: time read offered as the reset ended, handshake in cycle %0d", name, handshake);
    if (resp !== AXI_RESP_OKAY || value !== 32'h0) begin
      fail($sformatf("TIME_FRAC read in the first cycle after reset returned %08h, response %0d", value, resp));
    end
    if (handshake != 1) fail($sformatf("TIME_FRAC read handshake in cycle %0d, expected cycle 1", handshake));
    tb_top.sw.csr_read(REG_PHC_TIME_NS, value);
    if (value !== 32'h0) fail($sformatf("TIME_NS of the snapshot taken in cycle 2 reads %0d", value));
    tb_top.capture_drive(1, 1'b0, random_phase(), low_cycle);
    pins_forget(edges_after);

    // Pins low and registers cleared
    repeat (40) @(posedge clk);
    tb_top.sw.csr_read(REG_PHC_CTRL, value);
    if (value != 0) fail($sformatf("PHC_CTRL %08h after the hard reset", value));
    tb_top.sw.csr_read(REG_PHC_CAP_STATUS, value);
    if (value != 0) fail($sformatf("CAP_STATUS %08h after the hard reset", value));
    tb_top.sw.csr_read(REG_PHC_CAP0_NS, value);
    if (value != 0) fail($sformatf("CAP0_NS %0d after the hard reset", value));
    tb_top.sw.csr_read(REG_PHC_PPS_WIDTH_NS, value);
    if (value != PHC_PPS_WIDTH_RESET) fail($sformatf("PPS_WIDTH_NS %0d after the hard reset", value));
    check_time_read();

    // Counters read zero after the sweep
    tb_top.pcs_tx.clear();
    tb_top.pcs_tx.enable_checks = 1;
    tb_top.sw.posts.delete();
    tb_top.sw.by_cookie.delete();
    for (int r = 0; r < RX_RINGS; r++) rx_expected[r].delete();
    tb_top.pcs_rx.pending.delete();
    tb_top.pcs_tx.pcap_close();
    tb_top.pcs_tx.pcap_open({tb_top.out_dir, "/tx.pcap"});
    tb_top.sw.init_block(rate_10g);
    read_traffic_counters(tx_frames, rx_frames);
    if (tx_frames != 0 || rx_frames != 0) fail($sformatf("TxFramesOK %0d and RxFramesOK %0d after the hard reset", tx_frames, rx_frames));

    // Fresh traffic, counted from zero, with the pins running again
    tb_top.sw.csr_write(REG_RX_PCP_MAP, 32'hE4E4);
    for (int c = 0; c < NUM_CLASSES; c++) tb_top.sw.setup_tx_ring(c, 1'b0);
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    pins_running();
    tx_random_frames(10, 60, 600, 1'b0);
    for (int i = 0; i < 10; i++) void'(rx_send_plain(60 + 11 * i, -1, 0, 1, 0));
    rx_check_all();
    tx_check_all();
    time_wait_until(mtime_add(SECOND_UNITS, longint'(5_000) <<< 32));
    repeat (100) @(posedge clk);
    read_traffic_counters(tx_frames, rx_frames);
    if (tx_frames != 10 || rx_frames != 10) fail($sformatf("TxFramesOK %0d and RxFramesOK %0d after 10 frames each way", tx_frames, rx_frames));
    pins_check(0, tb_top.cycle - 2, "after the hard reset");
    if (pin_rises(PIN_PPS, 0) == 0) fail("pps_out did not rise after the hard reset");
  endtask

  // Poll STATUS with back-to-back reads, then write at once; returns the cycles of both accesses
  task automatic soft_reset_then_access(int status_bit, logic [15:0] addr, logic [31:0] data,
                                        output longint seen_cycle, output longint write_cycle);
    logic [31:0] status;
    seen_cycle = -1;
    for (int i = 0; i < 20000; i++) begin
      tb_top.sw.csr_read(REG_STATUS, status);
      if (!status[status_bit]) begin
        seen_cycle = tb_top.csr.r_cycle;
        break;
      end
    end
    if (seen_cycle < 0) fail($sformatf("STATUS bit %0d stayed set", status_bit));
    tb_top.sw.csr_write(addr, data);
    write_cycle = tb_top.csr.write_cycle;
  endtask

  // TX soft reset in mid-traffic: the clock, pins and counters carry on
  task automatic test_tx_soft_reset_pins();
    logic [31:0] ctrl;
    logic [63:0] tx_before;
    logic [63:0] tx_after;
    logic [63:0] rx_frames;
    longint seen;
    longint written;
    int wire_before;
    tb_tx_post post;
    byte unsigned frame[$];
    set_memory_random(1);
    time_start();
    pins_running();
    fork
      begin
        fork
          tx_random_frames(80, 60, 1996, 1'b0);
        join_none
        repeat (1500 + $urandom_range(3000)) @(posedge clk);
        disable fork;
      end
    join
    tb_top.sw.csr_read(REG_CTRL, ctrl);
    $display("%s: TX soft reset at time %s", name, mtime_str(time_now()));
    tb_top.sw.csr_write(REG_CTRL, ctrl | (1 << CTRL_TX_SOFT_RESET));

    // A frame is posted in host memory during the reset; its TAIL write follows the STATUS read
    tb_top.sw.hold_tail = 1;
    tb_top.sw.tx_after_soft_reset();
    random_frame(120, -1, 0, frame);
    tb_top.sw.posts.delete();
    tb_top.sw.by_cookie.delete();
    tb_top.sw.tx_send(3, 1'b0, '0, 0, 1'b0, frame, -1, post);
    tb_top.sw.hold_tail = 0;
    soft_reset_then_access(STATUS_TX_IN_RESET, REG_TXR_BASE + 16'(TXR_STRIDE * 3) + TXR_TAIL,
                           tb_top.sw.tx_tail[3], seen, written);
    $display("%s: STATUS read in cycle %0d saw the reset end, TAIL written in cycle %0d", name, seen,
             written);

    // The frame posted across the reset leaves, and every frame on the wire is counted
    tb_top.sw.tx_wait_all();
    if (!post.done || post.status != TX_ST_OK) fail("the frame whose TAIL was written right after the reset did not complete OK");
    repeat (200) @(posedge clk);
    wire_before = tb_top.pcs_tx.frames.size();
    time_counter(CNT_TX_FRAMES_OK, tx_before);
    if (tx_before != 64'(wire_before)) begin
      fail($sformatf("TxFramesOK %0d, %0d frames went on the wire before and after the reset", tx_before, wire_before));
    end

    // More traffic is counted on top
    tb_top.pcs_tx.clear();
    tb_top.pcs_tx.pcap_close();
    tb_top.pcs_tx.pcap_open({tb_top.out_dir, "/tx.pcap"});
    tb_top.sw.posts.delete();
    tb_top.sw.by_cookie.delete();
    tx_random_frames(20, 60, 1996, 1'b0);
    tx_check_all();
    repeat (100) @(posedge clk);
    time_counter(CNT_TX_FRAMES_OK, tx_after);
    if (tx_after != tx_before + 64'd20) begin
      fail($sformatf("TxFramesOK went from %0d to %0d over 20 frames after the reset", tx_before, tx_after));
    end
    time_counter(CNT_RX_FRAMES_OK, rx_frames);
    if (rx_frames != 0) fail($sformatf("RxFramesOK %0d without receive traffic", rx_frames));

    // The clock and pins never stopped
    time_wait_until(mtime_add(SECOND_UNITS, longint'(4_000) <<< 32));
    check_time_read();
    pins_check(0, tb_top.cycle - 2, "across the TX soft reset");
    if (pin_rises(PIN_PERIODIC0, 0) < 5) fail("periodic_out[0] hardly ran");
  endtask

  // RX soft reset in mid-traffic: the clock, pins and counters carry on
  task automatic test_rx_soft_reset_pins();
    logic [31:0] ctrl;
    logic [63:0] rx_before;
    logic [63:0] rx_after;
    longint seen;
    longint written;
    longint s;
    set_memory_random(1);
    time_start();
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    pins_running();
    for (int i = 0; i < 50; i++) void'(rx_send_plain(60 + int'($urandom_range(1900)), int'($urandom_range(7)), 0, 1, -1));
    repeat (800 + $urandom_range(3000)) @(posedge clk);
    tb_top.sw.csr_read(REG_CTRL, ctrl);
    $display("%s: RX soft reset at time %s", name, mtime_str(time_now()));
    fork
      tb_top.sw.csr_write(REG_CTRL, ctrl | (1 << CTRL_RX_SOFT_RESET));
      capture_pulse(0, tb_top.cycle + 6, s);
    join
    soft_reset_then_access(STATUS_RX_IN_RESET, REG_RXR_BASE + RXR_CTRL, 0, seen, written);
    $display("%s: STATUS read in cycle %0d saw the reset end, ring 0 CTRL written in cycle %0d", name,
             seen, written);
    capture_check(0, s, "capture during the RX soft reset");

    // Let the rest of the stream pass, then count fresh frames on top
    while (tb_top.pcs_rx.busy()) @(posedge clk);
    repeat (600) @(posedge clk);
    for (int r = 0; r < RX_RINGS; r++) rx_expected[r].delete();
    for (int r = 0; r < RX_RINGS; r++) begin
      tb_top.sw.csr_write(REG_RXR_BASE + 16'(RXR_STRIDE * r) + RXR_CTRL, 0);
      tb_top.sw.setup_rx_ring(r);
    end
    time_counter(CNT_RX_FRAMES_OK, rx_before);
    if (rx_before > 50) fail($sformatf("RxFramesOK %0d after 50 frames", rx_before));
    for (int i = 0; i < 16; i++) void'(rx_send_plain(60 + int'($urandom_range(1000)), int'($urandom_range(7)), 0, 1, -1));
    rx_check_all();
    repeat (100) @(posedge clk);
    time_counter(CNT_RX_FRAMES_OK, rx_after);
    if (rx_after != rx_before + 64'd16) fail($sformatf("RxFramesOK went from %0d to %0d over 16 frames after the reset", rx_before, rx_after));

    time_wait_until(mtime_add(SECOND_UNITS, longint'(4_000) <<< 32));
    check_time_read();
    pins_check(0, tb_top.cycle - 2, "across the RX soft reset");
  endtask
