// AES round

module ul_aes_round #(
    parameter bit FINAL = 1'b0
) (
    input  logic [127:0] state_in,
    input  logic [127:0] round_key,
    output logic [127:0] sub_bytes,
    output logic [127:0] state_out
);

  localparam int unsigned BLOCK_BYTES = 16;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned ROWS = 4;

  logic [BLOCK_W-1:0] shifted;
  logic [BLOCK_W-1:0] mixed;

  function automatic logic [7:0] block_byte(input logic [BLOCK_W-1:0] block, input int index);
    return block[BLOCK_W-1-8*index-:8];
  endfunction

  function automatic logic [7:0] xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1B : 8'h00);
  endfunction

  // Substitute every byte
  for (genvar i = 0; i < BLOCK_BYTES; i++) begin : g_sbox
    ul_aes_sbox u_sbox (
        .in_byte (state_in[BLOCK_W-1-8*i-:8]),
        .out_byte(sub_bytes[BLOCK_W-1-8*i-:8])
    );
  end

  // Rotate row r left by r columns
  always_comb begin
    for (int column = 0; column < ROWS; column++) begin
      for (int row = 0; row < ROWS; row++) begin
        shifted[BLOCK_W-1-8*(row+4*column)-:8] =
            block_byte(sub_bytes, row + 4 * ((column + row) % ROWS));
      end
    end
  end

  // Mix each column
  always_comb begin
    for (int column = 0; column < ROWS; column++) begin
      logic [7:0] a0;
      logic [7:0] a1;
      logic [7:0] a2;
      logic [7:0] a3;
      a0 = block_byte(shifted, 4 * column);
      a1 = block_byte(shifted, 4 * column + 1);
      a2 = block_byte(shifted, 4 * column + 2);
      a3 = block_byte(shifted, 4 * column + 3);
      mixed[BLOCK_W-1-32*column-:32] = {
        xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3,
        a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3,
        a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3,
        xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3)
      };
    end
  end

  // Add the round key
  assign state_out = (FINAL ? shifted : mixed) ^ round_key;

endmodule
