// Register block checker

module ul_csr_chk
  import ul_pkg::*;
#(
    parameter int unsigned SHAPERS = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axil_awvalid,
    input logic                    s_axil_awready,
    input logic                    s_axil_wvalid,
    input logic                    s_axil_wready,
    input logic   [           1:0] s_axil_bresp,
    input logic                    s_axil_bvalid,
    input logic                    s_axil_bready,
    input logic   [CSR_ADDR_W-1:0] s_axil_araddr,
    input logic                    s_axil_arvalid,
    input logic                    s_axil_arready,
    input logic   [CSR_DATA_W-1:0] s_axil_rdata,
    input logic   [           1:0] s_axil_rresp,
    input logic                    s_axil_rvalid,
    input logic                    s_axil_rready,
    input logic                    phc_busy,
    input logic                    phc_wr_adj,
    input logic                    phc_wr_incr,
    input logic                    phc_wr_step,
    input logic                    phc_wr_slew,
    input logic                    phc_wr_set,
    input logic                    adjust_waiting,
    input logic                    sa_commit,
    input logic                    gcl_commit,
    input logic                    tx_stop,
    input logic                    tx_clear,
    input logic                    rx_stop,
    input logic                    rx_clear,
    input logic                    tx_pn_init,
    input logic                    rx_pn_init,
    input tx_sc_t                  tx_sc         [ TX_SCS],
    input tx_sa_t                  tx_sa         [ TX_SAS],
    input tx_sc_t                  tx_sc_next    [ TX_SCS],
    input tx_sa_t                  tx_sa_next    [ TX_SAS],
    input rx_sc_t                  rx_sc         [ RX_SCS],
    input rx_sa_t                  rx_sa         [ RX_SAS],
    input logic                    install_valid,
    input logic                    install_ready,
    input logic   [KEY_SLOT_W-1:0] install_slot,
    input logic   [         255:0] install_key,
    input logic                    install_done,
    input logic   [          31:0] cbs_hi_credit [SHAPERS],
    input logic   [          31:0] cbs_lo_credit [SHAPERS],
    input logic                    irq_tx,
    input logic                    irq_rx,
    input logic                    irq_sys
);

  localparam logic [CSR_ADDR_W-1:0] SECRET_FIRST = REG_KEY_WORD;
  localparam logic [CSR_ADDR_W-1:0] SECRET_LAST = REG_KEY_INIT_PN_H + 16'd3;
  localparam int unsigned TX_SC_BITS = TX_SCS * $bits(tx_sc_t);
  localparam int unsigned TX_SA_BITS = TX_SAS * $bits(tx_sa_t);
  localparam int unsigned RX_SC_BITS = RX_SCS * $bits(rx_sc_t);
  localparam int unsigned RX_SA_BITS = RX_SAS * $bits(rx_sa_t);
  localparam int unsigned TABLE_BITS = TX_SC_BITS + TX_SA_BITS + RX_SC_BITS + RX_SA_BITS;

  // Handshakes
  logic                             aw_handshake;
  logic                             w_handshake;
  logic                             ar_handshake;
  logic                             b_handshake;
  logic                             r_handshake;
  logic                             phc_write;
  logic                             response_out;

  // Transaction in flight
  logic                             outstanding;
  logic                             write_data_seen;
  logic                             adjust_outstanding;
  logic                             install_outstanding;
  logic [           CSR_ADDR_W-1:0] read_addr;

  // Conditions and previous-cycle copies
  logic                             b_waiting;
  logic                             r_waiting;
  logic                             install_waiting;
  logic                             handshake_known;
  logic                             secret_read;
  logic                             pn_load;
  logic                             b_waiting_q;
  logic                             r_waiting_q;
  logic                             install_waiting_q;
  logic [                      1:0] bresp_q;
  logic [           CSR_DATA_W-1:0] rdata_q;
  logic [                      1:0] rresp_q;
  logic [           KEY_SLOT_W-1:0] install_slot_q;
  logic [                    255:0] install_key_q;
  logic                             b_same;
  logic                             r_same;
  logic                             install_same;

  // Active tables, flattened
  logic [           TABLE_BITS-1:0] tables;
  logic [           TABLE_BITS-1:0] tables_q;
  logic [TX_SC_BITS+TX_SA_BITS-1:0] tx_tables_next;
  logic [TX_SC_BITS+TX_SA_BITS-1:0] tx_tables_next_q;
  logic                             look_ahead_valid;
  logic                             tables_changed;

  assign aw_handshake = s_axil_awvalid && s_axil_awready;
  assign w_handshake  = s_axil_wvalid && s_axil_wready;
  assign ar_handshake = s_axil_arvalid && s_axil_arready;
  assign b_handshake  = s_axil_bvalid && s_axil_bready;
  assign r_handshake  = s_axil_rvalid && s_axil_rready;
  assign phc_write    = phc_wr_adj || phc_wr_incr || phc_wr_step || phc_wr_slew || phc_wr_set;
  assign response_out = s_axil_bvalid || s_axil_rvalid;

  // Flatten the active tables
  always_comb begin
    for (int s = 0; s < TX_SCS; s++) begin
      tables[s*$bits(tx_sc_t)+:$bits(tx_sc_t)] = tx_sc[s];
    end
    for (int k = 0; k < TX_SAS; k++) begin
      tables[TX_SC_BITS+k*$bits(tx_sa_t)+:$bits(tx_sa_t)] = tx_sa[k];
    end
    for (int s = 0; s < RX_SCS; s++) begin
      tables[TX_SC_BITS+TX_SA_BITS+s*$bits(rx_sc_t)+:$bits(rx_sc_t)] = rx_sc[s];
    end
    for (int k = 0; k < RX_SAS; k++) begin
      tables[TX_SC_BITS+TX_SA_BITS+RX_SC_BITS+k*$bits(rx_sa_t)+:$bits(rx_sa_t)] = rx_sa[k];
    end
  end

  // Flatten the transmit tables of the next cycle
  always_comb begin
    for (int s = 0; s < TX_SCS; s++) begin
      tx_tables_next[s*$bits(tx_sc_t)+:$bits(tx_sc_t)] = tx_sc_next[s];
    end
    for (int k = 0; k < TX_SAS; k++) begin
      tx_tables_next[TX_SC_BITS+k*$bits(tx_sa_t)+:$bits(tx_sa_t)] = tx_sa_next[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_ahead_valid <= 1'b0;
    end else begin
      look_ahead_valid <= 1'b1;
    end
    tx_tables_next_q <= tx_tables_next;
  end

  // Track the transaction in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding         <= 1'b0;
      write_data_seen     <= 1'b0;
      adjust_outstanding  <= 1'b0;
      install_outstanding <= 1'b0;
      read_addr           <= '0;
    end else begin
      if (aw_handshake || ar_handshake) begin
        outstanding <= 1'b1;
      end else if (b_handshake || r_handshake) begin
        outstanding <= 1'b0;
      end
      if (w_handshake) begin
        write_data_seen <= 1'b1;
      end else if (b_handshake) begin
        write_data_seen <= 1'b0;
      end
      if (phc_write) begin
        adjust_outstanding <= 1'b1;
      end else if (b_handshake) begin
        adjust_outstanding <= 1'b0;
      end
      if (install_valid && install_ready) begin
        install_outstanding <= 1'b1;
      end else if (install_done) begin
        install_outstanding <= 1'b0;
      end
      if (ar_handshake) begin
        read_addr <= s_axil_araddr;
      end
    end
  end

  // Conditions
  assign b_waiting = s_axil_bvalid && !s_axil_bready;
  assign r_waiting = s_axil_rvalid && !s_axil_rready;
  assign install_waiting = install_valid && !install_ready;
  assign handshake_known = !$isunknown({s_axil_awready, s_axil_wready, s_axil_arready});
  assign secret_read = s_axil_rvalid && (read_addr >= SECRET_FIRST) && (read_addr <= SECRET_LAST);
  assign pn_load = tx_pn_init || rx_pn_init;

  // Keep previous-cycle copies for the stability checks
  always_ff @(posedge clk) begin
    b_waiting_q       <= b_waiting;
    r_waiting_q       <= r_waiting;
    install_waiting_q <= install_waiting;
    bresp_q           <= s_axil_bresp;
    rdata_q           <= s_axil_rdata;
    rresp_q           <= s_axil_rresp;
    install_slot_q    <= install_slot;
    install_key_q     <= install_key;
    tables_q          <= tables;
  end

  assign b_same         = (s_axil_bresp == bresp_q);
  assign r_same         = (s_axil_rdata == rdata_q) && (s_axil_rresp == rresp_q);
  assign install_same   = (install_slot == install_slot_q) && (install_key == install_key_q);
  assign tables_changed = (tables != tables_q);

  // Ready signals low in reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_awready && !s_axil_wready);

  a_arready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_arready && !response_out);

  a_handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n) handshake_known);

  // Responses held until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) b_waiting_q |-> s_axil_bvalid && b_same);

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) r_waiting_q |-> s_axil_rvalid && r_same);

  // One transaction at a time
  a_one_address :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_awready && s_axil_arready));

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_bvalid && s_axil_rvalid));

  a_no_second_address :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> !aw_handshake && !ar_handshake);

  a_response_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) response_out |-> outstanding);

  a_write_response_needs_data :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> write_data_seen);

  // Adjustment response held while the clock is busy
  a_adjust_held :
  assert property (@(posedge clk) disable iff (!rst_n) adjust_outstanding && s_axil_bvalid |-> !phc_busy);

  a_adjust_released :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !adjust_waiting);

  a_adjust_single :
  assert property (@(posedge clk) disable iff (!rst_n) adjust_outstanding |-> !phc_write);

  // Commits and clears last one cycle
  a_sa_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sa_commit |=> !sa_commit);

  a_gcl_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_commit |=> !gcl_commit);

  a_tables_change_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) tables_changed |-> sa_commit);

  // The scheduler decides with the transmit tables of the next cycle
  a_tx_tables_look_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    look_ahead_valid |-> (tables[TX_SC_BITS+TX_SA_BITS-1:0] == tx_tables_next_q));

  a_tx_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tx_clear |-> tx_stop ##1 !tx_clear);

  a_rx_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rx_clear |-> rx_stop ##1 !rx_clear);

  // Key material never leaves on the bus
  a_key_unreadable :
  assert property (@(posedge clk) disable iff (!rst_n) secret_read |-> s_axil_rdata == '0);

  // Install handshake
  a_install_stable :
  assert property (@(posedge clk) disable iff (!rst_n) install_waiting_q |-> install_valid && install_same);

  a_install_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) install_done |-> install_outstanding);

  a_pn_init_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pn_load |=> !pn_load);

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({irq_tx, irq_rx, irq_sys}));

  // Shaper limits keep their sign
  for (genvar s = 0; s < SHAPERS; s++) begin : g_cbs_limits
    a_hi_credit_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(cbs_hi_credit[s]) >= 0);

    a_lo_credit_not_positive :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(cbs_lo_credit[s]) <= 0);
  end

  // Coverage of the interesting waits
  c_adjust_held :
  cover property (@(posedge clk) disable iff (!rst_n) adjust_outstanding && phc_busy);

  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) sa_commit);

endmodule
