// Cycle boundary search by restoring division

module ul_txsched_gcl_search
  import ul_pkg::*;
  import ul_txsched_gcl_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic                  abort,
    input  logic [ FLAT_NS_W-1:0] at_time,
    input  logic [ FLAT_NS_W-1:0] base_time,
    input  logic [CYCLE_NS_W-1:0] cycle_ns,
    output logic                  busy,
    output logic                  done,
    output logic [ FLAT_NS_W-1:0] floor_time,
    output logic [ FLAT_NS_W-1:0] ceil_time
);

  localparam int unsigned STEP_W = $clog2(FLAT_NS_W);
  localparam int unsigned REM_W = CYCLE_NS_W + 1;

  typedef enum logic [2:0] {
    SEARCH_IDLE,
    SEARCH_DIFF,
    SEARCH_ABS,
    SEARCH_DIVIDE,
    SEARCH_PHASE,
    SEARCH_RESULT
  } search_state_e;

  search_state_e                  state;
  logic          [ FLAT_NS_W-1:0] at_value;
  logic          [ FLAT_NS_W-1:0] distance;
  logic                           before_base;
  logic          [CYCLE_NS_W-1:0] cycle;
  logic          [    STEP_W-1:0] step;
  logic          [     REM_W-1:0] remainder;
  logic          [     REM_W-1:0] shifted;
  logic          [CYCLE_NS_W-1:0] phase;
  logic          [CYCLE_NS_W-1:0] gap;

  assign busy    = (state != SEARCH_IDLE);
  assign shifted = {remainder[CYCLE_NS_W-1:0], distance[FLAT_NS_W-1]};

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state       <= SEARCH_IDLE;
      at_value    <= '0;
      distance    <= '0;
      before_base <= 1'b0;
      cycle       <= '0;
      step        <= '0;
      remainder   <= '0;
      phase       <= '0;
      gap         <= '0;
      done        <= 1'b0;
      floor_time  <= '0;
      ceil_time   <= '0;
    end else begin
      done <= 1'b0;
      unique case (state)
        SEARCH_IDLE: begin
          if (start) begin
            at_value <= at_time;
            distance <= at_time - base_time;
            cycle    <= cycle_ns;
            state    <= SEARCH_DIFF;
          end
        end

        // Take the distance from the base, either side of it
        SEARCH_DIFF: begin
          before_base <= distance[FLAT_NS_W-1];
          state       <= SEARCH_ABS;
        end
        SEARCH_ABS: begin
          if (before_base) begin
            distance <= -distance;
          end
          remainder <= '0;
          step      <= '0;
          state     <= SEARCH_DIVIDE;
        end

        // Bring in one dividend bit per cycle
        SEARCH_DIVIDE: begin
          if (shifted >= REM_W'(cycle)) begin
            remainder <= shifted - REM_W'(cycle);
          end else begin
            remainder <= shifted;
          end
          distance <= distance << 1;
          step     <= step + 1'b1;
          if (step == STEP_W'(FLAT_NS_W - 1)) begin
            state <= SEARCH_PHASE;
          end
        end

        // Place the time within its cycle and measure the gap to the next boundary
        SEARCH_PHASE: begin
          if (remainder == '0) begin
            phase <= '0;
            gap   <= '0;
          end else if (before_base) begin
            phase <= cycle - remainder[CYCLE_NS_W-1:0];
            gap   <= remainder[CYCLE_NS_W-1:0];
          end else begin
            phase <= remainder[CYCLE_NS_W-1:0];
            gap   <= cycle - remainder[CYCLE_NS_W-1:0];
          end
          state <= SEARCH_RESULT;
        end

        // A floor before time zero wraps to its two's complement
        SEARCH_RESULT: begin
          floor_time <= at_value - FLAT_NS_W'(phase);
          ceil_time  <= at_value + FLAT_NS_W'(gap);
          done       <= 1'b1;
          state      <= SEARCH_IDLE;
        end

        default: state <= SEARCH_IDLE;
      endcase
    end
  end

endmodule
