// Transmit SecY

module ul_secy_tx
  import ul_pkg::*;
  import ul_secy_tx_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          ul_cfg_if.secy_tx     cfg,
          ul_rel_if.secy        release_bus,
          ul_txrd_if.secy       tx_read,
          ul_ks_if.client       ks,
          ul_gh_if.client       gh,
          ul_txs_if.secy        tx_stream,
          ul_txpace_if.user     pace,
          ul_cfg_if.tx_counters counters,
          ul_txcpl_if.monitor   tx_cpl
);

  // Stage offsets in cycles after the release. The first request is for
  // word 2 and is registered once, so the engine sees it KS_START_LEAD
  // cycles after the start at the earliest.
  localparam int unsigned REQ_OFFSET = (KS_START_LEAD > 4) ? KS_START_LEAD - 3 : 1;
  localparam int unsigned XOR_OFFSET = REQ_OFFSET + 2 + KS_LATENCY;
  localparam int unsigned OUT_OFFSET = TX_LATENCY - 2;
  localparam int unsigned ICV_LAG = GH_TAG_LATENCY + 2;
  localparam int unsigned OUT_DELAY = OUT_OFFSET - XOR_OFFSET - 1;
  localparam int unsigned FRONT_LEAD_25G = 4;
  localparam int unsigned FRONT_LEAD_10G = 10;
  localparam int unsigned SA_W = TX_SC_W + AN_W;
  localparam int unsigned IN_FLIGHT_W = 3;
  localparam logic [15:0] ETHERTYPE = 16'(MACSEC_ETHERTYPE);

  if (OUT_OFFSET < XOR_OFFSET + ICV_LAG) begin : g_latency_check
    $error("TX_LATENCY is too small for the keystream and tag latencies");
  end

  typedef struct packed {
    logic                  valid;
    logic [FRAME_ID_W-1:0] id;
  } marker_t;

  // The class is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  tx_token_t                      token;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           release_valid;
  logic         [       SA_W-1:0] sa;
  logic         [           63:0] alloc_pn;
  logic                           pn_alloc;

  frame_info_t                    frames          [   FRAME_IDS];
  frame_info_t                    new_info;
  logic         [ FRAME_ID_W-1:0] next_id;
  logic                           next_ctx;
  marker_t                        release_marker;
  marker_t                        markers         [1:OUT_OFFSET];

  logic                           front_begin;
  logic         [ FRAME_ID_W-1:0] front_id;
  logic                           window_advance;
  logic                           request_begin;
  logic                           request_advance;
  logic                           stream_start;
  logic         [ FRAME_ID_W-1:0] stream_start_id;
  logic         [    PHASE_W-1:0] pins_phase_2;
  logic         [    PHASE_W-1:0] pins_phase_3;

  stream_word_t                   front_word;
  stream_word_t                   cipher_word;
  gh_block_t                      gh_block;
  logic                           last_out;
  logic         [IN_FLIGHT_W-1:0] in_flight;

  // Checker visibility
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           pins_slot;
  logic                           stream_valid;
  logic                           stream_first;
  logic                           pn_valid_out;
  logic                           read_valid;
  logic                           read_first;
  logic                           line_valid;
  logic                           line_first;
  logic         [            2:0] line_level;
  logic                           line_overflow;
  logic                           line_underflow;
  logic                           request_overrun;
  logic                           ks_overflow;
  logic                           ks_late;
  logic                           gh_overflow;
  logic                           former_clash;
  logic                           tag_missing;
  /* verilator lint_on UNUSEDSIGNAL */

  assign token         = release_bus.token;
  assign release_valid = release_bus.valid;
  assign sa            = {token.sc, token.an};
  assign pn_alloc      = release_valid && token.macsec;

  assign pins_slot     = slot_ahead(cfg.rate_10g, pace.phase, TX_LATENCY);
  assign stream_valid  = tx_stream.valid;
  assign stream_first  = tx_stream.first;
  assign pn_valid_out  = release_bus.pn_valid;
  assign read_valid    = tx_read.valid;
  assign read_first    = tx_read.first;

  // Packet numbers
  ul_secy_tx_pn u_pn (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc          (pn_alloc),
      .alloc_sa       (sa),
      .alloc_xpn      (suite_is_xpn(token.suite)),
      .alloc_pn       (alloc_pn),
      .init           (cfg.tx_pn_init),
      .init_slot      (cfg.pn_init_slot),
      .init_value     (cfg.pn_init_value),
      .read_slot      (cfg.pn_rd_slot),
      .read_pn        (cfg.tx_pn_rd_data),
      .exhausted      (cfg.tx_sa_exhausted),
      .exhausted_event(cfg.ev_pn_exhausted)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_bus.pn_valid <= 1'b0;
      release_bus.pn       <= '0;
    end else begin
      release_bus.pn_valid <= pn_alloc;
      release_bus.pn       <= pn_alloc ? alloc_pn : '0;
    end
  end

  // No frame is suspended until preemption is built on the transmit path
  assign cfg.tx_suspended      = 1'b0;
  assign cfg.tx_suspended_slot = '0;

  // Frame start to the engine in the release cycle
  assign ks.start              = pn_alloc;
  assign ks.start_ctx          = TX_CTX_W'(next_ctx);
  assign ks.start_slot         = KEY_SLOT_W'(sa);
  assign ks.start_suite        = token.suite;
  assign ks.start_sci          = token.sci;
  assign ks.start_pn           = alloc_pn;

  // Describe the released frame
  always_comb begin
    logic [FRAME_LEN_W-1:0] user_len;
    logic [FRAME_LEN_W-1:0] offset_len;
    logic [FRAME_LEN_W-1:0] clear_len;
    logic [FRAME_LEN_W-1:0] tag_len;
    logic [FRAME_LEN_W-1:0] cipher_len;
    logic [            7:0] tci;
    logic [            7:0] short_len;

    user_len = token.frame_len - FRAME_LEN_W'(12);
    unique case (token.offset)
      OFFSET_30: offset_len = FRAME_LEN_W'(30);
      OFFSET_50: offset_len = FRAME_LEN_W'(50);
      default:   offset_len = '0;
    endcase
    if (!token.confidentiality || (offset_len > user_len)) begin
      clear_len = user_len;
    end else begin
      clear_len = offset_len;
    end
    tag_len    = token.include_sci ? FRAME_LEN_W'(SECTAG_BYTES + SCI_BYTES) :
                                     FRAME_LEN_W'(SECTAG_BYTES);
    cipher_len = user_len - clear_len;
    tci = {
      1'b0,
      token.end_station,
      token.include_sci,
      token.scb,
      token.confidentiality,
      token.confidentiality,
      token.an
    };
    short_len = (user_len < FRAME_LEN_W'(48)) ? 8'(user_len) : 8'd0;

    new_info = '0;
    new_info.macsec = token.macsec;
    new_info.include_sci = token.include_sci;
    new_info.lane4 = token.lane4;
    new_info.ctx = next_ctx;
    new_info.frame_len = token.frame_len;
    if (token.macsec) begin
      new_info.aad_len       = FRAME_LEN_W'(12) + tag_len + clear_len;
      new_info.end_pos       = token.frame_len + tag_len;
      new_info.out_len       = token.frame_len + tag_len + FRAME_LEN_W'(ICV_BYTES);
      new_info.aad_blocks    = BLOCK_COUNT_W'((new_info.aad_len + FRAME_LEN_W'(15)) >> 4);
      new_info.cipher_blocks = BLOCK_COUNT_W'((cipher_len + FRAME_LEN_W'(15)) >> 4);
    end else begin
      new_info.aad_len = token.frame_len;
      new_info.end_pos = token.frame_len;
      new_info.out_len = token.frame_len;
    end
    new_info.last_word = WORD_INDEX_W'((new_info.out_len - 1'b1) >> 3);
    new_info.sectag = {
      token.sci[7:0],
      token.sci[15:8],
      token.sci[23:16],
      token.sci[31:24],
      token.sci[39:32],
      token.sci[47:40],
      token.sci[55:48],
      token.sci[63:56],
      alloc_pn[7:0],
      alloc_pn[15:8],
      alloc_pn[23:16],
      alloc_pn[31:24],
      short_len,
      tci,
      ETHERTYPE[7:0],
      ETHERTYPE[15:8]
    };
  end

  // Frame table, identifiers and engine contexts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_id  <= '0;
      next_ctx <= 1'b0;
      for (int i = 0; i < FRAME_IDS; i++) begin
        frames[i] <= '0;
      end
    end else if (release_valid) begin
      frames[next_id] <= new_info;
      next_id         <= next_id + 1'b1;
      if (token.macsec) begin
        next_ctx <= !next_ctx;
      end
    end
  end

  // Release marker, entry k is the release k cycles ago
  assign release_marker.valid = release_valid;
  assign release_marker.id    = next_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= OUT_OFFSET; k++) begin
        markers[k] <= '0;
      end
    end else begin
      markers[1] <= release_marker;
      for (int k = 2; k <= OUT_OFFSET; k++) begin
        markers[k] <= markers[k-1];
      end
    end
  end

  // Stage starts and word slots
  assign request_begin   = markers[REQ_OFFSET].valid;
  assign request_advance = slot_ahead(cfg.rate_10g, pace.phase, TX_LATENCY - REQ_OFFSET);
  assign window_advance  = slot_ahead(cfg.rate_10g, pace.phase, TX_LATENCY - XOR_OFFSET);

  always_comb begin
    if (cfg.rate_10g) begin
      front_begin = markers[XOR_OFFSET-FRONT_LEAD_10G].valid;
      front_id    = markers[XOR_OFFSET-FRONT_LEAD_10G].id;
    end else begin
      front_begin = markers[XOR_OFFSET-FRONT_LEAD_25G].valid;
      front_id    = markers[XOR_OFFSET-FRONT_LEAD_25G].id;
    end
  end

  // The preamble slot is the word slot before the SFD word at the pins
  always_comb begin
    logic [PHASE_W:0] sum2;
    logic [PHASE_W:0] sum3;
    sum2 = {1'b0, pace.phase} + (PHASE_W + 1)'((TX_LATENCY - OUT_OFFSET + 2) % PHASE10_MOD);
    sum3 = {1'b0, pace.phase} + (PHASE_W + 1)'((TX_LATENCY - OUT_OFFSET + 3) % PHASE10_MOD);
    if (sum2 >= (PHASE_W + 1)'(PHASE10_MOD)) begin
      sum2 = sum2 - (PHASE_W + 1)'(PHASE10_MOD);
    end
    if (sum3 >= (PHASE_W + 1)'(PHASE10_MOD)) begin
      sum3 = sum3 - (PHASE_W + 1)'(PHASE10_MOD);
    end
    pins_phase_2 = PHASE_W'(sum2);
    pins_phase_3 = PHASE_W'(sum3);
    if (!cfg.rate_10g) begin
      stream_start    = markers[OUT_OFFSET-1].valid;
      stream_start_id = markers[OUT_OFFSET-1].id;
    end else if (markers[OUT_OFFSET-2].valid && (pins_phase_2 == PHASE_W'(2))) begin
      stream_start    = 1'b1;
      stream_start_id = markers[OUT_OFFSET-2].id;
    end else begin
      stream_start    = markers[OUT_OFFSET-3].valid && (pins_phase_3 == '0);
      stream_start_id = markers[OUT_OFFSET-3].id;
    end
  end

  // Keystream requests
  ul_secy_tx_ksreq u_ksreq (
      .clk        (clk),
      .rst_n      (rst_n),
      .frames     (frames),
      .begin_frame(request_begin),
      .begin_id   (markers[REQ_OFFSET].id),
      .advance    (request_advance),
      .blk_valid  (ks.blk_valid),
      .blk_ctx    (ks.blk_ctx),
      .blk_counter(ks.blk_counter),
      .blk_ready  (ks.blk_ready),
      .overrun    (request_overrun)
  );

  // Lines and SecTAG insertion
  ul_secy_tx_front u_front (
      .clk           (clk),
      .rst_n         (rst_n),
      .tx_read       (tx_read),
      .frames        (frames),
      .begin_frame   (front_begin),
      .begin_id      (front_id),
      .advance       (window_advance),
      .word_out      (front_word),
      .line_valid    (line_valid),
      .line_first    (line_first),
      .line_level    (line_level),
      .line_overflow (line_overflow),
      .line_underflow(line_underflow)
  );

  // Encryption and GHASH blocks
  ul_secy_tx_cipher u_cipher (
      .clk         (clk),
      .rst_n       (rst_n),
      .frames      (frames),
      .word_in     (front_word),
      .advance     (window_advance),
      .ks_valid    (ks.ks_valid),
      .ks_j0       (ks.ks_j0),
      .ks_data     (ks.ks_data),
      .gh_valid    (gh.valid),
      .gh_block    (gh_block),
      .gh_ready    (gh.ready),
      .word_out    (cipher_word),
      .ks_overflow (ks_overflow),
      .ks_late     (ks_late),
      .gh_overflow (gh_overflow),
      .former_clash(former_clash)
  );

  assign gh.ctx        = TX_CTX_W'(gh_block.ctx);
  assign gh.data       = gh_block.data;
  assign gh.first      = gh_block.first;
  assign gh.last       = gh_block.last;
  assign gh.len_a_bits = gh_block.len_a_bits;
  assign gh.len_c_bits = gh_block.len_c_bits;

  // Frames are sent whole, so no GHASH sum is saved or restored
  assign gh.suspend    = 1'b0;
  assign gh.resume     = 1'b0;

  // Frames between release and the last word out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (release_valid && !last_out) begin
      in_flight <= in_flight + 1'b1;
    end else if (last_out && !release_valid) begin
      in_flight <= in_flight - 1'b1;
    end
  end

  // ICV and output
  ul_secy_tx_out #(
      .DELAY(OUT_DELAY)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .frames     (frames),
      .word_in    (cipher_word),
      .tag_valid  (gh.tag_valid),
      .tag_ctx    (gh.tag_ctx[0]),
      .tag        (gh.tag),
      .start      (stream_start),
      .start_id   (stream_start_id),
      .busy       (in_flight != '0),
      .tx_stream  (tx_stream),
      .last_out   (last_out),
      .tag_missing(tag_missing)
  );

  // Counters
  localparam int unsigned CNT_ROW_W = $clog2(CNT_TX_ROWS);
  localparam int unsigned UPDATE_LANES = 4;
  localparam int unsigned CLASS_EVENTS = NUM_CLASSES * CNT_TX_CLASS_STRIDE;
  localparam int unsigned CLASS_DELTA_W = 8;
  localparam int unsigned STATUS_W = $clog2(CNT_TX_CLASS_STRIDE);

  logic                   counted_valid;
  logic                   counted_macsec;
  logic                   counted_encrypted;
  logic [    TX_SC_W-1:0] counted_sc;
  logic [       AN_W-1:0] counted_an;
  logic [FRAME_LEN_W-1:0] counted_user_len;
  logic [FRAME_LEN_W-1:0] counted_wire_len;
  logic                   completion_valid;
  logic [    CLASS_W-1:0] completion_class;
  logic [   STATUS_W-1:0] completion_status;

  // Register the release and the completion before they are counted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_valid    <= 1'b0;
      completion_valid <= 1'b0;
    end else begin
      counted_valid    <= release_valid;
      completion_valid <= tx_cpl.valid && tx_cpl.ready;
    end
  end

  always_ff @(posedge clk) begin
    counted_macsec    <= token.macsec;
    counted_encrypted <= token.confidentiality;
    counted_sc        <= token.sc;
    counted_an        <= token.an;
    counted_user_len  <= token.frame_len - FRAME_LEN_W'(12);
    counted_wire_len  <= new_info.out_len + FRAME_LEN_W'(FCS_BYTES);
    completion_class  <= tx_cpl.rec.ring[CLASS_W-1:0];
    completion_status <= tx_cpl.rec.status[STATUS_W-1:0];
  end

  // Four updates per frame: frames, octets, SA or untagged packets, SC octets
  logic [UPDATE_LANES-1:0] count_valid;
  logic [   CNT_ROW_W-1:0] count_index  [UPDATE_LANES];
  logic [ FRAME_LEN_W-1:0] count_amount [UPDATE_LANES];
  logic [   CNT_ROW_W-1:0] sc_row;
  logic [   CNT_ROW_W-1:0] sa_row;

  assign sc_row = CNT_ROW_W'(CNT_TX_SC_BASE - CNT_TX_FIRST) + CNT_ROW_W'({counted_sc, 3'b000});
  assign sa_row = CNT_ROW_W'(CNT_TX_SA_BASE - CNT_TX_FIRST) +
                  CNT_ROW_W'({counted_sc, counted_an, 3'b000});

  always_comb begin
    count_valid = {counted_valid && counted_macsec, counted_valid, counted_valid, counted_valid};
    count_index[0] = CNT_ROW_W'(CNT_TX_FRAMES_OK - CNT_TX_FIRST);
    count_amount[0] = FRAME_LEN_W'(1);
    count_index[1] = CNT_ROW_W'(CNT_TX_OCTETS_OK - CNT_TX_FIRST);
    count_amount[1] = counted_wire_len;
    count_amount[2] = FRAME_LEN_W'(1);
    if (!counted_macsec) begin
      count_index[2] = CNT_ROW_W'(CNT_OUT_PKTS_UNTAGGED - CNT_TX_FIRST);
    end else if (counted_encrypted) begin
      count_index[2] = sa_row + CNT_ROW_W'(CNT_OUT_PKTS_ENCRYPTED);
    end else begin
      count_index[2] = sa_row + CNT_ROW_W'(CNT_OUT_PKTS_PROTECTED);
    end
    count_index[3]  = sc_row + CNT_ROW_W'(counted_encrypted ? CNT_OUT_OCTETS_ENCRYPTED :
                                                              CNT_OUT_OCTETS_PROTECTED);
    count_amount[3] = counted_user_len;
  end

  // One event per class and completion status
  logic [CLASS_DELTA_W-1:0] class_events[CLASS_EVENTS];

  always_comb begin
    for (int i = 0; i < CLASS_EVENTS; i++) begin
      class_events[i] = CLASS_DELTA_W'(completion_valid &&
                                       {completion_class, completion_status} == (CLASS_W + STATUS_W)'(i));
    end
  end

  // Only the transmit rows of the counter index reach this memory
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CNT_INDEX_W-1:0] read_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_index = counters.cnt_rd_addr;

  // Releases are a frame apart and need four slots, so the queue stays below two entries.
  // Completions can come every cycle in bursts and wait in 8-bit accumulators.
  ul_cnt_bank #(
      .DEPTH      (CNT_TX_ROWS),
      .LANES      (UPDATE_LANES),
      .AMOUNT_W   (FRAME_LEN_W),
      .EVENTS     (CLASS_EVENTS),
      .EVENT_BASE (CNT_TX_CLASS_BASE - CNT_TX_FIRST),
      .DELTA_W    (CLASS_DELTA_W),
      .QUEUE_DEPTH(4)
  ) u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep       (counters.sweep_busy),
      .upd_valid   (count_valid),
      .upd_index   (count_index),
      .upd_amount  (count_amount),
      .event_amount(class_events),
      .rd_req      (counters.cnt_tx_rd_en),
      .rd_index    (read_index[CNT_ROW_W-1:0]),
      .rd_valid    (counters.cnt_tx_rd_valid),
      .rd_data     (counters.cnt_tx_rd_data)
  );

endmodule
