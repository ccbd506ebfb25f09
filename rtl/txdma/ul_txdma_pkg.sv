// TX DMA internal definitions

package ul_txdma_pkg;
  import ul_pkg::*;

  // Bytes in one AXI beat and in one ring entry
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEATS_PER_ENTRY = TX_DESC_BYTES / BEAT_BYTES;
  localparam int unsigned BEAT_IN_ENTRY_W = 2;
  localparam int unsigned BEAT_OFFSET_W = 4;
  localparam int unsigned BEAT_COUNT_W = 5;

  // Descriptor prefetch store, blocks of four entries
  localparam int unsigned PF_BLOCKS = 32;
  localparam int unsigned PF_BLOCK_W = 5;
  localparam int unsigned PF_BLOCK_ENTRIES = 4;
  localparam int unsigned PF_ENTRY_W = 2;
  localparam int unsigned PF_ENTRY_COUNT_W = 3;
  localparam int unsigned PF_DEPTH = PF_BLOCKS * PF_BLOCK_ENTRIES * BEATS_PER_ENTRY;
  localparam int unsigned PF_ADDR_W = $clog2(PF_DEPTH);
  localparam int unsigned RING_QUEUE_DEPTH = 32;
  localparam int unsigned RING_QUEUE_W = 5;

  // Read staging, 8 KB circular
  localparam int unsigned STAGE_DEPTH = 512;
  localparam int unsigned STAGE_ADDR_W = 9;
  localparam int unsigned STAGE_LEVEL_W = 10;

  // Read order queue between issue and drain
  localparam int unsigned ORDER_DEPTH = 64;
  localparam int unsigned ORDER_W = 6;

  // Read IDs, prefetch and data share 0..15
  localparam int unsigned READ_ID_W = 4;

  // Read issue paced to one R beat a cycle, with a burst allowance of four full reads
  localparam int unsigned PACE_BURST = 64;
  localparam int unsigned PACE_W = 8;

  // Completion write IDs 16..31, bursts of up to eight records
  localparam int unsigned WRITE_ID_W = 4;
  localparam int unsigned CPL_BURST_MAX = 8;
  localparam int unsigned CPL_BEATS = TX_CPL_BYTES / BEAT_BYTES;
  localparam int unsigned CPL_FIFO_DEPTH = 16;
  localparam int unsigned COALESCE_W = 16;

  // Frame commands and queues
  localparam int unsigned MAX_BUFFERS = 4;
  localparam int unsigned BUF_INDEX_W = 2;
  localparam int unsigned INLINE_BYTES_W = 8;
  // Inline beats, commands and frame records are sized to run one read round trip ahead of the
  // in-order drain, so gather reads still in flight do not stall the parser
  localparam int unsigned INLINE_FIFO_DEPTH = 256;
  localparam int unsigned CMD_FIFO_DEPTH = 8;
  localparam int unsigned INFO_FIFO_DEPTH = 32;
  localparam int unsigned FREE_FIFO_DEPTH = 64;
  localparam int unsigned MERGE_INFO_DEPTH = 8;
  // Frames of one class counted per stream, wide enough for every frame in flight
  localparam int unsigned ORDER_MARK_W = 7;
  localparam int unsigned CHUNK_BYTES_W = 5;

  // Launch time check and conversion
  localparam logic [31:0] NS_PER_SEC = 32'd1_000_000_000;
  localparam int unsigned SEC_PART_W = 11;
  localparam int unsigned DESC_SUM_W = 18;

  typedef enum logic [1:0] {
    KIND_GATHER = 2'd0,
    KIND_INLINE = 2'd1,
    KIND_RECORD = 2'd2
  } frame_kind_e;

  typedef enum logic [1:0] {
    ORDER_READ   = 2'd0,
    ORDER_INLINE = 2'd1,
    ORDER_RECORD = 2'd2
  } order_kind_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [15:0]           len;
  } tx_buf_t;

  // Decoded descriptor, one per frame
  typedef struct packed {
    frame_kind_e               kind;
    logic [CLASS_W-1:0]        ring;
    tx_frame_t                 frame;
    logic [INLINE_BYTES_W-1:0] inline_bytes;
    logic [BUF_INDEX_W:0]      num_buffers;
    tx_buf_t [MAX_BUFFERS-1:0] buffers;
    logic [PAGE_COUNT_W-1:0]   rsv_pages;
    logic [ORDER_MARK_W-1:0]   mark;
  } frame_cmd_t;

  // Frame record waiting for its last line. The mark counts the frames of the same class in
  // the other stream that entered before this one and must start draining first.
  typedef struct packed {
    logic [CLASS_W-1:0]      ring;
    tx_frame_t               frame;
    logic [PAGE_COUNT_W-1:0] rsv_pages;
    logic [ORDER_MARK_W-1:0] mark;
  } frame_info_t;

  // Read or data-free step of the ordered frame stream
  typedef struct packed {
    order_kind_e               kind;
    logic [BEAT_COUNT_W-1:0]   beats;
    logic [BEAT_OFFSET_W-1:0]  first_offset;
    logic [BEAT_OFFSET_W-1:0]  last_byte;
    logic                      buf_first;
    logic                      buf_last;
    logic                      frame_last;
    logic [INLINE_BYTES_W-1:0] inline_bytes;
    logic                      discard;
  } order_t;

  // Inline frame or error record, which needs no data read
  typedef struct packed {
    frame_info_t               info;
    order_kind_e               kind;
    logic [INLINE_BYTES_W-1:0] inline_bytes;
    logic                      discard;
  } free_frame_t;

  // Right-aligned chunk of frame bytes for the realigner
  typedef struct packed {
    logic [AXI_DATA_W-1:0]    data;
    logic [CHUNK_BYTES_W-1:0] bytes;
    logic                     frame_last;
    logic                     discard;
    logic                     error;
  } chunk_t;

  // Check a descriptor against the malformed list. Admission and decode share it, so a frame
  // that completes as DESC_ERROR never holds pages.
  // The addresses, cookie and launch fraction take no part in the check
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic desc_malformed(tx_desc_t desc);
    logic                  inline_frame;
    logic                  bad_buffers;
    logic                  bad_inline;
    logic                  bad_sum;
    logic                  bad_length;
    logic                  bad_sc;
    logic                  bad_launch;
    logic [DESC_SUM_W-1:0] sum;

    inline_frame = desc.flags[TXD_FLAG_INLINE] && (desc.num_buffers == '0);
    bad_buffers = ((desc.num_buffers == '0) && !desc.flags[TXD_FLAG_INLINE])
                || (desc.num_buffers > 8'(MAX_BUFFERS));
    bad_inline = desc.flags[TXD_FLAG_INLINE] && (desc.frame_len > 16'(INLINE_MAX));

    // Add the lengths of the buffers in use
    sum = DESC_SUM_W'(desc.buf0_len);
    if (desc.num_buffers > 8'd1) begin
      sum = sum + DESC_SUM_W'(desc.buf1_len);
    end
    if (desc.num_buffers > 8'd2) begin
      sum = sum + DESC_SUM_W'(desc.buf2_len);
    end
    if (desc.num_buffers > 8'd3) begin
      sum = sum + DESC_SUM_W'(desc.buf3_len);
    end
    bad_sum = !inline_frame && (sum != DESC_SUM_W'(desc.frame_len));

    bad_length = (desc.frame_len < 16'(FRAME_MIN)) || (desc.frame_len > 16'(FRAME_MAX));
    bad_sc = (desc.sc >= 8'(TX_SCS));
    bad_launch = desc.flags[TXD_FLAG_LAUNCH]
               && ((desc.launch_sec[63:TIME_SEC_LIMIT_W] != '0) || (desc.launch_ns >= NS_PER_SEC));
    return bad_buffers || bad_inline || bad_sum || bad_length || bad_sc || bad_launch;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
