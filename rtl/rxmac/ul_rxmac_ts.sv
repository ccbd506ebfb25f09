// Receive SFD timestamp

module ul_rxmac_ts
  import ul_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   sfd_valid,
    input  logic                   sfd_lane7,
    input  ptp_time_t              sfd_time,
    input  logic      [INCR_W-1:0] sfd_byte_time,
    output logic                   ts_valid,
    output ptp_time_t              ts
);

  localparam int unsigned OFFSET_W = INCR_W + 3;
  localparam logic [NS_W-1:0] NS_PER_SEC = NS_W'(1_000_000_000);
  localparam logic [NS_W:0] NS_WRAP_MINUS_ONE = (NS_W + 1)'(999_999_999);

  // Stage 1: lane offset
  logic                     offset_valid;
  ptp_time_t                offset_time;
  logic      [OFFSET_W-1:0] offset;
  logic      [OFFSET_W-1:0] byte_time_wide;

  assign byte_time_wide = OFFSET_W'(sfd_byte_time);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_valid <= 1'b0;
    end else begin
      offset_valid <= sfd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sfd_valid) begin
      offset_time <= sfd_time;
      if (sfd_lane7) begin
        offset <= (byte_time_wide << 3) - byte_time_wide;
      end else begin
        offset <= (byte_time_wide << 1) + byte_time_wide;
      end
    end
  end

  // Stage 2: fraction sum, nanosecond sum without the carry
  logic              sum_valid;
  logic [ SEC_W-1:0] sum_sec;
  logic [FRAC_W-1:0] sum_frac;
  logic              sum_carry;
  logic [    NS_W:0] sum_ns;
  logic              sum_wrap;
  logic              sum_wrap_carry;
  logic [  FRAC_W:0] frac_total;
  logic [    NS_W:0] ns_total;

  assign frac_total = {1'b0, offset_time.frac} + {1'b0, offset[FRAC_W-1:0]};
  assign ns_total   = (NS_W + 1)'(offset_time.ns) + (NS_W + 1)'(offset[OFFSET_W-1:FRAC_W]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= offset_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (offset_valid) begin
      sum_sec <= offset_time.sec;
      sum_frac <= frac_total[FRAC_W-1:0];
      sum_carry <= frac_total[FRAC_W];
      sum_ns <= ns_total;
      sum_wrap <= ns_total > NS_WRAP_MINUS_ONE;
      sum_wrap_carry <= ns_total >= NS_WRAP_MINUS_ONE;
    end
  end

  // Stage 3: carry into nanoseconds and seconds
  logic          wrap;
  logic [NS_W:0] ns_carried;

  assign wrap = sum_carry ? sum_wrap_carry : sum_wrap;
  assign ns_carried = sum_ns + (NS_W + 1)'(sum_carry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ts_valid <= 1'b0;
    end else begin
      ts_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      ts.frac <= sum_frac;
      if (wrap) begin
        ts.ns  <= NS_W'(ns_carried - (NS_W + 1)'(NS_PER_SEC));
        ts.sec <= sum_sec + SEC_W'(1);
      end else begin
        ts.ns  <= NS_W'(ns_carried);
        ts.sec <= sum_sec;
      end
    end
  end

endmodule
