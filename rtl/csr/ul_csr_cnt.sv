// Counter window

module ul_csr_cnt
  import ul_pkg::*;
  import ul_csr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          acc_start,
    input  logic                          acc_write,
    input  logic         [CSR_ADDR_W-1:0] acc_addr,
    output logic                          acc_hit,
    output logic                          acc_done,
    output logic         [CSR_DATA_W-1:0] acc_rdata,
    output logic                          acc_error,
           ul_cfg_if.csr                  cfg
);

  localparam int unsigned CNT_ADDR_W = CNT_INDEX_W;
  localparam int unsigned COUNTERS = 1 << CNT_ADDR_W;
  localparam logic [CNT_ADDR_W-1:0] RX_END = CNT_ADDR_W'(CNT_RX_ROWS);
  localparam logic [CNT_ADDR_W-1:0] TX_FIRST = CNT_ADDR_W'(CNT_TX_FIRST);
  localparam logic [CNT_ADDR_W-1:0] TX_END = CNT_ADDR_W'(CNT_TX_FIRST + CNT_TX_ROWS);
  localparam logic [CSR_ADDR_W:0] WINDOW_END = (CSR_ADDR_W + 1)'(REG_COUNTERS) + (CSR_ADDR_W + 1)'(8 * COUNTERS);

  // A read that gets no answer ends with SLVERR instead of stalling the bus
  localparam int unsigned TIMEOUT_CYCLES = 64;
  localparam int unsigned TIMEOUT_W = $clog2(TIMEOUT_CYCLES + 1);

  typedef enum logic [1:0] {
    CNT_IDLE,
    CNT_SWEEP,
    CNT_WAIT
  } count_state_e;

  count_state_e                  state;
  logic                          hit;
  logic                          high_word;
  logic         [CNT_ADDR_W-1:0] index;
  logic                          latch_valid;
  logic         [CNT_ADDR_W-1:0] latch_index;
  logic         [          31:0] latch_high;
  logic         [ TIMEOUT_W-1:0] timer;
  logic                          use_latch;
  logic                          in_rx;
  logic                          in_tx;
  logic                          from_tx;
  logic                          answer_valid;
  logic         [          63:0] answer_data;
  // Only the counter index bits of the offset are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [CSR_ADDR_W-1:0] window_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hit           = (acc_addr >= REG_COUNTERS) && ({1'b0, acc_addr} < WINDOW_END);
  assign acc_hit       = hit;
  assign high_word     = acc_addr[2];
  assign window_offset = acc_addr - REG_COUNTERS;
  assign index         = window_offset[3+:CNT_ADDR_W];
  assign use_latch     = high_word && latch_valid && (latch_index == index);
  assign in_rx         = index < RX_END;
  assign in_tx         = (index >= TX_FIRST) && (index < TX_END);

  // Each memory answers for its own rows, other indexes read as zero
  assign answer_valid  = from_tx ? cfg.cnt_tx_rd_valid : cfg.cnt_rd_valid;
  assign answer_data   = from_tx ? cfg.cnt_tx_rd_data : cfg.cnt_rd_data;

  // Wait for the sweep, request the counter and wait for its data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= CNT_IDLE;
      timer            <= '0;
      latch_valid      <= 1'b0;
      latch_index      <= '0;
      latch_high       <= '0;
      cfg.cnt_rd_en    <= 1'b0;
      cfg.cnt_tx_rd_en <= 1'b0;
      cfg.cnt_rd_addr  <= '0;
      from_tx          <= 1'b0;
      acc_done         <= 1'b0;
      acc_rdata        <= '0;
      acc_error        <= 1'b0;
    end else begin
      cfg.cnt_rd_en    <= 1'b0;
      cfg.cnt_tx_rd_en <= 1'b0;
      acc_done         <= 1'b0;
      acc_rdata        <= '0;
      acc_error        <= 1'b0;
      unique case (state)
        CNT_IDLE: begin
          if (acc_start && hit) begin
            if (acc_write) begin
              acc_done <= 1'b1;
            end else if (use_latch) begin
              acc_done    <= 1'b1;
              acc_rdata   <= latch_high;
              latch_valid <= 1'b0;
            end else begin
              cfg.cnt_rd_addr <= index;
              state           <= CNT_SWEEP;
            end
          end
        end

        CNT_SWEEP: begin
          if (!cfg.sweep_busy) begin
            if (in_rx || in_tx) begin
              cfg.cnt_rd_en    <= in_rx;
              cfg.cnt_tx_rd_en <= in_tx;
              from_tx          <= in_tx;
              timer            <= TIMEOUT_W'(TIMEOUT_CYCLES);
              state            <= CNT_WAIT;
            end else begin
              acc_done    <= 1'b1;
              latch_valid <= !high_word;
              latch_index <= index;
              latch_high  <= '0;
              state       <= CNT_IDLE;
            end
          end
        end

        CNT_WAIT: begin
          if (answer_valid) begin
            acc_done  <= 1'b1;
            acc_rdata <= high_word ? answer_data[63:32] : answer_data[31:0];
            if (!high_word) begin
              latch_valid <= 1'b1;
              latch_index <= index;
              latch_high  <= answer_data[63:32];
            end else begin
              latch_valid <= 1'b0;
            end
            state <= CNT_IDLE;
          end else if (timer == '0) begin
            acc_done  <= 1'b1;
            acc_error <= 1'b1;
            state     <= CNT_IDLE;
          end else begin
            timer <= timer - 1'b1;
          end
        end

        default: state <= CNT_IDLE;
      endcase
    end
  end

endmodule
