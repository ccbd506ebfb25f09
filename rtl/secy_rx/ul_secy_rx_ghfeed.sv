// Receive GHASH feed from the ciphertext

module ul_secy_rx_ghfeed
  import ul_pkg::*;
  import ul_secy_rx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Words in arrival order
    input  logic  word_valid,
    input  word_t word,
    output logic  word_pop,

    // Words passed on to the decrypt stage, one cycle later
    output logic  out_valid,
    output word_t out_word,

    // Frame table
    input logic   [      FRAMES-1:0] parsed,
    input logic   [      FRAMES-1:0] done,
    input parse_t                    parse_info   [FRAMES],
    input tail_t                     tail_info    [FRAMES],
    input logic                      arrive_active,
    input logic   [       SEQ_W-1:0] arrive_seq,
    input logic   [WORD_INDEX_W-1:0] arrive_words,

    // GHASH blocks
    output logic      gh_push,
    output gh_block_t gh_block,
    input  logic      gh_room
);

  localparam int unsigned LANES = 8;

  // Frame and word being processed
  logic   [WORD_INDEX_W-1:0] index;
  logic   [       SEQ_W-1:0] seq;
  // Only some fields of the frame steer this stage
  /* verilator lint_off UNUSEDSIGNAL */
  parse_t                    info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      known;
  logic   [ FRAME_LEN_W-1:0] length;
  logic                      decrypt;
  logic   [   FRAME_LEN_W:0] pos;
  logic   [   FRAME_LEN_W:0] icv_start;
  logic   [   FRAME_LEN_W:0] aad_end;
  logic   [   FRAME_LEN_W:0] cipher_start;
  logic                      decidable;

  assign seq = word.seq;
  assign info = parse_info[seq];
  assign known = done[seq];
  assign length = tail_info[seq].length;
  assign decrypt = info.crypto && info.tci_e;
  assign pos = (FRAME_LEN_W + 1)'({index, 3'b000});
  assign icv_start = known ? (FRAME_LEN_W + 1)'(length) - (FRAME_LEN_W + 1)'(ICV_BYTES) : '1;
  assign cipher_start = (FRAME_LEN_W + 1)'(info.aad_bytes);
  assign aad_end = (decrypt && cipher_start < icv_start) ? cipher_start : icv_start;
  assign decidable = parsed[seq] &&
                     (known || (arrive_active && arrive_seq == seq &&
                                arrive_words >= index + WORD_INDEX_W'(3)));

  // Classify the bytes of the word
  logic [LANES-1:0] lane_cipher;
  logic [LANES-1:0] lane_aad;
  logic [      3:0] cipher_low;
  logic [      3:0] cipher_count;
  logic             cipher_ends;
  logic             aad_ends;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [FRAME_LEN_W:0] byte_pos;
      byte_pos = pos + (FRAME_LEN_W + 1)'(lane);
      lane_cipher[lane] = decrypt && byte_pos >= cipher_start && byte_pos < icv_start;
      lane_aad[lane] = info.crypto && byte_pos < aad_end;
    end
  end

  always_comb begin
    cipher_low   = 4'd8;
    cipher_count = 4'd0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lane_cipher[lane]) begin
        cipher_low = 4'(lane);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      cipher_count = cipher_count + 4'(lane_cipher[lane]);
    end
  end

  assign cipher_ends = |lane_cipher && icv_start <= pos + (FRAME_LEN_W + 1)'(LANES);
  assign aad_ends = info.crypto && aad_end > pos && aad_end <= pos + (FRAME_LEN_W + 1)'(LANES);

  // GHASH byte accumulators
  logic [7:0] aad_acc          [16];
  logic [7:0] cipher_acc       [16];
  logic [4:0] cipher_fill;
  logic [7:0] aad_next         [16];
  logic [7:0] cipher_join      [24];
  logic [4:0] cipher_total;
  logic       emit_aad;
  logic       emit_cipher_full;
  logic       emit_cipher_tail;
  logic [7:0] cipher_rest      [16];
  logic       first_block_done;

  always_comb begin
    aad_next = aad_acc;
    if (!index[0]) begin
      for (int i = 0; i < 16; i++) begin
        aad_next[i] = 8'h00;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_aad[lane]) begin
        aad_next[8*int'(index[0])+lane] = word.data[8*lane+:8];
      end
    end
  end

  assign emit_aad = info.crypto && (aad_ends || (index[0] && &lane_aad));

  always_comb begin
    for (int i = 0; i < 24; i++) begin
      cipher_join[i] = (i < 16 && i < int'(cipher_fill)) ? cipher_acc[i] : 8'h00;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_cipher[lane]) begin
        cipher_join[int'(cipher_fill)+lane-int'(cipher_low)] = word.data[8*lane+:8];
      end
    end
  end

  assign cipher_total = cipher_fill + 5'(cipher_count);
  assign emit_cipher_full = cipher_total >= 5'd16;
  assign emit_cipher_tail = cipher_ends && cipher_total != 5'd16 && cipher_total != 5'd0;

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      cipher_rest[i] = emit_cipher_full ? ((i < 8) ? cipher_join[16+i] : 8'h00) : cipher_join[i];
    end
  end

  // Blocks of this word, at most two; the second waits one cycle
  logic         block_a_valid;
  logic [127:0] block_a;
  logic         block_a_last;
  logic         block_b_valid;
  logic [127:0] block_b;
  logic         no_cipher;
  logic [ 13:0] len_a_bits;
  logic [ 13:0] len_c_bits;

  function automatic logic [127:0] to_block_low(logic [7:0] bytes[24]);
    logic [127:0] block;
    for (int i = 0; i < 16; i++) begin
      block[127-8*i-:8] = bytes[i];
    end
    return block;
  endfunction

  assign no_cipher  = !decrypt || cipher_start >= icv_start;
  assign len_a_bits = 14'({aad_end[10:0], 3'b000});
  assign len_c_bits = no_cipher ? 14'd0 : 14'({icv_start[10:0] - cipher_start[10:0], 3'b000});

  always_comb begin
    block_a_valid = 1'b0;
    block_a = '0;
    block_a_last = 1'b0;
    block_b_valid = 1'b0;
    block_b = to_block(cipher_rest);
    if (emit_aad) begin
      block_a_valid = 1'b1;
      block_a = to_block(aad_next);
      block_a_last = aad_ends && no_cipher;
      if (emit_cipher_full || emit_cipher_tail) begin
        block_b_valid = 1'b1;
        block_b = emit_cipher_full ? to_block_low(cipher_join) : to_block(cipher_rest);
      end
    end else if (emit_cipher_full) begin
      block_a_valid = 1'b1;
      block_a = to_block_low(cipher_join);
      block_a_last = cipher_ends && !emit_cipher_tail;
      block_b_valid = emit_cipher_tail;
    end else if (emit_cipher_tail) begin
      block_a_valid = 1'b1;
      block_a = to_block(cipher_rest);
      block_a_last = 1'b1;
    end
  end

  // Step control
  logic step;
  logic pending_valid;
  logic [127:0] pending_block;
  logic pending_last;
  logic pending_ctx;
  logic [CRYPTO_COUNT_W-1:0] pending_index;
  logic [13:0] pending_len_a;
  logic [13:0] pending_len_c;

  assign step = word_valid && decidable && !pending_valid && gh_room;
  assign word_pop = step;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      index <= '0;
      cipher_fill <= '0;
      pending_valid <= 1'b0;
      first_block_done <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      pending_valid <= 1'b0;
      out_valid <= step;
      if (step) begin
        index <= word.last ? '0 : index + WORD_INDEX_W'(1);
        if (index == '0) begin
          first_block_done <= 1'b0;
        end

        // GHASH accumulators
        aad_acc <= aad_next;
        for (int i = 0; i < 16; i++) begin
          cipher_acc[i] <= cipher_rest[i];
        end
        cipher_fill <= emit_cipher_full ? cipher_total - 5'd16 : cipher_total;
        if (cipher_ends || word.last) begin
          cipher_fill <= '0;
        end
        if (block_a_valid) begin
          first_block_done <= 1'b1;
        end
        if (block_b_valid) begin
          pending_valid <= 1'b1;
          pending_block <= block_b;
          pending_last  <= cipher_ends;
          pending_ctx   <= info.ctx;
          pending_index <= info.crypto_index;
          pending_len_a <= len_a_bits;
          pending_len_c <= len_c_bits;
        end
      end
    end
  end

  // Pass the word on
  always_ff @(posedge clk) begin
    if (step) begin
      out_word <= word;
    end
  end

  // GHASH push, the deferred block first
  always_comb begin
    gh_push = pending_valid || (step && block_a_valid);
    gh_block.ctx = info.ctx;
    gh_block.crypto_index = info.crypto_index;
    gh_block.len_a_bits = len_a_bits;
    gh_block.len_c_bits = len_c_bits;
    if (pending_valid) begin
      gh_block.ctx = pending_ctx;
      gh_block.crypto_index = pending_index;
      gh_block.len_a_bits = pending_len_a;
      gh_block.len_c_bits = pending_len_c;
      gh_block.first = 1'b0;
      gh_block.last = pending_last;
      gh_block.data = pending_block;
    end else begin
      gh_block.first = !first_block_done;
      gh_block.last  = block_a_last;
      gh_block.data  = block_a;
    end
  end

endmodule
