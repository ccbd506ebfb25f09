// RX frame buffer reads and frame records

interface ul_rxbuf_if;
  import ul_pkg::*;

  // Records in arrival order
  logic                       rec_valid;
  rx_rec_t                    rec;
  logic                       rec_ready;

  // Line reads; writes win, so a request waits for rd_ready
  logic                       rd_valid;
  logic    [RXBUF_LINE_W-1:0] rd_line;
  logic                       rd_ready;
  logic                       rd_data_valid;
  logic    [      LINE_W-1:0] rd_data;

  // Lines before free_line may be overwritten
  logic                       free_valid;
  logic    [  RXBUF_LINE_W:0] free_line;

  modport secy(
      output rec_valid,
      output rec,
      input rec_ready,
      input rd_valid,
      input rd_line,
      output rd_ready,
      output rd_data_valid,
      output rd_data,
      input free_valid,
      input free_line
  );

  modport dma(
      input rec_valid,
      input rec,
      output rec_ready,
      output rd_valid,
      output rd_line,
      input rd_ready,
      input rd_data_valid,
      input rd_data,
      output free_valid,
      output free_line
  );
endinterface
