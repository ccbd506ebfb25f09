// Register block

module ul_csr
  import ul_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic             [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic                              s_axil_awvalid,
    output logic                              s_axil_awready,
    input  logic             [CSR_DATA_W-1:0] s_axil_wdata,
    input  logic             [           3:0] s_axil_wstrb,
    input  logic                              s_axil_wvalid,
    output logic                              s_axil_wready,
    output logic             [           1:0] s_axil_bresp,
    output logic                              s_axil_bvalid,
    input  logic                              s_axil_bready,
    input  logic             [CSR_ADDR_W-1:0] s_axil_araddr,
    input  logic                              s_axil_arvalid,
    output logic                              s_axil_arready,
    output logic             [CSR_DATA_W-1:0] s_axil_rdata,
    output logic             [           1:0] s_axil_rresp,
    output logic                              s_axil_rvalid,
    input  logic                              s_axil_rready,
           ul_cfg_if.csr                      cfg,
           ul_time_if.user                    time_bus,
           ul_keyrd_if.store                  key_port,
    output logic                              irq_tx,
    output logic                              irq_rx,
    output logic                              irq_sys
);

  // Counter rows cleared after the hard reset, one per cycle
  localparam int unsigned SWEEP_CYCLES = 1024;

  typedef enum int unsigned {
    BLK_CTRL,
    BLK_IRQ,
    BLK_PHC,
    BLK_RING,
    BLK_GCL,
    BLK_SA,
    BLK_KEY,
    BLK_CNT,
    BLK_MM,
    BLOCKS
  } block_e;

  logic                    acc_start;
  logic                    acc_write;
  logic   [CSR_ADDR_W-1:0] acc_addr;
  logic   [CSR_DATA_W-1:0] acc_wdata;
  logic   [           3:0] acc_wstrb;
  logic                    next_write;
  logic   [CSR_ADDR_W-1:0] next_addr;
  logic                    next_bit0;
  logic                    acc_done;
  logic   [CSR_DATA_W-1:0] acc_rdata;
  logic   [           1:0] acc_resp;

  logic   [    BLOCKS-1:0] block_hit;
  logic   [    BLOCKS-1:0] block_done;
  logic   [    BLOCKS-1:0] block_error;
  logic   [CSR_DATA_W-1:0] block_rdata       [BLOCKS];
  logic                    unmapped;
  logic                    any_error;

  logic   [ KEY_SLOTS-1:0] key_installed;
  logic                    key_refused;
  logic                    gcl_refused;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    adjust_waiting;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    install_valid;
  logic                    install_ready;
  logic   [KEY_SLOT_W-1:0] install_slot;
  suite_e                  install_suite;
  logic   [         255:0] install_key;
  logic   [          31:0] install_ssci;
  logic   [          95:0] install_salt;
  logic                    install_done;
  logic   [KEY_SLOT_W-1:0] install_done_slot;

  // Bus front end
  ul_csr_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .acc_start     (acc_start),
      .acc_write     (acc_write),
      .acc_addr      (acc_addr),
      .acc_wdata     (acc_wdata),
      .acc_wstrb     (acc_wstrb),
      .next_write    (next_write),
      .next_addr     (next_addr),
      .next_bit0     (next_bit0),
      .acc_done      (acc_done),
      .acc_rdata     (acc_rdata),
      .acc_resp      (acc_resp)
  );

  // Global control
  ul_csr_ctrl #(
      .SWEEP_CYCLES(SWEEP_CYCLES)
  ) u_ctrl (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_start(acc_start),
      .acc_write(acc_write),
      .acc_addr (acc_addr),
      .acc_wdata(acc_wdata),
      .acc_wstrb(acc_wstrb),
      .acc_hit  (block_hit[BLK_CTRL]),
      .acc_done (block_done[BLK_CTRL]),
      .acc_rdata(block_rdata[BLK_CTRL]),
      .acc_error(block_error[BLK_CTRL]),
      .cfg      (cfg)
  );

  // Interrupts
  ul_csr_irq u_irq (
      .clk        (clk),
      .rst_n      (rst_n),
      .acc_start  (acc_start),
      .acc_write  (acc_write),
      .acc_addr   (acc_addr),
      .acc_wdata  (acc_wdata),
      .acc_wstrb  (acc_wstrb),
      .acc_hit    (block_hit[BLK_IRQ]),
      .acc_done   (block_done[BLK_IRQ]),
      .acc_rdata  (block_rdata[BLK_IRQ]),
      .acc_error  (block_error[BLK_IRQ]),
      .cfg        (cfg),
      .key_refused(key_refused),
      .gcl_refused(gcl_refused),
      .irq_tx     (irq_tx),
      .irq_rx     (irq_rx),
      .irq_sys    (irq_sys)
  );

  // Clock
  ul_csr_phc u_phc (
      .clk           (clk),
      .rst_n         (rst_n),
      .acc_start     (acc_start),
      .acc_write     (acc_write),
      .acc_addr      (acc_addr),
      .acc_wdata     (acc_wdata),
      .acc_wstrb     (acc_wstrb),
      .acc_hit       (block_hit[BLK_PHC]),
      .acc_done      (block_done[BLK_PHC]),
      .acc_rdata     (block_rdata[BLK_PHC]),
      .acc_error     (block_error[BLK_PHC]),
      .adjust_waiting(adjust_waiting),
      .cfg           (cfg),
      .time_bus      (time_bus)
  );

  // Rings, steering and shapers
  ul_csr_ring u_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_start(acc_start),
      .acc_write(acc_write),
      .acc_addr (acc_addr),
      .acc_wdata(acc_wdata),
      .acc_wstrb(acc_wstrb),
      .acc_hit  (block_hit[BLK_RING]),
      .acc_done (block_done[BLK_RING]),
      .acc_rdata(block_rdata[BLK_RING]),
      .acc_error(block_error[BLK_RING]),
      .cfg      (cfg)
  );

  // Gate list
  ul_csr_gcl u_gcl (
      .clk           (clk),
      .rst_n         (rst_n),
      .acc_start     (acc_start),
      .acc_write     (acc_write),
      .acc_addr      (acc_addr),
      .acc_wdata     (acc_wdata),
      .acc_wstrb     (acc_wstrb),
      .acc_hit       (block_hit[BLK_GCL]),
      .acc_done      (block_done[BLK_GCL]),
      .acc_rdata     (block_rdata[BLK_GCL]),
      .acc_error     (block_error[BLK_GCL]),
      .commit_refused(gcl_refused),
      .cfg           (cfg)
  );

  // SA tables
  ul_csr_sa u_sa (
      .clk          (clk),
      .rst_n        (rst_n),
      .acc_start    (acc_start),
      .acc_write    (acc_write),
      .acc_addr     (acc_addr),
      .acc_wdata    (acc_wdata),
      .acc_wstrb    (acc_wstrb),
      .next_write   (next_write),
      .next_addr    (next_addr),
      .next_bit0    (next_bit0),
      .acc_hit      (block_hit[BLK_SA]),
      .acc_done     (block_done[BLK_SA]),
      .acc_rdata    (block_rdata[BLK_SA]),
      .acc_error    (block_error[BLK_SA]),
      .key_installed(key_installed),
      .cfg          (cfg)
  );

  // Key install
  ul_csr_key u_key (
      .clk              (clk),
      .rst_n            (rst_n),
      .acc_start        (acc_start),
      .acc_write        (acc_write),
      .acc_addr         (acc_addr),
      .acc_wdata        (acc_wdata),
      .acc_wstrb        (acc_wstrb),
      .acc_hit          (block_hit[BLK_KEY]),
      .acc_done         (block_done[BLK_KEY]),
      .acc_rdata        (block_rdata[BLK_KEY]),
      .acc_error        (block_error[BLK_KEY]),
      .key_installed    (key_installed),
      .install_refused  (key_refused),
      .install_valid    (install_valid),
      .install_ready    (install_ready),
      .install_slot     (install_slot),
      .install_suite    (install_suite),
      .install_key      (install_key),
      .install_ssci     (install_ssci),
      .install_salt     (install_salt),
      .install_done     (install_done),
      .install_done_slot(install_done_slot),
      .cfg              (cfg)
  );

  // Counter window
  ul_csr_cnt u_cnt (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_start(acc_start),
      .acc_write(acc_write),
      .acc_addr (acc_addr),
      .acc_hit  (block_hit[BLK_CNT]),
      .acc_done (block_done[BLK_CNT]),
      .acc_rdata(block_rdata[BLK_CNT]),
      .acc_error(block_error[BLK_CNT]),
      .cfg      (cfg)
  );

  // MAC merge
  ul_csr_mm u_mm (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_start(acc_start),
      .acc_write(acc_write),
      .acc_addr (acc_addr),
      .acc_wdata(acc_wdata),
      .acc_wstrb(acc_wstrb),
      .acc_hit  (block_hit[BLK_MM]),
      .acc_done (block_done[BLK_MM]),
      .acc_rdata(block_rdata[BLK_MM]),
      .acc_error(block_error[BLK_MM]),
      .cfg      (cfg)
  );

  // Key, H and salt store
  ul_keystore u_keystore (
      .clk              (clk),
      .rst_n            (rst_n),
      .key_port         (key_port),
      .install_valid    (install_valid),
      .install_ready    (install_ready),
      .install_slot     (install_slot),
      .install_suite    (install_suite),
      .install_key      (install_key),
      .install_ssci     (install_ssci),
      .install_salt     (install_salt),
      .install_done     (install_done),
      .install_done_slot(install_done_slot)
  );

  // Unmapped addresses answer DECERR one cycle after the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unmapped <= 1'b0;
    end else begin
      unmapped <= acc_start && (block_hit == '0);
    end
  end

  // Merge the block responses, only the addressed block answers
  always_comb begin
    acc_rdata = '0;
    for (int b = 0; b < BLOCKS; b++) begin
      acc_rdata = acc_rdata | block_rdata[b];
    end
  end

  assign any_error = |block_error;
  assign acc_done  = unmapped || (|block_done);
  assign acc_resp  = unmapped ? AXI_RESP_DECERR : (any_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY);

endmodule
