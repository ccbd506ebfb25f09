// FIFO testbench with random backpressure

module tb_lib_fifo;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic              clk;
  logic              rst_n;
  int unsigned       cycles;
  string             test_name;
  int unsigned       errors;
  int                stall_percent;
  int                clear_permille;
  int                transfers;
  logic        [3:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  initial begin
    if (!$value$plusargs("stall=%d", stall_percent)) begin
      stall_percent = 40;
    end
    if (!$value$plusargs("clear=%d", clear_permille)) begin
      clear_permille = 2;
    end
    if (!$value$plusargs("transfers=%d", transfers)) begin
      transfers = 20000;
    end
  end

  // Several depths, including one that is not a power of two
  fifo_harness #(
      .WIDTH(16),
      .DEPTH(1)
  ) u_depth1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .stall_percent (stall_percent),
      .clear_permille(clear_permille),
      .transfers     (transfers),
      .done          (done[0])
  );

  fifo_harness #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_depth4 (
      .clk           (clk),
      .rst_n         (rst_n),
      .stall_percent (stall_percent),
      .clear_permille(clear_permille),
      .transfers     (transfers),
      .done          (done[1])
  );

  fifo_harness #(
      .WIDTH(33),
      .DEPTH(5)
  ) u_depth5 (
      .clk           (clk),
      .rst_n         (rst_n),
      .stall_percent (stall_percent),
      .clear_permille(clear_permille),
      .transfers     (transfers),
      .done          (done[2])
  );

  fifo_harness #(
      .WIDTH(64),
      .DEPTH(16)
  ) u_depth16 (
      .clk           (clk),
      .rst_n         (rst_n),
      .stall_percent (stall_percent),
      .clear_permille(clear_permille),
      .transfers     (transfers),
      .done          (done[3])
  );

  initial begin
    cycles = 0;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "lib_fifo";
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    errors = u_depth1.errors + u_depth4.errors + u_depth5.errors + u_depth16.errors;
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("%0d mismatches", errors);
    end
    $finish;
  end

endmodule
