// Receive buffer descriptor prefetch

module ul_rxdma_desc
  import ul_pkg::*;
  import ul_rxdma_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      run,
    input  logic     [  RX_RINGS-1:0] ring_enable,
    input  logic     [AXI_ADDR_W-1:0] buf_base   [RX_RINGS],
    input  logic     [RING_IDX_W-1:0] buf_size   [RX_RINGS],
    input  logic     [RING_IDX_W-1:0] buf_tail   [RX_RINGS],
    output logic     [RING_IDX_W-1:0] buf_head   [RX_RINGS],
    // Descriptors ready for placement
    output logic     [  RX_RINGS-1:0] desc_valid,
    output bufdesc_t                  desc       [RX_RINGS],
    input  logic     [  RX_RINGS-1:0] desc_take,
    output logic     [  RX_RINGS-1:0] fetching,
    output logic     [  RX_RINGS-1:0] held,
    output logic                      idle,
    output logic                      bus_error,
    // AXI read channels
    output logic     [  DMA_ID_W-1:0] ar_id,
    output logic     [AXI_ADDR_W-1:0] ar_addr,
    output logic     [ AXI_LEN_W-1:0] ar_len,
    output logic                      ar_valid,
    input  logic                      ar_ready,
    // Only descriptor reads use this port, and EXOKAY counts as OKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [  DMA_ID_W-1:0] r_id,
    input  logic     [AXI_DATA_W-1:0] r_data,
    input  logic     [           1:0] r_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      r_last,
    input  logic                      r_valid,
    output logic                      r_ready
);

  localparam int unsigned COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned PAGE_DESCS = AXI_BOUNDARY_BYTES / RX_BUFDESC_BYTES;
  localparam int unsigned PAGE_INDEX_W = $clog2(PAGE_DESCS);
  localparam int unsigned DESC_SHIFT = $clog2(RX_BUFDESC_BYTES);

  logic        [      RING_IDX_W-1:0] head        [RX_RINGS];
  logic        [      AXI_ADDR_W-1:0] head_addr   [RX_RINGS];
  logic        [      RING_IDX_W-1:0] fetch_index [RX_RINGS];
  logic        [        RX_RINGS-1:0] outstanding;
  logic        [        RX_RINGS-1:0] want;
  logic        [         COUNT_W-1:0] fetch_count [RX_RINGS];
  logic        [PREFETCH_LEVEL_W-1:0] level       [RX_RINGS];
  logic        [        RX_RINGS-1:0] push;
  // A read is sized to the free prefetch slots, so the checker only asserts room
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        RX_RINGS-1:0] fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       RX_RING_W-1:0] rr_last;
  logic                               grant_valid;
  logic        [       RX_RING_W-1:0] grant;
  logic                               ar_free;
  logic                               r_take;
  logic                               issue;
  logic        [       RX_RING_W-1:0] r_ring;
  logic                               r_ok;
  // The descriptor's last word is reserved
  /* verilator lint_off UNUSEDSIGNAL */
  rx_bufdesc_t                        r_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  bufdesc_t                           push_desc;

  // Software may reuse an entry once its data has arrived
  assign buf_head = fetch_index;
  assign ar_free  = !ar_valid || ar_ready;
  assign r_take   = r_valid && r_ready;
  assign r_ring   = r_id[RX_RING_W-1:0];
  assign r_ok     = !r_resp[1];
  assign r_desc   = rx_bufdesc_t'(r_data);

  // Hold the R ready low through the hard reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_ready <= 1'b0;
    end else begin
      r_ready <= 1'b1;
    end
  end

  // Size each ring's next read
  for (genvar ring = 0; ring < RX_RINGS; ring++) begin : g_size
    logic [  RING_IDX_W-1:0] to_end;
    logic [PAGE_INDEX_W:0]   to_page;
    logic [   COUNT_W-1:0]   room;
    logic [  RING_IDX_W-1:0] count;

    assign to_end  = (buf_tail[ring] > head[ring]) ? buf_tail[ring] - head[ring] :
        buf_size[ring] - head[ring];
    assign to_page = (PAGE_INDEX_W + 1)'(PAGE_DESCS) -
        (PAGE_INDEX_W + 1)'(head_addr[ring][DESC_SHIFT+:PAGE_INDEX_W]);
    assign room = COUNT_W'(PREFETCH_DEPTH) - COUNT_W'(level[ring]);

    always_comb begin
      count = RING_IDX_W'(room);
      if (to_end < count) begin
        count = to_end;
      end
      if (RING_IDX_W'(to_page) < count) begin
        count = RING_IDX_W'(to_page);
      end
    end

    assign fetch_count[ring] = COUNT_W'(count);
    assign want[ring] = run && ring_enable[ring] && !outstanding[ring] &&
        (head[ring] != buf_tail[ring]) && (room != '0) && (head[ring] < buf_size[ring]);
    assign fetching[ring] = outstanding[ring] ||
        (ring_enable[ring] && (head[ring] != buf_tail[ring]));
  end

  // Pick a ring round robin
  always_comb begin
    grant_valid = 1'b0;
    grant = '0;
    for (int step = 1; step <= RX_RINGS; step++) begin
      if (!grant_valid && want[RX_RING_W'(rr_last+RX_RING_W'(step))]) begin
        grant_valid = 1'b1;
        grant = RX_RING_W'(rr_last + RX_RING_W'(step));
      end
    end
  end

  assign issue = grant_valid && ar_free;

  // Drive the read address
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ar_valid <= 1'b0;
      rr_last  <= '0;
    end else begin
      if (issue) begin
        ar_valid <= 1'b1;
        rr_last  <= grant;
      end else if (ar_ready) begin
        ar_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ar_id   <= DMA_ID_W'(DESC_ID_BASE) | DMA_ID_W'(grant);
      ar_addr <= head_addr[grant];
      ar_len  <= AXI_LEN_W'(fetch_count[grant] - 1'b1);
    end
  end

  // Track head, address and the read in flight
  for (genvar ring = 0; ring < RX_RINGS; ring++) begin : g_ring
    logic                  take_read;
    logic                  beat_here;
    logic [RING_IDX_W-1:0] next_head;
    logic [RING_IDX_W-1:0] next_fetch;

    assign take_read = issue && (grant == RX_RING_W'(ring));
    assign beat_here = r_take && (r_ring == RX_RING_W'(ring));
    assign next_head = head[ring] + RING_IDX_W'(fetch_count[ring]);
    assign next_fetch = (fetch_index[ring] + 1'b1 == buf_size[ring]) ? '0 : fetch_index[ring] + 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        head[ring]        <= '0;
        head_addr[ring]   <= buf_base[ring];
        fetch_index[ring] <= '0;
        outstanding[ring] <= 1'b0;
      end else begin
        if (take_read) begin
          outstanding[ring] <= 1'b1;
          if (next_head == buf_size[ring]) begin
            head[ring]      <= '0;
            head_addr[ring] <= buf_base[ring];
          end else begin
            head[ring]      <= next_head;
            head_addr[ring] <= head_addr[ring] + AXI_ADDR_W'({fetch_count[ring], DESC_SHIFT'(0)});
          end
        end else if (!ring_enable[ring]) begin
          // Follow base writes while the ring is off
          head_addr[ring] <= buf_base[ring] + AXI_ADDR_W'({head[ring], DESC_SHIFT'(0)});
        end

        if (beat_here) begin
          fetch_index[ring] <= next_fetch;
          if (r_last) begin
            outstanding[ring] <= 1'b0;
          end
        end
      end
    end

    assign push[ring] = beat_here && r_ok;

    // Descriptors asked for, on their way or waiting in the prefetch queue
    assign held[ring] = take_read || outstanding[ring] || desc_valid[ring];

    ul_fifo #(
        .WIDTH($bits(bufdesc_t)),
        .DEPTH(PREFETCH_DEPTH)
    ) u_prefetch (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .in_valid (push[ring]),
        .in_ready (fifo_ready[ring]),
        .in_data  (push_desc),
        .out_valid(desc_valid[ring]),
        .out_ready(desc_take[ring]),
        .out_data (desc[ring]),
        .level    (level[ring])
    );
  end

  always_comb begin
    push_desc        = '0;
    push_desc.addr   = r_desc.buf_addr[AXI_ADDR_W-1:0];
    push_desc.length = r_desc.buf_len;
    push_desc.index  = fetch_index[r_ring];
  end

  // Flag failed descriptor reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_error <= 1'b0;
    end else begin
      bus_error <= r_take && !r_ok;
    end
  end

  assign idle = (outstanding == '0) && !ar_valid;

endmodule
