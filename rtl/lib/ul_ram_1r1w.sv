// One-read one-write RAM wrapper

module ul_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Macro shape: 32 x 46, 64 x 64 or 128 x 64 register files
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILE_W = COLUMNS * MACRO_WIDTH;

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] cells[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        cells[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= cells[rd_addr];
      end
    end

  end else begin : g_macros

    logic [ROW_W+MACRO_ADDR_W-1:0] wide_wr_addr;
    logic [ROW_W+MACRO_ADDR_W-1:0] wide_rd_addr;
    logic [             ROW_W-1:0] wr_row;
    logic [             ROW_W-1:0] rd_row;
    logic [             ROW_W-1:0] read_row;
    logic [            TILE_W-1:0] tile_wdata;
    logic [            TILE_W-1:0] row_rdata    [ROWS];
    logic [             WIDTH-1:0] selected;

    // Split both addresses into row and macro address
    assign wide_wr_addr = (ROW_W + MACRO_ADDR_W)'(wr_addr);
    assign wide_rd_addr = (ROW_W + MACRO_ADDR_W)'(rd_addr);
    assign wr_row       = wide_wr_addr[MACRO_ADDR_W+:ROW_W];
    assign rd_row       = wide_rd_addr[MACRO_ADDR_W+:ROW_W];
    assign tile_wdata   = TILE_W'(wr_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        ul_ram_1r1w_macro #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk    (clk),
            .wr_en  (wr_en && (wr_row == ROW_W'(r))),
            .wr_addr(wide_wr_addr[MACRO_ADDR_W-1:0]),
            .wr_data(tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_en  (rd_en && (rd_row == ROW_W'(r))),
            .rd_addr(wide_rd_addr[MACRO_ADDR_W-1:0]),
            .rd_data(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Remember which row a read came from
    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_row <= rd_row;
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

    assign rd_data = selected;

  end

endmodule
