// ul_rxmac checker binding

bind ul_rxmac ul_rxmac_chk u_rxmac_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (cfg.rx_clear),
    .in_valid     (in_valid),
    .state        (state),
    .tail_pending (tail_pending),
    .asm_valid    (asm_valid),
    .asm_last     (asm_last),
    .asm_nbytes   (asm_nbytes),
    .stream_valid (rx_stream.valid),
    .stream_first (rx_stream.first),
    .stream_last  (rx_stream.last),
    .stream_nbytes(rx_stream.nbytes)
);
