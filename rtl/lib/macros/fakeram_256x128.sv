// Simulation model of the fakeram_256x128 macro

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] cells[256];

  // Read old contents, also in a write cycle
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        cells[addr_in] <= wd_in;
      end
      rd_out <= cells[addr_in];
    end
  end

endmodule
