// Bind the transmit SecY assertions

bind ul_secy_tx ul_secy_tx_chk u_secy_tx_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .release_valid  (release_valid),
    .token          (token),
    .tx_sc          (cfg.tx_sc),
    .tx_sa          (cfg.tx_sa),
    .exhausted      (cfg.tx_sa_exhausted),
    .pn_alloc       (pn_alloc),
    .pins_slot      (pins_slot),
    .pn_valid       (pn_valid_out),
    .read_valid     (read_valid),
    .read_first     (read_first),
    .stream_valid   (stream_valid),
    .stream_first   (stream_first),
    .line_overflow  (line_overflow),
    .line_underflow (line_underflow),
    .request_overrun(request_overrun),
    .ks_overflow    (ks_overflow),
    .ks_late        (ks_late),
    .gh_overflow    (gh_overflow),
    .former_clash   (former_clash),
    .tag_missing    (tag_missing)
);
