// Placeholder for ul_txbuf

module ul_txbuf
  import ul_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  ul_cfg_if.txbuf                 cfg,
  ul_page_if.buffer               page,
  ul_head_if.buffer               heads,
  ul_txrd_if.buffer               tx_read,
  ul_txpace_if.user               pace
);

endmodule
