// SFD timestamps of transmitted frames, in wire order

interface ul_sfd_if;
  import ul_pkg::*;

  logic      valid;
  ptp_time_t timestamp;

  modport mac(output valid, output timestamp);

  modport sched(input valid, input timestamp);
endinterface
