// ul_secy_rx internal types

package ul_secy_rx_pkg;
  import ul_pkg::*;

  localparam int unsigned FRAMES = 8;
  localparam int unsigned SEQ_W = 3;
  localparam int unsigned WORD_INDEX_W = 9;
  localparam int unsigned AAD_W = 7;
  localparam int unsigned SA_INDEX_W = 6;
  localparam int unsigned CRYPTO_COUNT_W = 8;

  // Destination and source address ahead of the SecTAG
  localparam int unsigned ADDR_BYTES = 12;

  // Frame state written at SecTAG parse
  typedef struct packed {
    logic                      macsec;
    logic                      tag_ok;
    logic                      sc_hit;
    logic [RX_SC_W-1:0]        sc;
    logic [AN_W-1:0]           an;
    logic                      tci_e;
    logic                      tci_c;
    logic [5:0]                short_length;
    logic [31:0]               wire_pn;
    logic                      with_sci;
    logic [AAD_W-1:0]          aad_bytes;
    logic                      usable;
    suite_e                    suite;
    logic [SA_GEN_W-1:0]       generation;
    logic                      crypto;
    logic                      ctx;
    logic [CRYPTO_COUNT_W-1:0] crypto_index;
    logic [63:0]               full_pn;
  } parse_t;

  // Frame state written at the last word
  typedef struct packed {
    logic [FRAME_LEN_W-1:0] length;
    logic                   fcs_error;
    logic                   len_error;
    logic                   code_error;
  } tail_t;

  // Frame state written by the decrypt stage
  typedef struct packed {
    logic [RXBUF_LINE_W-1:0] start_line;
    logic [FRAME_LEN_W-1:0]  out_length;
    logic                    ptp;
    logic                    vlan;
    logic [2:0]              pcp;
    logic [127:0]            icv;
  } result_t;

  // Word in the elastic delay
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             first;
    logic             last;
    logic [63:0]      data;
  } word_t;

  // GHASH block waiting for the engine
  typedef struct packed {
    logic                      ctx;
    logic                      first;
    logic                      last;
    logic [CRYPTO_COUNT_W-1:0] crypto_index;
    logic [13:0]               len_a_bits;
    logic [13:0]               len_c_bits;
    logic [127:0]              data;
  } gh_block_t;

  // Engine blocks carry byte 0 in the top bits, frame words in the low bits
  function automatic logic [63:0] swap_bytes64(logic [63:0] value);
    logic [63:0] result;
    for (int i = 0; i < 8; i++) begin
      result[8*i+:8] = value[8*(7-i)+:8];
    end
    return result;
  endfunction

  // Pack 16 bytes into an engine block, byte 0 in the top bits
  function automatic logic [127:0] to_block(logic [7:0] bytes[16]);
    logic [127:0] block;
    for (int i = 0; i < 16; i++) begin
      block[127-8*i-:8] = bytes[i];
    end
    return block;
  endfunction

endpackage
