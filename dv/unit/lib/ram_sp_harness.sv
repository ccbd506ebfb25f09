// One single-port RAM against a reference array

module ram_sp_harness #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic clk,
    input  logic start,
    input  int   operations,
    output logic done
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic                     en;
  logic                     we;
  logic        [ADDR_W-1:0] addr;
  logic        [ WIDTH-1:0] wdata;
  logic        [ WIDTH-1:0] rdata;
  logic        [ WIDTH-1:0] reference[DEPTH];
  bit                       written  [DEPTH];
  int unsigned              errors;
  int unsigned              reads;

  ul_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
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
    done = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wait (start);

    // Fill every word once, then mix reads and writes
    for (int i = 0; i < DEPTH + operations; i++) begin
      @(posedge clk);
      #1;
      if (check) begin
        reads++;
        if (rdata !== expected) begin
          $error("%0d x %0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
          errors++;
        end
      end
      if (i < DEPTH) begin
        en   = 1'b1;
        we   = 1'b1;
        addr = ADDR_W'(i);
      end else begin
        en   = ($urandom_range(9) != 0);
        we   = ($urandom_range(2) == 0);
        addr = ADDR_W'($urandom_range(DEPTH - 1));
      end
      wdata = random_word();
      check = en && !we && written[addr];
      expected = reference[addr];
      if (en && we) begin
        reference[addr] = wdata;
        written[addr]   = 1'b1;
      end
    end

    @(posedge clk);
    #1;
    en = 1'b0;
    $display("%0d x %0d: %0d reads checked", DEPTH, WIDTH, reads);
    done = 1'b1;
  end

endmodule
