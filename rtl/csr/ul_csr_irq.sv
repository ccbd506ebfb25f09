// Interrupt cause and mask registers

module ul_csr_irq
  import ul_pkg::*;
  import ul_csr_pkg::*;
(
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
           ul_cfg_if.csr                  cfg,
    input  logic                          key_refused,
    input  logic                          gcl_refused,
    output logic                          irq_tx,
    output logic                          irq_rx,
    output logic                          irq_sys
);

  localparam int unsigned TX_CAUSES = 3;
  localparam int unsigned RX_CAUSES = 4;
  localparam int unsigned SYS_CAUSES = 7;

  logic  [ TX_CAUSES-1:0] tx_cause;
  logic  [ TX_CAUSES-1:0] tx_mask;
  logic  [ RX_CAUSES-1:0] rx_cause;
  logic  [ RX_CAUSES-1:0] rx_mask;
  logic  [SYS_CAUSES-1:0] sys_cause;
  logic  [SYS_CAUSES-1:0] sys_mask;
  logic  [ TX_CAUSES-1:0] tx_event;
  logic  [ RX_CAUSES-1:0] rx_event;
  logic  [SYS_CAUSES-1:0] sys_event;
  logic  [ TX_CAUSES-1:0] tx_cause_next;
  logic  [ RX_CAUSES-1:0] rx_cause_next;
  logic  [SYS_CAUSES-1:0] sys_cause_next;
  logic  [ TX_CAUSES-1:0] tx_mask_next;
  logic  [ RX_CAUSES-1:0] rx_mask_next;
  logic  [SYS_CAUSES-1:0] sys_mask_next;
  word_t                  read_value;
  word_t                  write_mask;
  // Bits above the widest cause register are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                  clear_bits;
  word_t                  merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   hit;
  logic                   write_now;

  // Gather events
  always_comb begin
    tx_event                        = '0;
    tx_event[IRQ_TX_CPL]            = cfg.ev_tx_cpl;
    tx_event[IRQ_TX_BUS_ERROR]      = cfg.ev_tx_bus_error;
    tx_event[IRQ_TX_CPL_RING_FULL]  = cfg.ev_tx_cpl_ring_full;

    rx_event                        = '0;
    rx_event[IRQ_RX_CPL]            = cfg.ev_rx_cpl;
    rx_event[IRQ_RX_BUS_ERROR]      = cfg.ev_rx_bus_error;
    rx_event[IRQ_RX_NO_BUFFER]      = cfg.ev_rx_no_buffer;
    rx_event[IRQ_RX_OVERRUN]        = cfg.ev_rx_overrun;

    sys_event                       = '0;
    sys_event[IRQ_SYS_PN_EXHAUSTED] = cfg.ev_pn_exhausted;
    sys_event[IRQ_SYS_GCL_CANCEL]   = cfg.ev_gcl_cancel;
    sys_event[IRQ_SYS_GCL_ERROR]    = gcl_refused;
    sys_event[IRQ_SYS_SA_ERROR]     = key_refused;
    sys_event[IRQ_SYS_CAPTURE0]     = cfg.ev_capture[0];
    sys_event[IRQ_SYS_CAPTURE1]     = cfg.ev_capture[1];
    sys_event[IRQ_SYS_PPS]          = cfg.ev_pps;
  end

  // Decode the address
  always_comb begin
    hit        = 1'b1;
    read_value = '0;
    unique case (acc_addr)
      REG_IRQ_TX_CAUSE:  read_value = CSR_DATA_W'(tx_cause);
      REG_IRQ_TX_MASK:   read_value = CSR_DATA_W'(tx_mask);
      REG_IRQ_RX_CAUSE:  read_value = CSR_DATA_W'(rx_cause);
      REG_IRQ_RX_MASK:   read_value = CSR_DATA_W'(rx_mask);
      REG_IRQ_SYS_CAUSE: read_value = CSR_DATA_W'(sys_cause);
      REG_IRQ_SYS_MASK:  read_value = CSR_DATA_W'(sys_mask);
      default:           hit = 1'b0;
    endcase
  end

  assign acc_hit    = hit;
  assign write_now  = acc_start && acc_write;
  assign write_mask = strobe_mask(acc_wstrb);
  assign clear_bits = acc_wdata & write_mask;
  assign merged     = merge_write(read_value, acc_wdata, acc_wstrb);

  // Compute the next cause and mask, an event wins over a clear in the same cycle
  always_comb begin
    tx_cause_next  = tx_cause;
    rx_cause_next  = rx_cause;
    sys_cause_next = sys_cause;
    tx_mask_next   = tx_mask;
    rx_mask_next   = rx_mask;
    sys_mask_next  = sys_mask;
    if (write_now) begin
      unique case (acc_addr)
        REG_IRQ_TX_CAUSE: tx_cause_next = tx_cause & ~clear_bits[TX_CAUSES-1:0];
        REG_IRQ_RX_CAUSE: rx_cause_next = rx_cause & ~clear_bits[RX_CAUSES-1:0];
        REG_IRQ_SYS_CAUSE: sys_cause_next = sys_cause & ~clear_bits[SYS_CAUSES-1:0];
        REG_IRQ_TX_MASK: tx_mask_next = merged[TX_CAUSES-1:0];
        REG_IRQ_RX_MASK: rx_mask_next = merged[RX_CAUSES-1:0];
        REG_IRQ_SYS_MASK: sys_mask_next = merged[SYS_CAUSES-1:0];
        default: ;
      endcase
    end
    tx_cause_next  = tx_cause_next | tx_event;
    rx_cause_next  = rx_cause_next | rx_event;
    sys_cause_next = sys_cause_next | sys_event;
  end

  // Register cause, mask and outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_cause  <= '0;
      rx_cause  <= '0;
      sys_cause <= '0;
      tx_mask   <= '0;
      rx_mask   <= '0;
      sys_mask  <= '0;
      irq_tx    <= 1'b0;
      irq_rx    <= 1'b0;
      irq_sys   <= 1'b0;
    end else begin
      tx_cause  <= tx_cause_next;
      rx_cause  <= rx_cause_next;
      sys_cause <= sys_cause_next;
      tx_mask   <= tx_mask_next;
      rx_mask   <= rx_mask_next;
      sys_mask  <= sys_mask_next;
      irq_tx    <= |(tx_cause_next & tx_mask_next);
      irq_rx    <= |(rx_cause_next & rx_mask_next);
      irq_sys   <= |(sys_cause_next & sys_mask_next);
    end
  end

  // Answer one cycle after the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_done  <= 1'b0;
      acc_rdata <= '0;
    end else begin
      acc_done  <= acc_start && hit;
      acc_rdata <= (acc_start && hit && !acc_write) ? read_value : '0;
    end
  end

  assign acc_error = 1'b0;

endmodule
