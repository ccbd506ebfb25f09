// DA-aligned frame words from ul_secy_tx to ul_txmac

interface ul_txs_if;
  import ul_pkg::*;

  // Word timing is fixed relative to the release; the FCS is added by ul_txmac
  logic               valid;
  logic [63:0]        data;
  logic [3:0]         nbytes;
  logic               first;
  logic               last;
  logic               lane4;

  modport secy (
    output valid,
    output data,
    output nbytes,
    output first,
    output last,
    output lane4
  );

  modport mac (
    input valid,
    input data,
    input nbytes,
    input first,
    input last,
    input lane4
  );
endinterface
