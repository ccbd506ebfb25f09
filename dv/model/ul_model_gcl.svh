// Gate-list and clock-hold model

  // Span of a frame in 4-byte wire positions at +1000 ppm, in 2^-32 ns
  localparam longint SPAN_25G = 64'd5_503_055_699;
  localparam longint SPAN_BASE_25G = 64'd0;
  localparam longint SPAN_10G = 64'd13_757_639_245;
  localparam longint SPAN_BASE_10G = 64'd5_503_055_698;
  localparam longint UNITS_PER_NS = 64'd1 << 32;
  // Largest increment the clock takes, +1000 ppm
  localparam longint INCR_HIGHEST = 64'd11_006_111_394;
  // Lead of the gate-list engine over time ahead, in whole ns
  localparam longint GCL_LEAD_NS = 44;
  // TOO_LONG margin in ns at each rate: the distance from an opening to the end bound of the
  // first position whose /S/ is at or after it, and the rounding of the span down to whole ns
  localparam longint TOO_LONG_MARGIN_25G_NS = 4;
  localparam longint TOO_LONG_MARGIN_10G_NS = 9;
  // A change that is committed reaches this far past time ahead, in ns
  localparam longint GCL_REFERENCE_NS = 4_096;
  // Cycles from two cycles after a commit until the change time is known
  localparam longint GCL_KNOWN_CYCLES = 420;
  // Cycles from a commit until the pending list's longest windows are known
  localparam longint GCL_BUILD_CYCLES = 270;
  // Shortest executed entry and shortest cycle a commit accepts
  localparam longint GCL_ENTRY_MIN_NS = 8;
  localparam longint GCL_CYCLE_MIN_NS = 22;
  // List check of a commit written in cycle w: it ends in w + 274, so an admin write or a commit
  // that completes by w + 272 still cancels or replaces the change. A refused list clears
  // PENDING from w + 275, sets ERROR in w + 276 and IRQ_SYS_CAUSE[2] in w + 277.
  localparam longint GCL_CHECK_END = 274;
  localparam longint GCL_CHECK_LAST_CANCEL = 272;
  localparam longint GCL_REFUSE_PENDING = 275;
  localparam longint GCL_REFUSE_ERROR = 276;
  localparam longint GCL_REFUSE_CAUSE = 277;

  // Outcome of the list check at a commit. Every executed entry of zero length is too short,
  // and such entries are told apart from other short ones only for the tests.
  typedef enum int {
    LIST_ACCEPTED,
    LIST_SHORT_ENTRY,
    LIST_SHORT_CYCLE,
    LIST_ZERO_RUN
  } list_refusal_e;

  // Cycles from a clock step reaching time ahead until settling falls, at most
  localparam longint GCL_SETTLE_CYCLES = 384;
  // Cycles after such a step in which outcomes of Qbv classes are not defined exactly
  localparam longint GCL_SETTLE_DECISIONS = 393;
  // A window open across the cycle start at which the engine ends its catch-up after a step
  // opens at that cycle start, which lies less than 1 us after the lead time plus 256 ns
  localparam longint GCL_RESTART_REACH_NS = GCL_LEAD_NS + 256 + 1_000;
  // Reports that read every gate closed after a cancel or replace, written in cycle w, of a
  // change whose time was known: those of cycles w + 3 to w + 7
  localparam longint GCL_DISTURB_FIRST = 3;
  localparam longint GCL_DISTURB_LAST = 7;

  // ---------------------------------------------------------------------
  // Wire length and span
  // ---------------------------------------------------------------------
  // Bytes a frame takes from /S/ to the end of its gap
  function automatic int wire_bytes(int frame_len, bit macsec, bit include_sci);
    int bytes;
    bytes = frame_len + FCS_BYTES + PREAMBLE_BYTES + GAP_BYTES;
    if (macsec) bytes += SECTAG_BYTES + ICV_BYTES + (include_sci ? SCI_BYTES : 0);
    return bytes;
  endfunction

  // Span D of a wire length: ceil(W / 4) positions times SPAN, plus BASE
  function automatic longint wire_units(int bytes, bit rate10);
    longint positions;
    positions = longint'((bytes + 3) / 4);
    return rate10 ? positions * SPAN_10G + SPAN_BASE_10G : positions * SPAN_25G + SPAN_BASE_25G;
  endfunction

  // End bound E = T + S + K of a frame decided with time ahead T, K in ns
  function automatic mtime_t end_bound(mtime_t ahead, int bytes, bit rate10, longint slew_ns);
    return ahead + 96'(wire_units(bytes, rate10)) + 96'(slew_ns <<< 32);
  endfunction

  function automatic longint too_long_margin_ns(bit rate10);
    return rate10 ? TOO_LONG_MARGIN_10G_NS : TOO_LONG_MARGIN_25G_NS;
  endfunction

  // A launch time at least this far after an opening belongs to a position whose /S/ is at or
  // after it: the increment plus a byte time at 25 Gb/s, three increments plus a byte time at
  // 10 Gb/s
  function automatic longint launch_after_open(incr_t incr, bit rate10);
    return (rate10 ? 3 * longint'(incr) : longint'(incr)) + longint'(byte_time(incr, rate10));
  endfunction

  // Too long for a longest window of a given number of ns
  function automatic bit too_long_for(int bytes, bit rate10, longint unsigned longest_ns);
    return longint'(wire_units(bytes, rate10) >>> 32) + too_long_margin_ns(rate10)
           > longint'(longest_ns);
  endfunction

  // ---------------------------------------------------------------------
  // One gate control list
  // ---------------------------------------------------------------------
  class ul_gate_list;
    mtime_t base;
    longint unsigned cycle_ns;
    longint unsigned extension_ns;
    int unsigned length;
    logic [7:0] gates[GCL_ENTRIES];
    longint unsigned interval_ns[GCL_ENTRIES];

    function new();
      base = '0;
      cycle_ns = 1;
      extension_ns = 0;
      length = 1;
      foreach (gates[i]) begin
        gates[i] = '0;
        interval_ns[i] = 0;
      end
    endfunction

    function ul_gate_list copy();
      ul_gate_list l;
      l = new();
      l.base = base;
      l.cycle_ns = cycle_ns;
      l.extension_ns = extension_ns;
      l.length = length;
      l.gates = gates;
      l.interval_ns = interval_ns;
      return l;
    endfunction

    // Entry in force at an offset into a cycle. Entries run up to limit, where they are cut, and
    // the last one executed holds its gates to the end of the span (an extended cycle).
    function int entry_at(mtime_t offset, mtime_t limit, mtime_t span, output mtime_t stop);
      mtime_t reach;
      reach = '0;
      for (int n = 0; n < int'(length); n++) begin
        reach += {interval_ns[n], 32'h0};
        if (n == int'(length) - 1 || reach >= limit) begin
          stop = span;
          return n;
        end
        if (reach > offset) begin
          stop = reach;
          return n;
        end
      end
      stop = span;
      return int'(length) - 1;
    endfunction

    // Classes closed at an offset by entries of zero length that start there
    function logic [7:0] zero_closers(mtime_t offset, mtime_t limit);
      mtime_t reach;
      logic [7:0] mask;
      reach = '0;
      mask = '0;
      for (int n = 0; n < int'(length) && reach < limit && reach <= offset; n++) begin
        if (interval_ns[n] == 0 && reach == offset) mask |= ~gates[n];
        reach += {interval_ns[n], 32'h0};
      end
      return mask;
    endfunction

    // Open runs of a class within one cycle, in ns from the cycle start. A zero-length entry
    // that closes the class splits a run. starts_closed is set when a closing entry comes
    // before the first run at offset 0.
    function void open_runs(int cls, output longint unsigned starts[$],
                            output longint unsigned stops[$], output bit runs_to_end,
                            output bit opens_at_start);
      longint unsigned reach;
      bit run_open;
      starts.delete();
      stops.delete();
      reach = 0;
      run_open = 0;
      opens_at_start = 1;
      for (int n = 0; n < int'(length) && reach < cycle_ns; n++) begin
        longint unsigned from;
        longint unsigned stop;
        from = reach;
        stop = (n == int'(length) - 1 || reach + interval_ns[n] >= cycle_ns) ? cycle_ns
             : reach + interval_ns[n];
        reach = stop;
        if (!gates[n][cls]) begin
          run_open = 0;
          if (from == 0) opens_at_start = 0;
          continue;
        end
        if (stop == from) continue;
        if (run_open && stops.size() > 0 && stops[$] == from) stops[$] = stop;
        else begin
          starts.push_back(from);
          stops.push_back(stop);
        end
        run_open = 1;
      end
      runs_to_end = run_open && stops.size() > 0 && stops[$] == cycle_ns;
      if (starts.size() == 0 || starts[0] != 0) opens_at_start = 0;
    endfunction

    // Longest open window of a class in ns, the wrap into the next cycle included. A class open
    // in every executed entry has none (always_open).
    function longint unsigned window_max(int cls, output bit always_open);
      longint unsigned starts[$];
      longint unsigned stops[$];
      longint unsigned longest;
      bit runs_to_end;
      bit opens_at_start;
      open_runs(cls, starts, stops, runs_to_end, opens_at_start);
      always_open = 0;
      longest = 0;
      if (starts.size() == 1 && opens_at_start && runs_to_end) begin
        always_open = 1;
        return 0;
      end
      foreach (starts[i]) if (stops[i] - starts[i] > longest) longest = stops[i] - starts[i];
      if (starts.size() > 1 && opens_at_start && runs_to_end) begin
        if (stops[0] + cycle_ns - starts[$] > longest) longest = stops[0] + cycle_ns - starts[$];
      end
      return longest;
    endfunction

    // Why a commit of this list is refused, LIST_ACCEPTED when the engine can follow it. An
    // executed entry lasts its interval, the last one executed up to the cycle time.
    function list_refusal_e refusal();
      longint unsigned reach;
      if (cycle_ns < GCL_CYCLE_MIN_NS) return LIST_SHORT_CYCLE;
      reach = 0;
      for (int n = 0; n < int'(length) && reach < cycle_ns; n++) begin
        longint unsigned run;
        run = (reach + interval_ns[n] > cycle_ns || n == int'(length) - 1) ? cycle_ns - reach
            : interval_ns[n];
        if (run == 0) return LIST_ZERO_RUN;
        if (run < GCL_ENTRY_MIN_NS) return LIST_SHORT_ENTRY;
        reach += run;
      end
      return LIST_ACCEPTED;
    endfunction

    function string describe();
      string s;
      s = $sformatf("base %s cycle %0d ns ext %0d ns, %0d entries:", mtime_str(base), cycle_ns,
                    extension_ns, length);
      for (int n = 0; n < int'(length) && n < 8; n++) s = {s, $sformatf(" %02h/%0d", gates[n], interval_ns[n])};
      if (length > 8) s = {s, " ..."};
      return s;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Lists in force over time
  // ---------------------------------------------------------------------
  // Times are flat clock times. The engine runs on time ahead, so the gates it applies in the
  // cycle whose time ahead is t are the gates of bytes on the wire when time now is t.
  class ul_gate_schedule;
    ul_gate_list lists[$];
    mtime_t changes[$];
    // Time from which each list is in force: its change time, or earlier once a backward step
    // has taken time back past it, because a list runs at T0 + kC for every integer k
    mtime_t in_force[$];
    // Time ahead at which each change time became known, earliest and latest
    mtime_t known_early[$];
    mtime_t known_late[$];
    // Time ahead at which each commit reached the engine, and whether it waited for a locked
    // change
    mtime_t committed[$];
    bit waited[$];
    // Evaluate with the latest time a change became known
    bit use_late;
    logic [7:0] idle_gates;
    // Gates while no list runs, by the time ahead from which they apply
    mtime_t idle_times[$];
    logic [7:0] idle_values[$];
    // Gates cleared while open and still waiting for the no-list close time
    logic [7:0] idle_waiting;
    mtime_t idle_close;
    // Write cycle of every cancel or replace of a change whose time may have been known, and
    // whether it was surely known
    longint disturb_cycles[$];
    bit disturb_sure[$];
    // Time ahead from a refused commit reaching the engine to the latest refusal, in which the
    // longest window reads all ones
    mtime_t refused_from[$];
    mtime_t refused_to[$];

    function new();
      reset();
    endfunction

    function void reset();
      lists.delete();
      changes.delete();
      in_force.delete();
      known_early.delete();
      known_late.delete();
      committed.delete();
      waited.delete();
      idle_times.delete();
      idle_values.delete();
      disturb_cycles.delete();
      disturb_sure.delete();
      refused_from.delete();
      refused_to.delete();
      idle_gates = 8'h00;
      idle_waiting = 8'h00;
      idle_close = '0;
      use_late = 0;
    endfunction

    // GCL_ADMIN_GATES written while no list runs, seen by the engine with time ahead at. A set
    // bit opens its window at opening, the lead time of the cycle after the write. Clearing an
    // open gate closes it 4,096 ns after at, and moves the close of every gate still waiting
    // there.
    function void set_idle(mtime_t at, mtime_t opening, logic [7:0] value);
      mtime_t next_edge;
      logic [7:0] open;
      logic [7:0] fresh;
      open = idle_at(at, next_edge);
      while (idle_times.size() > 0 && idle_times[$] > at) begin
        void'(idle_times.pop_back());
        void'(idle_values.pop_back());
      end
      if (idle_close <= at) idle_waiting = '0;
      idle_waiting &= ~value;
      fresh = open & ~value & ~idle_waiting;
      if (fresh != 0) idle_close = {at[95:32] + 64'(GCL_REFERENCE_NS), 32'h0};
      idle_waiting |= fresh;
      idle_times.push_back(at);
      idle_values.push_back(open);
      idle_times.push_back(opening);
      idle_values.push_back(open | value);
      if (idle_waiting != 0) begin
        idle_times.push_back(idle_close);
        idle_values.push_back((open | value) & ~idle_waiting);
      end
    endfunction

    // A step or a set while no list runs, with time ahead at before it: every no-list gate open
    // then counts as open since before the step, whatever time the step lands on
    function void step_idle(mtime_t at);
      mtime_t next_edge;
      logic [7:0] open;
      if (list_at(at) >= 0) return;
      open = idle_at(at, next_edge);
      idle_gates |= open;
      foreach (idle_times[i]) if (idle_times[i] <= at) idle_values[i] |= open;
    endfunction

    // Gates while no list runs, and the time they next change
    function logic [7:0] idle_at(mtime_t t, output mtime_t next_edge);
      logic [7:0] g;
      g = idle_gates;
      next_edge = '1;
      foreach (idle_times[i]) begin
        if (idle_times[i] <= t) g = idle_values[i];
        else if (idle_times[i] < next_edge) next_edge = idle_times[i];
      end
      return g;
    endfunction

    // First boundary of a list at or after a time
    static function mtime_t first_boundary(ul_gate_list l, mtime_t at);
      mtime_t period;
      mtime_t cycles;
      if (l.base >= at) return l.base;
      period = {l.cycle_ns, 32'h0};
      cycles = (at - l.base + period - 1) / period;
      return l.base + cycles * period;
    endfunction

    // Change time of a commit whose time ahead two cycles after its write is ahead
    static function mtime_t change_time(ul_gate_list l, mtime_t ahead);
      return first_boundary(l, {ahead[95:32] + 64'(GCL_REFERENCE_NS), 32'h0});
    endfunction

    // Commit of cycle w seen with time ahead ahead (cycle w + 2); returns the change time. It
    // replaces a pending change that is not locked, and waits for one that is, taking its
    // reference time from the later of its own time ahead and the locked change time.
    function mtime_t commit(ul_gate_list admin, mtime_t ahead, longint write_cycle, output bit waits);
      mtime_t change;
      mtime_t counted_from;
      void'(cancel(ahead, write_cycle));
      waits = pending(ahead);
      counted_from = waits ? changes[$] : ahead;
      if (counted_from < ahead) counted_from = ahead;
      change = change_time(admin, counted_from);
      lists.push_back(admin.copy());
      changes.push_back(change);
      in_force.push_back(change);
      committed.push_back(ahead);
      waited.push_back(waits);
      known_early.push_back(counted_from);
      known_late.push_back(counted_from + 96'(GCL_KNOWN_CYCLES * INCR_HIGHEST));
      return change;
    endfunction

    // Commit of cycle w that the list check refuses, seen with time ahead ahead (cycle w + 2),
    // refused by the time ahead latest at the latest. It still replaces a change that is not
    // locked.
    function void refuse(mtime_t ahead, mtime_t latest, longint write_cycle);
      void'(cancel(ahead, write_cycle));
      refused_from.push_back(ahead);
      refused_to.push_back(latest);
    endfunction

    // Lock time of change k: T - X - 4,096 ns, X being the extension of the list in force
    function mtime_t lock_time(int k);
      longint unsigned extension;
      extension = (k > 0) ? lists[k-1].extension_ns : 0;
      return changes[k] - {extension + 64'(GCL_REFERENCE_NS), 32'h0};
    endfunction

    // Change k can no longer be cancelled at time ahead at: its time is known and the lock
    // time has passed. The change time is taken as known from the latest time it can be.
    function bit locked(int k, mtime_t at);
      return at >= known_late[k] && at >= lock_time(k);
    endfunction

    // Change k is locked at some time ahead in [from, to] whatever the moment its time becomes
    // known, or not locked in all of it, so a test can rely on the outcome of a write there
    function bit lock_certain(int k, mtime_t from, mtime_t to);
      bit early_lock;
      bit late_lock;
      early_lock = from >= known_early[k] && from >= lock_time(k);
      late_lock = to >= known_late[k] && to >= lock_time(k);
      return early_lock == late_lock;
    endfunction

    // Admin write of cycle w compared with time ahead at (cycle w + 1): drop every pending
    // change that is not locked, the last first. Returns 1 when it cancelled something.
    function bit cancel(mtime_t at, longint write_cycle);
      bit any;
      any = 0;
      while (changes.size() > 0 && in_force[$] > at && !locked(changes.size() - 1, at)) begin
        if (at >= known_early[changes.size() - 1]) begin
          disturb_cycles.push_back(write_cycle);
          disturb_sure.push_back(at >= known_late[changes.size() - 1]);
        end
        void'(lists.pop_back());
        void'(changes.pop_back());
        void'(in_force.pop_back());
        void'(known_early.pop_back());
        void'(known_late.pop_back());
        void'(committed.pop_back());
        void'(waited.pop_back());
        any = 1;
      end
      return any;
    endfunction

    function bit pending(mtime_t at);
      return changes.size() > 0 && in_force[$] > at;
    endfunction

    // Longest window that the engine reports for a class with time ahead t. unlimited is set
    // for all ones: no list, a class always open, the pending list still being built, or a
    // commit waiting for a locked change. While a change is pending it is the larger of the
    // operational and the pending list's.
    function longint unsigned reported_window(int cls, mtime_t t, output bit unlimited);
      int i;
      int j;
      longint unsigned longest;
      bit always_open;
      i = list_at(t);
      j = i + 1;
      unlimited = 1;
      foreach (refused_from[k]) if (t >= refused_from[k] && t < refused_to[k]) return 0;
      if (i < 0 && (j >= changes.size() || committed[j] > t)) return 0;
      for (int k = j + 1; k < changes.size(); k++) if (committed[k] <= t) return 0;
      if (j < changes.size() && committed[j] <= t) begin
        mtime_t built;
        built = (waited[j] && j > 0 && changes[j-1] > committed[j]) ? changes[j-1] : committed[j];
        if (t < built + 96'(GCL_BUILD_CYCLES * INCR_HIGHEST)) return 0;
        if (i < 0) return 0;
        longest = lists[j].window_max(cls, always_open);
        if (always_open) return 0;
      end else begin
        longest = 0;
      end
      begin
        longint unsigned oper;
        oper = lists[i].window_max(cls, always_open);
        if (always_open) return 0;
        if (oper > longest) longest = oper;
      end
      unlimited = 0;
      return longest;
    endfunction

    // Too long for the window reported with time ahead t
    function bit too_long_at(int cls, mtime_t t, int bytes, bit rate10);
      bit unlimited;
      longint unsigned longest;
      longest = reported_window(cls, t, unlimited);
      return !unlimited && too_long_for(bytes, rate10, longest);
    endfunction

    // Whether the reported window makes a frame too long at some time in [from, to], and
    // whether it lets it through at some time there
    function void too_long_between(int cls, mtime_t from, mtime_t to, int bytes, bit rate10,
                                   output bit can_refuse, output bit can_fit);
      mtime_t points[$];
      can_refuse = 0;
      can_fit = 0;
      points.push_back(from);
      foreach (changes[k]) begin
        mtime_t edges[4];
        edges = '{changes[k], committed[k],
                  committed[k] + 96'(GCL_BUILD_CYCLES * INCR_HIGHEST),
                  changes[k] + 96'(GCL_BUILD_CYCLES * INCR_HIGHEST)};
        foreach (edges[e]) if (edges[e] > from && edges[e] <= to) points.push_back(edges[e]);
      end
      foreach (refused_from[k]) begin
        if (refused_from[k] > from && refused_from[k] <= to) points.push_back(refused_from[k]);
        if (refused_to[k] > from && refused_to[k] <= to) points.push_back(refused_to[k]);
      end
      foreach (points[p]) begin
        if (too_long_at(cls, points[p], bytes, rate10)) can_refuse = 1;
        else can_fit = 1;
      end
    endfunction

    // Index of the list in force at a time, -1 before the first change
    function int list_at(mtime_t t);
      for (int i = changes.size() - 1; i >= 0; i--) if (in_force[i] <= t) return i;
      return -1;
    endfunction

    // Operational list at a time, null while none runs
    function ul_gate_list oper_at(mtime_t t);
      int i;
      i = list_at(t);
      return (i < 0) ? null : lists[i];
    endfunction

    // Cycle boundary of list i at or before t. Before the change time it can lie below time
    // zero, where it wraps, so only the offset t - start is used as a number.
    function mtime_t boundary_before(int i, mtime_t t);
      mtime_t period;
      period = {lists[i].cycle_ns, 32'h0};
      if (t >= changes[i]) return changes[i] + ((t - changes[i]) / period) * period;
      return changes[i] - ((changes[i] - t + period - 1) / period) * period;
    endfunction

    // Step or set that takes time ahead from old_ahead to new_ahead. The list that the old lead
    // time had reached stays in force, also before its change time. Times that the step repeats
    // then take that list for frames released before the step as well, so the list is put in
    // force from 1 us before new_ahead, which also covers the cycles by which the timestamps
    // move the step.
    function void step_list(mtime_t old_ahead, mtime_t new_ahead);
      int i;
      mtime_t from;
      i = list_at({old_ahead[95:32] + 64'(GCL_LEAD_NS), 32'h0});
      if (i < 0) return;
      from = (new_ahead[95:32] > 64'd1_000) ? {new_ahead[95:32] - 64'd1_000, 32'h0} : '0;
      if (from < in_force[i]) in_force[i] = from;
    endfunction

    // Start of the last cycle of list i, the one that ends at the next change. The comparison
    // with the change time is made at each cycle start, and once when the time becomes known.
    function mtime_t last_cycle_start(int i);
      mtime_t period;
      mtime_t reach;
      mtime_t known;
      mtime_t next;
      mtime_t start;
      period = {lists[i].cycle_ns, 32'h0};
      reach = period + {lists[i].extension_ns, 32'h0};
      next = changes[i+1];
      known = use_late ? known_late[i+1] : known_early[i+1];
      if (known < in_force[i]) known = in_force[i];
      start = boundary_before(i, known);
      if (start + reach < next) start += ((next - start - reach + period - 1) / period) * period;
      return start;
    endfunction

    // Cycle of list i that holds t: its start, the offset where its entries are cut, and its
    // length
    function void cycle_of(int i, mtime_t t, output mtime_t start, output mtime_t limit,
                           output mtime_t span);
      mtime_t period;
      period = {lists[i].cycle_ns, 32'h0};
      start = boundary_before(i, t);
      limit = period;
      span = period;
      if (i + 1 < changes.size()) begin
        mtime_t last;
        last = last_cycle_start(i);
        if (t >= last) begin
          start = last;
          span = changes[i+1] - last;
          if (span < limit) limit = span;
        end
      end
    endfunction

    // Gates in force at a time, and the time they may next change
    function logic [7:0] gates_at(mtime_t t, output mtime_t next_edge);
      int i;
      int n;
      mtime_t start;
      mtime_t limit;
      mtime_t span;
      mtime_t stop;
      i = list_at(t);
      if (i < 0) begin
        logic [7:0] g;
        g = idle_at(t, next_edge);
        if (changes.size() > 0 && in_force[0] < next_edge) next_edge = in_force[0];
        return g;
      end
      cycle_of(i, t, start, limit, span);
      n = lists[i].entry_at(t - start, limit, span, stop);
      next_edge = start + stop;
      return lists[i].gates[n];
    endfunction

    // Classes that a zero-length entry closes at exactly time t
    function logic [7:0] closed_instant(mtime_t t);
      int i;
      mtime_t start;
      mtime_t limit;
      mtime_t span;
      i = list_at(t);
      if (i < 0) return '0;
      cycle_of(i, t, start, limit, span);
      return lists[i].zero_closers(t - start, limit);
    endfunction

    function bit open_at(int cls, mtime_t t);
      mtime_t next_edge;
      logic [7:0] g;
      logic [7:0] closed;
      g = gates_at(t, next_edge);
      closed = closed_instant(t);
      return g[cls] && !closed[cls];
    endfunction

    // End of the open window of a class that holds t (t itself when closed), at most horizon.
    // The no-list gates end at the first change, where the first list opens its own windows.
    function mtime_t close_after(int cls, mtime_t t, mtime_t horizon);
      mtime_t cursor;
      mtime_t next_edge;
      logic [7:0] g;
      logic [7:0] closed;
      cursor = t;
      closed = closed_instant(cursor);
      if (closed[cls]) return cursor;
      while (cursor < horizon) begin
        g = gates_at(cursor, next_edge);
        if (!g[cls]) return cursor;
        if (list_at(cursor) < 0 && changes.size() > 0 && next_edge == in_force[0]) return next_edge;
        closed = closed_instant(next_edge);
        if (closed[cls]) return next_edge;
        cursor = next_edge;
      end
      return horizon;
    endfunction

    // Gate of a class open at every instant from one time to another
    function bit open_throughout(int cls, mtime_t from, mtime_t to);
      if (!open_at(cls, from)) return 0;
      return close_after(cls, from, to + 1) > to;
    endfunction

    // Report of a cycle read closed after a cancel or replace of a known change: 2 surely, 1
    // when the change time may not have been known yet, 0 not
    function int closed_report(longint report_cycle, output longint write_cycle);
      int verdict;
      verdict = 0;
      write_cycle = -1;
      foreach (disturb_cycles[i]) begin
        if (report_cycle < disturb_cycles[i] + GCL_DISTURB_FIRST || report_cycle > disturb_cycles[i] + GCL_DISTURB_LAST) continue;
        write_cycle = disturb_cycles[i];
        if (disturb_sure[i]) return 2;
        verdict = 1;
      end
      return verdict;
    endfunction

    // First instant at or after t at which the gate of a class is open, horizon if none
    // before it. A window that follows a zero-length entry closing the class opens at the
    // instant of that entry.
    function mtime_t open_from(int cls, mtime_t t, mtime_t horizon);
      mtime_t cursor;
      mtime_t next_edge;
      logic [7:0] g;
      cursor = t;
      while (cursor < horizon) begin
        g = gates_at(cursor, next_edge);
        if (g[cls]) return cursor;
        cursor = next_edge;
      end
      return horizon;
    endfunction

    // Close of the window that holds the whole ns at t, t itself when the class is closed
    // there. A zero-length entry closing the class at t ends the window before and opens the
    // next one at t.
    function mtime_t window_close(int cls, mtime_t t, mtime_t horizon);
      mtime_t next_edge;
      logic [7:0] g;
      logic [7:0] closed;
      g = gates_at(t, next_edge);
      if (!g[cls]) return t;
      if (list_at(t) < 0 && changes.size() > 0 && next_edge == in_force[0]) return next_edge;
      if (next_edge >= horizon) return horizon;
      closed = closed_instant(next_edge);
      if (closed[cls]) return next_edge;
      return close_after(cls, next_edge, horizon);
    endfunction

    // Start of the window that opens after a closed time, at or after t, horizon if none
    function mtime_t next_opening(int cls, mtime_t t, mtime_t horizon);
      mtime_t cursor;
      cursor = t;
      if (open_at(cls, cursor)) cursor = close_after(cls, cursor, horizon);
      if (cursor >= horizon) return horizon;
      return open_from(cls, cursor, horizon);
    endfunction

    // Gate check of a frame at a start position: a window of its class holds the /S/ of the
    // position and closes at or after the end bound E. start is the /S/ wire time, sfd the
    // SFD time, ahead the time ahead T of the decision and report_cycle the cycle of the
    // engine report G that it uses. loose is set when GATE is also a valid outcome, because the
    // report may read closed after a cancel. Every list that a commit accepts is followed at
    // the fixed delay, also across a cut last cycle.
    function tx_status_e decide(int cls, mtime_t start, mtime_t sfd, mtime_t ahead, longint report_cycle,
                                int bytes, bit rate10, longint slew_ns, output bit loose, output string why);
      mtime_t stop;
      mtime_t first;
      mtime_t close;
      longint cancel_cycle;
      int closed;
      loose = 0;
      stop = end_bound(ahead, bytes, rate10, slew_ns);
      if (too_long_at(cls, ahead, bytes, rate10)) begin
        bit unlimited;
        why = $sformatf("span %.3f ns, longest window of class %0d is %0d ns",
                        units_to_ns(wire_units(bytes, rate10)), cls,
                        reported_window(cls, ahead, unlimited));
        return TX_ST_TOO_LONG;
      end
      first = {start[95:32], 32'h0};
      closed = closed_report(report_cycle, cancel_cycle);
      if (closed == 2) begin
        why = $sformatf("report of cycle %0d reads closed after the cancel or replace written in cycle %0d",
                        report_cycle, cancel_cycle);
        return TX_ST_GATE;
      end
      if (closed == 1) loose = 1;
      close = window_close(cls, first, stop + 1);
      if (close == first) begin
        why = $sformatf("gate of class %0d closed at %s, the ns of the /S/ at %s (SFD %s)",
                        cls, mtime_str(first), mtime_str(start), mtime_str(sfd));
        return TX_ST_GATE;
      end
      if (close < stop) begin
        why = $sformatf("end bound %s, gate of class %0d closes at %s (/S/ %s)", mtime_str(stop),
                        cls, mtime_str(close), mtime_str(start));
        return TX_ST_GATE;
      end
      why = $sformatf("open from %s, /S/ %s, SFD %s, end bound %s, close %s", mtime_str(first),
                      mtime_str(start), mtime_str(sfd), mtime_str(stop),
                      close == stop + 1 ? "later" : mtime_str(close));
      return TX_ST_OK;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Clock-change hold
  // ---------------------------------------------------------------------
  // A step, set or slew written in cycle w raises adj_pending in w + 5, and from that cycle the
  // scheduler takes no decision. c is the first cycle at or after w + 5 in which the last
  // released frame, gap included, ends no later than the /S/ of a lane-4 start released in
  // c + 2. adj_clear rises in h = c + 1 and the change reaches time ahead in s = h + 4. No
  // decision is taken up to s + 10. A rate change is not held and stops nothing.
  localparam int unsigned ADJUST_REQUEST = 5;
  localparam int unsigned ADJUST_CLEAR = 1;
  localparam int unsigned ADJUST_GRANT_TO_AHEAD = 4;
  localparam int unsigned ADJUST_RESUME = 11;
  // Cycles between two error completions of one class on an otherwise idle scheduler, exactly,
  // at both rates
  localparam int unsigned ERROR_RETIRE_CYCLES = 8;

  // Valid words in [phase0, cycle), so that consecutive valid words count 0, 1, 2 and so on
  function automatic longint word_index(longint cycle, bit rate10, longint phase0);
    longint quotient;
    longint phase;
    if (!rate10) return cycle;
    quotient = floor_div(cycle - phase0, 5);
    phase = cycle - phase0 - 5 * quotient;
    return 2 * quotient + ((phase > 0) ? 1 : 0) + ((phase > 2) ? 1 : 0);
  endfunction

  // Wire lane index of a byte: lanes of valid words counted in order
  function automatic longint lane_index(longint cycle, int lane, bit rate10, longint phase0);
    return 8 * word_index(cycle, rate10, phase0) + longint'(lane);
  endfunction

  // Cycles in which a held adjustment written in cycle w reaches time ahead, given the lane
  // index just past the gap of the last frame released up to w + 5. At 10 Gb/s a release in a
  // cycle whose SFD word would not be valid has no exact /S/, so the window runs from taking
  // the next valid word to taking the one before.
  function automatic void hold_ahead_window(longint write_cycle, longint last_end, bit rate10,
                                            longint phase0, output longint earliest,
                                            output longint latest);
    longint c;
    longint sfd_word;
    c = write_cycle + ADJUST_REQUEST;
    forever begin
      sfd_word = c + 2 + longint'(TX_LATENCY);
      if (last_end <= 8 * (word_index(sfd_word, rate10, phase0) - 1) + 4) break;
      c++;
    end
    earliest = c + ADJUST_CLEAR + ADJUST_GRANT_TO_AHEAD;
    c = write_cycle + ADJUST_REQUEST;
    forever begin
      longint back;
      sfd_word = c + 2 + longint'(TX_LATENCY);
      back = word_valid(sfd_word, rate10, phase0) ? 1 : 2;
      if (last_end <= 8 * (word_index(sfd_word, rate10, phase0) - back) + 4) break;
      c++;
    end
    latest = c + ADJUST_CLEAR + ADJUST_GRANT_TO_AHEAD;
  endfunction
