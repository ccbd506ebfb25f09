// Placeholder for ul_csr

module ul_csr
  import ul_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic [CSR_ADDR_W-1:0]   s_axil_awaddr,
  input  logic                    s_axil_awvalid,
  output logic                    s_axil_awready,
  input  logic [CSR_DATA_W-1:0]   s_axil_wdata,
  input  logic [3:0]              s_axil_wstrb,
  input  logic                    s_axil_wvalid,
  output logic                    s_axil_wready,
  output logic [1:0]              s_axil_bresp,
  output logic                    s_axil_bvalid,
  input  logic                    s_axil_bready,
  input  logic [CSR_ADDR_W-1:0]   s_axil_araddr,
  input  logic                    s_axil_arvalid,
  output logic                    s_axil_arready,
  output logic [CSR_DATA_W-1:0]   s_axil_rdata,
  output logic [1:0]              s_axil_rresp,
  output logic                    s_axil_rvalid,
  input  logic                    s_axil_rready,
  ul_cfg_if.csr                   cfg,
  ul_time_if.user                 time_bus,
  ul_keyrd_if.store               key_port,
  output logic                    irq_tx,
  output logic                    irq_rx,
  output logic                    irq_sys
);

endmodule
