// Global control and status registers

module ul_csr_ctrl
  import ul_pkg::*;
  import ul_csr_pkg::*;
#(
    parameter int unsigned SWEEP_CYCLES = 1024
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          acc_start,
    input  logic                          acc_write,
    input  logic         [CSR_ADDR_W-1:0] acc_addr,
    input  logic         [CSR_DATA_W-1:0] acc_wdata,
    input  logic         [           3:0] acc_wstrb,
    output logic                          acc_hit,
    output logic                          acc_done,
    output logic         [CSR_DATA_W-1:0] acc_rdata,
    output logic                          acc_error,
           ul_cfg_if.csr                  cfg
);

  localparam int unsigned SWEEP_W = $clog2(SWEEP_CYCLES + 1);
  localparam logic [15:0] MAX_FRAME_RESET = 16'd2028;

  logic                tx_enable;
  logic                rx_enable;
  logic                rate_10g;
  logic  [       15:0] max_frame;
  logic  [SWEEP_W-1:0] sweep_left;
  logic                tx_busy;
  logic                rx_busy;
  logic                tx_start;
  logic                rx_start;
  word_t               ctrl_value;
  word_t               status_value;
  word_t               read_value;
  word_t               merged;
  logic                hit;
  logic                refuse;

  // Assemble the register views
  always_comb begin
    ctrl_value                       = '0;
    ctrl_value[CTRL_TX_ENABLE]       = tx_enable;
    ctrl_value[CTRL_RX_ENABLE]       = rx_enable;
    ctrl_value[CTRL_RATE_10G]        = rate_10g;
    ctrl_value[CTRL_TX_SOFT_RESET]   = tx_busy;
    ctrl_value[CTRL_RX_SOFT_RESET]   = rx_busy;

    status_value                     = '0;
    status_value[STATUS_TX_IN_RESET] = tx_busy;
    status_value[STATUS_RX_IN_RESET] = rx_busy;
    status_value[STATUS_SWEEP_BUSY]  = cfg.sweep_busy;
  end

  // Decode the address
  always_comb begin
    hit        = 1'b1;
    read_value = '0;
    unique case (acc_addr)
      REG_ID:           read_value = ID_VALUE;
      REG_VERSION:      read_value = VERSION_VALUE;
      REG_CTRL:         read_value = ctrl_value;
      REG_STATUS:       read_value = status_value;
      REG_TX_LATENCY:   read_value = CSR_DATA_W'(TX_LATENCY);
      REG_MAX_FRAME:    read_value = CSR_DATA_W'(max_frame);
      REG_SWEEP_CYCLES: read_value = CSR_DATA_W'(SWEEP_CYCLES);
      default:          hit = 1'b0;
    endcase
  end

  assign acc_hit = hit;
  assign merged = merge_write(read_value, acc_wdata, acc_wstrb);

  // Refuse a rate change while either direction is enabled
  assign refuse = acc_write && (acc_addr == REG_CTRL) && (merged[CTRL_RATE_10G] != rate_10g)
                  && (tx_enable || rx_enable);

  // Start a soft reset
  assign tx_start = acc_start && acc_write && (acc_addr == REG_CTRL) && !refuse
                    && merged[CTRL_TX_SOFT_RESET] && acc_wstrb[0];
  assign rx_start = acc_start && acc_write && (acc_addr == REG_CTRL) && !refuse
                    && merged[CTRL_RX_SOFT_RESET] && acc_wstrb[0];

  // Update the writable registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_enable <= 1'b0;
      rx_enable <= 1'b0;
      rate_10g  <= 1'b0;
      max_frame <= MAX_FRAME_RESET;
    end else if (acc_start && acc_write && !refuse) begin
      unique case (acc_addr)
        REG_CTRL: begin
          tx_enable <= merged[CTRL_TX_ENABLE];
          rx_enable <= merged[CTRL_RX_ENABLE];
          rate_10g  <= merged[CTRL_RATE_10G];
        end
        REG_MAX_FRAME: max_frame <= merged[15:0];
        default: ;
      endcase
    end
  end

  // Answer one cycle after the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_done  <= 1'b0;
      acc_rdata <= '0;
      acc_error <= 1'b0;
    end else begin
      acc_done  <= acc_start && hit;
      acc_rdata <= (acc_start && hit && !acc_write) ? read_value : '0;
      acc_error <= acc_start && refuse;
    end
  end

  // Count down the sweep after the hard reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_left <= SWEEP_W'(SWEEP_CYCLES);
    end else if (sweep_left != '0) begin
      sweep_left <= sweep_left - 1'b1;
    end
  end

  assign cfg.sweep_busy = (sweep_left != '0);

  // Sequence the soft resets
  ul_csr_drain u_tx_drain (
      .clk  (clk),
      .rst_n(rst_n),
      .start(tx_start),
      .idle (cfg.txdma_idle && cfg.txsched_idle && cfg.txmac_idle),
      .stop (cfg.tx_stop),
      .clear(cfg.tx_clear),
      .busy (tx_busy)
  );

  ul_csr_drain u_rx_drain (
      .clk  (clk),
      .rst_n(rst_n),
      .start(rx_start),
      .idle (cfg.rxdma_idle),
      .stop (cfg.rx_stop),
      .clear(cfg.rx_clear),
      .busy (rx_busy)
  );

  assign cfg.tx_enable = tx_enable;
  assign cfg.rx_enable = rx_enable;
  assign cfg.rate_10g  = rate_10g;
  assign cfg.max_frame = max_frame;

endmodule
