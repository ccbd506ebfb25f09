// AES-128/256 encryption pipeline

module ul_aes_pipe #(
    parameter int unsigned META_W = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [META_W-1:0] in_meta,
    input  logic              in_aes256,
    input  logic [     127:0] in_block,
    input  logic [     255:0] in_key,
    output logic              out_valid,
    output logic [META_W-1:0] out_meta,
    output logic [     127:0] out_block
);

  localparam int unsigned ROUNDS = 14;

  logic              stage_valid   [ROUNDS+1];
  logic [META_W-1:0] stage_meta    [ROUNDS+1];
  logic              stage_aes256  [ROUNDS+1];
  logic [     127:0] stage_state   [ROUNDS+1];
  logic [     127:0] stage_key_low [ROUNDS+1];
  logic [     127:0] stage_key_high[ROUNDS+1];
  logic [     127:0] first_key;

  // Add the first round key
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid[0]  <= 1'b0;
      stage_meta[0]   <= '0;
      stage_aes256[0] <= 1'b0;
    end else begin
      stage_valid[0]  <= in_valid;
      stage_meta[0]   <= in_meta;
      stage_aes256[0] <= in_aes256;
    end
  end

  // An AES-128 key sits in the lower half, so both halves of its window
  // start equal
  assign first_key = in_aes256 ? in_key[255:128] : in_key[127:0];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_state[0] <= in_block ^ first_key;
      stage_key_low[0] <= first_key;
      stage_key_high[0] <= in_key[127:0];
    end
  end

  // Run the rounds
  for (genvar s = 1; s <= ROUNDS; s++) begin : g_stage
    ul_aes_stage #(
        .STAGE (s),
        .META_W(META_W)
    ) u_stage (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (stage_valid[s-1]),
        .in_meta     (stage_meta[s-1]),
        .in_aes256   (stage_aes256[s-1]),
        .in_state    (stage_state[s-1]),
        .in_key_low  (stage_key_low[s-1]),
        .in_key_high (stage_key_high[s-1]),
        .out_valid   (stage_valid[s]),
        .out_meta    (stage_meta[s]),
        .out_aes256  (stage_aes256[s]),
        .out_state   (stage_state[s]),
        .out_key_low (stage_key_low[s]),
        .out_key_high(stage_key_high[s])
    );
  end

  assign out_valid = stage_valid[ROUNDS];
  assign out_meta  = stage_meta[ROUNDS];
  assign out_block = stage_state[ROUNDS];

endmodule
