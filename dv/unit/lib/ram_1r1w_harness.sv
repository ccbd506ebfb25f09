// One 1R1W RAM against a reference array

module ram_1r1w_harness #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input  logic clk,
    input  logic start,
    input  int   operations,
    output logic done
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic                     wr_en;
  logic        [ADDR_W-1:0] wr_addr;
  logic        [ WIDTH-1:0] wr_data;
  logic                     rd_en;
  logic        [ADDR_W-1:0] rd_addr;
  logic        [ WIDTH-1:0] rd_data;
  logic        [ WIDTH-1:0] reference  [DEPTH];
  bit                       written    [DEPTH];
  int unsigned              errors;
  int unsigned              reads;
  int unsigned              collisions;

  ul_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    logic [WIDTH-1:0] expected;
    bit               check;
    check = 1'b0;
    expected = '0;
    errors = 0;
    reads = 0;
    collisions = 0;
    done = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    wait (start);

    // Fill every word once, then read and write at random, sometimes the same word
    for (int i = 0; i < DEPTH + operations; i++) begin
      @(posedge clk);
      #1;
      if (check) begin
        reads++;
        if (rd_data !== expected) begin
          $error("%0d x %0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
          errors++;
        end
      end
      if (i < DEPTH) begin
        wr_en   = 1'b1;
        wr_addr = ADDR_W'(i);
        rd_en   = 1'b0;
      end else begin
        wr_en   = ($urandom_range(1) == 0);
        wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
        rd_en   = ($urandom_range(3) != 0);
        rd_addr = ($urandom_range(4) == 0) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
        if (wr_en && rd_en && rd_addr == wr_addr) begin
          collisions++;
        end
      end
      wr_data = random_word();

      // Expect the old data when the read hits the word being written
      check = rd_en && written[rd_addr];
      expected = reference[rd_addr];
      if (wr_en) begin
        reference[wr_addr] = wr_data;
        written[wr_addr]   = 1'b1;
      end
    end

    @(posedge clk);
    #1;
    wr_en = 1'b0;
    rd_en = 1'b0;
    $display("%0d x %0d: %0d reads checked, %0d on the word being written", DEPTH, WIDTH, reads,
             collisions);
    done = 1'b1;
  end

endmodule
