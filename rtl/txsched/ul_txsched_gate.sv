// Gate check of the release core

module ul_txsched_gate
  import ul_pkg::*;
#(
    parameter int unsigned DELTA_NS_W = 16,
    parameter int unsigned DELTA_W = DELTA_NS_W + FRAC_W,
    parameter int unsigned LENGTH_NS_W = 16,
    parameter logic [DELTA_W-1:0] SLOT_BIAS = DELTA_W'(16) << FRAC_W
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic rate_10g,

    // Engine report for the lead time, seven cycles old
    input logic [NUM_CLASSES-1:0] gate_open,
    input logic [  FLAT_NS_W-1:0] open_ns   [NUM_CLASSES],
    input logic [  FLAT_NS_W-1:0] close_ns  [NUM_CLASSES],
    input logic [  FLAT_NS_W-1:0] window_max[NUM_CLASSES],
    input logic                   settling,
    input logic [  FLAT_NS_W-1:0] ahead_ns,

    // Slot time minus the bias, fraction in stage 1 and low ns in stage 2
    input logic [    FRAC_W-1:0] slot_frac,
    input logic [DELTA_NS_W+1:0] slot_ns_low,

    // Frame end above the biased slot time, the frame length in ns, each without and with the
    // SCI, and the /S/ time of the lane-4 position above the biased slot time, in stage 3
    input logic [    DELTA_W-1:0] threshold    [NUM_CLASSES],
    input logic [LENGTH_NS_W-1:0] length_ns    [NUM_CLASSES],
    input logic [    DELTA_W-1:0] threshold_sci[NUM_CLASSES],
    input logic [LENGTH_NS_W-1:0] length_ns_sci[NUM_CLASSES],
    input logic [    DELTA_W-1:0] off_start4,

    // Verdicts in stage 4 for the lane-4 and the lane-0 position, in both forms
    output logic [NUM_CLASSES-1:0] fit4,
    output logic [NUM_CLASSES-1:0] fit0,
    output logic [NUM_CLASSES-1:0] too_long,
    output logic [NUM_CLASSES-1:0] fit4_sci,
    output logic [NUM_CLASSES-1:0] fit0_sci,
    output logic [NUM_CLASSES-1:0] too_long_sci,
    output logic                   settle
);

  localparam int unsigned HALF_W = FLAT_NS_W / 2;

  // Close times are kept modulo 2^CLOSE_W ns once they are known to lie within 2^DELTA_NS_W ns
  localparam int unsigned CLOSE_W = DELTA_NS_W + 2;

  // Engine samples wait this many cycles so that they come from three cycles before the slot
  localparam int unsigned WAIT_STAGES = 3;

  // A frame is too long when its length in whole ns plus this margin exceeds the longest window.
  // The margin covers the rounding of the span down to whole ns and the distance from an opening
  // to the slot time of the first position whose /S/ is at or after it, which is below one word
  // spacing: one increment at 25G and three at 10G.
  localparam int unsigned TOO_LONG_MARGIN_25G_NS = 4;
  localparam int unsigned TOO_LONG_MARGIN_10G_NS = 9;
  localparam int unsigned WINDOW_W = LENGTH_NS_W + 1;

  typedef struct packed {
    logic               open;
    logic               distant;
    logic               past;
    logic [CLOSE_W-1:0] close;
    logic               early;
    logic               late;
    logic [CLOSE_W-1:0] opening;
  } sample_t;

  // Stage a: split differences of the close and time ahead, and of time ahead and the opening
  logic    [NUM_CLASSES-1:0] open_a;
  logic    [       HALF_W:0] high_a          [NUM_CLASSES];
  logic    [       HALF_W:0] low_a           [NUM_CLASSES];
  logic    [    CLOSE_W-1:0] close_a         [NUM_CLASSES];
  logic    [       HALF_W:0] open_high_a     [NUM_CLASSES];
  logic    [       HALF_W:0] open_low_a      [NUM_CLASSES];
  logic    [       HALF_W:0] late_high_a     [NUM_CLASSES];
  logic    [       HALF_W:0] late_low_a      [NUM_CLASSES];
  logic    [    CLOSE_W-1:0] opening_a       [NUM_CLASSES];

  // Stage b and the wait stages
  sample_t                   sample_b        [NUM_CLASSES];
  sample_t                   sample_wait     [WAIT_STAGES] [NUM_CLASSES];

  // Stages 1 to 4 against the slot
  sample_t                   sample_1        [NUM_CLASSES];
  logic    [     FRAC_W-1:0] frac_1;
  logic                      borrow_1;
  sample_t                   sample_2        [NUM_CLASSES];
  logic    [     FRAC_W-1:0] frac_2;
  logic    [    CLOSE_W-1:0] ns_2            [NUM_CLASSES];
  logic    [    CLOSE_W-1:0] open_ns_2       [NUM_CLASSES];
  logic    [NUM_CLASSES-1:0] ready_3;
  logic    [NUM_CLASSES-1:0] neg_3;
  logic    [NUM_CLASSES-1:0] big_3;
  logic    [    DELTA_W-1:0] delta_3         [NUM_CLASSES];
  logic    [NUM_CLASSES-1:0] open_before_3;
  logic    [NUM_CLASSES-1:0] open_after_3;
  logic    [    DELTA_W-1:0] open_delta_3    [NUM_CLASSES];
  logic    [NUM_CLASSES-1:0] close_fit_4;
  logic    [NUM_CLASSES-1:0] close_fit_sci_4;
  logic    [NUM_CLASSES-1:0] open4_4;
  logic    [NUM_CLASSES-1:0] open0_4;

  // Longest windows
  logic    [NUM_CLASSES-1:0] window_short;
  logic    [   WINDOW_W-1:0] window_low      [NUM_CLASSES];

  // Settling seen in any stage
  logic    [            8:0] settle_history;
  logic    [   WINDOW_W-1:0] margin;

  // Take the engine report and subtract time ahead in two halves
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open_a <= '0;
    end else begin
      open_a <= gate_open;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      high_a[c] <= {1'b0, close_ns[c][FLAT_NS_W-1:HALF_W]} - {1'b0, ahead_ns[FLAT_NS_W-1:HALF_W]};
      low_a[c] <= {1'b0, close_ns[c][HALF_W-1:0]} - {1'b0, ahead_ns[HALF_W-1:0]};
      close_a[c] <= close_ns[c][CLOSE_W-1:0];
      open_high_a[c] <= {1'b0, ahead_ns[FLAT_NS_W-1:HALF_W]} -
          {1'b0, open_ns[c][FLAT_NS_W-1:HALF_W]};
      open_low_a[c] <= {1'b0, ahead_ns[HALF_W-1:0]} - {1'b0, open_ns[c][HALF_W-1:0]};
      late_high_a[c] <= {1'b0, open_ns[c][FLAT_NS_W-1:HALF_W]} -
          {1'b0, ahead_ns[FLAT_NS_W-1:HALF_W]};
      late_low_a[c] <= {1'b0, open_ns[c][HALF_W-1:0]} - {1'b0, ahead_ns[HALF_W-1:0]};
      opening_a[c] <= open_ns[c][CLOSE_W-1:0];
    end
  end

  // A split difference of at least 2^DELTA_NS_W ns. An opening that far before time ahead lies
  // before every position judged, and one that far after it lies after them.
  function automatic logic far_apart(logic [HALF_W:0] high, logic [HALF_W:0] low);
    logic borrow;
    logic high_zero;
    logic high_negative;
    borrow = low[HALF_W];
    high_zero = (high == '0 && !borrow) || (high == (HALF_W + 1)'(1) && borrow);
    high_negative = high[HALF_W] || (high == '0 && borrow);
    return !high_negative && (!high_zero || (low[HALF_W-1:DELTA_NS_W] != '0));
  endfunction

  // Classify the close as past, near or distant from the sampled time ahead
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic borrow;
      logic high_zero;
      logic high_negative;
      borrow = low_a[c][HALF_W];
      high_zero = (high_a[c] == '0 && !borrow) || (high_a[c] == (HALF_W + 1)'(1) && borrow);
      high_negative = high_a[c][HALF_W] || (high_a[c] == '0 && borrow);
      if (!rst_n || clear) begin
        sample_b[c] <= '0;
      end else begin
        sample_b[c].open <= open_a[c];
        sample_b[c].distant <= !high_negative &&
            (!high_zero || (low_a[c][HALF_W-1:DELTA_NS_W] != '0));
        sample_b[c].past <= high_negative || (high_zero && low_a[c][HALF_W-1:0] == '0);
        sample_b[c].close <= close_a[c];
        sample_b[c].early <= far_apart(open_high_a[c], open_low_a[c]);
        sample_b[c].late <= far_apart(late_high_a[c], late_low_a[c]);
        sample_b[c].opening <= opening_a[c];
      end
    end
  end

  // Delay the report to line up with the slot
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!rst_n || clear) begin
        for (int s = 0; s < WAIT_STAGES; s++) begin
          sample_wait[s][c] <= '0;
        end
      end else begin
        sample_wait[0][c] <= sample_b[c];
        for (int s = 1; s < WAIT_STAGES; s++) begin
          sample_wait[s][c] <= sample_wait[s-1][c];
        end
      end
    end
  end

  // Stage 1: negate the slot fraction
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!rst_n || clear) begin
        sample_1[c] <= '0;
      end else begin
        sample_1[c] <= sample_wait[WAIT_STAGES-1][c];
      end
    end
    frac_1   <= '0 - slot_frac;
    borrow_1 <= (slot_frac != '0);
  end

  // Stage 2: close minus the slot, modulo 2^CLOSE_W ns
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!rst_n || clear) begin
        sample_2[c] <= '0;
      end else begin
        sample_2[c] <= sample_1[c];
      end
      ns_2[c] <= sample_1[c].close - slot_ns_low - CLOSE_W'(borrow_1);
      open_ns_2[c] <= sample_1[c].opening - slot_ns_low - CLOSE_W'(borrow_1);
    end
    frac_2 <= frac_1;
  end

  // Stage 3: bound the difference to the compare width
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic negative;
      negative = ns_2[c][CLOSE_W-1];
      if (!rst_n || clear) begin
        ready_3[c] <= 1'b0;
      end else begin
        ready_3[c] <= sample_2[c].open && !sample_2[c].past;
      end
      neg_3[c]   <= negative && !sample_2[c].distant;
      big_3[c]   <= sample_2[c].distant || (!negative && ns_2[c][CLOSE_W-2:DELTA_NS_W] != '0);
      delta_3[c] <= {ns_2[c][DELTA_NS_W-1:0], frac_2};
    end
  end

  // Stage 3: place the opening against the biased slot time
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic negative;
      negative = open_ns_2[c][CLOSE_W-1];
      open_before_3[c] <= !sample_2[c].late && (sample_2[c].early || negative);
      open_after_3[c] <= sample_2[c].late || (!sample_2[c].early && !negative &&
          (open_ns_2[c][CLOSE_W-2:DELTA_NS_W] != '0));
      open_delta_3[c] <= {open_ns_2[c][DELTA_NS_W-1:0], frac_2};
    end
  end

  // Keep the longest windows split for a short compare
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      window_short[c] <= (window_max[c][FLAT_NS_W-1:WINDOW_W] == '0);
      window_low[c]   <= window_max[c][WINDOW_W-1:0];
    end
  end

  assign margin = WINDOW_W'(rate_10g ? TOO_LONG_MARGIN_10G_NS : TOO_LONG_MARGIN_25G_NS);

  // Stage 4: verdicts. A position passes the opening when its /S/ is at or after it, and the
  // lane-0 /S/ is the slot time itself.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      close_fit_4     <= '0;
      close_fit_sci_4 <= '0;
      open4_4         <= '0;
      open0_4         <= '0;
      too_long        <= '0;
      too_long_sci    <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        close_fit_4[c] <= ready_3[c] && !neg_3[c] && (big_3[c] || delta_3[c] >= threshold[c]);
        close_fit_sci_4[c] <= ready_3[c] && !neg_3[c] &&
            (big_3[c] || delta_3[c] >= threshold_sci[c]);
        open4_4[c] <= open_before_3[c] || (!open_after_3[c] && open_delta_3[c] <= off_start4);
        open0_4[c] <= open_before_3[c] || (!open_after_3[c] && open_delta_3[c] <= SLOT_BIAS);
        too_long[c] <= window_short[c] && (window_low[c] < WINDOW_W'(length_ns[c]) + margin);
        too_long_sci[c] <= window_short[c] &&
            (window_low[c] < WINDOW_W'(length_ns_sci[c]) + margin);
      end
    end
  end

  assign fit4     = close_fit_4 & open4_4;
  assign fit0     = close_fit_4 & open0_4;
  assign fit4_sci = close_fit_sci_4 & open4_4;
  assign fit0_sci = close_fit_sci_4 & open0_4;

  // Hold Qbv decisions while any sample in flight was taken during settling
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      settle_history <= '1;
    end else begin
      settle_history <= {settle_history[7:0], settling};
    end
  end

  assign settle = |settle_history;

endmodule
