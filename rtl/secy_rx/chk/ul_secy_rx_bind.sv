// ul_secy_rx checker bindings

bind ul_secy_rx ul_secy_rx_chk u_secy_rx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .word_push    (word_push),
    .word_in_ready(word_in_ready),
    .delay_push   (delay_push),
    .delay_ready  (delay_in_ready),
    .gh_push      (gh_push),
    .gh_in_ready  (gh_in_ready),
    .tag_push     (tag_push),
    .tag_in_ready (tag_in_ready),
    .rec_push     (rec_push),
    .rec_in_ready (rec_in_ready),
    .frame_count  (frame_count),
    .blk_valid    (ks.blk_valid),
    .blk_ready    (ks.blk_ready),
    .blk_ctx      (ks.blk_ctx),
    .blk_counter  (ks.blk_counter),
    .gh_valid     (gh.valid),
    .gh_ready     (gh.ready),
    .gh_data      (gh.data),
    .gh_last      (gh.last),
    .rec_valid    (rx_buffer.rec_valid),
    .rec_ready    (rx_buffer.rec_ready),
    .rd_valid     (rx_buffer.rd_valid),
    .rd_ready     (rx_buffer.rd_ready),
    .rd_data_valid(rx_buffer.rd_data_valid),
    .line_write   (line_write)
);

bind ul_secy_rx_commit ul_secy_rx_pn_chk u_pn_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .check         (state == COMMIT_CHECK),
    .next_pn       (sa_next),
    .replay_window (replay_window),
    .replay_protect(replay_protect && validate_frames != ul_pkg::VALIDATE_DISABLED),
    .xpn           (ul_pkg::suite_is_xpn(frame.suite)),
    .wire_pn       (frame.wire_pn),
    .lowest_pn     (lowest_pn),
    .full_pn       (full_pn),
    .late          (late_raw)
);

bind ul_secy_rx_commit ul_secy_rx_commit_chk u_commit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .check          (state == COMMIT_CHECK),
    .decide         (state == COMMIT_DECIDE),
    .validate_frames(validate_frames),
    .verdict        (verdict),
    .xpn            (ul_pkg::suite_is_xpn(frame.suite)),
    .late           (late_raw),
    .icv_ok         (icv_ok),
    .full_pn        (full_pn),
    .check_full     (check_full),
    .lowest_pn      (lowest_pn),
    .next_pn        (sa_next)
);

bind ul_secy_rx_ram_fifo ul_secy_rx_ram_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_fifo_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .in_ready      (in_ready),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_data      (out_data),
    .level         (level),
    .stored        (stored),
    .reading       (reading),
    .bypass        (bypass),
    .stage_in_valid(stage_in_valid),
    .stage_in_ready(stage_in_ready)
);

bind ul_secy_rx_parse ul_secy_rx_parse_chk u_parse_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .in_valid     (in_valid),
    .in_first     (in_first),
    .in_last      (in_last),
    .room         (room),
    .in_frame     (in_frame),
    .arrive_active(arrive_active)
);
