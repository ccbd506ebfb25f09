// Time now and time ahead

interface ul_time_if;
  import ul_pkg::*;

  // Time now, used by timestamps and software reads
  ptp_time_t              now_ptp;
  flat_time_t             now_flat;
  logic [INCR_W-1:0]      now_incr;

  // Time ahead, AHEAD_CYCLES in front of time now
  ptp_time_t              ahead_ptp;
  flat_time_t             ahead_flat;
  logic [INCR_W-1:0]      ahead_incr;

  // Pulses in the cycle a step or a rate change reaches each copy
  logic                   ahead_changed;
  logic                   now_changed;

  modport phc (
    output now_ptp,
    output now_flat,
    output now_incr,
    output ahead_ptp,
    output ahead_flat,
    output ahead_incr,
    output ahead_changed,
    output now_changed
  );

  modport user (
    input now_ptp,
    input now_flat,
    input now_incr,
    input ahead_ptp,
    input ahead_flat,
    input ahead_incr,
    input ahead_changed,
    input now_changed
  );
endinterface
