// ul_secy_rx assertions

module ul_secy_rx_chk
  import ul_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                clear,
    input logic                word_push,
    input logic                word_in_ready,
    input logic                delay_push,
    input logic                delay_ready,
    input logic                gh_push,
    input logic                gh_in_ready,
    input logic                tag_push,
    input logic                tag_in_ready,
    input logic                rec_push,
    input logic                rec_in_ready,
    input logic [         3:0] frame_count,
    input logic                blk_valid,
    input logic                blk_ready,
    input logic [TX_CTX_W-1:0] blk_ctx,
    input logic [        31:0] blk_counter,
    input logic                gh_valid,
    input logic                gh_ready,
    input logic [       127:0] gh_data,
    input logic                gh_last,
    input logic                rec_valid,
    input logic                rec_ready,
    input logic                rd_valid,
    input logic                rd_ready,
    input logic                rd_data_valid,
    input logic                line_write
);

  // Internal FIFOs never overflow
  assert property (@(posedge clk) disable iff (!rst_n) word_push |-> word_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) delay_push |-> delay_ready);
  assert property (@(posedge clk) disable iff (!rst_n) gh_push |-> gh_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) frame_count <= 4'd8);

  // At most one record every three cycles, which the counter queue is sized for
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |=> !rec_push [* 2]);

  // Keystream and GHASH requests hold until taken, and a clear withdraws them. The clear
  // stands in the antecedent because disable iff reads current values, and those already
  // show the clear gone when the attempt of the clear cycle is judged.
  assert property (@(posedge clk) disable iff (!rst_n)
    blk_valid && !blk_ready && !clear |=> blk_valid && $stable(
      blk_ctx
  ) && $stable(
      blk_counter
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    gh_valid && !gh_ready && !clear |=> gh_valid && $stable(
      gh_data
  ) && $stable(
      gh_last
  ));

  // Buffer reads: writes first, data exactly RXBUF_RD_LATENCY cycles after acceptance. A clear
  // in the cycle of the read or before its data drops the read, with the DMA that asked.
  assert property (@(posedge clk) disable iff (!rst_n) line_write |-> !rd_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && rd_ready && !clear ##1 !clear [* (RXBUF_RD_LATENCY - 1)] |=> rd_data_valid);

endmodule
