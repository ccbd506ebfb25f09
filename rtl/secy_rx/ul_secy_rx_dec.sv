// Receive decrypt, SecTAG strip and buffer write

module ul_secy_rx_dec
  import ul_pkg::*;
  import ul_secy_rx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Elastic delay output
    input  logic  word_valid,
    // The first flag is not needed here, the word index restarts after last
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t word,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  word_pop,

    // Frame table
    input logic   [      FRAMES-1:0] parsed,
    input logic   [      FRAMES-1:0] done,
    input parse_t                    parse_info   [FRAMES],
    input tail_t                     tail_info    [FRAMES],
    input logic                      arrive_active,
    input logic   [       SEQ_W-1:0] arrive_seq,
    input logic   [WORD_INDEX_W-1:0] arrive_words,

    // Keystream
    input  logic         ks_block_valid,
    input  logic [127:0] ks_block,
    output logic         ks_block_pop,

    // Frame buffer
    input  logic [RXBUF_LINE_W-1:0] write_line,
    output logic                    line_write,
    output logic [      LINE_W-1:0] line_data,

    // Result of a finished frame
    output logic                result_valid,
    output logic    [SEQ_W-1:0] result_seq,
    output result_t             result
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
  logic                      sectag_present;
  logic                      decrypt;
  logic   [   FRAME_LEN_W:0] pos;
  logic   [   FRAME_LEN_W:0] icv_start;
  logic   [   FRAME_LEN_W:0] cipher_start;
  logic                      decidable;

  assign seq = word.seq;
  assign info = parse_info[seq];
  assign known = done[seq];
  assign length = tail_info[seq].length;
  assign sectag_present = info.macsec && info.tag_ok;
  assign decrypt = info.crypto && info.tci_e;
  assign pos = (FRAME_LEN_W + 1)'({index, 3'b000});
  assign icv_start = known ? (FRAME_LEN_W + 1)'(length) - (FRAME_LEN_W + 1)'(ICV_BYTES) : '1;
  assign cipher_start = (FRAME_LEN_W + 1)'(info.aad_bytes);
  assign decidable = parsed[seq] &&
                     (known || (arrive_active && arrive_seq == seq &&
                                arrive_words >= index + WORD_INDEX_W'(3)));

  // Ciphertext bytes of the word
  logic [LANES-1:0] lane_cipher;
  logic             need_half;
  logic [      2:0] shift;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [FRAME_LEN_W:0] byte_pos;
      byte_pos = pos + (FRAME_LEN_W + 1)'(lane);
      lane_cipher[lane] = decrypt && byte_pos >= cipher_start && byte_pos < icv_start;
    end
  end

  assign shift = info.aad_bytes[2:0];
  // A new keystream half is due while the cipher text runs past this word's share
  assign need_half = decrypt && pos + (FRAME_LEN_W + 1)'(shift) >= cipher_start &&
                     pos + (FRAME_LEN_W + 1)'(shift) < icv_start;

  // Keystream aligned to the word: upper lanes from this half, lower lanes from the last one
  logic        half_high;
  logic [63:0] half_now;
  logic [63:0] half_prev;
  logic [63:0] keystream;

  assign half_now = half_high ? swap_bytes64(ks_block[63:0]) : swap_bytes64(ks_block[127:64]);

  // Lane l takes byte 8 - shift + l of {half_now, half_prev}
  logic [127:0] half_pair;

  assign half_pair = {half_now, half_prev};
  assign keystream = 64'(half_pair >> {4'(LANES) - {1'b0, shift}, 3'b000});

  // Plain text of the word
  logic [63:0] plain;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      plain[8*lane+:8] = word.data[8*lane+:8] ^ (lane_cipher[lane] ? keystream[8*lane+:8] : 8'h00);
    end
  end

  // SecTAG strip into output words
  logic [             1:0] tag_words;
  logic                    out_valid;
  logic [            63:0] out_data;
  logic [WORD_INDEX_W-1:0] out_index;
  logic [            31:0] held_low;
  logic [ FRAME_LEN_W-1:0] out_length;

  assign tag_words = info.with_sci ? 2'd2 : 2'd1;
  assign out_length = sectag_present ? length - FRAME_LEN_W'(SECTAG_BYTES) - (info.with_sci ? FRAME_LEN_W'(SCI_BYTES) : '0) -
                               FRAME_LEN_W'(ICV_BYTES) : length;

  always_comb begin
    out_valid = 1'b1;
    out_data  = plain;
    out_index = index;
    if (sectag_present) begin
      if (index == WORD_INDEX_W'(1)) begin
        out_valid = 1'b0;
      end else if (index > WORD_INDEX_W'(1) && index < WORD_INDEX_W'(1) + WORD_INDEX_W'(tag_words)) begin
        out_valid = 1'b0;
      end else if (index == WORD_INDEX_W'(1) + WORD_INDEX_W'(tag_words)) begin
        out_data  = {plain[63:32], held_low};
        out_index = WORD_INDEX_W'(1);
      end else if (index > WORD_INDEX_W'(1)) begin
        out_index = index - WORD_INDEX_W'(tag_words);
      end
    end
    if (known && FRAME_LEN_W'({out_index, 3'b000}) >= out_length) begin
      out_valid = 1'b0;
    end
  end

  // Step control
  logic step;

  assign ks_block_pop = step && ((need_half && half_high) ||
                                 (word.last && (need_half ? !half_high : half_high)));
  assign step = word_valid && decidable && (!need_half || ks_block_valid);
  assign word_pop = step;

  // Frame-end ICV from the last three words
  logic [ 63:0] prev1;
  logic [ 63:0] prev2;
  logic [191:0] window;
  logic [127:0] icv_window;
  logic [  7:0] icv_bytes  [16];
  logic [  3:0] last_bytes;

  assign last_bytes = 4'(length - FRAME_LEN_W'({index, 3'b000}));

  // The ICV starts last_bytes into the window, shifted out so the index stays inside it
  assign window = {word.data, prev1, prev2};
  assign icv_window = 128'(window >> {last_bytes, 3'b000});

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      icv_bytes[i] = icv_window[8*i+:8];
    end
  end

  // Line assembly
  logic [            63:0] line_words [4];
  logic                    line_any;
  logic [RXBUF_LINE_W-1:0] frame_line;

  always_comb begin
    line_data = {line_words[3], line_words[2], line_words[1], line_words[0]};
    if (out_valid) begin
      case (out_index[1:0])
        2'd0: line_data[63:0] = out_data;
        2'd1: line_data[127:64] = out_data;
        2'd2: line_data[191:128] = out_data;
        default: line_data[255:192] = out_data;
      endcase
    end
  end

  assign line_write = step && ((out_valid && out_index[1:0] == 2'd3) ||
                               (word.last && (line_any || out_valid)));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      index <= '0;
      half_high <= 1'b0;
      line_any <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      result_valid <= 1'b0;
      if (step) begin
        index <= word.last ? '0 : index + WORD_INDEX_W'(1);
        prev2 <= prev1;
        prev1 <= word.data;
        if (index == WORD_INDEX_W'(1)) begin
          held_low <= word.data[31:0];
        end
        if (index == '0) begin
          frame_line  <= write_line;
          result.ptp  <= 1'b0;
          result.vlan <= 1'b0;
          result.pcp  <= '0;
        end

        // Keystream halves
        if (need_half) begin
          half_prev <= half_now;
          half_high <= !half_high;
        end
        if (word.last) begin
          half_high <= 1'b0;
        end

        // Lines
        if (out_valid) begin
          line_words[out_index[1:0]] <= out_data;
          line_any <= out_index[1:0] != 2'd3;
        end
        if (word.last) begin
          line_any <= 1'b0;
        end

        // PTP and VLAN from the plain text
        if (out_valid && out_index == WORD_INDEX_W'(1)) begin
          if ({out_data[39:32], out_data[47:40]} == 16'(PTP_ETHERTYPE)) begin
            result.ptp <= 1'b1;
          end
          if ({out_data[39:32], out_data[47:40]} == 16'(VLAN_ETHERTYPE)) begin
            result.vlan <= 1'b1;
            result.pcp  <= out_data[55:53];
          end
        end
        if (out_valid && out_index == WORD_INDEX_W'(2) && result.vlan) begin
          if ({out_data[7:0], out_data[15:8]} == 16'(PTP_ETHERTYPE)) begin
            result.ptp <= 1'b1;
          end
        end

        // Results at the last word
        if (word.last) begin
          result_valid <= 1'b1;
          result_seq <= seq;
          result.start_line <= index == '0 ? write_line : frame_line;
          result.out_length <= out_length;
          result.icv <= to_block(icv_bytes);
        end
      end
    end
  end

endmodule
