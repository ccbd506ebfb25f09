// Gates while no list runs

module ul_txsched_gcl_nolist
  import ul_pkg::*;
  import ul_txsched_gcl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [NUM_CLASSES-1:0]                gates,
    input  logic [  FLAT_NS_W-1:0]                ahead_ns,
    input  logic [  FLAT_NS_W-1:0]                lead,
    input  logic                                  ahead_stepped,
    input  logic                                  stepped,
    output logic [NUM_CLASSES-1:0]                force_gates,
    output logic [NUM_CLASSES-1:0]                closing,
    output logic [  FLAT_NS_W-1:0]                due,
    output logic [NUM_CLASSES-1:0][FLAT_NS_W-1:0] opening,
    output logic                                  step_recent
);

  // Cycles the close pipeline holds openings from before a step
  localparam int unsigned PIPE_FLUSH = 5;

  logic [NUM_CLASSES-1:0] seen;
  logic [NUM_CLASSES-1:0] held;
  logic [NUM_CLASSES-1:0] cleared;
  logic [NUM_CLASSES-1:0] next_force;
  logic [            2:0] step_left;

  // A write that clears a gate open in force closes it only at ADMIN_CLOSE_NS past its time ahead,
  // because frames may already be released under it
  assign cleared = held & seen & ~gates;

  always_comb begin
    if ((cleared == '0) && (lead >= due)) begin
      next_force = gates;
    end else begin
      next_force = held | gates;
    end
  end

  // A no-list gate opens at the lead time it is set. A step leaves every open no-list gate open
  // since before it, and the close pipeline shows that from the cycle after the step on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opening   <= '0;
      step_left <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (stepped) begin
          opening[c] <= '0;
        end else if (next_force[c] && !held[c]) begin
          opening[c] <= lead;
        end
      end
      if (ahead_stepped) begin
        step_left <= 3'(PIPE_FLUSH);
      end else if (step_left != '0) begin
        step_left <= step_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen        <= '0;
      held        <= '0;
      force_gates <= '0;
      closing     <= '0;
      due         <= '0;
    end else begin
      seen <= gates;
      held <= next_force;
      if (cleared != '0) begin
        due <= ahead_ns + ADMIN_CLOSE_NS;
      end

      // Delay by one cycle to line up with an entry load
      force_gates <= held;
      closing     <= held & ~gates;
    end
  end

  assign step_recent = ahead_stepped || (step_left != '0);

endmodule
