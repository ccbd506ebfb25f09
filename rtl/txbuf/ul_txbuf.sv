// TX page store

module ul_txbuf
  import ul_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          ul_cfg_if.txbuf   cfg,
          ul_page_if.buffer page,
          ul_head_if.buffer heads,
          ul_txrd_if.buffer tx_read,
          ul_txpace_if.user pace
);

  localparam int unsigned CLASS_DEPTH = 64;
  localparam int unsigned LINK_W = 2 * TXBUF_PAGE_W + PAGE_COUNT_W;
  localparam int unsigned RECORD_W = $clog2(CLASS_DEPTH + 1);
  localparam int unsigned LINE_SHIFT = $clog2(LINE_BYTES);
  localparam int unsigned LINE_IDX_W = 7;
  localparam int unsigned TIMER_W = 4;
  localparam int unsigned PERIOD_25G = 4;
  localparam int unsigned PERIOD_10G = 10;
  localparam int unsigned LINES_PER_PAGE_W = 3;
  localparam logic [2:0] WORD_PHASE_FIRST = 3'd0;
  localparam logic [2:0] WORD_PHASE_SECOND = 3'd2;

  typedef struct packed {
    logic [TXBUF_PAGE_W-1:0] first;
    logic [TXBUF_PAGE_W-1:0] last;
    logic [PAGE_COUNT_W-1:0] pages;
  } link_t;

  logic                         clear;
  logic                         rate_10g;

  // Write path
  logic      [  LINE_IDX_W-1:0] wr_lines         [NUM_CLASSES];
  logic      [TXBUF_PAGE_W-1:0] wr_first         [NUM_CLASSES];
  logic      [TXBUF_PAGE_W-1:0] wr_page          [NUM_CLASSES];
  logic      [PAGE_COUNT_W-1:0] wr_pages         [NUM_CLASSES];
  logic                         wr_accept;
  logic                         wr_new_page;
  logic      [TXBUF_PAGE_W-1:0] wr_target;
  logic                         fr_accept;
  link_t                        fr_link;
  logic      [PAGE_COUNT_W-1:0] fr_unused;
  logic                         rsv_fits;
  logic      [ NUM_CLASSES-1:0] record_free;
  logic      [    RECORD_W-1:0] records          [NUM_CLASSES];
  logic      [ NUM_CLASSES-1:0] enq_space;

  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [ NUM_CLASSES-1:0] cur_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pages, the free count read by the bound checker
  logic      [TXBUF_PAGE_W-1:0] alloc_page;
  logic      [TXBUF_PAGE_W-1:0] next_page;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [  TXBUF_PAGE_W:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue heads
  tx_frame_t                    cur_frame        [NUM_CLASSES];
  logic      [      LINK_W-1:0] cur_link         [NUM_CLASSES];
  link_t                        cmd_link;
  logic      [ FRAME_LEN_W-1:0] cmd_frame_len;
  logic                         cmd_take;
  logic                         cmd_discard;

  // Read stream
  logic                         rd_active;
  logic      [TXBUF_PAGE_W-1:0] rd_page;
  logic      [  LINE_IDX_W-1:0] rd_line;
  logic      [  LINE_IDX_W-1:0] rd_lines;
  logic      [     CLASS_W-1:0] rd_class;
  logic      [     TIMER_W-1:0] rd_timer;
  logic                         rd_issue;
  logic                         rd_is_last;
  logic                         rd_page_end;
  logic                         rd_pending;
  logic                         rd_pending_first;
  logic                         rd_pending_last;

  // RAM port
  logic                         ram_en;
  logic                         ram_we;
  logic      [TXBUF_LINE_W-1:0] ram_addr;
  logic      [      LINE_W-1:0] ram_rdata;

  assign clear = cfg.tx_clear;

  // Infer the rate from the word enable in phases that carry no 10G word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_10g <= 1'b0;
    end else if (pace.phase != WORD_PHASE_FIRST && pace.phase != WORD_PHASE_SECOND) begin
      rate_10g <= !pace.word_en;
    end
  end

  // Keep reservations open under stop. The DMA goes on admitting prefetched frames until the
  // clear, which then empties the store.
  assign page.rsv_ready = page.rsv_valid && rsv_fits && record_free[page.rsv_class];

  // Reads own the RAM in their cycle, so writes wait
  assign page.wr_ready = !rd_issue && !clear;
  assign wr_accept = page.wr_valid && page.wr_ready;
  assign wr_new_page = (wr_lines[page.wr_class][LINES_PER_PAGE_W-1:0] == '0);
  assign wr_target = wr_new_page ? alloc_page : wr_page[page.wr_class];

  // Enqueue once the lines of the frame are in
  assign page.fr_ready = enq_space[page.fr_class] &&
      !(page.wr_valid && page.wr_class == page.fr_class);
  assign fr_accept = page.fr_valid && page.fr_ready;

  always_comb begin
    fr_link.first = wr_first[page.fr_class];
    fr_link.last = wr_page[page.fr_class];
    fr_link.pages = wr_pages[page.fr_class];
    fr_unused = (page.fr_rsv_pages > fr_link.pages) ? page.fr_rsv_pages - fr_link.pages : '0;
  end

  // Write contexts, one per class
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        wr_lines[c] <= '0;
        wr_pages[c] <= '0;
        wr_first[c] <= '0;
        wr_page[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (wr_accept && page.wr_class == CLASS_W'(c)) begin
          wr_lines[c] <= wr_lines[c] + 1'b1;
          if (wr_new_page) begin
            wr_page[c]  <= alloc_page;
            wr_pages[c] <= wr_pages[c] + 1'b1;
            if (wr_pages[c] == '0) begin
              wr_first[c] <= alloc_page;
            end
          end
        end else if (fr_accept && page.fr_class == CLASS_W'(c)) begin
          wr_lines[c] <= '0;
          wr_pages[c] <= '0;
        end
      end
    end
  end

  ul_txbuf_pages u_pages (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .held            (heads.held),
      .unscheduled     (~(cfg.launch_enable | cfg.qbv_enable | cfg.cbs_enable)),
      .rsv_valid       (page.rsv_valid),
      .rsv_class       (page.rsv_class),
      .rsv_pages       (page.rsv_pages),
      .rsv_timed       (page.rsv_timed),
      .rsv_fits        (rsv_fits),
      .rsv_take        (page.rsv_valid && page.rsv_ready),
      .alloc           (wr_accept && wr_new_page),
      .alloc_page      (alloc_page),
      .link            (wr_accept && wr_new_page && (wr_pages[page.wr_class] != '0)),
      .link_from       (wr_page[page.wr_class]),
      .unused_valid    (fr_accept && (fr_unused != '0)),
      .unused_class    (page.fr_class),
      .unused_pages    (fr_unused),
      .read_free       (rd_issue && rd_page_end),
      .read_free_class (rd_class),
      .read_free_page  (rd_page),
      .chain_free      (cmd_discard && (cmd_link.pages != '0)),
      .chain_free_class(heads.cmd_class),
      .chain_first     (cmd_link.first),
      .chain_last      (cmd_link.last),
      .chain_pages     (cmd_link.pages),
      .next_of         (rd_page),
      .next_page       (next_page),
      .free_count      (free_count),
      .room_pages      (page.room_pages)
  );

  ul_txbuf_queue #(
      .LINK_W     (LINK_W),
      .CLASS_DEPTH(CLASS_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .enq_valid (fr_accept),
      .enq_class (page.fr_class),
      .enq_frame (page.fr),
      .enq_link  (fr_link),
      .enq_space (enq_space),
      .cur_frame (cur_frame),
      .cur_link  (cur_link),
      .cur_full  (cur_full),
      .pop_valid (cmd_take),
      .pop_class (heads.cmd_class),
      .head_valid(heads.head_valid),
      .head      (heads.head)
  );

  // Commands from the scheduler
  assign cmd_take    = heads.cmd_valid && !clear;
  assign cmd_discard = cmd_take && !heads.cmd_release;
  assign cmd_link    = cur_link[heads.cmd_class];
  assign cmd_frame_len = cur_frame[heads.cmd_class].frame_len;

  // Read stream, one line every 4 cycles at 25 Gb/s and every 10 at 10 Gb/s
  assign rd_issue    = rd_active && (rd_timer == '0);
  assign rd_is_last  = (rd_line == rd_lines - 1'b1);
  assign rd_page_end = rd_is_last || (rd_line[LINES_PER_PAGE_W-1:0] == '1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_active <= 1'b0;
      rd_page   <= '0;
      rd_line   <= '0;
      rd_lines  <= '0;
      rd_class  <= '0;
      rd_timer  <= '0;
    end else if (cmd_take && heads.cmd_release) begin
      rd_active <= 1'b1;
      rd_page   <= cmd_link.first;
      rd_line   <= '0;
      rd_lines  <= LINE_IDX_W'((cmd_frame_len + FRAME_LEN_W'(LINE_BYTES - 1)) >> LINE_SHIFT);
      rd_class  <= heads.cmd_class;
      rd_timer  <= TIMER_W'(TXRD_LATENCY - 3);
    end else if (rd_issue) begin
      rd_line  <= rd_line + 1'b1;
      rd_timer <= rate_10g ? TIMER_W'(PERIOD_10G - 1) : TIMER_W'(PERIOD_25G - 1);
      if (rd_is_last) begin
        rd_active <= 1'b0;
      end else if (rd_line[LINES_PER_PAGE_W-1:0] == '1) begin
        rd_page <= next_page;
      end
    end else if (rd_active) begin
      rd_timer <= rd_timer - 1'b1;
    end
  end

  // Single-port store, reads first
  assign ram_en = rd_issue || wr_accept;
  assign ram_we = !rd_issue;
  assign ram_addr = rd_issue ? {rd_page, rd_line[LINES_PER_PAGE_W-1:0]} :
      {wr_target, wr_lines[page.wr_class][LINES_PER_PAGE_W-1:0]};

  ul_ram_sp #(
      .WIDTH(LINE_W),
      .DEPTH(TXBUF_LINES)
  ) u_store (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(page.wr_data),
      .rdata(ram_rdata)
  );

  // Register the line out
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_pending       <= 1'b0;
      rd_pending_first <= 1'b0;
      rd_pending_last  <= 1'b0;
      tx_read.valid    <= 1'b0;
      tx_read.first    <= 1'b0;
      tx_read.last     <= 1'b0;
    end else begin
      rd_pending       <= rd_issue;
      rd_pending_first <= rd_issue && (rd_line == '0);
      rd_pending_last  <= rd_issue && rd_is_last;
      tx_read.valid    <= rd_pending;
      tx_read.first    <= rd_pending_first;
      tx_read.last     <= rd_pending_last;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pending) begin
      tx_read.data <= ram_rdata;
    end
  end

  // Hold a record from admission until the scheduler takes the frame
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        records[c] <= '0;
      end
      page.room_record <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        records[c] <= records[c]
            + RECORD_W'(page.rsv_valid && page.rsv_ready && (page.rsv_class == CLASS_W'(c)))
            - RECORD_W'(cmd_take && (heads.cmd_class == CLASS_W'(c)));
      end
      page.room_record <= record_free;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      record_free[c] = (records[c] != RECORD_W'(CLASS_DEPTH));
    end
  end

endmodule
