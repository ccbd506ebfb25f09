// ul_secy_rx_ram_fifo assertions

module ul_secy_rx_ram_fifo_chk #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] level,
    input logic [$clog2(DEPTH+1)-1:0] stored,
    input logic                       reading,
    input logic                       bypass,
    input logic                       stage_in_valid,
    input logic                       stage_in_ready
);

  // Counts stay within the RAM
  assert property (@(posedge clk) disable iff (!rst_n) int'(stored) <= DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |-> int'(level) == DEPTH);

  // The output stage is filled from one side at a time and never overflows
  assert property (@(posedge clk) disable iff (!rst_n) !(reading && bypass));
  assert property (@(posedge clk) disable iff (!rst_n) stage_in_valid |-> stage_in_ready);

  // Output holds until taken. The clear is sampled in the property, because disable iff sees
  // its current value, which has already dropped when the attempt that samples it starts.
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !clear |=> clear || (out_valid && $stable(
      out_data
  )));

  // Nothing is offered while empty
  assert property (@(posedge clk) disable iff (!rst_n) level == '0 |-> !out_valid);

endmodule
