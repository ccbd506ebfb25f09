// AES pipeline stage

module ul_aes_stage #(
    parameter int unsigned STAGE  = 1,
    parameter int unsigned META_W = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [META_W-1:0] in_meta,
    input  logic              in_aes256,
    input  logic [     127:0] in_state,
    // The last stage has no key step and leaves key_low unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [     127:0] in_key_low,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     127:0] in_key_high,
    output logic              out_valid,
    output logic [META_W-1:0] out_meta,
    output logic              out_aes256,
    output logic [     127:0] out_state,
    output logic [     127:0] out_key_low,
    output logic [     127:0] out_key_high
);

  localparam int unsigned LAST_STAGE = 14;
  localparam int unsigned PAD_STAGES_128 = 4;

  function automatic logic [7:0] rcon(input int unsigned index);
    logic [7:0] value;
    value = 8'h01;
    for (int unsigned i = 1; i < index; i++) begin
      value = {value[6:0], 1'b0} ^ (value[7] ? 8'h1B : 8'h00);
    end
    return value;
  endfunction

  // Round constants of the key produced here, for each key size
  localparam bit ROTATE_256 = ((STAGE + 1) % 2) == 0;
  localparam logic [7:0] RCON_256 = ROTATE_256 ? rcon((STAGE + 1) / 2) : 8'h00;
  localparam int unsigned INDEX_128 = (STAGE >= PAD_STAGES_128) ? STAGE - 3 : 1;
  localparam logic [7:0] RCON_128 = (STAGE >= PAD_STAGES_128) ? rcon(INDEX_128) : 8'h00;

  logic [127:0] round_out;
  // Read by the bound S-box checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [127:0] sub_bytes;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [127:0] state_next;

  // Run the round on the round key carried in key_high
  ul_aes_round #(
      .FINAL(STAGE == LAST_STAGE)
  ) u_round (
      .state_in (in_state),
      .round_key(in_key_high),
      .sub_bytes(sub_bytes),
      .state_out(round_out)
  );

  // Pass AES-128 blocks through the padding stages
  if (STAGE <= PAD_STAGES_128) begin : g_pad
    assign state_next = in_aes256 ? round_out : in_state;
  end else begin : g_round
    assign state_next = round_out;
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_meta   <= '0;
      out_aes256 <= 1'b0;
    end else begin
      out_valid  <= in_valid;
      out_meta   <= in_meta;
      out_aes256 <= in_aes256;
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_state <= state_next;
    end
  end

  if (STAGE < LAST_STAGE) begin : g_key
    logic [127:0] key_next;

    ul_aes_keystep #(
        .ROTATE_256(ROTATE_256),
        .RCON_256  (RCON_256),
        .RCON_128  (RCON_128)
    ) u_keystep (
        .aes256  (in_aes256),
        .key_low (in_key_low),
        .key_high(in_key_high),
        .key_next(key_next)
    );

    // Hold the AES-128 key until the last padding stage
    always_ff @(posedge clk) begin
      if (in_valid) begin
        if (!in_aes256 && STAGE < PAD_STAGES_128) begin
          out_key_low  <= in_key_low;
          out_key_high <= in_key_high;
        end else begin
          out_key_low  <= in_key_high;
          out_key_high <= key_next;
        end
      end
    end
  end else begin : g_no_key
    assign out_key_low  = '0;
    assign out_key_high = '0;
  end

endmodule
