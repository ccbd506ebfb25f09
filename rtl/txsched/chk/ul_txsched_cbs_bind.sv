// Credit-based shaper checker bind

bind ul_txsched_cbs ul_txsched_cbs_chk #(
    .SHAPERS (SHAPERS),
    .CYCLES_W(CYCLES_W),
    .CREDIT_W(CREDIT_W)
) u_txsched_cbs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rel_valid   (rel_valid),
    .rel_bytes   (rel_bytes),
    .allow       (allow),
    .hit         (b_hit),
    .active      (c_active),
    .clear       (c_clear),
    .shaper_class(c_class),
    .wire_left   (wire_left),
    .debit_left  (debit_left),
    .credit      (credit),
    .hi_limit    (b_hi),
    .lo_limit    (b_lo)
);
