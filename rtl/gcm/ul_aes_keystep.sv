// AES round key step

module ul_aes_keystep #(
    parameter bit         ROTATE_256 = 1'b1,
    parameter logic [7:0] RCON_256   = 8'h01,
    parameter logic [7:0] RCON_128   = 8'h01
) (
    input  logic         aes256,
    input  logic [127:0] key_low,
    input  logic [127:0] key_high,
    output logic [127:0] key_next
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned KEY_WORDS = 4;

  logic [WORD_W-1:0] last_word;
  logic [WORD_W-1:0] sub_input;
  logic [WORD_W-1:0] sub_word;
  logic [WORD_W-1:0] temp;
  logic [127:0] base;

  // Pick the word that feeds SubWord
  assign last_word = key_high[WORD_W-1:0];
  assign sub_input = (aes256 && !ROTATE_256) ? last_word : {last_word[23:0], last_word[31:24]};

  for (genvar i = 0; i < KEY_WORDS; i++) begin : g_sbox
    ul_aes_sbox u_sbox (
        .in_byte (sub_input[8*i+:8]),
        .out_byte(sub_word[8*i+:8])
    );
  end

  assign temp = sub_word ^ {(aes256 ? RCON_256 : RCON_128), 24'h000000};

  // Chain the four words of the new round key
  assign base = aes256 ? key_low : key_high;
  assign key_next[127:96] = base[127:96] ^ temp;
  assign key_next[95:64] = base[95:64] ^ base[127:96] ^ temp;
  assign key_next[63:32] = base[63:32] ^ base[95:64] ^ base[127:96] ^ temp;
  assign key_next[31:0] = base[31:0] ^ base[63:32] ^ base[95:64] ^ base[127:96] ^ temp;

endmodule
