// Single-port RAM wrapper

module ul_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Macro shape: the 64-deep macro only comes 256 bits wide
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64 && WIDTH > 128) ? 64 : 256;
  localparam int unsigned MACRO_WIDTH =
      (MACRO_DEPTH == 64 || WIDTH > 128) ? 256 :
      (WIDTH > 64) ? 128 :
      (WIDTH > 32) ? 64 : 32;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILE_W = COLUMNS * MACRO_WIDTH;

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] cells[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          cells[addr] <= wdata;
        end else begin
          rdata <= cells[addr];
        end
      end
    end

  end else begin : g_macros

    logic [ROW_W+MACRO_ADDR_W-1:0] wide_addr;
    logic [      MACRO_ADDR_W-1:0] macro_addr;
    logic [             ROW_W-1:0] row;
    logic [             ROW_W-1:0] read_row;
    logic [            TILE_W-1:0] tile_wdata;
    logic [            TILE_W-1:0] row_rdata  [ROWS];
    logic [             WIDTH-1:0] selected;

    // Split the address into row and macro address
    assign wide_addr  = (ROW_W + MACRO_ADDR_W)'(addr);
    assign macro_addr = wide_addr[MACRO_ADDR_W-1:0];
    assign row        = wide_addr[MACRO_ADDR_W+:ROW_W];
    assign tile_wdata = TILE_W'(wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        ul_ram_sp_macro #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk  (clk),
            .ce   (en && (row == ROW_W'(r))),
            .we   (we),
            .addr (macro_addr),
            .wdata(tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Remember which row a read came from
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    always_comb begin
      selected = row_rdata[0][WIDTH-1:0];
      for (int r = 1; r < ROWS; r++) begin
        if (read_row == ROW_W'(r)) begin
          selected = row_rdata[r][WIDTH-1:0];
        end
      end
    end

    assign rdata = selected;

  end

endmodule
