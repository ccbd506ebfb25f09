// Gate check against an engine that keeps its promise

module gate_proof
  import ul_pkg::*;
#(
    parameter bit RATE_10G = 1'b0,
    parameter bit STEADY   = 1'b0
) (
    input logic                   clk,
    input logic [     INCR_W-1:0] step,
    input logic [NUM_CLASSES-1:0] gate_open,
    input logic [  FLAT_NS_W-1:0] open_ns   [NUM_CLASSES],
    input logic [  FLAT_NS_W-1:0] close_ns  [NUM_CLASSES],
    input logic [  FLAT_NS_W-1:0] window_max[NUM_CLASSES],
    input logic                   settling,
    input logic [           47:0] threshold [NUM_CLASSES]
);

  localparam int unsigned DELTA_NS_W = 16;
  localparam int unsigned DELTA_W = DELTA_NS_W + FRAC_W;
  localparam int unsigned WIDE_W = FLAT_NS_W + FRAC_W + 1;
  localparam int unsigned AGES = 9;
  localparam int unsigned LENGTH_W = 16;

  // Ages of the samples a verdict in this cycle uses, and the first age at which it is checked
  localparam int unsigned GATE_AGE = 9;
  localparam int unsigned SLOT_AGE = 6;
  localparam logic [3:0] CHECK_AGE = 4'd12;
  localparam logic [2:0] WORD_PHASE_AHEAD = 3'(AHEAD_CYCLES % PHASE10_MOD);

  // Increments from -1000 ppm with a backward slew to +1000 ppm with a forward slew
  localparam logic [INCR_W-1:0] STEP_MIN = INCR_W'(64'd6548591452);
  localparam logic [INCR_W-1:0] STEP_MAX = INCR_W'(64'd15301078692);
  localparam logic [DELTA_W-1:0] BIAS = DELTA_W'(16) << FRAC_W;
  localparam logic [DELTA_W-1:0] SPAN_LIMIT = DELTA_W'(4096) << FRAC_W;

  // Class under proof. Every class runs the same loop body of the gate check, so class 0 stands
  // for all of them and the other seven leave the cone of the assertions.
  localparam logic [CLASS_W-1:0] watched = '0;

  // One nanosecond at which the watched gate is closed, free at the start
  logic       [  FLAT_NS_W-1:0] closed_ns;

  logic       [            3:0] age = '0;
  logic                         rst_n;
  logic                         rate_10g;
  logic       [            2:0] phase;
  flat_time_t                   ahead;
  flat_time_t                   ahead_history  [       AGES];
  logic       [       AGES-1:0] open_history;
  logic       [  FLAT_NS_W-1:0] close_history  [       AGES];
  logic       [  FLAT_NS_W-1:0] opening_history[       AGES];
  logic       [    DELTA_W-1:0] threshold_last;

  // Time ahead and increment of the last valid word before each sample
  logic                         word;
  flat_time_t                   word_ahead;
  logic       [     INCR_W-1:0] word_incr;
  logic       [       AGES-1:0] word_history;
  flat_time_t                   prior_history  [       AGES];
  logic       [     INCR_W-1:0] prior_incr     [       AGES];
  logic       [     FRAC_W-1:0] slot_frac;
  logic       [FLAT_NS_W/2-1:0] slot_ns_low;
  logic       [FLAT_NS_W/2-1:0] slot_ns_high;
  logic       [    DELTA_W-1:0] slot_mid_early;
  logic                         slot_valid;
  logic       [    DELTA_W-1:0] off_lo;
  logic       [    DELTA_W-1:0] off_mid;
  logic       [    DELTA_W-1:0] off_hi;
  logic       [    DELTA_W-1:0] off_start4;
  logic       [NUM_CLASSES-1:0] fit4;
  logic       [NUM_CLASSES-1:0] fit0;
  logic       [NUM_CLASSES-1:0] too_long;
  logic                         settle;
  logic       [   LENGTH_W-1:0] length_ns      [NUM_CLASSES];
  logic       [     WIDE_W-1:0] frame_end;
  logic       [     WIDE_W-1:0] gate_close;
  logic       [     WIDE_W-1:0] gate_opening;
  logic       [     WIDE_W-1:0] slot_time;
  logic       [     WIDE_W-1:0] start4;
  logic       [     WIDE_W-1:0] start0;
  logic       [     WIDE_W-1:0] prior_byte;
  logic       [     WIDE_W-1:0] closed_time;
  logic                         expected_fit4;
  logic                         expected_fit0;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    if (age != 4'hF) begin
      age <= age + 1'b1;
    end
  end

  assign rst_n = (age != '0);

  always_ff @(posedge clk) begin
    closed_ns <= closed_ns;
  end

  // Each job fixes the link rate, and the word phase counts modulo 5 from a free start
  assign rate_10g = RATE_10G;

  always_ff @(posedge clk) begin
    phase <= (phase == 3'(PHASE10_MOD - 1)) ? '0 : phase + 1'b1;
  end

  // A sample of time ahead belongs to the word at the pins AHEAD_CYCLES later, which is valid in
  // phases 0 and 2 at 10 Gb/s and always at 25 Gb/s
  always_comb begin
    logic [3:0] sum;
    sum = 4'(phase) + 4'(WORD_PHASE_AHEAD);
    if (sum >= 4'(PHASE10_MOD)) sum = sum - 4'(PHASE10_MOD);
    word = !rate_10g || (sum == 4'd0) || (sum == 4'd2);
  end

  always_ff @(posedge clk) begin
    if (word) begin
      word_ahead <= ahead;
      word_incr  <= step;
    end
  end

  // Time ahead moves forward by a bounded increment every cycle, the same one in a steady job
  logic [INCR_W-1:0] step_last;

  always_ff @(posedge clk) begin
    {ahead.ns, ahead.frac} <= {ahead.ns, ahead.frac} + (FLAT_NS_W + FRAC_W)'(step);
    step_last <= step;
  end

  always_comb begin
    assume (step >= STEP_MIN && step <= STEP_MAX);
    assume (!STEADY || age == '0 || step == step_last);
    assume (phase < 3'(PHASE10_MOD));
    assume (ahead.ns[FLAT_NS_W-1:FLAT_NS_W-2] == '0);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      assume (threshold[c] >= BIAS && threshold[c] - BIAS <= SPAN_LIMIT);
      length_ns[c] = LENGTH_W'(threshold[c][DELTA_W-1:FRAC_W]);
    end

    // The engine never reports a window across the closed nanosecond
    assume (!(gate_open[watched] && open_ns[watched] <= closed_ns &&
              closed_ns < close_ns[watched]));
  end

  ul_txsched_slots #(
      .DELTA_W(DELTA_W)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (1'b0),
      .rate_10g      (rate_10g),
      .ahead_flat    (ahead),
      .ahead_incr    (step),
      .phase         (phase),
      .slot_frac     (slot_frac),
      .slot_ns_low   (slot_ns_low),
      .slot_ns_high  (slot_ns_high),
      .slot_mid_early(slot_mid_early),
      .slot_valid    (slot_valid),
      .off_lo        (off_lo),
      .off_mid       (off_mid),
      .off_hi        (off_hi),
      .off_start4    (off_start4)
  );

  ul_txsched_gate #(
      .DELTA_NS_W (DELTA_NS_W),
      .DELTA_W    (DELTA_W),
      .LENGTH_NS_W(LENGTH_W)
  ) u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (1'b0),
      .rate_10g     (rate_10g),
      .gate_open    (gate_open),
      .open_ns      (open_ns),
      .close_ns     (close_ns),
      .window_max   (window_max),
      .settling     (settling),
      .ahead_ns     (ahead.ns),
      .slot_frac    (slot_frac),
      .slot_ns_low  (slot_ns_low[DELTA_NS_W+1:0]),
      .threshold    (threshold),
      .length_ns    (length_ns),
      .threshold_sci(threshold),
      .length_ns_sci(length_ns),
      .off_start4   (off_start4),
      .fit4         (fit4),
      .fit0         (fit0),
      .too_long     (too_long),
      .fit4_sci     (),
      .fit0_sci     (),
      .too_long_sci (),
      .settle       (settle)
  );

  // Remember what the verdict of each cycle was taken from
  always_ff @(posedge clk) begin
    ahead_history[0]   <= ahead;
    open_history[0]    <= gate_open[watched];
    close_history[0]   <= close_ns[watched];
    opening_history[0] <= open_ns[watched];
    threshold_last     <= threshold[watched];
    word_history[0]    <= word;
    prior_history[0]   <= word_ahead;
    prior_incr[0]      <= word_incr;
    for (int a = 1; a < AGES; a++) begin
      ahead_history[a] <= ahead_history[a-1];
      open_history[a] <= open_history[a-1];
      close_history[a] <= close_history[a-1];
      opening_history[a] <= opening_history[a-1];
      word_history[a] <= word_history[a-1];
      prior_history[a] <= prior_history[a-1];
      prior_incr[a] <= prior_incr[a-1];
    end
  end

  // Frame end and the /S/ times of both positions from the slot time, and the window reported
  // three cycles earlier. The lane-4 /S/ lies in lane 4 of the previous valid word.
  always_comb begin
    slot_time = {1'b0, ahead_history[SLOT_AGE-1].ns, ahead_history[SLOT_AGE-1].frac} -
        WIDE_W'(BIAS);
    frame_end = slot_time + WIDE_W'(threshold_last);
    if (rate_10g) begin
      prior_byte = WIDE_W'(((INCR_W + 3)'(prior_incr[SLOT_AGE-1]) * 5) >> 4);
    end else begin
      prior_byte = WIDE_W'(prior_incr[SLOT_AGE-1] >> 3);
    end
    start0 = {1'b0, ahead_history[SLOT_AGE-1].ns, ahead_history[SLOT_AGE-1].frac};
    start4 = {1'b0, prior_history[SLOT_AGE-1].ns, prior_history[SLOT_AGE-1].frac} + 4 * prior_byte;
    gate_close = {1'b0, close_history[GATE_AGE-1], 32'h0};
    gate_opening = {1'b0, opening_history[GATE_AGE-1], 32'h0};
    closed_time = {1'b0, closed_ns, 32'h0};
    expected_fit4 = open_history[GATE_AGE-1] && gate_opening <= start4 && frame_end <= gate_close;
    expected_fit0 = open_history[GATE_AGE-1] && gate_opening <= start0 && frame_end <= gate_close;
  end

  // The verdicts of a slot with a valid word are exactly the rule of the specification
  a_fit4_rule :
  assert property (@(posedge clk) age < CHECK_AGE || !word_history[SLOT_AGE-1] ||
      fit4[watched] == expected_fit4);

  a_fit0_rule :
  assert property (@(posedge clk) age < CHECK_AGE || !word_history[SLOT_AGE-1] ||
      fit0[watched] == expected_fit0);

  // No closed nanosecond overlaps the span from /S/ to the frame end
  a_no_byte_closed4 :
  assert property (@(posedge clk) age < CHECK_AGE || !word_history[SLOT_AGE-1] ||
      !(fit4[watched] && closed_time + (WIDE_W'(1) << FRAC_W) > start4 && closed_time < frame_end));

  a_no_byte_closed0 :
  assert property (@(posedge clk) age < CHECK_AGE || !word_history[SLOT_AGE-1] ||
      !(fit0[watched] && closed_time + (WIDE_W'(1) << FRAC_W) > start0 && closed_time < frame_end));

endmodule
