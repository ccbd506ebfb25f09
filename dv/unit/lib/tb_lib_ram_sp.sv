// Single-port RAM wrapper testbench

module tb_lib_ram_sp;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned SHAPES = 7;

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
  ram_sp_harness #(
      .WIDTH(16),
      .DEPTH(64)
  ) u_shape0 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[0])
  );

  // four 256 x 256 macros in depth
  ram_sp_harness #(
      .WIDTH(256),
      .DEPTH(1024)
  ) u_shape1 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[1])
  );

  // 256 x 128 macros, two rows, padded width
  ram_sp_harness #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_shape2 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[2])
  );

  // 256 x 256 macros, two columns and two rows
  ram_sp_harness #(
      .WIDTH(300),
      .DEPTH(512)
  ) u_shape3 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[3])
  );

  // one 64 x 256 macro
  ram_sp_harness #(
      .WIDTH(256),
      .DEPTH(40)
  ) u_shape4 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[4])
  );

  // one 256 x 64 macro
  ram_sp_harness #(
      .WIDTH(64),
      .DEPTH(100)
  ) u_shape5 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[5])
  );

  // 256 x 32 macros, two rows
  ram_sp_harness #(
      .WIDTH(20),
      .DEPTH(400)
  ) u_shape6 (
      .clk       (clk),
      .start     (start),
      .operations(operations),
      .done      (done[6])
  );

  initial begin
    cycles = 0;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "lib_ram_sp";
    end
    start = 1'b0;
    if (!$value$plusargs("operations=%d", operations)) begin
      operations = 20000;
    end
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (&done);
    errors = u_shape0.errors + u_shape1.errors + u_shape2.errors + u_shape3.errors + u_shape4.errors + u_shape5.errors + u_shape6.errors;
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("%0d mismatches", errors);
    end
    $finish;
  end

endmodule
