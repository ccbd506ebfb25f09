// Earliest launch head

module ul_txsched_minsel
  import ul_pkg::*;
#(
    parameter int unsigned KEY_W = 48
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic [NUM_CLASSES-1:0] key_valid,
    input  logic [      KEY_W-1:0] key      [NUM_CLASSES],
    output logic                   min_valid,
    output logic [    CLASS_W-1:0] min_class
);

  localparam int unsigned PAIRS = NUM_CLASSES / 2;
  localparam int unsigned QUADS = NUM_CLASSES / 4;

  logic [  PAIRS-1:0] pair_valid;
  logic [CLASS_W-1:0] pair_class [PAIRS];
  logic [  KEY_W-1:0] pair_key   [PAIRS];
  logic [  QUADS-1:0] quad_valid;
  logic [CLASS_W-1:0] quad_class [QUADS];
  logic [  KEY_W-1:0] quad_key   [QUADS];

  // Keep the smaller key of each pair, lower class on a tie
  function automatic logic take_right(logic left_valid, logic [KEY_W-1:0] left_key,
                                      logic right_valid, logic [KEY_W-1:0] right_key);
    return right_valid && (!left_valid || (right_key < left_key));
  endfunction

  // Reduce eight keys to four, then two, then one, one level per cycle
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pair_valid <= '0;
      quad_valid <= '0;
      min_valid  <= 1'b0;
      min_class  <= '0;
      for (int p = 0; p < PAIRS; p++) begin
        pair_class[p] <= '0;
        pair_key[p]   <= '0;
      end
      for (int q = 0; q < QUADS; q++) begin
        quad_class[q] <= '0;
        quad_key[q]   <= '0;
      end
    end else begin
      for (int p = 0; p < PAIRS; p++) begin
        if (take_right(key_valid[2*p], key[2*p], key_valid[2*p+1], key[2*p+1])) begin
          pair_class[p] <= CLASS_W'(2 * p + 1);
          pair_key[p]   <= key[2*p+1];
        end else begin
          pair_class[p] <= CLASS_W'(2 * p);
          pair_key[p]   <= key[2*p];
        end
        pair_valid[p] <= key_valid[2*p] || key_valid[2*p+1];
      end
      for (int q = 0; q < QUADS; q++) begin
        if (take_right(pair_valid[2*q], pair_key[2*q], pair_valid[2*q+1], pair_key[2*q+1])) begin
          quad_class[q] <= pair_class[2*q+1];
          quad_key[q]   <= pair_key[2*q+1];
        end else begin
          quad_class[q] <= pair_class[2*q];
          quad_key[q]   <= pair_key[2*q];
        end
        quad_valid[q] <= pair_valid[2*q] || pair_valid[2*q+1];
      end
      if (take_right(quad_valid[0], quad_key[0], quad_valid[1], quad_key[1])) begin
        min_class <= quad_class[1];
      end else begin
        min_class <= quad_class[0];
      end
      min_valid <= quad_valid[0] || quad_valid[1];
    end
  end

endmodule
