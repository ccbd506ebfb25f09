// Receive write bursts and responses

module ul_rxdma_wr
  import ul_pkg::*;
  import ul_rxdma_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     run,
    // Closed windows
    input  logic    [  RX_RINGS-1:0] data_valid,
    input  dwin_t                    data_win      [RX_RINGS],
    input  logic    [  RX_RINGS-1:0] data_buffer,
    output logic    [  RX_RINGS-1:0] data_issued,
    input  logic    [  RX_RINGS-1:0] rec_valid,
    input  rwin_t                    rec_win       [RX_RINGS],
    input  logic    [  RX_RINGS-1:0] rec_buffer,
    output logic    [  RX_RINGS-1:0] rec_issued,
    // Buffers whose last beat has been read
    output logic                     drained,
    output logic    [ RX_RING_W-1:0] drained_ring,
    output logic                     drained_record,
    output logic                     drained_buffer,
    // Combining memory read port and strobe lookup
    output logic                     ram_rd_en,
    output logic    [ WC_ADDR_W-1:0] ram_rd_addr,
    input  logic    [AXI_DATA_W-1:0] ram_rd_data,
    output logic    [ RX_RING_W-1:0] strobe_ring,
    output logic                     strobe_buffer,
    output logic    [ WC_BEAT_W-1:0] strobe_beat,
    input  logic    [BYTE_CNT_W-1:0] strobe_bytes,
    // AXI write channels
    output logic    [  DMA_ID_W-1:0] aw_id,
    output logic    [AXI_ADDR_W-1:0] aw_addr,
    output logic    [ AXI_LEN_W-1:0] aw_len,
    output logic                     aw_valid,
    input  logic                     aw_ready,
    output logic    [AXI_DATA_W-1:0] w_data,
    output logic    [AXI_STRB_W-1:0] w_strb,
    output logic                     w_last,
    output logic                     w_valid,
    input  logic                     w_ready,
    // Write IDs stay below 16, and EXOKAY counts as OKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [  DMA_ID_W-1:0] b_id,
    input  logic    [           1:0] b_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     b_valid,
    output logic                     b_ready,
    // Retired writes, in issue order per ring
    output retire_t                  data_retire   [RX_RINGS],
    output retire_t                  rec_retire    [RX_RINGS],
    output logic                     bus_error,
    output logic                     idle
);

  localparam int unsigned SOURCES = 2 * RX_RINGS;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned WJOB_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ORDER_DEPTH = 32;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);

  // Write IDs, free again at their response
  logic     [              WR_IDS-1:0] busy;
  logic     [           RX_RING_W-1:0] id_ring        [  WR_IDS];
  logic     [         ORDER_PTR_W-1:0] id_slot        [  WR_IDS];
  logic                                id_avail;
  logic     [             WR_ID_W-1:0] free_id;

  // Writes of each ring in issue order until they retire
  wr_meta_t                            order_meta     [RX_RINGS] [ORDER_DEPTH];
  logic     [         ORDER_DEPTH-1:0] order_done     [RX_RINGS];
  logic     [         ORDER_DEPTH-1:0] order_failed   [RX_RINGS];
  logic     [           ORDER_PTR_W:0] order_wr       [RX_RINGS];
  logic     [           ORDER_PTR_W:0] order_rd       [RX_RINGS];
  logic     [            RX_RINGS-1:0] order_room;
  logic     [            RX_RINGS-1:0] order_pop;
  logic     [            RX_RINGS-1:0] order_push;

  // Burst selection
  logic     [             SOURCES-1:0] want;
  logic                                pick_valid;
  logic     [            SOURCE_W-1:0] pick;
  logic     [            SOURCE_W-1:0] rr_last;
  logic     [           RX_RING_W-1:0] pick_ring;
  logic                                pick_record;
  logic                                issue;
  logic                                aw_free;
  logic                                wjob_ready;
  wjob_t                               new_wjob;
  wr_meta_t                            new_meta;

  // W engine
  logic                                wjob_valid;
  wjob_t                               wjob;
  logic                                wjob_pop;
  logic     [           WC_BEAT_W-1:0] beat_index;
  logic     [           WC_BEAT_W-1:0] beat;
  logic                                read_go;
  logic                                read_last;
  logic                                read_pending;
  logic     [          AXI_STRB_W-1:0] read_strobe;
  logic                                read_is_last;
  logic     [          AXI_STRB_W-1:0] pending_strobe;
  logic                                pending_last;
  logic     [         OUT_LEVEL_W-1:0] out_level;
  logic     [$clog2(WJOB_DEPTH+1)-1:0] wjob_level;

  // The beat FIFO and the order queues never refuse a push, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                b_take;

  // Hold the B ready low through the hard reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_ready <= 1'b0;
    end else begin
      b_ready <= 1'b1;
    end
  end

  assign b_take = b_valid && b_ready;

  // Lowest free ID
  always_comb begin
    id_avail = 1'b0;
    free_id  = '0;
    for (int id = WR_IDS - 1; id >= 0; id--) begin
      if (!busy[id]) begin
        id_avail = 1'b1;
        free_id  = WR_ID_W'(id);
      end
    end
  end

  // Pick a closed window round robin, data and records of every ring
  always_comb begin
    for (int r = 0; r < RX_RINGS; r++) begin
      want[2*r]   = data_valid[r];
      want[2*r+1] = rec_valid[r];
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int step = 1; step <= SOURCES; step++) begin
      if (!pick_valid && want[SOURCE_W'(rr_last+SOURCE_W'(step))]) begin
        pick_valid = 1'b1;
        pick = SOURCE_W'(rr_last + SOURCE_W'(step));
      end
    end
  end

  assign pick_ring = pick[SOURCE_W-1:1];
  assign pick_record = pick[0];
  assign aw_free = !aw_valid || aw_ready;
  assign issue = run && pick_valid && id_avail && aw_free && wjob_ready && order_room[pick_ring];

  always_comb begin
    for (int r = 0; r < RX_RINGS; r++) begin
      data_issued[r] = issue && !pick_record && (pick_ring == RX_RING_W'(r));
      rec_issued[r]  = issue && pick_record && (pick_ring == RX_RING_W'(r));
    end
  end

  always_comb begin
    new_meta             = '0;
    new_meta.is_record   = pick_record;
    new_meta.first_frame = data_win[pick_ring].first_frame;
    new_meta.last_frame  = data_win[pick_ring].last_frame;
    new_meta.last_ends   = data_win[pick_ring].last_ends;
    new_meta.next_index  = rec_win[pick_ring].next_index;

    new_wjob             = '0;
    new_wjob.ring        = pick_ring;
    new_wjob.is_record   = pick_record;
    if (pick_record) begin
      new_wjob.buffer    = rec_buffer[pick_ring];
      new_wjob.low       = '0;
      new_wjob.last_beat = WC_BEAT_W'({rec_win[pick_ring].count, 1'b0} - 1'b1);
    end else begin
      new_wjob.buffer    = data_buffer[pick_ring];
      new_wjob.low       = data_win[pick_ring].low;
      new_wjob.last_beat = WC_BEAT_W'(data_win[pick_ring].high - 1'b1);
    end
  end

  // Address channel
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      aw_valid <= 1'b0;
      rr_last  <= '0;
    end else begin
      if (issue) begin
        aw_valid <= 1'b1;
        rr_last  <= pick;
      end else if (aw_ready) begin
        aw_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      aw_id <= DMA_ID_W'(free_id);
      if (pick_record) begin
        aw_addr <= rec_win[pick_ring].addr;
        aw_len  <= AXI_LEN_W'({rec_win[pick_ring].count, 1'b0} - 1'b1);
      end else begin
        aw_addr <= {data_win[pick_ring].base, data_win[pick_ring].low, 4'b0000};
        aw_len  <= AXI_LEN_W'(new_wjob.last_beat - new_wjob.low);
      end
    end
  end

  // ID table
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      busy <= '0;
    end else begin
      if (b_take) begin
        busy[b_id[WR_ID_W-1:0]] <= 1'b0;
      end
      if (issue) begin
        busy[free_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      id_ring[free_id] <= pick_ring;
      id_slot[free_id] <= order_wr[pick_ring][ORDER_PTR_W-1:0];
    end
  end

  // Retire each ring's writes in issue order
  for (genvar r = 0; r < RX_RINGS; r++) begin : g_order
    logic [ORDER_PTR_W-1:0] head;
    logic                   answered;

    assign head = order_rd[r][ORDER_PTR_W-1:0];
    assign order_push[r] = issue && (pick_ring == RX_RING_W'(r));
    assign order_room[r] = (ORDER_PTR_W + 1)'(order_wr[r] - order_rd[r]) != (ORDER_PTR_W + 1)'(ORDER_DEPTH);
    assign order_pop[r] = (order_wr[r] != order_rd[r]) && order_done[r][head];
    assign answered = b_take && (id_ring[b_id[WR_ID_W-1:0]] == RX_RING_W'(r));

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        order_wr[r]     <= '0;
        order_rd[r]     <= '0;
        order_done[r]   <= '0;
        order_failed[r] <= '0;
      end else begin
        if (order_push[r]) begin
          order_wr[r] <= order_wr[r] + 1'b1;
          order_done[r][order_wr[r][ORDER_PTR_W-1:0]] <= 1'b0;
        end
        if (answered) begin
          order_done[r][id_slot[b_id[WR_ID_W-1:0]]]   <= 1'b1;
          order_failed[r][id_slot[b_id[WR_ID_W-1:0]]] <= b_resp[1];
        end
        if (order_pop[r]) begin
          order_rd[r] <= order_rd[r] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (order_push[r]) begin
        order_meta[r][order_wr[r][ORDER_PTR_W-1:0]] <= new_meta;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        data_retire[r] <= '0;
        rec_retire[r]  <= '0;
      end else begin
        data_retire[r]             <= '0;
        rec_retire[r]              <= '0;
        data_retire[r].valid       <= order_pop[r] && !order_meta[r][head].is_record;
        rec_retire[r].valid        <= order_pop[r] && order_meta[r][head].is_record;
        data_retire[r].error       <= order_failed[r][head];
        rec_retire[r].error        <= order_failed[r][head];
        data_retire[r].first_frame <= order_meta[r][head].first_frame;
        data_retire[r].last_frame  <= order_meta[r][head].last_frame;
        data_retire[r].last_ends   <= order_meta[r][head].last_ends;
        rec_retire[r].next_index   <= order_meta[r][head].next_index;
      end
    end
  end

  // Stream each burst's beats from the combining memory
  ul_fifo #(
      .WIDTH($bits(wjob_t)),
      .DEPTH(WJOB_DEPTH)
  ) u_wjobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (issue),
      .in_ready (wjob_ready),
      .in_data  (new_wjob),
      .out_valid(wjob_valid),
      .out_ready(wjob_pop),
      .out_data (wjob),
      .level    (wjob_level)
  );

  assign beat = wjob.low + beat_index;
  assign read_last = (beat == wjob.last_beat);
  assign read_go   = wjob_valid &&
      ((OUT_LEVEL_W'(out_level) + OUT_LEVEL_W'(read_pending)) < OUT_LEVEL_W'(OUT_DEPTH));
  assign wjob_pop = read_go && read_last;

  assign ram_rd_en = read_go;
  assign ram_rd_addr = {wjob.ring, wjob.is_record, wjob.buffer, beat};

  assign strobe_ring = wjob.ring;
  assign strobe_buffer = wjob.buffer;
  assign strobe_beat = beat;

  assign read_strobe = wjob.is_record ? '1 : AXI_STRB_W'((17'(1) << strobe_bytes) - 1'b1);
  assign read_is_last = read_last;

  assign drained = wjob_pop;
  assign drained_ring = wjob.ring;
  assign drained_record = wjob.is_record;
  assign drained_buffer = wjob.buffer;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      beat_index   <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= read_go;
      if (read_go) begin
        beat_index <= read_last ? '0 : beat_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      pending_strobe <= read_strobe;
      pending_last   <= read_is_last;
    end
  end

  ul_fifo #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_wbeats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (read_pending),
      .in_ready (out_in_ready),
      .in_data  ({ram_rd_data, pending_strobe, pending_last}),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data ({w_data, w_strb, w_last}),
      .level    (out_level)
  );

  // Flag failed writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_error <= 1'b0;
    end else begin
      bus_error <= b_take && b_resp[1];
    end
  end

  assign idle = (busy == '0) && (wjob_level == '0) && !w_valid && !read_pending;

endmodule
