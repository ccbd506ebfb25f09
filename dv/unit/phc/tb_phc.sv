// Clock testbench against the integer reference

module tb_phc;
  import ul_pkg::*;
  import phc_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;

  // Cycles from the write to adj_pending, and from adj_clear to time ahead
  localparam longint ANNOUNCE_LATENCY = 2;
  localparam longint APPLY_LATENCY = 4;
  localparam longint NOW_APPLY_LATENCY = APPLY_LATENCY + AHEAD_CYCLES;

  // The scheduler's longest hold from the first cycle of adj_pending to adj_clear,
  // and the settling span of a periodic output
  localparam int unsigned HOLD_LIMIT = 650;
  localparam longint SETTLE_NS = 512;

  logic              clk;
  logic              rst_n;
  logic        [1:0] capture_in;
  logic              pps_out;
  logic        [1:0] periodic_out;
  longint            cycle;
  int unsigned       errors;
  int unsigned       checks;
  string             test_name;
  string             scenario;
  string             clear_mode;
  bit                checking;
  logic        [8:0] enables_before;

  ul_cfg_if cfg ();
  ul_time_if time_bus ();

  ul_phc dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg.phc),
      .time_bus    (time_bus.phc),
      .capture_in  (capture_in),
      .pps_out     (pps_out),
      .periodic_out(periodic_out)
  );

  phc_model now_model;
  phc_model ahead_model;
  logic [95:0] ahead_history[$];

  // Cycle counting from the release of reset, and the cycles in which an adjustment lands
  localparam longint RESET_CHECK_CYCLES = 40;
  longint      reset_cycle;
  bit          ahead_landing    [longint];
  bit          now_landing      [longint];
  bit          stepped_due      [longint];
  bit          slewing_due      [longint];
  int unsigned early_checks;

  // Adjustment waiting for adj_clear
  command_t    waiting_command;
  bit          command_waiting;
  longint      announce_cycle;
  longint      pending_end;
  longint      now_land_cycle;
  int          holds_seen;
  int          longest_hold;
  int          rates_seen;
  int          slew_left_checks;
  int          saturated_checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // Drive adj_clear as the scheduler would: high, random, low for long stretches,
  // late by exactly the longest hold, or never
  int unsigned hold_left;

  always @(posedge clk) begin
    #1;
    if (rst_n !== 1'b1) begin
      time_bus.adj_clear = 1'b0;
      hold_left = 0;
    end else if (clear_mode == "never") begin
      time_bus.adj_clear = 1'b0;
    end else if (clear_mode == "bound") begin
      time_bus.adj_clear = (time_bus.adj_pending !== 1'b1) ?
          ($urandom_range(1) == 0) : (cycle >= announce_cycle + HOLD_LIMIT);
    end else if (clear_mode == "random") begin
      time_bus.adj_clear = ($urandom_range(2) == 0);
    end else if (clear_mode == "long") begin
      if (time_bus.adj_pending === 1'b1 && hold_left == 0 && time_bus.adj_clear) begin
        time_bus.adj_clear = 1'b0;
        hold_left = $urandom_range(HOLD_LIMIT - 20);
      end else if (hold_left > 0) begin
        hold_left--;
        time_bus.adj_clear = (hold_left == 0);
      end else begin
        time_bus.adj_clear = ($urandom_range(1) == 0);
      end
    end else begin
      time_bus.adj_clear = 1'b1;
    end
  end

  // Schedule the models from the cycle in which adj_clear meets adj_pending
  always @(negedge clk) begin
    if (rst_n === 1'b1 && command_waiting && time_bus.adj_pending === 1'b1
        && time_bus.adj_clear === 1'b1) begin
      command_waiting = 1'b0;
      now_model.schedule(waiting_command, cycle);
      ahead_model.schedule(waiting_command, cycle);
      ahead_landing[cycle+APPLY_LATENCY] = 1'b1;
      now_landing[cycle+NOW_APPLY_LATENCY] = 1'b1;
      pending_end = cycle + APPLY_LATENCY;
      now_land_cycle = cycle + NOW_APPLY_LATENCY;
      if (waiting_command.kind inside {KIND_STEP, KIND_SET}) begin
        stepped_due[cycle+APPLY_LATENCY] = 1'b1;
      end
      holds_seen++;
      if (cycle - announce_cycle > longest_hold) begin
        longest_hold = int'(cycle - announce_cycle);
      end
    end
  end

  // Compare both copies with their models and with each other every cycle
  always @(negedge clk) begin
    if (checking) begin
      now_model.advance(cycle);
      ahead_model.advance(cycle);
      checks++;
      if (time_bus.now_flat !== {now_model.flat_ns(), now_model.frac()}) begin
        $error("cycle %0d: now flat %0d.%08h, reference %0d.%08h", cycle, time_bus.now_flat.ns,
               time_bus.now_flat.frac, now_model.flat_ns(), now_model.frac());
        errors++;
      end
      if (time_bus.now_ptp !== {now_model.sec(), now_model.ns(), now_model.frac()}) begin
        $error("cycle %0d: now PTP %0d s %0d ns, reference %0d s %0d ns", cycle,
               time_bus.now_ptp.sec, time_bus.now_ptp.ns, now_model.sec(), now_model.ns());
        errors++;
      end
      if (time_bus.now_incr !== INCR_W'(now_model.increment)) begin
        $error("cycle %0d: now increment %h, reference %h", cycle, time_bus.now_incr,
               now_model.increment);
        errors++;
      end
      if (time_bus.ahead_flat !== {ahead_model.flat_ns(), ahead_model.frac()}) begin
        $error("cycle %0d: ahead flat %0d.%08h, reference %0d.%08h", cycle, time_bus.ahead_flat.ns,
               time_bus.ahead_flat.frac, ahead_model.flat_ns(), ahead_model.frac());
        errors++;
      end
      if (time_bus.ahead_ptp !== {ahead_model.sec(), ahead_model.ns(), ahead_model.frac()}) begin
        $error("cycle %0d: ahead PTP %0d s %0d ns, reference %0d s %0d ns", cycle,
               time_bus.ahead_ptp.sec, time_bus.ahead_ptp.ns, ahead_model.sec(), ahead_model.ns());
        errors++;
      end
      ahead_history.push_back(time_bus.ahead_flat);
      if (ahead_history.size() > AHEAD_CYCLES) begin
        if (ahead_history[0] !== time_bus.now_flat) begin
          $error("cycle %0d: time now %0d.%08h differs from time ahead %0d cycles earlier", cycle,
                 time_bus.now_flat.ns, time_bus.now_flat.frac, AHEAD_CYCLES);
          errors++;
        end
        void'(ahead_history.pop_front());
      end

      // A forward slew is flagged from its landing to its last cycle
      if (ahead_model.landed && ahead_model.landed_kind == KIND_SLEW) begin
        for (longint k = cycle + 1; slewing_due.exists(k); k++) begin
          slewing_due.delete(k);
        end
        if (ahead_model.forward_slew()) begin
          for (longint k = 0; k <= ahead_model.landed_slew_cycles; k++) begin
            slewing_due[cycle+k] = 1'b1;
          end
        end
      end
      if (time_bus.ahead_slewing !== slewing_due.exists(cycle)) begin
        $error("cycle %0d: ahead_slewing %b, expected %b", cycle, time_bus.ahead_slewing,
               slewing_due.exists(cycle));
        errors++;
      end
      if (time_bus.ahead_slew_left !== 16'(ahead_model.forward_left())) begin
        $error("cycle %0d: ahead_slew_left %0d, expected %0d", cycle, time_bus.ahead_slew_left,
               ahead_model.forward_left());
        errors++;
      end
      if (time_bus.ahead_slew_left == 16'hFFFF) begin
        saturated_checks++;
      end else if (time_bus.ahead_slew_left != 0) begin
        slew_left_checks++;
      end
      check_pins();
      check_captures();
      if (errors > 20) begin
        $fatal(1, "too many errors");
      end
    end
  end

  // Check time now and time ahead from the release of reset, before any adjustment
  function automatic void check_after_reset(longint since_reset);
    logic [127:0] now_total;
    logic [127:0] ahead_total;
    now_total = (since_reset <= 2) ? '0 : 128'(since_reset - 2) * 128'(NOMINAL);
    ahead_total = (since_reset <= 2) ? 128'(AHEAD_CYCLES) * 128'(NOMINAL)
                                     : 128'(since_reset - 2 + AHEAD_CYCLES) * 128'(NOMINAL);
    early_checks++;
    if (time_bus.now_flat !== now_total[95:0]) begin
      $error("cycle %0d after reset: now flat %0d.%08h, specified %0d.%08h", since_reset,
             time_bus.now_flat.ns, time_bus.now_flat.frac, now_total[95:32], now_total[31:0]);
      errors++;
    end
    if (time_bus.now_ptp !== {48'(now_total[95:32] / 128'(NS_PER_SEC)),
                              30'(now_total[95:32] % 128'(NS_PER_SEC)), now_total[31:0]}) begin
      $error("cycle %0d after reset: now PTP %0d s %0d ns, specified %0d ns", since_reset,
             time_bus.now_ptp.sec, time_bus.now_ptp.ns, now_total[95:32]);
      errors++;
    end
    if (time_bus.ahead_flat !== ahead_total[95:0]) begin
      $error("cycle %0d after reset: ahead flat %0d.%08h, specified %0d.%08h", since_reset,
             time_bus.ahead_flat.ns, time_bus.ahead_flat.frac, ahead_total[95:32],
             ahead_total[31:0]);
      errors++;
    end
    if (time_bus.ahead_ptp !== {48'(ahead_total[95:32] / 128'(NS_PER_SEC)),
                                30'(ahead_total[95:32] % 128'(NS_PER_SEC)), ahead_total[31:0]}) begin
      $error("cycle %0d after reset: ahead PTP %0d s %0d ns, specified %0d ns", since_reset,
             time_bus.ahead_ptp.sec, time_bus.ahead_ptp.ns, ahead_total[95:32]);
      errors++;
    end
    if (time_bus.now_incr !== INCR_W'(NOMINAL) || time_bus.ahead_incr !== INCR_W'(NOMINAL)) begin
      $error("cycle %0d after reset: increments %h and %h, specified the nominal %h", since_reset,
             time_bus.now_incr, time_bus.ahead_incr, NOMINAL);
      errors++;
    end
  endfunction

  // Check the change pulses, the hold and the disabled outputs in every cycle out of reset
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (cycle - reset_cycle <= RESET_CHECK_CYCLES) begin
        check_after_reset(cycle - reset_cycle);
      end
      if (time_bus.ahead_changed !== ahead_landing.exists(cycle)) begin
        $error("cycle %0d: ahead_changed %b, expected %b", cycle, time_bus.ahead_changed,
               ahead_landing.exists(cycle));
        errors++;
      end
      if (time_bus.now_changed !== now_landing.exists(cycle)) begin
        $error("cycle %0d: now_changed %b, expected %b", cycle, time_bus.now_changed,
               now_landing.exists(cycle));
        errors++;
      end
      if (time_bus.ahead_stepped !== stepped_due.exists(cycle)) begin
        $error("cycle %0d: ahead_stepped %b, expected %b", cycle, time_bus.ahead_stepped,
               stepped_due.exists(cycle));
        errors++;
      end
      if (time_bus.adj_pending !== (cycle >= announce_cycle && cycle < pending_end)) begin
        $error("cycle %0d: adj_pending %b, expected high from %0d to %0d", cycle,
               time_bus.adj_pending, announce_cycle, pending_end - 1);
        errors++;
      end
      if (!cfg.phc_ctrl[PHC_CTRL_PPS_EN] && !enables_before[PHC_CTRL_PPS_EN]
          && pps_out !== 1'b0) begin
        $error("cycle %0d: pps_out is %b while PPS_EN is 0", cycle, pps_out);
        errors++;
      end
      for (int output_index = 0; output_index < 2; output_index++) begin
        if (!cfg.phc_ctrl[PHC_CTRL_PER0_EN+output_index]
            && !enables_before[PHC_CTRL_PER0_EN+output_index]
            && periodic_out[output_index] !== 1'b0) begin
          $error("cycle %0d: periodic_out[%0d] is %b while its enable is 0", cycle, output_index,
                 periodic_out[output_index]);
          errors++;
        end
      end
    end
    enables_before = cfg.phc_ctrl;
  end


  // Pin reference: each pin in cycle c follows time now in cycle c + 1
  bit                  pin_checking;
  longint              pps_width;
  logic        [127:0] per_start_ns      [2];
  longint              per_period        [2];
  longint              per_width         [2];
  bit                  last_pps;
  bit                  last_periodic     [2];
  bit                  last_pps_en;
  bit                  last_per_en       [2];
  bit                  pps_en_before;
  bit                  expected_pps_last;
  bit                  per_en_before     [2];
  bit                  seen_per_en       [2];
  bit                  expected_last     [2];
  bit                  frozen            [2];
  bit                  held              [2];
  logic        [127:0] resume            [2];
  int unsigned         pps_edges;
  int unsigned         periodic_edges    [2];
  int unsigned         settles;
  int unsigned         pin_checks;

  function automatic void check_pins();
    logic [127:0] u;
    bit expected;
    bit pin_now;
    bit enable_now;
    u = now_model.total;

    // The pins of the previous cycle against now(cycle)
    if (pin_checking) begin
      expected = last_pps_en && pps_level(u, pps_width);
      if (last_pps !== expected) begin
        $error("cycle %0d: pps_out %b, expected %b (now %0d s %0d ns)", cycle - 1, last_pps,
               expected, now_model.sec(), now_model.ns());
        errors++;
      end
      pin_checks++;
    end
    for (int n = 0; n < 2; n++) begin
      // A step reaching time now freezes the output from the cycle before
      if (now_model.landed && now_model.landed_kind inside {KIND_STEP, KIND_SET}
          && last_per_en[n]) begin
        if (!frozen[n]) begin
          held[n] = expected_last[n];
        end
        frozen[n] = 1'b1;
        resume[n] = ((u >> 32) + 128'(SETTLE_NS)) << 32;
        settles++;
      end
      if (frozen[n] && u > resume[n]) begin
        frozen[n] = 1'b0;
      end
      expected = frozen[n] ? held[n] :
          periodic_level(u, per_start_ns[n], per_period[n], per_width[n]);
      expected = expected && last_per_en[n];
      if (pin_checking && last_periodic[n] !== expected) begin
        $error("cycle %0d: periodic_out[%0d] %b, expected %b (now %0d s %0d ns%s)", cycle - 1, n,
               last_periodic[n], expected, now_model.sec(), now_model.ns(),
               frozen[n] ? ", settling" : "");
        errors++;
      end
      if (pin_checking && expected && !expected_last[n]) begin
        periodic_edges[n]++;
      end
      expected_last[n] = expected;
    end
    expected = last_pps_en && pps_level(u, pps_width);
    if (pin_checking && expected && !expected_pps_last) begin
      pps_edges++;
    end
    expected_pps_last = expected;

    // The enable as the block sees it starts the output low until 512 ns past time ahead
    for (int n = 0; n < 2; n++) begin
      enable_now = cfg.phc_ctrl[PHC_CTRL_PER0_EN+n];
      if (enable_now && !seen_per_en[n]) begin
        frozen[n] = 1'b1;
        held[n]   = 1'b0;
        resume[n] = ((128'(ahead_model.flat_ns())) + 128'(SETTLE_NS)) << 32;
      end
      if (!enable_now) begin
        frozen[n] = 1'b0;
      end
      seen_per_en[n] = enable_now;
    end

    // Sample this cycle's pins, and the enables of the cycle before that gate them
    pin_now = (pps_out && !last_pps);
    last_pps = pps_out;
    last_pps_en = pps_en_before;
    pps_en_before = cfg.phc_ctrl[PHC_CTRL_PPS_EN];
    for (int n = 0; n < 2; n++) begin
      last_periodic[n] = periodic_out[n];
      last_per_en[n]   = per_en_before[n];
      per_en_before[n] = cfg.phc_ctrl[PHC_CTRL_PER0_EN+n];
    end
    if (cfg.ev_pps !== pin_now && pin_checking) begin
      $error("cycle %0d: ev_pps %b while pps_out rises %b", cycle, cfg.ev_pps, pin_now);
      errors++;
    end
  endfunction

  // Capture reference: the inputs as the first synchronizer flop samples them
  logic        [ 1:0] sampled;
  logic        [ 1:0] sampled_before;
  logic        [ 1:0] sampled_earlier;
  bit                 cap_event       [2];
  bit                 cap_overrun     [2];
  bit                 cap_pulse       [2];
  logic        [47:0] cap_sec         [2];
  logic        [29:0] cap_ns          [2];
  logic        [47:0] previous_sec;
  logic        [29:0] previous_ns;
  int unsigned        captures_taken;
  int unsigned        overruns_seen;
  int unsigned        capture_checks;

  always @(posedge clk) begin
    sampled_earlier <= sampled_before;
    sampled_before  <= sampled;
    sampled         <= capture_in;
  end

  function automatic void check_captures();
    bit edge_found;
    bit take;
    for (int n = 0; n < 2; n++) begin
      // Registers after the decision of the previous cycle
      if (cfg.phc_cap_event[n] !== cap_event[n] || cfg.phc_cap_overrun[n] !== cap_overrun[n]
          || cfg.ev_capture[n] !== cap_pulse[n] || (cap_event[n]
          && (cfg.phc_capture[n].sec !== cap_sec[n] || cfg.phc_capture[n].ns !== cap_ns[n]))) begin
        $error(
            "cycle %0d: capture %0d event %b overrun %b pulse %b at %0d s %0d ns, expected %b %b %b at %0d s %0d ns",
            cycle, n, cfg.phc_cap_event[n], cfg.phc_cap_overrun[n], cfg.ev_capture[n],
            cfg.phc_capture[n].sec, cfg.phc_capture[n].ns, cap_event[n], cap_overrun[n],
            cap_pulse[n], cap_sec[n], cap_ns[n]);
        errors++;
      end
      capture_checks++;

      // An edge first sampled at the start of the previous cycle s is decided now, in s + 1
      edge_found = sampled_before[n] && !sampled_earlier[n] && cfg.phc_ctrl[PHC_CTRL_CAP0_EN+n];
      take = edge_found && (!cap_event[n] || cfg.phc_cap_clear_event[n]);
      if (take) begin
        cap_event[n] = 1'b1;
        cap_sec[n] = previous_sec;
        cap_ns[n] = previous_ns;
        captures_taken++;
      end else if (cfg.phc_cap_clear_event[n]) begin
        cap_event[n] = 1'b0;
      end
      if (edge_found && !take) begin
        cap_overrun[n] = 1'b1;
        overruns_seen++;
      end else if (cfg.phc_cap_clear_overrun[n]) begin
        cap_overrun[n] = 1'b0;
      end
      cap_pulse[n] = edge_found;
    end
    previous_sec = now_model.sec();
    previous_ns  = now_model.ns();
  endfunction

  task automatic clear_writes();
    cfg.phc_wr_adj  = 1'b0;
    cfg.phc_wr_incr = 1'b0;
    cfg.phc_wr_step = 1'b0;
    cfg.phc_wr_slew = 1'b0;
    cfg.phc_wr_set  = 1'b0;
  endtask

  // Write one command, check the busy window, then read time now once busy drops
  task automatic write_command(command_t command);
    longint write_cycle;

    // The registers hold 32-bit two's complement values
    if (command.kind inside {KIND_STEP, KIND_RATE, KIND_SLEW}) begin
      command.value = longint'(signed'(32'(command.value)));
    end
    @(posedge clk);
    #1;
    case (command.kind)
      KIND_RATE: begin
        cfg.phc_adj_ppb = 32'(command.value);
        cfg.phc_wr_adj  = 1'b1;
      end
      KIND_INCR: begin
        cfg.phc_incr    = INCR_W'(command.value);
        cfg.phc_wr_incr = 1'b1;
      end
      KIND_STEP: begin
        cfg.phc_step_ns = 32'(command.value);
        cfg.phc_wr_step = 1'b1;
      end
      KIND_SLEW: begin
        cfg.phc_slew_ns     = 32'(command.value);
        cfg.phc_slew_cycles = 32'(command.cycles);
        cfg.phc_wr_slew     = 1'b1;
      end
      KIND_SET: begin
        cfg.phc_set_time = {command.sec, command.ns, command.frac};
        cfg.phc_wr_set   = 1'b1;
      end
      default: ;
    endcase
    write_cycle = cycle + 1;
    announce_cycle = write_cycle + ANNOUNCE_LATENCY;

    // Apply a rate change in the first cycle a held command could be cleared
    if (command.kind inside {KIND_RATE, KIND_INCR}) begin
      now_model.schedule(command, announce_cycle);
      ahead_model.schedule(command, announce_cycle);
      ahead_landing[announce_cycle+APPLY_LATENCY] = 1'b1;
      now_landing[announce_cycle+NOW_APPLY_LATENCY] = 1'b1;
      pending_end = announce_cycle;
      now_land_cycle = announce_cycle + NOW_APPLY_LATENCY;
      rates_seen++;
    end else begin
      waiting_command = command;
      command_waiting = 1'b1;
      pending_end = longint'(1) << 62;
      now_land_cycle = longint'(1) << 62;
    end
    @(posedge clk);
    #1;
    clear_writes();
    while (cfg.phc_busy) begin
      @(posedge clk);
      #1;
    end
    if (cycle != now_land_cycle + 1) begin
      $error("busy dropped in cycle %0d, expected %0d (time now changed in %0d)", cycle,
             now_land_cycle + 1, now_land_cycle);
      errors++;
    end
    @(negedge clk);
    #1;
    if (time_bus.now_ptp !== {now_model.sec(), now_model.ns(), now_model.frac()}) begin
      $error("read after the write response: %0d s %0d ns, reference %0d s %0d ns",
             time_bus.now_ptp.sec, time_bus.now_ptp.ns, now_model.sec(), now_model.ns());
      errors++;
    end
    if (command.kind inside {KIND_RATE, KIND_INCR}) begin
      $display("cycle %0d: %s %0d done without a hold, time now %0d s %0d ns", cycle,
               command.kind.name(), command.value, time_bus.now_ptp.sec, time_bus.now_ptp.ns);
    end else begin
      $display("cycle %0d: %s %0d done after a hold of %0d cycles, time now %0d s %0d ns", cycle,
               command.kind.name(), command.value, pending_end - APPLY_LATENCY - announce_cycle,
               time_bus.now_ptp.sec, time_bus.now_ptp.ns);
    end
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic command_t make(kind_e kind, longint value, longint cycles = 0);
    command_t command;
    command.kind = kind;
    command.value = value;
    command.cycles = cycles;
    command.sec = '0;
    command.ns = '0;
    command.frac = '0;
    return command;
  endfunction

  function automatic command_t make_set(logic [47:0] sec, logic [29:0] ns, logic [31:0] frac);
    command_t command;
    command = make(KIND_SET, 0);
    command.sec = sec;
    command.ns = ns;
    command.frac = frac;
    return command;
  endfunction

  // Program and enable the pins, with the outputs off while their settings change
  task automatic set_periodic(int n, logic [47:0] sec, logic [29:0] ns, longint period,
                              longint width);
    @(posedge clk);
    #1;
    cfg.phc_ctrl[PHC_CTRL_PER0_EN+n] = 1'b0;
    cfg.phc_per_start[n] = '{sec: sec, ns: ns, frac: '0};
    cfg.phc_per_period_ns[n] = 32'(period);
    cfg.phc_per_width_ns[n] = 32'(width);
    run(8);
    #1;
    per_start_ns[n] = 128'(sec) * 128'(NS_PER_SEC) + 128'(ns);
    per_period[n] = period;
    per_width[n] = width;
    cfg.phc_ctrl[PHC_CTRL_PER0_EN+n] = 1'b1;
    $display("cycle %0d: periodic_out[%0d] start %0d s %0d ns, period %0d ns, width %0d ns", cycle,
             n, sec, ns, period, width);
  endtask

  task automatic set_pps(longint width);
    @(posedge clk);
    #1;
    cfg.phc_ctrl[PHC_CTRL_PPS_EN] = 1'b0;
    cfg.phc_pps_width_ns = NS_W'(width);
    run(AHEAD_CYCLES + 4);
    #1;
    pps_width = width;
    cfg.phc_ctrl[PHC_CTRL_PPS_EN] = 1'b1;
    $display("cycle %0d: PPS width %0d ns", cycle, width);
  endtask

  // Periodic outputs starting 1.5 us ahead of time now
  task automatic start_pins_near(int n, longint period, longint width);
    logic [127:0] start;
    start = 128'(now_model.flat_ns()) + 1500;
    set_periodic(n, 48'(start / 128'(NS_PER_SEC)), 30'(start % 128'(NS_PER_SEC)), period, width);
  endtask

  // Toggle the capture inputs at random phases, some edges closer than a read
  task automatic capture_burst(int edges);
    repeat (edges) begin
      int unsigned input_index;
      input_index = $urandom_range(1);
      @(posedge clk);
      #($urandom_range(8) + 1);
      capture_in[input_index] = 1'b1;
      repeat ($urandom_range(6) + 2) @(posedge clk);
      #($urandom_range(8) + 1);
      capture_in[input_index] = 1'b0;
      repeat ($urandom_range(6) + 2) @(posedge clk);
      if ($urandom_range(2) == 0) begin
        @(posedge clk);
        #1;
        cfg.phc_cap_clear_event   = 2'($urandom_range(3));
        cfg.phc_cap_clear_overrun = 2'($urandom_range(3));
        @(posedge clk);
        #1;
        cfg.phc_cap_clear_event   = '0;
        cfg.phc_cap_clear_overrun = '0;
      end
    end
  endtask

  initial begin
    static longint rates[] = '{-1_000_000, 0, 1_000_000, -1250, 123_457, -2_000_000, 0};
    static
    longint
    steps[] = '{40, -100, 999_999_999, -1_000_000_000, 2_147_483_647, -(longint'(1) << 31)};
    errors = 0;
    checks = 0;
    cycle = 0;
    checking = 1'b0;
    pin_checking = 1'b0;
    capture_in = 2'b00;
    enables_before = '0;
    previous_sec = '0;
    previous_ns = '0;
    command_waiting = 1'b0;
    announce_cycle = longint'(1) << 62;
    pending_end = 0;
    holds_seen = 0;
    longest_hold = 0;
    rates_seen = 0;
    slew_left_checks = 0;
    saturated_checks = 0;
    pps_width = PHC_PPS_WIDTH_RESET;
    pps_en_before = 1'b0;
    expected_pps_last = 1'b0;
    last_pps_en = 1'b0;
    last_pps = 1'b0;
    for (int n = 0; n < 2; n++) begin
      per_start_ns[n] = '0;
      per_period[n] = 8;
      per_width[n] = 4;
      frozen[n] = 1'b0;
      held[n] = 1'b0;
      seen_per_en[n] = 1'b0;
      last_per_en[n] = 1'b0;
      per_en_before[n] = 1'b0;
      expected_last[n] = 1'b0;
      cap_event[n] = 1'b0;
      cap_overrun[n] = 1'b0;
      cap_pulse[n] = 1'b0;
    end
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "phc_all";
    end
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "all";
    end
    if (!$value$plusargs("clear=%s", clear_mode)) begin
      clear_mode = "high";
    end
    $display("adj_clear is driven %s", clear_mode);
    clear_writes();
    cfg.phc_adj_ppb = '0;
    cfg.phc_incr = '0;
    cfg.phc_step_ns = '0;
    cfg.phc_slew_ns = '0;
    cfg.phc_slew_cycles = '0;
    cfg.phc_set_time = '0;
    cfg.phc_ctrl = '0;
    cfg.phc_pps_width_ns = NS_W'(PHC_PPS_WIDTH_RESET);
    cfg.phc_cap_clear_event = '0;
    cfg.phc_cap_clear_overrun = '0;
    cfg.phc_per_start[0] = '0;
    cfg.phc_per_start[1] = '0;
    cfg.phc_per_period_ns[0] = '0;
    cfg.phc_per_period_ns[1] = '0;
    cfg.phc_per_width_ns[0] = '0;
    cfg.phc_per_width_ns[1] = '0;
    now_model = new(NOW_APPLY_LATENCY);
    ahead_model = new(APPLY_LATENCY);

    early_checks = 0;
    reset_cycle = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_cycle = cycle;
    $display("cycle %0d: reset released, checking the clock against its reset values", cycle);
    run(40);

    // Start both models from the outputs once the pipelines are full
    @(posedge clk);
    #2;
    // The models advance at the next falling edge, inside this same cycle
    now_model.start(128'(time_bus.now_flat) - 128'(NOMINAL), NOMINAL);
    ahead_model.start(128'(time_bus.ahead_flat) - 128'(NOMINAL), NOMINAL);
    checking = 1'b1;
    pin_checking = 1'b1;
    run(200);

    // Set just below a second boundary, unless nothing will ever be cleared
    if (clear_mode != "never") begin
      write_command(make_set(48'd100, 30'd999_999_000, 32'hFFFF_0000));
      run(500);
    end

    if (scenario == "all" || scenario == "rate") begin
      foreach (rates[i]) begin
        write_command(make(KIND_RATE, rates[i]));
        run(3000);
      end
      write_command(make(KIND_INCR, NOMINAL + 12345));
      run(1000);
      write_command(make(KIND_RATE, 0));
    end

    if (scenario == "all" || scenario == "step") begin
      foreach (steps[i]) begin
        write_command(make_set(48'd7, 30'd999_999_990, 32'h8000_0000));
        run(5);
        write_command(make(KIND_STEP, steps[i]));
        run(20);
        write_command(make_set(48'd8, 30'd20, 32'h0));
        write_command(make(KIND_STEP, -steps[i]));
        run(20);
      end
      write_command(make_set(48'h1_FFFF_FFFF, 30'd999_999_900, 32'h0));
      write_command(make(KIND_STEP, 50));
      run(100);
    end

    if (scenario == "all" || scenario == "slew") begin
      write_command(make_set(48'd42, 30'd999_990_000, 32'h0));
      write_command(make(KIND_SLEW, 1000, 5000));
      run(6000);
      write_command(make(KIND_SLEW, -37, 10));
      run(100);
      write_command(make(KIND_SLEW, 100, 10));
      run(200);
      write_command(make(KIND_SLEW, -5000, 100_000));
      run(2000);
      write_command(make(KIND_STEP, -3));
      write_command(make(KIND_SLEW, 7, 0));
      run(100);
      write_command(make(KIND_SLEW, 3000, 6000));
      run(100);
      write_command(make(KIND_SLEW, 2000, 2000));
      run(3000);

      // More than 2^16 - 1 ns left, replaced by a backward slew, then a rate
      // change in the middle of a forward slew
      write_command(make(KIND_SLEW, 70_000, 80_000));
      run(6000);
      write_command(make(KIND_SLEW, -10, 100));
      run(200);
      write_command(make(KIND_SLEW, 900, 1200));
      write_command(make(KIND_RATE, 1_000_000));
      run(1500);
      write_command(make(KIND_RATE, 0));
      if (saturated_checks == 0 || slew_left_checks < 1000) begin
        $error("slew scenario too thin: %0d saturated, %0d other cycles with slew left",
               saturated_checks, slew_left_checks);
        errors++;
      end
    end

    if (scenario == "all" || scenario == "random") begin
      repeat (60) begin
        case ($urandom_range(
            4
        ))
          0: write_command(make(KIND_RATE, longint'($urandom_range(2_000_000)) - 1_000_000));
          1: write_command(make(KIND_STEP, longint'(signed'($urandom))));
          2:
          write_command(make(KIND_SLEW, longint'($urandom_range(4000)) - 2000, $urandom_range(3000)
                        ));
          3: write_command(make_set(48'($urandom), 30'($urandom_range(999_999_999)), $urandom));
          default: write_command(make(KIND_INCR, NOMINAL - 5000 + $urandom_range(10000)));
        endcase
        run($urandom_range(200));
      end
    end

    if (scenario == "all" || scenario == "pins") begin
      static longint pin_rates[] = '{0, 1_000_000, -1_000_000};
      foreach (pin_rates[r]) begin
        $display("cycle %0d: pins at %0d ppb", cycle, pin_rates[r]);
        write_command(make(KIND_RATE, pin_rates[r]));
        write_command(make_set(48'd20 + 48'(r), 30'd999_990_000, 32'h0));
        set_pps(700 + 100 * r);
        start_pins_near(0, 1000 + 7 * r, 300);
        set_periodic(1, 48'd0, 30'd13, 8 + r, 4);
        run(6000);

        // Slew across a second boundary
        write_command(make_set(48'd30, 30'd999_999_000, 32'h0));
        write_command(make(KIND_SLEW, 1500, 3000));
        run(4000);
        write_command(make(KIND_SLEW, -900, 900));
        run(1500);

        // Step forward over a whole pulse, then back into one
        write_command(make(KIND_STEP, 999_999_600));
        run(400);
        write_command(make(KIND_STEP, -1150));
        run(800);
        write_command(make(KIND_STEP, 40));
        write_command(make(KIND_STEP, -2_000_000));
        run(600);
        write_command(make(KIND_STEP, 1_000_000_000 - 300));
        run(900);

        // Odd periods, one of them long, and a step while settling
        set_periodic(0, 48'd0, 30'd999_999_937, 37, 13);
        set_periodic(1, 48'd1, 30'd5, 1_000_000_007, 999_999_000);
        run(2000);
        write_command(make_set(48'd31, 30'd999_999_500, 32'h0));
        run(50);
        write_command(make(KIND_STEP, 333));
        run(2500);
        #1;
        cfg.phc_ctrl[PHC_CTRL_PER0_EN] = 1'b0;
        cfg.phc_ctrl[PHC_CTRL_PER1_EN] = 1'b0;
        cfg.phc_ctrl[PHC_CTRL_PPS_EN]  = 1'b0;
        run(100);
      end

      // Whole-ns increment, so that time now lands exactly on the edges
      $display("cycle %0d: pins with an increment of exactly 2 ns", cycle);
      write_command(make(KIND_INCR, longint'(2) << 32));
      write_command(make_set(48'd40, 30'd999_998_000, 32'h0));
      set_pps(700);
      set_periodic(0, 48'd40, 30'd999_999_010, 1000, 300);
      set_periodic(1, 48'd40, 30'd999_999_000, 8, 4);
      run(2000);
      write_command(make(KIND_STEP, -1002));
      run(1200);
      #1;
      cfg.phc_ctrl[PHC_CTRL_PER0_EN] = 1'b0;
      cfg.phc_ctrl[PHC_CTRL_PER1_EN] = 1'b0;
      cfg.phc_ctrl[PHC_CTRL_PPS_EN]  = 1'b0;
      run(100);
      write_command(make(KIND_RATE, 0));
    end

    if (scenario == "all" || scenario == "capture") begin
      $display("cycle %0d: captures at random phases", cycle);
      #1;
      cfg.phc_ctrl[PHC_CTRL_CAP0_EN] = 1'b1;
      capture_burst(40);
      #1;
      cfg.phc_ctrl[PHC_CTRL_CAP1_EN] = 1'b1;
      capture_burst(80);
      fork
        capture_burst(60);
        begin
          write_command(make(KIND_STEP, -5000));
          write_command(make(KIND_RATE, 1_000_000));
          write_command(make(KIND_SLEW, 700, 800));
        end
      join
      @(posedge clk);
      #1;
      cfg.phc_ctrl[PHC_CTRL_CAP0_EN] = 1'b0;
      capture_burst(20);
      #1;
      cfg.phc_ctrl[PHC_CTRL_CAP1_EN] = 1'b0;
      run(20);
      $display("cycle %0d: %0d captures taken, %0d overruns", cycle, captures_taken, overruns_seen);
      if (captures_taken < 20 || overruns_seen == 0) begin
        $error("capture scenario too thin: %0d captures, %0d overruns", captures_taken,
               overruns_seen);
        errors++;
      end
    end

    run(100);
    checking = 1'b0;
    pin_checking = 1'b0;
    $display("%0d cycles compared with the reference, %0d with the reset values", checks,
             early_checks);
    $display("%0d held adjustments, longest hold %0d cycles, %0d rate changes", holds_seen,
             longest_hold, rates_seen);
    $display("%0d cycles with slew left, %0d of them saturated",
             slew_left_checks + saturated_checks, saturated_checks);
    if (clear_mode == "bound" && longest_hold != HOLD_LIMIT) begin
      $error("longest hold %0d cycles, the bound test needs exactly %0d", longest_hold, HOLD_LIMIT);
      errors++;
    end
    if (clear_mode == "never" && (holds_seen != 0 || rates_seen < 5)) begin
      $error("%0d held adjustments and %0d rate changes without adj_clear", holds_seen, rates_seen);
      errors++;
    end
    $display("%0d pin cycles checked, %0d PPS edges, %0d and %0d periodic edges, %0d settlings",
             pin_checks, pps_edges, periodic_edges[0], periodic_edges[1], settles);
    if (scenario inside {"all", "pins"} && (pps_edges == 0 || periodic_edges[0] < 10
                                           || periodic_edges[1] < 10 || settles == 0)) begin
      $error("pin scenario saw too few edges");
      errors++;
    end
    if (errors == 0 && checks > 0 && early_checks > RESET_CHECK_CYCLES) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
