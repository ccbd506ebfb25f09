// AES S-box in composite field

module ul_aes_sbox (
    input  logic [7:0] in_byte,
    output logic [7:0] out_byte
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned NIBBLE_W = 4;

  // The inverse is taken in GF((2^4)^2) with GF(2^4) = GF(2)[x]/(x^4 + x + 1)
  // and y^2 + y + 8 over it. The AES element x maps to 0x20. Row i of each
  // matrix is the mask of input bits that are XORed into output bit i.
  localparam logic [BYTE_W-1:0] TO_COMPOSITE[BYTE_W] = '{
      8'hA1,
      8'h04,
      8'hFC,
      8'h18,
      8'h70,
      8'hD2,
      8'hAC,
      8'hA0
  };
  localparam logic [BYTE_W-1:0] FROM_COMPOSITE_AFFINE[BYTE_W] = '{
      8'h45,
      8'h3F,
      8'h69,
      8'h25,
      8'h3B,
      8'hEE,
      8'hD0,
      8'h06
  };
  localparam logic [BYTE_W-1:0] AFFINE_CONSTANT = 8'h63;
  localparam logic [NIBBLE_W-1:0] LAMBDA = 4'h8;

  function automatic logic [BYTE_W-1:0] apply_matrix(input logic [BYTE_W-1:0] rows[BYTE_W],
                                                     input logic [BYTE_W-1:0] value);
    logic [BYTE_W-1:0] result;
    for (int i = 0; i < BYTE_W; i++) begin
      result[i] = ^(rows[i] & value);
    end
    return result;
  endfunction

  function automatic logic [NIBBLE_W-1:0] gf16_mul(input logic [NIBBLE_W-1:0] a,
                                                   input logic [NIBBLE_W-1:0] b);
    logic [2*NIBBLE_W-2:0] product;
    product = '0;
    for (int i = 0; i < NIBBLE_W; i++) begin
      if (b[i]) begin
        product = product ^ ((2 * NIBBLE_W - 1)'(a) << i);
      end
    end
    // Reduce by x^4 + x + 1
    for (int i = 2 * NIBBLE_W - 2; i >= NIBBLE_W; i--) begin
      if (product[i]) begin
        product = product ^ ((2 * NIBBLE_W - 1)'(5'b10011) << (i - NIBBLE_W));
      end
    end
    return product[NIBBLE_W-1:0];
  endfunction

  function automatic logic [NIBBLE_W-1:0] gf16_inv(input logic [NIBBLE_W-1:0] a);
    logic [NIBBLE_W-1:0] result;
    case (a)
      4'h0: result = 4'h0;
      4'h1: result = 4'h1;
      4'h2: result = 4'h9;
      4'h3: result = 4'hE;
      4'h4: result = 4'hD;
      4'h5: result = 4'hB;
      4'h6: result = 4'h7;
      4'h7: result = 4'h6;
      4'h8: result = 4'hF;
      4'h9: result = 4'h2;
      4'hA: result = 4'hC;
      4'hB: result = 4'h5;
      4'hC: result = 4'hA;
      4'hD: result = 4'h4;
      4'hE: result = 4'h3;
      default: result = 4'h8;
    endcase
    return result;
  endfunction

  logic [  BYTE_W-1:0] composite;
  logic [NIBBLE_W-1:0] high;
  logic [NIBBLE_W-1:0] low;
  logic [NIBBLE_W-1:0] norm;
  logic [NIBBLE_W-1:0] norm_inv;
  logic [  BYTE_W-1:0] inverse;

  // Map into the composite field
  assign composite = apply_matrix(TO_COMPOSITE, in_byte);
  assign high = composite[BYTE_W-1:NIBBLE_W];
  assign low = composite[NIBBLE_W-1:0];

  // Invert through the norm in GF(2^4)
  assign norm = gf16_mul(gf16_mul(high, high), LAMBDA) ^ gf16_mul(high, low) ^ gf16_mul(low, low);
  assign norm_inv = gf16_inv(norm);
  assign inverse = {gf16_mul(high, norm_inv), gf16_mul(high ^ low, norm_inv)};

  // Map back and apply the affine step
  assign out_byte = apply_matrix(FROM_COMPOSITE_AFFINE, inverse) ^ AFFINE_CONSTANT;

endmodule
