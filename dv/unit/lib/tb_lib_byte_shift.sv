// Byte shifter testbench

module tb_lib_byte_shift;

  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic                clk;
  logic        [ 63:0] narrow_in;
  logic        [  2:0] narrow_shift;
  logic        [ 63:0] narrow_out;
  logic        [255:0] wide_in;
  logic        [  4:0] wide_shift;
  logic        [255:0] wide_out;
  int unsigned         errors;
  int unsigned         cycles;
  string               test_name;

  ul_byte_shift #(
      .BYTES(8)
  ) dut_narrow (
      .data_in (narrow_in),
      .shift   (narrow_shift),
      .data_out(narrow_out)
  );

  ul_byte_shift #(
      .BYTES(32)
  ) dut_wide (
      .data_in (wide_in),
      .shift   (wide_shift),
      .data_out(wide_out)
  );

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

  // Reference: output byte i is input byte i - shift, zero below
  function automatic logic [255:0] expected_shift(logic [255:0] value, int shift, int bytes);
    logic [255:0] result;
    result = '0;
    for (int i = 0; i < bytes; i++) begin
      if (i - shift >= 0) begin
        result[8*i+:8] = value[8*(i-shift)+:8];
      end
    end
    return result;
  endfunction

  initial begin
    int           vectors;
    logic [255:0] narrow_expected;
    errors = 0;
    cycles = 0;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "lib_byte_shift";
    end
    if (!$value$plusargs("vectors=%d", vectors)) begin
      vectors = 5000;
    end
    for (int i = 0; i < vectors; i++) begin
      narrow_in = {$urandom, $urandom};
      narrow_shift = 3'($urandom);
      for (int word = 0; word < 8; word++) begin
        wide_in[32*word+:32] = $urandom;
      end
      wide_shift = (i < 32) ? 5'(i) : 5'($urandom);
      @(posedge clk);
      narrow_expected = expected_shift(256'(narrow_in), int'(narrow_shift), 8);
      if (narrow_out !== narrow_expected[63:0]) begin
        $error("8-byte shift %0d of %016h gave %016h", narrow_shift, narrow_in, narrow_out);
        errors++;
      end
      if (wide_out !== expected_shift(wide_in, int'(wide_shift), 32)) begin
        $error("32-byte shift %0d gave a wrong result", wide_shift);
        errors++;
      end
      if (i % 1000 == 0) begin
        $display("vector %0d of %0d", i, vectors);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("%0d mismatches", errors);
    end
    $finish;
  end

endmodule
