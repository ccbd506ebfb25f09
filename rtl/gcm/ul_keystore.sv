// Write-only key, H and salt store

module ul_keystore
  import ul_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           ul_keyrd_if.store                  key_port,
    input  logic                              install_valid,
    output logic                              install_ready,
    input  logic             [KEY_SLOT_W-1:0] install_slot,
    input  suite_e                            install_suite,
    input  logic             [         255:0] install_key,
    input  logic             [          31:0] install_ssci,
    input  logic             [          95:0] install_salt,
    output logic                              install_done,
    output logic             [KEY_SLOT_W-1:0] install_done_slot
);

  localparam int unsigned KEY_W = 256;
  localparam int unsigned HPAIR_W = 256;
  localparam int unsigned SALT_ROW_W = 128;
  localparam int unsigned ADDR_W = $clog2(KEY_SLOTS);

  typedef enum logic [2:0] {
    KS_IDLE,
    KS_WRITE_KEY,
    KS_HREQ,
    KS_WAIT_H,
    KS_WRITE_H,
    KS_DONE
  } store_state_e;

  store_state_e                  state;
  logic         [KEY_SLOT_W-1:0] slot;
  suite_e                        suite;
  logic         [     KEY_W-1:0] key;
  logic         [          31:0] ssci;
  logic         [          95:0] salt;
  logic         [         127:0] h;
  logic         [         127:0] h2;

  logic                          write_key;
  logic                          ram_live;
  logic                          write_h;
  logic         [    ADDR_W-1:0] addr;
  logic                          read_q;
  logic         [     KEY_W-1:0] key_row;
  logic         [   HPAIR_W-1:0] hpair_row;
  logic         [SALT_ROW_W-1:0] salt_row;

  assign install_ready = rst_n && state == KS_IDLE;

  // Walk one install through key write, H derivation and H write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= KS_IDLE;
      slot  <= '0;
      suite <= SUITE_GCM_AES_128;
    end else begin
      case (state)
        KS_IDLE: begin
          if (install_valid) begin
            slot  <= install_slot;
            suite <= install_suite;
            state <= KS_WRITE_KEY;
          end
        end
        KS_WRITE_KEY: begin
          if (key_port.wr_grant) begin
            state <= KS_HREQ;
          end
        end
        KS_HREQ: begin
          if (key_port.hreq_ready) begin
            state <= KS_WAIT_H;
          end
        end
        KS_WAIT_H: begin
          if (key_port.hresp_valid && key_port.hresp_slot == slot) begin
            state <= KS_WRITE_H;
          end
        end
        KS_WRITE_H: begin
          if (key_port.wr_grant) begin
            state <= KS_DONE;
          end
        end
        default: begin
          state <= KS_IDLE;
        end
      endcase
    end
  end

  // Hold the install data and the derived pair
  always_ff @(posedge clk) begin
    if (state == KS_IDLE && install_valid) begin
      key  <= install_key;
      ssci <= install_ssci;
      salt <= install_salt;
    end
    if (state == KS_WAIT_H && key_port.hresp_valid) begin
      h  <= key_port.hresp_h;
      h2 <= key_port.hresp_h2;
    end
  end

  assign key_port.wr_req = state == KS_WRITE_KEY || state == KS_WRITE_H;
  assign key_port.hreq_valid = state == KS_HREQ;
  assign key_port.hreq_slot = slot;
  assign key_port.hreq_suite = suite;

  assign install_done = state == KS_DONE;
  assign install_done_slot = slot;

  // Writes only happen in granted cycles, which carry no read
  assign write_key = state == KS_WRITE_KEY && key_port.wr_grant;
  assign write_h = state == KS_WRITE_H && key_port.wr_grant;
  assign addr = (write_key || write_h) ? slot : key_port.rd_slot;

  // Keep the macros idle in reset, because the engine's read request comes from flops that
  // reset in the same cycle
  assign ram_live = rst_n;

  ul_ram_sp #(
      .WIDTH(KEY_W),
      .DEPTH(KEY_SLOTS)
  ) u_key_ram (
      .clk  (clk),
      .en   (ram_live && (key_port.rd_en || write_key)),
      .we   (write_key),
      .addr (addr),
      .wdata(key),
      .rdata(key_row)
  );

  ul_ram_sp #(
      .WIDTH(HPAIR_W),
      .DEPTH(KEY_SLOTS)
  ) u_h_ram (
      .clk  (clk),
      .en   (ram_live && (key_port.rd_en || write_h)),
      .we   (write_h),
      .addr (addr),
      .wdata({h, h2}),
      .rdata(hpair_row)
  );

  ul_ram_sp #(
      .WIDTH(SALT_ROW_W),
      .DEPTH(KEY_SLOTS)
  ) u_salt_ram (
      .clk  (clk),
      .en   (ram_live && (key_port.rd_en || write_key)),
      .we   (write_key),
      .addr (addr),
      .wdata({ssci, salt}),
      .rdata(salt_row)
  );

  // Register the macro outputs for the second cycle of read latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= key_port.rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      key_port.rd_key <= key_row;
      key_port.rd_h <= hpair_row[HPAIR_W-1:128];
      key_port.rd_h2 <= hpair_row[127:0];
      key_port.rd_ssci <= salt_row[SALT_ROW_W-1:96];
      key_port.rd_salt <= salt_row[95:0];
    end
  end

endmodule
