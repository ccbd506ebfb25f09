// ul_phc with flat ports for the equivalence check

module ul_phc_flat
  import ul_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               wr_adj,
    input  logic       [           31:0]       adj_ppb,
    input  logic                               wr_incr,
    input  logic       [     INCR_W-1:0]       incr,
    input  logic                               wr_step,
    input  logic       [           31:0]       step_ns,
    input  logic                               wr_slew,
    input  logic       [           31:0]       slew_ns,
    input  logic       [           31:0]       slew_cycles,
    input  logic                               wr_set,
    input  ptp_time_t                          set_time,
    input  logic       [            8:0]       ctrl,
    input  ptp_time_t  [            1:0]       per_start,
    input  logic       [            1:0][31:0] per_period_ns,
    input  logic       [            1:0][31:0] per_width_ns,
    input  logic       [       NS_W-1:0]       pps_width_ns,
    input  logic       [            1:0]       cap_clear_event,
    input  logic       [            1:0]       cap_clear_overrun,
    output logic                               busy,
    output ptp_time_t  [            1:0]       capture,
    output logic       [            1:0]       cap_event,
    output logic       [            1:0]       cap_overrun,
    output logic       [            1:0]       ev_capture,
    output logic                               ev_pps,
    output ptp_time_t                          now_ptp,
    output flat_time_t                         now_flat,
    output logic       [     INCR_W-1:0]       now_incr,
    output ptp_time_t                          ahead_ptp,
    output flat_time_t                         ahead_flat,
    output logic       [     INCR_W-1:0]       ahead_incr,
    output logic                               ahead_changed,
    output logic                               now_changed,
    output logic                               ahead_stepped,
    output logic                               ahead_slewing,
    output logic       [SLEW_LEFT_W-1:0]       ahead_slew_left,
    output logic                               adj_pending,
    input  logic                               adj_clear,
    input  logic       [            1:0]       capture_in,
    output logic                               pps_out,
    output logic       [            1:0]       periodic_out
);

  ul_cfg_if cfg ();
  ul_time_if time_bus ();

  // Drive the interface inputs
  assign cfg.phc_wr_adj = wr_adj;
  assign cfg.phc_adj_ppb = adj_ppb;
  assign cfg.phc_wr_incr = wr_incr;
  assign cfg.phc_incr = incr;
  assign cfg.phc_wr_step = wr_step;
  assign cfg.phc_step_ns = step_ns;
  assign cfg.phc_wr_slew = wr_slew;
  assign cfg.phc_slew_ns = slew_ns;
  assign cfg.phc_slew_cycles = slew_cycles;
  assign cfg.phc_wr_set = wr_set;
  assign cfg.phc_set_time = set_time;
  assign cfg.phc_ctrl = ctrl;
  assign cfg.phc_pps_width_ns = pps_width_ns;
  assign cfg.phc_cap_clear_event = cap_clear_event;
  assign cfg.phc_cap_clear_overrun = cap_clear_overrun;
  assign time_bus.adj_clear = adj_clear;

  for (genvar n = 0; n < 2; n++) begin : g_pin
    assign cfg.phc_per_start[n] = per_start[n];
    assign cfg.phc_per_period_ns[n] = per_period_ns[n];
    assign cfg.phc_per_width_ns[n] = per_width_ns[n];
    assign capture[n] = cfg.phc_capture[n];
    assign ev_capture[n] = cfg.ev_capture[n];
  end

  // Bring the interface outputs out
  assign busy = cfg.phc_busy;
  assign cap_event = cfg.phc_cap_event;
  assign cap_overrun = cfg.phc_cap_overrun;
  assign ev_pps = cfg.ev_pps;
  assign now_ptp = time_bus.now_ptp;
  assign now_flat = time_bus.now_flat;
  assign now_incr = time_bus.now_incr;
  assign ahead_ptp = time_bus.ahead_ptp;
  assign ahead_flat = time_bus.ahead_flat;
  assign ahead_incr = time_bus.ahead_incr;
  assign ahead_changed = time_bus.ahead_changed;
  assign now_changed = time_bus.now_changed;
  assign ahead_stepped = time_bus.ahead_stepped;
  assign ahead_slewing = time_bus.ahead_slewing;
  assign ahead_slew_left = time_bus.ahead_slew_left;
  assign adj_pending = time_bus.adj_pending;

  ul_phc u_phc (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg.phc),
      .time_bus    (time_bus.phc),
      .capture_in  (capture_in),
      .pps_out     (pps_out),
      .periodic_out(periodic_out)
  );

endmodule
