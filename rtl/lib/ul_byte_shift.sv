// Byte shifter toward higher lanes

module ul_byte_shift #(
    parameter int unsigned BYTES = 8
) (
    input  logic [      8*BYTES-1:0] data_in,
    input  logic [$clog2(BYTES)-1:0] shift,
    output logic [      8*BYTES-1:0] data_out
);

  assign data_out = data_in << {shift, 3'b000};

endmodule
