// One register-file macro of the chosen shape

module ul_ram_1r1w_macro #(
    parameter int unsigned MACRO_DEPTH = 128,
    parameter int unsigned MACRO_WIDTH = 64
) (
    input  logic                           clk,
    input  logic                           wr_en,
    input  logic [$clog2(MACRO_DEPTH)-1:0] wr_addr,
    input  logic [        MACRO_WIDTH-1:0] wr_data,
    input  logic                           rd_en,
    input  logic [$clog2(MACRO_DEPTH)-1:0] rd_addr,
    output logic [        MACRO_WIDTH-1:0] rd_data
);

  // Write whole words only
  localparam logic [MACRO_WIDTH-1:0] FULL_MASK = '1;

  if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_regfile (
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (FULL_MASK),
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_regfile (
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (FULL_MASK),
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data)
    );
  end else if (MACRO_DEPTH == 32 && MACRO_WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_regfile (
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (FULL_MASK),
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data)
    );
  end else begin : g_unsupported
    $error("ul_ram_1r1w_macro: no register file of this shape");
  end

endmodule
