// Counter bank testbench

module tb_lib_cnt_bank;

  localparam int unsigned DEPTH = 256;
  localparam int unsigned LANES = 2;
  localparam int unsigned AMOUNT_W = 32;
  localparam int unsigned EVENTS = 8;
  localparam int unsigned EVENT_BASE = 200;
  localparam int unsigned DELTA_W = 16;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned HOT_COUNTERS = 4;
  localparam int unsigned COMMIT_SPACING = 3;
  localparam int unsigned READ_LIMIT = 64;

  logic                           clk;
  logic                           rst_n;
  logic                           sweep;
  logic            [   LANES-1:0] upd_valid;
  logic            [ INDEX_W-1:0] upd_index          [ LANES];
  logic            [AMOUNT_W-1:0] upd_amount         [ LANES];
  logic            [ DELTA_W-1:0] event_amount       [EVENTS];
  logic                           rd_req;
  logic            [ INDEX_W-1:0] rd_index;
  logic                           rd_valid;
  logic            [        63:0] rd_data;

  string                          test_name;
  int unsigned                    cycles;
  int unsigned                    errors;
  int unsigned                    sweep_left;
  int unsigned                    sweep_done_cycle;
  int unsigned                    frames;
  bit                             traffic_on;
  bit                             hammer_on;
  int unsigned                    hammer_index;
  int unsigned                    spacing;
  int unsigned                    reads_checked;
  int unsigned                    reads_mixed_halves;

  // Reference counters and every value each has taken since the last hard reset
  longint unsigned                model              [ DEPTH];
  longint unsigned                history            [ DEPTH] [$];

  ul_cnt_bank #(
      .DEPTH      (DEPTH),
      .LANES      (LANES),
      .AMOUNT_W   (AMOUNT_W),
      .EVENTS     (EVENTS),
      .EVENT_BASE (EVENT_BASE),
      .DELTA_W    (DELTA_W),
      .QUEUE_DEPTH(4)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep       (sweep),
      .upd_valid   (upd_valid),
      .upd_index   (upd_index),
      .upd_amount  (upd_amount),
      .event_amount(event_amount),
      .rd_req      (rd_req),
      .rd_index    (rd_index),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  // Sweep as the register block drives it
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_left <= 1024;
    end else if (sweep_left != 0) begin
      sweep_left <= sweep_left - 1;
      if (sweep_left == 1) begin
        sweep_done_cycle <= cycles;
      end
    end
  end

  assign sweep = !rst_n || sweep_left != 0;

  function automatic void model_clear();
    for (int n = 0; n < DEPTH; n++) begin
      model[n] = 0;
      history[n].delete();
      history[n].push_back(0);
    end
  endfunction

  function automatic void model_add(int unsigned index, longint unsigned amount);
    model[index] += amount;
    history[index].push_back(model[index]);
  endfunction

  function automatic int unsigned pick_index();
    int unsigned index;
    if ($urandom_range(0, 3) != 0) begin
      return $urandom_range(0, HOT_COUNTERS - 1);
    end
    do begin
      index = $urandom_range(0, DEPTH - 1);
    end while (index >= EVENT_BASE && index < EVENT_BASE + EVENTS);
    return index;
  endfunction

  // Amounts near 2^32 so that the upper half moves often
  function automatic logic [AMOUNT_W-1:0] pick_amount();
    case ($urandom_range(
        0, 3
    ))
      0: return AMOUNT_W'(1);
      1: return AMOUNT_W'($urandom_range(1, 2044));
      default: return AMOUNT_W'(32'hFFFF_FFFF - $urandom_range(0, 1 << 20));
    endcase
  endfunction

  // Drive indexed updates and events, and keep the model in step
  always @(posedge clk) begin
    logic [LANES-1:0] mask;
    upd_valid <= '0;
    for (int i = 0; i < EVENTS; i++) begin
      event_amount[i] <= '0;
    end
    if (rst_n && !sweep && traffic_on) begin
      if (hammer_on) begin
        upd_valid[0]  <= 1'b1;
        upd_index[0]  <= INDEX_W'(hammer_index);
        upd_amount[0] <= AMOUNT_W'(32'hFFFF_FFF0);
        model_add(hammer_index, 64'h0000_0000_FFFF_FFF0);
        frames++;
      end else if (spacing == 0 && $urandom_range(0, 1) == 0) begin
        mask = LANES'($urandom_range(1, (1 << LANES) - 1));
        for (int lane = 0; lane < LANES; lane++) begin
          if (mask[lane]) begin
            logic [ INDEX_W-1:0] index;
            logic [AMOUNT_W-1:0] amount;
            index  = INDEX_W'(pick_index());
            amount = pick_amount();
            upd_valid[lane]  <= 1'b1;
            upd_index[lane]  <= index;
            upd_amount[lane] <= amount;
            model_add(index, 64'(amount));
          end
        end
        spacing <= COMMIT_SPACING - 1;
        frames++;
      end else if (spacing != 0) begin
        spacing <= spacing - 1;
      end
      for (int i = 0; i < EVENTS; i++) begin
        if ($urandom_range(0, 15) == 0) begin
          logic [DELTA_W-1:0] amount;
          amount = (i == 1) ? DELTA_W'($urandom_range(64, 2044)) : DELTA_W'(1);
          event_amount[i] <= amount;
          model_add(EVENT_BASE + i, 64'(amount));
        end
      end
    end
  end

  // One read, checked against every value the counter has taken
  task automatic read_counter(input int unsigned index, output longint unsigned value);
    int unsigned waited;
    rd_req   <= 1'b1;
    rd_index <= INDEX_W'(index);
    @(posedge clk);
    rd_req <= 1'b0;
    waited = 0;
    while (!rd_valid) begin
      @(posedge clk);
      waited++;
      if (waited > READ_LIMIT + 1100) begin
        $fatal(1, "read of counter %0d got no answer", index);
      end
    end
    value = rd_data;
  endtask

  task automatic check_read(input int unsigned index);
    longint unsigned value;
    bit              found;
    read_counter(index, value);
    found = 1'b0;
    for (int k = 0; k < history[index].size(); k++) begin
      if (history[index][k] == value) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      $error("counter %0d read 0x%016h, which it never held (now 0x%016h)", index, value,
             model[index]);
      errors++;
    end
    reads_checked++;
  endtask

  task automatic check_exact(input string phase);
    longint unsigned value;
    for (int n = 0; n < DEPTH; n++) begin
      read_counter(n, value);
      if (value != model[n]) begin
        $error("%s: counter %0d reads 0x%016h, expected 0x%016h", phase, n, value, model[n]);
        errors++;
      end
    end
    $display("[%0d] %s: all %0d counters match", cycles, phase, DEPTH);
  endtask

  task automatic hard_reset();
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    model_clear();
    rst_n <= 1'b1;
  endtask

  task automatic random_phase(input int unsigned length);
    int unsigned stop;
    stop = cycles + length;
    while (cycles < stop) begin
      repeat ($urandom_range(0, 6)) @(posedge clk);
      check_read($urandom_range(0, 1) == 0 ? $urandom_range(0, HOT_COUNTERS - 1) : $urandom_range(
                 0, DEPTH - 1));
    end
  endtask

  initial begin
    longint unsigned value;
    cycles = 0;
    errors = 0;
    frames = 0;
    spacing = 0;
    reads_checked = 0;
    reads_mixed_halves = 0;
    traffic_on = 1'b0;
    hammer_on = 1'b0;
    hammer_index = 0;
    rd_req = 1'b0;
    rd_index = '0;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "lib_cnt_bank";
    end
    model_clear();

    // Hold the assertions off until after the first edge in reset. In a four-state run every
    // register is X before that edge, and the RAM checker would see unknown enables.
    $assertoff(0, u_dut);
    rst_n <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    $asserton(0, u_dut);

    // Sweep from a random memory state, a read offered in the first cycle waits for it
    $display("[%0d] hard reset and sweep", cycles);
    hard_reset();
    read_counter(5, value);
    if (value != 0 || cycles < sweep_done_cycle) begin
      $error("read in the first cycle after reset returned 0x%016h at cycle %0d, sweep ended %0d",
             value, cycles, sweep_done_cycle);
      errors++;
    end
    check_exact("after the sweep");

    // Frames and events with reads of hot counters
    $display("[%0d] random updates with reads", cycles);
    traffic_on = 1'b1;
    random_phase(20000);

    // Back-to-back updates of one counter, each read during the run
    $display("[%0d] back-to-back updates of one counter", cycles);
    for (int round = 0; round < 20; round++) begin
      hammer_index = $urandom_range(0, HOT_COUNTERS - 1);
      hammer_on = 1'b1;
      repeat ($urandom_range(5, 40)) @(posedge clk);
      hammer_on = 1'b0;
      check_read(hammer_index);
      repeat ($urandom_range(0, 10)) @(posedge clk);
    end

    traffic_on = 1'b0;
    repeat (100) @(posedge clk);
    check_exact("after random traffic");

    // Hard reset in mid-traffic
    $display("[%0d] hard reset under traffic", cycles);
    traffic_on = 1'b1;
    repeat (500) @(posedge clk);
    hard_reset();
    read_counter(0, value);
    if (value != 0 || cycles < sweep_done_cycle) begin
      $error("read after the second reset returned 0x%016h at cycle %0d, sweep ended %0d", value,
             cycles, sweep_done_cycle);
      errors++;
    end
    random_phase(5000);
    traffic_on = 1'b0;
    repeat (100) @(posedge clk);
    check_exact("after the reset under traffic");

    $display("[%0d] %0d update entries, %0d checked reads", cycles, frames, reads_checked);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
