// One copy of the clock: time and increment with pipelined carries

module ul_phc_core
  import ul_pkg::*;
  import ul_phc_pkg::*;
#(
    parameter logic [FLAT_NS_W+FRAC_W-1:0] RESET_TIME = '0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         apply,
    input  phc_cmd_t                     cmd,
    output ptp_time_t                    ptp,
    output flat_time_t                   flat,
    output logic       [     INCR_W-1:0] incr_out,
    output logic                         changed,
    output logic                         stepped,
    output logic                         slew_forward,
    output logic       [SLEW_LEFT_W-1:0] forward_left
);

  localparam int unsigned HALF_W = FLAT_NS_W / 2;
  localparam int unsigned NS_SUM_W = NS_W + 4;
  localparam int unsigned CHANGE_DELAY = 3;

  // Reset time must lie inside the first second
  localparam logic [FRAC_W-1:0] RESET_FRAC = RESET_TIME[FRAC_W-1:0];
  localparam logic [NS_W-1:0] RESET_NS = RESET_TIME[FRAC_W+:NS_W];
  localparam logic [HALF_W-1:0] RESET_LOW = RESET_TIME[FRAC_W+:HALF_W];
  localparam logic [HALF_W-1:0] RESET_HIGH = RESET_TIME[FRAC_W+HALF_W+:HALF_W];
  localparam logic signed [NS_SUM_W-1:0] SUM_NS_PER_SEC = NS_SUM_W'(NS_PER_SEC);

  // Latch the command and the increment
  logic [         31:0] held_step_ns;
  logic [          2:0] held_step_sec;
  logic [     NS_W-1:0] held_step_rem;
  logic [    SEC_W-1:0] held_set_sec;
  logic [     NS_W-1:0] held_set_ns;
  logic [FLAT_NS_W-1:0] held_set_flat_ns;
  logic [   INCR_W-1:0] incr_reg;
  logic                 apply_incr;
  logic                 apply_step;
  logic                 apply_slew;
  logic                 apply_set;

  assign apply_incr = apply && (cmd.kind == CMD_INCR);
  assign apply_step = apply && (cmd.kind == CMD_STEP);
  assign apply_slew = apply && (cmd.kind == CMD_SLEW);
  assign apply_set  = apply && (cmd.kind == CMD_SET);

  always_ff @(posedge clk) begin
    if (apply) begin
      held_step_ns     <= cmd.step_ns;
      held_step_sec    <= cmd.step_sec;
      held_step_rem    <= cmd.step_rem;
      held_set_sec     <= cmd.set_ptp.sec;
      held_set_ns      <= cmd.set_ptp.ns;
      held_set_flat_ns <= cmd.set_flat_ns;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      incr_reg <= INCR_NOMINAL;
    end else if (apply_incr) begin
      incr_reg <= cmd.incr;
    end
  end

  // Spread a slew as single ns over the cycles, without a divide
  logic [SLEW_W-1:0] slew_accumulator;
  logic [SLEW_W-1:0] slew_left;
  logic [SLEW_W-1:0] slew_magnitude;
  logic [SLEW_W-1:0] slew_cycles;
  logic              slew_negative;
  logic              slew_active;
  logic [  SLEW_W:0] slew_sum;
  logic [  SLEW_W:0] slew_over;
  logic              slew_emit;

  assign slew_sum = {1'b0, slew_accumulator} + {1'b0, slew_magnitude};
  assign slew_over = slew_sum - {1'b0, slew_cycles};
  // Drop the replaced slew in the cycle of a new one
  assign slew_emit = slew_active && !slew_over[SLEW_W] && !apply_slew;
  assign slew_forward = slew_active && !slew_negative;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slew_active      <= 1'b0;
      slew_accumulator <= '0;
      slew_left        <= '0;
      slew_magnitude   <= '0;
      slew_cycles      <= '0;
      slew_negative    <= 1'b0;
    end else if (apply_slew) begin
      slew_active      <= (cmd.slew_magnitude != '0);
      slew_accumulator <= '0;
      slew_left        <= cmd.slew_cycles;
      slew_magnitude   <= cmd.slew_magnitude;
      slew_cycles      <= cmd.slew_cycles;
      slew_negative    <= cmd.slew_negative;
    end else if (slew_active) begin
      slew_accumulator <= slew_emit ? slew_over[SLEW_W-1:0] : slew_sum[SLEW_W-1:0];
      slew_left        <= slew_left - 1'b1;
      if (slew_left == SLEW_W'(1)) begin
        slew_active <= 1'b0;
      end
    end
  end

  // Count the nanoseconds a forward slew has still to emit
  logic [     SLEW_W-1:0] slew_remaining;
  logic [SLEW_LEFT_W-1:0] forward_left1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slew_remaining <= '0;
    end else if (apply_slew) begin
      slew_remaining <= cmd.slew_negative ? '0 : cmd.slew_magnitude;
    end else if (slew_emit && !slew_negative) begin
      slew_remaining <= slew_remaining - 1'b1;
    end
  end

  // Saturate and delay to match the time outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_left1 <= '0;
      forward_left  <= '0;
    end else begin
      forward_left1 <= (slew_remaining[SLEW_W-1:SLEW_LEFT_W] != '0) ? '1
          : slew_remaining[SLEW_LEFT_W-1:0];
      forward_left <= forward_left1;
    end
  end

  // Stage 0: fraction
  logic [   FRAC_W-1:0] frac0;
  logic                 carry0;
  logic [INCR_NS_W-1:0] incr_ns1;
  logic                 step1;
  logic                 set1;
  logic                 slew_plus1;
  logic                 slew_minus1;
  logic [   INCR_W-1:0] incr1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frac0       <= RESET_FRAC;
      carry0      <= 1'b0;
      incr_ns1    <= '0;
      step1       <= 1'b0;
      set1        <= 1'b0;
      slew_plus1  <= 1'b0;
      slew_minus1 <= 1'b0;
      incr1       <= INCR_NOMINAL;
    end else begin
      if (apply_set) begin
        frac0  <= cmd.set_ptp.frac;
        carry0 <= 1'b0;
      end else begin
        {carry0, frac0} <= {1'b0, frac0} + {1'b0, incr_reg[FRAC_W-1:0]};
      end
      incr_ns1    <= incr_reg[INCR_W-1:FRAC_W];
      step1       <= apply_step;
      set1        <= apply_set;
      slew_plus1  <= slew_emit && !slew_negative;
      slew_minus1 <= slew_emit && slew_negative;
      incr1       <= incr_reg;
    end
  end

  // Stage 1: PTP ns with the second wrap, low half of the flat ns
  logic        [    NS_W-1:0] ns1;
  logic        [  HALF_W-1:0] low1;
  logic        [  FRAC_W-1:0] frac1;
  logic signed [         1:0] sec_carry2;
  logic signed [         2:0] high_carry2;
  logic                       step2;
  logic                       set2;
  logic signed [NS_SUM_W-1:0] ns_sum;
  logic signed [NS_SUM_W-1:0] ns_over;
  logic        [    NS_W-1:0] ns_under;
  logic        [  HALF_W+1:0] low_sum;
  logic        [    NS_W-1:0] step_rem;
  logic        [  HALF_W-1:0] step_low;

  assign step_rem = step1 ? held_step_rem : '0;
  assign step_low = step1 ? held_step_ns : '0;

  assign ns_sum = signed'(NS_SUM_W'(ns1)) + signed'(NS_SUM_W'(incr_ns1))
      + signed'(NS_SUM_W'(carry0)) + signed'(NS_SUM_W'(step_rem))
      + signed'(NS_SUM_W'(slew_plus1)) - signed'(NS_SUM_W'(slew_minus1));
  assign ns_over = ns_sum - SUM_NS_PER_SEC;
  assign ns_under = NS_W'(ns_sum + SUM_NS_PER_SEC);

  assign low_sum = (HALF_W + 2)'(low1) + (HALF_W + 2)'(incr_ns1) + (HALF_W + 2)'(carry0)
      + (HALF_W + 2)'(step_low) + (HALF_W + 2)'(slew_plus1)
      + (slew_minus1 ? (HALF_W + 2)'({HALF_W{1'b1}}) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ns1         <= RESET_NS;
      low1        <= RESET_LOW;
      frac1       <= RESET_FRAC;
      sec_carry2  <= '0;
      high_carry2 <= '0;
      step2       <= 1'b0;
      set2        <= 1'b0;
    end else begin
      if (set1) begin
        ns1         <= held_set_ns;
        low1        <= held_set_flat_ns[HALF_W-1:0];
        sec_carry2  <= '0;
        high_carry2 <= '0;
      end else begin
        if (ns_sum < 0) begin
          ns1        <= ns_under;
          sec_carry2 <= -2'sd1;
        end else if (ns_over >= 0) begin
          ns1        <= NS_W'(ns_over);
          sec_carry2 <= 2'sd1;
        end else begin
          ns1        <= NS_W'(ns_sum);
          sec_carry2 <= 2'sd0;
        end
        low1 <= low_sum[HALF_W-1:0];
        high_carry2 <= signed'({1'b0, low_sum[HALF_W+1:HALF_W]})
            - signed'(3'(step1 && held_step_ns[31])) - signed'(3'(slew_minus1));
      end
      frac1 <= frac0;
      step2 <= step1;
      set2  <= set1;
    end
  end

  // Stage 2: seconds and the high half of the flat ns
  logic [ SEC_W-1:0] sec2;
  logic [HALF_W-1:0] high2;
  logic [  NS_W-1:0] ns2;
  logic [HALF_W-1:0] low2;
  logic [FRAC_W-1:0] frac2;
  logic [ SEC_W-1:0] step_sec;

  assign step_sec = step2 ? SEC_W'(signed'(held_step_sec)) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sec2     <= '0;
      high2    <= RESET_HIGH;
      ns2      <= RESET_NS;
      low2     <= RESET_LOW;
      frac2    <= RESET_FRAC;
      incr_out <= INCR_NOMINAL;
    end else begin
      if (set2) begin
        sec2  <= held_set_sec;
        high2 <= held_set_flat_ns[FLAT_NS_W-1:HALF_W];
      end else begin
        sec2  <= sec2 + SEC_W'(sec_carry2) + step_sec;
        high2 <= high2 + HALF_W'(high_carry2);
      end
      ns2      <= ns1;
      low2     <= low1;
      frac2    <= frac1;
      incr_out <= incr1;
    end
  end

  assign ptp.sec   = sec2;
  assign ptp.ns    = ns2;
  assign ptp.frac  = frac2;
  assign flat.ns   = {high2, low2};
  assign flat.frac = frac2;

  // Flag the first output cycle that shows an applied command
  logic [CHANGE_DELAY-1:0] change_pipe;
  logic [CHANGE_DELAY-1:0] step_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      change_pipe <= '0;
      step_pipe   <= '0;
    end else begin
      change_pipe <= {change_pipe[CHANGE_DELAY-2:0], apply};
      step_pipe   <= {step_pipe[CHANGE_DELAY-2:0], apply_step || apply_set};
    end
  end

  assign changed = change_pipe[CHANGE_DELAY-1];
  assign stepped = step_pipe[CHANGE_DELAY-1];

endmodule
