// Soft reset sequence for one direction

module ul_csr_drain (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    input  logic idle,
    output logic stop,
    output logic clear,
    output logic busy
);

  // The units see stop one cycle after it rises and report idle a cycle later
  localparam int unsigned SETTLE_CYCLES = 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [1:0] {
    DR_IDLE,
    DR_STOP,
    DR_CLEAR
  } drain_state_e;

  drain_state_e                state;
  logic         [SETTLE_W-1:0] settle;

  assign busy = (state != DR_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= DR_IDLE;
      settle <= '0;
      stop   <= 1'b0;
      clear  <= 1'b0;
    end else begin
      clear <= 1'b0;
      unique case (state)
        DR_IDLE: begin
          if (start) begin
            stop   <= 1'b1;
            settle <= SETTLE_W'(SETTLE_CYCLES);
            state  <= DR_STOP;
          end
        end

        // Wait for the direction to drain
        DR_STOP: begin
          if (settle != '0) begin
            settle <= settle - 1'b1;
          end else if (idle) begin
            clear <= 1'b1;
            state <= DR_CLEAR;
          end
        end

        // Clear for one cycle, then release stop
        DR_CLEAR: begin
          stop  <= 1'b0;
          state <= DR_IDLE;
        end

        default: state <= DR_IDLE;
      endcase
    end
  end

endmodule
