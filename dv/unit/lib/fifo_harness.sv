// One FIFO with a random producer, a random consumer and a scoreboard

module fifo_harness #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  int   stall_percent,
    input  int   clear_permille,
    input  int   transfers,
    output logic done
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic                      clear;
  logic                      in_valid;
  logic                      in_ready;
  logic        [  WIDTH-1:0] in_data;
  logic                      out_valid;
  logic                      out_ready;
  logic        [  WIDTH-1:0] out_data;
  logic        [LEVEL_W-1:0] level;
  logic        [  WIDTH-1:0] expected  [$];
  int unsigned               errors;
  int unsigned               received;

  ul_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (level)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Check the outputs, then drive new random inputs
  always @(posedge clk) begin
    if (!rst_n) begin
      clear     <= 1'b0;
      in_valid  <= 1'b0;
      in_data   <= '0;
      out_ready <= 1'b0;
      errors   = 0;
      received = 0;
      done <= 1'b0;
      expected.delete();
    end else begin
      if (int'(level) != expected.size()) begin
        $error("depth %0d: level %0d, scoreboard holds %0d", DEPTH, level, expected.size());
        errors++;
      end
      if (in_ready !== (int'(level) < DEPTH)) begin
        $error("depth %0d: in_ready %0b at level %0d", DEPTH, in_ready, level);
        errors++;
      end
      if (clear) begin
        expected.delete();
      end else begin
        if (out_valid && out_ready) begin
          if (expected.size() == 0) begin
            $error("depth %0d: output while the scoreboard is empty", DEPTH);
            errors++;
          end else if (out_data !== expected[0]) begin
            $error("depth %0d: got %h, expected %h", DEPTH, out_data, expected[0]);
            errors++;
            void'(expected.pop_front());
          end else begin
            void'(expected.pop_front());
          end
          received++;
        end
        if (in_valid && in_ready) begin
          expected.push_back(in_data);
        end
      end

      // Hold a stalled word, otherwise offer a new one
      if (!(in_valid && !in_ready) || clear) begin
        in_valid <= ($urandom_range(99) >= stall_percent);
        in_data  <= random_word();
      end
      out_ready <= ($urandom_range(99) >= stall_percent);
      clear     <= ($urandom_range(999) < clear_permille);
      if (received >= transfers) begin
        done <= 1'b1;
      end
      if (received % 5000 == 0 && out_valid && out_ready) begin
        $display("depth %0d: %0d words through", DEPTH, received);
      end
    end
  end

endmodule
