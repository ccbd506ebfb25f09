// Placeholder for ul_secy_rx

module ul_secy_rx
  import ul_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  ul_cfg_if.secy_rx               cfg,
  ul_cfg_if.counters              counters,
  ul_rxs_if.secy                  rx_stream,
  ul_ks_if.client                 ks,
  ul_gh_if.client                 gh,
  ul_rxbuf_if.secy                rx_buffer
);

endmodule
