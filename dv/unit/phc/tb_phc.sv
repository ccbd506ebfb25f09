// Clock testbench against the integer reference

module tb_phc;
  import ul_pkg::*;
  import phc_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  // Cycles from the write to the first output that shows it
  localparam longint AHEAD_LATENCY = 6;
  localparam longint NOW_LATENCY = AHEAD_LATENCY + AHEAD_CYCLES;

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
  bit                checking;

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
  longint reset_cycle;
  bit ahead_landing[longint];
  bit now_landing[longint];
  bit ahead_pulse_due[longint];
  bit now_pulse_due[longint];
  int unsigned early_checks;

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

  // Check the change pulses and the disabled outputs in every cycle out of reset
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (cycle - reset_cycle <= RESET_CHECK_CYCLES) begin
        check_after_reset(cycle - reset_cycle);
      end
      if (time_bus.ahead_changed !== 1'b0 && !ahead_landing.exists(cycle)) begin
        $error("cycle %0d: ahead_changed pulses with no adjustment reaching time ahead", cycle);
        errors++;
      end
      if (time_bus.now_changed !== 1'b0 && !now_landing.exists(cycle)) begin
        $error("cycle %0d: now_changed pulses with no adjustment reaching time now", cycle);
        errors++;
      end
      if (ahead_pulse_due.exists(cycle) && time_bus.ahead_changed !== 1'b1) begin
        $error("cycle %0d: no ahead_changed pulse for the step or rate change", cycle);
        errors++;
      end
      if (now_pulse_due.exists(cycle) && time_bus.now_changed !== 1'b1) begin
        $error("cycle %0d: no now_changed pulse for the step or rate change", cycle);
        errors++;
      end
      if (!cfg.phc_ctrl[PHC_CTRL_PPS_EN] && pps_out !== 1'b0) begin
        $error("cycle %0d: pps_out is %b while PPS_EN is 0", cycle, pps_out);
        errors++;
      end
      for (int output_index = 0; output_index < 2; output_index++) begin
        if (!cfg.phc_ctrl[PHC_CTRL_PER0_EN+output_index] && periodic_out[output_index] !== 1'b0)
        begin
          $error("cycle %0d: periodic_out[%0d] is %b while its enable is 0", cycle, output_index,
                 periodic_out[output_index]);
          errors++;
        end
      end
    end
  end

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
    now_model.schedule(command, write_cycle);
    ahead_model.schedule(command, write_cycle);
    ahead_landing[write_cycle+AHEAD_LATENCY] = 1'b1;
    now_landing[write_cycle+NOW_LATENCY] = 1'b1;
    if (command.kind inside {KIND_STEP, KIND_RATE, KIND_INCR}) begin
      ahead_pulse_due[write_cycle+AHEAD_LATENCY] = 1'b1;
      now_pulse_due[write_cycle+NOW_LATENCY] = 1'b1;
    end
    @(posedge clk);
    #1;
    clear_writes();
    while (cfg.phc_busy) begin
      @(posedge clk);
      #1;
    end
    if (cycle != write_cycle + NOW_LATENCY + 1) begin
      $error("busy dropped %0d cycles after the write, expected %0d", cycle - write_cycle,
             NOW_LATENCY + 1);
      errors++;
    end
    @(negedge clk);
    #1;
    if (time_bus.now_ptp !== {now_model.sec(), now_model.ns(), now_model.frac()}) begin
      $error("read after the write response: %0d s %0d ns, reference %0d s %0d ns",
             time_bus.now_ptp.sec, time_bus.now_ptp.ns, now_model.sec(), now_model.ns());
      errors++;
    end
    $display("cycle %0d: %s %0d done, time now %0d s %0d ns, reference %0d s %0d ns", cycle,
             command.kind.name(), command.value, time_bus.now_ptp.sec, time_bus.now_ptp.ns,
             now_model.sec(), now_model.ns());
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

  initial begin
    static longint rates[] = '{-1_000_000, 0, 1_000_000, -1250, 123_457, -2_000_000, 0};
    static
    longint
    steps[] = '{40, -100, 999_999_999, -1_000_000_000, 2_147_483_647, -(longint'(1) << 31)};
    errors = 0;
    checks = 0;
    cycle = 0;
    checking = 1'b0;
    capture_in = 2'b00;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "phc_all";
    end
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "all";
    end
    clear_writes();
    cfg.phc_adj_ppb = '0;
    cfg.phc_incr = '0;
    cfg.phc_step_ns = '0;
    cfg.phc_slew_ns = '0;
    cfg.phc_slew_cycles = '0;
    cfg.phc_set_time = '0;
    cfg.phc_ctrl = '0;
    cfg.phc_per_start[0] = '0;
    cfg.phc_per_start[1] = '0;
    cfg.phc_per_period_ns[0] = '0;
    cfg.phc_per_period_ns[1] = '0;
    cfg.phc_per_width_ns[0] = '0;
    cfg.phc_per_width_ns[1] = '0;
    now_model = new(NOW_LATENCY);
    ahead_model = new(AHEAD_LATENCY);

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
    run(200);

    // Set just below a second boundary
    write_command(make_set(48'd100, 30'd999_999_000, 32'hFFFF_0000));
    run(500);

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

    run(100);
    checking = 1'b0;
    $display("%0d cycles compared with the reference, %0d with the reset values", checks,
             early_checks);
    if (errors == 0 && checks > 0 && early_checks > RESET_CHECK_CYCLES) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
