// AXI4-Lite front end

module ul_csr_axil
  import ul_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // Address bits [1:0] are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [CSR_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic                  acc_start,
    output logic                  acc_write,
    output logic [CSR_ADDR_W-1:0] acc_addr,
    output logic [CSR_DATA_W-1:0] acc_wdata,
    output logic [           3:0] acc_wstrb,
    output logic                  next_write,
    output logic [CSR_ADDR_W-1:0] next_addr,
    output logic                  next_bit0,
    input  logic                  acc_done,
    input  logic [CSR_DATA_W-1:0] acc_rdata,
    input  logic [           1:0] acc_resp
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WRITE_ADDR,
    ST_READ_ADDR,
    ST_ACCESS,
    ST_RESPOND
  } state_e;

  state_e state;
  logic   aw_taken;
  logic   w_taken;
  logic   last_was_read;
  logic   aw_handshake;
  logic   w_handshake;
  logic   ar_handshake;
  logic   pick_write;
  logic   pick_read;
  logic   write_complete;

  assign aw_handshake = s_axil_awvalid && s_axil_awready;
  assign w_handshake = s_axil_wvalid && s_axil_wready;
  assign ar_handshake = s_axil_arvalid && s_axil_arready;

  // Alternate between reads and writes when both wait
  assign pick_write = s_axil_awvalid && (!s_axil_arvalid || last_was_read);
  assign pick_read = s_axil_arvalid && !pick_write;

  assign write_complete = (aw_taken || aw_handshake) && (w_taken || w_handshake);

  // Step through one transaction
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      s_axil_arready <= 1'b0;
      s_axil_bvalid  <= 1'b0;
      s_axil_rvalid  <= 1'b0;
      aw_taken       <= 1'b0;
      w_taken        <= 1'b0;
      last_was_read  <= 1'b0;
      acc_start      <= 1'b0;
      acc_write      <= 1'b0;
    end else begin
      acc_start <= 1'b0;
      unique case (state)
        ST_IDLE: begin
          if (pick_write) begin
            s_axil_awready <= 1'b1;
            s_axil_wready  <= 1'b1;
            last_was_read  <= 1'b0;
            state          <= ST_WRITE_ADDR;
          end else if (pick_read) begin
            s_axil_arready <= 1'b1;
            last_was_read  <= 1'b1;
            state          <= ST_READ_ADDR;
          end
        end

        ST_WRITE_ADDR: begin
          if (aw_handshake) begin
            s_axil_awready <= 1'b0;
            aw_taken       <= 1'b1;
          end
          if (w_handshake) begin
            s_axil_wready <= 1'b0;
            w_taken       <= 1'b1;
          end
          if (write_complete) begin
            aw_taken  <= 1'b0;
            w_taken   <= 1'b0;
            acc_write <= 1'b1;
            acc_start <= 1'b1;
            state     <= ST_ACCESS;
          end
        end

        ST_READ_ADDR: begin
          if (ar_handshake) begin
            s_axil_arready <= 1'b0;
            acc_write      <= 1'b0;
            acc_start      <= 1'b1;
            state          <= ST_ACCESS;
          end
        end

        ST_ACCESS: begin
          if (acc_done) begin
            s_axil_bvalid <= acc_write;
            s_axil_rvalid <= !acc_write;
            state         <= ST_RESPOND;
          end
        end

        ST_RESPOND: begin
          if ((s_axil_bvalid && s_axil_bready) || (s_axil_rvalid && s_axil_rready)) begin
            s_axil_bvalid <= 1'b0;
            s_axil_rvalid <= 1'b0;
            state         <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Write that starts an access in the next cycle, its address and whether it sets data bit 0
  assign next_write = (state == ST_WRITE_ADDR) && write_complete;
  assign next_addr = aw_handshake ? {s_axil_awaddr[CSR_ADDR_W-1:2], 2'b00} : acc_addr;
  assign next_bit0  = w_handshake ? (s_axil_wdata[0] && s_axil_wstrb[0]) :
      (acc_wdata[0] && acc_wstrb[0]);

  // Capture address and data, word aligned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_addr  <= '0;
      acc_wdata <= '0;
      acc_wstrb <= '0;
    end else begin
      if (aw_handshake) begin
        acc_addr <= {s_axil_awaddr[CSR_ADDR_W-1:2], 2'b00};
      end else if (ar_handshake) begin
        acc_addr  <= {s_axil_araddr[CSR_ADDR_W-1:2], 2'b00};
        acc_wdata <= '0;
        acc_wstrb <= '0;
      end
      if (w_handshake) begin
        acc_wdata <= s_axil_wdata;
        acc_wstrb <= s_axil_wstrb;
      end
    end
  end

  // Capture the response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_bresp <= AXI_RESP_OKAY;
      s_axil_rresp <= AXI_RESP_OKAY;
      s_axil_rdata <= '0;
    end else if (state == ST_ACCESS && acc_done) begin
      s_axil_bresp <= acc_resp;
      s_axil_rresp <= acc_resp;
      s_axil_rdata <= acc_write ? '0 : acc_rdata;
    end
  end

endmodule
