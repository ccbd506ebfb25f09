// Placeholder for ul_gcm

module ul_gcm
  import ul_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  ul_ks_if.engine                 tx_ks,
  ul_gh_if.engine                 tx_gh,
  ul_ks_if.engine                 rx_ks,
  ul_gh_if.engine                 rx_gh,
  ul_keyrd_if.engine              key_port
);

endmodule
