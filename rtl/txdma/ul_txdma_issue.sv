// TX data read split

module ul_txdma_issue
  import ul_pkg::*;
  import ul_txdma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Admitted frame commands
    input  logic       cmd_valid,
    // Only gather frames arrive here, so the kind and inline length are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cmd_t cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       cmd_pop,

    // Frame record for the realigner
    output logic        info_valid,
    output frame_info_t info,
    input  logic        info_ready,

    // Read or data-free step
    output logic                    step_valid,
    output logic   [AXI_ADDR_W-1:0] step_addr,
    output order_t                  step,
    input  logic                    step_ready
);

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_SETUP = 2'd1,
    ST_READ  = 2'd2
  } issue_state_e;

  localparam int unsigned BUF_BEATS_W = 8;
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_OFFSET_W;
  localparam int unsigned BOUNDARY_BEATS_W = 9;
  localparam int unsigned BOUNDARY_BEATS = AXI_BOUNDARY_BYTES / BEAT_BYTES;

  issue_state_e                        state;
  logic         [     BUF_INDEX_W-1:0] buf_index;
  logic         [     BUF_INDEX_W-1:0] last_buffer;
  logic         [     BEAT_ADDR_W-1:0] beat_addr;
  logic         [     BUF_BEATS_W-1:0] beats_left;
  logic         [   BEAT_OFFSET_W-1:0] first_offset;
  logic         [   BEAT_OFFSET_W-1:0] last_byte;
  logic                                buf_first;

  logic         [     BUF_INDEX_W-1:0] cmd_last_buffer;
  tx_buf_t                             cur_buf;
  logic         [      AXI_ADDR_W-1:0] buf_end;
  logic         [BOUNDARY_BEATS_W-1:0] to_boundary;
  logic         [    BEAT_COUNT_W-1:0] chunk_beats;
  logic                                chunk_buf_last;
  logic                                step_accept;

  // Hand the frame record to the realigner
  assign info_valid = (state == ST_IDLE) && cmd_valid;
  assign info.ring = cmd.ring;
  assign info.frame = cmd.frame;
  assign info.rsv_pages = cmd.rsv_pages;
  assign info.mark = cmd.mark;

  // Pop the command with its last read
  assign cmd_pop = (state == ST_READ) && step_accept && chunk_buf_last
                 && (buf_index == last_buffer);

  // Find the last buffer that holds bytes
  always_comb begin
    cmd_last_buffer = '0;
    for (int b = 0; b < MAX_BUFFERS; b++) begin
      if ((b < int'(cmd.num_buffers)) && (cmd.buffers[b].len != '0)) begin
        cmd_last_buffer = BUF_INDEX_W'(b);
      end
    end
  end

  // Size the next read of the buffer
  always_comb begin
    cur_buf = cmd.buffers[buf_index];
    buf_end = cur_buf.addr + AXI_ADDR_W'(cur_buf.len) - 1'b1;
    to_boundary = BOUNDARY_BEATS_W'(BOUNDARY_BEATS) - {1'b0, beat_addr[BOUNDARY_BEATS_W-2:0]};
    chunk_beats = BEAT_COUNT_W'(AXI_MAX_BEATS);
    if (beats_left < BUF_BEATS_W'(chunk_beats)) begin
      chunk_beats = BEAT_COUNT_W'(beats_left);
    end
    if (to_boundary < BOUNDARY_BEATS_W'(chunk_beats)) begin
      chunk_beats = BEAT_COUNT_W'(to_boundary);
    end
    chunk_buf_last = (BUF_BEATS_W'(chunk_beats) == beats_left);
  end

  // Present the step for this state
  always_comb begin
    step = '0;
    step_addr = {beat_addr, {BEAT_OFFSET_W{1'b0}}};
    step_valid = 1'b0;
    if (state == ST_READ) begin
      step_valid = 1'b1;
      step.kind = ORDER_READ;
      step.beats = chunk_beats;
      step.first_offset = buf_first ? first_offset : '0;
      step.last_byte = chunk_buf_last ? last_byte : '1;
      step.buf_first = buf_first;
      step.buf_last = chunk_buf_last;
      step.frame_last = chunk_buf_last && (buf_index == last_buffer);
    end
  end

  assign step_accept = step_valid && step_ready;

  // Walk the frame
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= ST_IDLE;
      buf_index <= '0;
      last_buffer <= '0;
      beat_addr <= '0;
      beats_left <= '0;
      first_offset <= '0;
      last_byte <= '0;
      buf_first <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (cmd_valid && info_ready) begin
            buf_index   <= '0;
            last_buffer <= cmd_last_buffer;
            state       <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          if (cur_buf.len == '0) begin
            buf_index <= buf_index + 1'b1;
          end else begin
            state <= ST_READ;
            beat_addr <= cur_buf.addr[AXI_ADDR_W-1:BEAT_OFFSET_W];
            beats_left <= BUF_BEATS_W'((buf_end[AXI_ADDR_W-1:BEAT_OFFSET_W]
                                        - cur_buf.addr[AXI_ADDR_W-1:BEAT_OFFSET_W]) + 1'b1);
            first_offset <= cur_buf.addr[BEAT_OFFSET_W-1:0];
            last_byte <= buf_end[BEAT_OFFSET_W-1:0];
            buf_first <= 1'b1;
          end
        end
        ST_READ: begin
          if (step_accept) begin
            beat_addr  <= beat_addr + BEAT_ADDR_W'(chunk_beats);
            beats_left <= beats_left - BUF_BEATS_W'(chunk_beats);
            buf_first  <= 1'b0;
            if (chunk_buf_last) begin
              if (buf_index == last_buffer) begin
                state <= ST_IDLE;
              end else begin
                buf_index <= buf_index + 1'b1;
                state <= ST_SETUP;
              end
            end
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end


endmodule
