// Frame buffer line reader

module ul_rxdma_read
  import ul_pkg::*;
  import ul_rxdma_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    // Work in record order
    input  logic                         job_valid,
    output logic                         job_ready,
    input  job_t                         job,
    // Frame buffer reads
    output logic                         rd_valid,
    output logic      [RXBUF_LINE_W-1:0] rd_line,
    input  logic                         rd_ready,
    // Data returns at a fixed latency, and the checker compares this flag to it
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                         rd_data_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [      LINE_W-1:0] rd_data,
    output logic                         free_valid,
    output logic      [  RXBUF_LINE_W:0] free_line,
    // Lines toward write combining
    output logic                         line_valid,
    input  logic                         line_ready,
    output line_tag_t                    line_tag,
    output logic      [      LINE_W-1:0] line_data
);

  localparam int unsigned LINE_FIFO_DEPTH = 4;
  localparam int unsigned LINE_LEVEL_W = $clog2(LINE_FIFO_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(LINE_FIFO_DEPTH + RXBUF_RD_LATENCY + 1);

  typedef struct packed {
    logic                  valid;
    logic                  has_data;
    logic                  free;
    logic [RXBUF_LINE_W:0] free_end;
    line_tag_t             tag;
  } return_t;

  // Frame being read
  logic                       active;
  logic                       skip;
  logic    [   RX_RING_W-1:0] ring;
  logic    [       SEQ_W-1:0] seq;
  logic    [ LINE_ADDR_W-1:0] line_addr;
  logic    [RXBUF_LINE_W-1:0] line;
  logic    [  LINE_CNT_W-1:0] lines_left;
  logic    [ FRAME_LEN_W-1:0] bytes_left;
  logic    [  RXBUF_LINE_W:0] free_end;

  return_t                    returning     [RXBUF_RD_LATENCY];
  return_t                    issued;
  logic    [    CREDIT_W-1:0] in_flight;
  logic    [LINE_LEVEL_W-1:0] line_level;
  logic                       line_push;
  logic                       credit_ok;
  logic                       line_issue;
  logic                       skip_issue;
  logic                       last_line;
  logic                       finishing;
  // Reads are issued against credits
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Issue one line a cycle while the line FIFO has room
  assign credit_ok  = (CREDIT_W'(line_level) + in_flight) < CREDIT_W'(LINE_FIFO_DEPTH);
  assign rd_valid   = active && !skip && credit_ok;
  assign rd_line    = line;
  assign line_issue = rd_valid && rd_ready;
  assign skip_issue = active && skip;
  assign last_line  = (lines_left == LINE_CNT_W'(1));
  assign finishing  = skip_issue || (line_issue && last_line);
  assign job_ready  = !active || finishing;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active <= 1'b0;
    end else if (job_ready) begin
      active <= job_valid;
    end
  end

  // Load the job whenever the reader is free, valid or not, to keep the placement decision off
  // the load enables. Nothing reads these fields while the reader is idle.
  always_ff @(posedge clk) begin
    if (job_ready) begin
      skip       <= job.skip || (job.lines == '0);
      ring       <= job.ring;
      seq        <= job.seq;
      line_addr  <= job.line_addr;
      line       <= job.start_line;
      lines_left <= job.lines;
      bytes_left <= job.length;
      free_end   <= job.free_end;
    end else if (line_issue) begin
      line_addr  <= line_addr + 1'b1;
      line       <= line + 1'b1;
      lines_left <= lines_left - 1'b1;
      bytes_left <= bytes_left - FRAME_LEN_W'(LINE_BYTES);
    end
  end

  // Tag each line so it meets its data
  always_comb begin
    issued = '0;
    issued.valid = line_issue || skip_issue;
    issued.has_data = line_issue;
    issued.free = finishing;
    issued.free_end = free_end;
    issued.tag.ring = ring;
    issued.tag.seq = seq;
    issued.tag.line_addr = line_addr;
    issued.tag.bytes      = (bytes_left > FRAME_LEN_W'(LINE_BYTES)) ? LINE_BYTE_W'(LINE_BYTES) :
        LINE_BYTE_W'(bytes_left);
    issued.tag.last = last_line;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int stage = 0; stage < RXBUF_RD_LATENCY; stage++) begin
        returning[stage] <= '0;
      end
      in_flight <= '0;
    end else begin
      returning[0] <= issued;
      for (int stage = 1; stage < RXBUF_RD_LATENCY; stage++) begin
        returning[stage] <= returning[stage-1];
      end
      in_flight <= in_flight + CREDIT_W'(line_issue) - CREDIT_W'(line_push);
    end
  end

  // Free a frame's lines only after its last line has come back, because a write that
  // wins the port may overwrite a freed line in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      free_valid <= 1'b0;
      free_line  <= '0;
    end else begin
      free_valid <= returning[RXBUF_RD_LATENCY-1].valid && returning[RXBUF_RD_LATENCY-1].free;
      if (returning[RXBUF_RD_LATENCY-1].valid && returning[RXBUF_RD_LATENCY-1].free) begin
        free_line <= returning[RXBUF_RD_LATENCY-1].free_end;
      end
    end
  end

  assign line_push = returning[RXBUF_RD_LATENCY-1].valid && returning[RXBUF_RD_LATENCY-1].has_data;

  ul_fifo #(
      .WIDTH($bits(line_tag_t) + LINE_W),
      .DEPTH(LINE_FIFO_DEPTH)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (line_push),
      .in_ready (fifo_in_ready),
      .in_data  ({returning[RXBUF_RD_LATENCY-1].tag, rd_data}),
      .out_valid(line_valid),
      .out_ready(line_ready),
      .out_data ({line_tag, line_data}),
      .level    (line_level)
  );

endmodule
