// CRC-32 step testbench

module tb_lib_crc;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam logic [31:0] POLY_NORMAL = 32'h04C1_1DB7;

  logic               clk;
  logic        [31:0] crc_in;
  logic        [63:0] data;
  logic        [ 3:0] nbytes;
  logic        [31:0] crc_out;
  int unsigned        errors;
  int unsigned        cycles;
  string              test_name;

  ul_crc32_64 dut (
      .crc_in (crc_in),
      .data   (data),
      .nbytes (nbytes),
      .crc_out(crc_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  function automatic logic [31:0] reverse32(logic [31:0] value);
    logic [31:0] result;
    for (int i = 0; i < 32; i++) begin
      result[i] = value[31-i];
    end
    return result;
  endfunction

  // Reference: MSB-first register with the normal polynomial, bytes fed LSB first
  function automatic logic [31:0] reference_byte(logic [31:0] normal, logic [7:0] value);
    logic [31:0] state;
    logic        feedback;
    state = normal;
    for (int i = 0; i < 8; i++) begin
      feedback = state[31] ^ value[i];
      state = {state[30:0], 1'b0};
      if (feedback) begin
        state = state ^ POLY_NORMAL;
      end
    end
    return state;
  endfunction

  // Feed a byte string through the design in random chunks and return the FCS
  task automatic run_bytes(input byte unsigned bytes[$], input bit random_chunks,
                           output logic [31:0] fcs);
    logic [31:0] running;
    logic [31:0] normal;
    int          position;
    int          chunk;
    running  = 32'hFFFF_FFFF;
    normal   = 32'hFFFF_FFFF;
    position = 0;
    while (position < bytes.size()) begin
      chunk = random_chunks ? $urandom_range(8, 1) : 8;
      if (chunk > bytes.size() - position) begin
        chunk = bytes.size() - position;
      end
      data = {$urandom, $urandom};
      for (int lane = 0; lane < chunk; lane++) begin
        data[8*lane+:8] = bytes[position+lane];
        normal = reference_byte(normal, bytes[position+lane]);
      end
      crc_in = running;
      nbytes = 4'(chunk);
      @(posedge clk);
      if (crc_out !== reverse32(normal)) begin
        $error("crc step: got %08h, reference %08h after %0d bytes", crc_out, reverse32(normal),
               position + chunk);
        errors++;
      end
      running = crc_out;
      position += chunk;
    end
    fcs = ~running;
  endtask

  task automatic check_known(input string text, input logic [31:0] expected);
    byte unsigned bytes[$];
    logic [31:0] fcs;
    for (int i = 0; i < text.len(); i++) begin
      bytes.push_back(text[i]);
    end
    run_bytes(bytes, 1'b1, fcs);
    if (fcs !== expected) begin
      $error("known value for '%s': got %08h, expected %08h", text, fcs, expected);
      errors++;
    end else begin
      $display("known value for '%s' = %08h", text, fcs);
    end
  endtask

  task automatic check_pattern(input int length, input bit zero, input logic [31:0] expected);
    byte unsigned bytes[$];
    logic [31:0] fcs;
    for (int i = 0; i < length; i++) begin
      bytes.push_back(zero ? 8'h00 : 8'(i));
    end
    run_bytes(bytes, 1'b0, fcs);
    if (fcs !== expected) begin
      $error("known value for %0d-byte pattern: got %08h, expected %08h", length, fcs, expected);
      errors++;
    end else begin
      $display("known value for %0d-byte pattern = %08h", length, fcs);
    end
  endtask

  initial begin
    byte unsigned        bytes  [$];
    logic         [31:0] fcs;
    int                  frames;
    errors = 0;
    cycles = 0;
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "lib_crc";
    end
    crc_in = '1;
    data   = '0;
    nbytes = 4'd8;
    if (!$value$plusargs("frames=%d", frames)) begin
      frames = 400;
    end
    repeat (2) @(posedge clk);

    // Check values from zlib.crc32
    check_known("123456789", 32'hCBF4_3926);
    check_known("The quick brown fox jumps over the lazy dog", 32'h414F_A339);
    check_pattern(60, 1'b1, 32'h0412_8908);
    check_pattern(64, 1'b0, 32'h100E_CE8C);

    // Compare random frames with the reference byte by byte
    for (int frame = 0; frame < frames; frame++) begin
      bytes.delete();
      repeat ($urandom_range(
          2000, 1
      )) begin
        bytes.push_back(8'($urandom));
      end
      run_bytes(bytes, 1'b1, fcs);
      if (frame % 100 == 0) begin
        $display("frame %0d of %0d, %0d bytes, fcs %08h", frame, frames, bytes.size(), fcs);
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
