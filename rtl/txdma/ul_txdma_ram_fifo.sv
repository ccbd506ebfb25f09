// TX DMA RAM-backed FIFO

module ul_txdma_ram_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned HOLD_W = 2;

  logic [ ADDR_W-1:0] wr_ptr;
  logic [ ADDR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] ram_count;
  logic               read_pending;
  logic [  WIDTH-1:0] ram_rd_data;

  // Two output registers, so a pop every cycle never waits on the RAM
  logic [  WIDTH-1:0] hold_data      [2];
  logic [ HOLD_W-1:0] hold_count;

  logic               push;
  logic               pop;
  logic               read_issue;
  logic [ HOLD_W-1:0] hold_after_pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign hold_after_pop = hold_count - HOLD_W'(pop);

  // Read ahead while the output registers have room for the data in flight
  assign read_issue = (ram_count != '0) && ((hold_after_pop + HOLD_W'(read_pending)) < HOLD_W'(2));

  assign in_ready = (level != COUNT_W'(DEPTH));
  assign out_valid = (hold_count != '0);
  assign out_data = hold_data[0];

  ul_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(in_data),
      .rd_en  (read_issue),
      .rd_addr(rd_ptr),
      .rd_data(ram_rd_data)
  );

  // Move pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      ram_count <= '0;
      read_pending <= 1'b0;
      hold_count <= '0;
      level <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == ADDR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (read_issue) begin
        rd_ptr <= (rd_ptr == ADDR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      ram_count <= ram_count + COUNT_W'(push) - COUNT_W'(read_issue);
      read_pending <= read_issue;
      hold_count <= hold_after_pop + HOLD_W'(read_pending);
      // Count from the handshakes so that the level leaves a flop for the parser credit
      level <= level + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Shift out the head and append the returned word
  always_ff @(posedge clk) begin
    if (pop) begin
      hold_data[0] <= hold_data[1];
    end
    if (read_pending) begin
      hold_data[hold_after_pop[0]] <= ram_rd_data;
    end
  end

endmodule
