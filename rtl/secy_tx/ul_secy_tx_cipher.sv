// Transmit SecY encryption and GHASH block assembly

module ul_secy_tx_cipher
  import ul_pkg::*;
  import ul_secy_tx_pkg::*;
#(
    parameter int unsigned KS_DEPTH = 4,
    parameter int unsigned GH_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input frame_info_t  frames [FRAME_IDS],
    input stream_word_t word_in,
    input logic         advance,

    // Keystream from the engine
    input logic               ks_valid,
    input logic               ks_j0,
    input logic [BLOCK_W-1:0] ks_data,

    // GHASH blocks to the engine
    output logic      gh_valid,
    output gh_block_t gh_block,
    input  logic      gh_ready,

    output stream_word_t word_out,

    output logic ks_overflow,
    output logic ks_late,
    output logic gh_overflow,
    output logic former_clash
);

  localparam int unsigned WINDOW = 4;
  localparam int unsigned KS_LEVEL_W = $clog2(KS_DEPTH + 1);
  localparam int unsigned GH_LEVEL_W = $clog2(GH_DEPTH + 1);

  stream_word_t                     window        [WINDOW];

  logic                             ks_push;
  logic                             ks_in_ready;
  logic                             ks_out_valid;
  logic         [      BLOCK_W-1:0] ks_out_data;
  logic                             ks_pop;
  // FIFO levels are left for debug
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [   KS_LEVEL_W-1:0] ks_level;
  logic         [   GH_LEVEL_W-1:0] gh_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             ks_bypass;
  logic         [      BLOCK_W-1:0] ks_head;
  logic                             ks_head_valid;
  logic         [      BLOCK_W-1:0] ks_current;

  // Each stage reads only its own fields of the frame record
  /* verilator lint_off UNUSEDSIGNAL */
  frame_info_t                      info0;
  frame_info_t                      info2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [  FRAME_LEN_W-1:0] word0_pos;
  logic         [  FRAME_LEN_W-1:0] word2_pos;
  logic         [              2:0] align;
  logic signed  [ WORD_INDEX_W+1:0] rel;
  logic         [BLOCK_COUNT_W-1:0] block;
  logic                             odd_word;
  logic                             cipher_word;
  logic                             block_start;
  logic         [      BLOCK_W-1:0] newer;
  logic         [    2*BLOCK_W-1:0] ks_pair;
  logic         [             63:0] ks_word;
  logic         [             63:0] cipher_mask;
  logic         [             63:0] cipher_data;

  logic                             aad_fire;
  logic                             ct_fire;
  logic         [BLOCK_COUNT_W-1:0] aad_block;
  logic         [      BLOCK_W-1:0] aad_bytes;
  logic         [         3*64-1:0] span;
  logic         [      BLOCK_W-1:0] plain_block;
  logic         [      BLOCK_W-1:0] ct_bytes;
  gh_block_t                        block_in;
  logic                             gh_in_ready;

  // Window of four frame words; the XOR works on window[0]
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WINDOW; i++) begin
        window[i] <= '0;
      end
    end else if (advance) begin
      for (int i = 0; i < WINDOW - 1; i++) begin
        window[i] <= window[i+1];
      end
      window[WINDOW-1] <= word_in;
    end
  end

  // Keystream buffer, bypassed when a block arrives in the cycle it is needed
  assign ks_push = ks_valid && !ks_j0 && !(ks_bypass && ks_pop);

  ul_fifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(KS_DEPTH)
  ) u_keystream (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (ks_push),
      .in_ready (ks_in_ready),
      .in_data  (to_engine_order(ks_data)),
      .out_valid(ks_out_valid),
      .out_ready(ks_pop && !ks_bypass),
      .out_data (ks_out_data),
      .level    (ks_level)
  );

  assign ks_bypass = !ks_out_valid && ks_valid && !ks_j0;
  assign ks_head = ks_out_valid ? ks_out_data : to_engine_order(ks_data);
  assign ks_head_valid = ks_out_valid || (ks_valid && !ks_j0);
  assign ks_overflow = ks_push && !ks_in_ready;

  // Position of window[0] in its frame
  assign info0 = frames[window[0].id];
  assign info2 = frames[window[2].id];
  assign word0_pos = FRAME_LEN_W'({window[0].index, 3'b000});
  assign word2_pos = FRAME_LEN_W'({window[2].index, 3'b000});
  assign align = info0.aad_len[2:0];
  assign rel = $signed(
      {2'b00, window[0].index}
  ) - $signed(
      {2'b00, WORD_INDEX_W'(info0.aad_len >> 3)}
  );
  assign block = BLOCK_COUNT_W'(rel >>> 1);
  assign odd_word = rel[0];

  assign cipher_word = advance && window[0].valid && info0.macsec &&
                       (info0.cipher_blocks != '0) && (rel >= 0) &&
                       (block <= info0.cipher_blocks);
  assign block_start = cipher_word && !odd_word;
  assign ks_pop = block_start && (block < info0.cipher_blocks);
  assign ks_late = ks_pop && !ks_head_valid;

  // Keystream bytes for this word from the current and the next block
  assign newer = (block < info0.cipher_blocks) ? ks_head : '0;
  assign ks_pair = {newer, ks_current};

  always_comb begin
    // Only the low word of the shifted pair is used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2*BLOCK_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    if (odd_word) begin
      shifted = {ks_current, ks_current} >> (8 * (24 - 32'(align)));
    end else begin
      shifted = ks_pair >> (8 * (16 - 32'(align)));
    end
    ks_word = shifted[63:0];
  end

  always_comb begin
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      logic [FRAME_LEN_W-1:0] pos;
      pos = word0_pos + FRAME_LEN_W'(lane);
      cipher_mask[8*lane+:8] = ((pos >= info0.aad_len) && (pos < info0.end_pos)) ? 8'hFF : 8'h00;
    end
  end

  assign cipher_data = window[0].data ^ (ks_word & cipher_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ks_current <= '0;
    end else if (block_start) begin
      ks_current <= newer;
    end
  end

  // Encrypted word to the delay line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_out <= '0;
    end else begin
      word_out <= '0;
      if (advance && window[0].valid) begin
        word_out      <= window[0];
        word_out.data <= cipher_word ? cipher_data : window[0].data;
      end
    end
  end

  // AAD block k is taken when word 2k sits in window[2]
  assign aad_block = BLOCK_COUNT_W'(window[2].index >> 1);
  assign aad_fire  = advance && window[2].valid && info2.macsec && !window[2].index[0] &&
                     (aad_block < info2.aad_blocks);

  always_comb begin
    aad_bytes = {window[3].data, window[2].data};
    for (int i = 0; i < BLOCK_BYTES; i++) begin
      if (word2_pos + FRAME_LEN_W'(i) >= info2.aad_len) begin
        aad_bytes[8*i+:8] = 8'h00;
      end
    end
  end

  // Ciphertext block b is taken when its first word sits in window[0]
  assign ct_fire = ks_pop;
  assign span    = {window[2].data, window[1].data, window[0].data};

  always_comb begin
    // Only the low block of the shifted span is used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [3*64-1:0] moved;
    /* verilator lint_on UNUSEDSIGNAL */
    moved       = span >> (8 * 32'(align));
    plain_block = moved[BLOCK_W-1:0];
    ct_bytes    = plain_block ^ ks_head;
    for (int i = 0; i < BLOCK_BYTES; i++) begin
      if ((FRAME_LEN_W'({block, 4'b0000}) + FRAME_LEN_W'(i)) >=
          (info0.end_pos - info0.aad_len)) begin
        ct_bytes[8*i+:8] = 8'h00;
      end
    end
  end

  always_comb begin
    block_in = '0;
    if (ct_fire) begin
      block_in.ctx        = info0.ctx;
      block_in.first      = 1'b0;
      block_in.last       = (block == info0.cipher_blocks - 1'b1);
      block_in.len_a_bits = LEN_BITS_W'({info0.aad_len, 3'b000});
      block_in.len_c_bits = LEN_BITS_W'({info0.end_pos - info0.aad_len, 3'b000});
      block_in.data       = to_engine_order(ct_bytes);
    end else begin
      block_in.ctx        = info2.ctx;
      block_in.first      = (aad_block == '0);
      block_in.last       = (aad_block == info2.aad_blocks - 1'b1) && (info2.cipher_blocks == '0);
      block_in.len_a_bits = LEN_BITS_W'({info2.aad_len, 3'b000});
      block_in.len_c_bits = LEN_BITS_W'({info2.end_pos - info2.aad_len, 3'b000});
      block_in.data       = to_engine_order(aad_bytes);
    end
  end

  ul_fifo #(
      .WIDTH($bits(gh_block_t)),
      .DEPTH(GH_DEPTH)
  ) u_ghash (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aad_fire || ct_fire),
      .in_ready (gh_in_ready),
      .in_data  (block_in),
      .out_valid(gh_valid),
      .out_ready(gh_ready),
      .out_data (gh_block),
      .level    (gh_level)
  );

  assign gh_overflow  = (aad_fire || ct_fire) && !gh_in_ready;
  assign former_clash = aad_fire && ct_fire;

endmodule
