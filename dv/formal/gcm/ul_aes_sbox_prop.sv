// S-box against the exponentiation reference

module ul_aes_sbox_prop
  import ul_gcm_ref_pkg::*;
(
    input logic       clk,
    input logic [7:0] in_byte
);

  logic [7:0] out_byte;

  ul_aes_sbox u_sbox (
      .in_byte (in_byte),
      .out_byte(out_byte)
  );

  // The S-box holds no state, so one step covers all 256 inputs
  always_comb begin
    a_sbox : assert (out_byte == sbox(in_byte));
  end

endmodule
