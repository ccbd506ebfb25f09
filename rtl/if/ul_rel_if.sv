// Release token from ul_txsched and the PN allocated for it

interface ul_rel_if;
  import ul_pkg::*;

  logic             valid;
  tx_token_t        token;

  // One cycle after the release
  logic             pn_valid;
  logic      [63:0] pn;

  modport sched(output valid, output token, input pn_valid, input pn);

  modport secy(input valid, input token, output pn_valid, output pn);
endinterface
