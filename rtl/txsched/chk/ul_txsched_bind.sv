// TX scheduler checker bind

bind ul_txsched ul_txsched_chk u_txsched_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (cfg.tx_clear),
    .rate_10g      (cfg.rate_10g),
    .phase         (pace.phase),
    .head_valid    (heads.head_valid),
    .cmd_valid     (heads.cmd_valid),
    .cmd_class     (heads.cmd_class),
    .cmd_desc_index(heads.head[heads.cmd_class].frame.desc_index),
    .cmd_release   (heads.cmd_release),
    .cmd_lane4     (heads.cmd_lane4),
    .rel_valid     (release_bus.valid),
    .token         (release_bus.token),
    .pn_valid      (release_bus.pn_valid),
    .sfd_valid     (sfd.valid),
    .ts_waiting    (ts_waiting),
    .cpl_valid     (tx_cpl.valid),
    .cpl_ready     (tx_cpl.ready),
    .cpl_rec       (tx_cpl.rec),
    .cpl_level     (u_cpl.level)
);
