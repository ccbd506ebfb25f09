// Placeholder for ul_rxdma

module ul_rxdma
  import ul_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  ul_cfg_if.rxdma                 cfg,
  ul_rxbuf_if.dma                 rx_buffer,
  ul_axi_if.manager               axi
);

endmodule
