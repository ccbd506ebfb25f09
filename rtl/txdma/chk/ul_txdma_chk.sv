// TX DMA assertions

module ul_txdma_chk
  import ul_pkg::*;
  import ul_txdma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tx_clear,
    input logic tx_stop,
    input logic txdma_idle,

    // AXI
    input logic                  ar_valid,
    input logic [  DMA_ID_W-1:0] ar_id,
    input logic [AXI_ADDR_W-1:0] ar_addr,
    input logic [ AXI_LEN_W-1:0] ar_len,
    input logic                  ar_ready,
    input logic                  r_valid,
    input logic [  DMA_ID_W-1:0] r_id,
    input logic                  r_last,
    input logic                  r_ready,
    input logic                  aw_valid,
    input logic [  DMA_ID_W-1:0] aw_id,
    input logic [AXI_ADDR_W-1:0] aw_addr,
    input logic [ AXI_LEN_W-1:0] aw_len,
    input logic                  aw_ready,
    input logic                  w_valid,
    input logic [AXI_DATA_W-1:0] w_data,
    input logic                  w_last,
    input logic                  w_ready,
    input logic                  b_valid,
    input logic [  DMA_ID_W-1:0] b_id,
    input logic                  b_ready,

    // Page store
    input logic                         rsv_valid,
    input logic      [     CLASS_W-1:0] rsv_class,
    input logic      [PAGE_COUNT_W-1:0] rsv_pages,
    input logic                         rsv_ready,
    input logic                         wr_valid,
    input logic      [     CLASS_W-1:0] wr_class,
    input logic      [      LINE_W-1:0] wr_data,
    input logic                         wr_ready,
    input logic                         fr_valid,
    input logic      [     CLASS_W-1:0] fr_class,
    input tx_frame_t                    fr,
    input logic      [PAGE_COUNT_W-1:0] fr_rsv_pages,
    input logic                         fr_ready,

    // Staging
    input logic                    stage_wr_en,
    input logic [STAGE_ADDR_W-1:0] stage_wr_addr,
    input logic                    stage_rd_en,
    input logic [STAGE_ADDR_W-1:0] stage_rd_addr,

    // FIFOs fed by credit
    input logic inline_push,
    input logic inline_in_ready,
    input logic cmd_push,
    input logic cmd_in_ready,
    input logic free_push,
    input logic free_in_ready,
    input logic chunk_push,
    input logic chunk_in_ready,

    // Drain of a gathered frame
    input logic                    drain_gather,
    input logic                    order_valid,
    input logic [BEAT_COUNT_W-1:0] order_beats,
    input logic [BEAT_COUNT_W-1:0] order_received,

    // RAM-backed FIFOs
    input logic [$clog2(INLINE_FIFO_DEPTH+1)-1:0] inline_level,
    input logic [                            1:0] inline_hold,
    input logic [  $clog2(INFO_FIFO_DEPTH+1)-1:0] info_level,
    input logic [                            1:0] info_hold,
    input logic [  $clog2(FREE_FIFO_DEPTH+1)-1:0] free_level,
    input logic [                            1:0] free_hold,

    // Prefetch IDs
    input logic [            4:0] gather_ids,
    input logic [TX_READ_IDS-1:0] prefetch_ids,

    // Blocks of each ring, queued and returned
    input logic [RING_QUEUE_W:0] queue_count [NUM_CLASSES],
    input logic [RING_QUEUE_W:0] filled_count[NUM_CLASSES],

    // Parser state, inline beats left and the next entry of its ring
    input logic [1:0] parse_state,
    input logic [3:0] parse_beats,
    input logic       parse_ready,

    // Completion writer status for the ring registers
    input logic cpl_take,
    input logic cpl_unwritten,
    input logic txc_busy
);

  localparam int unsigned READ_IDS = 16;
  localparam int unsigned WRITE_IDS = 32;
  localparam int unsigned RSV_COUNT_W = 8;
  localparam int unsigned PAGE_SHIFT = $clog2(TXBUF_PAGE_BYTES);

  logic [   READ_IDS-1:0] read_busy;
  logic [  WRITE_IDS-1:0] write_busy;
  logic [STAGE_DEPTH-1:0] stage_full;
  logic [RSV_COUNT_W-1:0] rsv_open;
  logic                   rsv_take;
  logic                   frame_close;

  // Cover the clear cycle and the one after it, because an attempt started in the clear cycle is
  // checked against state that the clear has already emptied
  logic                   clear_seen;
  logic                   cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_seen <= 1'b0;
    end else begin
      clear_seen <= tx_clear;
    end
  end

  assign cleared = tx_clear || clear_seen;

  // Track outstanding IDs, staging slots and reservations
  assign rsv_take = rsv_valid && rsv_ready;
  assign frame_close = fr_valid && fr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || tx_clear) begin
      read_busy  <= '0;
      write_busy <= '0;
      stage_full <= '0;
      rsv_open   <= '0;
    end else begin
      if (r_valid && r_ready && r_last) begin
        read_busy[r_id[3:0]] <= 1'b0;
      end
      if (ar_valid && ar_ready) begin
        read_busy[ar_id[3:0]] <= 1'b1;
      end
      if (b_valid && b_ready) begin
        write_busy[b_id] <= 1'b0;
      end
      if (aw_valid && aw_ready) begin
        write_busy[aw_id] <= 1'b1;
      end
      if (stage_rd_en) begin
        stage_full[stage_rd_addr] <= 1'b0;
      end
      if (stage_wr_en) begin
        stage_full[stage_wr_addr] <= 1'b1;
      end
      if (rsv_take && !frame_close) begin
        rsv_open <= rsv_open + 1'b1;
      end else if (!rsv_take && frame_close) begin
        rsv_open <= rsv_open - 1'b1;
      end
    end
  end

  // Completion ring registers are held while a record is taken or unwritten
  cpl_busy_take :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) cpl_take |-> txc_busy);
  cpl_busy_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) cpl_unwritten |-> txc_busy);

  // Handshake stability
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    ar_valid && !ar_ready |=> ar_valid && $stable(
      {ar_id, ar_addr, ar_len}
  ));
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    aw_valid && !aw_ready |=> aw_valid && $stable(
      {aw_id, aw_addr, aw_len}
  ));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    w_valid && !w_ready |=> w_valid && $stable(
      {w_data, w_last}
  ));
  wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    wr_valid && !wr_ready |=> wr_valid && $stable(
      {wr_class, wr_data}
  ));
  fr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    fr_valid && !fr_ready |=> fr_valid && $stable(
      {fr_class, fr}
  ));

  // Responses are taken from the second cycle after reset
  r_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> r_ready);
  b_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> b_ready);

  // Readies low from the first edge of the hard reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !r_ready && !b_ready)
  else $error("txdma: R or B ready during the hard reset");

  // Bursts stay inside 4 KB and 16 beats
  ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid |-> (ar_len < AXI_LEN_W'(AXI_MAX_BEATS))
                 && ({1'b0, ar_addr[11:0]} + 13'({ar_len[3:0] + 5'd1, 4'b0000}) <= 13'd4096));
  aw_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_valid |-> (aw_len < AXI_LEN_W'(AXI_MAX_BEATS))
                 && ({1'b0, aw_addr[11:0]} + 13'({aw_len[3:0] + 5'd1, 4'b0000}) <= 13'd4096));
  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> (ar_addr[3:0] == '0));

  // ID ranges and reuse
  ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> (ar_id < DMA_ID_W'(READ_IDS)));
  aw_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> (aw_id >= DMA_ID_W'(READ_IDS)));
  r_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> (r_id < DMA_ID_W'(READ_IDS)));
  ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    ar_valid && ar_ready |-> !read_busy[ar_id[3:0]]);
  aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    aw_valid && aw_ready |-> !write_busy[aw_id]);
  r_id_known :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) r_valid |-> read_busy[r_id[3:0]]);
  b_id_known :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) b_valid |-> write_busy[b_id]);

  // Nothing new while stopped
  ar_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) ar_valid && (!$past(
      ar_valid
  ) || $past(
      ar_ready
  )) |-> !$past(
      tx_stop
  ));
  aw_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) aw_valid && (!$past(
      aw_valid
  ) || $past(
      aw_ready
  )) |-> !$past(
      tx_stop
  ));
  idle_means_drained :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) tx_stop && $past(
      tx_stop
  ) &&
      txdma_idle |-> (read_busy == '0) && (write_busy == '0) && !ar_valid && !aw_valid && !w_valid);

  // Staging slots are written once and drained once
  stage_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    stage_wr_en |-> !stage_full[stage_wr_addr]);
  stage_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    stage_rd_en |-> stage_full[stage_rd_addr]);

  // Lines and records only under an admission
  line_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) wr_valid |-> (rsv_open != '0));
  record_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) fr_valid |-> (rsv_open != '0));
  rsv_pages_range :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    rsv_valid |-> (rsv_pages <= PAGE_COUNT_W'(FRAME_PAGES_MAX)));
  fr_pages_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    fr_valid && (fr.status == TX_ST_OK) |-> (fr_rsv_pages == PAGE_COUNT_W'(
      (fr.frame_len + FRAME_LEN_W'(TXBUF_PAGE_BYTES - 1)) >> PAGE_SHIFT)));
  error_record_empty :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    fr_valid |-> (fr.status == TX_ST_OK) || (fr.frame_len == '0));

  // Credit keeps these FIFOs from overflowing
  inline_room :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) inline_push |-> inline_in_ready);
  cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) cmd_push |-> cmd_in_ready);
  free_room :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) free_push |-> free_in_ready);
  chunk_room :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) chunk_push |-> chunk_in_ready);

  // Descriptor reads of gathered rings stay within their share of the read IDs
  localparam int unsigned GATHER_IDS_LIMIT = 8;

  gather_ids_bound :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    (gather_ids <= 5'(GATHER_IDS_LIMIT)) && (32'(gather_ids) <= $countones(
      prefetch_ids
  )));

  // Reads are paced to one R beat a cycle after a burst allowance. The bucket here is charged
  // at the AR handshake, so it can trail the issue logic by one read waiting at AR.
  localparam int unsigned PACE_CHECK_W = PACE_W + 1;
  localparam logic signed [PACE_CHECK_W-1:0] PACE_TOP = PACE_BURST;
  localparam logic signed [PACE_CHECK_W-1:0] PACE_FLOOR = -2 * $signed(AXI_MAX_BEATS);
  logic signed [PACE_CHECK_W-1:0] pace_level;

  always_ff @(posedge clk) begin
    if (!rst_n || cleared) begin
      pace_level <= PACE_TOP;
    end else begin
      logic signed [PACE_CHECK_W-1:0] earned;
      logic signed [PACE_CHECK_W-1:0] spent;
      earned = (pace_level >= PACE_TOP) ? PACE_TOP : pace_level + 2'sd1;
      spent  = (ar_valid && ar_ready) ? $signed({1'b0, ar_len}) + 2'sd1 : '0;
      pace_level <= earned - spent;
    end
  end

  read_pace :
  assert property (@(posedge clk) disable iff (!rst_n || cleared) pace_level >= PACE_FLOOR)
  else $error("txdma: reads issued %0d beats ahead of the R channel", -pace_level);

  // A ring never holds more returned blocks than queued ones
  for (genvar r = 0; r < NUM_CLASSES; r++) begin : g_ring
    filled_bound :
    assert property (@(posedge clk) disable iff (!rst_n || cleared)
      filled_count[r] <= queue_count[r])
    else
      $error(
          "txdma: ring %0d holds %0d returned blocks of %0d queued",
          r,
          filled_count[r],
          queue_count[r]
      );
  end

  // A frame is offered only with all its entries returned, so the parser never waits inside it
  localparam logic [1:0] PARSE_DECIDE = 2'd2;
  localparam logic [1:0] PARSE_DATA = 2'd3;

  parse_entries_in :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    ((parse_state == PARSE_DATA) || ((parse_state == PARSE_DECIDE) && (parse_beats != '0)))
      |-> parse_ready)
  else $error("txdma: parser inside a frame whose next entry has not returned");

  // A gathered frame starts only with all its reads returned, so it never waits for data
  gather_data_in :
  assert property (@(posedge clk) disable iff (!rst_n || cleared)
    drain_gather |-> order_valid && (order_received == order_beats));

  // RAM-backed FIFOs stay within their depth and their two output registers
  inline_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (inline_level <= INLINE_FIFO_DEPTH) && (inline_hold <= 2'd2));
  info_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (info_level <= INFO_FIFO_DEPTH) && (info_hold <= 2'd2));
  free_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_level <= FREE_FIFO_DEPTH) && (free_hold <= 2'd2));

endmodule
