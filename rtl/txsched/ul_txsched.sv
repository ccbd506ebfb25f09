// Placeholder for ul_txsched

module ul_txsched
  import ul_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  ul_cfg_if.txsched               cfg,
  ul_time_if.user                 time_bus,
  ul_head_if.sched                heads,
  ul_rel_if.sched                 release_bus,
  ul_sfd_if.sched                 sfd,
  ul_txcpl_if.sched               tx_cpl,
  ul_txpace_if.user               pace
);

endmodule
