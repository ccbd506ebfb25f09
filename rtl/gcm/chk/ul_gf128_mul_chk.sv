// Multiplier checker

module ul_gf128_mul_chk
  import ul_gcm_ref_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic [127:0] a,
    input logic [127:0] b,
    input logic [127:0] product
);

  logic [127:0] expected;

  // Compute the reference product in block order one cycle ahead
  always_ff @(posedge clk) begin
    if (in_valid) begin
      expected <= reflect(gcm_mul(reflect(a), reflect(b)));
    end
  end

  a_product :
  assert property (@(posedge clk) disable iff (!rst_n) $past(in_valid) |-> product == expected)
  else $error("product %h, want %h", product, expected);

endmodule
