// Reference arithmetic for the GCM checkers

package ul_gcm_ref_pkg;

  // Multiply in GF(2^8) modulo x^8 + x^4 + x^3 + x + 1
  function automatic logic [7:0] gf256_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] result;
    logic [7:0] shifted;
    result  = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) begin
        result = result ^ shifted;
      end
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? 8'h1B : 8'h00);
    end
    return result;
  endfunction

  // S-box as x^254 followed by the affine map of FIPS 197 section 5.1.1
  function automatic logic [7:0] sbox(input logic [7:0] value);
    logic [7:0] power;
    logic [7:0] inverse;
    logic [7:0] result;
    power   = value;
    inverse = 8'h01;
    // x^254 = x^2 * x^4 * ... * x^128
    for (int i = 1; i < 8; i++) begin
      power   = gf256_mul(power, power);
      inverse = gf256_mul(inverse, power);
    end
    for (int i = 0; i < 8; i++) begin
      result[i] = inverse[i] ^ inverse[(i+4)%8] ^ inverse[(i+5)%8] ^ inverse[(i+6)%8]
          ^ inverse[(i+7)%8];
    end
    return result ^ 8'h63;
  endfunction

  // Carry-less multiply by shift and XOR
  function automatic logic [30:0] clmul16(input logic [15:0] a, input logic [15:0] b);
    logic [30:0] result;
    result = '0;
    for (int i = 0; i < 16; i++) begin
      if (a[i]) begin
        result = result ^ (31'(b) << i);
      end
    end
    return result;
  endfunction

  // GCM multiply of NIST SP 800-38D section 6.3 on blocks with x^0 in bit 127
  function automatic logic [127:0] gcm_mul(input logic [127:0] x, input logic [127:0] y);
    logic [127:0] z;
    logic [127:0] v;
    z = '0;
    v = y;
    for (int i = 127; i >= 0; i--) begin
      if (x[i]) begin
        z = z ^ v;
      end
      v = v[0] ? ((v >> 1) ^ {8'hE1, 120'h0}) : (v >> 1);
    end
    return z;
  endfunction

  // Swap between block order and polynomial order
  function automatic logic [127:0] reflect(input logic [127:0] value);
    logic [127:0] result;
    for (int i = 0; i < 128; i++) begin
      result[i] = value[127-i];
    end
    return result;
  endfunction

endpackage
