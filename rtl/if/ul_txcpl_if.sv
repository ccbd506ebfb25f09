// TX completion records in decision order

interface ul_txcpl_if;
  import ul_pkg::*;

  logic    valid;
  tx_cpl_t rec;
  logic    ready;

  modport sched(output valid, output rec, input ready);

  modport dma(input valid, input rec, output ready);

  modport monitor(input valid, input rec, input ready);
endinterface
