// Flop FIFO

module ul_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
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

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  logic [  WIDTH-1:0] slots     [DEPTH];
  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [LEVEL_W-1:0] count;
  logic               push;
  logic               pop;

  assign in_ready  = (count != FULL_LEVEL);
  assign out_valid = (count != '0);
  assign level     = count;

  // Select the head from decoded slots when DEPTH is not a power of two, so no read passes the array
  if (DEPTH == (1 << PTR_W)) begin : g_index_read
    assign out_data = slots[read_ptr];
  end else begin : g_decoded_read
    always_comb begin
      out_data = '0;
      for (int i = 0; i < DEPTH; i++) begin
        out_data = out_data | ({WIDTH{read_ptr == PTR_W'(i)}} & slots[i]);
      end
    end
  end

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Advance pointers and level
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LAST_SLOT) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == LAST_SLOT) ? '0 : read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Store data
  always_ff @(posedge clk) begin
    if (push) begin
      slots[write_ptr] <= in_data;
    end
  end

endmodule
