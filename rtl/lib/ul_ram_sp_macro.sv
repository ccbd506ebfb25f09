// One single-port macro of the chosen shape

module ul_ram_sp_macro #(
    parameter int unsigned MACRO_DEPTH = 256,
    parameter int unsigned MACRO_WIDTH = 256
) (
    input  logic                           clk,
    input  logic                           ce,
    input  logic                           we,
    input  logic [$clog2(MACRO_DEPTH)-1:0] addr,
    input  logic [        MACRO_WIDTH-1:0] wdata,
    output logic [        MACRO_WIDTH-1:0] rdata
);

  if (MACRO_DEPTH == 64 && MACRO_WIDTH == 256) begin : g_64x256
    fakeram7_64x256 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : g_256x256
    fakeram7_256x256 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 128) begin : g_256x128
    fakeram_256x128 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : g_256x64
    fakeram_256x64 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
    fakeram7_256x32 u_ram (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_unsupported
    $error("ul_ram_sp_macro: no macro of this shape");
  end

endmodule
