// Start positions of each cycle

module ul_txsched_slots
  import ul_pkg::*;
#(
    parameter int unsigned DELTA_W = 48
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    rate_10g,
    input flat_time_t              ahead_flat,
    input logic       [INCR_W-1:0] ahead_incr,
    input logic       [       2:0] phase,

    // Time ahead of the slot, two, three and four cycles after its sample
    output logic [FRAC_W-1:0] slot_frac,
    output logic [FLAT_NS_W/2-1:0] slot_ns_low,
    output logic [FLAT_NS_W/2-1:0] slot_ns_high,
    output logic [DELTA_W-1:0] slot_mid_early,

    // Bounds of the two positions and the /S/ time of the lane-4 position above the biased time
    // ahead, five cycles after the sample
    output logic               slot_valid,
    output logic [DELTA_W-1:0] off_lo,
    output logic [DELTA_W-1:0] off_mid,
    output logic [DELTA_W-1:0] off_hi,
    output logic [DELTA_W-1:0] off_start4
);

  localparam int unsigned STEP_W = 48;
  localparam int unsigned HALF_NS_W = FLAT_NS_W / 2;
  localparam int unsigned SUM_W = DELTA_W + 2;
  localparam int unsigned PHASE_AHEAD = AHEAD_CYCLES % PHASE10_MOD;
  localparam logic [2:0] WORD_PHASE_FIRST = 3'd0;
  localparam logic [2:0] WORD_PHASE_SECOND = 3'd2;

  // A cycle whose time ahead moves by 8 ns or more, or backwards, is a step
  localparam int unsigned SMALL_STEP_BIT = FRAC_W + 3;

  // Differences are taken from 16 ns before time ahead, because a slew can put the lower
  // bound of a slot before its own time ahead
  localparam logic [FLAT_NS_W-1:0] BIAS_NS = 16;
  localparam logic [DELTA_W-1:0] BIAS = DELTA_W'(BIAS_NS) << FRAC_W;

  typedef enum logic [1:0] {
    GAP_ONE   = 2'd0,
    GAP_TWO   = 2'd1,
    GAP_THREE = 2'd2
  } gap_e;

  typedef struct packed {
    logic               valid;
    gap_e               prev_gap;
    gap_e               next_gap;
    logic [INCR_W-1:0]  incr;
    logic [DELTA_W-1:0] bt;
    logic [STEP_W-1:0]  step;
    logic               steady;
  } sample_t;

  typedef struct packed {
    logic               valid;
    gap_e               prev_gap;
    gap_e               next_gap;
    logic [INCR_W-1:0]  incr;
    logic [DELTA_W-1:0] bt3;
    logic [DELTA_W-1:0] bt4;
    logic [DELTA_W-1:0] bt5;
    logic [DELTA_W-1:0] bt7;
    logic [STEP_W-1:0]  step;
    logic               steady;
  } scaled_t;

  logic       [          2:0] sfd_phase;
  flat_time_t                 ta_a;
  flat_time_t                 ta_b;
  logic       [FLAT_NS_W-1:0] ta_c;
  logic       [HALF_NS_W-1:0] ta_d;
  sample_t                    stage_a;
  scaled_t                    stage_b;
  scaled_t                    stage_c;
  // Stage d keeps whole samples although it reads only part of them
  /* verilator lint_off UNUSEDSIGNAL */
  scaled_t                    stage_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   STEP_W-1:0] step_in;
  logic       [   INCR_W+2:0] incr5;
  logic       [  DELTA_W-1:0] bt_in;

  // Boundary between the slot in stage d and the next valid slot
  logic       [  DELTA_W-1:0] next_bt3;
  logic                       next_steady;
  logic       [    SUM_W-1:0] span_measured;
  logic       [    SUM_W-1:0] span_predicted;
  logic       [    SUM_W-1:0] span_used;
  logic       [    SUM_W-1:0] edge_measured;
  logic       [    SUM_W-1:0] edge_predicted;
  logic       [    SUM_W-1:0] edge_used;
  logic       [    SUM_W-1:0] held_edge;
  logic       [    SUM_W-1:0] held_span;
  logic       [  DELTA_W-1:0] start_next;
  logic       [  DELTA_W-1:0] held_start;
  logic                       held_valid;
  logic       [    SUM_W-1:0] edge_left;
  logic       [    SUM_W-1:0] step_next;
  logic       [  DELTA_W-1:0] lo_predicted;
  logic       [  DELTA_W-1:0] start_predicted;

  // Phase of the word that will carry the SFD of this slot
  always_comb begin
    logic [3:0] sum;
    sum = 4'(phase) + 4'(PHASE_AHEAD);
    sfd_phase = (sum >= 4'(PHASE10_MOD)) ? 3'(sum - 4'(PHASE10_MOD)) : 3'(sum);
  end

  // Measure the advance of time ahead over the last cycle
  assign step_in = STEP_W'({ahead_flat.ns, ahead_flat.frac}) - STEP_W'({ta_a.ns, ta_a.frac});
  assign incr5   = (INCR_W + 3)'(ahead_incr) + {ahead_incr, 2'b00};
  assign bt_in   = rate_10g ? DELTA_W'(incr5 >> 4) : DELTA_W'(ahead_incr >> 3);

  // Stage a: sample
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_a <= '0;
    end else begin
      stage_a.valid <= !rate_10g || (sfd_phase == WORD_PHASE_FIRST) ||
          (sfd_phase == WORD_PHASE_SECOND);
      stage_a.incr <= ahead_incr;
      stage_a.bt <= bt_in;
      stage_a.step <= step_in;
      stage_a.steady <= (step_in[STEP_W-1:SMALL_STEP_BIT] == '0);

      // A 10G SFD word in the first phase follows its previous word by 3 cycles, in the second by 2
      if (!rate_10g) begin
        stage_a.prev_gap <= GAP_ONE;
        stage_a.next_gap <= GAP_ONE;
      end else if (sfd_phase == WORD_PHASE_FIRST) begin
        stage_a.prev_gap <= GAP_THREE;
        stage_a.next_gap <= GAP_TWO;
      end else begin
        stage_a.prev_gap <= GAP_TWO;
        stage_a.next_gap <= GAP_THREE;
      end
    end
  end

  always_ff @(posedge clk) begin
    ta_a      <= ahead_flat;
    ta_b.ns   <= ta_a.ns - BIAS_NS;
    ta_b.frac <= ta_a.frac;
    ta_c      <= ta_b.ns;
    ta_d      <= ta_c[FLAT_NS_W-1:HALF_NS_W];
  end

  assign slot_frac    = ta_b.frac;
  assign slot_ns_low  = ta_c[HALF_NS_W-1:0];
  assign slot_ns_high = ta_d;

  // Stages b to d: lane multiples of the byte time, then wait for the following samples
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_b <= '0;
      stage_c <= '0;
      stage_d <= '0;
    end else begin
      stage_b.valid    <= stage_a.valid;
      stage_b.prev_gap <= stage_a.prev_gap;
      stage_b.next_gap <= stage_a.next_gap;
      stage_b.incr     <= stage_a.incr;
      stage_b.bt3      <= stage_a.bt + {stage_a.bt[DELTA_W-2:0], 1'b0};
      stage_b.bt4      <= {stage_a.bt[DELTA_W-3:0], 2'b00};
      stage_b.bt5      <= stage_a.bt + {stage_a.bt[DELTA_W-3:0], 2'b00};
      stage_b.bt7      <= {stage_a.bt[DELTA_W-4:0], 3'b000} - stage_a.bt;
      stage_b.step     <= stage_a.step;
      stage_b.steady   <= stage_a.steady;
      stage_c          <= stage_b;
      stage_d          <= stage_c;
    end
  end

  // Register the biased midpoint alongside stage d, so the barrier threshold starts from a flop
  always_ff @(posedge clk) begin
    slot_mid_early <= stage_c.bt5 + BIAS;
  end

  // Span to the next valid slot, measured and predicted from the increment
  always_comb begin
    case (stage_d.next_gap)
      GAP_THREE: begin
        next_bt3 = stage_a.bt + {stage_a.bt[DELTA_W-2:0], 1'b0};
        next_steady = stage_c.steady && stage_b.steady && stage_a.steady;
        span_measured = SUM_W'(stage_c.step) + SUM_W'(stage_b.step) + SUM_W'(stage_a.step);
        span_predicted = SUM_W'(stage_d.incr) + SUM_W'({stage_d.incr, 1'b0});
      end
      GAP_TWO: begin
        next_bt3 = stage_b.bt3;
        next_steady = stage_c.steady && stage_b.steady;
        span_measured = SUM_W'(stage_c.step) + SUM_W'(stage_b.step);
        span_predicted = SUM_W'({stage_d.incr, 1'b0});
      end
      default: begin
        next_bt3 = stage_c.bt3;
        next_steady = stage_c.steady;
        span_measured = SUM_W'(stage_c.step);
        span_predicted = SUM_W'(stage_d.incr);
      end
    endcase
  end

  // Split the gap between the lane-0 SFD of this slot and the lane-4 SFD of the next at its
  // midpoint, rounded up so that a launch time on the midpoint belongs to the later position.
  // A step falls back to the increment, so launch times it jumps over complete as late.
  always_comb begin
    edge_measured  = (SUM_W'(stage_d.bt7) + SUM_W'(next_bt3) + span_measured + 1'b1) >> 1;
    edge_predicted = (SUM_W'(stage_d.bt7) + SUM_W'(next_bt3) + span_predicted + 1'b1) >> 1;
    edge_used      = next_steady ? edge_measured : edge_predicted;
    span_used      = next_steady ? span_measured : span_predicted;
  end

  // The next valid slot has the /S/ of its lane-4 position in lane 4 of this word
  assign start_next = stage_d.bt4 - DELTA_W'(span_used);

  // Time to the next cycle's sample, the increment across a step
  assign step_next  = stage_c.steady ? SUM_W'(stage_c.step) : SUM_W'(stage_d.incr);

  // Lower bound predicted from the increment, for the first slot after reset
  always_comb begin
    logic [INCR_W+1:0] incr3;
    incr3 = (INCR_W + 2)'(stage_d.incr) + (INCR_W + 2)'({stage_d.incr, 1'b0});
    case (stage_d.prev_gap)
      GAP_THREE: begin
        lo_predicted    = stage_d.bt5 - DELTA_W'(incr3 >> 1);
        start_predicted = stage_d.bt4 - DELTA_W'(incr3);
      end
      GAP_TWO: begin
        lo_predicted    = stage_d.bt5 - DELTA_W'(stage_d.incr);
        start_predicted = stage_d.bt4 - DELTA_W'({stage_d.incr, 1'b0});
      end
      default: begin
        lo_predicted    = stage_d.bt5 - DELTA_W'(stage_d.incr >> 1);
        start_predicted = stage_d.bt4 - DELTA_W'(stage_d.incr);
      end
    endcase
  end

  // Stage e: bounds of the slot, and the edge it hands to the next valid slot
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slot_valid <= 1'b0;
      held_valid <= 1'b0;
      held_edge  <= '0;
      held_span  <= '0;
      held_start <= '0;
      edge_left  <= '0;
      off_lo     <= '0;
      off_mid    <= '0;
      off_hi     <= '0;
      off_start4 <= '0;
    end else begin
      slot_valid <= stage_d.valid;
      off_mid    <= stage_d.bt5 + BIAS;
      off_hi     <= DELTA_W'(edge_used) + BIAS;
      if (!held_valid) begin
        off_lo     <= lo_predicted + BIAS;
        off_start4 <= start_predicted + BIAS;
      end else if (stage_d.valid) begin
        off_lo     <= DELTA_W'(held_edge - held_span) + BIAS;
        off_start4 <= held_start + BIAS;
      end else begin
        off_lo <= DELTA_W'(edge_left) + BIAS;
      end
      if (stage_d.valid) begin
        held_valid <= 1'b1;
        held_edge  <= edge_used;
        held_span  <= span_used;
        held_start <= start_next;
      end

      // Follow the last edge into the 10G cycles without a word, where launch times before it
      // have passed
      edge_left <= (stage_d.valid ? edge_used : edge_left) - step_next;
    end
  end

endmodule
