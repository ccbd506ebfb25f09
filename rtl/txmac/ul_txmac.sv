// Placeholder for ul_txmac

module ul_txmac
  import ul_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  ul_cfg_if.txmac                 cfg,
  ul_time_if.user                 time_bus,
  ul_txs_if.mac                   tx_stream,
  ul_sfd_if.mac                   sfd,
  ul_txpace_if.mac                pace,
  output logic [63:0]             xgmii_txd,
  output logic [7:0]              xgmii_txc,
  output logic                    xgmii_tx_valid
);

endmodule
