// Transmit SecY line buffer and SecTAG insertion

module ul_secy_tx_front
  import ul_pkg::*;
  import ul_secy_tx_pkg::*;
#(
    parameter int unsigned LINE_DEPTH = 6
) (
    input logic clk,
    input logic rst_n,

    ul_txrd_if.secy tx_read,
    input frame_info_t    frames [FRAME_IDS],

    // Frame start and word slots of the window input
    input logic                  begin_frame,
    input logic [FRAME_ID_W-1:0] begin_id,
    input logic                  advance,

    output stream_word_t                            word_out,
    output logic                                    line_valid,
    output logic                                    line_first,
    output logic         [$clog2(LINE_DEPTH+1)-1:0] line_level,
    output logic                                    line_overflow,
    output logic                                    line_underflow
);

  localparam int unsigned LINE_ENTRY_W = LINE_W + 2;
  localparam int unsigned IN_WORD_W = FRAME_LEN_W - 3;
  localparam int unsigned WORDS_PER_LINE = LINE_BYTES / WORD_BYTES;
  localparam int unsigned HEADER_BYTES = 2 * WORD_BYTES + SECTAG_MAX_BYTES;

  logic                             fifo_in_ready;
  logic        [  LINE_ENTRY_W-1:0] fifo_out;
  logic                             fifo_out_valid;
  logic                             fifo_pop;
  logic        [        LINE_W-1:0] head_line;

  logic                             active;
  logic        [    FRAME_ID_W-1:0] active_id;
  logic        [  WORD_INDEX_W-1:0] next_index;
  logic        [     IN_WORD_W-1:0] next_in_word;

  logic                             producing;
  logic        [    FRAME_ID_W-1:0] id;
  logic        [  WORD_INDEX_W-1:0] index;
  logic        [     IN_WORD_W-1:0] in_word;
  // Each stage reads only its own fields of the frame record
  /* verilator lint_off UNUSEDSIGNAL */
  frame_info_t                      info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  WORD_INDEX_W-1:0] header_words;
  logic        [     IN_WORD_W-1:0] last_in_word;
  logic                             header_word;
  logic                             body_word;
  logic        [              63:0] raw;
  logic        [              63:0] masked;
  logic        [8*HEADER_BYTES-1:0] header;
  logic        [   FRAME_LEN_W-1:0] data_end;

  // Line buffer
  ul_fifo #(
      .WIDTH(LINE_ENTRY_W),
      .DEPTH(LINE_DEPTH)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (tx_read.valid),
      .in_ready (fifo_in_ready),
      .in_data  ({tx_read.last, tx_read.first, tx_read.data}),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out),
      .level    (line_level)
  );

  assign head_line     = fifo_out[LINE_W-1:0];
  assign line_valid    = fifo_out_valid;
  assign line_first    = fifo_out[LINE_W];
  assign line_overflow = tx_read.valid && !fifo_in_ready;

  // Select the frame and word for this slot
  assign producing     = advance && (begin_frame || active);
  assign id            = begin_frame ? begin_id : active_id;
  assign index         = begin_frame ? '0 : next_index;
  assign info          = frames[id];

  assign header_words  = info.include_sci ? WORD_INDEX_W'(4) : WORD_INDEX_W'(3);
  assign last_in_word  = IN_WORD_W'((info.frame_len - 1'b1) >> 3);
  assign data_end      = info.macsec ? info.end_pos : info.frame_len;
  assign header_word   = info.macsec && (index < header_words);
  assign body_word     = (FRAME_LEN_W'({index, 3'b000}) < data_end) && !header_word;

  always_comb begin
    if (begin_frame) begin
      in_word = info.macsec ? IN_WORD_W'(2) : '0;
    end else begin
      in_word = next_in_word;
    end
  end

  // Build DA, SA, SecTAG and the first user bytes from line 0
  always_comb begin
    header = '0;
    header[0+:96] = head_line[0+:96];
    if (info.include_sci) begin
      header[96+:128] = info.sectag;
      header[224+:32] = head_line[96+:32];
    end else begin
      header[96+:64]  = info.sectag[63:0];
      header[160+:32] = head_line[96+:32];
    end
  end

  always_comb begin
    raw = '0;
    if (header_word) begin
      raw = header[64*index[1:0]+:64];
    end else if (body_word) begin
      raw = head_line[64*in_word[1:0]+:64];
    end
  end

  // Zero the bytes past the frame
  always_comb begin
    masked = raw;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      if (FRAME_LEN_W'({index, 3'b000}) + FRAME_LEN_W'(lane) >= data_end) begin
        masked[8*lane+:8] = 8'h00;
      end
    end
  end

  assign fifo_pop = producing && body_word && !header_word &&
                    ((in_word[1:0] == 2'(WORDS_PER_LINE - 1)) || (in_word == last_in_word));
  assign line_underflow = producing && (header_word || body_word) && !fifo_out_valid;

  // Output word for the window
  always_comb begin
    word_out = '0;
    if (producing) begin
      word_out.valid = 1'b1;
      word_out.id    = id;
      word_out.index = index;
      word_out.data  = masked;
    end
  end

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      active_id    <= '0;
      next_index   <= '0;
      next_in_word <= '0;
    end else if (producing) begin
      active_id    <= id;
      next_index   <= index + 1'b1;
      next_in_word <= (body_word && !header_word) ? in_word + 1'b1 : in_word;
      active       <= (index != info.last_word);
    end
  end

endmodule
