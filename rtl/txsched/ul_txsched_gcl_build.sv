// Gate-list commit: copy and gate timing

module ul_txsched_gcl_build
  import ul_pkg::*;
  import ul_txsched_gcl_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    input  logic                                     abort,
    input  ptp_time_t                                base,
    input  logic       [ CYCLE_NS_W-1:0]             cycle_ns,
    input  logic       [      LEN_W-1:0]             len,
    output logic       [GCL_INDEX_W-1:0]             rd_index,
    input  logic       [NUM_CLASSES-1:0]             rd_gates,
    input  logic       [ INTERVAL_W-1:0]             rd_interval,
    output logic                                     wr_en,
    output logic       [GCL_INDEX_W-1:0]             wr_addr,
    output gcl_entry_t                               wr_data,
    output logic                                     busy,
    output logic                                     done,
    output logic       [  FLAT_NS_W-1:0]             base_flat,
    output logic       [      LEN_W-1:0]             exec_len,
    output logic                                     refused,
    output logic       [NUM_CLASSES-1:0][OPEN_W-1:0] first_close,
    output logic       [NUM_CLASSES-1:0][OPEN_W-1:0] window_max
);

  localparam logic [CYCLE_NS_W-1:0] NS_PER_SEC = CYCLE_NS_W'(1_000_000_000);

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_SUM,
    BUILD_FILL,
    BUILD_DRAIN,
    BUILD_BASE,
    BUILD_DONE
  } build_state_e;

  build_state_e                                 state;
  logic         [ CYCLE_NS_W-1:0]               cycle;
  logic         [      LEN_W-1:0]               count;
  logic         [       NS_W-1:0]               base_ns;

  // Read side
  logic         [GCL_INDEX_W-1:0]               issue_index;
  logic                                         issuing;
  logic                                         data_valid;
  logic         [GCL_INDEX_W-1:0]               data_index;
  logic                                         data_last;

  // Forward sums
  logic         [      SUM_W-1:0]               start_sum;
  logic         [      SUM_W-1:0]               executed_end;
  logic                                         executed;

  // Time left in the cycle from the start of each entry, and the length checks
  logic         [        SUM_W:0]               left;
  logic                                         left_short;
  logic                                         interval_short;

  // Backward pass
  logic         [      SUM_W-1:0]               next_start;
  logic         [      SUM_W-1:0]               entry_start;
  logic         [   OFFSET_W-1:0]               end_offset;
  logic                                         fill_executed;
  logic                                         fill_last;
  logic         [NUM_CLASSES-1:0]               close_seen;
  logic         [NUM_CLASSES-1:0][OFFSET_W-1:0] next_close;
  logic         [NUM_CLASSES-1:0][  OPEN_W-1:0] open_after;
  logic         [NUM_CLASSES-1:0]               window_valid;
  logic         [NUM_CLASSES-1:0][  OPEN_W-1:0] window_value;
  logic         [NUM_CLASSES-1:0][  OPEN_W-1:0] window_best;

  // Seconds times 10^9, one shifted add per cycle
  logic         [  FLAT_NS_W-1:0]               product;
  logic         [  FLAT_NS_W-1:0]               multiplicand;
  logic         [ CYCLE_NS_W-1:0]               multiplier;

  assign busy     = (state != BUILD_IDLE);
  assign rd_index = issue_index;
  assign issuing  = ((state == BUILD_SUM) || (state == BUILD_FILL)) && (count != '0);

  // Step the commit, a new start replaces the one in progress
  always_ff @(posedge clk) begin
    if (!rst_n || (abort && !start)) begin
      state       <= BUILD_IDLE;
      issue_index <= '0;
      count       <= '0;
      data_valid  <= 1'b0;
      data_index  <= '0;
      data_last   <= 1'b0;
      done        <= 1'b0;
    end else begin
      done       <= 1'b0;
      data_valid <= issuing;
      data_index <= issue_index;
      data_last  <= issuing && (count == LEN_W'(1));
      if (issuing) begin
        count <= count - 1'b1;
        if (state == BUILD_SUM) begin
          issue_index <= issue_index + 1'b1;
        end else begin
          issue_index <= issue_index - 1'b1;
        end
      end
      unique case (state)
        BUILD_IDLE: ;
        BUILD_SUM: begin
          if (data_valid && data_last) begin
            state       <= BUILD_FILL;
            count       <= len;
            issue_index <= GCL_INDEX_W'(len - 1'b1);
          end
        end
        BUILD_FILL: begin
          if (data_valid && data_last) begin
            state <= BUILD_DRAIN;
          end
        end
        BUILD_DRAIN: begin
          if (multiplier == '0) begin
            state <= BUILD_BASE;
          end
        end
        BUILD_BASE: state <= BUILD_DONE;
        BUILD_DONE: begin
          done  <= 1'b1;
          state <= BUILD_IDLE;
        end
        default:    state <= BUILD_IDLE;
      endcase
      if (start) begin
        state       <= BUILD_SUM;
        count       <= len;
        issue_index <= '0;
        data_valid  <= 1'b0;
        done        <= 1'b0;
      end
    end
  end

  // Latch the admin values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle   <= '0;
      base_ns <= '0;
    end else if (start) begin
      cycle   <= cycle_ns;
      base_ns <= base.ns;
    end
  end

  // Multiply the base seconds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product      <= '0;
      multiplicand <= '0;
      multiplier   <= '0;
    end else if (start) begin
      product      <= '0;
      multiplicand <= FLAT_NS_W'(base.sec[TIME_SEC_LIMIT_W-1:0]);
      multiplier   <= NS_PER_SEC;
    end else if (multiplier != '0) begin
      if (multiplier[0]) begin
        product <= product + multiplicand;
      end
      multiplicand <= multiplicand << 1;
      multiplier   <= multiplier >> 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_flat <= '0;
    end else if (state == BUILD_BASE) begin
      base_flat <= product + FLAT_NS_W'(base_ns);
    end
  end

  // Sum the intervals forward and find the executed entries
  assign executed = (start_sum < SUM_W'(cycle));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_sum    <= '0;
      executed_end <= '0;
      exec_len     <= '0;
      first_close  <= '0;
    end else if (start) begin
      start_sum    <= '0;
      executed_end <= '0;
      exec_len     <= '0;
      first_close  <= {NUM_CLASSES{OPEN_FOREVER}};
    end else if ((state == BUILD_SUM) && data_valid) begin
      start_sum <= start_sum + SUM_W'(rd_interval);
      if (executed) begin
        exec_len     <= LEN_W'(data_index) + 1'b1;
        executed_end <= start_sum + SUM_W'(rd_interval);
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (!rd_gates[c] && (first_close[c] == OPEN_FOREVER)) begin
            first_close[c] <= OPEN_W'(start_sum[OFFSET_W-1:0]);
          end
        end
      end
    end
  end

  // Check every executed entry against the shortest the engine follows. An entry lasts its
  // interval, except the last one in the list and one cut by the cycle end, which last to the end.
  assign left_short     = (left < (SUM_W + 1)'(GCL_MIN_ENTRY_NS));
  assign interval_short = (rd_interval < INTERVAL_W'(GCL_MIN_ENTRY_NS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left    <= '0;
      refused <= 1'b0;
    end else if (start) begin
      left    <= (SUM_W + 1)'(cycle_ns);
      refused <= (cycle_ns < CYCLE_NS_W'(GCL_MIN_CYCLE_NS));
    end else if ((state == BUILD_SUM) && data_valid) begin
      left <= left - (SUM_W + 1)'(rd_interval);
      if (executed && (left_short || (!data_last && interval_short))) begin
        refused <= 1'b1;
      end
    end
  end

  // Derive each entry's end and open times backward
  assign fill_executed = (LEN_W'(data_index) < exec_len);
  assign fill_last     = (LEN_W'(data_index) + 1'b1 == exec_len);
  assign entry_start   = next_start - SUM_W'(rd_interval);
  assign end_offset    = fill_last ? cycle : next_start[OFFSET_W-1:0];

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (close_seen[c]) begin
        open_after[c] = OPEN_W'(next_close[c] - end_offset);
      end else if (first_close[c] == OPEN_FOREVER) begin
        open_after[c] = OPEN_FOREVER;
      end else begin
        open_after[c] = OPEN_W'(cycle) - OPEN_W'(end_offset) + first_close[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_start   <= '0;
      close_seen   <= '0;
      next_close   <= '0;
      window_valid <= '0;
      window_value <= '0;
    end else begin
      window_valid <= '0;
      if (start) begin
        close_seen <= '0;
      end else if ((state == BUILD_SUM) && data_valid && data_last) begin
        next_start <= executed ? (start_sum + SUM_W'(rd_interval)) : executed_end;
        close_seen <= '0;
      end else if ((state == BUILD_FILL) && data_valid && fill_executed) begin
        next_start <= entry_start;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          window_value[c] <= open_after[c];
          if (!rd_gates[c]) begin
            close_seen[c]   <= 1'b1;
            next_close[c]   <= entry_start[OFFSET_W-1:0];
            window_valid[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Keep the longest window after each closing entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_best <= '0;
    end else if (start) begin
      window_best <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (window_valid[c] && (window_value[c] > window_best[c])) begin
          window_best[c] <= window_value[c];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      window_max[c] = (first_close[c] == OPEN_FOREVER) ? OPEN_FOREVER : window_best[c];
    end
  end

  // Write the pending bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en   <= 1'b0;
      wr_addr <= '0;
      wr_data <= '0;
    end else begin
      wr_en   <= (state == BUILD_FILL) && data_valid && !abort && !start;
      wr_addr <= data_index;
      wr_data <= '0;
      wr_data.gates    <= rd_gates;
      wr_data.interval <= rd_interval;
      if (fill_executed) begin
        wr_data.end_offset <= end_offset;
        wr_data.open_after <= open_after;
      end
    end
  end

  // Base times carry no fraction, and seconds beyond the limit are refused at the register
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{base.frac, base.sec[SEC_W-1:TIME_SEC_LIMIT_W]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
