// Receive data write combining

module ul_rxdma_dwin
  import ul_pkg::*;
  import ul_rxdma_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic      [          15:0] timeout,
    // Lines from the reader
    input  logic                       line_valid,
    output logic                       line_ready,
    input  line_tag_t                  line_tag,
    input  logic      [    LINE_W-1:0] line_data,
    // Combining memory write port, records go first
    input  logic                       ram_busy,
    output logic                       ram_wr_en,
    output logic      [ WC_ADDR_W-1:0] ram_wr_addr,
    output logic      [AXI_DATA_W-1:0] ram_wr_data,
    // Closed windows, oldest first per ring
    output logic      [  RX_RINGS-1:0] cand_valid,
    output dwin_t                      cand_win      [RX_RINGS],
    output logic      [  RX_RINGS-1:0] cand_buffer,
    input  logic      [  RX_RINGS-1:0] issued,
    input  logic                       drained,
    input  logic      [ RX_RING_W-1:0] drained_ring,
    input  logic                       drained_buffer,
    // Strobe lookup for the W engine
    input  logic      [ RX_RING_W-1:0] strobe_ring,
    input  logic                       strobe_buffer,
    input  logic      [ WC_BEAT_W-1:0] strobe_beat,
    output logic      [BYTE_CNT_W-1:0] strobe_bytes
);

  localparam logic [WC_BEAT_W-1:0] LAST_SLOT = '1;

  win_state_e                  state          [RX_RINGS] [WC_BUFS];
  dwin_t                       win            [RX_RINGS] [WC_BUFS];
  logic       [BYTE_CNT_W-1:0] beat_bytes     [RX_RINGS] [WC_BUFS] [WC_BEATS];
  logic       [  RX_RINGS-1:0] fill_buffer;
  logic       [  RX_RINGS-1:0] issue_buffer;
  logic       [          15:0] timer          [RX_RINGS];

  // Current beat of the head line
  logic                        half;
  logic       [ RX_RING_W-1:0] ring;
  logic       [ LINE_ADDR_W:0] beat_addr;
  logic       [ WC_BASE_W-1:0] beat_base;
  logic       [ WC_BEAT_W-1:0] slot;
  logic       [BYTE_CNT_W-1:0] bytes;
  logic                        has_upper;
  logic                        final_beat;
  logic                        cur_buffer;
  win_state_e                  cur_state;
  dwin_t                       cur_win;
  logic                        in_window;
  logic                        write_beat;
  logic                        close_mismatch;
  logic                        opening;
  logic                        beat_done;

  assign ring       = line_tag.ring;
  assign beat_addr  = {line_tag.line_addr, half};
  assign beat_base  = beat_addr[LINE_ADDR_W:WC_BEAT_W];
  assign slot       = beat_addr[WC_BEAT_W-1:0];
  assign has_upper  = (line_tag.bytes > LINE_BYTE_W'(BEAT_BYTES));
  assign final_beat = line_tag.last && (half || !has_upper);
  assign cur_buffer = fill_buffer[ring];
  assign cur_state  = state[ring][cur_buffer];
  assign cur_win    = win[ring][cur_buffer];

  always_comb begin
    if (!half) begin
      bytes = has_upper ? BYTE_CNT_W'(BEAT_BYTES) : BYTE_CNT_W'(line_tag.bytes);
    end else begin
      bytes = BYTE_CNT_W'(line_tag.bytes - LINE_BYTE_W'(BEAT_BYTES));
    end
  end

  // Write into the open window, or close it when the beat lies elsewhere
  assign in_window = (cur_win.base == beat_base) && ({1'b0, slot} >= cur_win.high);
  assign opening = line_valid && (cur_state == WIN_FREE);
  assign close_mismatch = line_valid && (cur_state == WIN_FILL) && !in_window;
  assign write_beat = line_valid && !ram_busy &&
      (opening || ((cur_state == WIN_FILL) && in_window));
  assign beat_done = write_beat && (half || !has_upper);
  assign line_ready = beat_done;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      half <= 1'b0;
    end else if (write_beat) begin
      half <= !beat_done;
    end
  end

  assign ram_wr_en   = write_beat;
  assign ram_wr_addr = {ring, 1'b0, cur_buffer, slot};
  assign ram_wr_data = half ? line_data[LINE_W-1:AXI_DATA_W] : line_data[AXI_DATA_W-1:0];

  // Window state per ring
  for (genvar r = 0; r < RX_RINGS; r++) begin : g_ring
    logic  here;
    logic  time_up;
    logic  fill_full;
    dwin_t next_win;

    assign here      = (ring == RX_RING_W'(r));
    assign time_up   = (state[r][fill_buffer[r]] == WIN_FILL) && (timer[r] >= timeout);
    assign fill_full = (slot == LAST_SLOT);

    always_comb begin
      next_win = cur_win;
      if (opening) begin
        next_win.base        = beat_base;
        next_win.low         = slot;
        next_win.first_frame = line_tag.seq;
      end
      next_win.high       = {1'b0, slot} + 1'b1;
      next_win.last_frame = line_tag.seq;
      next_win.last_ends  = final_beat;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        fill_buffer[r]  <= 1'b0;
        issue_buffer[r] <= 1'b0;
        timer[r]        <= '0;
        for (int b = 0; b < WC_BUFS; b++) begin
          state[r][b] <= WIN_FREE;
        end
      end else begin
        if (here && write_beat) begin
          win[r][fill_buffer[r]] <= next_win;
          if (fill_full) begin
            state[r][fill_buffer[r]] <= WIN_CLOSED;
            fill_buffer[r] <= !fill_buffer[r];
          end else begin
            state[r][fill_buffer[r]] <= WIN_FILL;
          end
          if (opening) begin
            timer[r] <= '0;
          end else begin
            timer[r] <= timer[r] + 1'b1;
          end
        end else if ((here && close_mismatch) || time_up) begin
          state[r][fill_buffer[r]] <= WIN_CLOSED;
          fill_buffer[r] <= !fill_buffer[r];
        end else if (state[r][fill_buffer[r]] == WIN_FILL) begin
          timer[r] <= timer[r] + 1'b1;
        end

        if (issued[r]) begin
          state[r][issue_buffer[r]] <= WIN_BUSY;
          issue_buffer[r] <= !issue_buffer[r];
        end

        if (drained && (drained_ring == RX_RING_W'(r))) begin
          state[r][drained_buffer] <= WIN_FREE;
        end
      end
    end

    // Byte count of every beat, cleared when the window opens
    always_ff @(posedge clk) begin
      if (here && write_beat) begin
        for (int beat = 0; beat < WC_BEATS; beat++) begin
          if (WC_BEAT_W'(beat) == slot) begin
            beat_bytes[r][fill_buffer[r]][beat] <= bytes;
          end else if (opening) begin
            beat_bytes[r][fill_buffer[r]][beat] <= '0;
          end
        end
      end
    end

    assign cand_valid[r]  = (state[r][issue_buffer[r]] == WIN_CLOSED);
    assign cand_win[r]    = win[r][issue_buffer[r]];
    assign cand_buffer[r] = issue_buffer[r];
  end

  assign strobe_bytes = beat_bytes[strobe_ring][strobe_buffer][strobe_beat];

endmodule
