// Receive steering and buffer placement

module ul_rxdma_place
  import ul_pkg::*;
  import ul_rxdma_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          run,
    input  logic     [      RX_RINGS-1:0] ring_enable,
    input  logic     [     RX_RING_W-1:0] pcp_map        [       8],
    input  logic     [     RX_RING_W-1:0] default_ring,
    // Frame records from the frame buffer
    input  logic                          rec_valid,
    input  rx_rec_t                       rec,
    output logic                          rec_ready,
    // Prefetched descriptors
    input  logic     [      RX_RINGS-1:0] desc_valid,
    input  bufdesc_t                      desc           [RX_RINGS],
    output logic     [      RX_RINGS-1:0] desc_take,
    input  logic     [      RX_RINGS-1:0] fetching,
    // Pending frames per ring
    input  logic     [         SEQ_W-1:0] pend_head      [RX_RINGS],
    output logic     [         SEQ_W-1:0] pend_tail      [RX_RINGS],
    output logic     [      RX_RINGS-1:0] buf_held,
    output logic     [      RX_RINGS-1:0] cpl_pending,
    output logic                          payload_wr_en,
    output logic     [PAYLOAD_ADDR_W-1:0] payload_wr_addr,
    output rx_cpl_t                       payload_wr_data,
    // Reader work
    output logic                          job_valid,
    input  logic                          job_ready,
    output job_t                          job,
    // Drops
    output logic     [              31:0] drops          [RX_RINGS],
    output logic                          no_buffer
);

  typedef enum logic [2:0] {
    ACT_WAIT     = 3'd0,
    ACT_SKIP     = 3'd1,
    ACT_DROP     = 3'd2,
    ACT_CURRENT  = 3'd3,
    ACT_NEW      = 3'd4,
    ACT_NEW_DROP = 3'd5
  } action_e;

  localparam int unsigned SLOT_SHIFT = $clog2(SLOT_BYTES);
  localparam int unsigned LINE_SHIFT = $clog2(LINE_BYTES);

  // Steered record
  logic                      steer_valid;
  // PCP is used before the register
  /* verilator lint_off UNUSEDSIGNAL */
  rx_rec_t                   steer_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [  RX_RING_W-1:0] steer_ring;
  logic    [ LINE_CNT_W-1:0] steer_lines;
  logic    [  BUF_OFF_W-1:0] steer_span;
  logic                      steer_take;

  // Per-ring buffer state
  logic    [   RX_RINGS-1:0] cur_valid;
  logic    [LINE_ADDR_W-1:0] cur_line      [RX_RINGS];
  logic    [  BUF_OFF_W-1:0] cur_length    [RX_RINGS];
  logic    [  BUF_OFF_W-1:0] cur_offset    [RX_RINGS];
  logic    [ RING_IDX_W-1:0] cur_index     [RX_RINGS];
  logic    [      SEQ_W-1:0] tail          [RX_RINGS];
  logic    [           31:0] drop_count    [RX_RINGS];
  logic    [ RXBUF_LINE_W:0] free_ptr;

  action_e                   ring_action   [RX_RINGS];
  logic    [  BUF_OFF_W-1:0] desc_length   [RX_RINGS];
  logic    [   RX_RINGS-1:0] ring_current;
  action_e                   action;
  logic                      acted;
  logic    [  BUF_OFF_W-1:0] frame_length;
  logic    [  BUF_OFF_W-1:0] new_length;
  logic    [  RX_RING_W-1:0] ring;
  logic    [ RXBUF_LINE_W:0] start_full;
  logic    [ RXBUF_LINE_W:0] free_end;
  logic    [LINE_ADDR_W-1:0] desc_line;
  logic    [LINE_ADDR_W-1:0] span_lines;
  logic    [LINE_ADDR_W-1:0] cur_next_line;
  logic    [LINE_ADDR_W-1:0] new_next_line;
  logic    [LINE_ADDR_W-1:0] place_line;
  // A placed frame starts below 64 KB, within the 16-bit completion offset
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [  BUF_OFF_W-1:0] place_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [ RING_IDX_W-1:0] place_index;

  assign pend_tail = tail;
  assign drops     = drop_count;
  assign buf_held  = cur_valid;

  // Frames placed, or being placed, whose record has not been taken
  always_comb begin
    for (int r = 0; r < RX_RINGS; r++) begin
      cpl_pending[r] = (tail[r] != pend_head[r]) || (payload_wr_en && (ring == RX_RING_W'(r)));
    end
  end

  // Steer each record
  assign rec_ready = !steer_valid || steer_take;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      steer_valid <= 1'b0;
    end else if (rec_ready) begin
      steer_valid <= rec_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid && rec_ready) begin
      steer_rec <= rec;
      steer_lines <= LINE_CNT_W'((rec.length + FRAME_LEN_W'(LINE_BYTES - 1)) >> LINE_SHIFT);
      steer_span <= BUF_OFF_W'({
        (rec.length + FRAME_LEN_W'(SLOT_BYTES - 1)) >> SLOT_SHIFT, SLOT_SHIFT'(0)
      });
      if (rec.ptp) begin
        steer_ring <= '0;
      end else if (rec.vlan) begin
        steer_ring <= pcp_map[rec.pcp];
      end else begin
        steer_ring <= default_ring;
      end
    end
  end

  // Decide every ring's action in parallel and take the steered ring's, so that no compare
  // waits for the ring mux
  assign ring = steer_ring;
  assign frame_length = BUF_OFF_W'(steer_rec.length);

  always_comb begin
    for (int r = 0; r < RX_RINGS; r++) begin
      logic fits_current;
      logic fits_new;
      logic pend_room;

      desc_length[r] = (desc[r].length[31:BUF_OFF_W-1] != '0) ?
          BUF_OFF_W'(1 << (BUF_OFF_W - 1)) : desc[r].length[BUF_OFF_W-1:0];
      fits_current = cur_valid[r] && (cur_offset[r] <= cur_length[r]) &&
          (frame_length <= cur_length[r] - cur_offset[r]);
      fits_new = (frame_length <= desc_length[r]);
      pend_room = (SEQ_W'(tail[r] - pend_head[r]) != SEQ_W'(PEND_DEPTH));

      ring_current[r] = fits_current;
      if (!ring_enable[r]) begin
        ring_action[r] = ACT_DROP;
      end else if (fits_current) begin
        ring_action[r] = pend_room ? ACT_CURRENT : ACT_WAIT;
      end else if (cur_valid[r] && (cur_offset[r] == '0)) begin
        ring_action[r] = ACT_DROP;
      end else if (desc_valid[r]) begin
        if (!fits_new) begin
          ring_action[r] = ACT_NEW_DROP;
        end else begin
          ring_action[r] = pend_room ? ACT_NEW : ACT_WAIT;
        end
      end else if (fetching[r]) begin
        ring_action[r] = ACT_WAIT;
      end else begin
        ring_action[r] = ACT_DROP;
      end
    end
  end

  always_comb begin
    action = ACT_WAIT;
    if (steer_valid && run) begin
      action = steer_rec.discard ? ACT_SKIP : ring_action[ring];
    end
  end

  assign new_length = desc_length[ring];

  assign acted = (action != ACT_WAIT) && job_ready;
  assign steer_take = acted;

  // The record names a 10-bit start line, and its wrap bit follows from where that line
  // lies against the end of the previous frame.
  assign start_full = {
    free_ptr[RXBUF_LINE_W] ^ (steer_rec.start_line < free_ptr[RXBUF_LINE_W-1:0]),
    steer_rec.start_line
  };
  assign free_end = start_full + (RXBUF_LINE_W + 1)'(steer_lines);

  // Select the buffer by the fit alone, because a frame that is not placed reads neither
  always_comb begin
    if (!ring_current[ring]) begin
      place_line   = desc_line;
      place_offset = '0;
      place_index  = desc[ring].index;
    end else begin
      place_line   = cur_line[ring];
      place_offset = cur_offset[ring];
      place_index  = cur_index[ring];
    end
  end

  // Keep each buffer's next line address, so the reader loads it without an add after the
  // placement decision. Slots are whole lines, so the low address bits never carry.
  assign desc_line     = desc[ring].addr[AXI_ADDR_W-1:LINE_SHIFT];
  assign span_lines    = LINE_ADDR_W'(steer_span[BUF_OFF_W-1:LINE_SHIFT]);
  assign cur_next_line = cur_line[ring] + span_lines;
  assign new_next_line = desc_line + span_lines;

  always_comb begin
    for (int r = 0; r < RX_RINGS; r++) begin
      desc_take[r] = acted && (ring == RX_RING_W'(r)) &&
          ((action == ACT_NEW) || (action == ACT_NEW_DROP));
    end
  end

  // Update ring state
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_valid <= '0;
      free_ptr  <= '0;
      for (int r = 0; r < RX_RINGS; r++) begin
        cur_offset[r] <= '0;
        tail[r]       <= '0;
        drop_count[r] <= '0;
      end
    end else if (acted) begin
      free_ptr <= free_end;
      case (action)
        ACT_CURRENT: begin
          cur_offset[ring] <= cur_offset[ring] + steer_span;
          tail[ring] <= tail[ring] + 1'b1;
        end
        ACT_NEW: begin
          cur_valid[ring]  <= 1'b1;
          cur_offset[ring] <= steer_span;
          tail[ring]       <= tail[ring] + 1'b1;
        end
        ACT_NEW_DROP: begin
          cur_valid[ring]  <= 1'b1;
          cur_offset[ring] <= '0;
          drop_count[ring] <= drop_count[ring] + 1'b1;
        end
        ACT_DROP: begin
          drop_count[ring] <= drop_count[ring] + 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (acted && ((action == ACT_NEW) || (action == ACT_NEW_DROP))) begin
      cur_length[ring] <= new_length;
      cur_index[ring]  <= desc[ring].index;
    end
    if (acted) begin
      case (action)
        ACT_CURRENT:  cur_line[ring] <= cur_next_line;
        ACT_NEW:      cur_line[ring] <= new_next_line;
        ACT_NEW_DROP: cur_line[ring] <= desc_line;
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      no_buffer <= 1'b0;
    end else begin
      no_buffer <= acted && ((action == ACT_DROP) || (action == ACT_NEW_DROP));
    end
  end

  // Hand the frame to the reader
  assign job_valid = steer_valid && (action != ACT_WAIT);

  always_comb begin
    job            = '0;
    job.skip       = (action != ACT_CURRENT) && (action != ACT_NEW);
    job.ring       = ring;
    job.seq        = tail[ring];
    job.line_addr  = place_line;
    job.length     = steer_rec.length;
    job.lines      = steer_lines;
    job.start_line = steer_rec.start_line;
    job.free_end   = free_end;
  end

  // Keep the completion fields until the data is written
  assign payload_wr_en   = acted && ((action == ACT_CURRENT) || (action == ACT_NEW));
  assign payload_wr_addr = {ring, tail[ring][PEND_W-1:0]};

  always_comb begin
    payload_wr_data                           = '0;
    payload_wr_data.buf_index                 = place_index;
    payload_wr_data.buf_offset                = place_offset[15:0];
    payload_wr_data.length                    = 16'(steer_rec.length);
    payload_wr_data.verdict                   = 8'(steer_rec.verdict);
    payload_wr_data.flags[RXC_FLAG_PTP]       = steer_rec.ptp;
    payload_wr_data.flags[RXC_FLAG_VLAN]      = steer_rec.vlan;
    payload_wr_data.flags[RXC_FLAG_MACSEC]    = steer_rec.macsec;
    payload_wr_data.flags[RXC_FLAG_DECRYPTED] = steer_rec.decrypted;
    payload_wr_data.sc                        = 8'(steer_rec.sc);
    payload_wr_data.an                        = 8'(steer_rec.an);
    payload_wr_data.ring                      = 8'(ring);
    payload_wr_data.cause                     = 8'(steer_rec.verdict);
    payload_wr_data.pn                        = steer_rec.pn;
    payload_wr_data.ts_sec                    = 64'(steer_rec.timestamp.sec);
    payload_wr_data.ts_ns                     = 32'(steer_rec.timestamp.ns);
    payload_wr_data.ts_frac                   = steer_rec.timestamp.frac;
  end

endmodule
