// TX completion ring writer

module ul_txdma_cpl
  import ul_pkg::*;
  import ul_txdma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic issue_enable,

    // Ring registers
    input  logic [AXI_ADDR_W-1:0] ring_base,
    input  logic [RING_IDX_W-1:0] ring_size,
    input  logic [RING_IDX_W-1:0] ring_head,
    input  logic [COALESCE_W-1:0] coalesce,
    output logic [RING_IDX_W-1:0] ring_tail,
    output logic                  ring_busy,

    // Records in decision order
    input  logic    rec_valid,
    input  tx_cpl_t rec,
    output logic    rec_ready,

    // AXI write channels
    output logic                  aw_valid,
    output logic [  DMA_ID_W-1:0] aw_id,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [ AXI_LEN_W-1:0] aw_len,
    input  logic                  aw_ready,
    output logic                  w_valid,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic [AXI_STRB_W-1:0] w_strb,
    output logic                  w_last,
    input  logic                  w_ready,
    input  logic                  b_valid,
    // Write IDs all have the top bit set, so it carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  DMA_ID_W-1:0] b_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [           1:0] b_resp,
    output logic                  b_ready,

    output logic ev_cpl,
    output logic ev_ring_full,
    output logic bus_error,
    output logic outstanding
);

  localparam int unsigned WRITE_IDS = 1 << WRITE_ID_W;
  localparam int unsigned FIFO_LEVEL_W = $clog2(CPL_FIFO_DEPTH + 1);
  localparam int unsigned BURST_W = $clog2(CPL_BURST_MAX + 1);
  localparam int unsigned REC_ADDR_SHIFT = $clog2(TX_CPL_BYTES);
  localparam int unsigned PAGE_RECS_W = $clog2(AXI_BOUNDARY_BYTES / TX_CPL_BYTES);
  localparam int unsigned BEAT_INDEX_W = $clog2(CPL_BURST_MAX * CPL_BEATS);

  // Ring positions
  logic    [  RING_IDX_W-1:0] accept_index;
  logic    [  RING_IDX_W-1:0] issue_index;
  logic    [  RING_IDX_W-1:0] tail_index;
  logic    [  RING_IDX_W-1:0] accept_next;
  logic                       ring_full;
  logic                       full_reported;

  // Record FIFO
  logic                       fifo_in_ready;
  logic                       fifo_out_valid;
  tx_cpl_t                    fifo_out;
  logic                       fifo_pop;
  logic    [FIFO_LEVEL_W-1:0] fifo_level;

  // Burst choice
  logic    [  RING_IDX_W-1:0] to_wrap;
  logic    [   PAGE_RECS_W:0] to_page;
  logic    [ PAGE_RECS_W-1:0] page_index;
  logic    [     BURST_W-1:0] burst;
  logic                       boundary_cut;
  logic    [     BURST_W-1:0] wrap_limit;
  logic    [     BURST_W-1:0] page_limit;
  logic    [     BURST_W-1:0] bound;
  logic                       wrap_next;
  logic    [  COALESCE_W-1:0] wait_cycles;
  logic                       flush;
  logic                       wid_found;
  logic    [  WRITE_ID_W-1:0] free_wid;

  // AW and W state
  logic                       aw_valid_q;
  logic    [  WRITE_ID_W-1:0] aw_id_q;
  logic    [  AXI_ADDR_W-1:0] aw_addr_q;
  logic    [   AXI_LEN_W-1:0] aw_len_q;
  logic                       w_active;
  logic    [BEAT_INDEX_W-1:0] w_beat;
  logic    [BEAT_INDEX_W-1:0] w_beats_last;

  // Write IDs and retire order
  logic    [   WRITE_IDS-1:0] wid_free;
  logic    [   WRITE_IDS-1:0] wid_done;
  logic    [     BURST_W-1:0] wid_count      [WRITE_IDS];
  logic    [  WRITE_ID_W-1:0] retire_queue   [WRITE_IDS];
  logic    [  WRITE_ID_W-1:0] retire_wr;
  logic    [  WRITE_ID_W-1:0] retire_rd;
  logic                       retire_go;
  logic    [  WRITE_ID_W-1:0] retire_id;
  logic                       launch;
  logic    [  RING_IDX_W-1:0] ring_size_q;

  // Take the ring size a cycle late. It reaches the issue index through the
  // burst sizing and two adders, and the register cuts that path at the port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_size_q <= '0;
    end else begin
      ring_size_q <= ring_size;
    end
  end

  // Raise busy a cycle before the first record is taken, so the register block never sees the
  // writer idle in a cycle in which a record is taken or in flight.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ring_busy <= 1'b0;
    end else begin
      ring_busy <= rec_valid || (accept_index != tail_index);
    end
  end

  // Accept records while the ring has room. The size is taken without the delay, because a
  // record can be taken in the cycle after a size write.
  assign accept_next = (accept_index + 1'b1 == ring_size) ? '0 : accept_index + 1'b1;
  assign ring_full   = (accept_next == ring_head);
  assign rec_ready   = fifo_in_ready && !ring_full && ring_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      accept_index  <= '0;
      full_reported <= 1'b0;
      ev_ring_full  <= 1'b0;
    end else begin
      ev_ring_full <= 1'b0;
      if (rec_valid && rec_ready) begin
        accept_index <= accept_next;
      end
      if (rec_valid && ring_full && !full_reported) begin
        ev_ring_full  <= 1'b1;
        full_reported <= 1'b1;
      end else if (!ring_full) begin
        full_reported <= 1'b0;
      end
    end
  end

  ul_fifo #(
      .WIDTH($bits(tx_cpl_t)),
      .DEPTH(CPL_FIFO_DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (rec_valid && !ring_full && ring_busy),
      .in_ready (fifo_in_ready),
      .in_data  (rec),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out),
      .level    (fifo_level)
  );

  // Size the burst
  always_comb begin
    to_wrap = ring_size_q - issue_index;
    page_index = ring_base[REC_ADDR_SHIFT+:PAGE_RECS_W] + issue_index[PAGE_RECS_W-1:0];
    to_page = (PAGE_RECS_W + 1)'(1 << PAGE_RECS_W) - {1'b0, page_index};

    // Clamp the wrap and page limits in parallel to keep the compares off a chain
    wrap_limit = (to_wrap < RING_IDX_W'(CPL_BURST_MAX))
               ? BURST_W'(to_wrap) : BURST_W'(CPL_BURST_MAX);
    page_limit = (to_page < (PAGE_RECS_W + 1)'(CPL_BURST_MAX))
               ? BURST_W'(to_page) : BURST_W'(CPL_BURST_MAX);
    bound = (page_limit < wrap_limit) ? page_limit : wrap_limit;

    burst = bound;
    boundary_cut = (bound != BURST_W'(CPL_BURST_MAX));
    if (fifo_level < FIFO_LEVEL_W'(bound)) begin
      burst = BURST_W'(fifo_level);
      boundary_cut = 1'b0;
    end
  end

  // Wrap when the burst reaches the end, taken from to_wrap to avoid a second add
  assign wrap_next = (RING_IDX_W'(burst) == to_wrap);

  // Pick the lowest free write ID
  always_comb begin
    wid_found = 1'b0;
    free_wid  = '0;
    for (int i = WRITE_IDS - 1; i >= 0; i--) begin
      if (wid_free[i]) begin
        wid_found = 1'b1;
        free_wid  = WRITE_ID_W'(i);
      end
    end
  end

  assign flush = (burst != '0)
               && ((burst == BURST_W'(CPL_BURST_MAX)) || boundary_cut || (wait_cycles >= coalesce));
  assign launch = issue_enable && wid_found && !aw_valid_q && !w_active && flush;

  // Count the wait of the oldest record
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wait_cycles <= '0;
    end else if (launch || !fifo_out_valid || w_active) begin
      wait_cycles <= '0;
    end else if (wait_cycles != '1) begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  // Issue the burst
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
      w_active <= 1'b0;
      w_beat <= '0;
      w_beats_last <= '0;
      issue_index <= '0;
    end else begin
      if (aw_valid_q && aw_ready) begin
        aw_valid_q <= 1'b0;
        w_active   <= 1'b1;
      end
      if (w_active && w_ready) begin
        w_beat <= w_beat + 1'b1;
        if (w_beat == w_beats_last) begin
          w_active <= 1'b0;
          w_beat   <= '0;
        end
      end
      if (launch) begin
        aw_valid_q <= 1'b1;
        aw_id_q <= free_wid;
        aw_addr_q <= ring_base + {{(AXI_ADDR_W - RING_IDX_W - REC_ADDR_SHIFT){1'b0}},
                                  issue_index, {REC_ADDR_SHIFT{1'b0}}};
        aw_len_q <= AXI_LEN_W'({burst, 1'b0} - 1'b1);
        w_beats_last <= BEAT_INDEX_W'({burst, 1'b0} - 1'b1);
        issue_index <= wrap_next ? '0 : issue_index + RING_IDX_W'(burst);
      end
    end
  end

  assign aw_valid = aw_valid_q;
  assign aw_id = DMA_ID_W'({1'b1, aw_id_q});
  assign aw_addr = aw_addr_q;
  assign aw_len = aw_len_q;

  assign w_valid = w_active;
  assign w_data = w_beat[0] ? fifo_out[2*AXI_DATA_W-1:AXI_DATA_W] : fifo_out[AXI_DATA_W-1:0];
  assign w_strb = '1;
  assign w_last = (w_beat == w_beats_last);
  assign fifo_pop = w_active && w_ready && w_beat[0];

  // Hold the B ready low through the hard reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_ready <= 1'b0;
    end else begin
      b_ready <= 1'b1;
    end
  end

  // Retire bursts in issue order. Look at the queue head only while a burst is
  // out, because the queue slots have no reset and an empty head is unknown.
  assign retire_id = retire_queue[retire_rd];
  assign retire_go = (wid_free != '1) && !wid_free[retire_id] && wid_done[retire_id];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wid_free <= '1;
      wid_done <= '0;
      retire_wr <= '0;
      retire_rd <= '0;
      tail_index <= '0;
      ev_cpl <= 1'b0;
      bus_error <= 1'b0;
    end else begin
      ev_cpl <= 1'b0;
      bus_error <= 1'b0;
      if (launch) begin
        wid_free[free_wid] <= 1'b0;
        wid_done[free_wid] <= 1'b0;
        retire_wr <= retire_wr + 1'b1;
      end
      if (b_valid && b_ready) begin
        wid_done[b_id[WRITE_ID_W-1:0]] <= 1'b1;
        bus_error <= (b_resp != AXI_RESP_OKAY) && (b_resp != AXI_RESP_EXOKAY);
      end
      if (retire_go) begin
        wid_free[retire_id] <= 1'b1;
        retire_rd <= retire_rd + 1'b1;
        tail_index <= (tail_index + RING_IDX_W'(wid_count[retire_id]) >= ring_size_q)
                    ? tail_index + RING_IDX_W'(wid_count[retire_id]) - ring_size_q
                    : tail_index + RING_IDX_W'(wid_count[retire_id]);
        ev_cpl <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      wid_count[free_wid] <= burst;
      retire_queue[retire_wr] <= free_wid;
    end
  end

  assign ring_tail   = tail_index;
  assign outstanding = aw_valid_q || w_active || (wid_free != '1);

endmodule
