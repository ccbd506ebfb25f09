// Register block helpers

package ul_csr_pkg;
  import ul_pkg::*;

  localparam int unsigned STRB_W = CSR_DATA_W / 8;

  typedef logic [CSR_DATA_W-1:0] word_t;

  // Expand byte strobes to a bit mask
  function automatic word_t strobe_mask(logic [STRB_W-1:0] strobes);
    word_t mask;
    for (int b = 0; b < STRB_W; b++) begin
      mask[8*b+:8] = {8{strobes[b]}};
    end
    return mask;
  endfunction

  // Merge a strobed write into the current register value
  function automatic word_t merge_write(word_t current, word_t data, logic [STRB_W-1:0] strobes);
    word_t mask;
    mask = strobe_mask(strobes);
    return (current & ~mask) | (data & mask);
  endfunction

endpackage
