// Gate-list engine unit testbench

`timescale 1ns / 1ps

module tb_txsched_gcl;
  import ul_pkg::*;

  localparam realtime CLK_HALF = 1.28ns;
  localparam longint NEVER = 64'sh7FFF_FFFF_FFFF_FFFF;
  localparam longint PAST = -64'sh7FFF_FFFF_FFFF_FFFF;
  localparam longint NS_PER_SEC = 1_000_000_000;
  localparam longint COMMIT_LEAD = 4096;
  localparam int HISTORY = 4096;

  // Outputs follow the lead time of this many cycles earlier
  localparam int DELAY = ul_txsched_gcl_pkg::GCL_DELAY;
  localparam longint LEAD = longint'(ul_txsched_gcl_pkg::LEAD_NS);

  // A change locks this far before its time, less the old list's extension
  localparam longint LOCK_LEAD = 4096;
  // A no-list gate write that closes a class takes effect this far ahead
  localparam longint ADMIN_CLOSE_LEAD = 4096;
  // A promise must survive any later commit or write up to this far after it
  localparam longint PROMISE_SPAN = 4000;

  // Latest the change time can become known after a commit, and the re-derivation time
  localparam longint KNOWN_LATE_NS = 1500;
  localparam int SETTLE_MAX = 400;
  localparam int BUILD_MAX = 400;
  localparam int CATCH_UP = 400;
  localparam longint CATCH_UP_NS = 2_000;

  // Shortest executed entry and cycle that a commit accepts, and the cycle of the refusal event
  // after the engine sees the commit: the check takes 272 cycles and the event is registered
  localparam longint MIN_ENTRY = longint'(ul_txsched_gcl_pkg::GCL_MIN_ENTRY_NS);
  localparam longint MIN_CYCLE = longint'(ul_txsched_gcl_pkg::GCL_MIN_CYCLE_NS);
  localparam int REFUSE_MAX = 273;

  // Gate states may lag the lead time by the late cycle starts and late changes that the lead
  // covers, so a gate that the model holds open this far around a report's lead time reads open
  localparam longint HOLD_NS = LEAD;

  typedef struct {
    bit         admin;
    logic [7:0] admin_gates;
    int         len;
    int         n_exec;
    logic [7:0] gates[GCL_ENTRIES];
    longint     interval[GCL_ENTRIES];
    longint     start[GCL_ENTRIES];
    longint     cycle;
    longint     ext;
    longint     anchor;
    longint     t_start;
    longint     t_end;
    bit         has_final;
    longint     final_start;
    bit         calm;
    longint     base_sec;
    longint     base_ns;
  } epoch_t;

  logic                         clk;
  logic                         rst_n;
  flat_time_t                   ahead_flat;
  logic                         ahead_stepped;
  logic       [NUM_CLASSES-1:0] gate_open;
  logic       [  FLAT_NS_W-1:0] open_ns       [NUM_CLASSES];
  logic       [  FLAT_NS_W-1:0] close_ns      [NUM_CLASSES];
  logic       [  FLAT_NS_W-1:0] window_max    [NUM_CLASSES];
  logic                         settling;

  ul_cfg_if cfg ();

  ul_txsched_gcl dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg.txsched),
      .ahead_flat   (ahead_flat),
      .ahead_stepped(ahead_stepped),
      .gate_open    (gate_open),
      .open_ns      (open_ns),
      .close_ns     (close_ns),
      .window_max   (window_max),
      .settling     (settling)
  );

  // Run settings
  string                  test_name;
  string                  scenario;
  int unsigned            seed;
  int                     rounds;
  bit                     exact_checks;
  bit                     window_checks;
  longint                 start_ns;

  // Clock model
  longint                 ahead_ns;
  longint unsigned        ahead_frac;
  longint unsigned        incr_units;
  longint                 step_request;
  longint                 hist_ns               [    HISTORY];
  int                     cycle_count;
  int                     last_step_cycle;
  bit                     step_seen;

  // Admin side
  logic            [ 7:0] admin_gates_list      [GCL_ENTRIES];
  logic            [31:0] admin_interval_list   [GCL_ENTRIES];
  longint                 admin_base_sec;
  longint                 admin_base_ns;
  longint                 admin_cycle;
  longint                 admin_ext;
  int                     admin_len;
  logic            [ 7:0] admin_gates;

  // Schedule model: epochs in time order, the last may be a pending change
  epoch_t                 epochs                [          $];
  bit                     pending;
  longint                 pending_time;
  longint                 pending_ref;
  longint                 pending_commit;
  bit                     queued;
  longint                 queued_time;
  longint                 queued_ref;
  longint                 swap_time;
  bit                     instant_closes = 1'b1;
  longint                 restart_floor;

  // Refusal of a list the engine cannot follow
  bit                     refusal_due;
  int                     refusal_deadline;
  int                     refusal_start;
  bit                     queued_refused;
  int                     refusals;
  int                     refusal_latest;

  // Gates while no list runs
  logic            [ 7:0] admin_seen_model;
  logic            [ 7:0] admin_force_model;
  longint                 admin_due_model;
  longint                 admin_write_cycle;
  int                     build_cycle;
  int                     model_change_cycle;
  longint                 model_change_at;

  // Latest close promised for each class while its gate was open
  longint                 promised              [NUM_CLASSES];
  longint                 promised_from         [NUM_CLASSES];
  int                     model_version;
  int                     last_change_cycle;

  // Results
  int                     errors;
  longint                 checks_safe;
  longint                 checks_exact;
  longint                 checks_open;
  longint                 checks_opening;
  int                     oper_reads;
  bit                     exact_after_settle;
  bit                     settle_seen;
  int                     settle_length;
  int                     settle_longest;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = !clk;
  end

  // Clock model

  function automatic longint unsigned incr_for_ppm(int ppm);
    longint nominal;
    nominal = longint'(INCR_NOMINAL);
    return longint'(nominal + (nominal * ppm) / 1000000);
  endfunction

  always @(posedge clk) begin
    longint unsigned sum;
    cycle_count   <= cycle_count + 1;
    ahead_stepped <= 1'b0;
    if (step_request != 0) begin
      ahead_ns     = ahead_ns + step_request;
      step_request = 0;
      ahead_stepped <= 1'b1;
      last_step_cycle = cycle_count + 1;
      step_seen = 1'b1;
      settle_seen = 1'b0;
      settle_length = 0;
      model_step();
    end else begin
      sum        = ahead_frac + (incr_units & 64'hFFFF_FFFF);
      ahead_ns   = ahead_ns + longint'(incr_units >> 32) + longint'(sum >> 32);
      ahead_frac = sum & 64'hFFFF_FFFF;
    end
    ahead_flat <= '{ns: FLAT_NS_W'(ahead_ns), frac: FRAC_W'(ahead_frac)};
    hist_ns[(cycle_count+1)%HISTORY] = ahead_ns;
  end

  // Admin list read port, one cycle like the register file
  always @(posedge clk) begin
    cfg.gcl_rd_gates    <= admin_gates_list[cfg.gcl_rd_index];
    cfg.gcl_rd_interval <= admin_interval_list[cfg.gcl_rd_index];
  end

  // Schedule model

  function automatic longint floor_mod(longint value, longint modulus);
    longint r;
    r = value % modulus;
    if (r < 0) r = r + modulus;
    return r;
  endfunction

  function automatic int epoch_at(longint t);
    for (int e = epochs.size() - 1; e >= 0; e--) begin
      if (epochs[e].t_start <= t) return e;
    end
    return 0;
  endfunction

  function automatic longint entry_end_offset(int e, int i);
    return (i == epochs[e].n_exec - 1) ? epochs[e].cycle : epochs[e].start[i+1];
  endfunction

  // Cycle start and entry of time t
  function automatic void locate(int e, longint t, output longint cycle_start, output int entry);
    longint offset;
    if (epochs[e].has_final && t >= epochs[e].final_start) begin
      cycle_start = epochs[e].final_start;
    end else begin
      cycle_start = t - floor_mod(t - epochs[e].anchor, epochs[e].cycle);
    end
    offset = t - cycle_start;
    entry  = epochs[e].n_exec - 1;
    for (int i = 0; i < epochs[e].n_exec - 1; i++) begin
      if (offset < epochs[e].start[i+1]) begin
        entry = i;
        break;
      end
    end
  endfunction

  function automatic bit model_gate(int c, longint t);
    int e;
    longint cycle_start;
    int entry;
    e = epoch_at(t);
    if (epochs[e].admin) return epochs[e].admin_gates[c];
    locate(e, t, cycle_start, entry);
    // A zero-length closing entry at exactly this time closes the gate, unless a window that
    // opens at this time is asked for
    for (int j = entry - 1; j >= 0 && instant_closes; j--) begin
      if (cycle_start + epochs[e].start[j] != t) break;
      if (!epochs[e].gates[j][c]) return 1'b0;
    end
    return epochs[e].gates[entry][c];
  endfunction

  // First time at or after t at which the gate of class c is closed
  function automatic longint model_close(int c, longint t);
    longint at;
    longint cycle_start;
    longint next_time;
    int     e;
    int     entry;
    int     walked;
    at = t;
    for (int hop = 0; hop < 64; hop++) begin
      e = epoch_at(at);
      if (epochs[e].admin) begin
        if (!epochs[e].admin_gates[c]) return at;
        if (epochs[e].t_end == NEVER) return NEVER;
        at = epochs[e].t_end;
        continue;
      end
      if (!model_gate(c, at)) return at;
      locate(e, at, cycle_start, entry);
      walked = 0;
      next_time = at;
      forever begin
        entry = entry + 1;
        if (entry >= epochs[e].n_exec) begin
          if (epochs[e].has_final && cycle_start == epochs[e].final_start) begin
            next_time = epochs[e].t_end;
            break;
          end
          cycle_start = cycle_start + epochs[e].cycle;
          entry = 0;
        end
        next_time = cycle_start + epochs[e].start[entry];
        if (next_time >= epochs[e].t_end) begin
          next_time = epochs[e].t_end;
          break;
        end
        if (!epochs[e].gates[entry][c]) return next_time;
        walked++;
        if (walked > 2 * epochs[e].n_exec + 4) begin
          if (epochs[e].t_end == NEVER) return NEVER;
          next_time = epochs[e].t_end;
          break;
        end
      end
      at = next_time;
    end
    return at;
  endfunction

  // Start of the run of open entries that holds time t, walking back across cycle starts and list
  // changes. The first list after no list opens no earlier than its start, and PAST marks a run
  // that reaches back beyond what the engine has executed.
  function automatic longint model_opening(int c, longint t);
    longint cycle_start;
    longint run_start;
    int     e;
    int     entry;
    int     walked;
    e = epoch_at(t);
    if (epochs[e].admin) return PAST;
    locate(e, t, cycle_start, entry);
    run_start = cycle_start + epochs[e].start[entry];
    walked = 0;
    forever begin
      if (entry > 0) begin
        entry = entry - 1;
      end else if (cycle_start > epochs[e].t_start) begin
        cycle_start = cycle_start - epochs[e].cycle;
        entry = epochs[e].n_exec - 1;
      end else begin
        if (e == 0 || epochs[e-1].admin) return run_start;
        if (!final_calm(e - 1)) return PAST;
        e = e - 1;
        locate(e, run_start - 1, cycle_start, entry);
      end
      if (!epochs[e].gates[entry][c]) return run_start;
      run_start = cycle_start + epochs[e].start[entry];
      walked++;
      if (walked > 4 * GCL_ENTRIES + 8) return PAST;
    end
  endfunction

  // Longest open window of each class, wrapping across the cycle end
  function automatic longint model_window(int e, int c);
    longint best;
    longint open_from;
    bit     any_closed;
    longint first_close;
    best = 0;
    any_closed = 1'b0;
    first_close = 0;
    open_from = 0;
    for (int i = 0; i < epochs[e].n_exec; i++) begin
      if (!epochs[e].gates[i][c]) begin
        if (!any_closed) begin
          first_close = epochs[e].start[i];
        end else if (epochs[e].start[i] - open_from > best) begin
          best = epochs[e].start[i] - open_from;
        end
        any_closed = 1'b1;
        open_from  = entry_end_offset(e, i);
      end
    end
    if (!any_closed) return NEVER;
    if (epochs[e].cycle - open_from + first_close > best)
      best = epochs[e].cycle - open_from + first_close;
    return best;
  endfunction

  // Cycle of the old list that ends at the change, judged from time known
  function automatic longint final_start_for(int e, longint change, longint known);
    longint current;
    longint earliest;
    longint reach;
    current = known - floor_mod(known - epochs[e].anchor, epochs[e].cycle);
    reach = change - epochs[e].cycle - epochs[e].ext;
    earliest = reach + floor_mod(epochs[e].anchor - reach, epochs[e].cycle);
    if (earliest < current) earliest = current;
    if (earliest < epochs[e].t_start) earliest = epochs[e].t_start;
    return earliest;
  endfunction

  function automatic epoch_t epoch_from_admin();
    epoch_t ep;
    longint sum;
    ep.admin = 1'b0;
    ep.admin_gates = admin_gates;
    ep.len = admin_len;
    ep.cycle = admin_cycle;
    ep.ext = admin_ext;
    ep.base_sec = admin_base_sec;
    ep.base_ns = admin_base_ns;
    ep.n_exec = 0;
    sum = 0;
    for (int i = 0; i < admin_len; i++) begin
      ep.gates[i] = admin_gates_list[i];
      ep.interval[i] = longint'(admin_interval_list[i]);
      ep.start[i] = sum;
      if (sum < ep.cycle) ep.n_exec = i + 1;
      sum = sum + longint'(admin_interval_list[i]);
    end
    ep.calm = !list_refused(ep);
    ep.has_final = 1'b0;
    ep.t_end = NEVER;
    return ep;
  endfunction

  // A list is refused when an executed entry, the last one taken up to the cycle end, or the
  // cycle itself is shorter than the engine can follow
  function automatic bit list_refused(epoch_t ep);
    if (ep.cycle < MIN_CYCLE) return 1'b1;
    for (int i = 0; i < ep.n_exec; i++) begin
      if (((i == ep.n_exec - 1) ? ep.cycle : ep.start[i+1]) - ep.start[i] < MIN_ENTRY) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Whether the cycle that a change ends leaves every entry long enough to follow
  function automatic bit final_calm(int e);
    longint cycle_start;
    int entry;
    if (epochs[e].admin || !epochs[e].has_final) return 1'b1;
    if (epochs[e].t_end - epochs[e].final_start < MIN_CYCLE) return 1'b0;
    locate(e, epochs[e].t_end - 1, cycle_start, entry);
    if (epochs[e].t_end - epochs[e].final_start < epochs[e].cycle && epochs[e].t_end - (cycle_start + epochs[e].start[entry]) < MIN_ENTRY)
      return 1'b0;
    return 1'b1;
  endfunction

  function automatic longint change_time_for(longint base, longint cycle, longint ref_time);
    longint n;
    if (base >= ref_time) return base;
    n = (ref_time - base + cycle - 1) / cycle;
    return base + n * cycle;
  endfunction

  // Drop the pending epoch and reopen the list in force
  function automatic void model_drop_pending();
    if (queued) begin
      queued_refused = 1'b0;
      void'(epochs.pop_back());
      epochs[epochs.size()-1].t_end = NEVER;
      epochs[epochs.size()-1].has_final = 1'b0;
      queued = 1'b0;
      model_version++;
      return;
    end
    if (pending) begin
      void'(epochs.pop_back());
      epochs[epochs.size()-1].t_end = NEVER;
      epochs[epochs.size()-1].has_final = 1'b0;
      pending = 1'b0;
      refusal_due = 1'b0;
    end
    model_version++;
  endfunction

  // Add the committed list as a pending change
  function automatic void model_commit(longint commit_ahead);
    epoch_t ep;
    longint base;
    int last;
    model_drop_pending();
    ep = epoch_from_admin();
    base = admin_base_sec * NS_PER_SEC + admin_base_ns;
    // A commit after the swap but before time ahead reaches the change waits for it as well
    pending_ref = ((commit_ahead < swap_time) ? swap_time : commit_ahead) + COMMIT_LEAD;
    pending_time = change_time_for(base, admin_cycle, pending_ref);
    pending_commit = commit_ahead;
    ep.anchor = pending_time;
    ep.t_start = pending_time;
    last = epochs.size() - 1;
    epochs[last].t_end = pending_time;
    if (!epochs[last].admin) begin
      epochs[last].has_final   = 1'b1;
      epochs[last].final_start = final_start_for(last, pending_time, commit_ahead + LEAD);
    end
    epochs.push_back(ep);
    pending = 1'b1;
    refusal_due = !ep.calm;
    refusal_start = cycle_count;
    refusal_deadline = cycle_count + REFUSE_MAX;
    model_version++;
  endfunction

  // A commit that meets a locked change waits for it, with its reference taken from the change
  function automatic void model_commit_queued(longint commit_ahead);
    epoch_t ep;
    longint base;
    longint from;
    int last;
    if (queued) model_drop_pending();
    ep = epoch_from_admin();
    base = admin_base_sec * NS_PER_SEC + admin_base_ns;
    from = (commit_ahead > pending_time) ? commit_ahead : pending_time;
    queued_ref = from + COMMIT_LEAD;
    queued_time = change_time_for(base, admin_cycle, queued_ref);
    ep.anchor = queued_time;
    ep.t_start = queued_time;
    last = epochs.size() - 1;
    epochs[last].t_end = queued_time;
    epochs[last].has_final = 1'b1;
    epochs[last].final_start = final_start_for(last, queued_time, from);
    epochs.push_back(ep);
    queued = 1'b1;
    queued_refused = !ep.calm;
    model_version++;
  endfunction

  // Whether the pending change is locked. The moment the change time becomes known is left free
  // within a bound, so the engine's own flag says whether it is known yet.
  function automatic bit model_locked(longint at);
    longint ext;
    if (!pending || !dut.known) return 1'b0;
    ext = epochs[epochs.size()-(queued?3 : 2)].admin ? 0 : epochs[epochs.size()-(queued?3 : 2)].ext;
    return at + ext + LOCK_LEAD >= pending_time;
  endfunction

  // Check that the model still keeps every gate open that the engine promised
  function automatic void check_promises(longint at, string cause);
    longint limit;
    model_change_cycle = cycle_count;
    model_change_at = at;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (promised[c] > at) begin
        longint from_ns;
        from_ns = (promised_from[c] > at) ? promised_from[c] : at;
        limit = (promised[c] < at + PROMISE_SPAN) ? promised[c] : at + PROMISE_SPAN;
        instant_closes = 1'b0;
        if (model_close(c, from_ns) < limit) begin
          report_error($sformatf(
                       "%s at %0d closes class %0d at %0d, but it was promised open to %0d",
                       cause,
                       at,
                       c,
                       model_close(
                           c, from_ns
                       ),
                       promised[c]
                       ));
        end
        instant_closes = 1'b1;
        promised[c] = limit;
      end
    end
  endfunction

  // Follow a no-list gate write: an opening applies at once, a closing after a lead
  function automatic void model_admin_gates(logic [7:0] value, longint at);
    epoch_t ep;
    logic [7:0] cleared;
    int last;
    if (at > admin_due_model) admin_force_model = admin_seen_model;
    cleared = admin_force_model & admin_seen_model & ~value;
    if (cleared != 0) admin_due_model = at + ADMIN_CLOSE_LEAD;
    if (at < admin_due_model) admin_force_model = admin_force_model | value;
    else admin_force_model = value;
    admin_seen_model = value;
    admin_gates = value;
    admin_write_cycle = cycle_count;
    if (pending || !epochs[epochs.size()-1].admin) return;
    // Replace the admin epochs from this write on
    while (epochs.size() > 1 && epochs[epochs.size()-1].t_start >= at) void'(epochs.pop_back());
    last = epochs.size() - 1;
    epochs[last].t_end = at;
    ep = epochs[last];
    ep.t_start = at;
    ep.admin_gates = admin_force_model;
    ep.t_end = (at < admin_due_model) ? admin_due_model : NEVER;
    epochs.push_back(ep);
    if (at < admin_due_model) begin
      ep.t_start = admin_due_model;
      ep.admin_gates = value;
      ep.t_end = NEVER;
      epochs.push_back(ep);
    end
    model_version++;
  endfunction

  // A step makes a reached change and extends the list in force backward
  function automatic void model_step();
    int keep;
    for (int c = 0; c < NUM_CLASSES; c++) promised[c] = PAST;
    if (pending && (pending_time <= hist_ns[cycle_count % HISTORY] + LEAD
                    || pending_time <= ahead_ns + LEAD)) begin
      pending = 1'b0;
    end
    // A catch-up that meets a cycle end leaves the rest of the cycle unloaded, which moves the
    // opening up to that cycle start, less than 1 us after the re-derivation's target
    restart_floor = ahead_ns + LEAD + 256 + 1000;
    keep = pending ? epochs.size() - 2 : epochs.size() - 1;
    for (int e = 0; e < keep; e++) void'(epochs.pop_front());
    epochs[0].t_start = PAST;
    if (pending && !epochs[0].admin) begin
      epochs[0].final_start = final_start_for(0, pending_time, ahead_ns + LEAD);
    end
    model_version++;
  endfunction

  // Follow commits, cancels and reached changes at the edge that the engine samples them
  always @(posedge clk) begin
    longint previous;
    if (rst_n) begin
      previous = hist_ns[(cycle_count-1)%HISTORY];
      if (previous >= swap_time) swap_time = PAST;
      if (pending && previous + LEAD >= pending_time) begin
        if (queued) begin
          build_cycle = cycle_count;
          // The check of a waiting commit starts in the cycle after the swap
          refusal_due = queued_refused;
          refusal_start = cycle_count + 1;
          refusal_deadline = cycle_count + 1 + REFUSE_MAX;
          queued_refused = 1'b0;
        end
        if (previous < pending_time) swap_time = pending_time;
        pending = queued;
        pending_time = queued_time;
        pending_ref = queued_ref;
        queued = 1'b0;
        model_version++;
      end
      if (cfg.ev_gcl_refused) begin
        if (!refusal_due) begin
          report_error("refusal of a list that the model accepts");
        end else if (cycle_count - refusal_start != REFUSE_MAX) begin
          report_error($sformatf(
                       "list refused %0d cycles after its commit instead of %0d",
                       cycle_count - refusal_start,
                       REFUSE_MAX
                       ));
          model_drop_pending();
        end else begin
          refusals++;
          if (cycle_count - refusal_start > refusal_latest) begin
            refusal_latest = cycle_count - refusal_start;
          end
          $display("%s: list refused %0d cycles after its commit", test_name,
                   cycle_count - refusal_start);
          model_drop_pending();
          // Reports in flight still cap closes at the reference time of the refused change
          last_change_cycle = cycle_count;
        end
      end else if (refusal_due && cycle_count > refusal_deadline) begin
        report_error($sformatf(
                     "no refusal %0d cycles after the commit of a list too short", REFUSE_MAX));
        refusal_due = 1'b0;
      end
      if (cfg.gcl_admin_gates != admin_seen_model) begin
        model_admin_gates(cfg.gcl_admin_gates, longint'(ahead_flat.ns));
        $display("%s: no-list gates %02h at %0d, in force %02h until %0d", test_name,
                 cfg.gcl_admin_gates, ahead_flat.ns, admin_force_model, admin_due_model);
        check_promises(longint'(ahead_flat.ns), "gate write");
      end
      if (cfg.gcl_admin_write && (queued || (pending && !model_locked(previous)))) begin
        model_drop_pending();
        $display("%s: admin write at %0d cancels the pending change", test_name, previous);
        check_promises(previous, "cancel");
      end else if (cfg.gcl_admin_write && pending) begin
        $display("%s: admin write at %0d meets a locked change and cancels nothing", test_name,
                 previous);
      end
      if (cfg.gcl_commit && pending && model_locked(previous)) begin
        model_commit_queued(longint'(ahead_flat.ns));
        $display("%s: commit at %0d waits for the locked change at %0d, change at %0d (ref %0d)",
                 test_name, ahead_flat.ns, pending_time, queued_time, queued_ref);
        check_promises(longint'(ahead_flat.ns), "queued commit");
      end else if (cfg.gcl_commit) begin
        build_cycle = cycle_count;
        model_commit(longint'(ahead_flat.ns));
        $display(
            "%s: commit at %0d, %0d entries, cycle %0d ns, extension %0d, change at %0d (ref %0d)",
            test_name, ahead_flat.ns, admin_len, admin_cycle, admin_ext, pending_time, pending_ref);
        check_promises(longint'(ahead_flat.ns), "commit");
      end
    end
  end

  // Checks, at the falling edge when outputs and time ahead are stable

  function automatic longint dut_close(int c);
    if (close_ns[c] == '1) return NEVER;
    return longint'(close_ns[c]);
  endfunction

  always @(negedge clk) begin
    longint now_ns;
    longint then_ns;
    longint expected_close;
    bit expected_open;
    bit calm_now;
    bit calm_lists;
    bit calm_final;
    bit calm_before;
    bit calm_steps;
    bit calm_writes;
    int then_epoch;
    // Check settling from the first cycle out of reset, because only a step may raise it
    if (rst_n && settling && !step_seen) begin
      report_error("settling before any step");
    end
    if (rst_n && cycle_count > 16) begin
      now_ns = hist_ns[cycle_count%HISTORY];

      // The promise: open from the opening up to the close. A window that opens at the instant
      // of a zero-length closing entry is open from that instant on.
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (gate_open[c]) begin
          longint from_ns;
          checks_open++;
          instant_closes = 1'b0;
          from_ns = (longint'(open_ns[c]) > now_ns) ? longint'(open_ns[c]) : now_ns;
          if (longint'(open_ns[c]) < 0) begin
            report_error($sformatf("class %0d opens at %0d, before time zero", c, open_ns[c]));
          end else if (longint'(open_ns[c]) > dut_close(c)) begin
            report_error($sformatf(
                         "class %0d opens at %0d, after its close %0d", c, open_ns[c], dut_close(c)
                         ));
          end else if (longint'(open_ns[c]) < dut_close(
                  c
              ) && !model_gate(
                  c, longint'(open_ns[c])
              )) begin
            report_error(
                $sformatf(
                "class %0d reported open from %0d but the model has it closed", c, open_ns[c]));
          end else if (dut_close(
                  c
              ) <= now_ns && longint'(open_ns[c]) < dut_close(
                  c
              ) && model_close(
                  c, longint'(open_ns[c])
              ) < dut_close(
                  c
              )) begin
            report_error($sformatf(
                         "class %0d reported open from %0d to %0d, the model closes it at %0d",
                         c,
                         open_ns[c],
                         dut_close(
                             c
                         ),
                         model_close(
                             c, longint'(open_ns[c])
                         )
                         ));
          end
          if (dut_close(c) > from_ns) begin
            checks_safe++;
            // The outputs learn of a change some cycles late, and such a promise only holds
            // up to the span after the change
            if (dut_close(c) > promised[c]) begin
              promised[c] = dut_close(c);
              promised_from[c] = from_ns;
            end
            if (cycle_count - model_change_cycle <= DELAY + 1
                && promised[c] > model_change_at + PROMISE_SPAN) begin
              promised[c] = model_change_at + PROMISE_SPAN;
            end
            if (!model_gate(c, from_ns)) begin
              report_error($sformatf(
                           "class %0d open at %0d but the model has it closed (close %0d)",
                           c,
                           from_ns,
                           dut_close(
                               c
                           )
                           ));
            end else if (dut_close(
                    c
                ) > model_close(
                    c, from_ns
                ) && (cycle_count - model_change_cycle > DELAY + 1 || model_close(
                    c, from_ns
                ) < now_ns + PROMISE_SPAN)) begin
              report_error($sformatf(
                           "class %0d close %0d after the model's close %0d at %0d",
                           c,
                           dut_close(
                               c
                           ),
                           model_close(
                               c, from_ns
                           ),
                           from_ns
                           ));
            end
          end
          instant_closes = 1'b1;
        end
      end
      if (settling) begin
        settle_seen = 1'b1;
        settle_length++;
        if (settle_length > settle_longest) settle_longest = settle_length;
      end
      if (settling && gate_open != '0) begin
        report_error("gate open while settling");
      end
      if (cycle_count - last_step_cycle <= 1 && gate_open != '0) begin
        report_error("gate open in the cycle after a step");
      end

      // Exact tracking while every entry is long enough
      then_ns = hist_ns[(cycle_count-DELAY)%HISTORY] + LEAD;
      then_epoch = epoch_at(then_ns);
      calm_lists = epochs[then_epoch].calm && epochs[epoch_at(now_ns)].calm;
      calm_final = !epochs[then_epoch].has_final || final_calm(then_epoch) ||
          then_ns < epochs[then_epoch].final_start;
      calm_before = (then_epoch == 0) || (epochs[then_epoch-1].calm && final_calm(then_epoch - 1))
          || then_ns - epochs[then_epoch].t_start > CATCH_UP_NS;
      calm_steps = (cycle_count - last_step_cycle > CATCH_UP)
                   || (exact_after_settle && settle_seen
                       && cycle_count - last_step_cycle > DELAY);
      calm_writes = !settling && (cycle_count - last_change_cycle > 8)
                    && (cycle_count - admin_write_cycle > 10) && (cycle_count > DELAY + 32);
      calm_now = calm_lists && calm_final && calm_before && calm_steps && calm_writes;

      // Check that a gate the model holds open on both sides of the report's lead time reads open
      if (calm_steps && calm_writes) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          longint held_from;
          longint held_to;
          held_from = then_ns - HOLD_NS;
          if (!gate_open[c] && model_gate(c, held_from)) begin
            held_to = model_close(c, held_from);
            if (held_to > then_ns + HOLD_NS) begin
              report_error($sformatf(
                           "class %0d reads closed at %0d, the model has it open from %0d to %0d",
                           c,
                           then_ns,
                           held_from,
                           held_to
                           ));
            end
          end
        end
      end

      if (exact_checks && calm_now) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          expected_open = model_gate(c, then_ns);
          if (gate_open[c] != expected_open) begin
            report_error(
                $sformatf(
                "class %0d gate %0b, model %0b at %0d", c, gate_open[c], expected_open, then_ns));
          end else if (expected_open) begin
            expected_close = model_opening(c, then_ns);
            if (expected_close > restart_floor) begin
              checks_opening++;
              if (longint'(open_ns[c]) != expected_close) begin
                report_error($sformatf(
                             "class %0d opening %0d, model %0d at %0d",
                             c,
                             open_ns[c],
                             expected_close,
                             then_ns
                             ));
              end
            end
            expected_close = model_close(c, then_ns);
            if (!(pending && expected_close >= pending_ref)) begin
              checks_exact++;
              if (dut_close(c) != expected_close) begin
                report_error($sformatf(
                             "class %0d close %0d, model %0d at %0d",
                             c,
                             dut_close(
                                 c
                             ),
                             expected_close,
                             then_ns
                             ));
              end
            end
          end
        end
      end

      // Longest windows: the larger of both lists while a change is pending, and none while the
      // pending list may still be being built
      if (!window_checks) begin
      end else if (pending && now_ns + LEAD < pending_time && !epochs[epoch_at(
              now_ns+LEAD
          )].admin && cycle_count - last_change_cycle > 16 &&
              cycle_count - last_step_cycle > CATCH_UP) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          longint old_window;
          longint new_window;
          longint got;
          old_window = model_window(epoch_at(now_ns + LEAD), c);
          new_window = queued ? NEVER : model_window(epochs.size() - 1, c);
          expected_close = (old_window > new_window) ? old_window : new_window;
          got = (window_max[c] == '1) ? NEVER : longint'(window_max[c]);
          if (got != expected_close && !(got == NEVER && cycle_count - build_cycle < BUILD_MAX)) begin
            report_error($sformatf(
                         "class %0d window %0d while pending, model %0d", c, got, expected_close));
          end
        end
      end else if (!pending && epoch_at(
              hist_ns[(cycle_count-16)%HISTORY] + LEAD
          ) == epoch_at(
              now_ns + LEAD
          ) && cycle_count - last_change_cycle > 16 && cycle_count - last_step_cycle > CATCH_UP &&
              (epoch_at(
              now_ns + LEAD
          ) == 0 || (epochs[epoch_at(
              now_ns+LEAD
          )-1].calm && final_calm(
              epoch_at(now_ns + LEAD) - 1
          )) || now_ns + LEAD - epochs[epoch_at(
              now_ns+LEAD
          )].t_start > CATCH_UP_NS)) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          expected_close = epochs[epoch_at(now_ns+LEAD)].admin ? NEVER :
              model_window(epoch_at(now_ns + LEAD), c);
          if ((window_max[c] == '1 ? NEVER : longint'(window_max[c])) != expected_close) begin
            report_error($sformatf(
                         "class %0d window %0d, model %0d", c, window_max[c], expected_close));
          end
        end
      end
    end
  end

  function automatic void report_error(string text);
    errors++;
    if (errors <= 20) $error("%s: cycle %0d: %s", test_name, cycle_count, text);
    if (errors == 1) dump_model();
  endfunction

  // Print the model's epochs next to the engine's position
  function automatic void dump_model();
    for (int e = 0; e < epochs.size(); e++) begin
      $display(
          "  epoch %0d: admin %0b start %0d end %0d anchor %0d cycle %0d ext %0d final %0b at %0d, %0d executed of %0d",
          e, epochs[e].admin, epochs[e].t_start, epochs[e].t_end, epochs[e].anchor,
          epochs[e].cycle, epochs[e].ext, epochs[e].has_final, epochs[e].final_start,
          epochs[e].n_exec, epochs[e].len);
      for (int i = 0; i < epochs[e].n_exec && i < 6; i++) begin
        $display("    entry %0d: start %0d gates %0h", i, epochs[e].start[i], epochs[e].gates[i]);
      end
    end
    $display("  engine: cycle %0d to %0d (nominal %0d), entry %0d ends %0d, final %0b, running %0b",
             dut.cycle_start, dut.cycle_end, dut.nominal_end, dut.index, dut.entry_end,
             dut.final_cycle, dut.running);
  endfunction

  // Stimulus

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until_ns(longint t);
    while (ahead_ns < t) @(posedge clk);
  endtask

  // Fill the admin list and registers
  task automatic load_list(longint cycle, longint ext, int len, longint base, bit short_entries,
                           bit zero_entries);
    longint average;
    longint value;
    admin_cycle = cycle;
    admin_ext = ext;
    admin_len = len;
    admin_base_sec = base / NS_PER_SEC;
    admin_base_ns = base % NS_PER_SEC;
    average = (cycle + len - 1) / len;
    for (int i = 0; i < len; i++) begin
      admin_gates_list[i] = 8'($urandom);
      case ($urandom_range(
          0, 9
      ))
        0: value = 0;
        1, 2: value = $urandom_range(1, 4);
        default:
        value = $urandom_range(
            1, int'(2 * average < 64'd2_000_000_000 ? 2 * average : 64'd2_000_000_000));
      endcase
      if (value == 0 && !zero_entries) value = 1;
      if (value < MIN_ENTRY && !short_entries) value = MIN_ENTRY + $urandom_range(0, 20);
      admin_interval_list[i] = 32'(value);
    end
    cfg.gcl_admin_base     <= '{sec: SEC_W'(admin_base_sec), ns: NS_W'(admin_base_ns), frac: '0};
    cfg.gcl_admin_cycle_ns <= 32'(admin_cycle);
    cfg.gcl_admin_ext_ns   <= 32'(admin_ext);
    cfg.gcl_admin_len      <= (GCL_INDEX_W + 1)'(admin_len);
    @(posedge clk);
  endtask

  task automatic commit();
    cfg.gcl_commit <= 1'b1;
    @(posedge clk);
    cfg.gcl_commit <= 1'b0;
    @(negedge clk);
    last_change_cycle = cycle_count;
  endtask

  task automatic admin_write();
    cfg.gcl_admin_write <= 1'b1;
    @(posedge clk);
    cfg.gcl_admin_write <= 1'b0;
    @(negedge clk);
    last_change_cycle = cycle_count;
  endtask

  task automatic step(longint amount);
    step_request = amount;
    @(posedge clk);
    $display("%s: step of %0d ns to %0d", test_name, amount, ahead_ns);
  endtask

  // Check the list in force as read back through the operational port
  task automatic read_oper(int index);
    int e;
    logic [7:0] expect_gates;
    logic [31:0] expect_interval;
    cfg.gcl_oper_rd_req   <= 1'b1;
    cfg.gcl_oper_rd_index <= GCL_INDEX_W'(index);
    @(posedge clk);
    cfg.gcl_oper_rd_req <= 1'b0;
    for (int wait_count = 0; wait_count < 4 && !cfg.gcl_oper_rd_valid; wait_count++) @(negedge clk);
    if (!cfg.gcl_oper_rd_valid) begin
      report_error($sformatf("no answer to operational read %0d", index));
      return;
    end
    e = epoch_at(ahead_ns);
    expect_gates = '0;
    expect_interval = '0;
    if (!epochs[e].admin && index < epochs[e].len) begin
      expect_gates = epochs[e].gates[index];
      expect_interval = 32'(epochs[e].interval[index]);
    end
    if (cfg.gcl_oper_rd_gates != expect_gates || cfg.gcl_oper_rd_interval != expect_interval) begin
      report_error($sformatf(
                   "operational entry %0d reads %0h/%0d, model %0h/%0d",
                   index,
                   cfg.gcl_oper_rd_gates,
                   cfg.gcl_oper_rd_interval,
                   expect_gates,
                   expect_interval
                   ));
    end
    oper_reads++;
    @(posedge clk);
  endtask

  // Check the status the register block reads back
  task automatic check_status(bit want_pending, bit want_running);
    // Pending stays set from the swap until time ahead reaches the change
    if (cfg.gcl_pending != (want_pending || (ahead_ns < swap_time))
        || cfg.gcl_running != want_running) begin
      report_error($sformatf(
                   "status pending %0b running %0b, expected %0b %0b",
                   cfg.gcl_pending,
                   cfg.gcl_running,
                   want_pending || (ahead_ns < swap_time),
                   want_running
                   ));
    end
  endtask

  function automatic longint pick_cycle(bit tiny);
    if (tiny) return longint'($urandom_range(1, 40));
    case ($urandom_range(
        0, 3
    ))
      0: return longint'($urandom_range(1_000, 5_000));
      1: return longint'($urandom_range(5_000, 50_000));
      2: return longint'($urandom_range(50_000, 250_000));
      default: return longint'($urandom_range(250_000, 1_000_000));
    endcase
  endfunction

  // Pick a base so that the cycle the change ends does not depend on when it becomes known
  function automatic longint pick_base(bit past, longint cycle, longint ext);
    int ep;
    longint base;
    longint change;
    longint now_ns;
    now_ns = ahead_ns;
    for (int attempt = 0; attempt < 64; attempt++) begin
      if (past)
        base = now_ns - longint'($urandom_range(0, 2_000_000)) * longint'($urandom_range(1, 1000));
      else base = now_ns + COMMIT_LEAD + longint'($urandom_range(0, 400_000));
      if (base < 0) base = 0;
      change = change_time_for(base, cycle, now_ns + 8 + COMMIT_LEAD);
      ep = pending ? epochs.size() - 2 : epochs.size() - 1;
      if (epochs[ep].admin) return base;
      if (final_start_for(
              ep, change, now_ns
          ) == final_start_for(
              ep, change, now_ns + KNOWN_LATE_NS
          ))
        return base;
    end
    return now_ns + 10_000_000;
  endfunction

  task automatic random_list(bit past, bit tiny, bit short_entries);
    longint cycle;
    longint ext;
    int len;
    cycle = pick_cycle(tiny);
    len   = $urandom_range(1, 128);
    if ($urandom_range(0, 3) == 0) len = $urandom_range(1, 4);
    ext = ($urandom_range(0, 1) == 0) ? 0 : longint'($urandom_range(0, int'(cycle)));
    load_list(cycle, ext, len, pick_base(past, cycle, ext), short_entries, short_entries);
  endtask

  // Scenarios

  task automatic run_basic();
    $display("%s: list with a base in the future", test_name);
    load_list(250_000, 0, 8, ahead_ns + 20_000, 1'b0, 1'b0);
    commit();
    wait_cycles(4);
    check_status(1'b1, 1'b0);
    wait_until_ns(pending_time + 2_000);
    check_status(1'b0, 1'b1);
    for (int i = 0; i < 10; i++) read_oper($urandom_range(0, 12));
    wait_until_ns(ahead_ns + 600_000);
    $display("%s: list with a base in the past", test_name);
    load_list(100_000, 0, 16, ahead_ns - 7_777_777, 1'b0, 1'b0);
    commit();
    wait_until_ns(pending_time + 250_000);
    for (int i = 0; i < 10; i++) read_oper($urandom_range(0, 20));
  endtask

  task automatic run_extension();
    $display("%s: changes with cycle-time extension", test_name);
    load_list(20_000, 15_000, 6, ahead_ns + 10_000, 1'b0, 1'b0);
    commit();
    wait_until_ns(pending_time + 30_000);
    for (int round = 0; round < rounds; round++) begin
      longint cycle;
      longint ext;
      cycle = pick_cycle(1'b0) / 8 + 2_000;
      ext   = longint'($urandom_range(0, 40_000));
      load_list(cycle, ext, $urandom_range(1, 40), pick_base($urandom_range(0, 1), cycle, ext),
                1'b0, 1'b0);
      commit();
      wait_change(longint'($urandom_range(1_000, 60_000)));
    end
  endtask

  task automatic run_cancel();
    $display("%s: cancel and replace", test_name);
    load_list(50_000, 0, 10, ahead_ns + 8_000, 1'b0, 1'b0);
    commit();
    wait_until_ns(pending_time + 100_000);
    for (int round = 0; round < rounds; round++) begin
      random_list($urandom_range(0, 1), 1'b0, 1'b0);
      commit();
      wait_cycles($urandom_range(1, 400));
      case ($urandom_range(
          0, 2
      ))
        0: begin
          admin_write();
          wait_cycles(8);
          check_status(pending, 1'b1);
        end
        1: begin
          random_list($urandom_range(0, 1), 1'b0, 1'b0);
          commit();
        end
        default: ;
      endcase
      if (pending) wait_change(longint'($urandom_range(100, 30_000)));
      else wait_cycles($urandom_range(10, 500));
      if (round % 4 == 3) commit_at_change();
    end
  endtask

  // Commit shortly before the lead time reaches a change, so that the commit waits for the swap
  task automatic commit_at_change();
    longint change;
    bit     after_swap;
    random_list(1'b0, 1'b0, 1'b0);
    commit();
    change = pending_time;
    // Let the engine finish reading the admin list before it is loaded again
    wait_cycles(500);
    random_list(1'b1, 1'b0, 1'b0);
    after_swap = ($urandom_range(0, 1) == 1);
    @(negedge clk);
    if (after_swap) begin
      // Commit after the swap but before time ahead reaches the change, where the reference is
      // taken from the change time as for a commit that waits
      while (hist_ns[cycle_count%HISTORY] + LEAD < change + 8) @(negedge clk);
    end else begin
      while (hist_ns[cycle_count%HISTORY] + LEAD + 12 < change) @(negedge clk);
    end
    cfg.gcl_commit = 1'b1;
    @(negedge clk);
    cfg.gcl_commit = 1'b0;
    last_change_cycle = cycle_count;
    if (after_swap) begin
      if (hist_ns[cycle_count%HISTORY] >= change) begin
        report_error("the commit after the swap came after time ahead reached the change");
      end
      if (dut.queued) report_error("a commit after the swap waited for it");
      $display("%s: commit at %0d after the swap of the change at %0d", test_name,
               hist_ns[cycle_count%HISTORY], change);
    end else if (!dut.queued) begin
      report_error("a commit right before the swap did not wait for it");
    end
    wait_cycles(4);
    check_status(1'b1, 1'b1);
    wait_change(longint'($urandom_range(100, 20_000)));
  endtask

  task automatic run_steps();
    $display("%s: steps forward and backward", test_name);
    load_list(40_000, 0, 12, ahead_ns + 8_000, 1'b0, 1'b0);
    commit();
    wait_until_ns(pending_time + 50_000);
    for (int round = 0; round < rounds; round++) begin
      case ($urandom_range(
          0, 3
      ))
        0: step(longint'($urandom_range(1, 200)));
        1: step(-longint'($urandom_range(1, 200)));
        2: step(longint'($urandom_range(1, 50_000_000)));
        default: step(-longint'($urandom_range(1, 50_000_000)));
      endcase
      wait_cycles(SETTLE_MAX + 10);
      if (settling) report_error("still settling after the bound");
      wait_cycles($urandom_range(10, 2_000));
      if ($urandom_range(0, 3) == 0) begin
        random_list($urandom_range(0, 1), 1'b0, 1'b0);
        commit();
        wait_change(2_000);
      end
    end
  endtask

  task automatic run_random();
    bit tiny;
    bit short_entries;
    $display("%s: random lists", test_name);
    for (int round = 0; round < rounds; round++) begin
      tiny = ($urandom_range(0, 7) == 0);
      short_entries = ($urandom_range(0, 2) == 0);
      incr_units = incr_for_ppm($urandom_range(0, 2000) - 1000);
      random_list($urandom_range(0, 1), tiny, short_entries);
      commit();
      if ($urandom_range(0, 4) == 0) begin
        wait_cycles($urandom_range(1, 300));
        random_list($urandom_range(0, 1), tiny, short_entries);
        commit();
      end
      wait_change(longint'($urandom_range(100, 60_000)));
      for (int i = 0; i < 2; i++) read_oper($urandom_range(0, 127));
      if ($urandom_range(0, 3) == 0) begin
        step(($urandom_range(0, 1) ? 1 : -1) * longint'($urandom_range(1, 3_000_000)));
        wait_cycles(SETTLE_MAX + $urandom_range(10, 600));
      end
    end
  endtask

  // Set the admin list entry by entry
  task automatic load_fixed(longint cycle, longint base, int len, logic [7:0] gates[$],
                            longint intervals[$]);
    load_list(cycle, 0, len, base, 1'b1, 1'b1);
    for (int i = 0; i < len; i++) begin
      admin_gates_list[i] = gates[i%gates.size()];
      admin_interval_list[i] = 32'(intervals[i%intervals.size()]);
    end
  endtask

  task automatic run_limits();
    $display("%s: longest cycle with every interval at its maximum", test_name);
    load_fixed(1_000_000_000, ahead_ns + 6_000, 128, '{8'h5A, 8'hA5}, '{64'hFFFF_FFFF});
    commit();
    wait_until_ns(pending_time + 2_000);
    check_status(1'b0, 1'b1);
    read_oper(0);
    read_oper(127);
    step(999_990_000);
    wait_cycles(2_000);

    // Lists at and just past the bounds the engine can follow, each refused or taken
    $display("%s: one nanosecond cycle with zero-length entries", test_name);
    load_fixed(1, ahead_ns - 123_456_789, 3, '{8'h0F, 8'hF0, 8'h3C}, '{0, 0, 5});
    commit_expecting(1'b1);

    $display("%s: zero-length closing entry inside a window", test_name);
    load_fixed(10_000, ahead_ns + 5_000, 4, '{8'hFF, 8'h00, 8'hFF, 8'h7E},
               '{3_000, 0, 4_000, 3_000});
    commit_expecting(1'b1);

    $display("%s: run of zero-length entries", test_name);
    load_fixed(10_000, ahead_ns + 5_000, 5, '{8'hFF, 8'h00, 8'h0F, 8'hFF, 8'h7E},
               '{3_000, 0, 0, 4_000, 3_000});
    commit_expecting(1'b1);

    $display("%s: entry one nanosecond shorter than the bound", test_name);
    load_fixed(1_000, ahead_ns + 5_000, 3, '{8'hF0, 8'h0F, 8'hFF}, '{400, MIN_ENTRY - 1, 1_000});
    commit_expecting(1'b1);

    $display("%s: cycle one nanosecond shorter than the bound", test_name);
    load_fixed(MIN_CYCLE - 1, ahead_ns + 5_000, 1, '{8'h5A}, '{MIN_CYCLE - 1});
    commit_expecting(1'b1);

    $display("%s: last executed entry cut to one nanosecond below the bound", test_name);
    load_fixed(2 * (MIN_ENTRY + 4) + MIN_ENTRY - 1, ahead_ns + 5_000, 4,
               '{8'hF0, 8'h0F, 8'hFF, 8'h00}, '{MIN_ENTRY + 4, MIN_ENTRY + 4, 100, 0});
    commit_expecting(1'b1);

    $display("%s: a refused list replaces a pending change", test_name);
    load_fixed(50_000, ahead_ns + 200_000, 2, '{8'hFF, 8'h0F}, '{20_000, 30_000});
    commit();
    wait_cycles(600);
    check_status(1'b1, 1'b1);
    load_fixed(50_000, ahead_ns + 200_000, 2, '{8'hFF, 8'h0F}, '{MIN_ENTRY - 1, 30_000});
    commit_expecting(1'b1);
    check_status(1'b0, 1'b1);

    $display("%s: shortest entries and cycle that are taken", test_name);
    load_fixed(MIN_CYCLE, ahead_ns + 6_000, 2, '{8'hC3, 8'h3C}, '{MIN_ENTRY, 64});
    commit_expecting(1'b0);
    wait_until_ns(pending_time + 3_000);
    load_fixed(3 * MIN_ENTRY, ahead_ns + 6_000, 4, '{8'h81, 8'h42, 8'h24, 8'h18},
               '{MIN_ENTRY, MIN_ENTRY, MIN_ENTRY, 0});
    commit_expecting(1'b0);
    wait_until_ns(pending_time + 3_000);

    $display("%s: zero-length last entry held to the cycle end", test_name);
    load_fixed(10_000, ahead_ns + 5_000, 2, '{8'h0F, 8'hF0}, '{5_000, 0});
    commit_expecting(1'b0);
    wait_until_ns(pending_time + 25_000);

    $display("%s: zero-length entries after the cycle end are not executed", test_name);
    load_fixed(10_000, ahead_ns + 5_000, 4, '{8'hFF, 8'h3C, 8'h00, 8'h00}, '{6_000, 4_000, 0, 0});
    commit_expecting(1'b0);
    wait_until_ns(pending_time + 40_000);

    $display("%s: base time at the last accepted second, then cancelled", test_name);
    load_fixed(250_000, ((64'd1 << 33) - 1) * NS_PER_SEC + 999_999_999, 2, '{8'hFF, 8'h01},
               '{100_000, 150_000});
    commit();
    wait_cycles(600);
    check_status(1'b1, 1'b1);
    admin_write();
    wait_cycles(4);
    check_status(1'b0, 1'b1);
    wait_cycles(1_000);
  endtask

  // Wait until a change has been made, or only until its refusal when the list is refused
  task automatic wait_change(longint extra);
    if (refusal_due) wait_cycles(REFUSE_MAX + 10);
    if (pending) wait_until_ns(pending_time + extra);
  endtask

  // Commit and wait until the refusal is due, checking whether it came
  task automatic commit_expecting(bit refused);
    int refusals_before;
    refusals_before = refusals;
    commit();
    wait_cycles(REFUSE_MAX + 8);
    if ((refusals != refusals_before) != refused) begin
      report_error($sformatf(
                   "list %s, expected it %s",
                   (refusals != refusals_before) ? "refused" : "taken",
                   refused ? "refused" : "taken"
                   ));
    end
    if (refused) check_status(1'b0, 1'b1);
  endtask

  // Cycle start of the list in force at or before t
  function automatic longint cycle_start_at(longint t);
    int e;
    e = epoch_at(t);
    return t - floor_mod(t - epochs[e].anchor, epochs[e].cycle);
  endfunction

  // Release a frame across a change, then cancel or replace the change shortly before it
  task automatic straddle_round(bit replace_it, longint lead);
    longint start;
    longint change;
    $display("%s: class 5 open to the change and past it, %s at %0d ns before it", test_name,
             replace_it ? "replace" : "cancel", lead);
    start = cycle_start_at(ahead_ns + 20_000) + 10_000;
    load_fixed(10_000, start + 5_000, 2, '{8'hFF, 8'hDF}, '{8_000, 2_000});
    commit();
    change = pending_time;
    wait_until_ns(change - lead);
    if (replace_it) begin
      load_fixed(10_000, ahead_ns + 6_000, 2, '{8'hDF, 8'hFF}, '{3_000, 7_000});
      commit();
    end else begin
      admin_write();
    end
    wait_cycles(4);
    check_status(pending || queued, 1'b1);
    if (replace_it && (dut.queued != queued)) report_error("queued commit differs from the model");
    wait_until_ns(change + 30_000);
    if (pending) wait_until_ns(pending_time + 30_000);
    // Put back the old list for the next round
    load_fixed(10_000, ahead_ns + 6_000, 2, '{8'hFF, 8'hDF}, '{5_100, 4_900});
    commit();
    wait_until_ns(pending_time + 20_000);
  endtask

  task automatic run_straddle();
    $display("%s: old list with class 5 open for 5.1 us of 10 us", test_name);
    load_fixed(10_000, ahead_ns + 6_000, 2, '{8'hFF, 8'hDF}, '{5_100, 4_900});
    commit();
    wait_until_ns(pending_time + 20_000);
    straddle_round(1'b0, 400);
    straddle_round(1'b1, 400);
    straddle_round(1'b0, 6_000);
    straddle_round(1'b1, 6_000);
    straddle_round(1'b0, 4_200);
    straddle_round(1'b0, 3_900);
    for (int round = 0; round < 3; round++) begin
      $display("%s: extension of 30 us moves the lock earlier", test_name);
      load_fixed(10_000, ahead_ns + 6_000, 2, '{8'hFF, 8'hDF}, '{5_100, 4_900});
      admin_ext = 30_000;
      cfg.gcl_admin_ext_ns <= 32'd30_000;
      @(posedge clk);
      commit();
      wait_until_ns(pending_time + 20_000);
      admin_ext = 0;
      cfg.gcl_admin_ext_ns <= '0;
      @(posedge clk);
      case (round)
        0: straddle_round(1'b0, 30_000);
        1: straddle_round(1'b1, 20_000);
        default: straddle_round(1'b0, 40_000);
      endcase
    end
  endtask

  task automatic set_admin_gates(logic [7:0] value);
    cfg.gcl_admin_gates <= value;
    @(posedge clk);
    admin_write();
  endtask

  task automatic run_nolist();
    $display("%s: no-list gate writes that open and close", test_name);
    set_admin_gates(8'hFF);
    wait_cycles(100);
    for (int round = 0; round < rounds; round++) begin
      case ($urandom_range(
          0, 3
      ))
        0: set_admin_gates(8'hDF);
        1: set_admin_gates(8'hFF);
        2: set_admin_gates(8'($urandom));
        default: set_admin_gates(admin_gates | 8'($urandom));
      endcase
      wait_cycles($urandom_range(20, 3_000));
    end
    $display("%s: a closing write, then a list before it takes effect", test_name);
    set_admin_gates(8'hFF);
    wait_cycles(2_000);
    set_admin_gates(8'h0F);
    wait_cycles(2_000);
    load_fixed(50_000, ahead_ns + 30_000, 4, '{8'hF0, 8'h0F}, '{10_000, 15_000});
    commit();
    wait_until_ns(pending_time + 100_000);
  endtask

  task automatic run_pending_window();
    $display("%s: class 6 always closed in the old list, open 20 us in the new one", test_name);
    load_fixed(100_000, ahead_ns + 6_000, 4, '{8'h3F, 8'hBF, 8'h7F, 8'h3F},
               '{20_000, 30_000, 200, 49_800});
    commit();
    wait_until_ns(pending_time + 20_000);
    for (int round = 0; round < 4; round++) begin
      load_fixed(100_000, ahead_ns + 100_000, 3, '{8'hC0, 8'h3F, 8'h80}, '{20_000, 60_000, 20_000});
      commit();
      wait_until_ns(pending_time - 10_000);
      if (round % 2 == 1) begin
        admin_write();
        wait_cycles(400);
      end else begin
        wait_until_ns(pending_time + 20_000);
      end
      load_fixed(100_000, ahead_ns + 6_000, 4, '{8'h3F, 8'hBF, 8'h7F, 8'h3F},
                 '{20_000, 30_000, 200, 49_800});
      commit();
      wait_until_ns(pending_time + 20_000);
    end
  endtask

  // Steps into the last entries of a long list, checked exactly from the end of settling
  task automatic run_settle();
    longint offset;
    longint target;
    logic [7:0] gates[$];
    longint intervals[$];
    exact_after_settle = 1'b1;
    for (int i = 0; i < 128; i++) begin
      gates.push_back(8'($urandom));
      intervals.push_back(longint'($urandom_range(600, 1_400)));
    end
    $display("%s: 128 entries of about 1 us", test_name);
    load_fixed(128_000, ahead_ns + 6_000, 128, gates, intervals);
    commit();
    wait_until_ns(pending_time + 300_000);
    for (int round = 0; round < rounds; round++) begin
      case (round % 3)
        0: incr_units = incr_for_ppm(-1000);
        1: incr_units = incr_for_ppm(1000);
        default: incr_units = incr_for_ppm(0);
      endcase
      // Land in entries 110 to 127, a whole number of cycles away
      target = longint'($urandom_range(110_000, 127_900));
      offset = floor_mod(ahead_ns + 1 - epochs[epoch_at(ahead_ns)].anchor, 128_000);
      target = target - offset + 128_000 * longint'($urandom_range(0, 40) - 20);
      step(target);
      wait_cycles(SETTLE_MAX + 200);
      if (settling) report_error("still settling after the bound");
      if (pending) wait_until_ns(pending_time + 300_000);
      else wait_cycles($urandom_range(500, 2_000));
    end
  endtask

  // Steps into a list of the shortest entries, where the catch-up takes longest
  task automatic run_settle_short();
    logic [7:0] gates[$];
    longint intervals[$];
    exact_after_settle = 1'b1;
    for (int i = 0; i < 128; i++) begin
      gates.push_back(8'($urandom));
      intervals.push_back(MIN_ENTRY);
    end
    $display("%s: 128 entries of %0d ns", test_name, MIN_ENTRY);
    load_fixed(128 * MIN_ENTRY, ahead_ns + 6_000, 128, gates, intervals);
    commit();
    wait_until_ns(pending_time + 20_000);
    for (int round = 0; round < rounds; round++) begin
      case (round % 3)
        0: incr_units = incr_for_ppm(1000);
        1: incr_units = incr_for_ppm(-1000);
        default: incr_units = incr_for_ppm(0);
      endcase
      step(($urandom_range(0, 1) ? 1 : -1) * longint'($urandom_range(1, 5_000_000)));
      wait_cycles(SETTLE_MAX);
      if (settling) report_error("still settling after the bound");
      wait_cycles($urandom_range(200, 1_500));
    end
    $display("%s: longest settling %0d cycles against the bound of %0d", test_name, settle_longest,
             SETTLE_MAX);
  endtask

  // Backward steps to before the first cycle of a list that started shortly after time zero, so
  // that the cycle boundary found lies before time zero
  task automatic run_early_step();
    longint first;
    longint cycle;
    longint target;
    int len;
    logic [7:0] gates[$];
    longint intervals[$];
    exact_after_settle = 1'b1;
    $display("%s: list of 25,047 ns from 10,695 ns, then a step from 12,723 to 9,441 ns",
             test_name);
    wait_until_ns(2_695);
    load_fixed(25_047, 10_695, 2, '{8'hDF, 8'h6D}, '{10_489, 14_558});
    commit();
    wait_until_ns(12_723 - LEAD);
    step(-3_282);
    wait_cycles(SETTLE_MAX + 10);
    if (settling) report_error("still settling after the bound");
    wait_cycles(2_000);
    for (int round = 0; round < rounds; round++) begin
      incr_units = incr_for_ppm($urandom_range(0, 2000) - 1000);
      step(longint'($urandom_range(200, 3_000)) - ahead_ns);
      wait_cycles(SETTLE_MAX + 10);
      if (settling) report_error("still settling after the bound");
      gates.delete();
      intervals.delete();
      len   = $urandom_range(1, 6);
      cycle = longint'($urandom_range(12_000, 60_000));
      for (int i = 0; i < len; i++) begin
        gates.push_back(8'($urandom));
        intervals.push_back(longint'($urandom_range(MIN_ENTRY, 2 * cycle / len)));
      end
      first = ahead_ns + longint'($urandom_range(6_000, 12_000));
      load_fixed(cycle, first, len, gates, intervals);
      commit();
      wait_change(longint'($urandom_range(100, 8_000)));
      target = longint'($urandom_range(100, int'(first - LEAD - 256 - 50)));
      $display("%s: cycle %0d from %0d, step back to %0d", test_name, cycle, first, target);
      step(target - ahead_ns);
      wait_cycles(SETTLE_MAX + 10);
      if (settling) report_error("still settling after the bound");
      wait_cycles($urandom_range(200, 2_000));
    end
  endtask

  // List changes a few nanoseconds after a cycle start of the old list, which leave a cut part
  // shorter than the lead time moves in a cycle
  task automatic run_short_cut();
    longint cut;
    longint change;
    $display("%s: old list of 2,046 ns with every gate open", test_name);
    load_fixed(2_046, ahead_ns + 6_000, 1, '{8'hFF}, '{2_046});
    commit();
    wait_until_ns(pending_time + 3_000);
    for (int round = 0; round < rounds; round++) begin
      case (round % 3)
        0: incr_units = incr_for_ppm(0);
        1: incr_units = incr_for_ppm(1000);
        default: incr_units = incr_for_ppm(-1000);
      endcase
      cut = (round % 4 == 0) ? 1 : longint'($urandom_range(1, (round % 4 == 3) ? 30 : 3));
      change = cycle_start_at(ahead_ns + 9_000) + 2_046 + cut;
      $display("%s: change %0d ns after a cycle start, at %0d", test_name, cut, change);
      load_fixed(1_754, change, 2, '{8'h21, 8'hDE}, '{770, 984});
      commit();
      if (pending_time != change) report_error("change time differs from the base time");
      wait_until_ns(change + 3_000);
      load_fixed(2_046, ahead_ns + 6_000, 1, '{8'hFF}, '{2_046});
      commit();
      wait_until_ns(pending_time + 3_000);
    end
  endtask

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "txsched_gcl";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20;
    if (!$value$plusargs("exact=%d", exact_checks)) exact_checks = 1'b1;
    if (!$value$plusargs("windows=%d", window_checks)) window_checks = 1'b1;
    // The simulator seeds the random numbers, +seed overrides it
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else seed = $urandom;

    errors = 0;
    exact_after_settle = 1'b0;
    settle_seen = 1'b0;
    settle_length = 0;
    settle_longest = 0;
    checks_safe = 0;
    checks_exact = 0;
    checks_open = 0;
    oper_reads = 0;
    cycle_count = 0;
    last_step_cycle = -100000;
    last_change_cycle = 0;
    step_request = 0;
    incr_units = longint'(INCR_NOMINAL);
    if (!$value$plusargs("start_ns=%d", start_ns)) begin
      start_ns = 1_700_000_000 * NS_PER_SEC + longint'($urandom_range(0, 999_999_999));
    end
    ahead_ns   = start_ns;
    ahead_frac = 0;
    for (int i = 0; i < HISTORY; i++) hist_ns[i] = ahead_ns;
    for (int i = 0; i < GCL_ENTRIES; i++) begin
      admin_gates_list[i] = '0;
      admin_interval_list[i] = '0;
    end
    admin_gates = 8'($urandom);
    pending = 1'b0;
    queued = 1'b0;
    admin_seen_model = '0;
    admin_force_model = '0;
    admin_due_model = 0;
    admin_write_cycle = -100000;
    build_cycle = -100000;
    model_change_cycle = -100000;
    for (int c = 0; c < NUM_CLASSES; c++) promised[c] = PAST;
    swap_time = PAST;
    restart_floor = PAST;
    refusal_due = 1'b0;
    queued_refused = 1'b0;
    refusals = 0;
    refusal_latest = 0;
    checks_opening = 0;
    model_version = 0;
    epochs.delete();
    begin
      epoch_t ep;
      ep.admin = 1'b1;
      ep.admin_gates = admin_gates;
      ep.t_start = PAST;
      ep.t_end = NEVER;
      ep.has_final = 1'b0;
      ep.calm = 1'b1;
      ep.n_exec = 0;
      ep.len = 0;
      epochs.push_back(ep);
    end

    cfg.gcl_admin_base     = '0;
    cfg.gcl_admin_cycle_ns = '0;
    cfg.gcl_admin_ext_ns   = '0;
    cfg.gcl_admin_len      = '0;
    cfg.gcl_admin_gates    = admin_gates;
    cfg.gcl_commit         = 1'b0;
    cfg.gcl_admin_write    = 1'b0;
    cfg.gcl_oper_rd_req    = 1'b0;
    cfg.gcl_oper_rd_index  = '0;
    ahead_stepped          = 1'b0;
    ahead_flat             = '{ns: FLAT_NS_W'(ahead_ns), frac: '0};

    rst_n                  = 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    $display("%s: scenario %s, seed %0d, %0d rounds", test_name, scenario, seed, rounds);
    check_status(1'b0, 1'b0);

    case (scenario)
      "basic":        run_basic();
      "extension":    run_extension();
      "cancel":       run_cancel();
      "steps":        run_steps();
      "random":       run_random();
      "limits":       run_limits();
      "straddle":     run_straddle();
      "nolist":       run_nolist();
      "window":       run_pending_window();
      "settle":       run_settle();
      "settle_short": run_settle_short();
      "early_step":   run_early_step();
      "short_cut":    run_short_cut();
      default:        report_error($sformatf("unknown scenario %s", scenario));
    endcase
    wait_cycles(200);

    $display("%s: %0d open-gate checks, %0d against the close, %0d exact, %0d operational reads",
             test_name, checks_open, checks_safe, checks_exact, oper_reads);
    $display("%s: %0d exact openings", test_name, checks_opening);
    $display("%s: longest settling %0d cycles", test_name, settle_longest);
    $display("%s: %0d lists refused, the latest %0d cycles after its commit", test_name, refusals,
             refusal_latest);
    if (refusal_due) report_error("a refusal was still due at the end");
    if (checks_safe == 0) report_error("no open gate was checked");
    if (exact_checks && checks_exact == 0) report_error("no exact check ran");
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
