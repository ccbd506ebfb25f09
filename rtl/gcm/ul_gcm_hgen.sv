// H and H squared derivation

module ul_gcm_hgen
  import ul_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    run,
    input  logic                    rx_slot,
    input  logic                    rx_read_busy,
    input  logic                    hreq_valid,
    input  logic   [KEY_SLOT_W-1:0] hreq_slot,
    input  suite_e                  hreq_suite,
    output logic                    hreq_ready,
    output logic                    rd_en,
    output logic   [KEY_SLOT_W-1:0] rd_slot,
    input  logic   [         255:0] rd_key,
    output logic                    aes_inject,
    output logic   [         255:0] aes_key,
    output logic                    aes_aes256,
    input  logic                    aes_done,
    input  logic   [         127:0] aes_block,
    output logic                    square_valid,
    output logic   [         127:0] square_h,
    input  logic                    square_done,
    input  logic   [         127:0] square_result,
    output logic                    hresp_valid,
    output logic   [KEY_SLOT_W-1:0] hresp_slot,
    output logic   [         127:0] hresp_h,
    output logic   [         127:0] hresp_h2
);

  typedef enum logic [2:0] {
    HG_IDLE,
    HG_READ,
    HG_KEY_WAIT,
    HG_INJECT,
    HG_AES_WAIT,
    HG_SQUARE,
    HG_SQUARE_WAIT,
    HG_RESPOND
  } hgen_state_e;

  localparam int unsigned WAIT_W = $clog2(KEYRD_LATENCY + 1);

  hgen_state_e                  state;
  logic        [    WAIT_W-1:0] key_wait;
  logic        [KEY_SLOT_W-1:0] slot;
  logic                         aes256;
  logic        [         255:0] key;
  logic        [         127:0] h;
  logic        [         127:0] h2;

  assign hreq_ready = run && state == HG_IDLE;

  // Borrow an RX slot that the RX contexts leave free
  assign rd_en = state == HG_READ && rx_slot && !rx_read_busy;
  assign rd_slot = slot;
  assign aes_inject = state == HG_INJECT && rx_slot;
  assign aes_key = key;
  assign aes_aes256 = aes256;
  assign square_valid = state == HG_SQUARE && rx_slot;
  assign square_h = h;

  assign hresp_valid = state == HG_RESPOND;
  assign hresp_slot = slot;
  assign hresp_h = h;
  assign hresp_h2 = h2;

  // Step through read, encrypt and square
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= HG_IDLE;
      key_wait <= '0;
      slot <= '0;
      aes256 <= 1'b0;
    end else begin
      case (state)
        HG_IDLE: begin
          if (hreq_valid && hreq_ready) begin
            slot   <= hreq_slot;
            aes256 <= suite_is_256(hreq_suite);
            state  <= HG_READ;
          end
        end
        HG_READ: begin
          if (rd_en) begin
            key_wait <= WAIT_W'(KEYRD_LATENCY);
            state <= HG_KEY_WAIT;
          end
        end
        HG_KEY_WAIT: begin
          key_wait <= key_wait - 1'b1;
          if (key_wait == WAIT_W'(1)) begin
            state <= HG_INJECT;
          end
        end
        HG_INJECT: begin
          if (aes_inject) begin
            state <= HG_AES_WAIT;
          end
        end
        HG_AES_WAIT: begin
          if (aes_done) begin
            state <= HG_SQUARE;
          end
        end
        HG_SQUARE: begin
          if (square_valid) begin
            state <= HG_SQUARE_WAIT;
          end
        end
        HG_SQUARE_WAIT: begin
          if (square_done) begin
            state <= HG_RESPOND;
          end
        end
        default: begin
          state <= HG_IDLE;
        end
      endcase
    end
  end

  // Capture the key, H and H squared
  always_ff @(posedge clk) begin
    if (state == HG_KEY_WAIT && key_wait == WAIT_W'(1)) begin
      key <= rd_key;
    end
    if (state == HG_AES_WAIT && aes_done) begin
      h <= aes_block;
    end
    if (state == HG_SQUARE_WAIT && square_done) begin
      h2 <= square_result;
    end
  end

endmodule
