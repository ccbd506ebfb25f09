// Keystream requests for the receive direction

module ul_secy_rx_crypto
  import ul_pkg::*;
  import ul_secy_rx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Frame table
    input rx_sc_t                    rx_sc        [RX_SCS],
    input logic   [      FRAMES-1:0] parsed,
    input logic   [      FRAMES-1:0] done,
    input parse_t                    parse_info   [FRAMES],
    input tail_t                     tail_info    [FRAMES],
    input logic                      arrive_active,
    input logic   [       SEQ_W-1:0] arrive_seq,
    input logic   [WORD_INDEX_W-1:0] arrive_words,
    input logic   [       SEQ_W-1:0] head_seq,
    input logic   [       SEQ_W-1:0] tail_seq,
    input logic                      table_empty,

    // First and last GHASH blocks taken so far
    input logic [CRYPTO_COUNT_W-1:0] lasts_taken,
    input logic [CRYPTO_COUNT_W-1:0] firsts_taken,

    // Engine port
    ul_ks_if.client ks,

    // Keystream blocks in order, popped by the decrypt stage
    output logic                      ks_block_valid,
    output logic [             127:0] ks_block,
    input  logic                      ks_block_pop,
    output logic [CRYPTO_COUNT_W-1:0] j0_returned,
    output logic [CRYPTO_COUNT_W-1:0] loaded
);

  localparam int unsigned KS_DEPTH = 16;
  localparam int unsigned KS_LEVEL_W = $clog2(KS_DEPTH + 1);
  localparam int unsigned BLOCK_INDEX_W = 8;
  localparam int unsigned LEAD_W = 3;

  // Frames still to be started, and the frame whose blocks are requested
  logic [        SEQ_W-1:0] start_seq;
  logic [        SEQ_W-1:0] request_seq;
  logic [              1:0] started_ahead;
  logic [       LEAD_W-1:0] start_age;
  logic [BLOCK_INDEX_W-1:0] block_index;

  logic                     start_pending;
  logic                     start_here;
  logic                     request_pending;

  // A frame table slot is live between head and tail
  function automatic logic live(logic [SEQ_W-1:0] seq, logic [SEQ_W-1:0] head,
                                logic [SEQ_W-1:0] tail, logic empty);
    logic [SEQ_W-1:0] distance;
    logic [SEQ_W-1:0] span;
    distance = seq - head;
    span = tail - head;
    return !empty && distance <= span;
  endfunction

  assign start_pending = live(start_seq, head_seq, tail_seq, table_empty) && parsed[start_seq];
  assign request_pending = live(
      request_seq, head_seq, tail_seq, table_empty
  ) && parsed[request_seq];

  // Start at most one frame ahead of the one being requested. Spacing the starts by the lead
  // means any started frame other than the newest is already loaded. The frame two back on
  // the same context must have moved its H into the GHASH unit.
  assign start_here = start_pending && parse_info[start_seq].crypto && started_ahead < 2'd2 &&
                      start_age >= LEAD_W'(KS_START_LEAD) &&
                      (parse_info[start_seq].crypto_index - firsts_taken < CRYPTO_COUNT_W'(2));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ks.start <= 1'b0;
    end else begin
      ks.start <= start_here;
    end
  end

  always_ff @(posedge clk) begin
    if (start_here) begin
      ks.start_ctx <= TX_CTX_W'(parse_info[start_seq].ctx);
      ks.start_slot <= KEY_SLOT_W'(RX_SLOT_BASE) +
                       KEY_SLOT_W'({parse_info[start_seq].sc, parse_info[start_seq].an});
      ks.start_suite <= parse_info[start_seq].suite;
      ks.start_sci <= rx_sc[parse_info[start_seq].sc].sci;
      ks.start_pn <= parse_info[start_seq].full_pn;
    end
  end

  // Data blocks needed so far: all of them once the length is known
  logic   [FRAME_LEN_W:0] cipher_end;
  logic   [FRAME_LEN_W:0] known_bytes;
  logic                   need_block;
  logic                   frame_known;
  logic   [FRAME_LEN_W:0] block_end;
  // Only some fields of the frame steer the requests
  /* verilator lint_off UNUSEDSIGNAL */
  parse_t                 current;
  /* verilator lint_on UNUSEDSIGNAL */

  assign current = parse_info[request_seq];
  assign frame_known = done[request_seq];
  assign known_bytes = frame_known ? (FRAME_LEN_W + 1)'(tail_info[request_seq].length) :
                       (arrive_active && arrive_seq == request_seq) ?
                       (FRAME_LEN_W + 1)'({arrive_words, 3'b000}) : '0;
  // Block i is needed once ciphertext exists past its start, that is before the ICV
  assign block_end = (FRAME_LEN_W + 1)'(current.aad_bytes) + (FRAME_LEN_W + 1)'({block_index, 4'b0000});
  assign cipher_end = known_bytes - (FRAME_LEN_W + 1)'(ICV_BYTES);
  assign need_block = current.tci_e && known_bytes > (FRAME_LEN_W + 1)'(ICV_BYTES) &&
                      cipher_end > block_end;

  // Keystream FIFO space, counting blocks still in the engine
  logic [KS_LEVEL_W:0] in_flight;
  logic                room;
  logic                want_data;
  logic                want_j0;
  logic                take;
  logic                data_taken;
  logic                returned;
  logic                loaded_newest;

  // The newest context is ready KS_START_LEAD cycles after ks.start, which rises while start_age
  // reads 0, and the engine reads it in the cycle after it takes a request. A request may
  // therefore go once start_age reads KS_START_LEAD - 1.
  assign loaded_newest = start_age >= LEAD_W'(KS_START_LEAD - 1);

  assign room = in_flight < (KS_LEVEL_W + 1)'(KS_DEPTH);
  assign want_data = request_pending && current.crypto && need_block && room &&
                     (started_ahead != 2'd0) && (loaded_newest || started_ahead == 2'd2);
  // E(J0) of the frame two back must be used before this J0 replaces it. Its tag is formed
  // GH_TAG_LATENCY cycles after its last block, well before this J0 leaves the AES pipeline.
  assign want_j0 = request_pending && current.crypto && frame_known && !need_block &&
                   (started_ahead != 2'd0) &&
                   (loaded_newest || started_ahead == 2'd2) &&
                   (current.crypto_index - lasts_taken < CRYPTO_COUNT_W'(2));

  always_comb begin
    ks.blk_valid = want_data || want_j0;
    ks.blk_ctx = TX_CTX_W'(current.ctx);
    ks.blk_counter = want_data ? 32'(block_index) + 32'd2 : 32'd1;
  end

  assign take = ks.blk_valid && ks.blk_ready;
  assign data_taken = take && want_data;
  assign returned = ks.ks_valid && !ks.ks_j0;

  // The engine takes E(J0) straight from the AES output when it emerges in the tag cycle, so a
  // last GHASH block may go this many cycles after its J0 request
  localparam int unsigned J0_RIPE = KS_LATENCY - (GH_TAG_LATENCY - 1);

  logic [J0_RIPE-1:0] j0_delay;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      j0_delay <= '0;
    end else begin
      j0_delay <= {j0_delay[J0_RIPE-2:0], take && want_j0};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      start_seq <= '0;
      request_seq <= '0;
      started_ahead <= '0;
      start_age <= '1;
      block_index <= '0;
      in_flight <= '0;
      j0_returned <= '0;
    end else begin
      if (start_here) begin
        start_age <= '0;
      end else if (start_age != '1) begin
        start_age <= start_age + LEAD_W'(1);
      end

      // Skip frames the engine does not see
      if (start_here || (start_pending && !parse_info[start_seq].crypto)) begin
        start_seq <= start_seq + SEQ_W'(1);
      end

      if (data_taken) begin
        block_index <= block_index + BLOCK_INDEX_W'(1);
      end
      if (take && want_j0) begin
        block_index <= '0;
        request_seq <= request_seq + SEQ_W'(1);
      end else if (request_pending && !current.crypto) begin
        request_seq <= request_seq + SEQ_W'(1);
      end

      case ({
        start_here, take && want_j0
      })
        2'b10:   started_ahead <= started_ahead + 2'd1;
        2'b01:   started_ahead <= started_ahead - 2'd1;
        default: started_ahead <= started_ahead;
      endcase

      case ({
        data_taken, ks_block_pop
      })
        2'b10:   in_flight <= in_flight + 1'b1;
        2'b01:   in_flight <= in_flight - 1'b1;
        default: in_flight <= in_flight;
      endcase

      if (j0_delay[J0_RIPE-1]) begin
        j0_returned <= j0_returned + CRYPTO_COUNT_W'(1);
      end
    end
  end

  // Count contexts whose key and H have landed, KS_START_LEAD cycles after the start
  logic [KS_START_LEAD-1:0] start_delay;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      start_delay <= '0;
      loaded <= '0;
    end else begin
      start_delay <= {start_delay[KS_START_LEAD-2:0], ks.start};
      if (start_delay[KS_START_LEAD-1]) begin
        loaded <= loaded + CRYPTO_COUNT_W'(1);
      end
    end
  end

  // Keystream FIFO
  // The in-flight count reserves space for every block, so the FIFO is never full here
  /* verilator lint_off UNUSEDSIGNAL */
  logic ks_in_ready;
  logic [KS_LEVEL_W-1:0] ks_level_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  ul_fifo #(
      .WIDTH(128),
      .DEPTH(KS_DEPTH)
  ) u_ks_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (returned),
      .in_ready (ks_in_ready),
      .in_data  (ks.ks_data),
      .out_valid(ks_block_valid),
      .out_ready(ks_block_pop),
      .out_data (ks_block),
      .level    (ks_level_unused)
  );

endmodule
