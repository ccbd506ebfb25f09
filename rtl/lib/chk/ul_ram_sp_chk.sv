// Single-port RAM checker

module ul_ram_sp_chk #(
    parameter int unsigned DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  a_addr_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH)
  else $error("ul_ram_sp: address %0d past depth %0d", addr, DEPTH);

  a_addr_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("ul_ram_sp: unknown control with enable set");

endmodule
