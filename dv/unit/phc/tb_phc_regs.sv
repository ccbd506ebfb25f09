// Clock register block and time pins together

module tb_phc_regs;
  import ul_pkg::*;
  import phc_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam logic [31:0] CAP0_EVENT = 32'h1;
  localparam logic [31:0] CAP0_OVERRUN = 32'h2;
  localparam logic [31:0] CAP1_EVENT = 32'h4;
  localparam logic [31:0] CAP1_OVERRUN = 32'h8;

  logic                         clk;
  logic                         rst_n;
  logic                         acc_start;
  logic                         acc_write;
  logic        [CSR_ADDR_W-1:0] acc_addr;
  logic        [CSR_DATA_W-1:0] acc_wdata;
  logic        [           3:0] acc_wstrb;
  logic                         acc_hit;
  logic                         acc_done;
  logic        [CSR_DATA_W-1:0] acc_rdata;
  logic                         acc_error;
  logic                         adjust_waiting;
  logic        [           1:0] capture_in;
  logic                         pps_out;
  logic        [           1:0] periodic_out;
  longint                       cycle;
  longint                       reset_cycle;
  int unsigned                  errors;
  string                        test_name;

  ul_cfg_if cfg ();
  ul_time_if time_bus ();

  ul_csr_phc u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .acc_start     (acc_start),
      .acc_write     (acc_write),
      .acc_addr      (acc_addr),
      .acc_wdata     (acc_wdata),
      .acc_wstrb     (acc_wstrb),
      .acc_hit       (acc_hit),
      .acc_done      (acc_done),
      .acc_rdata     (acc_rdata),
      .acc_error     (acc_error),
      .adjust_waiting(adjust_waiting),
      .cfg           (cfg.csr),
      .time_bus      (time_bus.user)
  );

  ul_phc u_phc (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg.phc),
      .time_bus    (time_bus.phc),
      .capture_in  (capture_in),
      .pps_out     (pps_out),
      .periodic_out(periodic_out)
  );

  logic clear_enable;

  assign time_bus.adj_clear = clear_enable;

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

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      $error("cycle %0d: %s", cycle, message);
      errors++;
    end
  endtask

  // One register access on the block's internal port
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] data,
                         input logic [3:0] strobes, output logic [31:0] rdata, output bit error);
    @(posedge clk);
    #1;
    acc_start = 1'b1;
    acc_write = write;
    acc_addr  = addr;
    acc_wdata = data;
    acc_wstrb = strobes;
    @(posedge clk);
    #1;
    acc_start = 1'b0;
    while (!acc_done) begin
      @(posedge clk);
      #1;
    end
    rdata = acc_rdata;
    error = acc_error;
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data, input bit refused,
                              input string what);
    logic [31:0] rdata;
    bit error;
    access (1'b1, addr, data, 4'hF, rdata, error);
    check(error == refused, $sformatf(
          "%s: write of 0x%08h %s", what, data, refused ? "taken, expected SLVERR" : "refused"));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] rdata;
    bit error;
    access (1'b0, addr, 32'h0, 4'h0, rdata, error);
    check(!error && rdata == expected, $sformatf(
          "%s: read 0x%08h, expected 0x%08h", what, rdata, expected));
  endtask

  // Time now by the reset law, with no adjustment made
  function automatic logic [127:0] now_at(longint since_reset);
    return (since_reset <= 2) ? '0 : 128'(since_reset - 2) * 128'(NOMINAL);
  endfunction

  // Raise a capture input between clock edges and return the cycle whose edge samples it
  task automatic capture_edge(input int n, output longint sample_cycle);
    @(posedge clk);
    #3;
    capture_in[n] = 1'b1;
    sample_cycle  = cycle + 1 - reset_cycle;
    repeat (3) @(posedge clk);
    #3;
    capture_in[n] = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  task automatic expect_capture(input int n, input longint sample_cycle);
    logic [127:0] expected;
    logic [ 15:0] base;
    expected = now_at(sample_cycle);
    base = (n == 0) ? REG_PHC_CAP0_NS : REG_PHC_CAP1_NS;
    read_expect(base, 32'(expected[95:32] % 128'(NS_PER_SEC)), $sformatf("CAP%0d_NS", n));
    read_expect(base + 16'h4, 32'(expected[95:32] / 128'(NS_PER_SEC)), $sformatf("CAP%0d_SEC_L", n
                ));
    read_expect(base + 16'h8, 32'h0, $sformatf("CAP%0d_SEC_H", n));
  endtask

  int unsigned capture_pulses  [2];
  int unsigned periodic_rises;
  logic        periodic_before;
  int unsigned incr_pulses;
  int unsigned pending_cycles;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int n = 0; n < 2; n++) begin
        if (cfg.ev_capture[n] === 1'b1) begin
          capture_pulses[n]++;
        end
      end
      if (periodic_out[0] && !periodic_before) begin
        periodic_rises++;
      end
      periodic_before <= periodic_out[0];
      if (cfg.phc_wr_incr === 1'b1) begin
        incr_pulses++;
      end
      if (time_bus.adj_pending === 1'b1) begin
        pending_cycles++;
      end
    end
  end

  // Write an adjustment, then read PHC_STATUS in the next access
  task automatic adjust_then_status(input logic [15:0] addr, input logic [31:0] data,
                                    input string what);
    write_expect(addr, data, 1'b0, what);
    check(!cfg.phc_busy, $sformatf("%s: response before the clock finished", what));
    read_expect(REG_PHC_STATUS, 32'h0, $sformatf("PHC_STATUS right after %s", what));
  endtask

  // Increment range, the increments of ADJ_PPB -1,000,000 and +1,000,000
  task automatic check_increment_range();
    longint lowest;
    longint highest;
    logic [31:0] rdata;
    bit error;
    lowest  = rate_increment(-1_000_000);
    highest = rate_increment(1_000_000);
    $display("cycle %0d: increment range %h to %h", cycle, lowest, highest);
    check(lowest[39:32] == 8'd2 && highest[39:32] == 8'd2, "range leaves INCR_NS 2");
    incr_pulses = 0;
    pending_cycles = 0;

    // Bounds and one step past them, through INCR_FRAC
    write_expect(REG_PHC_INCR_FRAC, lowest[31:0] - 32'd1, 1'b1, "INCR_FRAC below the range");
    read_expect(REG_PHC_INCR_FRAC, 32'h8F5C_28F6, "INCR_FRAC after a refused write");
    write_expect(REG_PHC_INCR_FRAC, highest[31:0] + 32'd1, 1'b1, "INCR_FRAC above the range");
    write_expect(REG_PHC_INCR_FRAC, 32'hFFFF_FFFF, 1'b1, "INCR_FRAC all ones");
    write_expect(REG_PHC_INCR_FRAC, 32'h0, 1'b1, "INCR_FRAC zero");
    access (1'b1, REG_PHC_INCR_FRAC, 32'h0100_0000, 4'b1000, rdata, error);
    check(error, "INCR_FRAC byte-3 write to 0x018F5C28F6 taken");
    access (1'b1, REG_PHC_INCR_FRAC, 32'h0000_0090, 4'b0001, rdata, error);
    check(!error, "INCR_FRAC byte-0 write to 0x028F5C2890 refused");
    write_expect(REG_PHC_INCR_FRAC, lowest[31:0], 1'b0, "INCR_FRAC at the bottom");
    read_expect(REG_PHC_INCR_FRAC, lowest[31:0], "INCR_FRAC at the bottom");
    check(incr_pulses == 0, "INCR_FRAC write applied an increment");

    // INCR_NS other than 2 is outside the range whatever the fraction
    write_expect(REG_PHC_INCR_NS, 32'd3, 1'b1, "INCR_NS 3");
    write_expect(REG_PHC_INCR_NS, 32'd1, 1'b1, "INCR_NS 1");
    read_expect(REG_PHC_INCR_NS, 32'd2, "INCR_NS after refused writes");
    check(incr_pulses == 0, "refused INCR_NS write applied an increment");
    check(time_bus.now_incr == INCR_W'(NOMINAL), "increment changed by refused writes");

    // Rate changes complete with adj_clear low and never raise adj_pending
    clear_enable = 1'b0;
    adjust_then_status(REG_PHC_INCR_NS, 32'd2, "INCR_NS 2 at the bottom");
    check(incr_pulses == 1, "INCR_NS write gave no increment");
    check(time_bus.now_incr == INCR_W'(lowest) && time_bus.ahead_incr == INCR_W'(lowest), $sformatf(
          "increment %h after the bottom write, expected %h", time_bus.now_incr, lowest));
    write_expect(REG_PHC_INCR_FRAC, highest[31:0], 1'b0, "INCR_FRAC at the top");
    check(time_bus.now_incr == INCR_W'(lowest), "INCR_FRAC write changed the increment");
    adjust_then_status(REG_PHC_INCR_NS, 32'd2, "INCR_NS 2 at the top");
    check(time_bus.now_incr == INCR_W'(highest), $sformatf(
          "increment %h after the top write, expected %h", time_bus.now_incr, highest));
    adjust_then_status(REG_PHC_ADJ_PPB, 32'd1_000_000, "ADJ_PPB +1,000,000");
    check(time_bus.now_incr == INCR_W'(highest), "ADJ_PPB +1,000,000 and the top differ");
    adjust_then_status(REG_PHC_ADJ_PPB, -32'sd1_000_000, "ADJ_PPB -1,000,000");
    check(time_bus.now_incr == INCR_W'(lowest), "ADJ_PPB -1,000,000 and the bottom differ");
    adjust_then_status(REG_PHC_ADJ_PPB, -32'sd1250, "ADJ_PPB -1250");
    check(time_bus.now_incr == INCR_W'(rate_increment(-1250)), "ADJ_PPB -1250");
    check(pending_cycles == 0, $sformatf(
          "adj_pending high for %0d cycles on rate changes", pending_cycles));
    read_expect(REG_PHC_INCR_FRAC, highest[31:0], "INCR_FRAC reads what was written");
    clear_enable = 1'b1;

    // Held adjustments also read ADJUST_PENDING as 0 in the next access
    adjust_then_status(REG_PHC_STEP_NS, 32'd40, "STEP_NS 40");
    adjust_then_status(REG_PHC_SLEW_NS, 32'd5, "SLEW_NS 5");
    adjust_then_status(REG_PHC_CTRL, 32'h1 << PHC_CTRL_SET, "PHC_CTRL.SET");
    check(pending_cycles > 0, "held adjustments never raised adj_pending");
  endtask

  initial begin
    longint sample_cycle;
    longint first_sample;
    errors = 0;
    cycle = 0;
    capture_in = 2'b00;
    acc_start = 1'b0;
    acc_write = 1'b0;
    acc_addr = '0;
    acc_wdata = '0;
    acc_wstrb = '0;
    capture_pulses = '{0, 0};
    periodic_rises = 0;
    periodic_before = 1'b0;
    clear_enable = 1'b1;
    incr_pulses = 0;
    pending_cycles = 0;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "phc_regs";
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_cycle = cycle;
    $display("cycle %0d: reset released", cycle);

    // PPS width: reset value, range and the enable lock
    $display("cycle %0d: PPS_WIDTH_NS", cycle);
    read_expect(REG_PHC_PPS_WIDTH_NS, 32'd100_000_000, "PPS_WIDTH_NS after reset");
    read_expect(REG_PHC_CAP_STATUS, 32'h0, "CAP_STATUS after reset");
    read_expect(REG_PHC_STATUS, 32'h0, "PHC_STATUS after reset");
    write_expect(REG_PHC_PPS_WIDTH_NS, 32'd3, 1'b1, "PPS_WIDTH_NS below range");
    write_expect(REG_PHC_PPS_WIDTH_NS, 32'd999_999_997, 1'b1, "PPS_WIDTH_NS above range");
    read_expect(REG_PHC_PPS_WIDTH_NS, 32'd100_000_000, "PPS_WIDTH_NS after refused writes");
    write_expect(REG_PHC_PPS_WIDTH_NS, 32'd4, 1'b0, "PPS_WIDTH_NS at the bottom");
    write_expect(REG_PHC_PPS_WIDTH_NS, 32'd999_999_996, 1'b0, "PPS_WIDTH_NS at the top");
    write_expect(REG_PHC_CTRL, 32'h1 << PHC_CTRL_PPS_EN, 1'b0, "PPS_EN");
    write_expect(REG_PHC_PPS_WIDTH_NS, 32'd500, 1'b1, "PPS_WIDTH_NS while PPS_EN");
    read_expect(REG_PHC_PPS_WIDTH_NS, 32'd999_999_996, "PPS_WIDTH_NS after the locked write");
    check(cfg.phc_pps_width_ns == 30'd999_999_996, "PPS width not passed to the clock");
    write_expect(REG_PHC_CTRL, 32'h0, 1'b0, "PPS_EN off");

    // Periodic settings out of range: taken, flagged, output low
    $display("cycle %0d: periodic settings and PERn_ERROR", cycle);
    write_expect(REG_PHC_PER0_WIDTH_NS, 32'd3, 1'b0, "PER0_WIDTH_NS 3");
    write_expect(REG_PHC_PER0_PERIOD_NS, 32'd100, 1'b0, "PER0_PERIOD_NS 100");
    write_expect(REG_PHC_CTRL, 32'h1 << PHC_CTRL_PER0_EN, 1'b0, "PER0_EN with width 3");
    read_expect(REG_PHC_STATUS, 32'h1 << PHC_STATUS_PER0_ERROR, "PHC_STATUS, width 3");
    read_expect(REG_PHC_CTRL, 32'h1 << PHC_CTRL_PER0_EN, "PHC_CTRL reads the enable back");
    write_expect(REG_PHC_PER0_WIDTH_NS, 32'd4, 1'b1, "PER0_WIDTH_NS while PER0_EN");
    write_expect(REG_PHC_PER0_START_NS, 32'd4, 1'b1, "PER0_START_NS while PER0_EN");
    write_expect(REG_PHC_PER1_WIDTH_NS, 32'd4, 1'b0, "PER1_WIDTH_NS while only PER0_EN");
    repeat (2000) @(posedge clk);
    check(periodic_rises == 0, "periodic_out[0] toggled with settings out of range");
    write_expect(REG_PHC_CTRL, 32'h0, 1'b0, "PER0_EN off");
    read_expect(REG_PHC_STATUS, 32'h0, "PHC_STATUS, disabled");

    write_expect(REG_PHC_PER0_WIDTH_NS, 32'd97, 1'b0, "PER0_WIDTH_NS 97");
    write_expect(REG_PHC_CTRL, 32'h1 << PHC_CTRL_PER0_EN, 1'b0, "PER0_EN with period - width 3");
    read_expect(REG_PHC_STATUS, 32'h1 << PHC_STATUS_PER0_ERROR, "PHC_STATUS, period - width 3");
    write_expect(REG_PHC_CTRL, 32'h0, 1'b0, "PER0_EN off");
    write_expect(REG_PHC_PER0_WIDTH_NS, 32'd96, 1'b0, "PER0_WIDTH_NS 96");
    write_expect(REG_PHC_PER0_START_NS, 32'd1_000_000_000, 1'b0, "PER0_START_NS 10^9");
    write_expect(REG_PHC_CTRL, 32'h1 << PHC_CTRL_PER0_EN, 1'b0, "PER0_EN with START_NS 10^9");
    read_expect(REG_PHC_STATUS, 32'h1 << PHC_STATUS_PER0_ERROR, "PHC_STATUS, START_NS 10^9");
    write_expect(REG_PHC_CTRL, 32'h0, 1'b0, "PER0_EN off");
    write_expect(REG_PHC_PER0_START_NS, 32'd0, 1'b0, "PER0_START_NS 0");
    write_expect(REG_PHC_PER0_START_SEC_H, 32'd2, 1'b0, "PER0_START_SEC_H 2");
    write_expect(REG_PHC_CTRL, 32'h1 << PHC_CTRL_PER0_EN, 1'b0, "PER0_EN with seconds 2^33");
    read_expect(REG_PHC_STATUS, 32'h1 << PHC_STATUS_PER0_ERROR, "PHC_STATUS, seconds 2^33");
    write_expect(REG_PHC_CTRL, 32'h0, 1'b0, "PER0_EN off");
    write_expect(REG_PHC_PER0_START_SEC_H, 32'd1, 1'b0, "PER0_START_SEC_H 1");
    write_expect(REG_PHC_PER0_START_SEC_H, 32'd0, 1'b0, "PER0_START_SEC_H 0");

    // In range: the output runs, with period 100 ns and width 96 ns
    write_expect(REG_PHC_PER0_START_NS, 32'd20_000, 1'b0, "PER0_START_NS 20 us");
    write_expect(REG_PHC_CTRL, 32'h1 << PHC_CTRL_PER0_EN, 1'b0, "PER0_EN in range");
    read_expect(REG_PHC_STATUS, 32'h0, "PHC_STATUS, in range");
    periodic_rises = 0;
    repeat (20_000 / 2 + 4000) @(posedge clk);
    check(periodic_rises > 30, $sformatf("periodic_out[0] rose %0d times", periodic_rises));
    write_expect(REG_PHC_CTRL, 32'h0, 1'b0, "PER0_EN off");
    $display("cycle %0d: periodic_out[0] rose %0d times", cycle, periodic_rises);

    // Captures: event, overrun, W1C and the byte strobe
    $display("cycle %0d: captures", cycle);
    write_expect(REG_PHC_CTRL, (32'h1 << PHC_CTRL_CAP0_EN) | (32'h1 << PHC_CTRL_CAP1_EN), 1'b0,
                 "CAP0_EN and CAP1_EN");
    capture_edge(0, first_sample);
    read_expect(REG_PHC_CAP_STATUS, CAP0_EVENT, "CAP_STATUS after one edge");
    expect_capture(0, first_sample);
    capture_edge(0, sample_cycle);
    read_expect(REG_PHC_CAP_STATUS, CAP0_EVENT | CAP0_OVERRUN, "CAP_STATUS after two edges");
    expect_capture(0, first_sample);
    capture_edge(1, sample_cycle);
    read_expect(REG_PHC_CAP_STATUS, CAP0_EVENT | CAP0_OVERRUN | CAP1_EVENT,
                "CAP_STATUS after an edge on input 1");
    expect_capture(1, sample_cycle);
    begin
      logic [31:0] rdata;
      bit error;
      access (1'b1, REG_PHC_CAP_STATUS, CAP0_EVENT, 4'b1110, rdata, error);
      check(!error, "CAP_STATUS write without byte 0 refused");
    end
    read_expect(REG_PHC_CAP_STATUS, CAP0_EVENT | CAP0_OVERRUN | CAP1_EVENT,
                "CAP_STATUS after a write without byte 0");
    write_expect(REG_PHC_CAP_STATUS, CAP0_EVENT, 1'b0, "CAP0_EVENT clear");
    read_expect(REG_PHC_CAP_STATUS, CAP0_OVERRUN | CAP1_EVENT, "CAP_STATUS after clearing EVENT");
    capture_edge(0, sample_cycle);
    read_expect(REG_PHC_CAP_STATUS, CAP0_EVENT | CAP0_OVERRUN | CAP1_EVENT,
                "CAP_STATUS after a new edge");
    expect_capture(0, sample_cycle);
    write_expect(REG_PHC_CAP_STATUS, CAP0_OVERRUN | CAP1_EVENT, 1'b0, "CAP0_OVERRUN clear");
    read_expect(REG_PHC_CAP_STATUS, CAP0_EVENT, "CAP_STATUS after clearing OVERRUN");
    write_expect(REG_PHC_CTRL, 32'h1 << PHC_CTRL_CAP1_EN, 1'b0, "CAP0_EN off");
    capture_edge(0, sample_cycle);
    read_expect(REG_PHC_CAP_STATUS, CAP0_EVENT, "CAP_STATUS after an edge while disabled");
    write_expect(REG_PHC_CAP_STATUS, 32'hF, 1'b0, "CAP_STATUS clear all");
    read_expect(REG_PHC_CAP_STATUS, 32'h0, "CAP_STATUS after clearing all");
    check(capture_pulses[0] == 3 && capture_pulses[1] == 1, $sformatf(
          "capture interrupt pulses %0d and %0d, expected 3 and 1",
          capture_pulses[0],
          capture_pulses[1]
          ));

    check_increment_range();

    repeat (20) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
