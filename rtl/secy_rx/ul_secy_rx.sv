// Receive SecY

module ul_secy_rx
  import ul_pkg::*;
  import ul_secy_rx_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          ul_cfg_if.secy_rx  cfg,
          ul_cfg_if.counters counters,
          ul_rxs_if.secy     rx_stream,
          ul_ks_if.client    ks,
          ul_gh_if.client    gh,
          ul_rxbuf_if.secy   rx_buffer
);

  localparam int unsigned WORD_DEPTH = 64;
  localparam int unsigned GH_DEPTH = 16;
  localparam int unsigned TAG_DEPTH = 8;
  localparam int unsigned REC_DEPTH = RXREC_DEPTH;
  localparam int unsigned FRAME_LINES = 64;
  localparam int unsigned FRAME_LINES_SHIFT = $clog2(FRAME_LINES);
  localparam int unsigned REC_W = $bits(rx_rec_t);
  localparam int unsigned GH_W = $bits(gh_block_t);
  localparam int unsigned WORD_W = $bits(word_t);

  logic clear;
  assign clear = cfg.rx_clear;

  // Frame table, one entry per frame between admission and commit
  logic      [ SEQ_W-1:0] head_seq;
  logic      [   SEQ_W:0] frame_count;
  logic      [FRAMES-1:0] entry_parsed;
  logic      [FRAMES-1:0] entry_done;
  logic      [FRAMES-1:0] entry_result;
  logic      [FRAMES-1:0] entry_stale;
  parse_t                 entry_parse      [FRAMES];
  tail_t                  entry_tail       [FRAMES];
  result_t                entry_result_data[FRAMES];
  ptp_time_t              entry_timestamp  [FRAMES];
  logic      [ SEQ_W-1:0] last_seq;
  logic                   table_empty;

  assign table_empty = frame_count == '0;
  assign last_seq = head_seq + SEQ_W'(frame_count) - SEQ_W'(1);

  // Parse
  logic                         admit;
  logic      [       SEQ_W-1:0] admit_seq;
  ptp_time_t                    admit_timestamp;
  logic                         parse_valid;
  logic      [       SEQ_W-1:0] parse_seq;
  parse_t                       parse;
  logic                         tail_valid;
  logic      [       SEQ_W-1:0] tail_seq;
  tail_t                        tail;
  logic                         arrive_active;
  logic      [       SEQ_W-1:0] arrive_seq;
  logic      [WORD_INDEX_W-1:0] arrive_words;
  logic      [  SA_INDEX_W-1:0] parse_pn_index;
  logic      [            64:0] parse_pn_value;
  logic                         room;
  logic                         overrun;
  logic                         word_push;
  word_t                        word_in;

  ul_secy_rx_parse u_parse (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .rx_sc          (cfg.rx_sc),
      .rx_sa          (cfg.rx_sa),
      .validate_frames(cfg.validate_frames),
      .replay_window  (cfg.replay_window),
      .pn_rd_index    (parse_pn_index),
      .pn_rd_value    (parse_pn_value),
      .in_valid       (rx_stream.valid),
      .in_data        (rx_stream.data),
      .in_nbytes      (rx_stream.nbytes),
      .in_first       (rx_stream.first),
      .in_last        (rx_stream.last),
      .in_timestamp   (rx_stream.timestamp),
      .in_fcs_error   (rx_stream.fcs_error),
      .in_len_error   (rx_stream.len_error),
      .in_code_error  (rx_stream.code_error),
      .room           (room),
      .overrun        (overrun),
      .word_valid     (word_push),
      .word           (word_in),
      .admit          (admit),
      .admit_seq      (admit_seq),
      .admit_timestamp(admit_timestamp),
      .parse_valid    (parse_valid),
      .parse_seq      (parse_seq),
      .parse          (parse),
      .tail_valid     (tail_valid),
      .tail_seq       (tail_seq),
      .tail           (tail),
      .arrive_active  (arrive_active),
      .arrive_seq     (arrive_seq),
      .arrive_words   (arrive_words)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cfg.ev_rx_overrun <= 1'b0;
    end else begin
      cfg.ev_rx_overrun <= overrun;
    end
  end

  // Words waiting for their SecTAG parse and for GHASH room
  logic                            arrived_valid;
  logic                            arrived_pop;
  logic [              WORD_W-1:0] arrived_bits;
  // Ready and level outputs are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            word_in_ready;
  logic [$clog2(WORD_DEPTH+1)-1:0] arrived_level;
  /* verilator lint_on UNUSEDSIGNAL */

  ul_secy_rx_ram_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(WORD_DEPTH)
  ) u_arrived (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (word_push),
      .in_ready (word_in_ready),
      .in_data  (word_in),
      .out_valid(arrived_valid),
      .out_ready(arrived_pop),
      .out_data (arrived_bits),
      .level    (arrived_level)
  );

  // GHASH blocks from the ciphertext, ahead of the keystream. An engine start waits for the
  // first GHASH block of the frame two back, which would otherwise wait for the keystream of
  // the frame three back and hold short frames at the minimum gap below line rate.
  logic      gh_push;
  gh_block_t gh_block_in;
  logic      gh_room;
  logic      delay_push;
  word_t     delay_in;

  ul_secy_rx_ghfeed u_ghfeed (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .word_valid   (arrived_valid),
      .word         (word_t'(arrived_bits)),
      .word_pop     (arrived_pop),
      .out_valid    (delay_push),
      .out_word     (delay_in),
      .parsed       (entry_parsed),
      .done         (entry_done),
      .parse_info   (entry_parse),
      .tail_info    (entry_tail),
      .arrive_active(arrive_active),
      .arrive_seq   (arrive_seq),
      .arrive_words (arrive_words),
      .gh_push      (gh_push),
      .gh_block     (gh_block_in),
      .gh_room      (gh_room)
  );

  // Elastic delay in front of the keystream
  logic                            word_valid;
  logic                            word_pop;
  logic [              WORD_W-1:0] word_bits;
  // Ready and level outputs are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            delay_in_ready;
  logic [$clog2(WORD_DEPTH+1)-1:0] word_level;
  /* verilator lint_on UNUSEDSIGNAL */

  ul_secy_rx_ram_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(WORD_DEPTH)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (delay_push),
      .in_ready (delay_in_ready),
      .in_data  (delay_in),
      .out_valid(word_valid),
      .out_ready(word_pop),
      .out_data (word_bits),
      .level    (word_level)
  );

  // Keystream requests
  logic                      ks_block_valid;
  logic [             127:0] ks_block;
  logic                      ks_block_pop;
  logic [CRYPTO_COUNT_W-1:0] j0_returned;
  logic [CRYPTO_COUNT_W-1:0] loaded;
  logic [CRYPTO_COUNT_W-1:0] firsts_taken;
  logic [CRYPTO_COUNT_W-1:0] lasts_taken;

  ul_secy_rx_crypto u_crypto (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .rx_sc         (cfg.rx_sc),
      .parsed        (entry_parsed),
      .done          (entry_done),
      .parse_info    (entry_parse),
      .tail_info     (entry_tail),
      .arrive_active (arrive_active),
      .arrive_seq    (arrive_seq),
      .arrive_words  (arrive_words),
      .head_seq      (head_seq),
      .tail_seq      (last_seq),
      .table_empty   (table_empty),
      .lasts_taken   (lasts_taken),
      .firsts_taken  (firsts_taken),
      .ks            (ks),
      .ks_block_valid(ks_block_valid),
      .ks_block      (ks_block),
      .ks_block_pop  (ks_block_pop),
      .j0_returned   (j0_returned),
      .loaded        (loaded)
  );

  // Decrypt and write the buffer
  logic                     line_write;
  logic    [    LINE_W-1:0] line_data;
  logic    [RXBUF_LINE_W:0] write_ptr;
  logic                     result_valid;
  logic    [     SEQ_W-1:0] result_seq;
  result_t                  result;

  ul_secy_rx_dec u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .word_valid    (word_valid),
      .word          (word_t'(word_bits)),
      .word_pop      (word_pop),
      .parsed        (entry_parsed),
      .done          (entry_done),
      .parse_info    (entry_parse),
      .tail_info     (entry_tail),
      .arrive_active (arrive_active),
      .arrive_seq    (arrive_seq),
      .arrive_words  (arrive_words),
      .ks_block_valid(ks_block_valid),
      .ks_block      (ks_block),
      .ks_block_pop  (ks_block_pop),
      .write_line    (write_ptr[RXBUF_LINE_W-1:0]),
      .line_write    (line_write),
      .line_data     (line_data),
      .result_valid  (result_valid),
      .result_seq    (result_seq),
      .result        (result)
  );

  // GHASH blocks to the engine; a first block waits for the frame's H and a last block
  // for its E(J0)
  logic                               gh_valid;
  logic      [              GH_W-1:0] gh_bits;
  gh_block_t                          gh_head;
  // Ready and level outputs are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               gh_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [$clog2(GH_DEPTH+1)-1:0] gh_level;
  logic      [    CRYPTO_COUNT_W-1:0] j0_ahead;
  logic                               gh_hold;
  logic      [    CRYPTO_COUNT_W-1:0] loaded_ahead;

  assign gh_room = gh_level <= ($clog2(GH_DEPTH + 1))'(GH_DEPTH - 2);
  assign gh_head = gh_block_t'(gh_bits);
  assign j0_ahead = j0_returned - gh_head.crypto_index;
  assign loaded_ahead = loaded - gh_head.crypto_index;
  assign gh_hold = (gh_head.last && (j0_ahead == '0 || j0_ahead[CRYPTO_COUNT_W-1])) ||
                   (gh_head.first && (loaded_ahead == '0 || loaded_ahead[CRYPTO_COUNT_W-1]));

  ul_fifo #(
      .WIDTH(GH_W),
      .DEPTH(GH_DEPTH)
  ) u_gh_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (gh_push),
      .in_ready (gh_in_ready),
      .in_data  (gh_block_in),
      .out_valid(gh_valid),
      .out_ready(gh.ready && !gh_hold),
      .out_data (gh_bits),
      .level    (gh_level)
  );

  assign gh.valid = gh_valid && !gh_hold;
  assign gh.ctx = TX_CTX_W'(gh_head.ctx);
  assign gh.data = gh_head.data;
  assign gh.first = gh_head.first;
  assign gh.last = gh_head.last;
  assign gh.len_a_bits = gh_head.len_a_bits;
  assign gh.len_c_bits = gh_head.len_c_bits;

  // Receive frames are never suspended
  assign gh.suspend = 1'b0;
  assign gh.resume = 1'b0;

  // Tags in frame order
  logic                           tag_push;
  logic                           tag_valid;
  logic [                  127:0] tag;
  logic                           tag_pop;
  // Ready and level outputs are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           tag_in_ready;
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tag_push = gh.tag_valid;

  ul_fifo #(
      .WIDTH(128),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (tag_push),
      .in_ready (tag_in_ready),
      .in_data  (gh.tag),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data (tag),
      .level    (tag_level)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      firsts_taken <= '0;
      lasts_taken  <= '0;
    end else begin
      if (gh.valid && gh.ready && gh.last) begin
        lasts_taken <= lasts_taken + CRYPTO_COUNT_W'(1);
      end
      if (gh.valid && gh.ready && gh.first) begin
        firsts_taken <= firsts_taken + CRYPTO_COUNT_W'(1);
      end
    end
  end

  // Commit
  logic                              count_encrypted;
  logic    [        FRAME_LEN_W-1:0] count_octets;
  logic                              head_ready;
  logic                              head_pop;
  logic                              rec_push;
  rx_rec_t                           rec;
  logic                              rec_room;
  logic    [$clog2(REC_DEPTH+1)-1:0] rec_level;
  // Ready and level outputs are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              rec_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_ready = !table_empty && entry_parsed[head_seq] && entry_done[head_seq] &&
                      entry_result[head_seq];
  assign rec_room = rec_level < ($clog2(REC_DEPTH + 1))'(REC_DEPTH);

  ul_secy_rx_commit u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .rx_sa          (cfg.rx_sa),
      .validate_frames(cfg.validate_frames),
      .replay_protect (cfg.replay_protect),
      .replay_window  (cfg.replay_window),
      .pn_init        (cfg.rx_pn_init),
      .pn_init_slot   (cfg.pn_init_slot),
      .pn_init_value  (cfg.pn_init_value),
      .pn_rd_slot     (cfg.pn_rd_slot),
      .pn_rd_data     (cfg.rx_pn_rd_data),
      .parse_pn_index (parse_pn_index),
      .parse_pn_value (parse_pn_value),
      .head_ready     (head_ready),
      .head_parse     (entry_parse[head_seq]),
      .head_tail      (entry_tail[head_seq]),
      .head_result    (entry_result_data[head_seq]),
      .head_timestamp (entry_timestamp[head_seq]),
      .head_stale     (entry_stale[head_seq]),
      .head_pop       (head_pop),
      .tag_valid      (tag_valid),
      .tag            (tag),
      .tag_pop        (tag_pop),
      .rec_push       (rec_push),
      .rec            (rec),
      .rec_room       (rec_room),
      .count_encrypted(count_encrypted),
      .count_octets   (count_octets)
  );

  // Frame table updates
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_seq <= '0;
      frame_count <= '0;
      entry_parsed <= '0;
      entry_done <= '0;
      entry_result <= '0;
      entry_stale <= '0;
    end else begin
      case ({
        admit, head_pop
      })
        2'b10:   frame_count <= frame_count + 1'b1;
        2'b01:   frame_count <= frame_count - 1'b1;
        default: frame_count <= frame_count;
      endcase
      if (head_pop) begin
        head_seq <= head_seq + SEQ_W'(1);
        entry_parsed[head_seq] <= 1'b0;
        entry_done[head_seq] <= 1'b0;
        entry_result[head_seq] <= 1'b0;
        entry_stale[head_seq] <= 1'b0;
      end
      if (admit) begin
        entry_stale[admit_seq] <= 1'b0;
      end
      if (parse_valid) begin
        entry_parsed[parse_seq] <= 1'b1;
      end
      if (tail_valid) begin
        entry_done[tail_seq] <= 1'b1;
      end
      if (result_valid) begin
        entry_result[result_seq] <= 1'b1;
      end

      // Note every change of an SA while its frames are in flight
      for (int i = 0; i < FRAMES; i++) begin
        if (entry_parsed[i] && entry_parse[i].usable) begin
          if (!cfg.rx_sa[{entry_parse[i].sc, entry_parse[i].an}].in_use ||
              cfg.rx_sa[{entry_parse[i].sc, entry_parse[i].an}].generation !=
              entry_parse[i].generation) begin
            entry_stale[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      entry_timestamp[admit_seq] <= admit_timestamp;
    end
    if (parse_valid) begin
      entry_parse[parse_seq] <= parse;
    end
    if (tail_valid) begin
      entry_tail[tail_seq] <= tail;
    end
    if (result_valid) begin
      entry_result_data[result_seq] <= result;
    end
  end

  // Buffer space: a frame is admitted only with room for one more of maximum length per frame
  logic [  RXBUF_LINE_W:0] free_ptr;
  logic [  RXBUF_LINE_W:0] used_lines;
  logic [RXBUF_LINE_W+1:0] needed_lines;

  assign used_lines = write_ptr - free_ptr;
  assign needed_lines = ((RXBUF_LINE_W + 2)'(frame_count) << FRAME_LINES_SHIFT) + (RXBUF_LINE_W + 2)'(FRAME_LINES);
  assign room = frame_count < (SEQ_W + 1)'(FRAMES - 1) &&
                (RXBUF_LINE_W + 2)'(RXBUF_LINES) - (RXBUF_LINE_W + 2)'(used_lines) >= needed_lines &&
                rec_level + ($clog2(
      REC_DEPTH + 1
  ))'(frame_count) < ($clog2(
      REC_DEPTH + 1
  ))'(REC_DEPTH - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr <= '0;
      free_ptr  <= '0;
    end else begin
      if (line_write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (rx_buffer.free_valid) begin
        free_ptr <= rx_buffer.free_line;
      end
    end
  end

  // Frame buffer, writes before reads
  logic                    ram_en;
  logic                    read_take;
  logic [RXBUF_LINE_W-1:0] ram_addr;
  logic [      LINE_W-1:0] ram_rdata;
  logic                    read_stage;

  assign rx_buffer.rd_ready = !line_write;
  assign read_take = rx_buffer.rd_valid && !line_write;
  assign ram_en = line_write || read_take;
  assign ram_addr = line_write ? write_ptr[RXBUF_LINE_W-1:0] : rx_buffer.rd_line;

  ul_ram_sp #(
      .WIDTH(LINE_W),
      .DEPTH(RXBUF_LINES)
  ) u_buffer (
      .clk  (clk),
      .en   (ram_en),
      .we   (line_write),
      .addr (ram_addr),
      .wdata(line_data),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_stage <= 1'b0;
      rx_buffer.rd_data_valid <= 1'b0;
    end else begin
      read_stage <= read_take;
      rx_buffer.rd_data_valid <= read_stage;
    end
  end

  always_ff @(posedge clk) begin
    if (read_stage) begin
      rx_buffer.rd_data <= ram_rdata;
    end
  end

  // Records
  logic [REC_W-1:0] rec_bits;

  ul_secy_rx_ram_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (rec_push),
      .in_ready (rec_in_ready),
      .in_data  (rec),
      .out_valid(rx_buffer.rec_valid),
      .out_ready(rx_buffer.rec_ready),
      .out_data (rec_bits),
      .level    (rec_level)
  );

  assign rx_buffer.rec = rx_rec_t'(rec_bits);

  // Counters
  localparam int unsigned CNT_ROW_W = $clog2(CNT_RX_ROWS);
  localparam int unsigned EVENT_BASE = CNT_IN_PKTS_OVERRUN;
  localparam int unsigned EVENTS = CNT_RX_CODE_ERRORS - CNT_IN_PKTS_OVERRUN + 1;
  localparam int unsigned DELTA_W = 16;
  localparam int unsigned UPDATE_LANES = 2;
  localparam logic [FRAME_LEN_W-1:0] UNDERSIZE_BYTES = FRAME_LEN_W'(FRAME_MIN);

  logic [UPDATE_LANES-1:0] count_valid;
  logic [   CNT_ROW_W-1:0] count_index [UPDATE_LANES];
  logic [ FRAME_LEN_W-1:0] count_amount[UPDATE_LANES];
  logic [     DELTA_W-1:0] event_amount[      EVENTS];
  logic [   CNT_ROW_W-1:0] sc_row;
  logic [   CNT_ROW_W-1:0] sa_row;

  // One packet counter and at most one octet counter per committed frame
  assign sc_row = CNT_ROW_W'(CNT_RX_SC_BASE) + CNT_ROW_W'({rec.sc, 3'b000});
  assign sa_row = CNT_ROW_W'(CNT_RX_SA_BASE) + CNT_ROW_W'({rec.sc, rec.an, 3'b000});

  always_comb begin
    count_valid = '0;
    count_index[0] = '0;
    count_index[1]  = sc_row + CNT_ROW_W'(count_encrypted ? CNT_IN_OCTETS_DECRYPTED :
                                                            CNT_IN_OCTETS_VALIDATED);
    count_amount[0] = FRAME_LEN_W'(1);
    count_amount[1] = count_octets;
    if (rec_push) begin
      count_valid[0] = 1'b1;
      unique case (rec.verdict)
        RX_V_UNTAGGED: count_index[0] = CNT_ROW_W'(CNT_IN_PKTS_UNTAGGED);
        RX_V_NO_TAG: count_index[0] = CNT_ROW_W'(CNT_IN_PKTS_NO_TAG);
        RX_V_BAD_TAG: count_index[0] = CNT_ROW_W'(CNT_IN_PKTS_BAD_TAG);
        RX_V_NO_SA:
        count_index[0] = CNT_ROW_W'(rec.discard ? CNT_IN_PKTS_NO_SCI : CNT_IN_PKTS_UNKNOWN_SCI);
        RX_V_UNCHECKED: count_index[0] = sc_row + CNT_ROW_W'(CNT_IN_PKTS_UNCHECKED);
        RX_V_DELAYED: count_index[0] = sc_row + CNT_ROW_W'(CNT_IN_PKTS_DELAYED);
        RX_V_LATE: count_index[0] = sc_row + CNT_ROW_W'(CNT_IN_PKTS_LATE);
        RX_V_OK: count_index[0] = sa_row + CNT_ROW_W'(CNT_IN_PKTS_OK);
        RX_V_INVALID: count_index[0] = sa_row + CNT_ROW_W'(CNT_IN_PKTS_INVALID);
        RX_V_NOT_VALID: count_index[0] = sa_row + CNT_ROW_W'(CNT_IN_PKTS_NOT_VALID);
        RX_V_NOT_USING_SA: count_index[0] = sa_row + CNT_ROW_W'(CNT_IN_PKTS_NOT_USING_SA);
        RX_V_UNUSED_SA: count_index[0] = sa_row + CNT_ROW_W'(CNT_IN_PKTS_UNUSED_SA);
        default: count_valid[0] = 1'b0;
      endcase
      count_valid[1] = rec.verdict == RX_V_OK || rec.verdict == RX_V_DELAYED;
    end
  end

  // Length of each frame the MAC passes on, FCS removed
  logic [FRAME_LEN_W-1:0] stream_bytes;
  logic [FRAME_LEN_W-1:0] stream_total;
  logic                   stream_end;
  logic                   stream_clean;
  logic                   stream_length;

  assign stream_total  = (rx_stream.first ? '0 : stream_bytes) + FRAME_LEN_W'(rx_stream.nbytes);
  assign stream_end    = rx_stream.valid && rx_stream.last;
  assign stream_clean  = !rx_stream.fcs_error && !rx_stream.len_error && !rx_stream.code_error;
  assign stream_length = rx_stream.len_error && !rx_stream.code_error;

  always_ff @(posedge clk) begin
    if (rx_stream.valid) begin
      stream_bytes <= stream_total;
    end
  end

  // MAC and overrun events, one cycle after the frame end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < EVENTS; i++) begin
        event_amount[i] <= '0;
      end
    end else begin
      for (int i = 0; i < EVENTS; i++) begin
        event_amount[i] <= '0;
      end
      event_amount[CNT_IN_PKTS_OVERRUN-EVENT_BASE] <= DELTA_W'(overrun);
      if (stream_end) begin
        event_amount[CNT_RX_FRAMES_OK-EVENT_BASE] <= DELTA_W'(stream_clean);
        event_amount[CNT_RX_OCTETS_OK-EVENT_BASE] <=
            stream_clean ? DELTA_W'(stream_total) + DELTA_W'(FCS_BYTES) : '0;
        event_amount[CNT_RX_FCS_ERRORS-EVENT_BASE] <=
            DELTA_W'(rx_stream.fcs_error && !rx_stream.len_error && !rx_stream.code_error);
        event_amount[CNT_RX_LENGTH_ERRORS-EVENT_BASE] <= DELTA_W'(stream_length);
        event_amount[CNT_RX_UNDERSIZE-EVENT_BASE] <=
            DELTA_W'(stream_length && stream_total < UNDERSIZE_BYTES);
        event_amount[CNT_RX_OVERSIZE-EVENT_BASE] <=
            DELTA_W'(stream_length && stream_total >= UNDERSIZE_BYTES);
        event_amount[CNT_RX_CODE_ERRORS-EVENT_BASE] <= DELTA_W'(rx_stream.code_error);
      end
    end
  end

  // Only the receive rows of the counter index reach this memory
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CNT_INDEX_W-1:0] read_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_index = counters.cnt_rd_addr;

  // A record comes at most every three cycles and needs two slots, so the queue stays
  // below two entries and reads and events get the spare slots
  ul_cnt_bank #(
      .DEPTH      (CNT_RX_ROWS),
      .LANES      (UPDATE_LANES),
      .AMOUNT_W   (FRAME_LEN_W),
      .EVENTS     (EVENTS),
      .EVENT_BASE (EVENT_BASE),
      .DELTA_W    (DELTA_W),
      .QUEUE_DEPTH(4)
  ) u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep       (counters.sweep_busy),
      .upd_valid   (count_valid),
      .upd_index   (count_index),
      .upd_amount  (count_amount),
      .event_amount(event_amount),
      .rd_req      (counters.cnt_rd_en),
      .rd_index    (read_index[CNT_ROW_W-1:0]),
      .rd_valid    (counters.cnt_rd_valid),
      .rd_data     (counters.cnt_rd_data)
  );

endmodule
