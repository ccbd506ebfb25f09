// Ulundi-TSN shared definitions

package ul_pkg;

  // Clock and rate
  localparam int unsigned CLK_PERIOD_PS = 2560;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned PHASE10_MOD = 5;

  // Release-to-SFD latency in cycles, read back from TX_LATENCY
  localparam int unsigned TX_LATENCY = 26;

  // Scheduler pipeline depth, so time ahead leads time now by AHEAD_CYCLES
  localparam int unsigned SCHED_DEPTH = 7;
  localparam int unsigned AHEAD_CYCLES = TX_LATENCY + SCHED_DEPTH;

  // Time formats
  localparam int unsigned SEC_W = 48;
  localparam int unsigned NS_W = 30;
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned FLAT_NS_W = 64;
  localparam int unsigned INCR_NS_W = 8;
  localparam int unsigned INCR_W = INCR_NS_W + FRAC_W;

  // Nominal increment 2.56 ns as {ns, fraction}
  localparam logic [INCR_W-1:0] INCR_NOMINAL = {8'd2, 32'h8F5C_28F6};

  // Increment range, the ADJ_PPB values of -1,000,000 and +1,000,000
  localparam logic [INCR_W-1:0] INCR_LOWEST = {8'd2, 32'h8EB4_634A};
  localparam logic [INCR_W-1:0] INCR_HIGHEST = {8'd2, 32'h9003_EEA2};

  // Increment that frame spans and gate checks assume, one unit above the highest one accepted
  localparam longint unsigned INCR_BOUND = longint'(INCR_HIGHEST) + 1;

  // Nanoseconds left in a forward slew, as the scheduler sees them
  localparam int unsigned SLEW_LEFT_W = 16;

  // Launch and base times beyond this many seconds are refused
  localparam int unsigned TIME_SEC_LIMIT_W = 33;

  typedef struct packed {
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } ptp_time_t;

  typedef struct packed {
    logic [FLAT_NS_W-1:0] ns;
    logic [FRAC_W-1:0]    frac;
  } flat_time_t;

  // AXI4 manager
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam int unsigned AXI_MAX_BURST_BYTES = 256;
  localparam int unsigned AXI_BOUNDARY_BYTES = 4096;

  // Each DMA sees 5-bit IDs, the arbiter adds the top bit (0 TX, 1 RX)
  localparam int unsigned DMA_ID_W = AXI_ID_W - 1;
  localparam int unsigned TX_READ_IDS = 16;
  localparam int unsigned RX_WRITE_IDS = 16;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // AXI4-Lite subordinate
  localparam int unsigned CSR_ADDR_W = 16;
  localparam int unsigned CSR_DATA_W = 32;

  // Transmit classes, SCs and SAs
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned NUM_AN = 4;
  localparam int unsigned AN_W = 2;
  localparam int unsigned TX_SCS = 8;
  localparam int unsigned TX_SC_W = 3;
  localparam int unsigned DESC_SC_W = 8;
  localparam int unsigned RX_SCS = 16;
  localparam int unsigned RX_SC_W = 4;
  localparam int unsigned TX_SAS = TX_SCS * NUM_AN;
  localparam int unsigned RX_SAS = RX_SCS * NUM_AN;
  localparam int unsigned KEY_SLOTS = TX_SAS + RX_SAS;
  localparam int unsigned KEY_SLOT_W = 7;
  localparam int unsigned RX_SLOT_BASE = TX_SAS;
  localparam int unsigned SA_GEN_W = 4;

  // Frame sizes in bytes, FCS not included
  localparam int unsigned FRAME_MIN = 60;
  localparam int unsigned FRAME_MAX = 1996;
  localparam int unsigned FRAME_LEN_W = 12;
  localparam int unsigned INLINE_MAX = 192;
  localparam int unsigned SECTAG_BYTES = 8;
  localparam int unsigned SCI_BYTES = 8;
  localparam int unsigned ICV_BYTES = 16;
  localparam int unsigned FCS_BYTES = 4;
  localparam int unsigned PREAMBLE_BYTES = 8;
  localparam int unsigned GAP_BYTES = 12;
  localparam int unsigned WIRE_LEN_W = 12;
  localparam int unsigned MACSEC_ETHERTYPE = 16'h88E5;
  localparam int unsigned PTP_ETHERTYPE = 16'h88F7;
  localparam int unsigned VLAN_ETHERTYPE = 16'h8100;

  // Cipher suites
  typedef enum logic [1:0] {
    SUITE_GCM_AES_128 = 2'd0,
    SUITE_GCM_AES_256 = 2'd1,
    SUITE_XPN_128     = 2'd2,
    SUITE_XPN_256     = 2'd3
  } suite_e;

  function automatic logic suite_is_xpn(suite_e suite);
    return suite[1];
  endfunction

  function automatic logic suite_is_256(suite_e suite);
    return suite[0];
  endfunction

  // Confidentiality offset
  typedef enum logic [1:0] {
    OFFSET_0  = 2'd0,
    OFFSET_30 = 2'd1,
    OFFSET_50 = 2'd2
  } conf_offset_e;

  // validateFrames
  typedef enum logic [1:0] {
    VALIDATE_DISABLED = 2'd0,
    VALIDATE_CHECK    = 2'd1,
    VALIDATE_STRICT   = 2'd2
  } validate_e;

  // TX completion status
  typedef enum logic [3:0] {
    TX_ST_OK         = 4'd0,
    TX_ST_LATE       = 4'd1,
    TX_ST_GATE       = 4'd2,
    TX_ST_TOO_LONG   = 4'd3,
    TX_ST_NO_SA      = 4'd4,
    TX_ST_BUS_ERROR  = 4'd5,
    TX_ST_DESC_ERROR = 4'd6,
    TX_ST_ABORTED    = 4'd7
  } tx_status_e;

  // Frame preemption, IEEE Std 802.3 clause 99: mPacket kinds and delimiters
  typedef enum logic [2:0] {
    MP_EXPRESS = 3'd0,
    MP_START   = 3'd1,
    MP_CONT    = 3'd2,
    MP_VERIFY  = 3'd3,
    MP_RESPOND = 3'd4
  } mp_kind_e;

  localparam int unsigned FRAME_CNT_W = 2;
  localparam int unsigned FRAG_CNT_W = 2;
  localparam int unsigned ADD_FRAG_W = 2;
  localparam logic [7:0] SMD_E = 8'hD5;
  localparam logic [7:0] SMD_V = 8'h07;
  localparam logic [7:0] SMD_R = 8'h19;
  localparam logic [3:0][7:0] SMD_S = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [3:0][7:0] SMD_C = {8'h2A, 8'h9E, 8'h52, 8'h61};
  localparam logic [3:0][7:0] FRAG_CNT_CODE = {8'hB3, 8'h7F, 8'h4C, 8'hE6};

  // The mCRC is the FCS of the mData so far with these bits inverted, byte 0 in bits [7:0]
  localparam logic [31:0] MCRC_INVERT = 32'h0000_FFFF;
  localparam int unsigned MCRC_BYTES = 4;

  // Cut rule: mData of a non-final fragment at least FRAG_MIN_BYTES + FRAG_STEP_BYTES x
  // addFragSize, at least FRAG_TAIL_BYTES of the frame (ICV and FCS included) after the cut
  localparam int unsigned FRAG_MIN_BYTES = 60;
  localparam int unsigned FRAG_STEP_BYTES = 64;
  localparam int unsigned FRAG_TAIL_BYTES = 64;
  localparam int unsigned CUT_ALIGN_BYTES = 16;
  localparam int unsigned VERIFY_MDATA_BYTES = 60;

  // Cycles from the decision slot of a boundary to the cut command of ul_txsched_cut
  localparam int unsigned CUT_DELAY = 3;

  // Transmit engine contexts: two for alternating frames, one more for a suspended frame
  localparam int unsigned TX_CTX_W = 2;
  localparam int unsigned TX_CONTEXTS = 3;

  localparam int unsigned OVERTAKE_W = 16;
  localparam int unsigned VERIFY_TIME_W = 8;
  localparam int unsigned VERIFY_TIME_MAX_MS = 128;
  localparam int unsigned VERIFY_TIME_RESET_MS = 10;

  // MAC merge verification status
  typedef enum logic [2:0] {
    MM_VERIFY_INITIAL   = 3'd0,
    MM_VERIFY_VERIFYING = 3'd1,
    MM_VERIFY_SUCCEEDED = 3'd2,
    MM_VERIFY_FAILED    = 3'd3,
    MM_VERIFY_DISABLED  = 3'd4
  } mm_verify_e;

  // RX verdicts, one per delivered or discarded frame
  typedef enum logic [3:0] {
    RX_V_OK           = 4'd0,
    RX_V_UNCHECKED    = 4'd1,
    RX_V_DELAYED      = 4'd2,
    RX_V_LATE         = 4'd3,
    RX_V_INVALID      = 4'd4,
    RX_V_NOT_VALID    = 4'd5,
    RX_V_NO_SA        = 4'd6,
    RX_V_UNUSED_SA    = 4'd7,
    RX_V_NOT_USING_SA = 4'd8,
    RX_V_UNTAGGED     = 4'd9,
    RX_V_NO_TAG       = 4'd10,
    RX_V_BAD_TAG      = 4'd11,
    RX_V_OVERRUN      = 4'd12,
    RX_V_MAC_ERROR    = 4'd13
  } rx_verdict_e;

  // TX descriptor flags
  localparam int unsigned TXD_FLAG_LAUNCH = 0;
  localparam int unsigned TXD_FLAG_MACSEC = 1;
  localparam int unsigned TXD_FLAG_INLINE = 2;

  // TX descriptor, 64 bytes, byte 0 in bits [7:0]
  typedef struct packed {
    logic [31:0] launch_frac;
    logic [31:0] launch_ns;
    logic [63:0] launch_sec;
    logic [15:0] cookie;
    logic [7:0]  reserved_2d;
    logic [7:0]  sc;
    logic [7:0]  flags;
    logic [7:0]  num_buffers;
    logic [15:0] frame_len;
    logic [15:0] buf3_len;
    logic [15:0] buf2_len;
    logic [15:0] buf1_len;
    logic [15:0] buf0_len;
    logic [63:0] buf3_addr;
    logic [63:0] buf2_addr;
    logic [63:0] buf1_addr;
    logic [63:0] buf0_addr;
  } tx_desc_t;

  // TX completion record, 32 bytes
  typedef struct packed {
    logic [31:0] ts_frac;
    logic [31:0] ts_ns;
    logic [63:0] ts_sec;
    logic [63:0] pn;
    logic [15:0] cookie;
    logic [15:0] desc_index;
    logic [7:0]  an;
    logic [7:0]  sc;
    logic [7:0]  ring;
    logic [7:0]  status;
  } tx_cpl_t;

  // RX buffer descriptor, 16 bytes
  typedef struct packed {
    logic [31:0] reserved_0c;
    logic [31:0] buf_len;
    logic [63:0] buf_addr;
  } rx_bufdesc_t;

  // RX completion flags
  localparam int unsigned RXC_FLAG_PTP = 0;
  localparam int unsigned RXC_FLAG_VLAN = 1;
  localparam int unsigned RXC_FLAG_MACSEC = 2;
  localparam int unsigned RXC_FLAG_DECRYPTED = 3;
  localparam int unsigned RXC_FLAG_BUS_ERROR = 4;

  // RX completion record, 32 bytes
  typedef struct packed {
    logic [31:0] ts_frac;
    logic [31:0] ts_ns;
    logic [63:0] ts_sec;
    logic [31:0] pn;
    logic [7:0]  cause;
    logic [7:0]  ring;
    logic [7:0]  an;
    logic [7:0]  sc;
    logic [7:0]  flags;
    logic [7:0]  verdict;
    logic [15:0] length;
    logic [15:0] buf_offset;
    logic [15:0] buf_index;
  } rx_cpl_t;

  localparam int unsigned TX_DESC_BYTES = 64;
  localparam int unsigned TX_CPL_BYTES = 32;
  localparam int unsigned RX_BUFDESC_BYTES = 16;
  localparam int unsigned RX_CPL_BYTES = 32;
  localparam int unsigned RX_RINGS = 4;
  localparam int unsigned RX_RING_W = 2;
  localparam int unsigned RING_IDX_W = 16;

  // SA tables
  typedef struct packed {
    logic            enable;
    logic [AN_W-1:0] encoding_an;
    logic            include_sci;
    logic            end_station;
    logic            scb;
    logic            confidentiality;
    conf_offset_e    offset;
    logic [63:0]     sci;
  } tx_sc_t;

  typedef struct packed {
    logic   in_use;
    suite_e suite;
  } tx_sa_t;

  typedef struct packed {
    logic         enable;
    conf_offset_e offset;
    logic [63:0]  sci;
  } rx_sc_t;

  typedef struct packed {
    logic                in_use;
    suite_e              suite;
    logic [SA_GEN_W-1:0] generation;
  } rx_sa_t;

  // Internal records
  localparam int unsigned LINE_BYTES = 32;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned TXBUF_PAGES = 128;
  localparam int unsigned TXBUF_PAGE_W = 7;
  localparam int unsigned TXBUF_PAGE_BYTES = 256;
  localparam int unsigned PAGE_COUNT_W = 4;
  localparam int unsigned TXBUF_LINES = 1024;
  localparam int unsigned TXBUF_LINE_W = 10;
  localparam int unsigned TXBUF_RESERVED_PAGES = 8;
  localparam int unsigned TXBUF_POOL_PAGES = 64;
  localparam int unsigned TXBUF_HELD_SHARE = 8;
  localparam int unsigned TXBUF_OPEN_SHARE = 32;
  localparam int unsigned TXBUF_POOL_KEEP = 8;
  localparam int unsigned FRAME_PAGES_MAX = 8;
  localparam int unsigned RXBUF_LINES = 1024;
  localparam int unsigned RXBUF_LINE_W = 10;
  localparam int unsigned RXREC_DEPTH = 256;

  // Frame queued in ul_txbuf, status other than OK for error records
  typedef struct packed {
    tx_status_e             status;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic [DESC_SC_W-1:0]   sc;
    logic                   macsec;
    logic                   launch;
    flat_time_t             launch_time;
    logic [15:0]            cookie;
    logic [RING_IDX_W-1:0]  desc_index;
  } tx_frame_t;

  // Head of a class queue as the scheduler sees it. The wire length leaves out the SCI, which
  // the scheduler adds from the SC table of its decision.
  typedef struct packed {
    tx_frame_t             frame;
    logic [WIRE_LEN_W-1:0] wire_len;
  } tx_head_t;

  // Release token, what ul_secy_tx builds the frame from. Every SC and SA setting is taken from
  // the active tables in the decision cycle.
  typedef struct packed {
    logic [CLASS_W-1:0]     class_id;
    logic [TX_SC_W-1:0]     sc;
    logic [AN_W-1:0]        an;
    logic                   macsec;
    logic                   include_sci;
    logic                   lane4;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic                   end_station;
    logic                   scb;
    logic                   confidentiality;
    conf_offset_e           offset;
    logic [63:0]            sci;
    suite_e                 suite;
  } tx_token_t;

  // RX frame record, pushed at verdict commit
  typedef struct packed {
    logic [RXBUF_LINE_W-1:0] start_line;
    logic [FRAME_LEN_W-1:0]  length;
    logic                    discard;
    rx_verdict_e             verdict;
    logic [RX_SC_W-1:0]      sc;
    logic [AN_W-1:0]         an;
    logic [31:0]             pn;
    logic                    macsec;
    logic                    decrypted;
    logic                    ptp;
    logic                    vlan;
    logic [2:0]              pcp;
    ptp_time_t               timestamp;
  } rx_rec_t;

  // Register map, byte addresses on the AXI4-Lite port
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_TX_LATENCY = 16'h0010;
  localparam logic [15:0] REG_MAX_FRAME = 16'h0014;
  localparam logic [15:0] REG_SWEEP_CYCLES = 16'h0018;
  localparam logic [15:0] REG_IRQ_TX_CAUSE = 16'h0020;
  localparam logic [15:0] REG_IRQ_TX_MASK = 16'h0024;
  localparam logic [15:0] REG_IRQ_RX_CAUSE = 16'h0028;
  localparam logic [15:0] REG_IRQ_RX_MASK = 16'h002C;
  localparam logic [15:0] REG_IRQ_SYS_CAUSE = 16'h0030;
  localparam logic [15:0] REG_IRQ_SYS_MASK = 16'h0034;

  localparam logic [31:0] ID_VALUE = 32'h554C_5453;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // REG_CTRL bits
  localparam int unsigned CTRL_TX_ENABLE = 0;
  localparam int unsigned CTRL_RX_ENABLE = 1;
  localparam int unsigned CTRL_RATE_10G = 2;
  localparam int unsigned CTRL_TX_SOFT_RESET = 4;
  localparam int unsigned CTRL_RX_SOFT_RESET = 5;

  // REG_STATUS bits
  localparam int unsigned STATUS_TX_IN_RESET = 0;
  localparam int unsigned STATUS_RX_IN_RESET = 1;
  localparam int unsigned STATUS_SWEEP_BUSY = 2;

  // TX interrupt causes
  localparam int unsigned IRQ_TX_CPL = 0;
  localparam int unsigned IRQ_TX_BUS_ERROR = 1;
  localparam int unsigned IRQ_TX_CPL_RING_FULL = 2;
  // RX interrupt causes
  localparam int unsigned IRQ_RX_CPL = 0;
  localparam int unsigned IRQ_RX_BUS_ERROR = 1;
  localparam int unsigned IRQ_RX_NO_BUFFER = 2;
  localparam int unsigned IRQ_RX_OVERRUN = 3;
  // System interrupt causes
  localparam int unsigned IRQ_SYS_PN_EXHAUSTED = 0;
  localparam int unsigned IRQ_SYS_GCL_CANCEL = 1;
  localparam int unsigned IRQ_SYS_GCL_ERROR = 2;
  localparam int unsigned IRQ_SYS_SA_ERROR = 3;
  localparam int unsigned IRQ_SYS_CAPTURE0 = 4;
  localparam int unsigned IRQ_SYS_CAPTURE1 = 5;
  localparam int unsigned IRQ_SYS_PPS = 6;

  localparam int unsigned IRQ_SYS_MM_VERIFY_FAILED = 7;

  // Clock
  localparam logic [15:0] REG_PHC_TIME_FRAC = 16'h0100;
  localparam logic [15:0] REG_PHC_TIME_NS = 16'h0104;
  localparam logic [15:0] REG_PHC_TIME_SEC_L = 16'h0108;
  localparam logic [15:0] REG_PHC_TIME_SEC_H = 16'h010C;
  localparam logic [15:0] REG_PHC_INCR_FRAC = 16'h0110;
  localparam logic [15:0] REG_PHC_INCR_NS = 16'h0114;
  localparam logic [15:0] REG_PHC_ADJ_PPB = 16'h0118;
  localparam logic [15:0] REG_PHC_STEP_NS = 16'h011C;
  localparam logic [15:0] REG_PHC_SLEW_NS = 16'h0120;
  localparam logic [15:0] REG_PHC_SLEW_CYCLES = 16'h0124;
  localparam logic [15:0] REG_PHC_SET_FRAC = 16'h0128;
  localparam logic [15:0] REG_PHC_SET_NS = 16'h012C;
  localparam logic [15:0] REG_PHC_SET_SEC_L = 16'h0130;
  localparam logic [15:0] REG_PHC_SET_SEC_H = 16'h0134;
  localparam logic [15:0] REG_PHC_CTRL = 16'h0138;
  localparam logic [15:0] REG_PHC_STATUS = 16'h013C;
  localparam logic [15:0] REG_PHC_CAP0_NS = 16'h0140;
  localparam logic [15:0] REG_PHC_CAP0_SEC_L = 16'h0144;
  localparam logic [15:0] REG_PHC_CAP0_SEC_H = 16'h0148;
  localparam logic [15:0] REG_PHC_CAP1_NS = 16'h0150;
  localparam logic [15:0] REG_PHC_CAP1_SEC_L = 16'h0154;
  localparam logic [15:0] REG_PHC_CAP1_SEC_H = 16'h0158;
  localparam logic [15:0] REG_PHC_PER0_START_NS = 16'h0160;
  localparam logic [15:0] REG_PHC_PER0_START_SEC_L = 16'h0164;
  localparam logic [15:0] REG_PHC_PER0_START_SEC_H = 16'h0168;
  localparam logic [15:0] REG_PHC_PER0_PERIOD_NS = 16'h016C;
  localparam logic [15:0] REG_PHC_PER0_WIDTH_NS = 16'h0170;
  localparam logic [15:0] REG_PHC_PER1_START_NS = 16'h0180;
  localparam logic [15:0] REG_PHC_PER1_START_SEC_L = 16'h0184;
  localparam logic [15:0] REG_PHC_PER1_START_SEC_H = 16'h0188;
  localparam logic [15:0] REG_PHC_PER1_PERIOD_NS = 16'h018C;
  localparam logic [15:0] REG_PHC_PER1_WIDTH_NS = 16'h0190;
  localparam logic [15:0] REG_PHC_CAP_STATUS = 16'h01A0;
  localparam logic [15:0] REG_PHC_PPS_WIDTH_NS = 16'h01A4;

  // REG_PHC_CTRL bits
  localparam int unsigned PHC_CTRL_SET = 0;
  localparam int unsigned PHC_CTRL_CAP0_EN = 4;
  localparam int unsigned PHC_CTRL_CAP1_EN = 5;
  localparam int unsigned PHC_CTRL_PPS_EN = 6;
  localparam int unsigned PHC_CTRL_PER0_EN = 7;
  localparam int unsigned PHC_CTRL_PER1_EN = 8;

  // REG_PHC_STATUS bits
  localparam int unsigned PHC_STATUS_ADJUST_PENDING = 0;
  localparam int unsigned PHC_STATUS_PER0_ERROR = 1;
  localparam int unsigned PHC_STATUS_PER1_ERROR = 2;

  // REG_PHC_CAP_STATUS bits, two per capture input
  localparam int unsigned PHC_CAP_STATUS_EVENT = 0;
  localparam int unsigned PHC_CAP_STATUS_OVERRUN = 1;
  localparam int unsigned PHC_CAP_STATUS_STRIDE = 2;

  // Time pin limits in ns
  localparam int unsigned PHC_PIN_MIN_NS = 4;
  localparam int unsigned PHC_PPS_WIDTH_RESET = 100_000_000;
  localparam int unsigned PHC_PPS_WIDTH_MAX = 999_999_996;

  // TX rings, 8 blocks of 32 bytes
  localparam logic [15:0] REG_TXR_BASE = 16'h0200;
  localparam int unsigned TXR_STRIDE = 32;
  localparam logic [15:0] TXR_ADDR_L = 16'h00;
  localparam logic [15:0] TXR_ADDR_H = 16'h04;
  localparam logic [15:0] TXR_SIZE = 16'h08;
  localparam logic [15:0] TXR_HEAD = 16'h0C;
  localparam logic [15:0] TXR_TAIL = 16'h10;
  localparam logic [15:0] TXR_CTRL = 16'h14;
  localparam int unsigned TXR_CTRL_ENABLE = 0;
  localparam int unsigned TXR_CTRL_LAUNCH = 1;
  localparam int unsigned TXR_CTRL_QBV = 2;
  localparam int unsigned TXR_CTRL_CBS = 3;

  // TX completion ring
  localparam logic [15:0] REG_TXC_ADDR_L = 16'h0300;
  localparam logic [15:0] REG_TXC_ADDR_H = 16'h0304;
  localparam logic [15:0] REG_TXC_SIZE = 16'h0308;
  localparam logic [15:0] REG_TXC_HEAD = 16'h030C;
  localparam logic [15:0] REG_TXC_TAIL = 16'h0310;
  localparam logic [15:0] REG_TXC_COALESCE = 16'h0314;

  // RX rings, 4 blocks of 64 bytes
  localparam logic [15:0] REG_RXR_BASE = 16'h0400;
  localparam int unsigned RXR_STRIDE = 64;
  localparam logic [15:0] RXR_BUF_ADDR_L = 16'h00;
  localparam logic [15:0] RXR_BUF_ADDR_H = 16'h04;
  localparam logic [15:0] RXR_BUF_SIZE = 16'h08;
  localparam logic [15:0] RXR_BUF_HEAD = 16'h0C;
  localparam logic [15:0] RXR_BUF_TAIL = 16'h10;
  localparam logic [15:0] RXR_CPL_ADDR_L = 16'h14;
  localparam logic [15:0] RXR_CPL_ADDR_H = 16'h18;
  localparam logic [15:0] RXR_CPL_SIZE = 16'h1C;
  localparam logic [15:0] RXR_CPL_HEAD = 16'h20;
  localparam logic [15:0] RXR_CPL_TAIL = 16'h24;
  localparam logic [15:0] RXR_CTRL = 16'h28;
  localparam logic [15:0] RXR_DROPS = 16'h2C;
  localparam int unsigned RXR_CTRL_ENABLE = 0;

  // RX steering and write combining
  localparam logic [15:0] REG_RX_PCP_MAP = 16'h0500;
  localparam logic [15:0] REG_RX_DEFAULT_RING = 16'h0504;
  localparam logic [15:0] REG_RX_WC_TIMEOUT = 16'h0508;

  // Scheduler, CBS on classes named by REG_CBS_CLASS
  localparam logic [15:0] REG_CBS_CLASS = 16'h0600;
  localparam logic [15:0] REG_CBS0_IDLE_SLOPE = 16'h0610;
  localparam logic [15:0] REG_CBS0_SEND_SLOPE = 16'h0614;
  localparam logic [15:0] REG_CBS0_HI_CREDIT = 16'h0618;
  localparam logic [15:0] REG_CBS0_LO_CREDIT = 16'h061C;
  localparam logic [15:0] REG_CBS1_IDLE_SLOPE = 16'h0620;
  localparam logic [15:0] REG_CBS1_SEND_SLOPE = 16'h0624;
  localparam logic [15:0] REG_CBS1_HI_CREDIT = 16'h0628;
  localparam logic [15:0] REG_CBS1_LO_CREDIT = 16'h062C;

  // MAC merge sublayer
  localparam logic [15:0] REG_MM_CTRL = 16'h0700;
  localparam logic [15:0] REG_MM_CLASS_MAP = 16'h0704;
  localparam logic [15:0] REG_MM_VERIFY_TIME = 16'h0708;
  localparam logic [15:0] REG_MM_OVERTAKE_LIMIT = 16'h070C;
  localparam logic [15:0] REG_MM_STATUS = 16'h0710;
  localparam logic [15:0] REG_MM_HOLD_ADVANCE = 16'h0714;
  localparam logic [15:0] REG_MM_RELEASE_ADVANCE = 16'h0718;
  localparam int unsigned MM_CTRL_ENABLE = 0;
  localparam int unsigned MM_CTRL_VERIFY_DISABLE = 1;
  localparam int unsigned MM_CTRL_ADD_FRAG = 4;
  localparam int unsigned MM_STATUS_ACTIVE = 0;
  localparam int unsigned MM_STATUS_VERIFY = 4;
  localparam int unsigned MM_STATUS_SUSPENDED = 8;

  // Gate list admin and operational state
  localparam logic [15:0] REG_GCL_ADMIN_BASE_NS = 16'h0800;
  localparam logic [15:0] REG_GCL_ADMIN_BASE_SEC_L = 16'h0804;
  localparam logic [15:0] REG_GCL_ADMIN_BASE_SEC_H = 16'h0808;
  localparam logic [15:0] REG_GCL_ADMIN_CYCLE_NS = 16'h080C;
  localparam logic [15:0] REG_GCL_ADMIN_EXT_NS = 16'h0810;
  localparam logic [15:0] REG_GCL_ADMIN_LEN = 16'h0814;
  localparam logic [15:0] REG_GCL_ADMIN_GATES = 16'h0818;
  localparam logic [15:0] REG_GCL_COMMIT = 16'h081C;
  localparam logic [15:0] REG_GCL_STATUS = 16'h0820;
  localparam logic [15:0] REG_GCL_OPER_BASE_NS = 16'h0830;
  localparam logic [15:0] REG_GCL_OPER_BASE_SEC_L = 16'h0834;
  localparam logic [15:0] REG_GCL_OPER_BASE_SEC_H = 16'h0838;
  localparam logic [15:0] REG_GCL_OPER_CYCLE_NS = 16'h083C;
  localparam logic [15:0] REG_GCL_OPER_LEN = 16'h0840;
  localparam int unsigned GCL_STATUS_PENDING = 0;
  localparam int unsigned GCL_STATUS_CANCELLED = 1;
  localparam int unsigned GCL_STATUS_ERROR = 2;
  localparam int unsigned GCL_STATUS_RUNNING = 3;

  // Admin gate list window, entry n at base + 8n: gates word then interval word
  localparam logic [15:0] REG_GCL_ADMIN_LIST = 16'h1000;
  localparam logic [15:0] REG_GCL_OPER_LIST = 16'h1400;
  localparam int unsigned GCL_ENTRIES = 128;
  localparam int unsigned GCL_INDEX_W = 7;

  // SA tables, shadow copies written here, REG_SA_COMMIT copies dirty entries
  localparam logic [15:0] REG_TX_SC_TABLE = 16'h2000;
  localparam int unsigned TX_SC_STRIDE = 16;
  localparam logic [15:0] REG_TX_SA_TABLE = 16'h2100;
  localparam int unsigned TX_SA_STRIDE = 4;
  localparam logic [15:0] REG_RX_SC_TABLE = 16'h2200;
  localparam int unsigned RX_SC_STRIDE = 16;
  localparam logic [15:0] REG_RX_SA_TABLE = 16'h2300;
  localparam int unsigned RX_SA_STRIDE = 4;
  localparam logic [15:0] REG_SA_COMMIT = 16'h2400;
  localparam logic [15:0] REG_SA_STATUS = 16'h2404;
  localparam logic [15:0] REG_RX_SECY_CTRL = 16'h2408;
  localparam logic [15:0] REG_RX_REPLAY_WINDOW = 16'h240C;
  localparam logic [15:0] REG_TX_PN_EXHAUSTED = 16'h2410;

  // Key install, then REG_KEY_INSTALL starts the write and the H derivation
  localparam logic [15:0] REG_KEY_WORD = 16'h2500;
  localparam logic [15:0] REG_KEY_SSCI = 16'h2520;
  localparam logic [15:0] REG_KEY_SALT = 16'h2524;
  localparam logic [15:0] REG_KEY_INIT_PN_L = 16'h2530;
  localparam logic [15:0] REG_KEY_INIT_PN_H = 16'h2534;
  localparam logic [15:0] REG_KEY_INSTALL = 16'h2538;
  localparam logic [15:0] REG_KEY_STATUS = 16'h253C;
  localparam logic [15:0] REG_SA_PN_SELECT = 16'h2540;
  localparam logic [15:0] REG_SA_PN_L = 16'h2544;
  localparam logic [15:0] REG_SA_PN_H = 16'h2548;
  localparam int unsigned KEY_STATUS_BUSY = 0;
  localparam int unsigned KEY_STATUS_DONE = 1;
  localparam int unsigned KEY_STATUS_REFUSED = 2;
  localparam int unsigned SA_STATUS_COMMIT_BUSY = 0;
  localparam int unsigned SA_STATUS_COMMIT_REFUSED = 1;

  // Counter window
  localparam logic [15:0] REG_COUNTERS = 16'h4000;

  // Counter indexes, receive memory rows from 0 and transmit memory rows from CNT_TX_FIRST
  localparam int unsigned CNT_INDEX_W = 12;
  localparam int unsigned CNT_RX_ROWS = 1024;
  localparam int unsigned CNT_TX_FIRST = 'h800;
  localparam int unsigned CNT_TX_ROWS = 512;
  localparam int unsigned CNT_IN_PKTS_UNTAGGED = 'h000;
  localparam int unsigned CNT_IN_PKTS_NO_TAG = 'h001;
  localparam int unsigned CNT_IN_PKTS_BAD_TAG = 'h002;
  localparam int unsigned CNT_IN_PKTS_UNKNOWN_SCI = 'h003;
  localparam int unsigned CNT_IN_PKTS_NO_SCI = 'h004;
  localparam int unsigned CNT_IN_PKTS_OVERRUN = 'h005;
  localparam int unsigned CNT_RX_FRAMES_OK = 'h008;
  localparam int unsigned CNT_RX_OCTETS_OK = 'h009;
  localparam int unsigned CNT_RX_FCS_ERRORS = 'h00A;
  localparam int unsigned CNT_RX_LENGTH_ERRORS = 'h00B;
  localparam int unsigned CNT_RX_UNDERSIZE = 'h00C;
  localparam int unsigned CNT_RX_OVERSIZE = 'h00D;
  localparam int unsigned CNT_RX_CODE_ERRORS = 'h00E;
  localparam int unsigned CNT_MM_ASSEMBLY_ERRORS = 'h010;
  localparam int unsigned CNT_MM_SMD_ERRORS = 'h011;
  localparam int unsigned CNT_MM_ASSEMBLY_OK = 'h012;
  localparam int unsigned CNT_MM_FRAGMENTS_RX = 'h013;
  localparam int unsigned CNT_RX_SC_BASE = 'h040;
  localparam int unsigned CNT_RX_SC_STRIDE = 8;
  localparam int unsigned CNT_IN_PKTS_UNCHECKED = 0;
  localparam int unsigned CNT_IN_PKTS_DELAYED = 1;
  localparam int unsigned CNT_IN_PKTS_LATE = 2;
  localparam int unsigned CNT_IN_OCTETS_VALIDATED = 3;
  localparam int unsigned CNT_IN_OCTETS_DECRYPTED = 4;
  localparam int unsigned CNT_RX_SA_BASE = 'h100;
  localparam int unsigned CNT_RX_SA_STRIDE = 8;
  localparam int unsigned CNT_IN_PKTS_OK = 0;
  localparam int unsigned CNT_IN_PKTS_INVALID = 1;
  localparam int unsigned CNT_IN_PKTS_NOT_VALID = 2;
  localparam int unsigned CNT_IN_PKTS_NOT_USING_SA = 3;
  localparam int unsigned CNT_IN_PKTS_UNUSED_SA = 4;
  localparam int unsigned CNT_OUT_PKTS_UNTAGGED = 'h800;
  localparam int unsigned CNT_OUT_PKTS_TOO_LONG = 'h801;
  localparam int unsigned CNT_TX_FRAMES_OK = 'h808;
  localparam int unsigned CNT_TX_OCTETS_OK = 'h809;
  localparam int unsigned CNT_MM_FRAGMENTS_TX = 'h80A;
  localparam int unsigned CNT_MM_HOLDS = 'h80B;
  localparam int unsigned CNT_TX_SC_BASE = 'h840;
  localparam int unsigned CNT_TX_SC_STRIDE = 8;
  localparam int unsigned CNT_OUT_OCTETS_PROTECTED = 0;
  localparam int unsigned CNT_OUT_OCTETS_ENCRYPTED = 1;
  localparam int unsigned CNT_TX_SA_BASE = 'h880;
  localparam int unsigned CNT_TX_SA_STRIDE = 8;
  localparam int unsigned CNT_OUT_PKTS_PROTECTED = 0;
  localparam int unsigned CNT_OUT_PKTS_ENCRYPTED = 1;
  localparam int unsigned CNT_TX_CLASS_BASE = 'h980;
  localparam int unsigned CNT_TX_CLASS_STRIDE = 8;

  // Interface latencies
  localparam int unsigned KEYRD_LATENCY = 2;
  localparam int unsigned KS_LATENCY = 16;
  localparam int unsigned KS_START_LEAD = 4;
  localparam int unsigned GH_TAG_LATENCY = 3;
  localparam int unsigned TXRD_LATENCY = 4;
  localparam int unsigned RXBUF_RD_LATENCY = 2;

endpackage
