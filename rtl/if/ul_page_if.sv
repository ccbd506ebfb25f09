// Page reservation, line writes and frame enqueue into ul_txbuf

interface ul_page_if;
  import ul_pkg::*;

  // Reserve every page of a frame before its reads are issued
  logic                    rsv_valid;
  logic [CLASS_W-1:0]      rsv_class;
  logic [3:0]              rsv_pages;
  logic                    rsv_ready;

  // Whole 32-byte lines of the frame being written, in frame order
  logic                    wr_valid;
  logic [CLASS_W-1:0]      wr_class;
  logic [LINE_W-1:0]       wr_data;
  logic                    wr_ready;

  // Enqueue the frame whose lines were written since the last enqueue
  logic                    fr_valid;
  logic [CLASS_W-1:0]      fr_class;
  tx_frame_t               fr;
  logic                    fr_ready;

  modport dma (
    output rsv_valid,
    output rsv_class,
    output rsv_pages,
    input  rsv_ready,
    output wr_valid,
    output wr_class,
    output wr_data,
    input  wr_ready,
    output fr_valid,
    output fr_class,
    output fr,
    input  fr_ready
  );

  modport buffer (
    input  rsv_valid,
    input  rsv_class,
    input  rsv_pages,
    output rsv_ready,
    input  wr_valid,
    input  wr_class,
    input  wr_data,
    output wr_ready,
    input  fr_valid,
    input  fr_class,
    input  fr,
    output fr_ready
  );
endinterface
