// GF(2^128) multiplier, two stages

module ul_gf128_mul #(
    parameter int unsigned LEAF_W = 16
) (
    input  logic         clk,
    input  logic         in_valid,
    input  logic [127:0] a,
    input  logic [127:0] b,
    output logic [127:0] product
);

  localparam int unsigned WIDTH = 128;
  localparam int unsigned HALF = WIDTH / 2;
  localparam int unsigned HALF_PRODUCT_W = 2 * HALF - 1;
  localparam int unsigned FULL_PRODUCT_W = 2 * WIDTH - 1;

  // Operands and result are polynomials with x^i in bit i
  logic [HALF_PRODUCT_W-1:0] low;
  logic [HALF_PRODUCT_W-1:0] high;
  logic [HALF_PRODUCT_W-1:0] middle;
  logic [HALF_PRODUCT_W-1:0] low_q;
  logic [HALF_PRODUCT_W-1:0] high_q;
  logic [HALF_PRODUCT_W-1:0] middle_q;
  logic [HALF_PRODUCT_W-1:0] middle_term;
  logic [FULL_PRODUCT_W-1:0] full;

  // Stage 1: three half-width products
  ul_clmul_kara #(
      .WIDTH (HALF),
      .LEAF_W(LEAF_W)
  ) u_low (
      .a      (a[HALF-1:0]),
      .b      (b[HALF-1:0]),
      .product(low)
  );

  ul_clmul_kara #(
      .WIDTH (HALF),
      .LEAF_W(LEAF_W)
  ) u_high (
      .a      (a[WIDTH-1:HALF]),
      .b      (b[WIDTH-1:HALF]),
      .product(high)
  );

  ul_clmul_kara #(
      .WIDTH (HALF),
      .LEAF_W(LEAF_W)
  ) u_cross (
      .a      (a[HALF-1:0] ^ a[WIDTH-1:HALF]),
      .b      (b[HALF-1:0] ^ b[WIDTH-1:HALF]),
      .product(middle)
  );

  always_ff @(posedge clk) begin
    if (in_valid) begin
      low_q <= low;
      high_q <= high;
      middle_q <= middle;
    end
  end

  // Stage 2: recombine and reduce
  assign middle_term = middle_q ^ low_q ^ high_q;
  assign full = FULL_PRODUCT_W'(low_q) ^ (FULL_PRODUCT_W'(high_q) << WIDTH)
      ^ (FULL_PRODUCT_W'(middle_term) << HALF);
  ul_gf128_reduce u_reduce (
      .value (full),
      .result(product)
  );

endmodule
