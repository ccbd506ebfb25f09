// Receive PN recovery and replay check

module ul_secy_rx_pn (
    input  logic [63:0] next_pn,
    input  logic [31:0] replay_window,
    input  logic        replay_protect,
    input  logic        xpn,
    input  logic [31:0] wire_pn,
    output logic [63:0] lowest_pn,
    output logic [63:0] full_pn,
    output logic        late
);

  logic [63:0] window_wide;
  logic [31:0] upper;
  logic        upper_overflow;

  assign window_wide = {32'h0, replay_window};

  // Lowest acceptable PN, never below 1
  assign lowest_pn   = (next_pn > window_wide + 64'd1) ? next_pn - window_wide : 64'd1;

  // Take the upper half from the lowest acceptable PN, one more if the lower half wrapped
  always_comb begin
    upper = lowest_pn[63:32];
    upper_overflow = 1'b0;
    if (wire_pn < lowest_pn[31:0]) begin
      {upper_overflow, upper} = {1'b0, lowest_pn[63:32]} + 33'd1;
    end
  end

  assign full_pn = xpn ? {upper, wire_pn} : {32'h0, wire_pn};

  // A recovered PN past 2^64 - 1 can never be valid, so it counts as late
  assign late = replay_protect && (full_pn < lowest_pn || (xpn && upper_overflow));

endmodule
