// FIFO on a one-read one-write RAM

module ul_secy_rx_ram_fifo #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned STAGE_DEPTH = 4;
  localparam int unsigned STAGE_LEVEL_W = $clog2(STAGE_DEPTH + 1);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // RAM pointers, entries not yet read, and a read in flight
  logic [       ADDR_W-1:0] write_addr;
  logic [       ADDR_W-1:0] read_addr;
  logic [      LEVEL_W-1:0] stored;
  logic                     reading;
  logic [        WIDTH-1:0] ram_data;

  // Output stage
  logic                     stage_in_valid;
  logic [        WIDTH-1:0] stage_in_data;
  logic [STAGE_LEVEL_W-1:0] stage_level;
  // Space for every read is reserved before it is issued, so the stage is never full here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     stage_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                     push;
  logic                     bypass;
  logic                     ram_write;
  logic                     ram_read;

  assign level = stored + LEVEL_W'(reading) + LEVEL_W'(stage_level);
  assign in_ready = level < LEVEL_W'(DEPTH);
  assign push = in_valid && in_ready;

  // Go straight to the output stage while the RAM holds nothing, to keep the flop FIFO latency
  assign bypass = push && stored == '0 && !reading && stage_level < STAGE_LEVEL_W'(STAGE_DEPTH);
  assign ram_write = push && !bypass;

  // Read ahead while the stage has room for everything in flight
  assign ram_read = stored != '0 &&
                    (STAGE_LEVEL_W + 1)'(stage_level) + (STAGE_LEVEL_W + 1)'(reading) <
                    (STAGE_LEVEL_W + 1)'(STAGE_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_addr <= '0;
      read_addr <= '0;
      stored <= '0;
      reading <= 1'b0;
    end else begin
      if (ram_write) begin
        write_addr <= (write_addr == LAST_ADDR) ? '0 : write_addr + ADDR_W'(1);
      end
      if (ram_read) begin
        read_addr <= (read_addr == LAST_ADDR) ? '0 : read_addr + ADDR_W'(1);
      end
      case ({
        ram_write, ram_read
      })
        2'b10:   stored <= stored + LEVEL_W'(1);
        2'b01:   stored <= stored - LEVEL_W'(1);
        default: stored <= stored;
      endcase
      reading <= ram_read;
    end
  end

  ul_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(write_addr),
      .wr_data(in_data),
      .rd_en  (ram_read),
      .rd_addr(read_addr),
      .rd_data(ram_data)
  );

  // Fill the stage from the RAM or the bypass, never both in one cycle
  assign stage_in_valid = reading || bypass;
  assign stage_in_data  = reading ? ram_data : in_data;

  ul_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (stage_in_valid),
      .in_ready (stage_in_ready),
      .in_data  (stage_in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (stage_level)
  );

endmodule
