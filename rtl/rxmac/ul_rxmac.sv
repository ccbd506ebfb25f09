// Placeholder for ul_rxmac

module ul_rxmac
  import ul_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  ul_cfg_if.rxmac                 cfg,
  ul_time_if.user                 time_bus,
  input  logic [63:0]             xgmii_rxd,
  input  logic [7:0]              xgmii_rxc,
  input  logic                    xgmii_rx_valid,
  ul_rxs_if.mac                   rx_stream
);

endmodule
