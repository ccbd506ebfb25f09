// Ethernet CRC-32 over up to eight bytes

module ul_crc32_64 (
    input  logic [31:0] crc_in,
    input  logic [63:0] data,
    input  logic [ 3:0] nbytes,
    output logic [31:0] crc_out
);

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB8_8320;
  localparam int unsigned LANES = 8;

  // Running register after each whole byte, index 0 is crc_in
  logic [31:0] after_bytes[LANES+1];

  always_comb begin
    after_bytes[0] = crc_in;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [31:0] crc;
      crc = after_bytes[lane];
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[0] ^ data[8*lane+bit_index]) begin
          crc = (crc >> 1) ^ POLY_REFLECTED;
        end else begin
          crc = crc >> 1;
        end
      end
      after_bytes[lane+1] = crc;
    end
  end

  // Pick the register after the last valid byte
  always_comb begin
    crc_out = after_bytes[LANES];
    for (int count = 0; count < LANES; count++) begin
      if (nbytes == 4'(count)) begin
        crc_out = after_bytes[count];
      end
    end
  end

endmodule
