// Gate-level control output checker

module tb_gate_chk
  import ul_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  m_axi_awvalid,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_bready,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_rready,
    input logic                  s_axil_awready,
    input logic                  s_axil_wready,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_arready,
    input logic                  s_axil_rvalid,
    input logic [           7:0] xgmii_txc,
    input logic                  xgmii_tx_valid,
    input logic                  pps_out,
    input logic [           1:0] periodic_out,
    input logic                  irq_tx,
    input logic                  irq_rx,
    input logic                  irq_sys
);

  localparam int ControlBits = AXI_STRB_W + 8 + 18;
  localparam longint ProgressCycles = 2000;

  logic [ControlBits-1:0] control;
  longint checked_cycles;
  logic reset_seen;

  assign control = {
    m_axi_awvalid,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    xgmii_txc,
    xgmii_tx_valid,
    pps_out,
    periodic_out,
    irq_tx,
    irq_rx,
    irq_sys
  };

  // Every control output is known once reset is released
  a_control_known :
  assert property (@(posedge clk) reset_seen && rst_n |-> !$isunknown(control))
  else
    $error(
        "tb_gate_chk: unknown control output: awvalid %b wstrb %b wlast %b wvalid %b bready %b arvalid %b rready %b, axil awready %b wready %b bvalid %b arready %b rvalid %b, txc %b tx_valid %b, pps %b periodic %b, irq tx %b rx %b sys %b",
        $sampled(m_axi_awvalid), $sampled(m_axi_wstrb), $sampled(m_axi_wlast),
        $sampled(m_axi_wvalid), $sampled(m_axi_bready), $sampled(m_axi_arvalid),
        $sampled(m_axi_rready), $sampled(s_axil_awready), $sampled(s_axil_wready),
        $sampled(s_axil_bvalid), $sampled(s_axil_arready), $sampled(s_axil_rvalid),
        $sampled(xgmii_txc), $sampled(xgmii_tx_valid), $sampled(pps_out), $sampled(periodic_out),
        $sampled(irq_tx), $sampled(irq_rx), $sampled(irq_sys));

  // Report the outputs entering and leaving reset, and count the checked cycles
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      if (rst_n === 1'b0 && reset_seen !== 1'b1) begin
        $display("tb_gate_chk: first reset edge, control outputs %b", control);
      end
      if (rst_n === 1'b0) reset_seen <= 1'b1;
    end else if (reset_seen === 1'b1) begin
      if (checked_cycles == 0) begin
        $display("tb_gate_chk: first cycle after reset, control outputs %b", control);
      end
      if (checked_cycles % ProgressCycles == ProgressCycles - 1) begin
        $display("tb_gate_chk: %0d cycles after reset at %0t", checked_cycles + 1, $time);
      end
      checked_cycles <= checked_cycles + 1;
    end
  end

  initial begin
    checked_cycles = 0;
    reset_seen = 1'b0;
  end

  // A run that never left reset checked nothing
  final begin
    if (checked_cycles == 0) begin
      $error("tb_gate_chk: no cycle after reset was checked");
    end else begin
      $display("tb_gate_chk: %0d cycles checked after reset", checked_cycles);
    end
  end

endmodule
