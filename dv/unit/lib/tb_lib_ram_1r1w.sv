// 1R1W RAM wrapper testbench

module tb_lib_ram_1r1w;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned SHAPES = 5;

  logic                     clk;
  logic                     start;
  logic        [SHAPES-1:0] done;
  int                       operations;
  int unsigned              cycles;
  string                    test_name;
  int unsigned              errors;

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

  // flops
  ram_1r1w_harness #(
      .WIDTH(16),
      .DEPTH(64)
  ) u_shape0 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[0])
  );

  // eight 128 x 64 register files
  ram_1r1w_harness #(
      .WIDTH(128),
      .DEPTH(512)
  ) u_shape1 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[1])
  );

  // five 32 x 46 register files
  ram_1r1w_harness #(
      .WIDTH(200),
      .DEPTH(20)
  ) u_shape2 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[2])
  );

  // one 128 x 64 register file
  ram_1r1w_harness #(
      .WIDTH(64),
      .DEPTH(100)
  ) u_shape3 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[3])
  );

  // two 64 x 64 register files
  ram_1r1w_harness #(
      .WIDTH(100),
      .DEPTH(64)
  ) u_shape4 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[4])
  );

  initial begin
    cycles = 0;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "lib_ram_1r1w";
    end
    start = 1'b0;
    if (!$value$plusargs("operations=%d", operations)) begin
      operations = 20000;
    end
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (&done);
    errors = u_shape0.errors + u_shape1.errors + u_shape2.errors + u_shape3.errors + u_shape4.errors;
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("%0d mismatches", errors);
    end
    $finish;
  end

endmodule
