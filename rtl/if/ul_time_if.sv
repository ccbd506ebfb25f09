// Time now and time ahead

interface ul_time_if;
  import ul_pkg::*;

  // Time now, used by timestamps and software reads
  ptp_time_t                    now_ptp;
  flat_time_t                   now_flat;
  logic       [     INCR_W-1:0] now_incr;

  // Time ahead, AHEAD_CYCLES in front of time now
  ptp_time_t                    ahead_ptp;
  flat_time_t                   ahead_flat;
  logic       [     INCR_W-1:0] ahead_incr;

  // Pulses in the cycle a step or a rate change reaches each copy
  logic                         ahead_changed;
  logic                         now_changed;

  // Pulse in the cycle a step or a set reaches time ahead
  logic                         ahead_stepped;

  // A forward slew is adding nanoseconds to time ahead
  logic                         ahead_slewing;

  // Nanoseconds the running forward slew will still add to time ahead
  logic       [SLEW_LEFT_W-1:0] ahead_slew_left;

  // Adjustment hold for steps, sets and slews: the clock waits with adj_pending
  // until the scheduler has stopped releasing and the last released frame has
  // ended at time ahead
  logic                         adj_pending;
  logic                         adj_clear;

  modport phc(
      output now_ptp,
      output now_flat,
      output now_incr,
      output ahead_ptp,
      output ahead_flat,
      output ahead_incr,
      output ahead_changed,
      output now_changed,
      output ahead_stepped,
      output ahead_slewing,
      output ahead_slew_left,
      output adj_pending,
      input adj_clear
  );

  modport user(
      input now_ptp,
      input now_flat,
      input now_incr,
      input ahead_ptp,
      input ahead_flat,
      input ahead_incr,
      input ahead_changed,
      input now_changed,
      input ahead_stepped,
      input ahead_slewing,
      input ahead_slew_left,
      input adj_pending
  );

  modport sched(
      input now_ptp,
      input now_flat,
      input now_incr,
      input ahead_ptp,
      input ahead_flat,
      input ahead_incr,
      input ahead_changed,
      input now_changed,
      input ahead_stepped,
      input ahead_slewing,
      input ahead_slew_left,
      input adj_pending,
      output adj_clear
  );
endinterface
