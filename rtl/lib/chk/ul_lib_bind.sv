// Library checker binds

bind ul_fifo ul_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level)
);

bind ul_ram_sp ul_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind ul_ram_1r1w ul_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
