// Placeholder for ul_txdma

module ul_txdma
  import ul_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  ul_cfg_if.txdma                 cfg,
  ul_axi_if.manager               axi,
  ul_page_if.dma                  page,
  ul_txcpl_if.dma                 tx_cpl
);

endmodule
