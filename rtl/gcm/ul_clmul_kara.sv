// Carry-less multiply, recursive Karatsuba

module ul_clmul_kara #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned LEAF_W = 16
) (
    input  logic [  WIDTH-1:0] a,
    input  logic [  WIDTH-1:0] b,
    output logic [2*WIDTH-2:0] product
);

  localparam int unsigned PRODUCT_W = 2 * WIDTH - 1;

  if (WIDTH <= LEAF_W || (WIDTH % 2) != 0) begin : g_leaf
    // Shift and XOR at the leaves
    always_comb begin
      product = '0;
      for (int i = 0; i < WIDTH; i++) begin
        if (b[i]) begin
          product = product ^ (PRODUCT_W'(a) << i);
        end
      end
    end
  end else begin : g_split
    localparam int unsigned HALF = WIDTH / 2;
    localparam int unsigned HALF_PRODUCT_W = 2 * HALF - 1;

    logic [HALF_PRODUCT_W-1:0] low;
    logic [HALF_PRODUCT_W-1:0] high;
    logic [HALF_PRODUCT_W-1:0] middle;
    logic [HALF_PRODUCT_W-1:0] middle_term;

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

    // Recombine low + (middle - low - high) x^HALF + high x^WIDTH
    assign middle_term = middle ^ low ^ high;
    assign product = PRODUCT_W'(low) ^ (PRODUCT_W'(high) << WIDTH)
        ^ (PRODUCT_W'(middle_term) << HALF);
  end

endmodule
