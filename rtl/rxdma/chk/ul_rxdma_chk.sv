// Receive DMA assertions

module ul_rxdma_chk
  import ul_pkg::*;
  import ul_rxdma_pkg::*;
#(
    parameter int unsigned ORDER_DEPTH = 32,
    parameter int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          clear,
    input logic                          run,
    input logic                          idle,
    // AXI write channels
    input logic       [    DMA_ID_W-1:0] aw_id,
    input logic       [  AXI_ADDR_W-1:0] aw_addr,
    input logic       [   AXI_LEN_W-1:0] aw_len,
    input logic                          aw_valid,
    input logic                          aw_ready,
    input logic       [  AXI_DATA_W-1:0] w_data,
    input logic       [  AXI_STRB_W-1:0] w_strb,
    input logic                          w_last,
    input logic                          w_valid,
    input logic                          w_ready,
    input logic       [    DMA_ID_W-1:0] b_id,
    input logic                          b_valid,
    input logic                          b_ready,
    // AXI read channels
    input logic       [    DMA_ID_W-1:0] ar_id,
    input logic       [  AXI_ADDR_W-1:0] ar_addr,
    input logic       [   AXI_LEN_W-1:0] ar_len,
    input logic                          ar_valid,
    input logic                          ar_ready,
    input logic       [    DMA_ID_W-1:0] r_id,
    input logic                          r_valid,
    input logic                          r_last,
    input logic                          r_ready,
    // Frame buffer
    input logic                          rd_valid,
    input logic       [RXBUF_LINE_W-1:0] rd_line,
    input logic                          rd_ready,
    input logic                          rd_data_valid,
    input logic                          free_valid,
    input logic       [  RXBUF_LINE_W:0] free_line,
    // FIFOs sized never to refuse a push
    input logic       [    RX_RINGS-1:0] prefetch_push,
    input logic       [    RX_RINGS-1:0] prefetch_ready,
    input logic                          line_push,
    input logic                          line_push_ready,
    input logic                          beat_push,
    input logic                          beat_push_ready,
    input logic       [    RX_RINGS-1:0] order_push,
    input logic       [    RX_RINGS-1:0] order_room,
    // Frames and completions
    input logic                          beat_write,
    input logic                          beat_final,
    input logic       [   RX_RING_W-1:0] beat_ring,
    input logic                          cpl_pick_valid,
    input logic       [   RX_RING_W-1:0] cpl_pick,
    input logic       [       SEQ_W-1:0] cpl_head        [RX_RINGS],
    input logic       [       SEQ_W-1:0] pend_tail       [RX_RINGS],
    input logic       [   ORDER_PTR_W:0] order_wr        [RX_RINGS],
    input logic       [   ORDER_PTR_W:0] order_rd        [RX_RINGS],
    input wr_meta_t                      order_meta      [RX_RINGS][ORDER_DEPTH],
    input win_state_e                    data_state      [RX_RINGS][    WC_BUFS],
    input dwin_t                         data_win        [RX_RINGS][    WC_BUFS],
    input retire_t                       rec_retire      [RX_RINGS],
    input logic       [  RING_IDX_W-1:0] cpl_tail        [RX_RINGS],
    input logic       [  RING_IDX_W-1:0] cpl_size        [RX_RINGS],
    input logic       [  RING_IDX_W-1:0] cpl_alloc       [RX_RINGS],
    input logic       [  RING_IDX_W-1:0] cpl_alloc_inc   [RX_RINGS],
    // Ring use reported to the register block
    input logic       [    RX_RINGS-1:0] desc_outstanding,
    input logic       [    RX_RINGS-1:0] desc_valid,
    input logic       [    RX_RINGS-1:0] cur_valid,
    input logic       [    RX_RINGS-1:0] buf_busy,
    input logic       [    RX_RINGS-1:0] cpl_busy
);

  localparam int unsigned IDS = 1 << DMA_ID_W;
  localparam int unsigned BURSTS = 32;
  localparam int unsigned BURST_PTR_W = $clog2(BURSTS);

  logic [IDS-1:0] writes_open;
  logic [IDS-1:0] reads_open;
  logic [AXI_LEN_W-1:0] burst_len[BURSTS];
  logic [BURST_PTR_W-1:0] burst_write_ptr;
  logic [BURST_PTR_W-1:0] burst_read_ptr;
  logic [AXI_LEN_W:0] beat_count;
  logic [RXBUF_RD_LATENCY-1:0] read_shift;
  logic [SEQ_W-1:0] frames_written[RX_RINGS];
  logic [SEQ_W-1:0] next_completion[RX_RINGS];
  logic [RXBUF_LINE_W:0] last_free;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic r_take;

  assign aw_take = aw_valid && aw_ready;
  assign w_take  = w_valid && w_ready;
  assign ar_take = ar_valid && ar_ready;
  assign r_take  = r_valid && r_ready;

  // Track outstanding IDs, burst lengths and reads from the frame buffer
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      writes_open     <= '0;
      reads_open      <= '0;
      burst_write_ptr <= '0;
      burst_read_ptr  <= '0;
      beat_count      <= '0;
      read_shift      <= '0;
      last_free       <= '0;
      for (int r = 0; r < RX_RINGS; r++) begin
        frames_written[r]  <= '0;
        next_completion[r] <= '0;
      end
    end else begin
      if (aw_take) begin
        writes_open[aw_id] <= 1'b1;
        burst_len[burst_write_ptr] <= aw_len;
        burst_write_ptr <= burst_write_ptr + 1'b1;
      end
      if (b_valid && b_ready) begin
        writes_open[b_id] <= 1'b0;
      end
      if (ar_take) begin
        reads_open[ar_id] <= 1'b1;
      end
      if (r_take && r_last) begin
        reads_open[r_id] <= 1'b0;
      end
      if (w_take) begin
        if (w_last) begin
          beat_count <= '0;
          burst_read_ptr <= burst_read_ptr + 1'b1;
        end else begin
          beat_count <= beat_count + 1'b1;
        end
      end
      read_shift <= {read_shift[RXBUF_RD_LATENCY-2:0], rd_valid && rd_ready};
      if (free_valid) begin
        last_free <= free_line;
      end
      if (beat_write && beat_final) begin
        frames_written[beat_ring] <= frames_written[beat_ring] + 1'b1;
      end
      if (cpl_pick_valid) begin
        next_completion[cpl_pick] <= next_completion[cpl_pick] + 1'b1;
      end
    end
  end

  // Handshakes hold until taken. The clear is sampled in the antecedent, because disable iff sees
  // its current value, which has already dropped when the attempt of the clear cycle starts.
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    aw_valid && !aw_ready && !clear |=> aw_valid && $stable(
      aw_id
  ) && $stable(
      aw_addr
  ) && $stable(
      aw_len
  ))
  else $error("rxdma: AW changed while waiting");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    w_valid && !w_ready && !clear |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ))
  else $error("rxdma: W changed while waiting");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    ar_valid && !ar_ready && !clear |=> ar_valid && $stable(
      ar_id
  ) && $stable(
      ar_addr
  ) && $stable(
      ar_len
  ))
  else $error("rxdma: AR changed while waiting");

  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    rd_valid && !rd_ready && !clear |=> rd_valid && $stable(
      rd_line
  ))
  else $error("rxdma: frame buffer read changed while waiting");

  a_responses_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> b_ready && r_ready)
  else $error("rxdma: B or R not ready");

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !b_ready && !r_ready)
  else $error("rxdma: B or R ready during the hard reset");

  // Burst rules
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    aw_take |-> (aw_len < AXI_LEN_W'(AXI_MAX_BEATS)) && (aw_addr[3:0] == '0) &&
        (13'(aw_addr[11:0]) + 13'({aw_len, 4'b0000}) + 13'd16 <= 13'(AXI_BOUNDARY_BYTES)))
  else $error("rxdma: write burst at %h length %0d breaks the burst rules", aw_addr, aw_len);

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    ar_take |-> (ar_len < AXI_LEN_W'(AXI_MAX_BEATS)) && (ar_addr[3:0] == '0) &&
        (13'(ar_addr[11:0]) + 13'({ar_len, 4'b0000}) + 13'd16 <= 13'(AXI_BOUNDARY_BYTES)))
  else $error("rxdma: read burst at %h length %0d breaks the burst rules", ar_addr, ar_len);

  a_aw_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    aw_take |-> (aw_id < DMA_ID_W'(WR_IDS)) && !writes_open[aw_id])
  else $error("rxdma: write ID %0d reused while outstanding", aw_id);

  a_ar_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    ar_take |-> (ar_id >= DMA_ID_W'(DESC_ID_BASE)) && !reads_open[ar_id])
  else $error("rxdma: read ID %0d reused or out of range", ar_id);

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n || clear) b_valid |-> writes_open[b_id])
  else $error("rxdma: response for write ID %0d that is not outstanding", b_id);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    w_take |-> (burst_write_ptr != burst_read_ptr) &&
        (w_last == (beat_count == {1'b0, burst_len[burst_read_ptr]})))
  else $error("rxdma: WLAST does not match the burst length");

  // Nothing new while stopped, nothing outstanding when idle and stopped
  a_aw_run :
  assert property (@(posedge clk) disable iff (!rst_n || clear) aw_valid && !$past(
      aw_valid && !aw_ready
  ) |-> $past(
      run
  ))
  else $error("rxdma: write issued while stopped");

  a_ar_run :
  assert property (@(posedge clk) disable iff (!rst_n || clear) ar_valid && !$past(
      ar_valid && !ar_ready
  ) |-> $past(
      run
  ))
  else $error("rxdma: read issued while stopped");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) idle && !run && !$past(
      run
  ) |-> (writes_open == '0) && (reads_open == '0) && !aw_valid && !ar_valid)
  else $error("rxdma: idle with transactions outstanding");

  // Frame buffer
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    rd_data_valid == read_shift[RXBUF_RD_LATENCY-1])
  else $error("rxdma: frame buffer data not where the read latency puts it");

  a_free_forward :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    free_valid |-> ((RXBUF_LINE_W + 1)'(free_line - last_free) <= (RXBUF_LINE_W + 1)'(RXBUF_LINES)))
  else $error("rxdma: free pointer moved backward");

  // FIFOs that must never be full
  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    (prefetch_push & ~prefetch_ready) == '0)
  else $error("rxdma: descriptor prefetch overflow");

  a_line_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) line_push |-> line_push_ready)
  else $error("rxdma: line FIFO overflow");

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) beat_push |-> beat_push_ready)
  else $error("rxdma: W beat FIFO overflow");

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (order_push & ~order_room) == '0)
  else $error("rxdma: write order queue overflow");

  // Completions follow the data, in frame order per ring
  function automatic logic data_outstanding(logic [RX_RING_W-1:0] ring, logic [SEQ_W-1:0] seq);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
      if (((ORDER_PTR_W + 1)'(ORDER_PTR_W'(ORDER_PTR_W'(slot) - order_rd[ring][ORDER_PTR_W-1:0])) <
           (ORDER_PTR_W + 1)'(order_wr[ring] - order_rd[ring])) && !order_meta[ring][slot].is_record &&
          (SEQ_W'(seq - order_meta[ring][slot].first_frame) <=
           SEQ_W'(order_meta[ring][slot].last_frame - order_meta[ring][slot].first_frame))) begin
        found = 1'b1;
      end
    end
    for (int b = 0; b < WC_BUFS; b++) begin
      if ((data_state[ring][b] != WIN_FREE) &&
          (SEQ_W'(seq - data_win[ring][b].first_frame) <=
           SEQ_W'(data_win[ring][b].last_frame - data_win[ring][b].first_frame))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  a_cpl_after_data :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    cpl_pick_valid |-> !data_outstanding(
      cpl_pick, cpl_head[cpl_pick]
  ) && (SEQ_W'(frames_written[cpl_pick] - cpl_head[cpl_pick]) != '0) &&
      (SEQ_W'(frames_written[cpl_pick] - cpl_head[cpl_pick]) <= SEQ_W'(PEND_DEPTH)))
  else $error("rxdma: completion of ring %0d before its data was acknowledged", cpl_pick);

  a_cpl_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    cpl_pick_valid |-> (cpl_head[cpl_pick] == next_completion[cpl_pick]))
  else $error("rxdma: completion of ring %0d out of frame order", cpl_pick);

  for (genvar r = 0; r < RX_RINGS; r++) begin : g_ring
    a_pending_bound :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      SEQ_W'(pend_tail[r] - cpl_head[r]) <= SEQ_W'(PEND_DEPTH))
    else $error("rxdma: ring %0d has more frames pending than slots", r);

    a_tail_forward :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      rec_retire[r].valid |-> (rec_retire[r].next_index < cpl_size[r]) &&
          (rec_retire[r].next_index != cpl_tail[r]))
    else $error("rxdma: completion tail of ring %0d did not move forward", r);

    a_alloc_inc :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      cpl_alloc_inc[r] == RING_IDX_W'(cpl_alloc[r] + 1'b1))
    else $error("rxdma: stored successor of the completion slot of ring %0d is stale", r);

    // The registered status never shows a ring empty while the DMA holds part of it
    a_buf_busy :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      desc_outstanding[r] || desc_valid[r] || cur_valid[r] |-> buf_busy[r])
    else $error("rxdma: ring %0d reports no buffer held while it holds one", r);

    a_cpl_busy :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      (pend_tail[r] != cpl_head[r]) || (cpl_alloc[r] != cpl_tail[r]) |-> cpl_busy[r])
    else $error("rxdma: ring %0d reports no record waiting while one waits", r);
  end

endmodule
