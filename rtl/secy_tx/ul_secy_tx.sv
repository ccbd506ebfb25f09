// Placeholder for ul_secy_tx

module ul_secy_tx
  import ul_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  ul_cfg_if.secy_tx               cfg,
  ul_rel_if.secy                  release_bus,
  ul_txrd_if.secy                 tx_read,
  ul_ks_if.client                 ks,
  ul_gh_if.client                 gh,
  ul_txs_if.secy                  tx_stream,
  ul_txpace_if.user               pace
);

endmodule
