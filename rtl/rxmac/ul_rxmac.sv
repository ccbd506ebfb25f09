// XGMII receive MAC

module ul_rxmac
  import ul_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          ul_cfg_if.rxmac        cfg,
          ul_time_if.user        time_bus,
    input logic           [63:0] xgmii_rxd,
    input logic           [ 7:0] xgmii_rxc,
    input logic                  xgmii_rx_valid,
          ul_rxs_if.mac          rx_stream
);

  localparam int unsigned LANES = WORD_BYTES;
  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERMINATE = 8'hFD;
  localparam logic [7:0] PREAMBLE_BYTE = 8'h55;
  localparam logic [7:0] SFD_BYTE = 8'hD5;
  localparam int unsigned COUNT_W = 12;

  // Longest frame passed on, FCS included; the rest is cut off with len_error
  localparam logic [COUNT_W-1:0] TRUNCATE_BYTES = COUNT_W'(2040);

  typedef enum logic [1:0] {
    RX_IDLE     = 2'd0,
    RX_PREAMBLE = 2'd1,
    RX_DATA     = 2'd2,
    RX_DISCARD  = 2'd3
  } rx_state_e;

  // Capture pins, time and byte time in one register
  logic                   accept;
  logic                   in_valid;
  logic      [      63:0] in_data;
  logic      [       7:0] in_ctrl;
  ptp_time_t              in_time;
  logic      [INCR_W-1:0] in_byte_time;
  logic      [INCR_W+2:0] incr_times_five;
  logic      [INCR_W-1:0] byte_time;

  assign accept = cfg.rx_enable && !cfg.rx_clear && !cfg.sweep_busy;
  assign incr_times_five = (INCR_W + 3)'(time_bus.now_incr) + ((INCR_W + 3)'(time_bus.now_incr) << 2);
  assign byte_time = cfg.rate_10g ? INCR_W'(incr_times_five >> 4) : (time_bus.now_incr >> 3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= xgmii_rx_valid && accept;
    end
  end

  always_ff @(posedge clk) begin
    in_data <= xgmii_rxd;
    in_ctrl <= xgmii_rxc;
    in_time <= time_bus.now_ptp;
    in_byte_time <= byte_time;
  end

  // Classify the lanes of the captured word
  logic [7:0] lane_byte      [LANES];
  logic [3:0] data_bytes;
  logic       has_ctrl;
  logic       good_terminate;
  logic       start_lane0;
  logic       start_lane4;
  logic       preamble_tail;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_byte[lane] = in_data[8*lane+:8];
    end
  end

  always_comb begin
    data_bytes = 4'(LANES);
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (in_ctrl[lane]) begin
        data_bytes = 4'(lane);
      end
    end
  end

  assign has_ctrl = |in_ctrl;

  always_comb begin
    good_terminate = has_ctrl && lane_byte[data_bytes[2:0]] == XGMII_TERMINATE;
    for (int lane = 1; lane < LANES; lane++) begin
      if (lane > int'(data_bytes)) begin
        if (!in_ctrl[lane] || lane_byte[lane] != XGMII_IDLE) begin
          good_terminate = 1'b0;
        end
      end
    end
  end

  always_comb begin
    start_lane0 = in_ctrl == 8'h01 && lane_byte[0] == XGMII_START && lane_byte[7] == SFD_BYTE;
    for (int lane = 1; lane < 7; lane++) begin
      if (lane_byte[lane] != PREAMBLE_BYTE) begin
        start_lane0 = 1'b0;
      end
    end
  end

  assign start_lane4 = in_ctrl[7:4] == 4'b0001 && lane_byte[4] == XGMII_START &&
                       lane_byte[5] == PREAMBLE_BYTE && lane_byte[6] == PREAMBLE_BYTE &&
                       lane_byte[7] == PREAMBLE_BYTE;
  assign preamble_tail = in_ctrl[3:0] == 4'b0000 && lane_byte[0] == PREAMBLE_BYTE &&
                         lane_byte[1] == PREAMBLE_BYTE && lane_byte[2] == PREAMBLE_BYTE &&
                         lane_byte[3] == SFD_BYTE;

  // Frame state and DA alignment
  rx_state_e               state;
  logic                    offset4;
  logic                    first_pending;
  logic      [       31:0] carry_bytes;
  logic      [COUNT_W-1:0] byte_count;
  logic                    tail_pending;
  logic      [       31:0] tail_bytes;
  logic      [        3:0] tail_count;
  logic                    tail_code_error;

  logic                    asm_valid;
  logic      [       63:0] asm_data;
  logic      [        3:0] asm_nbytes;
  logic                    asm_first;
  logic                    asm_last;
  logic                    asm_code_error;
  logic                    asm_truncated;

  logic                    sfd_valid;
  logic                    sfd_lane7;

  // The timestamp starts from the captured word so it is ready with the DA word
  assign sfd_valid = in_valid && accept &&
                     ((state == RX_IDLE && start_lane0) || (state == RX_PREAMBLE && preamble_tail));
  assign sfd_lane7 = state == RX_IDLE;

  logic       frame_end;
  logic       frame_truncate;
  logic [3:0] total_bytes;

  assign frame_end = has_ctrl;
  assign total_bytes = offset4 ? 4'd4 + data_bytes : data_bytes;
  assign frame_truncate = !frame_end && byte_count >= TRUNCATE_BYTES;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.rx_clear) begin
      state <= RX_IDLE;
      asm_valid <= 1'b0;
      tail_pending <= 1'b0;
      first_pending <= 1'b0;
      offset4 <= 1'b0;
      byte_count <= '0;
    end else begin
      asm_valid <= 1'b0;
      tail_pending <= 1'b0;

      // Send the second half of a lane-4 frame end
      if (tail_pending) begin
        asm_valid <= 1'b1;
        asm_data <= {32'h0, tail_bytes};
        asm_nbytes <= tail_count;
        asm_first <= 1'b0;
        asm_last <= 1'b1;
        asm_code_error <= tail_code_error;
        asm_truncated <= 1'b0;
      end

      if (!accept && state != RX_IDLE) begin
        // End a frame in progress as an error when input is switched off
        state <= RX_IDLE;
        if (state == RX_DATA) begin
          asm_valid <= 1'b1;
          asm_data <= {32'h0, carry_bytes};
          asm_nbytes <= offset4 ? 4'd4 : 4'd0;
          asm_first <= first_pending;
          asm_last <= 1'b1;
          asm_code_error <= 1'b1;
          asm_truncated <= 1'b0;
        end
      end else if (in_valid) begin
        case (state)
          RX_IDLE: begin
            if (start_lane0) begin
              state <= RX_DATA;
              offset4 <= 1'b0;
              first_pending <= 1'b1;
              byte_count <= '0;
            end else if (start_lane4) begin
              state <= RX_PREAMBLE;
            end
          end

          RX_PREAMBLE: begin
            if (preamble_tail) begin
              first_pending <= 1'b1;
              offset4 <= 1'b1;
              carry_bytes <= in_data[63:32];
              byte_count <= COUNT_W'(4);
              // A terminate in the upper lanes makes a frame of up to 3 bytes
              if (in_ctrl[7:4] != 4'b0000) begin
                state <= RX_IDLE;
                asm_valid <= 1'b1;
                asm_data <= {32'h0, in_data[63:32]};
                asm_nbytes <= data_bytes - 4'd4;
                asm_first <= 1'b1;
                asm_last <= 1'b1;
                asm_code_error <= !good_terminate;
                asm_truncated <= 1'b0;
              end else begin
                state <= RX_DATA;
              end
            end else begin
              state <= RX_IDLE;
            end
          end

          RX_DATA: begin
            asm_valid <= 1'b1;
            asm_first <= first_pending;
            asm_code_error <= frame_end && !good_terminate;
            asm_truncated <= frame_truncate;
            first_pending <= 1'b0;
            byte_count <= byte_count + COUNT_W'(data_bytes);
            if (offset4) begin
              asm_data <= {in_data[31:0], carry_bytes};
              carry_bytes <= in_data[63:32];
            end else begin
              asm_data <= in_data;
            end
            if (frame_truncate) begin
              state <= RX_DISCARD;
              asm_nbytes <= 4'd8;
              asm_last <= 1'b1;
            end else if (frame_end) begin
              state <= RX_IDLE;
              if (total_bytes > 4'd8) begin
                asm_nbytes <= 4'd8;
                asm_last <= 1'b0;
                asm_code_error <= 1'b0;
                tail_pending <= 1'b1;
                tail_bytes <= in_data[63:32];
                tail_count <= total_bytes - 4'd8;
                tail_code_error <= !good_terminate;
              end else begin
                asm_nbytes <= total_bytes;
                asm_last   <= 1'b1;
              end
            end else begin
              asm_nbytes <= 4'd8;
              asm_last   <= 1'b0;
            end
          end

          default: begin
            if (has_ctrl) begin
              state <= RX_IDLE;
            end
          end
        endcase
      end
    end
  end

  // Timestamp the SFD word
  logic      ts_valid;
  ptp_time_t ts;

  ul_rxmac_ts u_ts (
      .clk          (clk),
      .rst_n        (rst_n),
      .sfd_valid    (sfd_valid),
      .sfd_lane7    (sfd_lane7),
      .sfd_time     (in_time),
      .sfd_byte_time(in_byte_time),
      .ts_valid     (ts_valid),
      .ts           (ts)
  );

  // Strip the FCS and check it
  ul_rxmac_strip u_strip (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (cfg.rx_clear),
      .max_frame    (cfg.max_frame),
      .in_valid     (asm_valid),
      .in_data      (asm_data),
      .in_nbytes    (asm_nbytes),
      .in_first     (asm_first),
      .in_last      (asm_last),
      .in_code_error(asm_code_error),
      .in_truncated (asm_truncated),
      .ts_valid     (ts_valid),
      .ts           (ts),
      .rx_stream    (rx_stream)
  );

endmodule
