// TX completion queue

module ul_txsched_cpl
  import ul_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Decision, one record per cycle
    input  logic                        alloc_valid,
    input  logic                        alloc_sent,
    input  tx_cpl_t                     alloc_rec,
    output logic                        alloc_space,
    output logic    [$clog2(DEPTH)-1:0] alloc_index,

    // PN of a sent frame, one cycle after its release
    input logic                     pn_valid,
    input logic [$clog2(DEPTH)-1:0] pn_index,
    input logic [             63:0] pn,

    // SFD timestamps in release order
    input logic      ts_valid,
    input ptp_time_t ts,

    // Records in decision order
    output logic    out_valid,
    output tx_cpl_t out_rec,
    input  logic    out_ready,

    output logic ts_waiting
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  tx_cpl_t               records         [DEPTH];
  logic    [  DEPTH-1:0] done;
  logic    [INDEX_W-1:0] write_ptr;
  logic    [INDEX_W-1:0] read_ptr;
  logic    [LEVEL_W-1:0] level;
  logic                  push;
  logic                  pop;
  logic                  sent_out_valid;
  logic    [INDEX_W-1:0] sent_index;
  // The sent list is as deep as the queue, so it cannot refuse a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  sent_push_ready;
  logic    [LEVEL_W-1:0] sent_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_space = (level != LEVEL_W'(DEPTH)) && !clear;
  assign alloc_index = write_ptr;
  assign push        = alloc_valid && alloc_space;
  assign out_valid   = (level != '0) && done[read_ptr];
  assign out_rec     = records[read_ptr];
  assign pop         = out_valid && out_ready;
  assign ts_waiting  = sent_out_valid;

  // Sent frames waiting for their timestamp
  ul_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(DEPTH)
  ) u_sent (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (push && alloc_sent),
      .in_ready (sent_push_ready),
      .in_data  (write_ptr),
      .out_valid(sent_out_valid),
      .out_ready(ts_valid),
      .out_data (sent_index),
      .level    (sent_level)
  );

  // Pointers and level
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      level     <= '0;
      done      <= '0;
    end else begin
      if (push) begin
        write_ptr       <= write_ptr + 1'b1;
        done[write_ptr] <= !alloc_sent;
      end
      if (ts_valid && sent_out_valid) begin
        done[sent_index] <= 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // Record fields as they arrive
  always_ff @(posedge clk) begin
    if (push) begin
      records[write_ptr] <= alloc_rec;
    end
    if (pn_valid) begin
      records[pn_index].pn <= pn;
    end
    if (ts_valid && sent_out_valid) begin
      records[sent_index].ts_sec  <= 64'(ts.sec);
      records[sent_index].ts_ns   <= 32'(ts.ns);
      records[sent_index].ts_frac <= ts.frac;
    end
  end

endmodule
