// Clock checker

module ul_phc_chk
  import ul_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       any_write,
    input logic       busy,
    input logic       now_changed,
    input ptp_time_t  now_ptp,
    input flat_time_t now_flat,
    input ptp_time_t  ahead_ptp,
    input flat_time_t ahead_flat
);

  localparam logic [FLAT_NS_W-1:0] NS_PER_SEC = FLAT_NS_W'(1_000_000_000);

  // One adjustment at a time
  a_no_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) any_write |-> !busy)
  else $error("ul_phc: clock write while an adjustment is in flight");

  a_busy_until_now :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(busy) |-> $past(now_changed))
  else $error("ul_phc: busy dropped before time now changed");

  // Both formats stay in range and in lockstep
  a_now_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) now_ptp.ns < NS_W'(1_000_000_000))
  else $error("ul_phc: time now ns out of range");

  a_ahead_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_ptp.ns < NS_W'(1_000_000_000))
  else $error("ul_phc: time ahead ns out of range");

  a_now_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
    now_flat == {FLAT_NS_W'(now_ptp.sec) * NS_PER_SEC + FLAT_NS_W'(now_ptp.ns), now_ptp.frac})
  else $error("ul_phc: time now flat and PTP formats disagree");

  a_ahead_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
    ahead_flat == {FLAT_NS_W'(ahead_ptp.sec) * NS_PER_SEC + FLAT_NS_W'(ahead_ptp.ns),
        ahead_ptp.frac})
  else $error("ul_phc: time ahead flat and PTP formats disagree");

endmodule
