// Line stream of a released frame from ul_txbuf

interface ul_txrd_if;
  import ul_pkg::*;

  // Line k of a frame released in cycle R is valid in cycle
  // R + TXRD_LATENCY + 4k at 25 Gb/s and R + TXRD_LATENCY + 10k at 10 Gb/s
  logic              valid;
  logic [LINE_W-1:0] data;
  logic              first;
  logic              last;

  modport buffer(output valid, output data, output first, output last);

  modport secy(input valid, input data, input first, input last);
endinterface
