// Receive DMA internal types

package ul_rxdma_pkg;
  import ul_pkg::*;

  // Write combining, 256-byte windows of 16-byte beats
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned WC_BEATS = AXI_MAX_BURST_BYTES / BEAT_BYTES;
  localparam int unsigned WC_BEAT_W = $clog2(WC_BEATS);
  localparam int unsigned WC_BUFS = 2;
  localparam int unsigned WC_ADDR_W = RX_RING_W + 1 + 1 + WC_BEAT_W;
  localparam int unsigned WC_DEPTH = 1 << WC_ADDR_W;
  localparam int unsigned WC_BASE_W = AXI_ADDR_W - 8;
  localparam int unsigned BYTE_CNT_W = $clog2(BEAT_BYTES + 1);
  localparam int unsigned RECS_PER_BURST = AXI_MAX_BURST_BYTES / RX_CPL_BYTES;
  localparam int unsigned REC_CNT_W = $clog2(RECS_PER_BURST + 1);

  // Frames between placement and completion, per ring
  localparam int unsigned PEND_DEPTH = 64;
  localparam int unsigned PEND_W = $clog2(PEND_DEPTH);
  localparam int unsigned SEQ_W = PEND_W + 1;
  localparam int unsigned PAYLOAD_ADDR_W = RX_RING_W + PEND_W;
  localparam int unsigned PAYLOAD_DEPTH = 1 << PAYLOAD_ADDR_W;

  // Buffer descriptors prefetched per ring, one read in flight per ring
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_LEVEL_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned DESC_ID_BASE = 16;

  // Frame geometry
  localparam int unsigned LINE_CNT_W = FRAME_LEN_W - 5 + 1;
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - 5;
  localparam int unsigned LINE_BYTE_W = 6;
  localparam int unsigned BUF_OFF_W = 17;
  localparam int unsigned SLOT_BYTES = 64;

  // Write IDs
  localparam int unsigned WR_IDS = RX_WRITE_IDS;
  localparam int unsigned WR_ID_W = $clog2(WR_IDS);

  typedef enum logic [1:0] {
    WIN_FREE   = 2'd0,
    WIN_FILL   = 2'd1,
    WIN_CLOSED = 2'd2,
    WIN_BUSY   = 2'd3
  } win_state_e;

  // Work for the frame buffer reader, in record order
  typedef struct packed {
    logic                    skip;
    logic [RX_RING_W-1:0]    ring;
    logic [SEQ_W-1:0]        seq;
    logic [LINE_ADDR_W-1:0]  line_addr;
    logic [FRAME_LEN_W-1:0]  length;
    logic [LINE_CNT_W-1:0]   lines;
    logic [RXBUF_LINE_W-1:0] start_line;
    logic [RXBUF_LINE_W:0]   free_end;
  } job_t;

  // One frame buffer line on its way into write combining
  typedef struct packed {
    logic [RX_RING_W-1:0]   ring;
    logic [SEQ_W-1:0]       seq;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [LINE_BYTE_W-1:0] bytes;
    logic                   last;
  } line_tag_t;

  // Data window: host range and the frames with bytes in it
  typedef struct packed {
    logic [WC_BASE_W-1:0] base;
    logic [WC_BEAT_W-1:0] low;
    logic [WC_BEAT_W:0]   high;
    logic [SEQ_W-1:0]     first_frame;
    logic [SEQ_W-1:0]     last_frame;
    logic                 last_ends;
  } dwin_t;

  // Record window: run of completion ring slots
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [REC_CNT_W-1:0]  count;
    logic [RING_IDX_W-1:0] next_index;
  } rwin_t;

  // What a write carries until it retires
  typedef struct packed {
    logic                  is_record;
    logic [SEQ_W-1:0]      first_frame;
    logic [SEQ_W-1:0]      last_frame;
    logic                  last_ends;
    logic [RING_IDX_W-1:0] next_index;
  } wr_meta_t;

  // Burst for the W engine
  typedef struct packed {
    logic [RX_RING_W-1:0] ring;
    logic                 is_record;
    logic                 buffer;
    logic [WC_BEAT_W-1:0] low;
    logic [WC_BEAT_W-1:0] last_beat;
  } wjob_t;

  // Retirement of one write, per ring
  typedef struct packed {
    logic                  valid;
    logic                  error;
    logic [SEQ_W-1:0]      first_frame;
    logic [SEQ_W-1:0]      last_frame;
    logic                  last_ends;
    logic [RING_IDX_W-1:0] next_index;
  } retire_t;

  // Prefetched buffer descriptor
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [31:0]           length;
    logic [RING_IDX_W-1:0] index;
  } bufdesc_t;

endpackage
