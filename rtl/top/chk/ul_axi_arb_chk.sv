// AXI arbiter checker

module ul_axi_arb_chk
  import ul_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic                  tx_aw_valid,
    input logic                  tx_aw_ready,
    input logic [AXI_ADDR_W-1:0] tx_aw_addr,
    input logic [ AXI_LEN_W-1:0] tx_aw_len,
    input logic                  tx_w_valid,
    input logic                  tx_w_ready,
    input logic                  tx_w_last,
    input logic                  tx_ar_valid,
    input logic                  tx_ar_ready,
    input logic [AXI_ADDR_W-1:0] tx_ar_addr,
    input logic [ AXI_LEN_W-1:0] tx_ar_len,
    input logic                  rx_aw_valid,
    input logic                  rx_aw_ready,
    input logic [AXI_ADDR_W-1:0] rx_aw_addr,
    input logic [ AXI_LEN_W-1:0] rx_aw_len,
    input logic                  rx_w_valid,
    input logic                  rx_w_ready,
    input logic                  rx_w_last,
    input logic                  rx_ar_valid,
    input logic                  rx_ar_ready,
    input logic [AXI_ADDR_W-1:0] rx_ar_addr,
    input logic [ AXI_LEN_W-1:0] rx_ar_len
);

  // Manager side holds every request until it is taken
  a_awvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
        $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else $error("ul_axi_arb: AW changed while waiting");

  a_arvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
        $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else $error("ul_axi_arb: AR changed while waiting");

  a_wvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
        $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("ul_axi_arb: W changed while waiting");

  // Subordinate side responses held until taken
  a_bvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bid
  ))
  else $error("ul_axi_arb: B changed while waiting");

  a_rvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
        $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rlast}
  ))
  else $error("ul_axi_arb: R changed while waiting");

  // Response readies low from the first edge of the hard reset
  a_readies_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axi_rready && !m_axi_bready)
  else $error("ul_axi_arb: R or B ready during the hard reset");

  // Both DMAs hold their requests too
  a_tx_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_aw_valid && !tx_aw_ready |=> tx_aw_valid && $stable(
      {tx_aw_addr, tx_aw_len}
  ))
  else $error("ul_axi_arb: TX DMA changed AW while waiting");

  a_rx_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_aw_valid && !rx_aw_ready |=> rx_aw_valid && $stable(
      {rx_aw_addr, rx_aw_len}
  ))
  else $error("ul_axi_arb: RX DMA changed AW while waiting");

  a_tx_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_ar_valid && !tx_ar_ready |=> tx_ar_valid && $stable(
      {tx_ar_addr, tx_ar_len}
  ))
  else $error("ul_axi_arb: TX DMA changed AR while waiting");

  a_rx_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_ar_valid && !rx_ar_ready |=> rx_ar_valid && $stable(
      {rx_ar_addr, rx_ar_len}
  ))
  else $error("ul_axi_arb: RX DMA changed AR while waiting");

  a_tx_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_w_valid && !tx_w_ready |=> tx_w_valid && $stable(
      tx_w_last
  ))
  else $error("ul_axi_arb: TX DMA dropped W while waiting");

  a_rx_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_w_valid && !rx_w_ready |=> rx_w_valid && $stable(
      rx_w_last
  ))
  else $error("ul_axi_arb: RX DMA dropped W while waiting");

  // Count W beats of each burst against its AW length, in address order
  int unsigned aw_lengths[$];
  int unsigned w_bursts  [$];
  int unsigned beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_bursts.delete();
      beats = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_lengths.push_back(int'(m_axi_awlen) + 1);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        beats++;
        if (m_axi_wlast) begin
          w_bursts.push_back(beats);
          beats = 0;
        end
      end
      while (aw_lengths.size() > 0 && w_bursts.size() > 0) begin
        a_w_count :
        assert (aw_lengths[0] == w_bursts[0])
        else
          $error("ul_axi_arb: burst of %0d W beats for AWLEN+1 = %0d", w_bursts[0], aw_lengths[0]);
        void'(aw_lengths.pop_front());
        void'(w_bursts.pop_front());
      end
    end
  end

endmodule
