// Clock checker bind

bind ul_phc ul_phc_chk u_phc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .any_write  (any_write),
    .busy       (busy),
    .now_changed(now_changed),
    .now_ptp    (now_ptp),
    .now_flat   (now_flat),
    .ahead_ptp  (ahead_ptp),
    .ahead_flat (ahead_flat)
);
