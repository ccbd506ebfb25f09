// ul_txbuf with flat ports for the equivalence check

module ul_txbuf_flat
  import ul_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             tx_stop,
    input  logic                             tx_clear,
    input  logic      [NUM_CLASSES-1:0]      launch_enable,
    input  logic      [NUM_CLASSES-1:0]      qbv_enable,
    input  logic      [NUM_CLASSES-1:0]      cbs_enable,
    input  tx_sc_t    [     TX_SCS-1:0]      tx_sc,
    input  logic                             rsv_valid,
    input  logic      [    CLASS_W-1:0]      rsv_class,
    input  logic      [            3:0]      rsv_pages,
    input  logic                             rsv_timed,
    output logic                             rsv_ready,
    output logic      [NUM_CLASSES-1:0][3:0] room_pages,
    output logic      [NUM_CLASSES-1:0]      room_record,
    input  logic                             wr_valid,
    input  logic      [    CLASS_W-1:0]      wr_class,
    input  logic      [     LINE_W-1:0]      wr_data,
    output logic                             wr_ready,
    input  logic                             fr_valid,
    input  logic      [    CLASS_W-1:0]      fr_class,
    input  tx_frame_t                        fr,
    input  logic      [            3:0]      fr_rsv_pages,
    output logic                             fr_ready,
    output logic      [NUM_CLASSES-1:0]      head_valid,
    output tx_head_t  [NUM_CLASSES-1:0]      head,
    input  logic                             cmd_valid,
    input  logic      [    CLASS_W-1:0]      cmd_class,
    input  logic                             cmd_release,
    input  logic                             cmd_lane4,
    input  logic      [NUM_CLASSES-1:0]      held,
    output logic                             read_valid,
    output logic      [     LINE_W-1:0]      read_data,
    output logic                             read_first,
    output logic                             read_last,
    input  logic      [            2:0]      pace_phase,
    input  logic                             pace_word_en
);

  ul_cfg_if cfg ();
  ul_page_if page ();
  ul_head_if heads ();
  ul_txrd_if tx_read ();
  ul_txpace_if pace ();

  // Drive the interface inputs
  assign cfg.tx_stop = tx_stop;
  assign cfg.tx_clear = tx_clear;
  assign cfg.launch_enable = launch_enable;
  assign cfg.qbv_enable = qbv_enable;
  assign cfg.cbs_enable = cbs_enable;
  assign page.rsv_valid = rsv_valid;
  assign page.rsv_class = rsv_class;
  assign page.rsv_pages = rsv_pages;
  assign page.rsv_timed = rsv_timed;
  assign page.wr_valid = wr_valid;
  assign page.wr_class = wr_class;
  assign page.wr_data = wr_data;
  assign page.fr_valid = fr_valid;
  assign page.fr_class = fr_class;
  assign page.fr = fr;
  assign page.fr_rsv_pages = fr_rsv_pages;
  assign heads.cmd_valid = cmd_valid;
  assign heads.cmd_class = cmd_class;
  assign heads.cmd_release = cmd_release;
  assign heads.cmd_lane4 = cmd_lane4;
  assign heads.held = held;
  assign pace.phase = pace_phase;
  assign pace.word_en = pace_word_en;

  for (genvar s = 0; s < TX_SCS; s++) begin : g_sc
    assign cfg.tx_sc[s] = tx_sc[s];
  end

  // Bring the interface outputs out
  assign rsv_ready = page.rsv_ready;
  assign room_record = page.room_record;
  assign wr_ready = page.wr_ready;
  assign fr_ready = page.fr_ready;
  assign head_valid = heads.head_valid;
  assign read_valid = tx_read.valid;
  assign read_data = tx_read.data;
  assign read_first = tx_read.first;
  assign read_last = tx_read.last;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    assign room_pages[c] = page.room_pages[c];
    assign head[c] = heads.head[c];
  end

  ul_txbuf u_txbuf (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.txbuf),
      .page   (page.buffer),
      .heads  (heads.buffer),
      .tx_read(tx_read.buffer),
      .pace   (pace.user)
  );

endmodule
