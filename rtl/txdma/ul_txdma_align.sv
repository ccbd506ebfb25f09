// TX byte realigner and page writes

module ul_txdma_align
  import ul_pkg::*;
  import ul_txdma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Right-aligned chunks in frame order
    input  logic   chunk_valid,
    input  chunk_t chunk,
    output logic   chunk_pop,

    // Frame records in the same order
    input  logic        info_valid,
    // The order mark is used up by the drain
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_info_t info,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        info_pop,

    // Lines and frames into the page store
    output logic                         wr_valid,
    output logic      [     CLASS_W-1:0] wr_class,
    output logic      [      LINE_W-1:0] wr_data,
    input  logic                         wr_ready,
    output logic                         fr_valid,
    output logic      [     CLASS_W-1:0] fr_class,
    output tx_frame_t                    fr,
    output logic      [PAGE_COUNT_W-1:0] fr_rsv_pages,
    input  logic                         fr_ready
);

  typedef enum logic [1:0] {
    ST_PACK   = 2'd0,
    ST_FLUSH  = 2'd1,
    ST_RECORD = 2'd2
  } align_state_e;

  localparam int unsigned WINDOW_BYTES = LINE_BYTES + LINE_BYTES;
  localparam int unsigned FILL_W = $clog2(LINE_BYTES);
  localparam int unsigned TOTAL_W = FILL_W + 1;
  localparam int unsigned OUT_DEPTH = 4;

  typedef struct packed {
    logic                    is_frame;
    logic [CLASS_W-1:0]      ring;
    logic [PAGE_COUNT_W-1:0] rsv_pages;
    logic [LINE_W-1:0]       payload;
  } out_entry_t;

  align_state_e                      state;
  logic         [        LINE_W-1:0] acc;
  logic         [        FILL_W-1:0] fill;
  logic                              frame_error;

  logic         [8*WINDOW_BYTES-1:0] window;
  logic         [        LINE_W-1:0] merged;
  logic         [       TOTAL_W-1:0] total;
  logic                              line_full;
  logic                              pack_go;
  tx_status_e                        final_status;
  tx_frame_t                         final_frame;

  logic                              out_push;
  out_entry_t                        out_in;
  logic                              out_in_ready;
  logic                              out_valid;
  out_entry_t                        out_head;
  logic                              out_pop;

  // Place the chunk after the bytes already held
  ul_byte_shift #(
      .BYTES(WINDOW_BYTES)
  ) u_place (
      .data_in ({{(8 * (WINDOW_BYTES - BEAT_BYTES)) {1'b0}}, chunk.data}),
      .shift   ({1'b0, fill}),
      .data_out(window)
  );

  assign merged = acc | window[LINE_W-1:0];
  assign total = {1'b0, fill} + TOTAL_W'(chunk.bytes);
  assign line_full = total[FILL_W];
  assign pack_go = (state == ST_PACK) && chunk_valid && info_valid && out_in_ready;

  // Close the frame
  always_comb begin
    if (info.frame.status != TX_ST_OK) begin
      final_status = info.frame.status;
    end else if (frame_error) begin
      final_status = TX_ST_BUS_ERROR;
    end else begin
      final_status = TX_ST_OK;
    end
    final_frame = info.frame;
    final_frame.status = final_status;
    if (final_status != TX_ST_OK) begin
      final_frame.frame_len = '0;
    end
  end

  // Choose what goes to the page store
  always_comb begin
    out_push = 1'b0;
    out_in = '0;
    out_in.ring = info.ring;
    case (state)
      ST_PACK: begin
        if (pack_go && !chunk.discard && line_full) begin
          out_push = 1'b1;
          out_in.payload = merged;
        end
      end
      ST_FLUSH: begin
        out_push = 1'b1;
        out_in.payload = acc;
      end
      ST_RECORD: begin
        out_push = info_valid;
        out_in.is_frame = 1'b1;
        out_in.rsv_pages = info.rsv_pages;
        out_in.payload = LINE_W'(final_frame);
      end
      default: begin
      end
    endcase
  end

  assign chunk_pop = pack_go;
  assign info_pop  = (state == ST_RECORD) && info_valid && out_in_ready;

  // Pack bytes into lines
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= ST_PACK;
      acc <= '0;
      fill <= '0;
      frame_error <= 1'b0;
    end else begin
      case (state)
        ST_PACK: begin
          if (pack_go) begin
            frame_error <= frame_error || chunk.error;
            if (!chunk.discard) begin
              if (line_full) begin
                acc <= window[2*LINE_W-1:LINE_W];
              end else begin
                acc <= merged;
              end
              fill <= total[FILL_W-1:0];
            end
            if (chunk.frame_last) begin
              if (!chunk.discard && (total[FILL_W-1:0] != '0)) begin
                state <= ST_FLUSH;
              end else begin
                state <= ST_RECORD;
              end
            end
          end
        end
        ST_FLUSH: begin
          if (out_in_ready) begin
            acc   <= '0;
            fill  <= '0;
            state <= ST_RECORD;
          end
        end
        ST_RECORD: begin
          if (info_pop) begin
            frame_error <= 1'b0;
            state <= ST_PACK;
          end
        end
        default: begin
          state <= ST_PACK;
        end
      endcase
    end
  end

  ul_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_head),
      // The output FIFO is bounded by its own handshake, so its level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign wr_valid = out_valid && !out_head.is_frame;
  assign wr_class = out_head.ring;
  assign wr_data = out_head.payload;
  assign fr_valid = out_valid && out_head.is_frame;
  assign fr_class = out_head.ring;
  assign fr = tx_frame_t'(out_head.payload[$bits(tx_frame_t)-1:0]);
  assign fr_rsv_pages = out_head.rsv_pages;
  assign out_pop = (wr_valid && wr_ready) || (fr_valid && fr_ready);


endmodule
