// TX descriptor parser

module ul_txdma_parse
  import ul_pkg::*;
  import ul_txdma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Ring entries
    input  logic [     NUM_CLASSES-1:0] entry_ready,
    input  logic [      PF_BLOCK_W-1:0] entry_block[NUM_CLASSES],
    input  logic [      PF_ENTRY_W-1:0] entry_slot [NUM_CLASSES],
    input  logic [     NUM_CLASSES-1:0] entry_error,
    input  logic [PF_ENTRY_COUNT_W-1:0] entry_run  [NUM_CLASSES],
    input  logic [      RING_IDX_W-1:0] ring_head  [NUM_CLASSES],
    output logic                        pop_valid,
    output logic [         CLASS_W-1:0] pop_ring,
    output logic [     NUM_CLASSES-1:0] ring_hold,
    output logic [     NUM_CLASSES-1:0] ring_short,

    // Admission into the page store
    input  logic [ NUM_CLASSES-1:0] launch_ok,
    output logic                    rsv_valid,
    output logic [     CLASS_W-1:0] rsv_class,
    output logic [PAGE_COUNT_W-1:0] rsv_pages,
    output logic                    rsv_timed,
    input  logic                    rsv_ready,
    input  logic [PAGE_COUNT_W-1:0] room_pages [NUM_CLASSES],
    input  logic [ NUM_CLASSES-1:0] room_record,

    // Prefetch store read port
    output logic                  pf_rd_en,
    output logic [ PF_ADDR_W-1:0] pf_rd_addr,
    input  logic [AXI_DATA_W-1:0] pf_rd_data,

    // Inline frame data
    output logic                                   inline_valid,
    output logic [                 AXI_DATA_W-1:0] inline_data,
    input  logic [$clog2(INLINE_FIFO_DEPTH+1)-1:0] inline_level,

    // Frame command credit
    input logic [ $clog2(CMD_FIFO_DEPTH+1)-1:0] cmd_level,
    input logic [$clog2(FREE_FIFO_DEPTH+1)-1:0] free_level,
    input logic                                 cmd_push,

    // Whole descriptor, once its entries are consumed
    output logic                        desc_valid,
    output tx_desc_t                    desc,
    output logic     [     CLASS_W-1:0] desc_ring,
    output logic     [  RING_IDX_W-1:0] desc_index,
    output logic                        desc_error,
    output logic                        data_error,
    output logic     [PAGE_COUNT_W-1:0] desc_pages
);

  typedef enum logic [1:0] {
    ST_SELECT = 2'd0,
    ST_DESC   = 2'd1,
    ST_DECIDE = 2'd2,
    ST_DATA   = 2'd3
  } parse_state_e;

  typedef enum logic [1:0] {
    RD_NONE = 2'd0,
    RD_DESC = 2'd1,
    RD_DATA = 2'd2
  } read_kind_e;

  localparam int unsigned INLINE_BEATS_W = 4;
  localparam int unsigned FLIGHT_W = 3;
  localparam int unsigned DESC_BEATS = BEATS_PER_ENTRY;
  localparam int unsigned LEN_BEAT = 2;
  localparam int unsigned LAUNCH_BEAT = 3;
  localparam int unsigned DESC_W = AXI_DATA_W * DESC_BEATS;
  localparam int unsigned PAGE_SHIFT = $clog2(TXBUF_PAGE_BYTES);

  parse_state_e                             state;
  read_kind_e                               read_kind;
  logic         [      BEAT_IN_ENTRY_W-1:0] read_beat;
  logic         [              CLASS_W-1:0] cur_ring;
  logic         [      BEAT_IN_ENTRY_W-1:0] beat;
  logic         [       INLINE_BEATS_W-1:0] beats_left;
  logic         [AXI_DATA_W*DESC_BEATS-1:0] desc_bits;
  logic                                     cur_desc_error;
  logic                                     cur_data_error;
  logic         [           RING_IDX_W-1:0] cur_index;
  logic         [             FLIGHT_W-1:0] frames_in_flight;
  logic                                     finish;
  logic                                     finish_now;
  logic         [              CLASS_W-1:0] out_ring;
  logic         [           RING_IDX_W-1:0] out_index;
  logic                                     out_desc_error;
  logic                                     out_data_error;
  logic         [         PAGE_COUNT_W-1:0] out_pages;

  // Admission
  logic         [         PAGE_COUNT_W-1:0] cur_pages;
  logic                                     cur_timed;
  logic         [          NUM_CLASSES-1:0] passed;
  logic         [         PAGE_COUNT_W-1:0] passed_pages       [NUM_CLASSES];
  logic         [          NUM_CLASSES-1:0] admissible;
  logic                                     refused;
  logic         [      BEAT_IN_ENTRY_W-1:0] desc_beat;

  // Entries of the frame against those returned
  logic         [     PF_ENTRY_COUNT_W-1:0] cur_entries;
  logic                                     cur_entries_ok;
  logic                                     offer;
  logic                                     deferred;
  logic         [          NUM_CLASSES-1:0] waiting;
  logic         [     PF_ENTRY_COUNT_W-1:0] waiting_entries    [NUM_CLASSES];

  // Choice of the next ring
  logic                                     select_found;
  logic         [              CLASS_W-1:0] select_ring;
  logic                                     start_ok;
  logic                                     try_select;
  logic                                     start;
  logic                                     inline_ok;
  logic                                     data_issue;
  logic                                     data_last;

  // Inline length from descriptor beat 2, malformed check once beat 3 is read. Only the fields
  // of those beats are used.
  /* verilator lint_off UNUSEDSIGNAL */
  tx_desc_t                                 beat2_desc;
  tx_desc_t                                 check_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     malformed;
  logic         [                     15:0] beat2_frame_len;
  logic         [                      7:0] beat2_num_buffers;
  logic         [                      7:0] beat2_flags;
  logic         [         INLINE_BYTES_W:0] beat2_inline_bytes;
  logic         [       INLINE_BEATS_W-1:0] beat2_inline_beats;
  logic         [     PF_ENTRY_COUNT_W-1:0] beat2_entries;
  logic         [         PAGE_COUNT_W-1:0] beat2_pages;

  // Pass over a ring whose class was refused until the class has room for that frame
  always_comb begin
    for (int r = 0; r < NUM_CLASSES; r++) begin
      admissible[r] = room_record[r] && (!passed[r] || (room_pages[r] >= passed_pages[r]))
                    && !ring_short[r];
    end
  end

  always_comb begin
    select_found = 1'b0;
    select_ring  = '0;
    for (int r = 0; r < NUM_CLASSES; r++) begin
      if (entry_ready[r] && admissible[r]) begin
        select_found = 1'b1;
        select_ring  = CLASS_W'(r);
      end
    end
  end

  // Stop the prefetch of a refused ring, so a full class does not take the shared blocks.
  // Rings without a free record keep fetching, because their frames are needed as soon as the
  // scheduler frees a record.
  assign ring_hold = passed;

  // Count every frame in flight against both queues, because its kind is not known yet
  assign start_ok = ((32'(cmd_level) + 32'(frames_in_flight)) < CMD_FIFO_DEPTH)
                  && ((32'(free_level) + 32'(frames_in_flight)) < FREE_FIFO_DEPTH);
  assign try_select = (state == ST_SELECT) || ((state == ST_DECIDE) && (beats_left == '0));
  assign start = try_select && start_ok && select_found;

  assign inline_ok = (32'(inline_level) + 32'(read_kind == RD_DATA)) < INLINE_FIFO_DEPTH;
  assign data_issue = ((state == ST_DATA) || ((state == ST_DECIDE) && (beats_left != '0)))
                    && entry_ready[cur_ring] && inline_ok;
  assign data_last = (beats_left == INLINE_BEATS_W'(1));

  // Read beats 2 and 3 first, because they hold every field that the malformed check needs
  assign desc_beat = beat + BEAT_IN_ENTRY_W'(LEN_BEAT);

  // Offer the frame to its class while its last beat is read, and pop the entry only if taken.
  // An inline frame whose entries have not all returned is put back unoffered, because the
  // parser would otherwise stop every ring in the middle of it for a read round trip.
  assign offer = (state == ST_DESC) && (beat == BEAT_IN_ENTRY_W'(DESC_BEATS - 1));
  assign rsv_valid = offer && cur_entries_ok;
  assign deferred = offer && !cur_entries_ok;
  assign rsv_class = cur_ring;
  assign rsv_pages = cur_pages;
  assign rsv_timed = cur_timed;
  assign refused = rsv_valid && !rsv_ready;

  // Drive the store read and the entry pop
  always_comb begin
    pf_rd_en   = 1'b0;
    pf_rd_addr = '0;
    pop_valid  = 1'b0;
    pop_ring   = cur_ring;
    if (start) begin
      pf_rd_en   = 1'b1;
      pf_rd_addr = {entry_block[select_ring], entry_slot[select_ring], BEAT_IN_ENTRY_W'(LEN_BEAT)};
    end else if (state == ST_DESC) begin
      pf_rd_en   = 1'b1;
      pf_rd_addr = {entry_block[cur_ring], entry_slot[cur_ring], desc_beat};
      pop_valid  = rsv_valid && rsv_ready;
    end else if (data_issue) begin
      pf_rd_en   = 1'b1;
      pf_rd_addr = {entry_block[cur_ring], entry_slot[cur_ring], beat};
      pop_valid  = (beat == BEAT_IN_ENTRY_W'(DESC_BEATS - 1)) || data_last;
    end
  end

  assign finish_now = ((state == ST_DECIDE) && (beats_left == '0)) || (data_issue && data_last);

  // Sequence descriptor and inline beats
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= ST_SELECT;
      cur_ring <= '0;
      cur_index <= '0;
      beat <= '0;
      cur_desc_error <= 1'b0;
      cur_data_error <= 1'b0;
    end else begin
      case (state)
        ST_DESC: begin
          beat <= beat + 1'b1;
          if (refused || deferred) begin
            state <= ST_SELECT;
          end else if (beat == BEAT_IN_ENTRY_W'(DESC_BEATS - 1)) begin
            state <= ST_DECIDE;
          end
        end
        ST_DECIDE, ST_DATA: begin
          if (finish_now) begin
            state <= ST_SELECT;
          end else begin
            state <= ST_DATA;
          end
          if (data_issue) begin
            beat <= beat + 1'b1;
            cur_data_error <= cur_data_error || entry_error[cur_ring];
          end
        end
        default: begin
        end
      endcase
      if (start) begin
        state <= ST_DESC;
        cur_ring <= select_ring;
        cur_index <= ring_head[select_ring];
        cur_desc_error <= entry_error[select_ring];
        cur_data_error <= 1'b0;
        beat <= BEAT_IN_ENTRY_W'(1);
      end
    end
  end

  // Latch the finished frame
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      finish <= 1'b0;
      out_ring <= '0;
      out_index <= '0;
      out_desc_error <= 1'b0;
      out_data_error <= 1'b0;
      out_pages <= '0;
    end else begin
      finish <= finish_now;
      if (finish_now) begin
        out_ring <= cur_ring;
        out_index <= cur_index;
        out_pages <= cur_pages;
        out_desc_error <= cur_desc_error;
        out_data_error <= cur_data_error || (data_issue && entry_error[cur_ring]);
      end
    end
  end

  // Decode the inline extent from beat 2
  always_comb begin
    beat2_desc = tx_desc_t'(DESC_W'(pf_rd_data) << (AXI_DATA_W * LEN_BEAT));
    beat2_frame_len = beat2_desc.frame_len;
    beat2_num_buffers = beat2_desc.num_buffers;
    beat2_flags = beat2_desc.flags;
    beat2_inline_bytes = (beat2_frame_len > 16'(INLINE_MAX))
                       ? (INLINE_BYTES_W + 1)'(INLINE_MAX)
                       : (INLINE_BYTES_W + 1)'(beat2_frame_len);
    beat2_inline_beats = INLINE_BEATS_W'((beat2_inline_bytes + 9'd15) >> 4);
    if (cur_desc_error || (beat2_frame_len < 16'(FRAME_MIN)) || (beat2_frame_len > 16'(FRAME_MAX)))
    begin
      beat2_pages = '0;
    end else begin
      beat2_pages = PAGE_COUNT_W'((beat2_frame_len + 16'(TXBUF_PAGE_BYTES - 1)) >> PAGE_SHIFT);
    end
  end

  // Check beat 2, registered, with beat 3 as it is read
  assign check_desc = tx_desc_t'({
    pf_rd_data, desc_bits[AXI_DATA_W*LEN_BEAT+:AXI_DATA_W], (AXI_DATA_W * LEN_BEAT)'(0)
  });
  assign malformed = desc_malformed(check_desc);

  // Size the reservation from beat 2 and clear it for a malformed descriptor. Mark a frame
  // that will wait for its launch time.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_pages <= '0;
      cur_timed <= 1'b0;
    end else if ((read_kind == RD_DESC) && (read_beat == BEAT_IN_ENTRY_W'(LEN_BEAT))) begin
      cur_pages <= beat2_pages;
      cur_timed <= beat2_flags[TXD_FLAG_LAUNCH] && launch_ok[cur_ring] && !cur_desc_error;
    end else if ((read_kind == RD_DESC) && (read_beat == BEAT_IN_ENTRY_W'(LAUNCH_BEAT))
                 && malformed) begin
      cur_pages <= '0;
    end
  end

  // Count the entries of the frame from beat 2, and compare them with the returned entries of
  // its ring before the offer
  always_comb begin
    beat2_entries = PF_ENTRY_COUNT_W'(1);
    if (beat2_flags[TXD_FLAG_INLINE] && (beat2_num_buffers == '0) && !cur_desc_error) begin
      beat2_entries = PF_ENTRY_COUNT_W'(1) + PF_ENTRY_COUNT_W'((beat2_inline_bytes + 9'd63) >> 6);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_entries <= PF_ENTRY_COUNT_W'(1);
      cur_entries_ok <= 1'b0;
    end else begin
      if ((read_kind == RD_DESC) && (read_beat == BEAT_IN_ENTRY_W'(LEN_BEAT))) begin
        cur_entries <= beat2_entries;
      end
      cur_entries_ok <= (entry_run[cur_ring] >= cur_entries);
    end
  end

  // Keep a deferred ring out of the choice until its entries have returned
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      waiting <= '0;
      ring_short <= '0;
      for (int r = 0; r < NUM_CLASSES; r++) begin
        waiting_entries[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        ring_short[r] <= waiting[r] && (entry_run[r] < waiting_entries[r]);
      end
      if (deferred) begin
        waiting[cur_ring] <= 1'b1;
        waiting_entries[cur_ring] <= cur_entries;
        ring_short[cur_ring] <= 1'b1;
      end else if (start) begin
        waiting[select_ring] <= 1'b0;
      end
    end
  end

  // Remember refused rings and the pages they wait for
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      passed <= '0;
      for (int r = 0; r < NUM_CLASSES; r++) begin
        passed_pages[r] <= '0;
      end
    end else if (rsv_valid) begin
      passed[cur_ring] <= !rsv_ready;
      passed_pages[cur_ring] <= cur_pages;
    end
  end

  // Collect returned beats
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_kind  <= RD_NONE;
      read_beat  <= '0;
      beats_left <= '0;
    end else begin
      read_kind <= RD_NONE;
      if (start || (state == ST_DESC)) begin
        read_kind <= RD_DESC;
        read_beat <= start ? BEAT_IN_ENTRY_W'(LEN_BEAT) : desc_beat;
      end else if (data_issue) begin
        read_kind <= RD_DATA;
      end
      if ((read_kind == RD_DESC) && (read_beat == BEAT_IN_ENTRY_W'(LEN_BEAT))) begin
        if (beat2_flags[TXD_FLAG_INLINE] && (beat2_num_buffers == '0) && !cur_desc_error) begin
          beats_left <= beat2_inline_beats;
        end else begin
          beats_left <= '0;
        end
      end else if (data_issue) begin
        beats_left <= beats_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_kind == RD_DESC) begin
      desc_bits[AXI_DATA_W*read_beat+:AXI_DATA_W] <= pf_rd_data;
    end
  end

  assign inline_valid = (read_kind == RD_DATA);
  assign inline_data = pf_rd_data;

  // Hand the descriptor on
  assign desc_valid = finish;
  assign desc = tx_desc_t'(desc_bits);
  assign desc_ring = out_ring;
  assign desc_index = out_index;
  assign desc_error = out_desc_error;
  assign data_error = out_data_error;
  assign desc_pages = out_pages;

  // Count frames not yet in the command FIFO, a refused frame leaves at once
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      frames_in_flight <= '0;
    end else begin
      frames_in_flight <= frames_in_flight + FLIGHT_W'(start) - FLIGHT_W'(cmd_push)
                        - FLIGHT_W'(refused) - FLIGHT_W'(deferred);
    end
  end


endmodule
