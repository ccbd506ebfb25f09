// Reference clock in plain integer arithmetic

package phc_model_pkg;

  localparam longint NS_PER_SEC = 64'd1_000_000_000;
  localparam longint NOMINAL = (64'd2 << 32) + 64'h8F5C_28F6;

  typedef enum int {
    KIND_RATE,
    KIND_INCR,
    KIND_STEP,
    KIND_SLEW,
    KIND_SET
  } kind_e;

  typedef struct {
    kind_e       kind;
    longint      value;
    longint      cycles;
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } command_t;

  // Floor division for a positive divisor
  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && (a < 0)) begin
      q = q - 1;
    end
    return q;
  endfunction

  // Nominal increment plus nominal * ppb / 10^9, rounded half up, ppb clamped to 1000 ppm
  function automatic longint rate_increment(longint ppb);
    longint clamped;
    clamped = (ppb > 1_000_000) ? 1_000_000 : (ppb < -1_000_000) ? -1_000_000 : ppb;
    return NOMINAL + floor_div(2 * NOMINAL * clamped + NS_PER_SEC, 2 * NS_PER_SEC);
  endfunction

  class phc_model;
    // Time in units of 2^-32 ns
    logic     [127:0] total;
    longint           increment;
    longint           latency;
    bit               pending;
    longint           effect_cycle;
    command_t         command;
    bit               slewing;
    longint           slew_magnitude;
    longint           slew_cycles;
    longint           slew_index;
    bit               slew_negative;
    // Kind of the command that landed in the last advance, for the pin checks
    bit               landed;
    kind_e            landed_kind;
    longint           landed_slew_cycles;

    function new(longint latency);
      this.latency   = latency;
      this.increment = NOMINAL;
      this.pending   = 0;
      this.slewing   = 0;
    endfunction

    function void start(logic [127:0] value, longint increment);
      this.total = value;
      this.increment = increment;
    endfunction

    function void schedule(command_t command, longint write_cycle);
      this.command = command;
      this.pending = 1;
      this.effect_cycle = write_cycle + latency;
    endfunction

    // Time shown in cycle n, given the time shown in cycle n - 1
    function void advance(longint cycle);
      longint extra_ns;
      bit     slew_landing;
      extra_ns = 0;
      // Stop a replaced slew in the landing cycle
      slew_landing = pending && cycle == effect_cycle && command.kind == KIND_SLEW;
      if (slew_landing) begin
        slewing = 0;
      end
      if (slewing) begin
        extra_ns = floor_div((slew_index + 1) * slew_magnitude, slew_cycles) -
            floor_div(slew_index * slew_magnitude, slew_cycles);
        if (slew_negative) begin
          extra_ns = -extra_ns;
        end
        slew_index++;
        if (slew_index == slew_cycles) begin
          slewing = 0;
        end
      end
      total  = total + 128'(increment) + (128'(signed'(extra_ns)) << 32);
      landed = 0;
      if (pending && cycle == effect_cycle) begin
        pending = 0;
        landed = 1;
        landed_kind = command.kind;
        case (command.kind)
          KIND_STEP: total = total + (128'(signed'(command.value)) << 32);
          KIND_SET:
          total = ((128'(command.sec) * 128'(NS_PER_SEC) + 128'(command.ns)) << 32)
              + 128'(command.frac);
          KIND_RATE: increment = rate_increment(command.value);
          KIND_INCR: increment = command.value;
          KIND_SLEW: begin
            slew_magnitude = (command.value < 0) ? -command.value : command.value;
            slew_negative = (command.value < 0);
            slew_cycles = (command.cycles < slew_magnitude) ? slew_magnitude : command.cycles;
            slew_index = 0;
            slewing = (slew_magnitude != 0);
            landed_slew_cycles = slew_cycles;
          end
          default: ;
        endcase
      end
    endfunction

    // Slew still to run, for the ahead_slewing check
    function bit forward_slew();
      return slewing && !slew_negative;
    endfunction

    // Nanoseconds a forward slew still adds after this cycle, saturated at 2^16 - 1
    function longint forward_left();
      longint left;
      if (!slewing || slew_negative) begin
        return 0;
      end
      left = slew_magnitude - floor_div(slew_index * slew_magnitude, slew_cycles);
      return (left > 65535) ? 65535 : left;
    endfunction

    function logic [63:0] flat_ns();
      return total[95:32];
    endfunction

    function logic [31:0] frac();
      return total[31:0];
    endfunction

    function logic [47:0] sec();
      return 48'(total[95:32] / 128'(NS_PER_SEC));
    endfunction

    function logic [29:0] ns();
      return 30'(total[95:32] % 128'(NS_PER_SEC));
    endfunction
  endclass

  // Pin levels in cycle c, given u = now(c + 1) in units of 2^-32 ns: the level
  // of the ideal waveform just before u
  function automatic bit pps_level(logic [127:0] u, longint width_ns);
    logic [127:0] into_second;
    into_second = u % (128'(NS_PER_SEC) << 32);
    return (into_second != 0) && (into_second <= (128'(width_ns) << 32));
  endfunction

  function automatic bit periodic_level(logic [127:0] u, logic [127:0] start_ns, longint period_ns,
                                        longint width_ns);
    logic [127:0] last;
    last = u - 1;
    if (last < (start_ns << 32)) begin
      return 0;
    end
    return ((last - (start_ns << 32)) % (128'(period_ns) << 32)) < (128'(width_ns) << 32);
  endfunction

endpackage
