// S-box checker for an AES stage

module ul_aes_stage_chk
  import ul_gcm_ref_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic [127:0] in_state,
    input logic [127:0] sub_bytes
);

  for (genvar i = 0; i < 16; i++) begin : g_byte
    a_sbox :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> sub_bytes[8*i+:8] == sbox(
        in_state[8*i+:8]
    ))
    else $error("S-box of %h gives %h", in_state[8*i+:8], sub_bytes[8*i+:8]);
  end

endmodule
