// DA-aligned receive frame words from ul_rxmac, FCS removed

interface ul_rxs_if;
  import ul_pkg::*;

  logic             valid;
  logic      [63:0] data;
  logic      [ 3:0] nbytes;
  logic             first;
  logic             last;

  // Valid with first
  ptp_time_t        timestamp;

  // Valid with last
  logic             fcs_error;
  logic             len_error;
  logic             code_error;

  modport mac(
      output valid,
      output data,
      output nbytes,
      output first,
      output last,
      output timestamp,
      output fcs_error,
      output len_error,
      output code_error
  );

  modport secy(
      input valid,
      input data,
      input nbytes,
      input first,
      input last,
      input timestamp,
      input fcs_error,
      input len_error,
      input code_error
  );
endinterface
