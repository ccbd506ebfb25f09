// TX DMA

module ul_txdma
  import ul_pkg::*;
  import ul_txdma_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          ul_cfg_if.txdma   cfg,
          ul_axi_if.manager axi,
          ul_page_if.dma    page,
          ul_txcpl_if.dma   tx_cpl
);

  logic                                          clear;
  logic                                          read_enable;
  logic                                          write_enable;

  // Ring and prefetch
  logic                                          pf_valid;
  logic        [                 AXI_ADDR_W-1:0] pf_addr;
  logic        [           PF_ENTRY_COUNT_W-1:0] pf_entries;
  logic        [                 PF_BLOCK_W-1:0] pf_block;
  logic                                          pf_urgent;
  logic                                          pf_accept;
  logic                                          fill_valid;
  logic        [                 PF_BLOCK_W-1:0] fill_block;
  logic                                          fail_valid;
  logic        [                 PF_BLOCK_W-1:0] fail_block;
  logic        [                 PF_ENTRY_W-1:0] fail_slot;
  logic        [                NUM_CLASSES-1:0] entry_ready;
  logic        [                 PF_BLOCK_W-1:0] entry_block        [NUM_CLASSES];
  logic        [                 PF_ENTRY_W-1:0] entry_slot         [NUM_CLASSES];
  logic        [                NUM_CLASSES-1:0] entry_error;
  logic        [           PF_ENTRY_COUNT_W-1:0] entry_run          [NUM_CLASSES];
  logic        [                 RING_IDX_W-1:0] ring_head          [NUM_CLASSES];
  logic                                          pop_valid;
  logic        [                    CLASS_W-1:0] pop_ring;
  logic        [                NUM_CLASSES-1:0] ring_hold;
  logic        [                NUM_CLASSES-1:0] ring_short;

  // Prefetch store
  logic                                          pf_wr_en;
  logic        [                  PF_ADDR_W-1:0] pf_wr_addr;
  logic        [                 AXI_DATA_W-1:0] pf_wr_data;
  logic                                          pf_rd_en;
  logic        [                  PF_ADDR_W-1:0] pf_rd_addr;
  logic        [                 AXI_DATA_W-1:0] pf_rd_data;

  // Parser and decode
  logic                                          inline_push;
  logic        [                 AXI_DATA_W-1:0] inline_push_data;
  // Ready and level outputs of credit-managed FIFOs are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          inline_in_ready;
  logic        [$clog2(INLINE_FIFO_DEPTH+1)-1:0] inline_level;
  logic                                          inline_valid;
  logic        [                 AXI_DATA_W-1:0] inline_data;
  logic                                          inline_pop;
  logic                                          desc_valid;
  tx_desc_t                                      desc;
  logic        [                    CLASS_W-1:0] desc_ring;
  logic        [                 RING_IDX_W-1:0] desc_index;
  logic                                          desc_error;
  logic                                          data_error;
  logic        [               PAGE_COUNT_W-1:0] desc_pages;
  logic                                          cmd_push;
  frame_cmd_t                                    cmd_in;
  logic                                          gather_push;
  logic                                          cmd_in_ready;
  logic                                          free_push;
  free_frame_t                                   free_in;
  logic                                          free_in_ready;
  logic        [  $clog2(FREE_FIFO_DEPTH+1)-1:0] free_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          cmd_valid;
  frame_cmd_t                                    cmd;
  logic                                          cmd_pop;
  logic        [   $clog2(CMD_FIFO_DEPTH+1)-1:0] cmd_level;

  // Inline frames and error records
  logic                                          free_valid;
  free_frame_t                                   free_head;
  logic                                          free_pop;

  // Issue
  logic                                          info_push;
  frame_info_t                                   info_in;
  logic                                          info_in_ready;
  logic                                          info_valid;
  frame_info_t                                   info;
  logic                                          info_pop;
  logic                                          merged_valid;
  frame_info_t                                   merged_info;
  logic                                          merged_pop;
  logic                                          step_valid;
  logic        [                 AXI_ADDR_W-1:0] step_addr;
  order_t                                        step;
  logic                                          step_ready;

  // Staging and drain
  logic                                          stage_wr_en;
  logic        [               STAGE_ADDR_W-1:0] stage_wr_addr;
  logic        [                 AXI_DATA_W-1:0] stage_wr_data;
  logic                                          stage_rd_en;
  logic        [               STAGE_ADDR_W-1:0] stage_rd_addr;
  logic        [                 AXI_DATA_W-1:0] stage_rd_data;
  logic                                          order_valid;
  order_t                                        order_head;
  logic        [               BEAT_COUNT_W-1:0] order_received;
  logic                                          order_error;
  logic                                          order_frame_ready;
  logic                                          order_pop;
  logic                                          stage_release;
  logic                                          chunk_valid;
  chunk_t                                        chunk;
  logic                                          chunk_pop;

  // Status
  logic                                          read_bus_error;
  logic                                          write_bus_error;
  logic                                          reads_outstanding;
  logic                                          writes_outstanding;

  assign clear = cfg.tx_clear;
  assign read_enable = cfg.tx_enable && !cfg.tx_stop;
  assign write_enable = !cfg.tx_stop;

  // Rings and prefetch
  ul_txdma_ring u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .fetch_enable(cfg.tx_enable),
      .ring_base   (cfg.txr_base),
      .ring_size   (cfg.txr_size),
      .ring_tail   (cfg.txr_tail),
      .ring_enable (cfg.txr_enable),
      .ring_head   (ring_head),
      .pf_valid    (pf_valid),
      .pf_addr     (pf_addr),
      .pf_entries  (pf_entries),
      .pf_block    (pf_block),
      .pf_urgent   (pf_urgent),
      .pf_accept   (pf_accept),
      .fill_valid  (fill_valid),
      .fill_block  (fill_block),
      .fail_valid  (fail_valid),
      .fail_block  (fail_block),
      .fail_slot   (fail_slot),
      .entry_ready (entry_ready),
      .entry_block (entry_block),
      .entry_slot  (entry_slot),
      .entry_error (entry_error),
      .entry_run   (entry_run),
      .pop_valid   (pop_valid),
      .pop_ring    (pop_ring),
      .ring_hold   (ring_hold),
      .class_room  (page.room_record),
      .ring_short  (ring_short),
      .admit_valid (cmd_push),
      .admit_ring  (cmd_in.ring),
      .admit_gather(gather_push),
      .data_waiting(step_valid)
  );

  assign cfg.txr_head = ring_head;

  ul_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(PF_DEPTH)
  ) u_prefetch_store (
      .clk    (clk),
      .wr_en  (pf_wr_en),
      .wr_addr(pf_wr_addr),
      .wr_data(pf_wr_data),
      .rd_en  (pf_rd_en),
      .rd_addr(pf_rd_addr),
      .rd_data(pf_rd_data)
  );

  // Descriptor parse, admission and decode
  ul_txdma_parse u_parse (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .entry_ready (entry_ready),
      .entry_block (entry_block),
      .entry_slot  (entry_slot),
      .entry_error (entry_error),
      .entry_run   (entry_run),
      .ring_head   (ring_head),
      .pop_valid   (pop_valid),
      .pop_ring    (pop_ring),
      .ring_hold   (ring_hold),
      .ring_short  (ring_short),
      .launch_ok   (cfg.launch_enable),
      .rsv_valid   (page.rsv_valid),
      .rsv_class   (page.rsv_class),
      .rsv_pages   (page.rsv_pages),
      .rsv_timed   (page.rsv_timed),
      .rsv_ready   (page.rsv_ready),
      .room_pages  (page.room_pages),
      .room_record (page.room_record),
      .pf_rd_en    (pf_rd_en),
      .pf_rd_addr  (pf_rd_addr),
      .pf_rd_data  (pf_rd_data),
      .inline_valid(inline_push),
      .inline_data (inline_push_data),
      .inline_level(inline_level),
      .cmd_level   (cmd_level),
      .free_level  (free_level),
      .cmd_push    (cmd_push),
      .desc_valid  (desc_valid),
      .desc        (desc),
      .desc_ring   (desc_ring),
      .desc_index  (desc_index),
      .desc_error  (desc_error),
      .data_error  (data_error),
      .desc_pages  (desc_pages)
  );

  ul_txdma_ram_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(INLINE_FIFO_DEPTH)
  ) u_inline_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (inline_push),
      .in_ready (inline_in_ready),
      .in_data  (inline_push_data),
      .out_valid(inline_valid),
      .out_ready(inline_pop),
      .out_data (inline_data),
      .level    (inline_level)
  );

  ul_txdma_decode u_decode (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .desc_valid(desc_valid),
      .desc      (desc),
      .desc_ring (desc_ring),
      .desc_index(desc_index),
      .desc_error(desc_error),
      .data_error(data_error),
      .desc_pages(desc_pages),
      .cmd_valid (cmd_push),
      .cmd       (cmd_in)
  );

  // Send gather frames to the read split and the rest straight to the drain
  assign gather_push = cmd_push && (cmd_in.kind == KIND_GATHER);
  assign free_push = cmd_push && (cmd_in.kind != KIND_GATHER);
  assign free_in.info = '{
          ring: cmd_in.ring,
          frame: cmd_in.frame,
          rsv_pages: cmd_in.rsv_pages,
          mark: cmd_in.mark
      };
  assign free_in.kind = ((cmd_in.kind == KIND_INLINE) && (cmd_in.inline_bytes != '0))
                      ? ORDER_INLINE : ORDER_RECORD;
  assign free_in.inline_bytes = cmd_in.inline_bytes;
  assign free_in.discard = (cmd_in.frame.status != TX_ST_OK);

  ul_txdma_ram_fifo #(
      .WIDTH($bits(free_frame_t)),
      .DEPTH(FREE_FIFO_DEPTH)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (free_push),
      .in_ready (free_in_ready),
      .in_data  (free_in),
      .out_valid(free_valid),
      .out_ready(free_pop),
      .out_data (free_head),
      .level    (free_level)
  );

  ul_fifo #(
      .WIDTH($bits(frame_cmd_t)),
      .DEPTH(CMD_FIFO_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (gather_push),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_in),
      .out_valid(cmd_valid),
      .out_ready(cmd_pop),
      .out_data (cmd),
      .level    (cmd_level)
  );

  // Read split
  ul_txdma_issue u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .cmd_valid (cmd_valid),
      .cmd       (cmd),
      .cmd_pop   (cmd_pop),
      .info_valid(info_push),
      .info      (info_in),
      .info_ready(info_in_ready),
      .step_valid(step_valid),
      .step_addr (step_addr),
      .step      (step),
      .step_ready(step_ready)
  );

  ul_txdma_ram_fifo #(
      .WIDTH($bits(frame_info_t)),
      .DEPTH(INFO_FIFO_DEPTH)
  ) u_info_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (info_push),
      .in_ready (info_in_ready),
      .in_data  (info_in),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data (info),
      // The info FIFO is bounded by its own handshake, so its level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // AXI reads
  ul_txdma_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .issue_enable     (read_enable),
      .pf_valid         (pf_valid),
      .pf_addr          (pf_addr),
      .pf_entries       (pf_entries),
      .pf_block         (pf_block),
      .pf_urgent        (pf_urgent),
      .pf_accept        (pf_accept),
      .step_valid       (step_valid),
      .step_addr        (step_addr),
      .step             (step),
      .step_ready       (step_ready),
      .ar_valid         (axi.ar_valid),
      .ar_id            (axi.ar_id),
      .ar_addr          (axi.ar_addr),
      .ar_len           (axi.ar_len),
      .ar_ready         (axi.ar_ready),
      .r_valid          (axi.r_valid),
      .r_id             (axi.r_id),
      .r_data           (axi.r_data),
      .r_resp           (axi.r_resp),
      .r_last           (axi.r_last),
      .r_ready          (axi.r_ready),
      .fill_valid       (fill_valid),
      .fill_block       (fill_block),
      .fail_valid       (fail_valid),
      .fail_block       (fail_block),
      .fail_slot        (fail_slot),
      .pf_wr_en         (pf_wr_en),
      .pf_wr_addr       (pf_wr_addr),
      .pf_wr_data       (pf_wr_data),
      .stage_wr_en      (stage_wr_en),
      .stage_wr_addr    (stage_wr_addr),
      .stage_wr_data    (stage_wr_data),
      .order_valid      (order_valid),
      .order_head       (order_head),
      .order_received   (order_received),
      .order_error      (order_error),
      .order_frame_ready(order_frame_ready),
      .order_pop        (order_pop),
      .stage_release    (stage_release),
      .bus_error        (read_bus_error),
      .outstanding      (reads_outstanding)
  );

  ul_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(STAGE_DEPTH)
  ) u_staging (
      .clk    (clk),
      .wr_en  (stage_wr_en),
      .wr_addr(stage_wr_addr),
      .wr_data(stage_wr_data),
      .rd_en  (stage_rd_en),
      .rd_addr(stage_rd_addr),
      .rd_data(stage_rd_data)
  );

  // Drain and realign
  ul_txdma_drain u_drain (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .order_valid      (order_valid),
      .order_head       (order_head),
      .order_received   (order_received),
      .order_error      (order_error),
      .order_frame_ready(order_frame_ready),
      .order_pop        (order_pop),
      .stage_release    (stage_release),
      .gather_valid     (info_valid),
      .gather_info      (info),
      .gather_pop       (info_pop),
      .free_valid       (free_valid),
      .free_head        (free_head),
      .free_pop         (free_pop),
      .stage_rd_en      (stage_rd_en),
      .stage_rd_addr    (stage_rd_addr),
      .stage_rd_data    (stage_rd_data),
      .inline_valid     (inline_valid),
      .inline_data      (inline_data),
      .inline_pop       (inline_pop),
      .chunk_valid      (chunk_valid),
      .chunk            (chunk),
      .chunk_pop        (chunk_pop),
      .info_valid       (merged_valid),
      .info             (merged_info),
      .info_pop         (merged_pop)
  );

  ul_txdma_align u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .chunk_valid (chunk_valid),
      .chunk       (chunk),
      .chunk_pop   (chunk_pop),
      .info_valid  (merged_valid),
      .info        (merged_info),
      .info_pop    (merged_pop),
      .wr_valid    (page.wr_valid),
      .wr_class    (page.wr_class),
      .wr_data     (page.wr_data),
      .wr_ready    (page.wr_ready),
      .fr_valid    (page.fr_valid),
      .fr_class    (page.fr_class),
      .fr          (page.fr),
      .fr_rsv_pages(page.fr_rsv_pages),
      .fr_ready    (page.fr_ready)
  );

  // Completion ring
  ul_txdma_cpl u_cpl (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .issue_enable(write_enable),
      .ring_base   (cfg.txc_base),
      .ring_size   (cfg.txc_size),
      .ring_head   (cfg.txc_head),
      .coalesce    (cfg.txc_coalesce),
      .ring_tail   (cfg.txc_tail),
      .ring_busy   (cfg.txc_busy),
      .rec_valid   (tx_cpl.valid),
      .rec         (tx_cpl.rec),
      .rec_ready   (tx_cpl.ready),
      .aw_valid    (axi.aw_valid),
      .aw_id       (axi.aw_id),
      .aw_addr     (axi.aw_addr),
      .aw_len      (axi.aw_len),
      .aw_ready    (axi.aw_ready),
      .w_valid     (axi.w_valid),
      .w_data      (axi.w_data),
      .w_strb      (axi.w_strb),
      .w_last      (axi.w_last),
      .w_ready     (axi.w_ready),
      .b_valid     (axi.b_valid),
      .b_id        (axi.b_id),
      .b_resp      (axi.b_resp),
      .b_ready     (axi.b_ready),
      .ev_cpl      (cfg.ev_tx_cpl),
      .ev_ring_full(cfg.ev_tx_cpl_ring_full),
      .bus_error   (write_bus_error),
      .outstanding (writes_outstanding)
  );

  // Report errors and idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.ev_tx_bus_error <= 1'b0;
      cfg.txdma_idle <= 1'b1;
    end else begin
      cfg.ev_tx_bus_error <= read_bus_error || write_bus_error;
      cfg.txdma_idle <= !reads_outstanding && !writes_outstanding;
    end
  end

endmodule
