// TX scheduler unit testbench

`timescale 1ns / 1ps

module tb_txsched;
  import ul_pkg::*;

  localparam realtime CLK_HALF = 1.28ns;
  localparam longint unsigned UNITS_PER_NS = 64'd1 << 32;
  localparam int unsigned PLAIN_OVERHEAD = FCS_BYTES + PREAMBLE_BYTES + GAP_BYTES;
  localparam int unsigned MACSEC_OVERHEAD = PLAIN_OVERHEAD + SECTAG_BYTES + ICV_BYTES;
  localparam int unsigned REFILL_CYCLES = 2;
  localparam int unsigned SFD_REPORT_DELAY = 1;
  localparam int unsigned HISTORY = 1 << 20;
  localparam int EXPECT_ANY = -1;
  localparam int EXPECT_SENT_OR_LATE = -2;
  localparam int EXPECT_SENT_OR_GATE = -3;
  localparam int unsigned RESUME_CYCLES = 10;
  localparam int unsigned HOLD_LIMIT = 650;
  localparam int unsigned RATE_DELAY = 4;
  localparam int unsigned SLEW_LEFT_MAX = (1 << SLEW_LEFT_W) - 1;

  // Engine delay behind the lead time, the lead, and the TOO_LONG margin of the release rules
  localparam int unsigned ENGINE_DELAY = ul_txsched_gcl_pkg::GCL_DELAY;
  localparam longint LEAD_NS = longint'(ul_txsched_gcl_pkg::LEAD_NS);
  localparam longint unsigned INCR_HIGH = 64'd11006111394;
  localparam int unsigned TOO_LONG_MARGIN_25G_NS = 4;
  localparam int unsigned TOO_LONG_MARGIN_10G_NS = 9;

  typedef enum int {
    ADJ_STEP,
    ADJ_RATE,
    ADJ_SLEW
  } adjust_e;

  typedef logic [95:0] flat_t;

  typedef struct {
    tx_frame_t frame;
    int        wanted;
    int        id;
  } tb_frame_t;

  typedef struct {
    int              id;
    int              cls;
    tx_frame_t       frame;
    int              wanted;
    logic            sent;
    logic [AN_W-1:0] an;
    logic [63:0]     pn;
    ptp_time_t       ts;
  } tb_cpl_t;

  logic clk;
  logic rst_n;

  ul_cfg_if cfg ();
  ul_time_if time_bus ();
  ul_head_if heads ();
  ul_rel_if release_bus ();
  ul_sfd_if sfd ();
  ul_txcpl_if tx_cpl ();
  ul_txpace_if pace ();

  ul_txsched dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg.txsched),
      .time_bus   (time_bus.sched),
      .heads      (heads.sched),
      .release_bus(release_bus.sched),
      .sfd        (sfd.sched),
      .tx_cpl     (tx_cpl.sched),
      .pace       (pace.user)
  );

  // Run settings
  string                    test_name;
  string                    run_name;
  int                       ppm;
  logic                     rate10;
  int                       cpl_ready_pct;
  int unsigned              seed;

  // Reference clock: time ahead of every cycle, time now is AHEAD_CYCLES behind it
  flat_t                    ahead_hist        [HISTORY];
  logic        [INCR_W-1:0] incr_hist         [HISTORY];
  logic        [INCR_W-1:0] incr_now;
  int                       cycle;
  int                       phase_offset;

  // Clock steps and slews
  int                       slew_period;
  logic                     slew_forward;
  longint                   slew_remaining;
  longint                   slew_total;
  logic                     step_armed;
  flat_t                    step_at;
  longint                   step_ns;

  // Adjustment hold as the clock sees it
  logic                     adj_busy;
  logic                     adj_raised;
  adjust_e                  adj_kind;
  longint                   adj_value;
  logic        [INCR_W-1:0] adj_incr;
  int                       adj_request_cycle;
  int                       hold_first        [      $];
  int                       hold_last         [      $];
  int                       last_end_ahead;
  int                       longest_hold;
  int                       adjust_count;
  int                       late_in_hold;
  int                       adjust_after_id;
  longint                   adjust_after_ns;
  int                       rate_changes;
  int                       command_cycle     [int];
  int                       settle_allowance;

  // Engine model, forced onto the gate-list outputs or loaded into the engine as a list
  typedef struct packed {
    logic [NUM_CLASSES-1:0] launch;
    logic [NUM_CLASSES-1:0] qbv;
    logic [NUM_CLASSES-1:0] allow;
    logic                   settling;
  } mode_t;

  logic                        engine_forced;
  logic                        gate_model_on;
  logic      [NUM_CLASSES-1:0] admin_gates        [GCL_ENTRIES];
  logic      [           31:0] admin_interval     [GCL_ENTRIES];
  int                          engine_lag;
  longint                      gate_base;
  longint                      gate_cycle;
  longint                      win_open           [NUM_CLASSES];
  longint                      win_close          [NUM_CLASSES];
  logic      [NUM_CLASSES-1:0] win_always;
  int                          settle_from;
  int                          settle_to;
  logic      [NUM_CLASSES-1:0] engine_open;
  logic      [  FLAT_NS_W-1:0] engine_opening     [NUM_CLASSES];
  logic      [  FLAT_NS_W-1:0] engine_close       [NUM_CLASSES];
  logic      [  FLAT_NS_W-1:0] engine_window      [NUM_CLASSES];
  logic                        engine_settling;
  mode_t                       mode_hist          [    HISTORY];
  int                          gate_checked;
  int                          end_id             [          $];
  int                          end_word           [          $];
  int                          end_lanes          [          $];
  longint                      end_finish         [          $];
  int                          count_gate;
  int                          count_too_long;
  logic                        exact_lead;
  logic                        slew_used;

  // Head model
  tb_frame_t                   queue              [NUM_CLASSES] [$];
  int                          refill_wait        [NUM_CLASSES];

  // Table change at a chosen cycle, and the last release seen
  int                          change_cycle;
  int                          change_sc;
  tx_sc_t                      change_sc_entry;
  int                          change_sa;
  tx_sa_t                      change_sa_entry;
  int                          last_release_cycle;
  tx_token_t                   last_token;

  // Completion expectations
  tb_cpl_t                     expected           [          $];
  int                          pn_pending;
  tb_cpl_t                     pn_rec;
  logic      [           63:0] pn_counter         [     TX_SAS];
  int                          ts_due             [          $];
  ptp_time_t                   ts_value           [          $];
  int                          sent_waiting_ts    [          $];

  // Results
  int                          frames_total;
  int                          frames_done;
  int                          errors;
  int                          count_sent;
  int                          count_late;
  int                          count_no_sa;
  int                          count_error;
  longint                      worst_error_units;
  longint                      bound_units;
  int                          wire_end_byte;

  // Clock
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = !clk;
  end

  function automatic logic [INCR_W-1:0] incr_for_ppm(int ppm_value);
    longint nominal;
    nominal = longint'(INCR_NOMINAL);
    return INCR_W'(nominal + (nominal * ppm_value) / 1000000);
  endfunction

  function automatic flat_t byte_time(logic [INCR_W-1:0] incr);
    if (rate10) begin
      return flat_t'((96'(incr) * 5) >> 4);
    end
    return flat_t'(incr >> 3);
  endfunction

  function automatic ptp_time_t to_ptp(flat_t value);
    ptp_time_t result;
    longint unsigned ns_total;
    ns_total = value[95:32];
    result.sec = SEC_W'(ns_total / 64'd1000000000);
    result.ns = NS_W'(ns_total % 64'd1000000000);
    result.frac = value[31:0];
    return result;
  endfunction

  function automatic flat_t frame_launch(tx_frame_t frame);
    return {frame.launch_time.ns, frame.launch_time.frac};
  endfunction

  function automatic int wire_bytes(tx_frame_t frame, logic with_sci);
    if (frame.macsec) begin
      return int'(frame.frame_len) + MACSEC_OVERHEAD + (with_sci ? SCI_BYTES : 0);
    end
    return int'(frame.frame_len) + PLAIN_OVERHEAD;
  endfunction

  function automatic logic phase_valid(int at_cycle);
    int phase_value;
    phase_value = (at_cycle + phase_offset) % PHASE10_MOD;
    return !rate10 || phase_value == 0 || phase_value == 2;
  endfunction

  // Index of a cycle's word among the words on the wire
  function automatic int word_index(int at_cycle);
    int position;
    if (!rate10) begin
      return at_cycle;
    end
    position = at_cycle + phase_offset;
    return (position / PHASE10_MOD) * 2 + (((position % PHASE10_MOD) >= 2) ? 1 : 0);
  endfunction

  // Queue one adjustment on the clock model
  task automatic request_adjust(adjust_e kind, longint value, logic [INCR_W-1:0] incr);
    adj_busy   = 1'b1;
    adj_raised = 1'b0;
    adj_kind   = kind;
    adj_value  = value;
    adj_incr   = incr;
  endtask

  // The grant must come only once the last released frame has ended at time ahead
  task automatic check_grant();
    int held;
    held = cycle - adj_request_cycle;
    if (held > longest_hold) begin
      longest_hold = held;
    end
    if (cycle <= last_end_ahead) begin
      $error("grant in cycle %0d, last released frame ends at time ahead of cycle %0d", cycle,
             last_end_ahead);
      errors++;
    end
  endtask

  // Change time ahead in cycle at and note the window in which decisions stop
  task automatic apply_adjust(int at);
    case (adj_kind)
      ADJ_STEP: begin
        if (adj_value >= 0) begin
          ahead_hist[at%HISTORY] = ahead_hist[at%HISTORY] + (flat_t'(adj_value) << 32);
        end else begin
          ahead_hist[at%HISTORY] = ahead_hist[at%HISTORY] - (flat_t'(-adj_value) << 32);
        end
      end
      ADJ_RATE: incr_now = adj_incr;
      default: begin
        slew_forward   = (adj_value > 0);
        slew_period    = (adj_value > 0) ? int'(adj_value) : int'(-adj_value);
        slew_used      = 1'b1;
        slew_remaining = slew_total;
        slew_total     = -1;
      end
    endcase
    hold_first.push_back(adj_request_cycle);
    hold_last.push_back(at);
    adj_busy = 1'b0;
    adjust_count++;
    if ($test$plusargs("trace")) begin
      $display("tb_txsched: adjustment %0d (%0d) requested in cycle %0d, applied in cycle %0d",
               adj_kind, adj_value, adj_request_cycle, at);
    end
  endtask

  // A rate change reaches time ahead a few cycles after its request, with no hold
  task automatic apply_rate(int at);
    if (!adj_raised) begin
      adj_raised = 1'b1;
      adj_request_cycle = at;
      return;
    end
    if (at - adj_request_cycle < int'(RATE_DELAY)) begin
      return;
    end
    incr_now = adj_incr;
    time_bus.ahead_changed <= 1'b1;
    adj_busy = 1'b0;
    adjust_count++;
    rate_changes++;
    if ($test$plusargs("trace")) begin
      $display("tb_txsched: rate change requested in cycle %0d, applied in cycle %0d",
               adj_request_cycle, at);
    end
  endtask

  // Decisions must stop from the request to RESUME cycles after the change
  function automatic logic in_hold(int decision_cycle);
    if (adj_busy && adj_raised && adj_kind != ADJ_RATE && decision_cycle >= adj_request_cycle) begin
      return 1'b1;
    end
    for (int i = hold_first.size() - 1; i >= 0 && i >= hold_first.size() - 4; i--) begin
      if (decision_cycle >= hold_first[i] && decision_cycle <= hold_last[i] + int'(RESUME_CYCLES)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A launch time whose slot fell while decisions were stopped may complete as late
  function automatic logic late_excused(flat_t launch);
    for (int i = 0; i < hold_first.size(); i++) begin
      flat_t low;
      flat_t high;
      int last;
      last = hold_last[i] + settle_allowance + int'(RESUME_CYCLES) - int'(SCHED_DEPTH) + 4;
      low  = ahead_hist[(hold_first[i]-int'(SCHED_DEPTH)-1)%HISTORY];

      // A window that reaches past this cycle ends at most at the time ahead of now
      high = ahead_hist[((last<cycle)?last : cycle)%HISTORY];
      if (launch + ns_to_flat(8) >= low && launch <= high + ns_to_flat(8)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Gate of class c at whole ns x: open flag and the window around x
  function automatic void gate_at(int c, longint x, output logic open, output longint start,
                                  output longint finish);
    longint position;
    open   = 1'b0;
    start  = 0;
    finish = 0;
    if (win_always[c]) begin
      open   = 1'b1;
      start  = 0;
      finish = 64'h7FFF_FFFF_FFFF_FFFF;
      return;
    end
    position = (x - gate_base) % gate_cycle;
    if (position >= win_open[c] && position < win_close[c]) begin
      open   = 1'b1;
      start  = x - position + win_open[c];
      finish = x - position + win_close[c];
    end
  endfunction

  // Report the engine would give for the lead time of cycle at, engine_lag cycles late
  task automatic drive_engine(int at);
    longint reference;
    reference = longint'(ahead_hist[(at-engine_lag)%HISTORY][95:32]) + LEAD_NS;
    engine_settling <= (at >= settle_from && at <= settle_to);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic   open;
      longint start;
      longint finish;
      gate_at(c, reference, open, start, finish);
      if (at >= settle_from && at <= settle_to) begin
        open = 1'b0;
      end
      engine_open[c]    <= open;
      engine_opening[c] <= FLAT_NS_W'(start);
      engine_close[c]   <= win_always[c] ? '1 : FLAT_NS_W'(finish);
      engine_window[c] <= win_always[c] ? '1 : FLAT_NS_W'(win_close[c] - win_open[c]);
    end
  endtask

  // Modes and forced inputs as the scheduler sees them in each cycle
  task automatic note_modes(int at);
    mode_t mode;
    mode.launch = cfg.launch_enable;
    mode.qbv = cfg.qbv_enable;
    mode.allow = dut.cbs_allow;
    mode.settling = engine_forced ? engine_settling : dut.gcl_settling;
    mode_hist[at%HISTORY] = mode;
  endtask

  // Checks of a command against the modes its decision used
  task automatic check_modes(int c);
    int    decision;
    mode_t sampled;
    decision = cycle - 1;
    sampled  = mode_hist[(decision-4)%HISTORY];
    if (sampled.qbv[c]) begin
      for (int back = 1; back <= 9; back++) begin
        if (mode_hist[(decision-back)%HISTORY].settling) begin
          $error("decision for Qbv class %0d in cycle %0d while the gate list settles", c,
                 decision);
          errors++;
          break;
        end
      end
    end
    if (heads.cmd_release && !(sampled.launch[c] && queue[c][0].frame.launch) &&
        !mode_hist[decision%HISTORY].allow[c]) begin
      $error("class %0d released in cycle %0d while its shaper holds it", c, decision);
      errors++;
    end
  endtask

  // Word cycle of a word on the wire, the inverse of word_index
  function automatic int word_cycle(int word);
    int position;
    if (!rate10) begin
      return word;
    end
    position = (word / 2) * PHASE10_MOD + ((word % 2 != 0) ? 2 : 0);
    return position - phase_offset;
  endfunction

  // Time now of a word cycle plus some byte times
  function automatic flat_t wire_time(int word_cycle_value, int lanes);
    return ahead_hist[(word_cycle_value-AHEAD_CYCLES)%HISTORY] +
        flat_t'(lanes) * byte_time(incr_hist[(word_cycle_value-AHEAD_CYCLES)%HISTORY]);
  endfunction

  // Every byte from /S/ to the end of the gap must lie in one open window
  task automatic check_gate_bytes(tb_cpl_t rec, logic lane4, int sfd_cycle, int start_byte,
                                  int end_byte);
    flat_t  first;
    flat_t  last;
    int     last_byte;
    logic   open;
    longint start;
    longint finish;
    if (!gate_model_on) begin
      return;
    end

    // Check every frame whose decision saw CTRL.QBV set, four cycles before the decision
    if (!mode_hist[(cycle-5)%HISTORY].qbv[rec.cls]) begin
      return;
    end
    if (lane4) begin
      first = wire_time(word_step(sfd_cycle, -1), 4);
    end else begin
      first = wire_time(sfd_cycle, 0);
    end
    if (8 * word_index(
            lane4 ? word_step(sfd_cycle, -1) : sfd_cycle
        ) + (lane4 ? 4 : 0) != start_byte) begin
      $error("frame %0d: /S/ byte %0d does not match its word", rec.id, start_byte);
      errors++;
    end
    last_byte = end_byte - 1;
    gate_at(rec.cls, longint'(first[95:32]), open, start, finish);
    gate_checked++;
    if (!open) begin
      $error("frame %0d (class %0d): /S/ at %0d.%0d ns while its gate is closed", rec.id, rec.cls,
             first[95:32], first[31:0]);
      errors++;
    end
    end_id.push_back(rec.id);
    end_word.push_back(word_cycle(last_byte / 8));
    end_lanes.push_back(last_byte % 8 + 1);
    end_finish.push_back(finish);
  endtask

  // Check the last byte once time ahead has reached its word
  task automatic check_gate_ends();
    while (end_word.size() > 0 && end_word[0] - int'(AHEAD_CYCLES) <= cycle) begin
      flat_t last;
      last = wire_time(end_word[0], end_lanes[0]);
      if (last > (flat_t'(end_finish[0]) << 32)) begin
        $error("frame %0d: gap ends at %0d.%0d ns, after its gate closes at %0d ns", end_id[0],
               last[95:32], last[31:0], end_finish[0]);
        errors++;
      end
      void'(end_id.pop_front());
      void'(end_word.pop_front());
      void'(end_lanes.pop_front());
      void'(end_finish.pop_front());
    end
  endtask

  // Drive every input of one cycle
  task automatic drive_cycle();
    int next;
    next = cycle + 1;
    ahead_hist[next%HISTORY] = ahead_hist[cycle%HISTORY] + flat_t'(incr_hist[cycle%HISTORY]);

    // Slew by single ns on some cycles, until its total has been added
    if (slew_period != 0 && next % slew_period == 0) begin
      if (slew_forward) begin
        ahead_hist[next%HISTORY] = ahead_hist[next%HISTORY] + (flat_t'(1) << 32);
      end else begin
        ahead_hist[next%HISTORY] = ahead_hist[next%HISTORY] - (flat_t'(1) << 32);
      end
      if (slew_remaining > 0) begin
        slew_remaining--;
        if (slew_remaining == 0) begin
          slew_period = 0;
        end
      end
    end

    // Ask for a step once time ahead reaches its point
    if (step_armed && !adj_busy && ahead_hist[cycle%HISTORY] >= step_at) begin
      step_armed = 1'b0;
      request_adjust(ADJ_STEP, step_ns, incr_now);
    end

    // Raise the request, then apply it to time ahead in the cycle after the grant
    time_bus.ahead_changed <= 1'b0;
    time_bus.ahead_stepped <= 1'b0;
    if (adj_busy && adj_kind == ADJ_RATE) begin
      apply_rate(next);
    end else if (adj_busy && !adj_raised) begin
      adj_raised = 1'b1;
      adj_request_cycle = next;
      time_bus.adj_pending <= 1'b1;
    end else if (adj_busy && time_bus.adj_clear) begin
      check_grant();
      apply_adjust(next);
      time_bus.adj_pending   <= 1'b0;
      time_bus.ahead_changed <= 1'b1;
      time_bus.ahead_stepped <= (adj_kind == ADJ_STEP);
    end else if (adj_busy && cycle - adj_request_cycle > int'(HOLD_LIMIT)) begin
      $error("adjustment requested in cycle %0d not granted after %0d cycles", adj_request_cycle,
             HOLD_LIMIT);
      errors++;
      adj_request_cycle = cycle;
    end
    time_bus.ahead_slewing <= (slew_period != 0) && slew_forward;
    if (slew_period == 0 || !slew_forward) begin
      time_bus.ahead_slew_left <= '0;
    end else if (slew_remaining < 0 || slew_remaining > longint'(SLEW_LEFT_MAX)) begin
      time_bus.ahead_slew_left <= SLEW_LEFT_W'(SLEW_LEFT_MAX);
    end else begin
      time_bus.ahead_slew_left <= SLEW_LEFT_W'(slew_remaining);
    end
    incr_hist[next%HISTORY] = incr_now;
    if (engine_forced) begin
      drive_engine(next);
    end
    time_bus.ahead_flat.ns   <= ahead_hist[next%HISTORY][95:32];
    time_bus.ahead_flat.frac <= ahead_hist[next%HISTORY][31:0];
    time_bus.ahead_incr      <= incr_now;
    if (next >= int'(AHEAD_CYCLES)) begin
      time_bus.now_flat.ns   <= ahead_hist[(next-AHEAD_CYCLES)%HISTORY][95:32];
      time_bus.now_flat.frac <= ahead_hist[(next-AHEAD_CYCLES)%HISTORY][31:0];
      time_bus.now_incr      <= incr_hist[(next-AHEAD_CYCLES)%HISTORY];
    end
    pace.phase   <= 3'((next + phase_offset) % PHASE10_MOD);
    pace.word_en <= phase_valid(next);
  endtask

  // Show heads as ul_txbuf would, wire length without the SCI
  task automatic drive_heads();
    logic [NUM_CLASSES-1:0] shown;
    shown = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (refill_wait[c] > 0) begin
        refill_wait[c]--;
      end else if (queue[c].size() > 0) begin
        tx_head_t head;
        shown[c]      = 1'b1;
        head.frame    = queue[c][0].frame;
        head.wire_len = WIRE_LEN_W'(wire_bytes(head.frame, 1'b0));
        heads.head[c] <= head;
      end
    end
    heads.head_valid <= shown;
  endtask

  // Apply a table change so that the active tables show it from change_cycle, and the tables of
  // the next cycle one cycle earlier
  task automatic apply_table_change();
    if (cycle + 2 == change_cycle) begin
      cfg.tx_sc_next[change_sc] <= change_sc_entry;
      if (change_sa >= 0) begin
        cfg.tx_sa_next[change_sa] <= change_sa_entry;
      end
    end
  endtask

  // Follow the tables of the next cycle with the active ones, as the register block does
  task automatic follow_tables();
    cfg.tx_sc <= cfg.tx_sc_next;
    cfg.tx_sa <= cfg.tx_sa_next;
  endtask

  // SFD time of a position, by word cycle and start lane
  function automatic flat_t position_time(int word_cycle, logic lane4);
    flat_t base;
    base = ahead_hist[(word_cycle-AHEAD_CYCLES)%HISTORY];
    return base + flat_t'(lane4 ? 3 : 7) * byte_time(incr_hist[(word_cycle-AHEAD_CYCLES)%HISTORY]);
  endfunction

  function automatic int word_step(int word_cycle, int direction);
    int step;
    step = word_cycle + direction;
    while (!phase_valid(
        step
    )) begin
      step = step + direction;
    end
    return step;
  endfunction

  // The chosen position must own the launch time: half way to each neighbour, upper half open
  task automatic check_nearest(int id, int word_cycle, logic lane4, flat_t chosen, flat_t launch);
    flat_t earlier;
    flat_t later;
    if (lane4) begin
      earlier = position_time(word_step(word_cycle, -1), 1'b0);
      later   = position_time(word_cycle, 1'b0);
    end else begin
      earlier = position_time(word_cycle, 1'b1);
      later   = position_time(word_step(word_cycle, 1), 1'b1);
    end
    // Leave out positions whose neighbour lies across a clock step
    if (earlier > chosen || later < chosen || chosen - earlier > flat_t'(4 * incr_now) ||
        later - chosen > flat_t'(4 * incr_now)) begin
      return;
    end
    if ({1'b0, launch, 1'b0} < {1'b0, earlier} + {1'b0, chosen} ||
        {1'b0, launch, 1'b0} >= {1'b0, chosen} + {1'b0, later}) begin
      $error("frame %0d: launch time is not owned by the position it was released at", id);
      errors++;
    end
  endtask

  // Record the wire position of a release and the time of its SFD
  task automatic observe_release();
    tx_token_t token;
    int        sfd_cycle;
    int        start_byte;
    int        sfd_lane;
    flat_t     sfd_time;
    flat_t     launch;
    longint    error_units;
    tb_cpl_t   rec;
    token              = release_bus.token;
    sfd_cycle          = cycle + int'(TX_LATENCY);
    last_release_cycle = cycle;
    last_token         = token;
    if (!phase_valid(sfd_cycle)) begin
      $error("release in cycle %0d puts the SFD word on an idle 10G cycle", cycle);
      errors++;
    end
    start_byte = 8 * word_index(sfd_cycle) - (token.lane4 ? 4 : 0);
    if (start_byte < wire_end_byte) begin
      $error("release in cycle %0d starts at byte %0d, wire busy until %0d", cycle, start_byte,
             wire_end_byte);
      errors++;
    end
    rec = expected[$];
    if (rec.id == adjust_after_id) begin
      request_adjust(ADJ_STEP, adjust_after_ns, incr_now);
    end
    wire_end_byte  = start_byte + wire_bytes(rec.frame, token.include_sci);
    last_end_ahead = word_cycle((wire_end_byte - 1) / 8) - int'(AHEAD_CYCLES) + 3;
    check_gate_bytes(rec, token.lane4, sfd_cycle, start_byte, wire_end_byte);

    // Every SC and SA setting of the token is the one of the active tables in the release cycle
    if (rec.frame.macsec) begin
      tx_sc_t sc_entry;
      tx_sa_t sa_entry;
      sc_entry = cfg.tx_sc[token.sc];
      sa_entry = cfg.tx_sa[{token.sc, sc_entry.encoding_an}];
      if (token.sc != rec.frame.sc[TX_SC_W-1:0] || token.an != sc_entry.encoding_an ||
          token.include_sci != sc_entry.include_sci ||
          token.end_station != sc_entry.end_station || token.scb != sc_entry.scb ||
          token.confidentiality != sc_entry.confidentiality ||
          token.offset != sc_entry.offset || token.sci != sc_entry.sci ||
          token.suite != sa_entry.suite) begin
        $error("frame %0d: token settings differ from the SC table of the release cycle", rec.id);
        errors++;
      end
      if (!sc_entry.enable || !sa_entry.in_use ||
          cfg.tx_sa_exhausted[{token.sc, sc_entry.encoding_an}]) begin
        $error("frame %0d: released without a usable SA in the release cycle", rec.id);
        errors++;
      end
    end

    // SFD time by the definition: time now of the SFD word plus the lane
    sfd_lane = token.lane4 ? 3 : 7;
    sfd_time = ahead_hist[(sfd_cycle-AHEAD_CYCLES)%HISTORY] +
        flat_t'(sfd_lane) * byte_time(incr_hist[(sfd_cycle-AHEAD_CYCLES)%HISTORY]);
    ts_due.push_back(sfd_cycle + SFD_REPORT_DELAY);
    ts_value.push_back(to_ptp(sfd_time));
    expected[$].ts = to_ptp(sfd_time);
    if (mode_hist[(cycle-5)%HISTORY].launch[rec.cls] && rec.frame.launch) begin
      launch = frame_launch(rec.frame);
      check_nearest(rec.id, sfd_cycle, token.lane4, sfd_time, launch);
      error_units = (sfd_time >= launch) ? longint'(sfd_time - launch) :
          -longint'(launch - sfd_time);
      if (error_units < 0) begin
        error_units = -error_units;
      end
      if (error_units > worst_error_units) begin
        worst_error_units = error_units;
      end
      if (error_units > bound_units) begin
        $error("frame %0d: SFD %0.4f ns from its launch time, bound %0.4f ns", rec.id,
               real'(error_units) / real'(UNITS_PER_NS), real'(bound_units) / real'(UNITS_PER_NS));
        errors++;
      end
    end
  endtask

  // Take the command, pop the head and note what its completion must carry
  task automatic observe_command();
    int      c;
    tb_cpl_t rec;
    c = int'(heads.cmd_class);
    if ($test$plusargs("trace"))
      $display(
          "%0d: cmd class %0d release %0d lane4 %0d desc %0d launch %0d slot %0d",
          cycle,
          c,
          heads.cmd_release,
          heads.cmd_lane4,
          heads.head[c].frame.desc_index,
          heads.head[c].frame.launch_time.ns,
          ahead_hist[(cycle-7)%HISTORY][95:32]
      );
    if (queue[c].size() == 0) begin
      $error("command for class %0d with an empty queue", c);
      errors++;
      return;
    end
    if (in_hold(cycle - 1)) begin
      $error("decision in cycle %0d while a clock adjustment holds the scheduler", cycle - 1);
      errors++;
    end
    check_modes(c);
    rec.id     = queue[c][0].id;
    rec.cls    = c;
    rec.frame  = queue[c][0].frame;
    rec.wanted = queue[c][0].wanted;
    rec.sent   = heads.cmd_release;
    rec.an     = release_bus.token.an;
    rec.pn     = '0;
    rec.ts     = '0;
    void'(queue[c].pop_front());
    refill_wait[c] = REFILL_CYCLES;
    command_cycle[rec.id] = cycle;
    expected.push_back(rec);
    if (heads.cmd_release) begin
      observe_release();
      pn_pending = expected.size() - 1;
    end
  endtask

  // PN one cycle later release, counted per SA
  task automatic drive_pn();
    release_bus.pn_valid <= 1'b0;
    if (release_bus.valid && release_bus.token.macsec) begin
      tx_token_t token;
      logic [63:0] value;
      token = release_bus.token;
      value = pn_counter[{token.sc, token.an}];
      pn_counter[{token.sc, token.an}] = value + 1;
      release_bus.pn_valid <= 1'b1;
      release_bus.pn       <= value;
      expected[$].pn = value;
    end
  endtask

  // SFD timestamps from the model of the MAC
  task automatic drive_sfd();
    sfd.valid   <= 1'b0;
    sfd.preempt <= 1'b0;
    if (ts_due.size() > 0 && ts_due[0] == cycle + 1) begin
      sfd.valid     <= 1'b1;
      sfd.timestamp <= ts_value[0];
      void'(ts_due.pop_front());
      void'(ts_value.pop_front());
    end
  endtask

  // Compare each completion with the decision it belongs to
  task automatic check_completion();
    tb_cpl_t rec;
    tx_cpl_t got;
    int      status;
    got = tx_cpl.rec;
    if (expected.size() == 0) begin
      $error("completion with nothing expected");
      errors++;
      return;
    end
    rec = expected.pop_front();
    status = int'(got.status);
    frames_done++;
    if (frames_done % 50 == 0) begin
      $display("tb_txsched: %0d of %0d frames completed at cycle %0d", frames_done, frames_total,
               cycle);
    end
    if (got.ring != 8'(rec.cls) || got.desc_index != rec.frame.desc_index ||
        got.cookie != rec.frame.cookie || got.sc != 8'(rec.frame.sc)) begin
      $error("frame %0d: completion fields differ (ring %0d desc %0d)", rec.id, got.ring,
             got.desc_index);
      errors++;
    end
    if (status == int'(TX_ST_GATE)) begin
      count_gate++;
    end
    if (status == int'(TX_ST_TOO_LONG)) begin
      count_too_long++;
    end
    if (rec.sent) begin
      count_sent++;
      if (status != int'(TX_ST_OK) || got.pn != rec.pn || got.an != 8'(rec.an) ||
          got.ts_sec != 64'(rec.ts.sec) || got.ts_ns != 32'(rec.ts.ns) ||
          got.ts_frac != rec.ts.frac) begin
        $error("frame %0d: sent frame completes with status %0d pn %0d ts %0d.%09d", rec.id,
               status, got.pn, got.ts_sec, got.ts_ns);
        errors++;
      end
    end else begin
      if (status == int'(TX_ST_LATE)) begin
        count_late++;
      end else if (status == int'(TX_ST_NO_SA)) begin
        count_no_sa++;
      end else begin
        count_error++;
      end
      if (status == int'(TX_ST_OK) || got.pn != '0 || got.ts_sec != '0) begin
        $error("frame %0d: discarded frame completes as status %0d with pn or timestamp", rec.id,
               status);
        errors++;
      end
    end
    if (status == int'(TX_ST_LATE) && rec.wanted != int'(TX_ST_LATE) && rec.frame.launch &&
        late_excused(
            frame_launch(rec.frame)
        )) begin
      late_in_hold++;
    end else if (rec.wanted >= 0 && rec.wanted != status) begin
      $error("frame %0d (class %0d): status %0d, expected %0d", rec.id, rec.cls, status,
             rec.wanted);
      errors++;
    end
    if (rec.wanted == EXPECT_SENT_OR_GATE && status != int'(TX_ST_OK) &&
        status != int'(TX_ST_GATE)) begin
      $error("frame %0d: status %0d, expected sent or gate", rec.id, status);
      errors++;
    end
    if (rec.wanted == EXPECT_SENT_OR_LATE && status != int'(TX_ST_OK) &&
        status != int'(TX_ST_LATE)) begin
      $error("frame %0d: status %0d, expected sent or late", rec.id, status);
      errors++;
    end
  endtask

  // One loop per clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (heads.cmd_valid) begin
        observe_command();
      end
      if (tx_cpl.valid && tx_cpl.ready) begin
        check_completion();
      end
      drive_pn();
      drive_sfd();
    end
    note_modes(cycle);
    apply_table_change();
    follow_tables();
    check_gate_ends();
    drive_cycle();
    drive_heads();
    tx_cpl.ready <= ($urandom_range(99) < cpl_ready_pct);
    cycle = cycle + 1;
  end

  // Watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) begin
      limit = 400000;
    end
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles, %0d of %0d frames completed", limit, frames_done,
           frames_total);
  end

  // Stimulus helpers
  function automatic flat_t now_ahead();
    return ahead_hist[cycle%HISTORY];
  endfunction

  function automatic tx_frame_t make_frame(int len, int sc, logic macsec, logic launch, flat_t at,
                                           int index);
    tx_frame_t frame;
    frame                  = '0;
    frame.status           = TX_ST_OK;
    frame.frame_len        = FRAME_LEN_W'(len);
    frame.sc               = TX_SC_W'(sc);
    frame.macsec           = macsec;
    frame.launch           = launch;
    frame.launch_time.ns   = at[95:32];
    frame.launch_time.frac = at[31:0];
    frame.cookie           = 16'(index * 7 + 3);
    frame.desc_index       = 16'(index);
    return frame;
  endfunction

  task automatic post(int cls, tx_frame_t frame, int expect_status);
    tb_frame_t entry;
    entry.frame  = frame;
    entry.wanted = expect_status;
    entry.id     = frames_total;
    frames_total++;
    queue[cls].push_back(entry);
  endtask

  function automatic flat_t ns_to_flat(longint ns_value);
    return flat_t'(ns_value) << 32;
  endfunction

  function automatic flat_t random_fraction();
    return flat_t'($urandom());
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained();
    int busy;
    busy = 1;
    while (busy) begin
      @(posedge clk);
      busy = (frames_done != frames_total) || (end_word.size() != 0);
    end
    wait_cycles(20);
  endtask

  // Launch-time frames between grid points, one later another
  task automatic run_launch(int count);
    flat_t at;
    at = now_ahead() + ns_to_flat(3000);
    for (int i = 0; i < count; i++) begin
      int cls;
      int len;
      cls = 4 + (i % 4);
      len = $urandom_range(60, 400);
      at  = at + ns_to_flat($urandom_range(400, 1500)) + random_fraction();
      post(cls, make_frame(len, cls, 1'b0, 1'b1, at, i), int'(TX_ST_OK));
      while (at > now_ahead() + ns_to_flat(
          8000
      )) begin
        @(posedge clk);
      end
    end
  endtask

  // Launch times on, next to and half way between positions
  task automatic run_grid(int count);
    int     target;
    flat_t  spot;
    flat_t  bt;
    longint offset;
    bt = byte_time(incr_now);
    target = cycle + 1500;
    for (int i = 0; i < count; i++) begin
      target = target + 200 + $urandom_range(0, 7);
      while (!phase_valid(
          target
      )) begin
        target++;
      end
      spot = ahead_hist[cycle % HISTORY] + flat_t'(target - AHEAD_CYCLES - cycle) * flat_t'(incr_now) +
          flat_t'((i % 2) ? 3 : 7) * bt;
      case ((i / 2) % 9)
        0: offset = 0;
        1: offset = 1;
        2: offset = -1;
        3: offset = 2 * longint'(bt);
        4: offset = 2 * longint'(bt) - 1;
        5: offset = -2 * longint'(bt);
        6: offset = -2 * longint'(bt) - 1;
        7: offset = longint'(0.92 * real'(UNITS_PER_NS));
        default: offset = -longint'(0.08 * real'(UNITS_PER_NS));
      endcase
      spot = spot + flat_t'(offset);
      post(4 + (i % 4), make_frame(64, 0, 1'b0, 1'b1, spot, i), int'(TX_ST_OK));
      while (target > cycle + 1000) begin
        @(posedge clk);
      end
    end
    wait_drained();
  endtask

  // Clock steps of both signs while launch-time frames are pending
  task automatic run_step(int count);
    flat_t at;
    int    steps;
    steps = 0;
    at = now_ahead() + ns_to_flat(3000);
    for (int i = 0; i < count; i++) begin
      int cls;
      int wanted;
      at = at + ns_to_flat($urandom_range(100, 400)) + random_fraction();
      cls = 4 + (i % 4);
      wanted = int'(TX_ST_OK);
      if (step_armed && at + ns_to_flat(400) >= step_at) begin
        wanted = EXPECT_SENT_OR_LATE;
      end
      post(cls, make_frame(64, cls, 1'b0, 1'b1, at, i), wanted);

      // Arm the next step, with a frame that a forward step jumps over
      if (i % 12 == 6 && !step_armed) begin
        step_at    = at + ns_to_flat(300);
        step_ns    = (steps % 2 == 0) ? 40 : -40;
        step_armed = 1'b1;
        steps++;
        at = step_at + ns_to_flat(20);
        post(4 + ((i + 1) % 4), make_frame(64, 0, 1'b0, 1'b1, at, 100 + i),
             (step_ns > 0) ? int'(TX_ST_LATE) : int'(TX_ST_OK));
        at = at + ns_to_flat(200);
      end
      while (at > now_ahead() + ns_to_flat(
          4000
      )) begin
        @(posedge clk);
      end
    end
    wait_drained();
  endtask

  // Slews of single ns, forward then backward, under launch-time traffic
  task automatic run_slew(int count);
    request_adjust(ADJ_SLEW, 7, incr_now);
    run_launch(count / 2);
    wait_drained();
    request_adjust(ADJ_SLEW, -5, incr_now);
    run_launch(count - count / 2);
    slew_period = 0;
    if (count_late != 0) begin
      $error("%0d launch-time frames late during slews", count_late);
      errors++;
    end
  endtask

  // Rate changes between -1000, 0 and +1000 ppm under launch-time traffic
  task automatic run_rate(int count);
    flat_t at;
    int    rate_index;
    at = now_ahead() + ns_to_flat(3000);
    rate_index = 0;
    for (int i = 0; i < count; i++) begin
      int cls;
      cls = 4 + (i % 4);
      at  = at + ns_to_flat($urandom_range(200, 900)) + random_fraction();
      post(cls, make_frame($urandom_range(60, 200), cls, 1'b0, 1'b1, at, i), int'(TX_ST_OK));
      while (at > now_ahead() + ns_to_flat(
          5000
      )) begin
        @(posedge clk);
        if (cycle % 700 == 0 && !adj_busy) begin
          rate_index = (rate_index + 1) % 3;
          request_adjust(ADJ_RATE, 0, incr_for_ppm((rate_index - 1) * 1000));
        end
      end
    end
    wait_drained();
  endtask

  // Frames whose launch time has passed, and one whose position a long frame holds
  task automatic run_late();
    flat_t at;
    post(5, make_frame(100, 5, 1'b0, 1'b1, now_ahead() - ns_to_flat(50), 0), int'(TX_ST_LATE));
    post(5, make_frame(100, 5, 1'b0, 1'b1, now_ahead() + ns_to_flat(10), 1), int'(TX_ST_LATE));
    post(5, make_frame(100, 5, 1'b0, 1'b1, now_ahead() + ns_to_flat(3000), 2), int'(TX_ST_OK));
    wait_drained();
    at = now_ahead() + ns_to_flat(3000) + random_fraction();
    post(6, make_frame(1500, 6, 1'b0, 1'b1, at, 3), int'(TX_ST_OK));
    post(4, make_frame(100, 4, 1'b0, 1'b1, at + ns_to_flat(100), 4), int'(TX_ST_LATE));
    post(7, make_frame(100, 7, 1'b0, 1'b1, at + ns_to_flat(200), 5), int'(TX_ST_LATE));
    post(4, make_frame(100, 4, 1'b0, 1'b1, at + ns_to_flat(2000), 6), int'(TX_ST_OK));
    wait_drained();
    if (count_late != 4) begin
      $error("%0d late completions, expected 4", count_late);
      errors++;
    end
  endtask

  // MACsec frames without a usable SA, and error records, mixed with good frames
  task automatic run_no_sa();
    cfg.tx_sa_next[4*1+0].in_use <= 1'b0;
    cfg.tx_sc_next[2].enable <= 1'b0;
    cfg.tx_sa_exhausted[4*3+0] <= 1'b1;
    for (int i = 0; i < 24; i++) begin
      int        cls;
      int        sc;
      tx_frame_t frame;
      int        expect_status;
      cls = i % 8;
      sc = i % 5;
      frame = make_frame($urandom_range(60, 600), sc, 1'b1, 1'b0, '0, i);
      expect_status = (sc == 1 || sc == 2 || sc == 3) ? int'(TX_ST_NO_SA) : int'(TX_ST_OK);
      if (i % 7 == 3) begin
        frame.status = (i % 2 == 0) ? TX_ST_BUS_ERROR : TX_ST_DESC_ERROR;
        frame.frame_len = '0;
        expect_status = int'(frame.status);
      end
      post(cls, frame, expect_status);
    end
    wait_drained();
    cfg.tx_sa_next[4*1+0].in_use <= 1'b1;
    cfg.tx_sc_next[2].enable <= 1'b1;
    cfg.tx_sa_exhausted <= '0;
  endtask

  // Error records whose descriptor SC lies above 7, between good frames. The completion carries
  // the whole SC byte of the descriptor.
  task automatic run_desc_error_sc();
    for (int i = 0; i < 40; i++) begin
      int        cls;
      tx_frame_t frame;
      int        expect_status;
      cls = i % 8;
      frame = make_frame($urandom_range(60, 600), i % TX_SCS, 1'b1, 1'b0, '0, i);
      expect_status = int'(TX_ST_OK);
      if (i % 3 != 0) begin
        frame.status = TX_ST_DESC_ERROR;
        frame.frame_len = '0;
        frame.sc = (i % 5 == 1) ? 8'd9 : (i % 5 == 2) ? 8'd255 : 8'($urandom_range(TX_SCS, 255));
        expect_status = int'(TX_ST_DESC_ERROR);
      end
      post(cls, frame, expect_status);
    end
    wait_drained();
  endtask

  // Best-effort traffic on four classes with launch-time frames behind it
  task automatic run_barrier(int launch_count);
    flat_t at;
    int    next_id;
    next_id = 1000;
    at = now_ahead() + ns_to_flat(4000);
    for (int i = 0; i < launch_count; i++) begin
      int cls;
      cls = 4 + (i % 3);
      at = at + ns_to_flat(rate10 ? $urandom_range(2500, 4000) : $urandom_range(900, 1800)) +
          random_fraction();
      post(cls, make_frame($urandom_range(60, 200), cls, 1'b1, 1'b1, at, i), int'(TX_ST_OK));
      while (at > now_ahead() + ns_to_flat(
          rate10 ? 12000 : 6000
      )) begin
        for (int c = 0; c < 4; c++) begin
          if (queue[c].size() < 3) begin
            post(c, make_frame($urandom_range(60, 1500), c, c[0], 1'b0, '0, next_id),
                 int'(TX_ST_OK));
            next_id++;
          end
        end
        @(posedge clk);
      end
    end
    wait_drained();
    if (count_late != 0) begin
      $error("%0d launch-time frames late behind best-effort traffic", count_late);
      errors++;
    end
  endtask

  // Toggle SCI inclusion of an SC while its frames are queued
  task automatic run_sectag();
    flat_t at;
    for (int i = 0; i < 40; i++) begin
      post(3, make_frame($urandom_range(60, 300), 2, 1'b1, 1'b0, '0, 2000 + i), int'(TX_ST_OK));
    end
    at = now_ahead() + ns_to_flat(3000);
    for (int i = 0; i < 8; i++) begin
      at = at + ns_to_flat($urandom_range(800, 1500)) + random_fraction();
      post(6, make_frame($urandom_range(60, 300), 2, 1'b1, 1'b1, at, 3000 + i), int'(TX_ST_OK));
    end
    while (frames_done != frames_total) begin
      wait_cycles($urandom_range(3, 40));
      cfg.tx_sc_next[2].include_sci <= !cfg.tx_sc_next[2].include_sci;
    end
    wait_drained();
    if (count_late != 0) begin
      $error("%0d launch-time frames late across SecTAG form changes", count_late);
      errors++;
    end
  endtask

  // Commit an SC or SA change at each cycle around the release of a launch-time frame. The
  // frame must carry every setting of the active tables in its release cycle r, or complete as
  // NO_SA when its SA is not usable there. In the last two cases the gate of the class closes between the end
  // bounds of the two SecTAG forms, so only the frame without the SCI passes the gate check.
  task automatic run_sc_moment();
    typedef enum int {
      CASE_FORM_ES,
      CASE_FORM_OFFSET,
      CASE_AN,
      CASE_SA_OUT,
      CASE_SC_OFF,
      CASE_GATE_DROP_SCI,
      CASE_GATE_ADD_SCI,
      CASE_COUNT
    } moment_case_e;
    int trials;
    trials = 0;
    win_always = '1;
    gate_model_on = 1'b1;
    force_engine();
    for (int kind = 0; kind < int'(CASE_COUNT); kind++) begin
      for (int offset = -8; offset <= 1; offset++) begin
        tx_sc_t    old_sc;
        tx_sc_t    new_sc;
        tx_sa_t    new_sa;
        int        release_at;
        int        sfd_cycle;
        flat_t     launch;
        logic      use_new;
        logic      unusable;
        int        expect_status;
        int        done_before;
        logic      gated;
        logic      fits;
        tx_frame_t frame;

        // Old settings of SC 2, AN 0 and AN 1 in use
        old_sc                 = '0;
        old_sc.enable          = 1'b1;
        old_sc.encoding_an     = 2'd0;
        old_sc.include_sci     = 1'b1;
        old_sc.confidentiality = 1'b1;
        old_sc.offset          = OFFSET_50;
        old_sc.sci             = 64'h0011_2233_4455_0002;
        new_sc                 = old_sc;
        change_sa              = -1;
        new_sa                 = '0;
        unique case (moment_case_e'(kind))
          CASE_FORM_ES: begin
            new_sc.include_sci = 1'b0;
            new_sc.end_station = 1'b1;
          end
          CASE_FORM_OFFSET: begin
            new_sc.include_sci = 1'b0;
            new_sc.offset      = OFFSET_30;
          end
          CASE_AN:            new_sc.encoding_an = 2'd1;
          CASE_SA_OUT: begin
            change_sa     = 4 * 2;
            new_sa.in_use = 1'b0;
            new_sa.suite  = SUITE_GCM_AES_256;
          end
          CASE_SC_OFF:        new_sc.enable = 1'b0;
          CASE_GATE_DROP_SCI: new_sc.include_sci = 1'b0;
          default: begin
            old_sc.include_sci = 1'b0;
            new_sc.include_sci = 1'b1;
          end
        endcase
        gated = (kind == int'(CASE_GATE_DROP_SCI) || kind == int'(CASE_GATE_ADD_SCI));
        cfg.qbv_enable <= gated ? 8'h20 : 8'h00;
        cfg.tx_sc_next[2] <= old_sc;
        cfg.tx_sa_next[4*2+0] <= '{in_use: 1'b1, suite: SUITE_GCM_AES_128};
        cfg.tx_sa_next[4*2+1] <= '{in_use: 1'b1, suite: SUITE_XPN_128};
        wait_cycles(4);

        // Place the launch time on the lane-0 position of a release cycle well ahead
        release_at = cycle + 400;
        while (!phase_valid(
            release_at + int'(TX_LATENCY)
        )) begin
          release_at++;
        end
        sfd_cycle = release_at + int'(TX_LATENCY);
        launch = ahead_hist[cycle%HISTORY] +
            flat_t'(sfd_cycle - int'(AHEAD_CYCLES) - cycle) * flat_t'(incr_now) +
            flat_t'(7) * byte_time(incr_now);
        frame = make_frame(gated ? 200 : 60 + 4 * trials, 2, 1'b1, 1'b1, launch, 5000 + trials);

        // Close the gate at the first whole ns at or after the end bound without the SCI
        if (gated) begin
          flat_t  end_bound;
          longint close_ns;
          end_bound = launch - flat_t'(7) * byte_time(incr_now) +
              span_bound(wire_bytes(frame, 1'b0));
          close_ns = longint'((end_bound + (flat_t'(1) << 32) - 1) >> 32);
          gate_cycle = 100000;
          win_open[5] = 0;
          win_close[5] = 50000;
          gate_base = close_ns - win_close[5];
          win_always = 8'hDF;
        end else begin
          win_always = '1;
        end
        change_sc = 2;
        change_sc_entry = new_sc;
        change_sa_entry = new_sa;
        change_cycle = release_at + offset;
        use_new = (offset <= 0);
        unusable = use_new && (kind == int'(CASE_SA_OUT) || kind == int'(CASE_SC_OFF));
        fits = !gated || !(use_new ? new_sc.include_sci : old_sc.include_sci);
        expect_status = unusable ? int'(TX_ST_NO_SA) : (fits ? int'(TX_ST_OK) : int'(TX_ST_GATE));
        last_release_cycle = -1;
        done_before = frames_done;
        post(5, frame, expect_status);
        wait_drained();
        trials++;

        if (frames_done != done_before + 1) begin
          $error("moment case %0d offset %0d: frame did not complete", kind, offset);
          errors++;
        end else if (!unusable && fits) begin
          tx_sc_t want;
          want = use_new ? new_sc : old_sc;
          if (last_release_cycle != release_at) begin
            $error("moment case %0d offset %0d: released in cycle %0d, planned %0d", kind, offset,
                   last_release_cycle, release_at);
            errors++;
          end
          if (last_token.include_sci != want.include_sci || last_token.an != want.encoding_an ||
              last_token.end_station != want.end_station || last_token.offset != want.offset) begin
            $error(
                "moment case %0d offset %0d: token SCI %0d ES %0d AN %0d offset %0d, expected the %s settings",
                kind, offset, last_token.include_sci, last_token.end_station, last_token.an,
                last_token.offset, use_new ? "new" : "old");
            errors++;
          end
          if (last_token.include_sci && last_token.end_station) begin
            $error("moment case %0d offset %0d: token has both SC and ES set", kind, offset);
            errors++;
          end
        end
        $display("tb_txsched: moment case %0d, change seen %0d cycles from the release, %s%s",
                 kind, offset, unusable ? "no SA" : (use_new ? "new settings" : "old settings"),
                 fits ? "" : ", gate");

        // Restore the defaults of SC 2 and its SAs
        change_cycle = -1;
        old_sc = '0;
        old_sc.enable = 1'b1;
        cfg.tx_sc_next[2] <= old_sc;
        cfg.tx_sa_next[4*2+0] <= '{in_use: 1'b1, suite: SUITE_GCM_AES_128};
        cfg.tx_sa_next[4*2+1] <= '{in_use: 1'b1, suite: SUITE_GCM_AES_128};
        wait_cycles(4);
      end
    end
    if (count_no_sa != 18 || count_gate != 10) begin
      $error("%0d NO_SA and %0d GATE completions, expected 18 and 10", count_no_sa, count_gate);
      errors++;
    end
    cfg.qbv_enable <= '0;
  endtask

  // Hold completions back until the queue fills, then let them go
  task automatic run_backpressure();
    int saved;
    saved = cpl_ready_pct;
    cpl_ready_pct = 0;
    for (int i = 0; i < 40; i++) begin
      post(i % 8, make_frame($urandom_range(60, 200), i % 8, 1'b0, 1'b0, '0, 4000 + i),
           int'(TX_ST_OK));
    end
    wait_cycles(2000);
    if (frames_total - queue_total() > 16) begin
      $error("%0d frames left their queues while 16 completions were held",
             frames_total - queue_total());
      errors++;
    end
    cpl_ready_pct = saved;
    wait_drained();
  endtask

  // Hold the engine outputs to the testbench model
  task automatic force_engine();
    engine_forced = 1'b1;
    force dut.gcl_gate_open = engine_open;
    force dut.gcl_settling = engine_settling;
    force dut.gcl_open_ns[0] = engine_opening[0];
    force dut.gcl_open_ns[1] = engine_opening[1];
    force dut.gcl_open_ns[2] = engine_opening[2];
    force dut.gcl_open_ns[3] = engine_opening[3];
    force dut.gcl_open_ns[4] = engine_opening[4];
    force dut.gcl_open_ns[5] = engine_opening[5];
    force dut.gcl_open_ns[6] = engine_opening[6];
    force dut.gcl_open_ns[7] = engine_opening[7];
    force dut.gcl_close_ns[0] = engine_close[0];
    force dut.gcl_close_ns[1] = engine_close[1];
    force dut.gcl_close_ns[2] = engine_close[2];
    force dut.gcl_close_ns[3] = engine_close[3];
    force dut.gcl_close_ns[4] = engine_close[4];
    force dut.gcl_close_ns[5] = engine_close[5];
    force dut.gcl_close_ns[6] = engine_close[6];
    force dut.gcl_close_ns[7] = engine_close[7];
    force dut.gcl_window_max[0] = engine_window[0];
    force dut.gcl_window_max[1] = engine_window[1];
    force dut.gcl_window_max[2] = engine_window[2];
    force dut.gcl_window_max[3] = engine_window[3];
    force dut.gcl_window_max[4] = engine_window[4];
    force dut.gcl_window_max[5] = engine_window[5];
    force dut.gcl_window_max[6] = engine_window[6];
    force dut.gcl_window_max[7] = engine_window[7];
  endtask

  // Span bound of a frame in 2^-32 ns, without a slew
  function automatic flat_t span_bound(int bytes);
    longint positions;
    positions = longint'((bytes + 3) / 4);
    if (rate10) begin
      return flat_t'(positions) * flat_t'(64'd13757639245) + flat_t'(64'd5503055698);
    end
    return flat_t'(positions) * flat_t'(64'd5503055699);
  endfunction

  // Distance after an opening within which the rules leave the outcome open: none with the
  // engine at its delay, the cycles of a later report otherwise, and 13 ns while slews run
  function automatic longint open_lead_ns(int delay);
    longint lead;
    lead = (delay > int'(ENGINE_DELAY)) ? longint'(delay - int'(ENGINE_DELAY)) * 3 + 1 : 0;
    return slew_used ? lead + 13 : lead;
  endfunction

  function automatic longint too_long_margin_ns();
    return longint'(rate10 ? TOO_LONG_MARGIN_10G_NS : TOO_LONG_MARGIN_25G_NS);
  endfunction

  function automatic logic too_long_for(int c, int bytes);
    flat_t span;
    if (win_always[c]) begin
      return 1'b0;
    end
    span = span_bound(bytes);
    return longint'(span[95:32]) + too_long_margin_ns() > win_close[c] - win_open[c];
  endfunction

  // Distance after an opening from which every launch time belongs to a position whose /S/ is at
  // or after it: one increment and a byte time at 25G, three increments and a byte time at 10G,
  // at +1000 ppm, and a nanosecond more for each increment while a slew runs
  function automatic flat_t launch_clear_distance();
    flat_t distance;
    distance = flat_t'(INCR_HIGH) * (rate10 ? 3 : 1) + byte_time(INCR_HIGH);
    if (slew_used) distance += ns_to_flat(rate10 ? 3 : 1);
    return distance;
  endfunction

  // Outcome of a Qbv launch-time frame, or either outcome where the rules leave a margin. The
  // slot time T lies at most 8 ns before the launch time. The first position whose /S/ is at or
  // after an opening owns no launch time less than 1.5 ns (25G) or 3 ns (10G) after it, so a
  // launch time before that, or before the opening, always completes as GATE.
  function automatic int expect_launch(int c, int bytes, flat_t launch);
    logic   open;
    longint start;
    longint finish;
    flat_t  span;
    flat_t  lead;
    flat_t  near;
    if (too_long_for(c, bytes)) begin
      return int'(TX_ST_TOO_LONG);
    end
    span = span_bound(bytes);
    gate_at(c, longint'(launch[95:32]), open, start, finish);
    if (!open) begin
      return int'(TX_ST_GATE);
    end
    near = rate10 ? ns_to_flat(3) : ns_to_flat(1) + (ns_to_flat(1) >> 1);
    if (launch < (flat_t'(start) << 32) + near) begin
      return int'(TX_ST_GATE);
    end
    lead = ns_to_flat(open_lead_ns(engine_lag)) + launch_clear_distance();
    if (launch - ns_to_flat(8) + span > (flat_t'(finish) << 32)) begin
      return int'(TX_ST_GATE);
    end
    if (launch + span <= (flat_t'(finish) << 32) && launch >= (flat_t'(start) << 32) + lead) begin
      return int'(TX_ST_OK);
    end
    return EXPECT_SENT_OR_GATE;
  endfunction

  // One window per class in a cycle, class 0 without Qbv and class 1 always open
  task automatic setup_gates();
    longint scale;
    scale = rate10 ? 2 : 1;
    gate_cycle = 6000 * scale;
    gate_base = longint'(now_ahead() >> 32) - 1234;
    win_always = 8'h03;
    win_open[2] = 2000 * scale;
    win_close[2] = 5000 * scale;
    win_open[3] = 0;
    win_close[3] = 3000 * scale;
    win_open[4] = 4500 * scale;
    win_close[4] = 5900 * scale;
    win_open[5] = 3000 * scale;
    win_close[5] = 3400 * scale;
    win_open[6] = 1000 * scale;
    win_close[6] = 4000 * scale;
    win_open[7] = 0;
    win_close[7] = 2500 * scale;
    cfg.qbv_enable <= 8'hFE;
    gate_model_on = 1'b1;
    if (!$test$plusargs("engine")) begin
      force_engine();
    end else begin
      commit_list();
    end
    wait_cycles(20);
  endtask

  // Load the same windows into the engine as a list and wait until it runs
  task automatic commit_list();
    longint bounds [$];
    longint first;
    flat_t  base;
    int     length;
    bounds.push_back(0);
    bounds.push_back(gate_cycle);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!win_always[c]) begin
        bounds.push_back(win_open[c]);
        bounds.push_back(win_close[c]);
      end
    end
    bounds.sort();
    length = 0;
    for (int i = 0; i + 1 < bounds.size(); i++) begin
      if (bounds[i+1] != bounds[i]) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          admin_gates[length][c] = win_always[c] ||
              (bounds[i] >= win_open[c] && bounds[i] < win_close[c]);
        end
        admin_interval[length] = 32'(bounds[i+1] - bounds[i]);
        length++;
      end
    end
    engine_lag = 12;
    first = longint'(now_ahead() >> 32) + 30000 - gate_base;
    base = flat_t'(gate_base + (first / gate_cycle + 1) * gate_cycle) << 32;
    cfg.gcl_admin_base <= to_ptp(base);
    cfg.gcl_admin_cycle_ns <= 32'(gate_cycle);
    cfg.gcl_admin_ext_ns <= '0;
    cfg.gcl_admin_len <= (GCL_INDEX_W + 1)'(length);
    cfg.gcl_admin_gates <= win_always;
    wait_cycles(2);
    cfg.gcl_commit <= 1'b1;
    @(posedge clk);
    cfg.gcl_commit <= 1'b0;
    $display("tb_txsched: list of %0d entries committed, base %0d ns", length, base[95:32]);
    while (now_ahead() < base + ns_to_flat(
        200
    )) begin
      @(posedge clk);
    end
    if (!cfg.gcl_running) begin
      $error("the engine does not run the committed list");
      errors++;
    end
  endtask

  // Admin list read port of the register block, one cycle of latency
  always @(posedge clk) begin
    cfg.gcl_rd_gates    <= admin_gates[cfg.gcl_rd_index];
    cfg.gcl_rd_interval <= admin_interval[cfg.gcl_rd_index];
  end

  // Launch-time frames across the windows, best-effort frames that wait for theirs
  task automatic run_gate(int count);
    flat_t at;
    flat_t previous_span;
    int    next_id;
    setup_gates();
    next_id = 7000;
    previous_span = '0;
    at = now_ahead() + ns_to_flat(3000);
    for (int i = 0; i < count; i++) begin
      int cls;
      int len;
      int bytes;
      cls = 4 + (i % 4);
      len = (cls == 5 && i % 3 == 0) ? $urandom_range(900, 1996) : $urandom_range(60, 700);
      bytes = len + int'(PLAIN_OVERHEAD);
      at = at + previous_span + ns_to_flat($urandom_range(60, 900)) + random_fraction();
      previous_span = span_bound(bytes);

      // Every other frame ends within 30 ns of its window's close
      if (i % 2 == 1 && !win_always[cls]) begin
        longint earliest;
        longint periods;
        flat_t  finish;
        earliest = longint'((at + previous_span) >> 32) - gate_base - win_close[cls];
        periods = (earliest + gate_cycle - 1) / gate_cycle;
        finish = flat_t'(gate_base + periods * gate_cycle + win_close[cls]) << 32;
        at = finish - previous_span + ns_to_flat($urandom_range(0, 60)) - ns_to_flat(30) +
            random_fraction();
      end
      post(cls, make_frame(len, cls, 1'b0, 1'b1, at, i), expect_launch(cls, bytes, at));
      if (i % 4 == 0) begin
        for (int c = 0; c < 4; c++) begin
          int be_len;
          be_len = $urandom_range(60, 1500);
          post(c, make_frame(be_len, c, 1'b0, 1'b0, '0, next_id), int'(TX_ST_OK));
          next_id++;
        end
      end
      while (at > now_ahead() + ns_to_flat(
          rate10 ? 12000 : 6000
      )) begin
        @(posedge clk);
      end
    end
    wait_drained();
    if (count_gate == 0 || count_too_long == 0) begin
      $error("%0d GATE and %0d TOO_LONG completions, expected some of each", count_gate,
             count_too_long);
      errors++;
    end
    $display("tb_txsched: %0d releases checked against the gates", gate_checked);
  endtask

  // Launch-time frames on the always-open Qbv class, whose close lies beyond the compare width
  task automatic run_gate_always(int count);
    flat_t at;
    setup_gates();
    cfg.launch_enable <= 8'hF2;
    wait_cycles(2);
    at = now_ahead() + ns_to_flat(3000);
    for (int i = 0; i < count; i++) begin
      int len;
      len = $urandom_range(60, 1500);

      // Space the launch times so that they fall on both halves of the 2^18 ns close window
      at  = at + ns_to_flat($urandom_range(20_000, 90_000)) + random_fraction();
      post(1, make_frame(len, 1, 1'b0, 1'b1, at, i), expect_launch(1, len + int'(PLAIN_OVERHEAD), at
           ));
      while (at > now_ahead() + ns_to_flat(
          rate10 ? 12000 : 6000
      )) begin
        @(posedge clk);
      end
    end
    wait_drained();
    $display("tb_txsched: %0d launch-time frames on the always-open class", count);
  endtask

  // Frames due while the list settles wait, then complete as late; other classes go on
  task automatic run_settle();
    flat_t at;
    int    sent_before;
    setup_gates();
    win_always = 8'hFF;
    cfg.qbv_enable <= 8'hF0;
    cfg.launch_enable <= 8'hFF;
    at = now_ahead() + ns_to_flat(3000);
    settle_from = cycle + 1500;
    settle_to = cycle + 1500 + 400;
    for (int i = 0; i < 24; i++) begin
      int    cls;
      int    wanted;
      flat_t settle_start;
      flat_t settle_end;
      cls = 4 + (i % 4);
      at = at + ns_to_flat($urandom_range(100, 250)) + random_fraction();
      settle_start = ahead_hist[cycle%HISTORY] + flat_t'(settle_from - cycle) * flat_t'(incr_now);
      settle_end = settle_start + flat_t'(settle_to - settle_from) * flat_t'(incr_now);
      wanted = int'(TX_ST_OK);
      if (at + ns_to_flat(30) >= settle_start && at <= settle_end + ns_to_flat(40)) begin
        wanted = EXPECT_SENT_OR_LATE;
      end
      if (at >= settle_start + ns_to_flat(10) && at + ns_to_flat(10) <= settle_end) begin
        wanted = int'(TX_ST_LATE);
      end
      post(cls, make_frame(64, cls, 1'b0, 1'b1, at, i), wanted);
    end

    // Launch-time frames of classes without Qbv go on while the list settles
    at = ahead_hist[cycle%HISTORY] + flat_t'(settle_from + 40 - cycle) * flat_t'(incr_now);
    for (int i = 0; i < 6; i++) begin
      at = at + ns_to_flat($urandom_range(120, 160)) + random_fraction();
      post(2 + (i % 2), make_frame(64, 2, 1'b0, 1'b1, at, 8100 + i), int'(TX_ST_OK));
    end
    while (cycle < settle_from) begin
      @(posedge clk);
    end
    for (int i = 0; i < 20; i++) begin
      post(0, make_frame($urandom_range(60, 300), 0, 1'b0, 1'b0, '0, 8000 + i), int'(TX_ST_OK));
    end
    sent_before = count_sent;
    while (cycle < settle_to + 40) begin
      @(posedge clk);
    end
    if (count_sent < sent_before + 6) begin
      $error("%0d frames of classes without Qbv left during the settling, expected 6 or more",
             count_sent - sent_before);
      errors++;
    end
    wait_drained();
  endtask

  // Shapers on a best-effort class and on a launch-time class, at a tenth of the line each
  task automatic run_shaper(int count);
    flat_t at;
    int    held_cycles;
    cfg.cbs_class[0] = 3'd2;
    cfg.cbs_class[1] = 3'd6;
    for (int s = 0; s < 2; s++) begin
      cfg.cbs_idle_slope[s] = rate10 ? 32'd20972 : 32'd52429;
      cfg.cbs_send_slope[s] = rate10 ? 32'd188744 : 32'd471859;
      cfg.cbs_hi_credit[s]  = 32'd3000;
      cfg.cbs_lo_credit[s]  = -32'sd3000;
    end
    cfg.cbs_enable <= 8'h44;
    wait_cycles(10);
    at = now_ahead() + ns_to_flat(3000);
    for (int i = 0; i < count; i++) begin
      post(i % 3, make_frame($urandom_range(60, 600), i % 8, 1'b1, 1'b0, '0, 9000 + i),
           int'(TX_ST_OK));
      if (i % 3 == 0) begin
        at = at + ns_to_flat($urandom_range(600, 1500)) + random_fraction();
        post(6, make_frame($urandom_range(60, 300), 6, 1'b0, 1'b1, at, 9500 + i), int'(TX_ST_OK));
      end
    end
    held_cycles = 0;
    while (frames_done != frames_total) begin
      @(posedge clk);
      if (heads.head_valid[2] && !dut.cbs_allow[2]) begin
        held_cycles++;
      end
    end
    wait_drained();
    cfg.cbs_enable <= '0;
    $display("tb_txsched: class 2 held by its shaper for %0d cycles", held_cycles);
    if (held_cycles == 0) begin
      $error("the shaper never held class 2");
      errors++;
    end
  endtask

  // Adjustments of every kind under launch-time and long best-effort traffic
  task automatic run_hold(int count);
    flat_t at;
    int    next_id;
    int    next_adjust;
    next_id = 9000;

    // Ask for an adjustment just after the longest frame has been released
    adjust_after_id = frames_total;
    post(0, make_frame(int'(FRAME_MAX), 1, 1'b1, 1'b0, '0, next_id), int'(TX_ST_OK));
    next_id++;
    wait_drained();
    while (adj_busy) begin
      @(posedge clk);
    end
    if (longest_hold < (rate10 ? 620 : 240)) begin
      $error("hold behind the longest frame lasted %0d cycles", longest_hold);
      errors++;
    end
    $display("tb_txsched: hold behind a %0d-byte frame took %0d cycles", FRAME_MAX, longest_hold);

    // With the engine running a list, steps also re-derive its position
    if ($test$plusargs("engine")) begin
      setup_gates();
      settle_allowance = 100;
    end

    next_adjust = cycle + 800;
    at = now_ahead() + ns_to_flat(3000);
    for (int i = 0; i < count; i++) begin
      int cls;
      int len;
      int wanted;
      cls = 4 + (i % 4);
      len = $urandom_range(60, 200);
      at = at + ns_to_flat($urandom_range(300, 1200)) + random_fraction();
      wanted = gate_model_on ? expect_launch(cls, len + int'(PLAIN_OVERHEAD), at) : int'(TX_ST_OK);
      post(cls, make_frame(len, cls, 1'b0, 1'b1, at, i), wanted);
      while (at > now_ahead() + ns_to_flat(
          rate10 ? 12000 : 6000
      )) begin
        for (int c = 0; c < 3; c++) begin
          if (queue[c].size() < 2) begin
            post(c, make_frame($urandom_range(60, 1996), c, 1'b1, 1'b0, '0, next_id),
                 int'(TX_ST_OK));
            next_id++;
          end
        end
        if (cycle >= next_adjust && !adj_busy) begin
          case ($urandom_range(
              0, 3
          ))
            0: request_adjust(ADJ_STEP, longint'($urandom_range(10, 2000)), incr_now);
            1: request_adjust(ADJ_STEP, -longint'($urandom_range(10, 2000)), incr_now);
            2: request_adjust(ADJ_RATE, 0, incr_for_ppm($urandom_range(0, 2000) - 1000));
            default: request_adjust(ADJ_SLEW, $urandom_range(0, 1) ? 6 : -6, incr_now);
          endcase
          next_adjust = cycle + $urandom_range(600, 2500);
        end
        if (slew_period != 0 && $urandom_range(0, 999) == 0) begin
          slew_period = 0;
        end
        @(posedge clk);
      end
    end
    wait_drained();
    if (adjust_count < 3) begin
      $error("only %0d adjustments were applied", adjust_count);
      errors++;
    end
  endtask

  // A forward step over launch-time frames of a gated and an ungated class
  task automatic run_jump();
    flat_t write_now;
    int    write_cycle;
    setup_gates();
    win_always = 8'hBF;
    cfg.qbv_enable <= 8'h40;
    cfg.launch_enable <= 8'hC0;
    write_cycle = cycle + 2000;
    write_now = ahead_hist[cycle%HISTORY] + flat_t'(write_cycle - cycle - int'(AHEAD_CYCLES)) *
        flat_t'(incr_now);
    for (int k = 0; k < 7; k++) begin
      longint offset;
      offset = 160 + 300 * k;
      post(6, make_frame(120, 6, 1'b0, 1'b1, write_now + ns_to_flat(offset), k),
           (offset < 1150) ? int'(TX_ST_LATE) : EXPECT_ANY);
      post(7, make_frame(120, 7, 1'b0, 1'b1, write_now + ns_to_flat(offset + 150), 10 + k),
           (offset + 150 < 1150) ? int'(TX_ST_LATE) : int'(TX_ST_OK));
    end
    while (cycle < write_cycle + 6) begin
      @(posedge clk);
    end
    request_adjust(ADJ_STEP, 1000, incr_now);
    wait_drained();
  endtask

  // Launch and Qbv enables of two classes flip while their frames are queued
  task automatic run_modes(int count);
    flat_t at;
    setup_gates();
    at = now_ahead() + ns_to_flat(3000);
    for (int i = 0; i < count; i++) begin
      int cls;
      cls = (i % 2 == 0) ? 6 : 2;
      at  = at + ns_to_flat($urandom_range(300, 900)) + random_fraction();
      post(cls, make_frame($urandom_range(60, 400), cls, 1'b0, $urandom_range(0, 3) != 0, at, i),
           EXPECT_ANY);
      if (i % 3 == 0) begin
        post(0, make_frame($urandom_range(60, 400), 0, 1'b0, 1'b0, '0, 9800 + i), int'(TX_ST_OK));
      end
      while (at > now_ahead() + ns_to_flat(
          rate10 ? 12000 : 6000
      )) begin
        @(posedge clk);
        if ($urandom_range(0, 199) == 0) begin
          cfg.launch_enable[6] <= !cfg.launch_enable[6];
          cfg.launch_enable[2] <= !cfg.launch_enable[2];
        end
        if ($urandom_range(0, 149) == 0) begin
          cfg.qbv_enable[6] <= !cfg.qbv_enable[6];
          cfg.qbv_enable[2] <= !cfg.qbv_enable[2];
        end
      end
    end
    wait_drained();
  endtask

  // Rate changes that reach time ahead just before launch positions, with gates on
  task automatic run_servo(int count);
    flat_t at;
    int    rate_index;
    int    next_id;
    setup_gates();
    next_id = 9700;
    rate_index = 0;
    at = now_ahead() + ns_to_flat(3000);
    for (int i = 0; i < count; i++) begin
      int cls;
      int len;
      cls = 4 + (i % 4);
      len = $urandom_range(60, 300);
      at  = at + ns_to_flat($urandom_range(300, 900)) + random_fraction();
      post(cls, make_frame(len, cls, 1'b0, 1'b1, at, i), expect_launch(
           cls, len + int'(PLAIN_OVERHEAD), at));
      if (i % 3 == 0) begin
        post(i % 4, make_frame($urandom_range(60, 1000), i % 4, 1'b0, 1'b0, '0, next_id),
             int'(TX_ST_OK));
        next_id++;
      end

      // Change the rate a few cycles before the decision for this launch time
      while (now_ahead() + ns_to_flat(
          longint'($urandom_range(0, 12))
      ) < at) begin
        @(posedge clk);
      end
      if (!adj_busy) begin
        rate_index = (rate_index + 1) % 3;
        request_adjust(ADJ_RATE, 0, incr_for_ppm((rate_index - 1) * 1000));
      end
    end
    wait_drained();
    $display("tb_txsched: %0d rate changes next to launch positions", rate_changes);
    if (count_late != 0) begin
      $error("%0d launch-time frames late across rate changes", count_late);
      errors++;
    end
  endtask

  // Release latency of a best-effort frame posted on an idle wire
  task automatic check_prompt(int cls, int index, int limit);
    int id;
    int posted;
    id = frames_total;
    posted = cycle;
    post(cls, make_frame(100, cls, 1'b0, 1'b0, '0, index), int'(TX_ST_OK));
    while (!command_cycle.exists(
        id
    ) && cycle < posted + 4 * limit) begin
      @(posedge clk);
    end
    if (!command_cycle.exists(id) || command_cycle[id] > posted + limit) begin
      $error("frame %0d posted in cycle %0d on an idle wire is not released within %0d cycles", id,
             posted, limit);
      errors++;
    end
  endtask

  // Steps of a millisecond back and forward behind the longest frame
  task automatic run_step_back();
    longint sizes[2] = '{-1000000, 1000000};
    for (int k = 0; k < 2; k++) begin
      flat_t at;
      int    granted;

      // Step as soon as the longest frame has been released, then post behind it
      adjust_after_id = frames_total;
      adjust_after_ns = sizes[k];
      post(0, make_frame(int'(FRAME_MAX), 1, 1'b1, 1'b0, '0, 9900 + k), int'(TX_ST_OK));
      while (adj_busy || adjust_count == 0 || hold_last.size() < 2 * k + 1) begin
        @(posedge clk);
      end
      wait_drained();
      $display("tb_txsched: step of %0d ns applied", sizes[k]);

      // Frames on the idle wire must go at once, launch-time frames at their positions
      wait_cycles(400);
      check_prompt(1, 9910 + k, 40);
      at = now_ahead() + ns_to_flat(2000);
      for (int i = 0; i < 6; i++) begin
        at = at + ns_to_flat($urandom_range(200, 600)) + random_fraction();
        post(4 + (i % 4), make_frame(100, 4, 1'b0, 1'b1, at, 9920 + 10 * k + i), int'(TX_ST_OK));
      end
      wait_drained();

      // The next held adjustment is granted on the idle wire at once
      granted = adjust_count;
      request_adjust(ADJ_SLEW, (k == 0) ? 9 : -9, incr_now);
      wait_cycles(40);
      if (adjust_count == granted) begin
        $error("held adjustment after a step of %0d ns not granted on an idle wire", sizes[k]);
        errors++;
      end
      slew_period = 0;
    end
  endtask

  // A slow slew must not keep a long frame out of a window it fits
  task automatic run_slew_slow();
    longint scale;
    longint window;
    int     slow_id;
    int     start;
    int     limit;
    setup_gates();
    scale = rate10 ? 2 : 1;
    window = rate10 ? 1800 : 800;
    win_open[5] = 3000 * scale;
    win_close[5] = 3000 * scale + window;
    cfg.launch_enable <= 8'h00;

    // One nanosecond over a million cycles
    slew_total = 1;
    request_adjust(ADJ_SLEW, 1000000, incr_now);
    while (adj_busy) begin
      @(posedge clk);
    end
    slow_id = frames_total;
    for (int i = 0; i < 4; i++) begin
      post(5, make_frame(int'(FRAME_MAX), 5, 1'b1, 1'b0, '0, 9600 + i), int'(TX_ST_OK));
    end
    start = cycle;
    limit = 8 * int'(gate_cycle * 100 / 256);
    while (frames_done < frames_total && cycle < start + limit) begin
      @(posedge clk);
    end
    for (int i = 0; i < 4; i++) begin
      if (!command_cycle.exists(slow_id + i)) begin
        $error("frame %0d of %0d bytes not released during a slow slew", slow_id + i, FRAME_MAX);
        errors++;
      end
    end
    wait_drained();
    slew_period = 0;

    // A fast slew with frames ending near the close of their window
    slew_total  = 40;
    request_adjust(ADJ_SLEW, 1, incr_now);
    for (int i = 0; i < 16; i++) begin
      post(5, make_frame($urandom_range(60, 600), 5, 1'b0, 1'b0, '0, 9650 + i), int'(TX_ST_OK));
      if (i % 4 == 3) begin
        wait_drained();
        slew_total = 40;
        request_adjust(ADJ_SLEW, 1, incr_now);
      end
    end
    wait_drained();
    slew_period = 0;
  endtask

  // Exact fit: a window of the span in whole ns plus the margin passes a frame and one 1 ns
  // shorter refuses it. Launch times at an opening leave on time, and one position before it
  // completes as GATE. The engine model runs at its delay. With the engine itself the list is
  // committed again with the exact window, which then stays.
  task automatic run_margin();
    longint scale;
    longint window;
    int     fit_positions;
    bit     real_engine;
    real_engine = $test$plusargs("engine");
    setup_gates();
    scale = rate10 ? 2 : 1;
    fit_positions = rate10 ? 299 : 399;
    window = longint'(span_bound(4 * fit_positions) >> 32) + too_long_margin_ns();
    if (real_engine) begin
      win_open[5]  = 3000 * scale;
      win_close[5] = 3000 * scale + window;
      commit_list();
    end
    engine_lag = int'(ENGINE_DELAY);
    exact_lead = 1'b1;
    cfg.launch_enable <= 8'hF0;
    $display("tb_txsched: margin %0d ns, %0d positions fit a %0d ns window exactly",
             too_long_margin_ns(), fit_positions, window);

    for (int k = 0; k < 8; k++) begin
      longint opening;
      longint opening6;
      longint periods;
      int     id;
      int     bytes;
      flat_t  launch;

      // Every other round takes 1 ns off the window
      win_open[5] = 3000 * scale;
      win_close[5] = 3000 * scale + window - ((k % 2 == 1 && !real_engine) ? 1 : 0);

      // Post before the next opening, alone on the wire
      periods = longint'(now_ahead() >> 32) + 1500 * scale - gate_base - win_open[5];
      periods = (periods + gate_cycle - 1) / gate_cycle;
      opening = gate_base + periods * gate_cycle + win_open[5];
      while (now_ahead() + ns_to_flat(
          600 * scale
      ) < (flat_t'(opening) << 32)) begin
        @(posedge clk);
      end
      id = frames_total;
      bytes = 4 * fit_positions;
      post(5, make_frame(bytes - int'(PLAIN_OVERHEAD), 5, 1'b0, 1'b0, '0, 9200 + k),
           (k % 2 == 0 || real_engine) ? int'(TX_ST_OK) : int'(TX_ST_TOO_LONG));

      // Launch-time frames of class 6 at its next opening, a fraction after it, one start
      // position before it, or far enough after it that /S/ cannot precede it
      opening6 = opening - win_open[5] + win_open[6] + gate_cycle;
      case (k % 4)
        0: launch = flat_t'(opening6) << 32;
        1: launch = (flat_t'(opening6) << 32) + flat_t'(32'hC000_0000);
        2: launch = (flat_t'(opening6) << 32) + launch_clear_distance();
        default: launch = (flat_t'(opening6) << 32) - ns_to_flat(rate10 ? 5 : 2);
      endcase
      post(6, make_frame(64 + 32 * k, 6, 1'b0, 1'b1, launch, 9300 + k),
           (k % 4 == 2) ? int'(TX_ST_OK) : int'(TX_ST_GATE));

      // A frame that fits must go in this window
      while (now_ahead() < (flat_t'(opening + window + 100) << 32)) begin
        @(posedge clk);
      end
      if ((k % 2 == 0 || real_engine) && !command_cycle.exists(id)) begin
        $error("frame %0d of %0d bytes fits the margin but missed its window", id, bytes);
        errors++;
      end
    end
    wait_drained();
  endtask

  function automatic int queue_total();
    int total;
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      total += queue[c].size();
    end
    return total;
  endfunction

  // Everything at once with random completion backpressure
  task automatic run_random(int count);
    flat_t at;
    at = now_ahead() + ns_to_flat(3000);
    for (int i = 0; i < count; i++) begin
      int        cls;
      tx_frame_t frame;
      int        expect_status;
      cls = $urandom_range(0, 7);
      expect_status = EXPECT_ANY;
      frame = make_frame($urandom_range(60, 1996), $urandom_range(0, 7), $urandom_range(0, 1), 1'b0,
                         '0, 5000 + i);
      if (cls >= 5 && $urandom_range(0, 1)) begin
        at = at + ns_to_flat($urandom_range(100, 3000)) + random_fraction();
        frame = make_frame($urandom_range(60, 300), cls, $urandom_range(0, 1), 1'b1, at, 5000 + i);
        expect_status = EXPECT_SENT_OR_LATE;
      end
      if ($urandom_range(0, 19) == 0) begin
        frame.status  = TX_ST_BUS_ERROR;
        expect_status = int'(TX_ST_BUS_ERROR);
      end
      post(cls, frame, expect_status);
      wait_cycles($urandom_range(0, 40));
    end
    wait_drained();
  endtask

  initial begin
    int count;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "launch";
    end
    if (!$value$plusargs("name=%s", run_name)) begin
      run_name = {"txsched_", test_name};
    end
    if (!$value$plusargs("ppm=%d", ppm)) begin
      ppm = 0;
    end
    if (!$value$plusargs("rate10=%d", count)) begin
      count = 0;
    end
    rate10 = (count != 0);
    if (!$value$plusargs("ready=%d", cpl_ready_pct)) begin
      cpl_ready_pct = 100;
    end
    if (!$value$plusargs("count=%d", count)) begin
      count = 60;
    end

    // Start the clock at an arbitrary second with a fraction
    incr_now = incr_for_ppm(ppm);
    cycle = 0;
    phase_offset = $urandom_range(0, 4);
    ahead_hist[0] = (flat_t'(64'd123456789) * flat_t'(64'd1000000000) << 32) + flat_t'($urandom());
    incr_hist[0] = incr_now;
    wire_end_byte = 0;
    worst_error_units = 0;
    step_armed = 1'b0;
    change_cycle = -1;
    change_sc = 0;
    change_sa = -1;
    last_release_cycle = -1;
    adj_busy = 1'b0;
    adj_raised = 1'b0;
    adj_kind = ADJ_STEP;
    adj_value = 0;
    adj_incr = incr_now;
    adj_request_cycle = 0;
    last_end_ahead = -1000;
    longest_hold = 0;
    adjust_count = 0;
    late_in_hold = 0;
    adjust_after_id = -1;
    adjust_after_ns = 0;
    settle_allowance = 0;
    engine_forced = 1'b0;
    gate_model_on = 1'b0;
    for (int i = 0; i < int'(GCL_ENTRIES); i++) begin
      admin_gates[i] = '0;
      admin_interval[i] = '0;
    end
    if (!$value$plusargs("lag=%d", engine_lag)) begin
      engine_lag = 2;
    end
    settle_from = -1;
    settle_to = -2;
    win_always = '1;
    gate_checked = 0;
    exact_lead = 1'b0;
    slew_used = 1'b0;
    count_gate = 0;
    count_too_long = 0;
    slew_period = 0;
    slew_forward = 1'b1;
    slew_remaining = -1;
    slew_total = -1;
    rate_changes = 0;
    step_at = '0;
    step_ns = 0;
    if (rate10) begin
      bound_units = longint'(3.2 * real'(UNITS_PER_NS));
    end else if (test_name == "slew") begin
      bound_units = longint'(incr_now) / 4 + longint'(UNITS_PER_NS) / 2 + 16;
    end else if (test_name == "hold") begin
      bound_units = longint'(incr_for_ppm(1000)) / 4 + longint'(UNITS_PER_NS) / 2 + 16;
    end else if (test_name == "rate" || test_name == "servo") begin
      bound_units = longint'(incr_for_ppm(1000)) / 4 + 16;
    end else if (ppm > 0) begin
      bound_units = longint'(incr_now) / 4 + 16;
    end else begin
      bound_units = longint'(0.64 * real'(UNITS_PER_NS)) + 16;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      refill_wait[c] = 0;
    end
    for (int s = 0; s < TX_SAS; s++) begin
      pn_counter[s] = 64'd1;
    end

    // Configuration: every SC on with AN 0 in use, launch time on classes 4 to 7
    cfg.tx_enable       = 1'b1;
    cfg.sweep_busy      = 1'b0;
    cfg.rate_10g        = rate10;
    cfg.tx_stop         = 1'b0;
    cfg.tx_clear        = 1'b0;
    cfg.launch_enable   = 8'hF0;
    cfg.qbv_enable      = '0;
    cfg.cbs_enable      = '0;
    cfg.tx_sa_exhausted = '0;
    for (int s = 0; s < 2; s++) begin
      cfg.cbs_class[s] = '0;
      cfg.cbs_idle_slope[s] = '0;
      cfg.cbs_send_slope[s] = '0;
      cfg.cbs_hi_credit[s] = '0;
      cfg.cbs_lo_credit[s] = '0;
    end
    cfg.gcl_admin_base = '0;
    cfg.gcl_admin_cycle_ns = '0;
    cfg.gcl_admin_ext_ns = '0;
    cfg.gcl_admin_len = '0;
    cfg.gcl_admin_gates = '0;
    cfg.gcl_commit = 1'b0;
    cfg.gcl_admin_write = 1'b0;
    cfg.gcl_oper_rd_req = 1'b0;
    cfg.gcl_oper_rd_index = '0;
    for (int s = 0; s < TX_SCS; s++) begin
      cfg.tx_sc_next[s] = '0;
      cfg.tx_sc_next[s].enable = 1'b1;
      cfg.tx_sc_next[s].encoding_an = '0;
      cfg.tx_sc_next[s].include_sci = s[0];
      cfg.tx_sc[s] = cfg.tx_sc_next[s];
    end
    for (int s = 0; s < TX_SAS; s++) begin
      cfg.tx_sa_next[s].in_use = 1'b1;
      cfg.tx_sa_next[s].suite = SUITE_GCM_AES_128;
      cfg.tx_sa[s] = cfg.tx_sa_next[s];
    end
    heads.head_valid = '0;
    time_bus.adj_pending = 1'b0;
    time_bus.ahead_changed = 1'b0;
    time_bus.ahead_stepped = 1'b0;
    time_bus.ahead_slewing = 1'b0;
    time_bus.ahead_slew_left = '0;
    release_bus.pn_valid = 1'b0;
    sfd.valid = 1'b0;
    sfd.preempt = 1'b0;
    tx_cpl.ready = 1'b0;

    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);
    $display("tb_txsched: %s at %s, %0d ppm, seed phase %0d", test_name, rate10 ? "10G" : "25G",
             ppm, phase_offset);

    case (test_name)
      "launch":        run_launch(count);
      "grid":          run_grid(count);
      "step":          run_step(count);
      "rate":          run_rate(count);
      "slew":          run_slew(count);
      "late":          run_late();
      "no_sa":         run_no_sa();
      "desc_error_sc": run_desc_error_sc();
      "barrier":       run_barrier(count);
      "sectag":        run_sectag();
      "sc_moment":     run_sc_moment();
      "backpressure":  run_backpressure();
      "random":        run_random(count);
      "gate":          run_gate(count);
      "gate_always":   run_gate_always(count);
      "settle":        run_settle();
      "shaper":        run_shaper(count);
      "hold":          run_hold(count);
      "modes":         run_modes(count);
      "jump":          run_jump();
      "servo":         run_servo(count);
      "step_back":     run_step_back();
      "slew_slow":     run_slew_slow();
      "margin":        run_margin();
      default:         $fatal(1, "unknown test %s", test_name);
    endcase
    wait_drained();

    $display("tb_txsched: %0d frames, %0d sent, %0d late, %0d no SA, %0d error records",
             frames_total, count_sent, count_late, count_no_sa, count_error);
    $display("tb_txsched: %0d clock adjustments, longest hold %0d cycles, %0d late frames in holds",
             adjust_count, longest_hold, late_in_hold);
    $display("tb_txsched: worst launch error %0.6f ns (bound %0.6f ns)",
             real'(worst_error_units) / real'(UNITS_PER_NS),
             real'(bound_units) / real'(UNITS_PER_NS));
    if (end_word.size() != 0) begin
      $error("%0d gate end checks did not run", end_word.size());
      errors++;
    end
    if (frames_done != frames_total) begin
      $error("%0d frames without completion", frames_total - frames_done);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED %s", run_name);
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
