// Ulundi-TSN reference model

package ul_model_pkg;
  import ul_pkg::*;

  // Flat time as one number, {ns 64, frac 32}
  typedef logic [95:0] mtime_t;
  typedef logic [INCR_W-1:0] incr_t;

  localparam longint unsigned NS_PER_SEC = 64'd1_000_000_000;

  // Tolerances in 2^-32 ns, 0.64 ns and 3.2 ns rounded down
  localparam longint LAUNCH_TOL_25G = 64'd2748779069;
  localparam longint LAUNCH_TOL_10G = 64'd13743895347;

  // ---------------------------------------------------------------------
  // Time arithmetic
  // ---------------------------------------------------------------------

  // Build a model time from whole nanoseconds and a fraction
  function automatic mtime_t mtime_of_ns(longint unsigned ns, logic [31:0] frac = '0);
    return {ns, frac};
  endfunction

  // Convert PTP time to model time
  function automatic mtime_t mtime_of_ptp(ptp_time_t t);
    logic [63:0] ns;
    ns = 64'(t.sec) * NS_PER_SEC + 64'(t.ns);
    return {ns, t.frac};
  endfunction

  // Convert model time to PTP time
  function automatic ptp_time_t ptp_of_mtime(mtime_t t);
    ptp_time_t result;
    logic [63:0] ns;
    ns = t[95:32];
    result.sec = SEC_W'(ns / NS_PER_SEC);
    result.ns = NS_W'(ns % NS_PER_SEC);
    result.frac = t[31:0];
    return result;
  endfunction

  // Signed difference a - b in 2^-32 ns, for differences below 2^63 units
  function automatic longint mtime_diff(mtime_t a, mtime_t b);
    mtime_t d;
    d = a - b;
    return longint'(d[63:0]);
  endfunction

  // Add a signed number of 2^-32 ns units
  function automatic mtime_t mtime_add(mtime_t t, longint amount);
    mtime_t delta;
    delta = {{32{amount[63]}}, amount};
    return t + delta;
  endfunction

  // Difference in nanoseconds as a real, for reports
  function automatic real units_to_ns(longint amount);
    return real'(amount) / 4294967296.0;
  endfunction

  // Floor of a signed division by a positive divisor
  function automatic longint floor_div(longint numerator, longint divisor);
    longint q;
    q = numerator / divisor;
    if (numerator % divisor != 0 && numerator < 0) q -= 1;
    return q;
  endfunction

  // Increment for a rate offset in ppb: nominal + round-half-up(nominal x ppb / 10^9)
  function automatic incr_t incr_of_ppb(longint ppb);
    longint nominal;
    nominal = longint'(INCR_NOMINAL);
    return INCR_W'(nominal + floor_div(
        2 * nominal * ppb + longint'(NS_PER_SEC), 2 * longint'(NS_PER_SEC)
    ));
  endfunction

  // Byte time for an increment, incr / 8 at 25 Gb/s and incr x 5 / 16 at 10 Gb/s
  function automatic logic [63:0] byte_time(incr_t incr, bit rate10);
    logic [63:0] wide;
    wide = 64'(incr);
    return rate10 ? ((wide * 5) >> 4) : (wide >> 3);
  endfunction

  // Format a time for messages
  function automatic string mtime_str(mtime_t t);
    ptp_time_t p;
    p = ptp_of_mtime(t);
    return $sformatf("%0d.%09d+%08hh", p.sec, p.ns, p.frac);
  endfunction

  // ---------------------------------------------------------------------
  // Clock: time now per cycle
  // ---------------------------------------------------------------------
  // Cycle 0 is the first cycle in which rst_n is high. Time now is zero in
  // cycles 0, 1 and 2 and grows by the increment from cycle 3 on. An
  // adjustment whose last address or data handshake is in cycle w reaches
  // time ahead in cycle w + ADJUST_DELAY and time now AHEAD_CYCLES later.
  localparam int unsigned ADJUST_DELAY = 10;
  localparam longint CLOCK_START_CYCLE = 2;

  class ul_clock_model;
    typedef struct {
      longint start;
      longint stop;
      longint amount;
      longint cycles;
    } slew_t;

    typedef struct {
      longint start;
      mtime_t base;
      longint step;
      incr_t  rate;
    } segment_t;

    segment_t segments[$];
    slew_t slews[$];
    int unsigned ahead_cycles;

    function new(int unsigned ahead = AHEAD_CYCLES);
      ahead_cycles = ahead;
      reset();
    endfunction

    // Restart at a hard reset
    function void reset();
      segment_t first;
      segments.delete();
      slews.delete();
      first.start = CLOCK_START_CYCLE;
      first.base  = '0;
      first.step  = longint'(INCR_NOMINAL);
      first.rate  = INCR_NOMINAL;
      segments.push_back(first);
    endfunction

    function int find(longint cycle);
      for (int i = segments.size() - 1; i > 0; i--) begin
        if (segments[i].start <= cycle) return i;
      end
      return 0;
    endfunction

    // Time now in a cycle
    function mtime_t now(longint cycle);
      int i;
      if (cycle < CLOCK_START_CYCLE) return '0;
      i = find(cycle);
      return mtime_add(
          mtime_add(
              segments[i].base, (cycle - segments[i].start) * segments[i].step
          ),
          slewed(
              cycle) <<< 32
      );
    endfunction

    // Nanoseconds that slews have added up to a cycle. A slew of M ns over N
    // cycles adds one nanosecond in its k-th cycle when floor(kM/N) grows. The
    // k-th cycle of a slew that reaches time now in cycle s is cycle s + k, and
    // a slew that replaces it takes over in its own cycle s.
    function longint slewed(longint cycle);
      longint total;
      total = 0;
      foreach (slews[i]) begin
        longint k;
        longint magnitude;
        if (cycle <= slews[i].start) continue;
        k = cycle - slews[i].start;
        if (cycle >= slews[i].stop) k = slews[i].stop - 1 - slews[i].start;
        if (k > slews[i].cycles) k = slews[i].cycles;
        magnitude = (slews[i].amount < 0) ? -slews[i].amount : slews[i].amount;
        magnitude = (k * magnitude) / slews[i].cycles;
        total += (slews[i].amount < 0) ? -magnitude : magnitude;
      end
      return total;
    endfunction

    // Increment of a cycle, the one byte times are taken from. Cycle c spans time now from
    // now(c) to now(c + 1), so a new rate is already the increment of the cycle before its
    // segment starts, as on now_incr.
    function incr_t incr_at(longint cycle);
      return segments[find(cycle+1)].rate;
    endfunction

    // Cycle in which an adjustment written in cycle w reaches time now
    function longint apply_cycle(longint write_cycle);
      return write_cycle + ADJUST_DELAY + longint'(ahead_cycles);
    endfunction

    function void cut(longint cycle);
      while (segments.size() > 1 && segments[$].start >= cycle) void'(segments.pop_back());
    endfunction

    // New increment (INCR_NS write or ADJ_PPB)
    function void write_incr(longint write_cycle, incr_t incr);
      segment_t s;
      longint   at;
      at = apply_cycle(write_cycle);
      // Segment bases leave out the slewed nanoseconds, which now() adds on top
      s.base = mtime_add(now(at - 1), longint'(incr) - (slewed(at - 1) <<< 32));
      cut(at);
      s.start = at;
      s.step  = longint'(incr);
      s.rate  = incr;
      segments.push_back(s);
    endfunction

    // Signed step in nanoseconds
    function void write_step(longint write_cycle, longint ns);
      segment_t s;
      longint   at;
      at = apply_cycle(write_cycle);
      s = segments[find(at)];
      s.base = mtime_add(now(at), (ns - slewed(at)) <<< 32);
      cut(at);
      s.start = at;
      segments.push_back(s);
    endfunction

    // Signed slew of SLEW_NS over max(SLEW_CYCLES, abs(SLEW_NS)) cycles, replacing a running one
    function void write_slew(longint write_cycle, longint ns, longint cycles);
      slew_t  s;
      longint magnitude;
      s.start   = apply_cycle(write_cycle);
      magnitude = (ns < 0) ? -ns : ns;
      s.cycles  = (cycles > magnitude) ? cycles : magnitude;
      if (s.cycles == 0) s.cycles = 1;
      s.amount = ns;
      s.stop   = 64'h7FFF_FFFF_FFFF_FFFF;
      foreach (slews[i]) if (slews[i].stop > s.start) slews[i].stop = s.start;
      slews.push_back(s);
    endfunction

    // Set to a PTP time, which is time now in the apply cycle
    function void write_set(longint write_cycle, ptp_time_t value);
      segment_t s;
      longint   at;
      at = apply_cycle(write_cycle);
      s  = segments[find(at)];
      cut(at);
      s.start = at;
      s.base  = mtime_add(mtime_of_ptp(value), -(slewed(at) <<< 32));
      segments.push_back(s);
    endfunction

    // SFD time of the word at the pins in a cycle, SFD in a lane
    function mtime_t sfd_time(longint cycle, int lane, bit rate10);
      return now(cycle) + 96'(lane) * 96'(byte_time(incr_at(cycle), rate10));
    endfunction

    // Cycle whose time now is nearest below a time, for searches
    function longint cycle_before(mtime_t t);
      int i;
      longint c;
      i = segments.size() - 1;
      while (i > 0 && segments[i].base > t) i--;
      if (segments[i].step <= 0) return segments[i].start;
      c = segments[i].start + mtime_diff(t, segments[i].base) / segments[i].step;
      while (c > CLOCK_START_CYCLE && now(c) > t) c--;
      while (now(c + 1) <= t) c++;
      return c;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Launch placement
  // ---------------------------------------------------------------------
  // Valid words at 10 Gb/s are the cycles c with (c - phase0) mod 5 in {0, 2},
  // where phase0 is any cycle in phase 0.
  function automatic bit word_valid(longint cycle, bit rate10, longint phase0);
    longint phase;
    if (!rate10) return 1'b1;
    phase = (cycle - phase0) % 5;
    if (phase < 0) phase += 5;
    return (phase == 0) || (phase == 2);
  endfunction

  // Position next to a launch position, the later one for step 1 and the earlier one for -1
  function automatic void neighbour_position(longint cycle, int lane, int step, bit rate10,
                                             longint phase0, output longint next_cycle,
                                             output int next_lane);
    next_cycle = cycle;
    next_lane  = (lane == 3) ? 7 : 3;
    if (step > 0 && lane == 7) begin
      next_cycle = cycle + 1;
      while (!word_valid(next_cycle, rate10, phase0)) next_cycle++;
    end
    if (step < 0 && lane == 3) begin
      next_cycle = cycle - 1;
      while (!word_valid(next_cycle, rate10, phase0)) next_cycle--;
    end
  endfunction

  // SFD time of a launch position
  function automatic mtime_t position_sfd(ul_clock_model clock, longint cycle, int lane,
                                          bit rate10);
    return clock.now(cycle) + 96'(lane) * 96'(byte_time(clock.incr_at(cycle), rate10));
  endfunction

  // Position whose SFD a launch time rounds to: the SFD word cycle and SFD lane
  // (3 for a lane-4 start, 7 for a lane-0 start). The positions are T + 3b and
  // T + 7b of every valid word with time T and byte time b, and each owns the
  // half-open interval between the midpoints ceil((s1 + s2) / 2) to its
  // neighbours. At 25 Gb/s the boundary inside a word is T + 5b.
  function automatic void launch_position(ul_clock_model clock, mtime_t launch, bit rate10,
                                          longint phase0, output longint cycle, output int lane);
    longint base;
    longint pos_cycle[$];
    int pos_lane[$];
    mtime_t pos_time[$];
    base  = clock.cycle_before(launch);
    cycle = base;
    lane  = 3;
    for (longint c = base - 12; c <= base + 12; c++) begin
      if (word_valid(c, rate10, phase0)) begin
        pos_cycle.push_back(c);
        pos_lane.push_back(3);
        pos_time.push_back(position_sfd(clock, c, 3, rate10));
        pos_cycle.push_back(c);
        pos_lane.push_back(7);
        pos_time.push_back(position_sfd(clock, c, 7, rate10));
      end
    end
    for (int i = 1; i < pos_time.size() - 1; i++) begin
      mtime_t low;
      mtime_t high;
      low  = (pos_time[i-1] + pos_time[i] + 1) >> 1;
      high = (pos_time[i] + pos_time[i+1] + 1) >> 1;
      // Keep the last match. A backward step shorter than the search repeats the launch time
      // within it, and the scheduler judges the frame against the time after the step.
      if (launch >= low && launch < high) begin
        cycle = pos_cycle[i];
        lane  = pos_lane[i];
      end
    end
  endfunction

  // Wire time of the /S/ of a position: lane 0 of the SFD word for a lane-0 start, lane 4 of the
  // valid word before it for a lane-4 start
  function automatic mtime_t position_start(ul_clock_model clock, longint cycle, int lane,
                                            bit rate10, longint phase0);
    longint start_cycle;
    if (lane == 7) return clock.now(cycle);
    start_cycle = cycle - 1;
    while (!word_valid(start_cycle, rate10, phase0)) start_cycle--;
    return clock.now(start_cycle) + 96'(4) * 96'(byte_time(clock.incr_at(start_cycle), rate10));
  endfunction

  // Time ahead T of the decision that releases a frame at a position: the time now of the word
  // that carries its SFD, for a lane-0 and a lane-4 start alike
  function automatic mtime_t position_ahead(ul_clock_model clock, longint cycle, int lane);
    return clock.now(cycle);
  endfunction

  // First position whose /S/ lies at or after a time, as its SFD word cycle and SFD lane
  function automatic void first_position_from(ul_clock_model clock, mtime_t t, bit rate10,
                                              longint phase0, output longint cycle,
                                              output int lane);
    cycle = clock.cycle_before(t) - 4;
    while (!word_valid(cycle, rate10, phase0)) cycle--;
    lane = 3;
    while (position_start(
        clock, cycle, lane, rate10, phase0
    ) < t) begin
      neighbour_position(cycle, lane, 1, rate10, phase0, cycle, lane);
    end
  endfunction

  // Launch times a position owns, [low, high), in the same way as launch_position
  function automatic void position_bounds(ul_clock_model clock, longint cycle, int lane, bit rate10,
                                          longint phase0, output mtime_t low, output mtime_t high);
    longint other_cycle;
    int other_lane;
    mtime_t sfd;
    sfd = position_sfd(clock, cycle, lane, rate10);
    neighbour_position(cycle, lane, -1, rate10, phase0, other_cycle, other_lane);
    low = (position_sfd(clock, other_cycle, other_lane, rate10) + sfd + 1) >> 1;
    neighbour_position(cycle, lane, 1, rate10, phase0, other_cycle, other_lane);
    high = (sfd + position_sfd(clock, other_cycle, other_lane, rate10) + 1) >> 1;
  endfunction

  // ---------------------------------------------------------------------
  // Gate lists
  // ---------------------------------------------------------------------
  class ul_gcl_list;
    mtime_t base;
    mtime_t change;
    longint unsigned cycle_ns;
    int unsigned length;
    logic [7:0] gates[GCL_ENTRIES];
    longint unsigned interval_ns[GCL_ENTRIES];
  endclass

  // Lists in force over time. A list past its intervals keeps the last
  // entry's gates until the cycle ends. Cycle-time extension is not modelled.
  class ul_gcl_model;
    ul_gcl_list lists[$];
    logic [7:0] idle_gates;

    function new();
      idle_gates = 8'h00;
    endfunction

    // Operational list from a commit, change at the first cycle boundary at or after base
    function void commit(ul_gcl_list admin, mtime_t commit_time);
      ul_gcl_list l;
      l = new();
      l.base = admin.base;
      l.cycle_ns = admin.cycle_ns;
      l.length = admin.length;
      l.gates = admin.gates;
      l.interval_ns = admin.interval_ns;
      l.change = admin.base;
      if (l.change < commit_time) begin
        mtime_t period;
        longint unsigned cycles;
        period   = {l.cycle_ns, 32'h0};
        cycles   = (commit_time - l.base + period - 1) / period;
        l.change = l.base + 96'(cycles) * period;
      end
      while (lists.size() > 0 && lists[$].change >= l.change) void'(lists.pop_back());
      lists.push_back(l);
    endfunction

    function int list_at(mtime_t t);
      for (int i = lists.size() - 1; i >= 0; i--) begin
        if (lists[i].change <= t) return i;
      end
      return -1;
    endfunction

    // Gates in force at a time, and the time the entry in force ends
    function logic [7:0] gates_at(mtime_t t, output mtime_t entry_end);
      int i;
      ul_gcl_list l;
      mtime_t period;
      mtime_t cycle_start;
      mtime_t offset;
      mtime_t edge_time;
      i = list_at(t);
      if (i < 0) begin
        entry_end = (lists.size() > 0) ? lists[0].change : '1;
        return idle_gates;
      end
      l = lists[i];
      period = {l.cycle_ns, 32'h0};
      cycle_start = l.base + ((t - l.base) / period) * period;
      offset = t - cycle_start;
      edge_time = '0;
      for (int n = 0; n < int'(l.length); n++) begin
        edge_time += {l.interval_ns[n], 32'h0};
        if (offset < edge_time || n == int'(l.length) - 1) begin
          entry_end = cycle_start + ((edge_time < period && n != int'(l.length) - 1)
                                     ? edge_time : period);
          if (i + 1 < lists.size() && lists[i+1].change < entry_end) entry_end = lists[i+1].change;
          return l.gates[n];
        end
      end
      entry_end = cycle_start + period;
      return l.gates[l.length-1];
    endfunction

    // Gate of a class open at a time
    function bit open_at(int cls, mtime_t t);
      mtime_t entry_end;
      return gates_at(t, entry_end) [cls];
    endfunction

    // Time the open window of a class that holds t closes, t itself when closed
    function mtime_t close_after(int cls, mtime_t t, mtime_t horizon);
      mtime_t cursor;
      mtime_t entry_end;
      logic [7:0] gates;
      cursor = t;
      while (cursor < horizon) begin
        gates = gates_at(cursor, entry_end);
        if (!gates[cls]) return cursor;
        cursor = entry_end;
      end
      return horizon;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // SecY state
  // ---------------------------------------------------------------------
  // Facts of one received frame, as the stimulus generator made it
  class ul_rx_frame_info;
    bit mac_error;
    bit has_sectag;
    bit bad_tag;
    int sc;
    int an;
    bit c_bit;
    bit e_bit;
    logic [31:0] pn_low;
    logic [63:0] sender_pn;
    bit icv_intact;
  endclass

  class ul_secy_model;
    // Transmit SAs, slot 4s + a
    bit tx_installed[TX_SAS];
    suite_e tx_suite[TX_SAS];
    logic [63:0] tx_next_pn[TX_SAS];
    bit tx_exhausted[TX_SAS];
    bit tx_in_use[TX_SAS];
    tx_sc_t tx_sc[TX_SCS];

    // Receive SAs, index 4s + a
    bit rx_installed[RX_SAS];
    suite_e rx_suite[RX_SAS];
    logic [64:0] rx_next_pn[RX_SAS];
    bit rx_in_use[RX_SAS];
    rx_sc_t rx_sc[RX_SCS];
    validate_e validate;
    bit replay_protect;
    longint unsigned replay_window;
    int unsigned rx_count[16];

    function new();
      reset();
    endfunction

    // State after a hard reset
    function void reset();
      foreach (tx_installed[i]) begin
        tx_installed[i] = 0;
        tx_suite[i] = SUITE_GCM_AES_128;
        tx_next_pn[i] = 0;
        tx_exhausted[i] = 0;
        tx_in_use[i] = 0;
      end
      foreach (tx_sc[i]) tx_sc[i] = '0;
      foreach (rx_installed[i]) begin
        rx_installed[i] = 0;
        rx_suite[i] = SUITE_GCM_AES_128;
        rx_next_pn[i] = 0;
        rx_in_use[i] = 0;
      end
      foreach (rx_sc[i]) rx_sc[i] = '0;
      validate = VALIDATE_STRICT;
      replay_protect = 1;
      replay_window = 0;
      foreach (rx_count[i]) rx_count[i] = 0;
    endfunction

    // Key install, the only place a next PN is loaded
    function void install(int slot, suite_e suite, logic [63:0] init_pn);
      if (slot < TX_SAS) begin
        tx_installed[slot] = 1;
        tx_suite[slot] = suite;
        tx_next_pn[slot] = init_pn;
        tx_exhausted[slot] = 0;
      end else begin
        rx_installed[slot-RX_SLOT_BASE] = 1;
        rx_suite[slot-RX_SLOT_BASE] = suite;
        rx_next_pn[slot-RX_SLOT_BASE] = {1'b0, init_pn};
      end
    endfunction

    static function logic [63:0] last_pn(suite_e suite);
      return suite_is_xpn(suite) ? 64'hFFFF_FFFF_FFFF_FFFF : 64'hFFFF_FFFF;
    endfunction

    // The SC is enabled and its encoding SA is installed, in use and not exhausted
    function bit tx_usable(int sc);
      int slot;
      slot = 4 * sc + int'(tx_sc[sc].encoding_an);
      return tx_sc[sc].enable && tx_in_use[slot] && !tx_exhausted[slot] && tx_installed[slot];
    endfunction

    // PN for a transmit frame of an SC released now, 0 when NO_SA
    function bit tx_allocate(int sc, output int an, output logic [63:0] pn);
      int slot;
      an   = int'(tx_sc[sc].encoding_an);
      slot = 4 * sc + an;
      pn   = '0;
      if (!tx_usable(sc)) return 0;
      pn = tx_next_pn[slot];
      if (pn == last_pn(tx_suite[slot])) tx_exhausted[slot] = 1;
      else tx_next_pn[slot] = pn + 1;
      return 1;
    endfunction

    // Next PN as SA_PN reads it, the low 64 bits, so 2^64 reads as 0
    function logic [63:0] rx_pn_readback(int sa);
      return rx_next_pn[sa][63:0];
    endfunction

    // Lowest acceptable PN of a receive SA, up to 2^64 after a valid PN 2^64 - 1
    function logic [64:0] rx_lowest(int sa);
      if (rx_next_pn[sa] <= 65'(replay_window) + 1) return 65'd1;
      return rx_next_pn[sa] - 65'(replay_window);
    endfunction

    // XPN upper half from the lowest acceptable PN, which can pass 2^64 - 1
    function logic [64:0] rx_recover(int sa, logic [31:0] pn_low);
      logic [64:0] lowest;
      lowest = rx_lowest(sa);
      if (!suite_is_xpn(rx_suite[sa])) return {33'h0, pn_low};
      if (pn_low >= lowest[31:0]) return {lowest[64:32], pn_low};
      return {lowest[64:32] + 33'd1, pn_low};
    endfunction

    // Receive SC whose SCI matches, -1 for none
    function int rx_find_sc(logic [63:0] sci);
      foreach (rx_sc[i]) if (rx_sc[i].enable && rx_sc[i].sci == sci) return i;
      return -1;
    endfunction

    // Verdict of a frame at its commit, and the state change it makes
    function rx_verdict_e rx_decide(ul_rx_frame_info f, output bit deliver);
      rx_verdict_e verdict;
      int sa;
      logic [64:0] recovered;
      logic [63:0] pn;
      bit icv_valid;
      deliver = 0;
      sa = 4 * f.sc + f.an;
      if (f.mac_error) verdict = RX_V_MAC_ERROR;
      else if (!f.has_sectag) begin
        verdict = (validate == VALIDATE_STRICT) ? RX_V_NO_TAG : RX_V_UNTAGGED;
        deliver = (validate != VALIDATE_STRICT);
      end else if (f.bad_tag) verdict = RX_V_BAD_TAG;
      else if (f.sc < 0 || !rx_sc[f.sc].enable) begin
        // Unknown SCI
        verdict = RX_V_NO_SA;
        deliver = (validate != VALIDATE_STRICT) && !f.c_bit;
      end else if (!rx_in_use[sa] || !rx_installed[sa]) begin
        verdict = (validate == VALIDATE_STRICT || f.c_bit) ? RX_V_NOT_USING_SA : RX_V_UNUSED_SA;
        deliver = (validate != VALIDATE_STRICT) && !f.c_bit;
      end else if (validate == VALIDATE_DISABLED) begin
        verdict = f.c_bit ? RX_V_NOT_VALID : RX_V_UNCHECKED;
        deliver = !f.c_bit;
      end else begin
        // Past 2^64 - 1 the frame is Late, or without replay protection the upper half wraps
        recovered = rx_recover(sa, f.pn_low);
        pn = recovered[63:0];
        icv_valid = f.icv_intact && (pn == f.sender_pn);
        if (replay_protect && (recovered < rx_lowest(sa) || recovered[64])) verdict = RX_V_LATE;
        else if (!icv_valid) begin
          if (validate == VALIDATE_STRICT || f.c_bit) verdict = RX_V_NOT_VALID;
          else begin
            verdict = RX_V_INVALID;
            deliver = 1;
          end
        end else begin
          verdict = ({1'b0, pn} < rx_lowest(sa)) ? RX_V_DELAYED : RX_V_OK;
          deliver = 1;
          if ({1'b0, pn} >= rx_next_pn[sa]) rx_next_pn[sa] = {1'b0, pn} + 65'd1;
        end
      end
      rx_count[verdict]++;
      return verdict;
    endfunction
  endclass

  `include "ul_model_gcl.svh"
  `include "ul_model_cnt.svh"
  `include "ul_model_cbs.svh"
  `include "ul_model_pins.svh"
  `include "ul_model_mm.svh"

endpackage
