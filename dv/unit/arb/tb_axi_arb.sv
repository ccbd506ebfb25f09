// AXI arbiter testbench

module tb_axi_arb;
  import ul_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic                         clk;
  logic                         rst_n;
  int                           writes;
  int                           reads;
  int                           stall_percent;
  int                           memory_stall_percent;
  int unsigned                  cycles;
  int unsigned                  errors;
  int unsigned                  aw_waits             [2];
  int unsigned                  ar_waits             [2];
  string                        test_name;
  logic                         tx_done;
  logic                         rx_done;
  int unsigned                  tx_errors;
  int unsigned                  rx_errors;
  int unsigned                  memory_errors;
  int unsigned                  interleaved;

  logic        [  AXI_ID_W-1:0] m_axi_awid;
  logic        [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic        [ AXI_LEN_W-1:0] m_axi_awlen;
  logic        [           2:0] m_axi_awsize;
  logic        [           1:0] m_axi_awburst;
  logic                         m_axi_awvalid;
  logic                         m_axi_awready;
  logic        [AXI_DATA_W-1:0] m_axi_wdata;
  logic        [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                         m_axi_wlast;
  logic                         m_axi_wvalid;
  logic                         m_axi_wready;
  logic        [  AXI_ID_W-1:0] m_axi_bid;
  logic        [           1:0] m_axi_bresp;
  logic                         m_axi_bvalid;
  logic                         m_axi_bready;
  logic        [  AXI_ID_W-1:0] m_axi_arid;
  logic        [AXI_ADDR_W-1:0] m_axi_araddr;
  logic        [ AXI_LEN_W-1:0] m_axi_arlen;
  logic        [           2:0] m_axi_arsize;
  logic        [           1:0] m_axi_arburst;
  logic                         m_axi_arvalid;
  logic                         m_axi_arready;
  logic        [  AXI_ID_W-1:0] m_axi_rid;
  logic        [AXI_DATA_W-1:0] m_axi_rdata;
  logic        [           1:0] m_axi_rresp;
  logic                         m_axi_rlast;
  logic                         m_axi_rvalid;
  logic                         m_axi_rready;

  ul_axi_if #(.ID_W(DMA_ID_W)) tx_axi ();
  ul_axi_if #(.ID_W(DMA_ID_W)) rx_axi ();

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  initial begin
    if (!$value$plusargs("writes=%d", writes)) begin
      writes = 2000;
    end
    if (!$value$plusargs("reads=%d", reads)) begin
      reads = 2000;
    end
    if (!$value$plusargs("stall=%d", stall_percent)) begin
      stall_percent = 30;
    end
    if (!$value$plusargs("memory_stall=%d", memory_stall_percent)) begin
      memory_stall_percent = stall_percent;
    end
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "arb_random";
    end
  end

  ul_axi_arb dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_axi       (tx_axi.subordinate),
      .rx_axi       (rx_axi.subordinate),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  axi_manager_model #(
      .SOURCE(1'b0)
  ) u_tx_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .axi          (tx_axi.manager),
      .writes       (writes),
      .reads        (reads),
      .stall_percent(stall_percent),
      .done         (tx_done),
      .errors       (tx_errors)
  );

  axi_manager_model #(
      .SOURCE(1'b1)
  ) u_rx_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .axi          (rx_axi.manager),
      .writes       (writes),
      .reads        (reads),
      .stall_percent(stall_percent),
      .done         (rx_done),
      .errors       (rx_errors)
  );

  axi_memory_model u_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .stall_percent(memory_stall_percent),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .errors       (memory_errors),
      .interleaved  (interleaved)
  );

  // Round robin: a waiting source is passed over at most once
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_waits = '{0, 0};
      ar_waits = '{0, 0};
    end else begin
      if (tx_axi.aw_valid && tx_axi.aw_ready) begin
        aw_waits[0] = 0;
        aw_waits[1] += rx_axi.aw_valid;
      end
      if (rx_axi.aw_valid && rx_axi.aw_ready) begin
        aw_waits[1] = 0;
        aw_waits[0] += tx_axi.aw_valid;
      end
      if (tx_axi.ar_valid && tx_axi.ar_ready) begin
        ar_waits[0] = 0;
        ar_waits[1] += rx_axi.ar_valid;
      end
      if (rx_axi.ar_valid && rx_axi.ar_ready) begin
        ar_waits[1] = 0;
        ar_waits[0] += tx_axi.ar_valid;
      end
      for (int source = 0; source < 2; source++) begin
        if (aw_waits[source] > 1 || ar_waits[source] > 1) begin
          $error("source %0d passed over twice (AW %0d, AR %0d)", source, aw_waits[source],
                 ar_waits[source]);
          errors++;
        end
      end
    end
  end

  initial begin
    cycles = 0;
    errors = 0;
    rst_n  = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("%0d writes and %0d reads per DMA, %0d%% stalls", writes, reads, stall_percent);
    fork
      begin
        wait (tx_done && rx_done);
      end
      begin
        forever begin
          repeat (10000) @(posedge clk);
          $display("cycle %0d: TX %0d of %0d writes issued, RX %0d of %0d", cycles,
                   u_tx_dma.aw_issued, writes, u_rx_dma.aw_issued, writes);
        end
      end
    join_any
    disable fork;
    repeat (10) @(posedge clk);
    errors += tx_errors + rx_errors + memory_errors;
    $display("%0d read beats changed ID inside an open burst", interleaved);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
