// Karatsuba split at 16 bits against shift and XOR

module ul_clmul_kara_prop
  import ul_gcm_ref_pkg::*;
#(
    parameter int unsigned LEAF_W = 8
) (
    input logic        clk,
    input logic [15:0] a,
    input logic [15:0] b
);

  logic [30:0] product;

  ul_clmul_kara #(
      .WIDTH (16),
      .LEAF_W(LEAF_W)
  ) u_kara (
      .a      (a),
      .b      (b),
      .product(product)
  );

  // With 8-bit leaves this is one split into three 8-bit products. The
  // multiplier holds no state, so one step covers every operand pair.
  always_comb begin
    a_kara : assert (product == clmul16(a, b));
  end

endmodule
