// Placeholder for ul_phc

module ul_phc
  import ul_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  ul_cfg_if.phc                   cfg,
  ul_time_if.phc                  time_bus,
  input  logic [1:0]              capture_in,
  output logic                    pps_out,
  output logic [1:0]              periodic_out
);

endmodule
