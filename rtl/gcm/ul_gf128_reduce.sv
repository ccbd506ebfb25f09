// Reduction modulo the GCM polynomial

module ul_gf128_reduce (
    input  logic [254:0] value,
    output logic [127:0] result
);

  localparam int unsigned WIDTH = 128;
  localparam int unsigned FULL_W = 2 * WIDTH - 1;

  // Fold x^128 = x^7 + x^2 + x + 1 from the top down
  always_comb begin
    logic [FULL_W-1:0] folded;
    folded = value;
    for (int i = FULL_W - 1; i >= WIDTH; i--) begin
      if (folded[i]) begin
        folded = folded ^ (FULL_W'(8'h87) << (i - WIDTH)) ^ (FULL_W'(1) << i);
      end
    end
    result = folded[WIDTH-1:0];
  end

endmodule
