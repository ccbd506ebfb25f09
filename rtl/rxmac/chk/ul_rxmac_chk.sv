// ul_rxmac assertions

module ul_rxmac_chk
  import ul_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       in_valid,
    input logic [1:0] state,
    input logic       tail_pending,
    input logic       asm_valid,
    input logic       asm_last,
    input logic [3:0] asm_nbytes,
    input logic       stream_valid,
    input logic       stream_first,
    input logic       stream_last,
    input logic [3:0] stream_nbytes
);

  localparam logic [1:0] STATE_DATA = 2'd2;

  // Track frames on the output stream
  logic out_in_frame;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_in_frame <= 1'b0;
    end else if (stream_valid) begin
      out_in_frame <= !stream_last;
    end
  end

  // A lane-4 frame end never meets a data word of the next frame
  assert property (@(posedge clk) disable iff (!rst_n)
    tail_pending |-> !(in_valid && state == STATE_DATA));

  // Assembled words are whole except the last
  assert property (@(posedge clk) disable iff (!rst_n)
    asm_valid && !asm_last |-> asm_nbytes == 4'd8);

  // Output frames open with first and close with last
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid && !out_in_frame |-> stream_first);
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid && out_in_frame |-> !stream_first);
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid |-> stream_nbytes >= 4'd1 && stream_nbytes <= 4'd8);
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid && !stream_last |-> stream_nbytes == 4'd8);

endmodule
