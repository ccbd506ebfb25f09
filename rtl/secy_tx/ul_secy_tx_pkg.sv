// Transmit SecY types

package ul_secy_tx_pkg;
  import ul_pkg::*;

  localparam int unsigned FRAME_IDS = 4;
  localparam int unsigned FRAME_ID_W = 2;
  localparam int unsigned WORD_INDEX_W = 8;
  localparam int unsigned BLOCK_COUNT_W = 8;
  localparam int unsigned LEN_BITS_W = 14;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned BLOCK_BYTES = 16;
  localparam int unsigned SECTAG_MAX_BYTES = SECTAG_BYTES + SCI_BYTES;

  // Cycles between a stage and the XGMII pins, in the 10 Gb/s phase pattern
  localparam int unsigned PHASE_W = 3;

  // Frame in flight, written in the release cycle
  typedef struct packed {
    logic                          macsec;
    logic                          include_sci;
    logic                          lane4;
    logic                          ctx;
    logic [FRAME_LEN_W-1:0]        frame_len;
    logic [FRAME_LEN_W-1:0]        aad_len;
    logic [FRAME_LEN_W-1:0]        end_pos;
    logic [FRAME_LEN_W-1:0]        out_len;
    logic [WORD_INDEX_W-1:0]       last_word;
    logic [BLOCK_COUNT_W-1:0]      aad_blocks;
    logic [BLOCK_COUNT_W-1:0]      cipher_blocks;
    logic [8*SECTAG_MAX_BYTES-1:0] sectag;
  } frame_info_t;

  // Frame word on the conveyor, byte 0 in data[7:0]
  typedef struct packed {
    logic                    valid;
    logic [FRAME_ID_W-1:0]   id;
    logic [WORD_INDEX_W-1:0] index;
    logic [63:0]             data;
  } stream_word_t;

  // GHASH block queued for the engine
  typedef struct packed {
    logic                  ctx;
    logic                  first;
    logic                  last;
    logic [LEN_BITS_W-1:0] len_a_bits;
    logic [LEN_BITS_W-1:0] len_c_bits;
    logic [BLOCK_W-1:0]    data;
  } gh_block_t;

  // Word enable of a stage that reaches the pins ahead cycles later
  function automatic logic slot_ahead(logic rate_10g, logic [PHASE_W-1:0] phase,
                                      int unsigned ahead);
    logic [PHASE_W:0] future;
    future = {1'b0, phase} + (PHASE_W + 1)'(ahead % PHASE10_MOD);
    if (future >= (PHASE_W + 1)'(PHASE10_MOD)) begin
      future = future - (PHASE_W + 1)'(PHASE10_MOD);
    end
    return !rate_10g || (future == '0) || (future == (PHASE_W + 1)'(2));
  endfunction

  // Engine block order: first byte of the block in bits [127:120]
  function automatic logic [BLOCK_W-1:0] to_engine_order(logic [BLOCK_W-1:0] bytes_le);
    logic [BLOCK_W-1:0] swapped;
    for (int i = 0; i < BLOCK_BYTES; i++) begin
      swapped[8*(BLOCK_BYTES-1-i)+:8] = bytes_le[8*i+:8];
    end
    return swapped;
  endfunction

endpackage
