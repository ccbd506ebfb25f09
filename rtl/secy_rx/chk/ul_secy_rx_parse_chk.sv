// ul_secy_rx_parse assertions

module ul_secy_rx_parse_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic in_first,
    input logic in_last,
    input logic room,
    input logic in_frame,
    input logic arrive_active
);

  // Track the arriving frame from the stream alone
  logic stream_in_frame;
  logic stream_admitted;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stream_in_frame <= 1'b0;
      stream_admitted <= 1'b0;
    end else if (in_valid) begin
      if (in_first) begin
        stream_in_frame <= !in_last;
        stream_admitted <= room;
      end else if (in_last) begin
        stream_in_frame <= 1'b0;
      end
    end
  end

  // Frame state follows the stream framing
  a_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || clear) in_frame == stream_in_frame)
  else $error("ul_secy_rx_parse: frame state differs from the stream framing");

  // Arrival is reported only for an admitted frame in progress
  a_arrive_active :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      arrive_active == (stream_in_frame && stream_admitted))
  else $error("ul_secy_rx_parse: arrival reported outside an admitted frame");

endmodule
