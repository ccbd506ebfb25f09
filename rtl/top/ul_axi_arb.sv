// AXI4 manager arbiter for the two DMAs

module ul_axi_arb
  import ul_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           ul_axi_if.subordinate                  tx_axi,
           ul_axi_if.subordinate                  rx_axi,
    output logic                 [  AXI_ID_W-1:0] m_axi_awid,
    output logic                 [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic                 [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic                 [           2:0] m_axi_awsize,
    output logic                 [           1:0] m_axi_awburst,
    output logic                                  m_axi_awvalid,
    input  logic                                  m_axi_awready,
    output logic                 [AXI_DATA_W-1:0] m_axi_wdata,
    output logic                 [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                  m_axi_wlast,
    output logic                                  m_axi_wvalid,
    input  logic                                  m_axi_wready,
    input  logic                 [  AXI_ID_W-1:0] m_axi_bid,
    input  logic                 [           1:0] m_axi_bresp,
    input  logic                                  m_axi_bvalid,
    output logic                                  m_axi_bready,
    output logic                 [  AXI_ID_W-1:0] m_axi_arid,
    output logic                 [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic                 [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic                 [           2:0] m_axi_arsize,
    output logic                 [           1:0] m_axi_arburst,
    output logic                                  m_axi_arvalid,
    input  logic                                  m_axi_arready,
    input  logic                 [  AXI_ID_W-1:0] m_axi_rid,
    input  logic                 [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic                 [           1:0] m_axi_rresp,
    input  logic                                  m_axi_rlast,
    input  logic                                  m_axi_rvalid,
    output logic                                  m_axi_rready
);

  // Sixteen bytes a beat, incrementing bursts
  localparam logic [2:0] AXI_SIZE_16 = 3'b100;
  localparam logic SOURCE_TX = 1'b0;
  localparam logic SOURCE_RX = 1'b1;
  localparam int unsigned W_ORDER_DEPTH = 8;
  localparam int unsigned W_ORDER_LEVEL_W = $clog2(W_ORDER_DEPTH + 1);

  // Outgoing IDs carry the source in the top bit
  logic [AXI_ID_W-1:0] tx_aw_id;
  logic [AXI_ID_W-1:0] rx_aw_id;
  logic [AXI_ID_W-1:0] tx_ar_id;
  logic [AXI_ID_W-1:0] rx_ar_id;

  assign tx_aw_id = {SOURCE_TX, tx_axi.aw_id[DMA_ID_W-1:0]};
  assign rx_aw_id = {SOURCE_RX, rx_axi.aw_id[DMA_ID_W-1:0]};
  assign tx_ar_id = {SOURCE_TX, tx_axi.ar_id[DMA_ID_W-1:0]};
  assign rx_ar_id = {SOURCE_RX, rx_axi.ar_id[DMA_ID_W-1:0]};

  // Write address arbitration
  logic aw_prefer_rx;
  logic aw_grant_rx;
  logic aw_request;
  logic aw_slot_free;
  logic aw_take;
  logic w_order_ready;

  assign aw_request      = tx_axi.aw_valid || rx_axi.aw_valid;
  assign aw_grant_rx     = rx_axi.aw_valid && (!tx_axi.aw_valid || aw_prefer_rx);
  assign aw_slot_free    = !m_axi_awvalid || m_axi_awready;
  assign aw_take         = aw_request && aw_slot_free && w_order_ready;

  assign tx_axi.aw_ready = aw_take && (aw_grant_rx == SOURCE_TX);
  assign rx_axi.aw_ready = aw_take && (aw_grant_rx == SOURCE_RX);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      aw_prefer_rx  <= 1'b0;
    end else begin
      if (aw_take) begin
        m_axi_awvalid <= 1'b1;
        aw_prefer_rx  <= !aw_grant_rx;
      end else if (m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      m_axi_awid   <= aw_grant_rx ? rx_aw_id : tx_aw_id;
      m_axi_awaddr <= aw_grant_rx ? rx_axi.aw_addr : tx_axi.aw_addr;
      m_axi_awlen  <= aw_grant_rx ? rx_axi.aw_len : tx_axi.aw_len;
    end
  end

  assign m_axi_awsize  = AXI_SIZE_16;
  assign m_axi_awburst = AXI_BURST_INCR;

  // Write data follows the granted address order, one whole burst at a time
  logic                       w_order_valid;
  logic                       w_order_source;
  logic                       w_order_pop;
  logic [W_ORDER_LEVEL_W-1:0] w_order_level;

  ul_fifo #(
      .WIDTH(1),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_take),
      .in_ready (w_order_ready),
      .in_data  (aw_grant_rx),
      .out_valid(w_order_valid),
      .out_ready(w_order_pop),
      .out_data (w_order_source),
      .level    (w_order_level)
  );

  assign m_axi_wvalid = w_order_valid &&
      ((w_order_source == SOURCE_RX) ? rx_axi.w_valid : tx_axi.w_valid);
  assign m_axi_wdata = (w_order_source == SOURCE_RX) ? rx_axi.w_data : tx_axi.w_data;

  // Hold strobes and last low between beats. The order FIFO and the receive
  // data FIFO have unreset slots, so both would be unknown after reset.
  assign m_axi_wstrb = m_axi_wvalid ?
      ((w_order_source == SOURCE_RX) ? rx_axi.w_strb : tx_axi.w_strb) : '0;
  assign m_axi_wlast = m_axi_wvalid &&
      ((w_order_source == SOURCE_RX) ? rx_axi.w_last : tx_axi.w_last);

  assign tx_axi.w_ready = w_order_valid && (w_order_source == SOURCE_TX) && m_axi_wready;
  assign rx_axi.w_ready = w_order_valid && (w_order_source == SOURCE_RX) && m_axi_wready;
  assign w_order_pop = m_axi_wvalid && m_axi_wready && m_axi_wlast;

  // Write responses return by the top ID bit
  logic b_to_rx;

  assign b_to_rx        = m_axi_bid[AXI_ID_W-1];
  assign tx_axi.b_id    = m_axi_bid[DMA_ID_W-1:0];
  assign tx_axi.b_resp  = m_axi_bresp;
  assign tx_axi.b_valid = m_axi_bvalid && !b_to_rx;
  assign rx_axi.b_id    = m_axi_bid[DMA_ID_W-1:0];
  assign rx_axi.b_resp  = m_axi_bresp;
  assign rx_axi.b_valid = m_axi_bvalid && b_to_rx;
  assign m_axi_bready   = b_to_rx ? rx_axi.b_ready : tx_axi.b_ready;

  // Read address arbitration
  logic ar_prefer_rx;
  logic ar_grant_rx;
  logic ar_request;
  logic ar_take;

  assign ar_request      = tx_axi.ar_valid || rx_axi.ar_valid;
  assign ar_grant_rx     = rx_axi.ar_valid && (!tx_axi.ar_valid || ar_prefer_rx);
  assign ar_take         = ar_request && (!m_axi_arvalid || m_axi_arready);

  assign tx_axi.ar_ready = ar_take && (ar_grant_rx == SOURCE_TX);
  assign rx_axi.ar_ready = ar_take && (ar_grant_rx == SOURCE_RX);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      ar_prefer_rx  <= 1'b0;
    end else begin
      if (ar_take) begin
        m_axi_arvalid <= 1'b1;
        ar_prefer_rx  <= !ar_grant_rx;
      end else if (m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      m_axi_arid   <= ar_grant_rx ? rx_ar_id : tx_ar_id;
      m_axi_araddr <= ar_grant_rx ? rx_axi.ar_addr : tx_axi.ar_addr;
      m_axi_arlen  <= ar_grant_rx ? rx_axi.ar_len : tx_axi.ar_len;
    end
  end

  assign m_axi_arsize  = AXI_SIZE_16;
  assign m_axi_arburst = AXI_BURST_INCR;

  // Read data returns by the top ID bit
  logic r_to_rx;

  assign r_to_rx        = m_axi_rid[AXI_ID_W-1];
  assign tx_axi.r_id    = m_axi_rid[DMA_ID_W-1:0];
  assign tx_axi.r_data  = m_axi_rdata;
  assign tx_axi.r_resp  = m_axi_rresp;
  assign tx_axi.r_last  = m_axi_rlast;
  assign tx_axi.r_valid = m_axi_rvalid && !r_to_rx;
  assign rx_axi.r_id    = m_axi_rid[DMA_ID_W-1:0];
  assign rx_axi.r_data  = m_axi_rdata;
  assign rx_axi.r_resp  = m_axi_rresp;
  assign rx_axi.r_last  = m_axi_rlast;
  assign rx_axi.r_valid = m_axi_rvalid && r_to_rx;
  assign m_axi_rready   = r_to_rx ? rx_axi.r_ready : tx_axi.r_ready;

endmodule
