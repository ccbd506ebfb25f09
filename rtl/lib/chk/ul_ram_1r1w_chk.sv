// One-read one-write RAM checker

module ul_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 128
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> int'(wr_addr) < DEPTH)
  else $error("ul_ram_1r1w: write address %0d past depth %0d", wr_addr, DEPTH);

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> int'(rd_addr) < DEPTH)
  else $error("ul_ram_1r1w: read address %0d past depth %0d", rd_addr, DEPTH);

  a_addr_known :
  assert property (@(posedge clk) (wr_en || rd_en) |-> !$isunknown({wr_en, rd_en}))
  else $error("ul_ram_1r1w: unknown enables");

endmodule
