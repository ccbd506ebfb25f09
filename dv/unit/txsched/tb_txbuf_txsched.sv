// TX page store and scheduler testbench

`timescale 1ns / 1ps

module tb_txbuf_txsched;
  import ul_pkg::*;

  localparam realtime CLK_HALF = 1.28ns;
  localparam int unsigned HISTORY = 1 << 20;
  localparam int unsigned PERIOD_25G = 4;
  localparam int unsigned PERIOD_10G = 10;
  localparam int unsigned SFD_REPORT_DELAY = 1;
  localparam int unsigned OPEN_SHARE = TXBUF_OPEN_SHARE;
  localparam int unsigned POOL_KEEP = TXBUF_POOL_KEEP;
  localparam int unsigned CLASS_RECORDS = 64;
  localparam int unsigned POOL_UNIT_PAGES = 4;
  localparam int unsigned POOL_OFFERS = CLASS_RECORDS + 16;
  localparam int unsigned READ_BEATS_CYCLES = 27;
  localparam int unsigned FREE_SLACK = 16;
  localparam int unsigned HELD_SHARE = TXBUF_HELD_SHARE;
  localparam int unsigned ROOM_MAX = 15;
  localparam int unsigned SHARE_FRAME_LEN = 1996;
  localparam int unsigned OUTCOME_UNKNOWN = 2;
  localparam int unsigned CAPABLE_CYCLES = 12;
  localparam int unsigned GATE_MOVE_CYCLES = 1700;
  localparam realtime WORD_TIME = 2.56ns;

  typedef logic [95:0] flat_t;
  typedef logic [NUM_CLASSES-1:0] class_mask_t;

  typedef struct {
    int        id;
    int        cls;
    tx_frame_t frame;
    int        lines_written;
    logic      reserve;
  } tb_frame_t;

  typedef struct {
    int id;
    int due;
    int line;
  } tb_line_t;

  typedef struct {
    tb_frame_t entry;
    int        ready;
  } tb_admitted_t;

  typedef struct {
    int   due;
    int   cls;
    logic late;
  } tb_free_t;

  typedef struct {
    int due;
    int cls;
    int pages;
    int records;
  } tb_return_t;

  logic clk;
  logic rst_n;

  ul_cfg_if cfg ();
  ul_time_if time_bus ();
  ul_head_if heads ();
  ul_rel_if release_bus ();
  ul_sfd_if sfd ();
  ul_txcpl_if tx_cpl ();
  ul_txpace_if pace ();
  ul_page_if page ();
  ul_txrd_if tx_read ();

  ul_txbuf u_txbuf (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.txbuf),
      .page   (page.buffer),
      .heads  (heads.buffer),
      .tx_read(tx_read.buffer),
      .pace   (pace.user)
  );

  ul_txsched u_txsched (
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

  string                     test_name;
  string                     run_name;
  logic                      rate10;
  int                        cpl_ready_pct;
  int                        phase_offset;
  int                        cycle;
  flat_t                     ahead_now;
  flat_t                     ahead_hist             [    HISTORY];
  logic         [INCR_W-1:0] incr_now;

  // Frames by id, and what the model expects next
  tb_frame_t                 frames                 [int];
  int                        frames_total;
  int                        frames_done;
  int                        frames_flushed;
  int                        errors;
  int                        decided                [          $];
  tb_line_t                  lines_due              [          $];
  int                        ts_due                 [          $];
  ptp_time_t                 ts_value               [          $];
  int                        rsv_grants             [NUM_CLASSES];
  int                        lines_seen;
  logic                      writer_busy;
  logic                      writer_hold;
  tb_frame_t                 pending                [          $];

  // Pool share test: the rule model, the DMA model and the line watch
  logic                      share_running;
  int                        latency_min;
  int                        latency_max;
  int                        held_early             [NUM_CLASSES];
  int                        held_late              [NUM_CLASSES];
  tb_free_t                  frees_due              [          $];
  tb_frame_t                 share_wait             [NUM_CLASSES] [$];
  tb_admitted_t              share_admitted         [          $];
  logic                      share_writing;
  logic                      share_hold;
  int                        clear_cycle;
  int                        clear_grant;
  int                        share_next_class;
  int                        stream_class;
  int                        stream_unreleased;
  int                        stream_first_release;
  int                        stream_peak;
  int                        offers_checked;
  int                        last_release;
  int                        last_release_wire;
  logic                      last_release_streaming;
  int                        wire_idle_cycles;
  int                        wire_busy_cycles;
  int                        wire_gaps;
  int                        unwritten_pages;
  int                        level_errors;

  // Exact counts of the held-class rule, taken from the specified grant and return cycles
  int                        model_used             [NUM_CLASSES];
  int                        model_records          [NUM_CLASSES];
  tb_return_t                returns_due            [          $];
  int                        free_shift;
  class_mask_t               held_last;
  class_mask_t               held_must;
  class_mask_t               open_must;
  class_mask_t               grant_banned;
  int                        room_expected          [NUM_CLASSES];
  int                        room_alternative       [NUM_CLASSES];
  logic                      room_known;
  int                        grants_class           [NUM_CLASSES];
  int                        refusals_class         [NUM_CLASSES];
  int                        rule_errors;
  int                        room_errors;
  int                        clear_room_errors;
  int                        room_over;
  int                        held_errors;
  int                        stream_idle_cycles;
  logic                      timed_last             [NUM_CLASSES];
  int                        class_peak             [NUM_CLASSES];

  // Scheduled classes (CTRL.LAUNCH, CTRL.QBV or CTRL.CBS) on the configuration in this cycle and
  // the two before. The store's copy follows a cycle late, and a request is judged on either
  // value until the three agree. The copy starts at the CTRL reset values, which the bench
  // drives through the hard reset, and a TX soft reset leaves it alone.
  class_mask_t               scheduled_seen         [          3];
  int                        window_offers;
  int                        keep_grants            [NUM_CLASSES];
  int                        keep_errors;
  int                        admin_gate_cycle       [NUM_CLASSES];
  class_mask_t               gates_last;
  int                        scheduled_change_cycle [NUM_CLASSES];
  int                        change_grant           [NUM_CLASSES];
  int                        change_room            [NUM_CLASSES] [4];

  // CTRL.QBV bits that every change of the share cases keeps
  class_mask_t               qbv_base;

  // Held bits of "Held classes": configuration terms of the last cycles and the wait outcome,
  // 0, 1 or OUTCOME_UNKNOWN where the model does not follow the verdicts
  class_mask_t               terms_seen             [          4];
  int                        outcome_model          [NUM_CLASSES];
  int                        outcome_pin            [NUM_CLASSES];
  int                        capable_age            [NUM_CLASSES];
  int                        head_age               [NUM_CLASSES];
  class_mask_t               held_known_q;
  class_mask_t               held_value_q;
  class_mask_t               held_known_qq;
  class_mask_t               held_value_qq;
  int                        held_model_checked     [NUM_CLASSES];
  int                        held_model_errors;
  int                        held_grant_errors;
  int                        held_grants            [NUM_CLASSES];
  int                        enqueued_class         [NUM_CLASSES];
  int                        decided_class          [NUM_CLASSES];
  int                        released_class         [NUM_CLASSES];
  int                        last_release_class     [NUM_CLASSES];
  int                        fall_class;
  logic                      fall_armed;
  int                        fall_cycle;
  int                        fall_release;
  logic                      line_rate_expected;
  logic                      refill_on;
  longint                    stream_wire_bytes;
  int                        stream_frames_sent;
  real                       stream_end;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = !clk;
  end

  function automatic logic phase_valid(int at_cycle);
    int phase_value;
    phase_value = (at_cycle + phase_offset) % PHASE10_MOD;
    return !rate10 || phase_value == 0 || phase_value == 2;
  endfunction

  function automatic logic [LINE_W-1:0] line_data(int id, int line);
    logic [LINE_W-1:0] data;
    for (int w = 0; w < LINE_W / 32; w++) begin
      data[32*w+:32] = 32'(id * 131071 + line * 8191 + w * 17);
    end
    return data;
  endfunction

  function automatic int frame_lines(tx_frame_t frame);
    return (int'(frame.frame_len) + LINE_BYTES - 1) / LINE_BYTES;
  endfunction

  function automatic int frame_pages(tx_frame_t frame);
    return (int'(frame.frame_len) + TXBUF_PAGE_BYTES - 1) / TXBUF_PAGE_BYTES;
  endfunction

  // Pool rule. Pages above the own 8 come from the pool. A class takes pool pages up to 8
  // while the store's copy of its held bit is set, and a timed request of a class that is not
  // held up to max(8, floor((F - G) / 2)). Any other request takes up to 32 on a class whose
  // ring has CTRL.LAUNCH, CTRL.QBV or CTRL.CBS set (scheduled), and up to max(32, Q + F - 8) on
  // an unscheduled class.
  function automatic int pool_part(int used);
    return (used > int'(TXBUF_RESERVED_PAGES)) ? used - int'(TXBUF_RESERVED_PAGES) : 0;
  endfunction

  function automatic int pool_free(int used[NUM_CLASSES]);
    int taken;
    taken = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      taken += pool_part(used[c]);
    end
    return int'(TXBUF_POOL_PAGES) - taken;
  endfunction

  function automatic int pool_share(int used[NUM_CLASSES], class_mask_t held_q,
                                    class_mask_t scheduled_q, int cls, int need, logic timed);
    int free_now;
    int keep_share;
    free_now = pool_free(used);
    if (held_q[cls]) begin
      return int'(HELD_SHARE);
    end
    if (timed) begin
      return ((free_now - need) / 2 > int'(HELD_SHARE)) ? (free_now - need) / 2 : int'(HELD_SHARE);
    end
    if (scheduled_q[cls]) begin
      return int'(OPEN_SHARE);
    end
    keep_share = pool_part(used[cls]) + free_now - int'(POOL_KEEP);
    return (keep_share > int'(OPEN_SHARE)) ? keep_share : int'(OPEN_SHARE);
  endfunction

  function automatic logic pool_admit(int used[NUM_CLASSES], class_mask_t held_q,
                                      class_mask_t scheduled_q, int cls, int pages, logic timed);
    int need;
    int share;
    need  = pool_part(used[cls] + pages) - pool_part(used[cls]);
    share = pool_share(used, held_q, scheduled_q, cls, need, timed);
    return need == 0 || (need <= pool_free(used) && pool_part(used[cls]) + need <= share);
  endfunction

  // Largest frame the rule admits, as room_pages shows it
  function automatic int pool_room(int used[NUM_CLASSES], class_mask_t held_q,
                                   class_mask_t scheduled_q, int cls, logic timed);
    for (int pages = ROOM_MAX; pages > 0; pages--) begin
      if (pool_admit(used, held_q, scheduled_q, cls, pages, timed)) begin
        return pages;
      end
    end
    return 0;
  endfunction

  // Most pages a class reaches with frames of one size while the other classes hold still
  function automatic int pool_limit(int used[NUM_CLASSES], class_mask_t held_q,
                                    class_mask_t scheduled_q, int cls, int pages, logic timed);
    int trial[NUM_CLASSES];
    trial = used;
    while (trial[cls] + pages <= int'(TXBUF_PAGES) && pool_admit(
        trial, held_q, scheduled_q, cls, pages, timed
    )) begin
      trial[cls] += pages;
    end
    return trial[cls];
  endfunction

  // Classes whose ring has CTRL.LAUNCH, CTRL.QBV or CTRL.CBS set
  function automatic class_mask_t scheduled_classes();
    return cfg.launch_enable | cfg.qbv_enable | cfg.cbs_enable;
  endfunction

  // Wire bytes of "Wire length", gap included
  function automatic int wire_bytes(tx_frame_t frame);
    int bytes;
    bytes = int'(frame.frame_len) + 24;
    if (frame.macsec) begin
      bytes += cfg.tx_sc[frame.sc].include_sci ? 32 : 24;
    end
    return bytes;
  endfunction

  // Most cycles from one release to the next back-to-back release. A start position lies in
  // slot ceil(s / 2) for position s, so the next frame is ceil(P / 2) slots later at most, one
  // valid word a slot. At 10 Gb/s two words take five cycles.
  function automatic int wire_cycles(tx_frame_t frame);
    int slots;
    slots = ((wire_bytes(frame) + 3) / 4 + 1) / 2;
    return rate10 ? (5 * slots + 1) / 2 : slots;
  endfunction

  // Cycles of the frame's positions on the wire at the link rate
  function automatic real wire_span(tx_frame_t frame);
    int positions;
    positions = (wire_bytes(frame) + 3) / 4;
    return rate10 ? 1.25 * real'(positions) : 0.5 * real'(positions);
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

  // Time ahead, time now and the word phase of each cycle
  task automatic drive_time();
    int next;
    next = cycle + 1;
    ahead_now = ahead_now + flat_t'(incr_now);
    ahead_hist[next%HISTORY] = ahead_now;
    time_bus.ahead_flat.ns   <= ahead_now[95:32];
    time_bus.ahead_flat.frac <= ahead_now[31:0];
    time_bus.ahead_incr      <= incr_now;
    time_bus.now_incr        <= incr_now;
    time_bus.ahead_changed   <= 1'b0;
    time_bus.ahead_stepped   <= 1'b0;
    time_bus.ahead_slewing   <= 1'b0;
    time_bus.adj_pending     <= 1'b0;
    pace.phase               <= 3'((next + phase_offset) % PHASE10_MOD);
    pace.word_en             <= phase_valid(next);
  endtask

  // Schedule the frees of a decided frame, and watch the wire between releases. A page is
  // freed no earlier than its last line leaves the store and no later than FREE_SLACK
  // cycles after the last line of its frame.
  task automatic share_observe(int id, logic sent);
    int period;
    int lines;
    int pages;
    tb_free_t free_event;
    tb_return_t returned;
    period = rate10 ? PERIOD_10G : PERIOD_25G;
    lines = frame_lines(frames[id].frame);
    pages = frames[id].reserve ? frame_pages(frames[id].frame) : 0;

    // Return the record in the next cycle, and the pages with their last line on the read
    // port or two cycles after a discard
    returned.cls = frames[id].cls;
    returned.due = cycle + 1;
    returned.pages = 0;
    returned.records = 1;
    returns_due.push_back(returned);
    returned.records = 0;
    returned.pages   = 1;
    for (int page_index = 0; page_index < pages; page_index++) begin
      int last_line;
      last_line = page_index * 8 + 7;
      if (last_line > lines - 1) begin
        last_line = lines - 1;
      end
      returned.due = sent ? cycle + int'(TXRD_LATENCY) + period * last_line + free_shift : cycle + 2;
      returns_due.push_back(returned);
      free_event.cls  = frames[id].cls;
      free_event.late = 1'b0;
      free_event.due  = sent ? cycle + period * last_line : cycle;
      frees_due.push_back(free_event);
      free_event.late = 1'b1;
      free_event.due  = cycle + FREE_SLACK + (sent ? int'(TXRD_LATENCY) + period * (lines - 1) : pages);
      frees_due.push_back(free_event);
    end
    if (!sent) begin
      return;
    end
    if (last_release_streaming) begin
      int gap;
      gap = cycle - last_release;
      if (gap > last_release_wire + 1) begin
        wire_idle_cycles += gap - last_release_wire;
        stream_idle_cycles += gap - last_release_wire;
        wire_gaps++;
        if (line_rate_expected) begin
          if (wire_gaps <= 10) begin
            $error("cycle %0d: line idle for %0d cycles while class %0d has frames posted", cycle,
                   gap - last_release_wire, stream_class);
          end
          errors++;
        end
      end
    end
    if (frames[id].cls == stream_class) begin
      stream_unreleased--;
      if (stream_first_release < 0) begin
        stream_first_release = cycle;
      end
      stream_wire_bytes += wire_bytes(frames[id].frame);
      stream_frames_sent++;
      stream_end = real'(cycle) + wire_span(frames[id].frame);
    end
    last_release = cycle;
    last_release_wire = wire_cycles(frames[id].frame);
    last_release_streaming = stream_first_release >= 0 && stream_unreleased > 0;
    if (last_release_streaming || frames[id].cls == stream_class) begin
      wire_busy_cycles += last_release_wire;
    end
  endtask

  // Pages in use lie between the earliest count, less frames whose lines are not all written,
  // and the latest count
  task automatic check_level();
    int low;
    int high;
    int in_use;
    low  = -unwritten_pages;
    high = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      low += held_early[c];
      high += held_late[c];
    end
    in_use = int'(TXBUF_PAGES) - int'(u_txbuf.u_pages.free_level);
    if (in_use < low || in_use > high) begin
      level_errors++;
      if (level_errors <= 10) begin
        $error("cycle %0d: %0d pages in use, the model allows %0d to %0d", cycle, in_use, low,
               high);
      end
      errors++;
    end
  endtask

  // Shift the configuration terms of the rule
  task automatic scheduled_step();
    scheduled_seen[2] = scheduled_seen[1];
    scheduled_seen[1] = scheduled_seen[0];
    scheduled_seen[0] = scheduled_classes();

    // Trace the room and the first grant of a class from the cycle its bit changes
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (scheduled_seen[0][c] !== scheduled_seen[1][c]) begin
        scheduled_change_cycle[c] = cycle;
        change_grant[c] = -1;
        for (int k = 0; k < 4; k++) begin
          change_room[c][k] = -1;
        end
      end
      if (cycle - scheduled_change_cycle[c] < 4) begin
        change_room[c][cycle-scheduled_change_cycle[c]] = int'(page.room_pages[c]);
      end
      if (page.rsv_valid && page.rsv_ready && int'(page.rsv_class) == c && change_grant[c] < 0 &&
          cycle - scheduled_change_cycle[c] < 8) begin
        change_grant[c] = cycle - scheduled_change_cycle[c];
      end
    end
  endtask

  // Apply the returns that count from this cycle, then judge the offer on the counts at the
  // start of the cycle, the held bits of the cycle before and the scheduled classes of the
  // store's copy, or of the bus in this or the two cycles before while they differ
  task automatic share_check_offer();
    class_mask_t held_q;
    class_mask_t timed_changed;
    int returned_now[NUM_CLASSES];
    int returned_next[NUM_CLASSES];
    int used_before[NUM_CLASSES];
    logic granted;
    held_q  = held_last;
    granted = 1'b0;

    // Keep the bracket on the free list level
    for (int i = frees_due.size() - 1; i >= 0; i--) begin
      if (frees_due[i].due <= cycle) begin
        if (frees_due[i].late) begin
          held_late[frees_due[i].cls]--;
        end else begin
          held_early[frees_due[i].cls]--;
        end
        frees_due.delete(i);
      end
    end
    check_level();

    // Apply the exact returns
    returned_now  = '{default: 0};
    returned_next = '{default: 0};
    for (int i = returns_due.size() - 1; i >= 0; i--) begin
      if (returns_due[i].due <= cycle) begin
        model_used[returns_due[i].cls] -= returns_due[i].pages;
        model_records[returns_due[i].cls] -= returns_due[i].records;
        if (returns_due[i].due == cycle) begin
          returned_now[returns_due[i].cls] += returns_due[i].pages;
        end
        returns_due.delete(i);
      end else if (returns_due[i].due == cycle + 1) begin
        returned_next[returns_due[i].cls] += returns_due[i].pages;
      end
    end
    used_before = model_used;

    // Check the published room, against the larger room of either scheduled value in a change
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int truth;
      truth = 0;
      for (int k = 0; k < 3; k++) begin
        int one;
        one = pool_room(model_used, held_q, scheduled_seen[k], c, timed_last[c]);
        if (one > truth) begin
          truth = one;
        end
      end
      if (room_known && int'(page.room_pages[c]) > truth) begin
        room_over++;
        if (room_over <= 10) begin
          $error("cycle %0d: class %0d shows room %0d, above the true room %0d", cycle, c,
                 page.room_pages[c], truth);
        end
        errors++;
      end
      if (room_known && (cycle == clear_cycle + 1)) begin
        // Every class shows no room in the first cycle after a TX soft reset
        if (page.room_pages[c] != '0) begin
          clear_room_errors++;
          $error("cycle %0d: class %0d shows room %0d in the first cycle after the clear, not 0",
                 cycle, c, page.room_pages[c]);
          errors++;
        end
      end else if (room_known && int'(page.room_pages[c]) != room_expected[c] &&
          int'(page.room_pages[c]) != room_alternative[c]) begin
        room_errors++;
        if (room_errors <= 10) begin
          $error("cycle %0d: class %0d shows room %0d, the model %0d", cycle, c,
                 page.room_pages[c], room_expected[c]);
        end
        errors++;
      end
    end

    // Judge the offer
    timed_changed = '0;
    if (page.rsv_valid) begin
      int   cls;
      int   pages;
      logic timed;
      logic expected;
      logic either;
      logic record_free;
      cls = int'(page.rsv_class);
      pages = int'(page.rsv_pages);
      timed = page.rsv_timed;
      record_free = model_records[cls] < int'(CLASS_RECORDS);
      expected = record_free &&
          pool_admit(model_used, held_q, scheduled_seen[0], cls, pages, timed);

      // Accept the old or the new scheduled value while a change is in its window
      either = expected;
      if (scheduled_seen[1][cls] !== scheduled_seen[0][cls] ||
          scheduled_seen[2][cls] !== scheduled_seen[0][cls]) begin
        window_offers++;
        for (int k = 1; k < 3; k++) begin
          if (page.rsv_ready === (record_free && pool_admit(
                  model_used, held_q, scheduled_seen[k], cls, pages, timed
              ))) begin
            either = page.rsv_ready;
          end
        end
      end
      offers_checked++;
      if (page.rsv_ready !== either) begin
        int   late_used  [NUM_CLASSES];
        int   early_used [NUM_CLASSES];
        logic late_rule;
        logic early_rule;
        late_used  = model_used;
        early_used = model_used;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          late_used[c] += returned_now[c];
          early_used[c] -= returned_next[c];
        end
        late_rule  = pool_admit(late_used, held_q, scheduled_seen[0], cls, pages, timed);
        early_rule = pool_admit(early_used, held_q, scheduled_seen[0], cls, pages, timed);
        rule_errors++;
        if (rule_errors <= 20) begin
          $error(
              "cycle %0d: class %0d asks %0d pages (timed %b) holding %0d, records %0d, pool free %0d, held_q %b, scheduled %b (before %b): ready %b, the rule gives %b (%b with returns a cycle later, %b a cycle earlier)",
              cycle, cls, pages, timed, model_used[cls], model_records[cls], pool_free(model_used),
              held_q, scheduled_seen[0], scheduled_seen[1], page.rsv_ready, expected, late_rule,
              early_rule);
        end
        errors++;
      end
      if (page.rsv_ready === 1'b1) begin
        int pool_after;
        int free_after;
        granted = 1'b1;
        grants_class[cls]++;
        if (clear_cycle >= 0 && clear_grant < 0) begin
          clear_grant = cycle;
        end
        if (grant_banned[cls]) begin
          $error("cycle %0d: class %0d granted %0d pages while it is held with %0d pages", cycle,
                 cls, pages, model_used[cls]);
          errors++;
        end

        // A grant while the model holds the class in both earlier cycles keeps its pool share
        if (held_known_q[cls] && held_value_q[cls] && held_known_qq[cls] && held_value_qq[cls]) begin
          held_grants[cls]++;
          if (pool_part(model_used[cls] + pages) > int'(HELD_SHARE)) begin
            held_grant_errors++;
            $error("cycle %0d: class %0d is held and was granted %0d pages, %0d pool pages after",
                   cycle, cls, pages, pool_part(model_used[cls] + pages));
            errors++;
          end
        end

        // No share passes 32 unless 8 pool pages stay free after the grant
        pool_after = pool_part(model_used[cls] + pages);
        free_after = pool_free(model_used) - (pool_after - pool_part(model_used[cls]));
        if (pool_after > int'(OPEN_SHARE) && pool_after > pool_part(model_used[cls])) begin
          keep_grants[cls]++;
          if (free_after < int'(POOL_KEEP)) begin
            keep_errors++;
            $error(
                "cycle %0d: class %0d granted %0d pages to %0d pool pages, %0d pool pages free after",
                cycle, cls, pages, pool_after, free_after);
            errors++;
          end
        end
        model_used[cls] += pages;
        model_records[cls]++;
        held_early[cls] += pages;
        held_late[cls] += pages;
        unwritten_pages += pages;
        if (cls == stream_class && model_used[cls] > stream_peak) begin
          stream_peak = model_used[cls];
        end
        if (model_used[cls] > class_peak[cls]) begin
          class_peak[cls] = model_used[cls];
        end
      end else begin
        refusals_class[cls]++;
        timed_changed[cls] = (timed !== timed_last[cls]);
      end
    end

    // Room shown in the next cycle on the timed flag of the last earlier request and the store's
    // copy of the scheduled classes. It is 0 after a grant, a change of the held bit, a refusal
    // that changes the timed flag, and in the cycle after the store takes a new scheduled value
    // from the configuration. The first cycle after a reset follows the same rules.
    for (int c = 0; c < NUM_CLASSES; c++) begin
      room_expected[c] = (granted || heads.held[c] !== held_last[c] || timed_changed[c] ||
                          scheduled_seen[0][c] !== scheduled_seen[1][c]) ? 0 :
          pool_room(used_before, held_q, scheduled_seen[1], c, timed_last[c]);
      room_alternative[c] = room_expected[c];
    end
    room_known = 1'b1;
    if (page.rsv_valid) begin
      timed_last[page.rsv_class] = page.rsv_timed;
    end

    // Check the held bits where the configuration decides them
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if ((held_must[c] && heads.held[c] !== 1'b1) || (open_must[c] && heads.held[c] !== 1'b0)) begin
        held_errors++;
        if (held_errors <= 10) begin
          $error("cycle %0d: class %0d held %b, expected %b", cycle, c, heads.held[c],
                 held_must[c]);
        end
        errors++;
      end
    end
    held_last = heads.held;
  endtask

  // Held bit of every class against "Held classes". The bit of cycle t is 1 when a shaper
  // serves the class or its Qbv gate is closed, as the scheduler saw the configuration in
  // cycle t - 1, or when its wait outcome of cycle t is 1. The bench drives the configuration
  // without the register block, so a change is accepted either way in three cycles. An admin
  // gate of a Qbv class that moves is not followed for GATE_MOVE_CYCLES, because a gate that
  // closes stays open for 4,096 ns and the reports trail the gate.
  task automatic held_model_step();
    class_mask_t terms;
    class_mask_t known;
    class_mask_t value;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic shaped;
      shaped   = cfg.cbs_enable[c] && (int'(cfg.cbs_class[0]) == c || int'(cfg.cbs_class[1]) == c);
      terms[c] = shaped || (cfg.qbv_enable[c] && !cfg.gcl_admin_gates[c]);
      if (cfg.gcl_admin_gates[c] !== gates_last[c]) begin
        admin_gate_cycle[c] = cycle;
      end
      capable_age[c] = (shaped || cfg.qbv_enable[c]) ? 0 : capable_age[c] + 1;
      head_age[c] = heads.head_valid[c] ? 0 : head_age[c] + 1;
    end
    gates_last = cfg.gcl_admin_gates;
    for (int i = 3; i > 0; i--) begin
      terms_seen[i] = terms_seen[i-1];
    end
    terms_seen[0] = terms;
    if (page.fr_valid && page.fr_ready) begin
      enqueued_class[page.fr_class]++;
    end

    // Arm the fall after a release: the next head is judged 8 cycles after the decision
    if (fall_armed && heads.cmd_valid && heads.cmd_release && int'(heads.cmd_class) == fall_class) begin
      fall_armed   = 1'b0;
      fall_release = cycle;
      fall_cycle   = cycle + 8;
    end
    if (fall_cycle >= 0 && cycle >= fall_cycle) begin
      outcome_pin[fall_class] = 0;
      fall_cycle = -1;
    end

    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic all_terms;
      logic any_terms;

      // Follow the outcome where the verdicts are known
      if (outcome_pin[c] >= 0) begin
        outcome_model[c] = outcome_pin[c];
      end else if (head_age[c] <= 2 &&
                   (outcome_model[c] != 0 || capable_age[c] <= int'(CAPABLE_CYCLES))) begin
        outcome_model[c] = OUTCOME_UNKNOWN;
      end

      // Expect the bit where the terms or the outcome decide it
      all_terms = terms_seen[1][c] && terms_seen[2][c] && terms_seen[3][c];
      any_terms = terms_seen[1][c] || terms_seen[2][c] || terms_seen[3][c];
      known[c]  = 1'b1;
      if (cfg.qbv_enable[c] && cycle - admin_gate_cycle[c] <= int'(GATE_MOVE_CYCLES)) begin
        known[c] = 1'b0;
        value[c] = 1'b0;
      end else if (all_terms || outcome_model[c] == 1) begin
        value[c] = 1'b1;
      end else if (!any_terms && outcome_model[c] == 0) begin
        value[c] = 1'b0;
      end else begin
        known[c] = 1'b0;
        value[c] = 1'b0;
      end
      if (known[c]) begin
        held_model_checked[c]++;
        if (heads.held[c] !== value[c]) begin
          held_model_errors++;
          if (held_model_errors <= 20) begin
            $error("cycle %0d: class %0d held %b, the model of held classes gives %b", cycle, c,
                   heads.held[c], value[c]);
          end
          errors++;
        end
      end
    end
    held_known_qq = held_known_q;
    held_value_qq = held_value_q;
    held_known_q  = known;
    held_value_q  = value;
  endtask

  // Release: expect every line at its fixed cycle, and the SFD timestamp later
  task automatic observe_commands();
    if (heads.cmd_valid) begin
      int id;
      id = int'(heads.head[heads.cmd_class].frame.desc_index);
      decided.push_back(id);
      decided_class[heads.cmd_class]++;
      if (heads.cmd_release) begin
        released_class[heads.cmd_class]++;
        last_release_class[heads.cmd_class] = cycle;
      end
      if (share_running) begin
        share_observe(id, heads.cmd_release);
      end
      if (heads.cmd_release) begin
        int period;
        int sfd_cycle;
        flat_t sfd_time;
        period = rate10 ? PERIOD_10G : PERIOD_25G;
        for (int k = 0; k < frame_lines(frames[id].frame); k++) begin
          tb_line_t line;
          line.id   = id;
          line.due  = cycle + int'(TXRD_LATENCY) + period * k;
          line.line = k;
          lines_due.push_back(line);
        end
        sfd_cycle = cycle + int'(TX_LATENCY);
        sfd_time  = ahead_hist[(sfd_cycle - AHEAD_CYCLES) % HISTORY] +
            flat_t'(heads.cmd_lane4 ? 3 : 7) * flat_t'(rate10 ? (incr_now * 5) >> 4 : incr_now >> 3);
        ts_due.push_back(sfd_cycle + SFD_REPORT_DELAY);
        ts_value.push_back(to_ptp(sfd_time));
      end
    end
  endtask

  // Check the line stream cycle by cycle
  task automatic check_lines();
    logic expected_now;
    expected_now = (lines_due.size() > 0) && (lines_due[0].due == cycle);
    if (tx_read.valid != expected_now) begin
      $error("cycle %0d: line valid %0b, expected %0b", cycle, tx_read.valid, expected_now);
      errors++;
    end
    if (expected_now) begin
      tb_line_t line;
      int       last;
      line = lines_due.pop_front();
      last = frame_lines(frames[line.id].frame) - 1;
      lines_seen++;
      if (tx_read.data != line_data(
              line.id, line.line
          ) || tx_read.first != (line.line == 0) || tx_read.last != (line.line == last)) begin
        $error("cycle %0d: frame %0d line %0d data or flags wrong", cycle, line.id, line.line);
        errors++;
      end
    end
  endtask

  task automatic drive_release_side();
    release_bus.pn_valid <= release_bus.valid && release_bus.token.macsec;
    release_bus.pn       <= 64'(cycle);
    sfd.valid            <= 1'b0;
    sfd.preempt          <= 1'b0;
    if (ts_due.size() > 0 && ts_due[0] == cycle + 1) begin
      sfd.valid     <= 1'b1;
      sfd.timestamp <= ts_value[0];
      void'(ts_due.pop_front());
      void'(ts_value.pop_front());
    end
  endtask

  task automatic check_completion();
    tx_cpl_t got;
    int      id;
    got = tx_cpl.rec;
    if (decided.size() == 0) begin
      $error("completion with no decision");
      errors++;
      return;
    end
    id = decided.pop_front();
    frames_done++;
    if (frames_done % 50 == 0) begin
      $display("tb_txbuf_txsched: %0d of %0d frames completed at cycle %0d", frames_done,
               frames_total, cycle);
    end
    if (int'(got.desc_index) != id || got.ring != 8'(frames[id].cls) ||
        got.status != 8'(frames[id].frame.status)) begin
      $error("frame %0d: completion desc %0d ring %0d status %0d, expected status %0d", id,
             got.desc_index, got.ring, got.status, frames[id].frame.status);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      scheduled_step();
      if (share_running) begin
        share_check_offer();
      end
      observe_commands();
      if (share_running) begin
        held_model_step();
      end
      check_lines();
      if (tx_cpl.valid && tx_cpl.ready) begin
        check_completion();
      end
      if (page.rsv_valid && page.rsv_ready) begin
        rsv_grants[page.rsv_class]++;
      end
      drive_release_side();
      if (share_running && cfg.tx_clear) begin
        share_clear();
      end
    end
    drive_time();
    tx_cpl.ready <= ($urandom_range(99) < cpl_ready_pct);
    cycle = cycle + 1;
  end

  // Watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) begin
      limit = 600000;
    end
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles, %0d of %0d frames completed", limit, frames_done,
           frames_total);
  end

  // Line writer: reserve, write whole lines with gaps, enqueue. It drives on the falling
  // edge and reads ready half a cycle later, so every handshake is decided before the
  // rising edge that takes it.
  task automatic settle_half();
    #(CLK_HALF / 4);
  endtask

  task automatic reserve(int cls, int pages);
    @(negedge clk);
    page.rsv_valid = 1'b1;
    page.rsv_class = CLASS_W'(cls);
    page.rsv_pages = 4'(pages);
    settle_half();
    while (!page.rsv_ready) begin
      @(negedge clk);
      settle_half();
    end
    @(negedge clk);
    page.rsv_valid = 1'b0;
  endtask

  // Every frame takes a record, and a frame without lines takes no pages
  task automatic write_frame(tb_frame_t entry);
    int pages;
    pages = entry.reserve ? frame_pages(entry.frame) : 0;
    reserve(entry.cls, pages);
    write_body(entry, pages);
  endtask

  task automatic write_body(tb_frame_t entry, int pages);
    for (int k = 0; k < entry.lines_written; k++) begin
      while ($urandom_range(
          0, 3
      ) == 0) begin
        @(negedge clk);
      end
      page.wr_valid = 1'b1;
      page.wr_class = CLASS_W'(entry.cls);
      page.wr_data  = line_data(entry.id, k);
      settle_half();
      while (!page.wr_ready) begin
        @(negedge clk);
        settle_half();
      end
      @(negedge clk);
      page.wr_valid = 1'b0;
    end
    page.fr_valid     = 1'b1;
    page.fr_class     = CLASS_W'(entry.cls);
    page.fr           = entry.frame;
    page.fr_rsv_pages = 4'(pages);
    settle_half();
    while (!page.fr_ready) begin
      @(negedge clk);
      settle_half();
    end
    @(negedge clk);
    page.fr_valid = 1'b0;
  endtask

  initial begin : writer
    writer_busy = 1'b0;
    forever begin
      @(posedge clk);
      if (pending.size() > 0 && !writer_hold) begin
        tb_frame_t entry;
        writer_busy = 1'b1;
        entry = pending.pop_front();
        write_frame(entry);
        writer_busy = 1'b0;
      end
    end
  end

  // DMA model of the pool share test: offer the head frame of one class a cycle, round robin,
  // and write an admitted frame once its slowest read has returned
  function automatic int read_latency(int pages);
    int longest;
    longest = 0;
    for (int i = 0; i < pages; i++) begin
      int one;
      one = $urandom_range(latency_min, latency_max);
      if (one > longest) begin
        longest = one;
      end
    end
    return longest + int'(READ_BEATS_CYCLES);
  endfunction

  // Run from the share test alone, so that other tests keep their request lines and their
  // random streams
  task automatic share_reserver();
    forever begin
      int cls;
      @(negedge clk);
      page.rsv_valid = 1'b0;
      page.rsv_timed = 1'b0;
      cls = -1;
      for (int step = 0; step < NUM_CLASSES; step++) begin
        int candidate;
        candidate = (share_next_class + step) % NUM_CLASSES;
        if (cls < 0 && !share_hold && share_wait[candidate].size() > 0) begin
          cls = candidate;
        end
      end
      if (cls >= 0) begin
        tb_frame_t entry;
        int pages;
        entry = share_wait[cls][0];
        pages = frame_pages(entry.frame);
        page.rsv_valid = 1'b1;
        page.rsv_class = CLASS_W'(cls);
        page.rsv_pages = 4'(pages);
        page.rsv_timed = entry.frame.launch && cfg.launch_enable[cls];
        settle_half();
        if (page.rsv_ready) begin
          tb_admitted_t admitted;
          admitted.entry = share_wait[cls].pop_front();
          admitted.ready = cycle + read_latency(pages);
          share_admitted.push_back(admitted);
        end
        share_next_class = (cls + 1) % NUM_CLASSES;
      end
    end
  endtask

  task automatic share_writer();
    forever begin
      @(posedge clk);
      if (share_admitted.size() > 0 && share_admitted[0].ready <= cycle) begin
        tb_admitted_t admitted;
        share_writing = 1'b1;
        admitted = share_admitted.pop_front();
        @(negedge clk);
        write_body(admitted.entry, frame_pages(admitted.entry.frame));
        unwritten_pages -= frame_pages(admitted.entry.frame);
        share_writing = 1'b0;
      end
    end
  endtask

  task automatic post(int cls, int len, tx_status_e status, int lines_written, logic launch,
                      int launch_after_ns);
    tb_frame_t entry;
    flat_t     at;
    at = ahead_now + (flat_t'(launch_after_ns) << 32) + flat_t'($urandom());
    make_entry(cls, len, status, lines_written, launch, at, entry);
    pending.push_back(entry);
  endtask

  task automatic make_entry(int cls, int len, tx_status_e status, int lines_written, logic launch,
                            flat_t at, output tb_frame_t entry);
    entry.id = frames_total;
    entry.cls = cls;
    entry.frame = '0;
    entry.frame.status = status;
    entry.frame.frame_len = FRAME_LEN_W'(len);
    entry.frame.sc = TX_SC_W'(cls);
    entry.frame.macsec = cls[0];
    entry.frame.launch = launch;
    entry.frame.launch_time.ns = at[95:32];
    entry.frame.launch_time.frac = at[31:0];
    entry.frame.cookie = 16'(entry.id);
    entry.frame.desc_index = 16'(entry.id);
    entry.lines_written = (lines_written < 0) ? (len + LINE_BYTES - 1) / LINE_BYTES : lines_written;
    entry.reserve = (len != 0);
    frames[entry.id] = entry;
    frames_total++;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained();
    while (frames_done + frames_flushed != frames_total || pending.size() > 0 || writer_busy ||
           lines_due.size() > 0) begin
      @(posedge clk);
    end
    wait_cycles(20);
  endtask

  // Every page must be back on the free list once the store is empty
  task automatic check_all_free(string where);
    if (u_txbuf.u_pages.free_level != (TXBUF_PAGE_W + 1)'(TXBUF_PAGES)) begin
      $error("%s: %0d pages free, expected %0d", where, u_txbuf.u_pages.free_level, TXBUF_PAGES);
      errors++;
    end
  endtask

  // Frames of every length on every class
  task automatic run_stream(int count);
    for (int i = 0; i < count; i++) begin
      int cls;
      cls = $urandom_range(0, 7);
      post(cls, $urandom_range(60, 1996), TX_ST_OK, -1, 1'b0, 0);
      while (pending.size() > 4) begin
        @(posedge clk);
      end
    end
    wait_drained();
    check_all_free("stream");
  endtask

  // Admission rule on the model's page counts for the tests in which no class is held and no
  // request is timed, with the scheduled classes of the configuration
  function automatic bit pool_admits(int used[NUM_CLASSES], int cls, int pages);
    return pool_admit(used, '0, scheduled_classes(), cls, pages, 1'b0);
  endfunction

  // Check that no class is reported held, so that the model needs no held bits. The
  // pool share test holds classes on purpose and checks the bit against its own model.
  always @(posedge clk) begin
    if (rst_n && test_name != "share" && (heads.held != '0)) begin
      $error("tb_txbuf_txsched: classes %b reported held, the model expects none", heads.held);
      errors++;
    end
  end

  // Fill every page with the scheduler stopped, then let it drain
  task automatic run_full();
    int wanted[NUM_CLASSES];
    int held  [NUM_CLASSES];
    cfg.tx_enable <= 1'b0;
    held = '{default: 0};
    for (int c = 0; c < NUM_CLASSES; c++) begin
      wanted[c] = 0;
      while (wanted[c] < CLASS_RECORDS && pool_admits(
          held, c, 8
      )) begin
        held[c] += 8;
        wanted[c]++;
      end
      for (int i = 0; i < wanted[c]; i++) begin
        post(c, 1996, TX_ST_OK, -1, 1'b0, 0);
      end
    end
    if (pool_admits(held, 2, 8)) begin
      $error("the model admits a further frame of class 2");
      errors++;
    end
    post(2, 1996, TX_ST_OK, -1, 1'b0, 0);
    while (pending.size() > 0) begin
      @(posedge clk);
    end
    wait_cycles(500);
    $display("tb_txbuf_txsched: store full, %0d pages free, writer waiting %0b",
             u_txbuf.u_pages.free_level, writer_busy);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (rsv_grants[c] != wanted[c]) begin
        $error("class %0d: %0d frames reserved with the store full, expected %0d", c,
               rsv_grants[c], wanted[c]);
        errors++;
      end
    end
    if (int'(u_txbuf.u_pages.free_level) != TXBUF_PAGES - held.sum() || !writer_busy) begin
      $error("%0d pages free, expected %0d with one reservation waiting",
             u_txbuf.u_pages.free_level, TXBUF_PAGES - held.sum());
      errors++;
    end
    cfg.tx_enable <= 1'b1;
    wait_drained();
    check_all_free("full");
  endtask

  // Check the split of the pool between classes, and the record limit, with admissions alone
  task automatic run_pool();
    int granted;
    int unit;
    int held[NUM_CLASSES];
    int expected;
    cfg.tx_enable <= 1'b0;
    held = '{default: 0};
    for (int cls = 0; cls < 4; cls++) begin
      granted = 0;
      unit = (cls == 3) ? 0 : POOL_UNIT_PAGES;
      @(negedge clk);
      page.rsv_valid = 1'b1;
      page.rsv_class = CLASS_W'(cls);
      page.rsv_pages = 4'(unit);
      for (int i = 0; i < POOL_OFFERS; i++) begin
        settle_half();
        if (page.rsv_ready) begin
          granted++;
        end
        @(negedge clk);
      end
      page.rsv_valid = 1'b0;
      expected = 0;
      while (unit != 0 && pool_admits(
          held, cls, unit
      )) begin
        held[cls] += unit;
        expected += unit;
      end
      if (cls == 3) begin
        $display("tb_txbuf_txsched: class %0d took %0d records", cls, granted);
        if (granted != CLASS_RECORDS) begin
          $error("class %0d took %0d records, expected %0d", cls, granted, CLASS_RECORDS);
          errors++;
        end
      end else begin
        $display("tb_txbuf_txsched: class %0d took %0d pages", cls, granted * unit);
        if (granted * unit != expected) begin
          $error("class %0d took %0d pages, expected %0d", cls, granted * unit, expected);
          errors++;
        end
      end
    end
    cfg.tx_enable <= 1'b1;
    soft_reset();
    check_all_free("pool");
  endtask

  // Compare the pages in use with the model where no free or write is in flight
  task automatic check_held(string where);
    int total;
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      total += model_used[c];
      if (held_early[c] != held_late[c] || held_late[c] != model_used[c]) begin
        $error("%s: class %0d still has frees in flight", where, c);
        errors++;
      end
    end
    $display(
        "tb_txbuf_txsched: %s, pages of classes 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d, pool free %0d, held %b",
        where, model_used[0], model_used[1], model_used[2], model_used[3], model_used[4],
        model_used[5], model_used[6], model_used[7], pool_free(model_used), heads.held);
    if (int'(u_txbuf.u_pages.free_level) != int'(TXBUF_PAGES) - total) begin
      $error("%s: %0d pages free, the model holds %0d", where, u_txbuf.u_pages.free_level, total);
      errors++;
    end
  endtask

  task automatic wait_share_idle();
    while (share_admitted.size() > 0 || share_writing) begin
      @(posedge clk);
    end
    wait_cycles(50);
  endtask

  task automatic share_post(int cls, logic launch, flat_t launch_base);
    tb_frame_t entry;
    flat_t     at;
    at = launch_base + (flat_t'(2000 * frames_total) << 32) + flat_t'($urandom());
    make_entry(cls, SHARE_FRAME_LEN, TX_ST_OK, -1, launch, at, entry);
    share_wait[cls].push_back(entry);
  endtask

  // Fill a class with 1,996-byte frames. A burst posts every frame at once, so the DMA model
  // offers them back to back. A paced fill posts one frame at a time until the scheduler
  // reports the class held. The class must stop at the most pages that the rule gives it on
  // the held bits that the configuration decides, and never pass it.
  task automatic share_fill(int cls, int total, logic paced, logic launch, flat_t launch_base);
    int   posted;
    int   expected;
    logic timed;
    posted = 0;
    timed = launch && cfg.launch_enable[cls];
    expected = pool_limit(model_used, held_must, scheduled_classes(), cls,
                          (SHARE_FRAME_LEN + 255) / 256, timed);
    $display(
        "tb_txbuf_txsched: class %0d fills with %0d frames (timed %b, held %b), the rule gives it %0d pages",
        cls, total, timed, held_must[cls], expected);
    if (paced) begin
      while (posted < total && !heads.held[cls]) begin
        share_post(cls, launch, launch_base);
        posted++;
        while (share_wait[cls].size() > 0) begin
          @(posedge clk);
        end
        wait_share_idle();
        wait_cycles(200);
      end
      $display("tb_txbuf_txsched: class %0d reported held after %0d frames at cycle %0d", cls,
               posted, cycle);
    end
    while (posted < total) begin
      share_post(cls, launch, launch_base);
      posted++;
    end
    wait_cycles(latency_max + 1000);
    wait_share_idle();
    check_held($sformatf("class %0d filled", cls));
    $display(
        "tb_txbuf_txsched: class %0d granted %0d, refused %0d, %0d frames left to admit, peak %0d pages",
        cls, grants_class[cls], refusals_class[cls], share_wait[cls].size(), class_peak[cls]);

    // Compare the pages with the rule
    if (class_peak[cls] > expected ||
        (share_wait[cls].size() > 0 && model_used[cls] != expected)) begin
      $error("class %0d holds %0d pages (peak %0d) with %0d frames waiting, the rule gives %0d",
             cls, model_used[cls], class_peak[cls], share_wait[cls].size(), expected);
      errors++;
    end
  endtask

  // Stream one class at line rate and check its share and the line
  task automatic share_stream(int count);
    int share_expected;
    share_expected = pool_limit(model_used, '0, scheduled_classes(), stream_class,
                                (SHARE_FRAME_LEN + 255) / 256, 1'b0);
    $display(
        "tb_txbuf_txsched: streaming %0d frames of %0d bytes on class %0d, the rule gives it %0d pages",
        count, SHARE_FRAME_LEN, stream_class, share_expected);
    for (int i = 0; i < count; i++) begin
      tb_frame_t entry;
      make_entry(stream_class, SHARE_FRAME_LEN, TX_ST_OK, -1, 1'b0, '0, entry);
      share_wait[stream_class].push_back(entry);
      stream_unreleased++;
    end
    while (stream_unreleased > 0 || lines_due.size() > 0) begin
      @(posedge clk);
      if (cycle % 5000 == 0) begin
        $display(
            "tb_txbuf_txsched: cycle %0d, %0d stream frames to release, class %0d holds %0d pages, pool free %0d",
            cycle, stream_unreleased, stream_class, model_used[stream_class], pool_free(model_used
            ));
      end
    end
    wait_cycles(int'(FREE_SLACK) + 50);
    $display(
        "tb_txbuf_txsched: stream from cycle %0d to %0d, line busy %0d cycles, idle %0d cycles in %0d gaps",
        stream_first_release, last_release, wire_busy_cycles, stream_idle_cycles, wire_gaps);
    $display("tb_txbuf_txsched: class %0d held at most %0d pages, the rule gives %0d",
             stream_class, stream_peak, share_expected);
    if (stream_peak != share_expected) begin
      $error("class %0d held at most %0d pages, the rule gives %0d", stream_class, stream_peak,
             share_expected);
      errors++;
    end
    check_held("stream drained");
  endtask

  // Two held classes fill, then a third class streams. Class 6 is shaped with no idle slope,
  // so its credit stays negative after its first frame, and the gate of class 5 stays closed.
  // Both are held from their configuration before their first request.
  task automatic share_two_held(int count, logic paced);
    cfg.cbs_class[0] <= 3'd6;
    cfg.cbs_idle_slope[0] <= '0;
    cfg.cbs_send_slope[0] <= 32'd524288;
    cfg.cbs_hi_credit[0] <= '0;
    cfg.cbs_lo_credit[0] <= -32'sd8192;
    cfg.cbs_enable <= 8'h40;
    cfg.qbv_enable <= 8'h20 | qbv_base;
    wait_cycles(20);
    held_must = 8'h60;
    share_fill(6, 6, paced, 1'b0, '0);
    share_fill(5, 4, paced, 1'b0, '0);
    share_stream(count);

    // Open the gate and stop shaping so that both drain
    held_must = '0;
    cfg.qbv_enable <= qbv_base;
    cfg.cbs_enable <= '0;
  endtask

  // A class fills to its share of 32 with the scheduler stopped, then its closed gate holds it.
  // It has CTRL.QBV with its gate open while it fills, because a class without a gate or shaper
  // would take the pool down to 8 free pages. A class with launch times far ahead is added
  // before a third class streams. It is not held, and its requests are timed.
  task automatic share_open_then_held(int count);
    flat_t launch_base;
    int    launch_us;
    if (!$value$plusargs("launch_us=%d", launch_us)) begin
      launch_us = 150;
    end
    launch_base = ahead_now + (flat_t'(launch_us) * flat_t'(1000) << 32);
    cfg.tx_enable <= 1'b0;
    cfg.gcl_admin_gates[4] <= 1'b1;
    wait_cycles(20);
    cfg.qbv_enable <= 8'h10 | qbv_base;
    wait_cycles(20);
    open_must[4] = 1'b1;
    share_fill(4, 7, 1'b0, 1'b0, '0);

    // Close its gate, which closes 4,096 ns later, then start the scheduler
    open_must[4] = 1'b0;
    cfg.gcl_admin_gates[4] <= 1'b0;
    wait_cycles(GATE_MOVE_CYCLES + 20);
    cfg.tx_enable <= 1'b1;
    wait_cycles(200);
    held_must[4] = 1'b1;
    grant_banned[4] = 1'b1;
    check_held("class 4 held");
    open_must[6] = 1'b1;
    share_fill(6, 4, 1'b0, 1'b1, launch_base);
    share_stream(count);
    check_held("class 4 still held");

    // Open the gate of class 4, and let the launch times of class 6 pass
    held_must = '0;
    open_must[6] = 1'b0;
    grant_banned = '0;
    cfg.qbv_enable <= qbv_base;
  endtask

  // Two classes post frames with launch times far ahead, one after the other, then a third
  // class streams. Neither is held, and both are limited by the timed share.
  task automatic share_two_timed(int count);
    flat_t launch_base;
    int    launch_us;
    if (!$value$plusargs("launch_us=%d", launch_us)) begin
      launch_us = 150;
    end
    launch_base  = ahead_now + (flat_t'(launch_us) * flat_t'(1000) << 32);
    open_must[7] = 1'b1;
    open_must[6] = 1'b1;
    share_fill(7, 6, 1'b0, 1'b1, launch_base);
    share_fill(6, 6, 1'b0, 1'b1, launch_base);
    share_stream(count);
    check_held("timed classes still waiting");
    open_must[7] = 1'b0;
    open_must[6] = 1'b0;
  endtask

  // Keep a ring full: top up the frames that wait for admission while refill_on is set
  task automatic share_refill(int cls);
    forever begin
      @(posedge clk);
      if (refill_on && share_wait[cls].size() < 4) begin
        tb_frame_t entry;
        make_entry(cls, $urandom_range(60, SHARE_FRAME_LEN), TX_ST_OK, -1, 1'b0, '0, entry);
        share_wait[cls].push_back(entry);
      end
    end
  endtask

  // A shaped class keeps its ring full, and its heads wait for credit between releases. The
  // scheduler is stopped now and then, also while a frame is on the wire. The class must stay
  // held in every cycle and never take more than its held pool share. Then the credit is frozen
  // below zero, and the shaper is stopped while no verdict is taken, so that only the wait
  // outcome of the waiting head holds the class. It must stay held across the next release and
  // fall at the verdict on the next head, which waits for the wire alone.
  task automatic share_held_gap(int count);
    int gap_class;
    int releases;
    int held_limit;
    int timeout;
    gap_class  = 6;
    held_limit = int'(TXBUF_RESERVED_PAGES + HELD_SHARE);
    cfg.cbs_class[0] <= CLASS_W'(gap_class);
    cfg.cbs_idle_slope[0] <= 32'd65536;
    cfg.cbs_send_slope[0] <= 32'd524288;
    cfg.cbs_hi_credit[0] <= '0;
    cfg.cbs_lo_credit[0] <= -32'sd16384;
    cfg.cbs_enable <= 8'(1 << gap_class);
    wait_cycles(20);
    held_must[gap_class] = 1'b1;
    refill_on = 1'b1;
    fork
      share_refill(gap_class);
    join_none
    $display("tb_txbuf_txsched: class %0d shaped with a full ring until %0d releases", gap_class,
             count);

    // Stop the scheduler at random points
    while (released_class[gap_class] < count) begin
      wait_cycles($urandom_range(300, 2500));
      cfg.tx_enable <= 1'b0;
      wait_cycles($urandom_range(20, 400));
      cfg.tx_enable <= 1'b1;
    end
    $display(
        "tb_txbuf_txsched: class %0d released %0d frames, granted %0d while held, peak %0d pages, held share limit %0d",
        gap_class, released_class[gap_class], held_grants[gap_class], class_peak[gap_class],
        held_limit);
    if (class_peak[gap_class] > held_limit || held_grants[gap_class] < count) begin
      $error(
          "class %0d peaked at %0d pages with %0d grants while held, expected at most %0d and %0d or more",
          gap_class, class_peak[gap_class], held_grants[gap_class], held_limit, count);
      errors++;
    end

    // Freeze the credit below zero from the next release on. The high limit of 0 leaves the
    // credit at 0 or below at a release, and the debit takes it below zero.
    releases = released_class[gap_class];
    while (released_class[gap_class] == releases) begin
      @(posedge clk);
    end
    cfg.cbs_idle_slope[0] <= '0;
    releases = released_class[gap_class];

    // Wait until the frame has left and the next head waits for credit alone, with a further
    // frame behind it in the buffer
    timeout  = cycle + 20000;
    while (lines_due.size() > 0 || cycle < last_release_class[gap_class] + 500 ||
           head_age[gap_class] != 0 || enqueued_class[gap_class] - decided_class[gap_class] < 2) begin
      @(posedge clk);
      if (cycle > timeout) begin
        $fatal(1, "class %0d has no waiting head with a frame behind it", gap_class);
      end
    end
    wait_cycles(50);
    if (released_class[gap_class] != releases || head_age[gap_class] != 0) begin
      $error("class %0d released a frame with its credit frozen below zero", gap_class);
      errors++;
    end
    outcome_pin[gap_class] = 1;
    wait_share_idle();
    $display(
        "tb_txbuf_txsched: cycle %0d, head of class %0d waits for credit alone, %0d frames queued",
        cycle, gap_class, enqueued_class[gap_class] - decided_class[gap_class]);

    // Stop the shaper while no verdict is taken
    cfg.tx_enable <= 1'b0;
    wait_cycles(20);
    held_must[gap_class] = 1'b0;
    cfg.cbs_enable <= '0;
    wait_cycles(300);
    check_held("shaper stopped without a verdict");
    if (enqueued_class[gap_class] - decided_class[gap_class] < 2) begin
      $fatal(1, "class %0d has no frame behind its head", gap_class);
    end
    fall_class = gap_class;
    fall_armed = 1'b1;
    cfg.tx_enable <= 1'b1;
    timeout = cycle + 2000;
    while (fall_armed || fall_cycle >= 0) begin
      @(posedge clk);
      if (cycle > timeout) begin
        $fatal(1, "class %0d was not released after its shaper stopped", gap_class);
      end
    end
    $display(
        "tb_txbuf_txsched: class %0d released at cycle %0d, held expected up to cycle %0d and clear from %0d",
        gap_class, fall_release, fall_release + 7, fall_release + 8);

    // Stream without the shaper, which leaves the class open
    releases = released_class[gap_class];
    class_peak[gap_class] = model_used[gap_class];
    while (released_class[gap_class] < releases + count / 2) begin
      @(posedge clk);
    end
    refill_on = 1'b0;
    $display("tb_txbuf_txsched: class %0d open, %0d more frames released, peak %0d pages",
             gap_class, released_class[gap_class] - releases, class_peak[gap_class]);
  endtask

  // The specification's table of a streaming class next to k held classes, 8-page frames
  function automatic int held_table_pages(int k);
    case (k)
      5: return 32;
      6: return 24;
      7: return 16;
      default: return 40;
    endcase
  endfunction

  // k classes are held before they fill, then class 3 streams 1,996-byte frames. Classes 7 and
  // 6 are held by the two shapers, which serve no further class, and the others by their gate,
  // closed while no list runs.
  task automatic share_held_k(int k, int count, output real rate);
    int          order       [          7] = '{7, 6, 5, 4, 2, 1, 0};
    int          expected    [NUM_CLASSES];
    int          trial       [NUM_CLASSES];
    class_mask_t held_set;
    class_mask_t shaped;
    class_mask_t gated;
    int          held_pool;
    int          held_free;
    int          stream_rule;
    int          table_pages;
    int          deadline;
    held_set = '0;
    shaped = '0;
    gated = '0;
    for (int i = 0; i < k; i++) begin
      held_set[order[i]] = 1'b1;
      if (i < 2) begin
        shaped[order[i]] = 1'b1;
      end else begin
        gated[order[i]] = 1'b1;
      end
    end

    // Check the model against the table
    trial = '{default: 0};
    held_pool = 0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (held_set[c]) begin
        trial[c] = pool_limit(trial, held_set, held_set, c, (SHARE_FRAME_LEN + 255) / 256, 1'b0);
        held_pool += pool_part(trial[c]);
      end
      expected[c] = trial[c];
    end
    held_free = pool_free(trial);
    table_pages = held_table_pages(k);
    stream_rule =
        pool_limit(trial, '0, qbv_base, stream_class, (SHARE_FRAME_LEN + 255) / 256, 1'b0);
    $display(
        "tb_txbuf_txsched: k = %0d, held classes %b (shaped %b, gated %b), model: held pool pages %0d, free %0d, stream %0d pages",
        k, held_set, shaped, gated, held_pool, held_free, stream_rule);
    if (held_pool != 8 * k || held_free != int'(TXBUF_POOL_PAGES) - 8 * k ||
        stream_rule != table_pages) begin
      $error(
          "model gives %0d held pool pages and a stream of %0d pages for k = %0d, the specification %0d and %0d",
          held_pool, stream_rule, k, 8 * k, table_pages);
      errors++;
    end

    // Hold the classes, then fill them
    cfg.cbs_class[0] <= 3'd7;
    cfg.cbs_class[1] <= 3'd6;
    for (int s = 0; s < 2; s++) begin
      cfg.cbs_idle_slope[s] <= '0;
      cfg.cbs_send_slope[s] <= 32'd524288;
      cfg.cbs_hi_credit[s]  <= '0;
      cfg.cbs_lo_credit[s]  <= -32'sd8192;
    end
    cfg.cbs_enable <= shaped;
    cfg.qbv_enable <= gated | qbv_base;
    wait_cycles(20);
    held_must = held_set;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_peak[c] = model_used[c];
      if (held_set[c]) begin
        for (int i = 0; i < 4; i++) begin
          share_post(c, 1'b0, '0);
        end
      end
    end

    // Wait until every held class has reached its share with no free in flight. The shaped
    // classes first send one frame each, which takes 1,282 cycles at 10 Gb/s.
    wait_cycles(latency_max + 1500);
    deadline = cycle + 20000;
    for (int settled = 0; settled == 0;) begin
      settled = 1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (held_set[c] && (model_used[c] != expected[c] || held_early[c] != model_used[c] ||
                            held_late[c] != model_used[c])) begin
          settled = 0;
        end
      end
      if (cycle > deadline) begin
        $error("held classes %b did not reach their shares by cycle %0d", held_set, cycle);
        errors++;
        settled = 1;
      end
      @(posedge clk);
    end
    wait_share_idle();
    check_held($sformatf("%0d held classes filled", k));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (held_set[c] && (class_peak[c] > expected[c] || model_used[c] != expected[c] ||
                          share_wait[c].size() == 0)) begin
        $error("class %0d holds %0d pages (peak %0d) with %0d frames waiting, the rule gives %0d",
               c, model_used[c], class_peak[c], share_wait[c].size(), expected[c]);
        errors++;
      end
    end

    // Stream and measure the rate from the first release
    stream_first_release = -1;
    stream_peak = 0;
    stream_idle_cycles = 0;
    wire_busy_cycles = 0;
    wire_gaps = 0;
    last_release_streaming = 1'b0;
    stream_wire_bytes = 0;
    stream_frames_sent = 0;
    line_rate_expected = rate10 || k <= 5;
    share_stream(count);
    rate = real'(stream_wire_bytes) * 8.0 / ((stream_end - real'(stream_first_release)) *
                                             (WORD_TIME / 1ns));
    $display(
        "tb_txbuf_txsched: k = %0d, stream of %0d frames at %0.2f Gb/s, %0d pages at most (table %0d), idle %0d cycles in %0d gaps, line rate %s",
        k, stream_frames_sent, rate, stream_peak, table_pages, stream_idle_cycles, wire_gaps,
        line_rate_expected ? "checked" : "not expected");
    if (stream_peak != table_pages) begin
      $error(
          "class %0d held at most %0d pages next to %0d held classes, the specification gives %0d",
          stream_class, stream_peak, k, table_pages);
      errors++;
    end

    // Open the gates and stop the shapers so that the held classes drain
    held_must = '0;
    cfg.qbv_enable <= qbv_base;
    cfg.cbs_enable <= '0;
    while (frames_done != frames_total || lines_due.size() > 0 || share_admitted.size() > 0 ||
           share_writing) begin
      @(posedge clk);
    end
    wait_cycles(int'(FREE_SLACK) + 50);
    check_held($sformatf("%0d held classes drained", k));
  endtask

  task automatic share_held_share(int count);
    int k_first;
    int k_last;
    real rates[8];
    if (!$value$plusargs("k_first=%d", k_first)) begin
      k_first = 1;
    end
    if (!$value$plusargs("k_last=%d", k_last)) begin
      k_last = 7;
    end
    if (k_first < 1 || k_last > 7 || k_first > k_last) begin
      $fatal(1, "held classes %0d to %0d, expected 1 to 7", k_first, k_last);
    end

    // Give the stream CTRL.QBV with a gate that stays open. The table gives a streaming class
    // with the share of 32, and a class without a gate or shaper would go past it.
    cfg.gcl_admin_gates[stream_class] <= 1'b1;
    wait_cycles(20);
    qbv_base[stream_class] = 1'b1;
    cfg.qbv_enable <= qbv_base;
    wait_cycles(20);
    $display("tb_txbuf_txsched: class %0d streams with CTRL.QBV and its gate open", stream_class);
    for (int k = k_first; k <= k_last; k++) begin
      share_held_k(k, count, rates[k]);
    end
    for (int k = k_first; k <= k_last; k++) begin
      $display("tb_txbuf_txsched: %0d held classes, stream of %0d pages at %0.2f Gb/s", k,
               held_table_pages(k), rates[k]);
    end
  endtask

  // Frame length of P pages at random, 0 for an error record
  function automatic int keep_length(int pages);
    int low;
    int high;
    if (pages == 0) begin
      return 0;
    end
    low  = (pages - 1) * int'(TXBUF_PAGE_BYTES) + 1;
    high = pages * int'(TXBUF_PAGE_BYTES);
    if (low < 60) begin
      low = 60;
    end
    if (high > int'(SHARE_FRAME_LEN)) begin
      high = int'(SHARE_FRAME_LEN);
    end
    return $urandom_range(low, high);
  endfunction

  // Queue frames of P pages on a class for the DMA model. P of 0 posts error records. Launch
  // times lie 2 us apart from launch_base.
  task automatic keep_post(int cls, int pages, int total, logic launch, flat_t launch_base);
    for (int i = 0; i < total; i++) begin
      tb_frame_t entry;
      flat_t at;
      at = launch_base + (flat_t'(2000 * i) << 32) + flat_t'($urandom());
      make_entry(cls, keep_length(pages), (pages == 0) ? TX_ST_DESC_ERROR : TX_ST_OK, -1, launch,
                 at, entry);
      share_wait[cls].push_back(entry);
    end
  endtask

  // Wait until no grant has come for 200 cycles and every admitted frame is written
  task automatic keep_settle();
    int grants_before;
    int grants_now;
    grants_now = -1;
    do begin
      grants_before = grants_now;
      wait_cycles(200);
      grants_now = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        grants_now += grants_class[c];
      end
    end while (grants_now != grants_before);
    wait_share_idle();
  endtask

  // Run the scheduler until every posted frame has completed and its pages are back, then stop it
  task automatic keep_drain();
    cfg.tx_enable <= 1'b1;
    while (frames_done + frames_flushed != frames_total || lines_due.size() > 0 ||
           share_admitted.size() > 0 || share_writing || share_wait_total() > 0) begin
      @(posedge clk);
    end
    wait_cycles(int'(FREE_SLACK) + 50);
    cfg.tx_enable <= 1'b0;
    wait_cycles(10);
    check_held("drained");
  endtask

  function automatic int share_wait_total();
    int total;
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      total += share_wait[c].size();
    end
    return total;
  endfunction

  // Compare the pages and waiting frames of a class with the expected values, and the pages in
  // use with the model. A waiting count below 0 is not checked.
  task automatic keep_expect(string where, int cls, int pages, int waiting);
    check_held(where);
    $display(
        "tb_txbuf_txsched: %s: class %0d holds %0d pages (%0d pool), %0d records, %0d frames refused and waiting, pool free %0d",
        where, cls, model_used[cls], pool_part(model_used[cls]), model_records[cls],
        share_wait[cls].size(), pool_free(model_used));
    if (model_used[cls] != pages || (waiting >= 0 && share_wait[cls].size() != waiting)) begin
      $error("%s: class %0d holds %0d pages with %0d frames waiting, expected %0d and %0d", where,
             cls, model_used[cls], share_wait[cls].size(), pages, waiting);
      errors++;
    end
  endtask

  // Fill a class alone with frames of P pages, with the scheduler stopped. It must stop at the
  // pages that the specification gives and the model agrees with, and refuse two more.
  task automatic keep_fill(string where, int cls, int pages, logic timed, int spec_pages,
                           flat_t launch_base);
    int model_pages;
    int total;
    class_mask_t scheduled;
    scheduled = scheduled_classes();
    model_pages = pool_limit(model_used, held_must, scheduled, cls, pages, timed);
    total = (model_pages - model_used[cls]) / pages + 2;
    $display(
        "tb_txbuf_txsched: %s: class %0d (scheduled %b, timed %b) fills with %0d frames of %0d pages, the rule gives %0d pages and the specification %0d",
        where, cls, scheduled[cls], timed, total, pages, model_pages, spec_pages);
    if (model_pages != spec_pages) begin
      $error("%s: the model gives class %0d %0d pages, the specification %0d", where, cls,
             model_pages, spec_pages);
      errors++;
    end
    keep_post(cls, pages, total, timed, launch_base);
    keep_settle();
    keep_expect(where, cls, spec_pages, 2);
  endtask

  // Keep a ring topped up with frames of random size, error records among them
  task automatic keep_refill(int cls);
    forever begin
      @(posedge clk);
      if (refill_on && share_wait[cls].size() < 4) begin
        keep_post(cls, ($urandom_range(0, 19) == 0) ? 0 : $urandom_range(1, 8), 1, 1'b0, '0);
      end
    end
  endtask

  // A class without gate or shaper fills alone and keeps 8 pool pages free. A second class then
  // gets its own 8 pages and those 8, grows as the first sends, and keeps the first at 32. Error
  // records fill the records of a class. Random frames on three such classes follow, with the
  // scheduler stopped now and then.
  task automatic share_keep(int count);
    int first;
    int second;
    int third;
    int released;
    first = 2;
    second = 1;
    third = 0;
    open_must[first] = 1'b1;
    open_must[second] = 1'b1;
    open_must[third] = 1'b1;
    cfg.tx_enable <= 1'b0;
    wait_cycles(10);

    // Records: 64 error records in one class, the 65th refused
    keep_post(third, 0, CLASS_RECORDS + 1, 1'b0, '0);
    keep_settle();
    keep_expect("error records", third, 0, 1);
    if (model_records[third] != int'(CLASS_RECORDS) || grants_class[third] != int'(CLASS_RECORDS) ||
        refusals_class[third] == 0) begin
      $error(
          "class %0d took %0d records in %0d grants with %0d refusals, expected %0d and refusals",
          third, model_records[third], grants_class[third], refusals_class[third], CLASS_RECORDS);
      errors++;
    end
    keep_drain();

    // One class alone, with 1-page frames and then with 8-page frames
    keep_fill("1-page frames alone", first, 1, 1'b0,
              int'(TXBUF_RESERVED_PAGES + TXBUF_POOL_PAGES - POOL_KEEP), '0);
    keep_drain();
    keep_fill("8-page frames alone", first, 8, 1'b0,
              int'(TXBUF_RESERVED_PAGES + TXBUF_POOL_PAGES - POOL_KEEP), '0);
    if (pool_free(model_used) != int'(POOL_KEEP)) begin
      $error("%0d pool pages free after class %0d filled, expected %0d", pool_free(model_used),
             first, POOL_KEEP);
      errors++;
    end

    // A second class gets its own 8 pages and the 8 free pool pages, and no more while the first
    // class keeps its frames
    keep_post(second, 8, 6, 1'b0, '0);
    keep_settle();
    keep_expect("second class starts", second, 16, 4);
    wait_cycles(2000);
    keep_expect("second class waits", second, 16, 4);

    // Let the first class send four frames. Each 8 pages it returns go to the second class up
    // to 32 pool pages, and after that the first class regrows to 32 and no further, because the
    // second holds 24 or more pool pages and leaves fewer than 16 free.
    released = released_class[first];
    $display("tb_txbuf_txsched: class %0d sends four frames", first);
    cfg.tx_enable <= 1'b1;
    while (released_class[first] < released + 4) begin
      @(posedge clk);
    end
    cfg.tx_enable <= 1'b0;
    while (lines_due.size() > 0) begin
      @(posedge clk);
    end
    wait_cycles(int'(FREE_SLACK) + 50);
    keep_settle();
    keep_expect("first class sent four frames", second, 40, 1);
    keep_expect("first class sent four frames", first, 40, 1);

    // The first class leaves, and the second grows past 32 while 8 pool pages stay free
    keep_post(second, 8, 6, 1'b0, '0);
    keep_drain();
    $display("tb_txbuf_txsched: class %0d peaked at %0d pages, %0d grants past 32 pool pages",
             second, class_peak[second], keep_grants[second]);
    if (class_peak[second] != int'(TXBUF_RESERVED_PAGES + TXBUF_POOL_PAGES - POOL_KEEP) ||
        keep_grants[second] == 0) begin
      $error("class %0d peaked at %0d pages with %0d grants past 32 pool pages, expected %0d",
             second, class_peak[second], keep_grants[second],
             TXBUF_RESERVED_PAGES + TXBUF_POOL_PAGES - POOL_KEEP);
      errors++;
    end

    // Random frames on three classes without gate or shaper
    $display("tb_txbuf_txsched: random frames on classes %0d, %0d and %0d until %0d releases",
             third, second, first, count);
    released  = released_class[first] + released_class[second] + released_class[third];
    refill_on = 1'b1;
    fork
      keep_refill(first);
      keep_refill(second);
      keep_refill(third);
    join_none
    cfg.tx_enable <= 1'b1;
    while (released_class[first] + released_class[second] + released_class[third] <
           released + count) begin
      wait_cycles($urandom_range(300, 3000));
      cfg.tx_enable <= 1'b0;
      wait_cycles($urandom_range(20, 1500));
      cfg.tx_enable <= 1'b1;
    end
    refill_on = 1'b0;
    keep_drain();
    cfg.tx_enable <= 1'b1;
  endtask

  // Classes with CTRL.QBV, CTRL.CBS or CTRL.LAUNCH keep the share of 32 for untimed requests, and a
  // timed request keeps the timed share
  task automatic share_keep_gated();
    int    cls;
    int    timed_class;
    int    decided_before;
    flat_t launch_base;
    cls = 2;
    timed_class = 5;
    cfg.tx_enable <= 1'b0;

    // CTRL.QBV with the gate open, so the class is not held
    cfg.gcl_admin_gates[cls] <= 1'b1;
    wait_cycles(20);
    cfg.qbv_enable <= class_mask_t'(1 << cls);
    wait_cycles(20);
    open_must[cls] = 1'b1;
    keep_fill("CTRL.QBV, 8-page frames", cls, 8, 1'b0,
              int'(TXBUF_RESERVED_PAGES + TXBUF_OPEN_SHARE), '0);
    keep_drain();

    // CTRL.CBS on a class that no shaper serves, so it is not held
    cfg.qbv_enable <= '0;
    cfg.cbs_enable <= class_mask_t'(1 << cls);
    wait_cycles(20);
    $display("tb_txbuf_txsched: shapers serve classes %0d and %0d with CTRL.CBS %b",
             cfg.cbs_class[0], cfg.cbs_class[1], cfg.cbs_enable);
    keep_fill("CTRL.CBS, 1-page frames", cls, 1, 1'b0,
              int'(TXBUF_RESERVED_PAGES + TXBUF_OPEN_SHARE), '0);
    keep_drain();
    cfg.cbs_enable <= '0;
    cfg.gcl_admin_gates[cls] <= 1'b0;
    wait_cycles(20);

    // CTRL.LAUNCH alone, frames without launch time
    cfg.launch_enable[cls] <= 1'b1;
    wait_cycles(20);
    keep_fill("CTRL.LAUNCH, 8-page frames", cls, 8, 1'b0,
              int'(TXBUF_RESERVED_PAGES + TXBUF_OPEN_SHARE), '0);
    keep_drain();
    cfg.launch_enable[cls] <= 1'b0;
    wait_cycles(20);

    // Timed frames of a class with CTRL.LAUNCH, launch times far ahead, scheduler running
    open_must[timed_class] = 1'b1;
    cfg.tx_enable <= 1'b1;
    launch_base = ahead_now + (flat_t'(40000) << 32);
    keep_fill("timed 8-page frames", timed_class, 8, 1'b1,
              int'(TXBUF_RESERVED_PAGES + 2 * HELD_SHARE), launch_base);
    keep_drain();
    cfg.tx_enable <= 1'b1;

    // Frames without launch time behind a launch-time head that waits far ahead. The head waits
    // for its position, so the class is not held, and the frames behind it get the share of 32.
    launch_base = ahead_now + (flat_t'(40000) << 32);
    decided_before = decided_class[timed_class];
    keep_post(timed_class, 8, 1, 1'b1, launch_base);
    keep_settle();
    keep_expect("launch-time head", timed_class, 8, 0);
    keep_fill("untimed 1-page frames behind the head", timed_class, 1, 1'b0,
              int'(TXBUF_RESERVED_PAGES + TXBUF_OPEN_SHARE), '0);
    if (decided_class[timed_class] != decided_before) begin
      $error("class %0d took a decision before the launch time of its head", timed_class);
      errors++;
    end
    keep_drain();
    cfg.tx_enable <= 1'b1;
  endtask

  // Scheduling bits of keep_cfg
  localparam int unsigned CTRL_QBV = 0;
  localparam int unsigned CTRL_CBS = 1;
  localparam int unsigned CTRL_LAUNCH = 2;

  function automatic string ctrl_name(int kind);
    case (kind)
      CTRL_QBV: return "CTRL.QBV";
      CTRL_CBS: return "CTRL.CBS";
      default:  return "CTRL.LAUNCH";
    endcase
  endfunction

  // Write CTRL.QBV, CTRL.CBS or CTRL.LAUNCH of a class at the next clock edge
  task automatic keep_ctrl_write(int cls, int kind, logic value);
    @(posedge clk);
    case (kind)
      CTRL_QBV: cfg.qbv_enable[cls] <= value;
      CTRL_CBS: cfg.cbs_enable[cls] <= value;
      default:  cfg.launch_enable[cls] <= value;
    endcase
  endtask

  // Drop every admitted frame at the clear of a TX soft reset, with its pages, its record and a
  // completion that waits in the scheduler. Held bits and wait outcomes start again from 0.
  task automatic share_clear();
    int flushed;
    flushed = frames_total - frames_done - frames_flushed - share_wait_total() -
        share_admitted.size();
    frames_flushed += flushed;
    decided.delete();
    returns_due.delete();
    frees_due.delete();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      model_used[c] = 0;
      model_records[c] = 0;
      held_early[c] = 0;
      held_late[c] = 0;
      outcome_model[c] = 0;
      timed_last[c] = 0;
    end
    for (int i = 0; i < 4; i++) begin
      terms_seen[i] = '0;
    end
    unwritten_pages = 0;
    clear_cycle = cycle;
    clear_grant = -1;

    $display("tb_txbuf_txsched: TX soft reset clears at cycle %0d, %0d admitted frames dropped",
             cycle, flushed);
  endtask

  // TX soft reset in a pool share case. Offers stop and every admitted frame is written, then
  // releases stop and the rings are emptied. Frames of P pages are posted on a class before the
  // clear, and the first is offered a given number of cycles after the first cycle after it.
  task automatic share_soft_reset(int cls, int pages, int total, int delay);
    share_hold = 1'b1;
    wait_share_idle();
    cfg.tx_stop <= 1'b1;
    wait_cycles(2);
    while (!cfg.txsched_idle || lines_due.size() > 0) begin
      @(posedge clk);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      frames_flushed += share_wait[c].size();
      share_wait[c].delete();
    end
    keep_post(cls, pages, total, 1'b0, '0);
    @(negedge clk);
    cfg.tx_clear = 1'b1;
    @(posedge clk);
    if (delay == 0) begin
      share_hold = 1'b0;
    end
    @(negedge clk);
    cfg.tx_clear = 1'b0;
    cfg.tx_stop  = 1'b0;
    if (delay > 0) begin
      wait_cycles(delay);
      share_hold = 1'b0;
    end
    keep_settle();
    $display("tb_txbuf_txsched: first grant after the clear at cycle %0d, the clear at %0d",
             clear_grant, clear_cycle);
    if (clear_grant != clear_cycle + 1 + delay) begin
      $error("class %0d was not granted in cycle %0d after the clear", cls, 1 + delay);
      errors++;
    end
  endtask

  // A CTRL write clears the scheduling bit of a class that holds 32 pool pages with a refused
  // frame waiting, sets it again with a frame offered around the write, and toggles it while no
  // frame waits. The rounds take CTRL.QBV, CTRL.CBS and CTRL.LAUNCH in turn. With soft_reset set,
  // every other round ends in a TX soft reset with the bit set, after which the class refills to
  // the share of 32.
  task automatic share_keep_cfg(int rounds);
    int cls;
    int soft_resets;
    cls = 2;
    if (!$value$plusargs("soft_reset=%d", soft_resets)) begin
      soft_resets = 0;
    end
    cfg.tx_enable <= 1'b0;
    cfg.gcl_admin_gates[cls] <= 1'b1;
    wait_cycles(20);
    open_must[cls] = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      int kind;
      int offset;
      int granted_before;
      kind = round % 3;
      keep_ctrl_write(cls, kind, 1'b1);
      wait_cycles(20);
      $display("tb_txbuf_txsched: round %0d with %s", round, ctrl_name(kind));

      // Fill to 32 pool pages, one frame refused
      keep_post(cls, 8, 6, 1'b0, '0);
      keep_settle();
      keep_expect("scheduled class full", cls, 40, 1);

      // Clear the bit: room 0 in the cycle after the store takes it, and the waiting frame in
      // within three cycles of the write
      wait_cycles($urandom_range(0, 7));
      keep_ctrl_write(cls, kind, 1'b0);
      wait_cycles(10);
      $display(
          "tb_txbuf_txsched: bit cleared, grant %0d cycles after the configuration shows it, room %0d %0d %0d %0d",
          change_grant[cls], change_room[cls][0], change_room[cls][1], change_room[cls][2],
          change_room[cls][3]);
      if (change_grant[cls] < 0 || change_grant[cls] > 2 || change_room[cls][1] != 0) begin
        $error(
            "class %0d granted %0d cycles after the configuration showed the write, room %0d in the cycle after, expected 0 to 2 cycles and room 0",
            cls, change_grant[cls], change_room[cls][1]);
        errors++;
      end
      keep_settle();
      keep_expect("bit cleared", cls, 48, 0);

      // Set the bit again with a frame offered from up to 3 cycles before to 3 cycles after the
      // write. The frame fits the share of an unscheduled class, and not that of 32.
      offset = $urandom_range(0, 6) - 3;
      granted_before = grants_class[cls];
      if (offset < 0) begin
        keep_post(cls, 8, 1, 1'b0, '0);
        wait_cycles(-offset - 1);
        keep_ctrl_write(cls, kind, 1'b1);
      end else begin
        keep_ctrl_write(cls, kind, 1'b1);
        wait_cycles(offset);
        keep_post(cls, 8, 1, 1'b0, '0);
      end
      keep_settle();
      $display("tb_txbuf_txsched: bit set with a frame offered at %0d cycles, %s", offset,
               (grants_class[cls] > granted_before) ? "granted" : "refused");
      keep_expect("bit set", cls, (grants_class[cls] > granted_before) ? 56 : 48,
                  (grants_class[cls] > granted_before) ? 0 : 1);
      if (offset >= 2 && grants_class[cls] > granted_before) begin
        $error("class %0d took a frame offered %0d cycles after its %s was written", cls, offset,
               ctrl_name(kind));
        errors++;
      end

      // Toggle the bit while no frame waits
      if (share_wait[cls].size() == 0) begin
        for (int toggle = 0; toggle < 6; toggle++) begin
          wait_cycles($urandom_range(1, 5));
          keep_ctrl_write(cls, kind, toggle[0]);
        end
        wait_cycles(10);
      end

      // Reset with the bit set. The store keeps its copy, so the class refills to 32 pool pages.
      // The first frame is offered in the first cycle after the clear, or 5 cycles later so that
      // no grant hides the room of the cycles after the clear.
      if (soft_resets != 0 && round % 2 == 1) begin
        keep_ctrl_write(cls, kind, 1'b1);
        wait_cycles(10);
        share_soft_reset(cls, 8, 6, (round % 4 == 1) ? 0 : 5);
        keep_expect($sformatf("refilled after a TX soft reset with %s", ctrl_name(kind)), cls, 40,
                    1);
      end
      keep_ctrl_write(cls, kind, 1'b0);
      keep_drain();
    end
    open_must[cls] = 1'b0;
    cfg.gcl_admin_gates[cls] <= 1'b0;
    cfg.tx_enable <= 1'b1;
  endtask

  // Check one row of the specification's table of far-ahead launch-time classes. The table gives
  // a streaming class with a gate or shaper, and the text a streaming class without either.
  task automatic share_table_row(string row, int first_used, logic first_timed, int pages,
                                 logic stream_gated, int first_pool, int second_pool,
                                 int stream_pages);
    int trial[NUM_CLASSES];
    int got_first;
    int got_second;
    int got_stream;
    class_mask_t gated;
    gated = stream_gated ? class_mask_t'(1 << 3) : '0;
    trial = '{default: 0};
    trial[7] = first_used;
    if (first_timed) begin
      trial[7] = pool_limit(trial, '0, gated, 7, pages, 1'b1);
    end
    got_first  = pool_part(trial[7]);
    trial[6]   = pool_limit(trial, '0, gated, 6, pages, 1'b1);
    got_second = pool_part(trial[6]);
    got_stream = pool_limit(trial, '0, gated, 3, pages, 1'b0);
    $display(
        "tb_txbuf_txsched: model, %s with %0d-page frames: pool pages %0d and %0d, stream %0d pages (%s)",
        row, pages, got_first, got_second, got_stream,
        stream_gated ? "gated" : "no gate or shaper");
    if (got_first != first_pool || got_second != second_pool || got_stream != stream_pages) begin
      $error(
          "model gives %0d, %0d and %0d pages for %s with %0d-page frames, the specification %0d, %0d and %0d",
          got_first, got_second, got_stream, row, pages, first_pool, second_pool, stream_pages);
      errors++;
    end
  endtask

  // A class without a gate or shaper fills first, then a launch-time class
  task automatic share_keep_row(int pages, int stream_pages, int timed_pool);
    int trial[NUM_CLASSES];
    int got_stream;
    int got_timed;
    trial = '{default: 0};
    trial[3] = pool_limit(trial, '0, '0, 3, pages, 1'b0);
    got_stream = trial[3];
    trial[6] = pool_limit(trial, '0, '0, 6, pages, 1'b1);
    got_timed = pool_part(trial[6]);
    $display(
        "tb_txbuf_txsched: model, a class without gate or shaper then a launch-time class with %0d-page frames: stream %0d pages, timed pool pages %0d",
        pages, got_stream, got_timed);
    if (got_stream != stream_pages || got_timed != timed_pool) begin
      $error(
          "model gives a stream of %0d pages and %0d timed pool pages with %0d-page frames, the specification %0d and %0d",
          got_stream, got_timed, pages, stream_pages, timed_pool);
      errors++;
    end
  endtask

  // Check the model against the specification's table before the run. Class 6 fills last and is
  // the only timed class in the first row, so class 7 is left empty there.
  task automatic share_table_check();
    share_table_row("one launch-time class", 0, 1'b0, 8, 1'b1, 0, 16, 40);
    share_table_row("one launch-time class", 0, 1'b0, 1, 1'b1, 0, 21, 40);
    share_table_row("two launch-time classes", 0, 1'b1, 8, 1'b1, 16, 16, 40);
    share_table_row("two launch-time classes", 0, 1'b1, 1, 1'b1, 21, 14, 37);
    share_table_row("a full class and a launch-time class", 40, 1'b0, 8, 1'b1, 32, 8, 32);
    share_table_row("a full class and a launch-time class", 40, 1'b0, 1, 1'b1, 32, 10, 30);
    share_table_row("one launch-time class", 0, 1'b0, 8, 1'b0, 0, 16, 48);
    share_table_row("one launch-time class", 0, 1'b0, 1, 1'b0, 0, 21, 43);
    share_keep_row(8, 64, 8);
    share_keep_row(1, 64, 8);
  endtask

  task automatic run_share(int count);
    string fill;
    string scenario;
    if (!$value$plusargs("fill=%s", fill)) begin
      fill = "burst";
    end
    if (!$value$plusargs("case=%s", scenario)) begin
      scenario = "two_held";
    end
    if (!$value$plusargs("free_shift=%d", free_shift)) begin
      free_shift = 0;
    end
    if (rate10 && scenario != "held_share") begin
      $fatal(1, "the pool share case %s runs at 25 Gb/s only", scenario);
    end
    share_table_check();
    stream_class = 3;
    open_must = 8'h08;
    fork
      share_reserver();
      share_writer();
    join_none
    $display("tb_txbuf_txsched: pool share case %s, %s fill, read latency %0d to %0d cycles",
             scenario, fill, latency_min, latency_max);

    case (scenario)
      "two_held": share_two_held(count, fill == "paced");
      "open_then_held": share_open_then_held(count);
      "two_timed": share_two_timed(count);
      "held_gap": share_held_gap(count);
      "held_share": share_held_share(count);
      "keep": share_keep(count);
      "keep_gated": share_keep_gated();
      "keep_cfg": share_keep_cfg(count);
      default: $fatal(1, "unknown pool share case %s", scenario);
    endcase

    // Let the held classes drain
    while (frames_done + frames_flushed != frames_total || lines_due.size() > 0 ||
           share_admitted.size() > 0 || share_writing) begin
      @(posedge clk);
    end
    wait_cycles(int'(FREE_SLACK) + 50);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (grants_class[c] + refusals_class[c] > 0) begin
        $display("tb_txbuf_txsched: class %0d granted %0d and refused %0d offers", c,
                 grants_class[c], refusals_class[c]);
      end
    end
    $display(
        "tb_txbuf_txsched: %0d offers checked, %0d against the rule, room off in %0d class cycles (%0d above the true room) and in %0d class cycles after a clear, held off in %0d",
        offers_checked, rule_errors, room_errors, room_over, clear_room_errors, held_errors);
    $display(
        "tb_txbuf_txsched: held bits checked in %0d %0d %0d %0d %0d %0d %0d %0d cycles of classes 0 to 7, %0d off the model, %0d grants over the held share",
        held_model_checked[0], held_model_checked[1], held_model_checked[2], held_model_checked[3],
        held_model_checked[4], held_model_checked[5], held_model_checked[6], held_model_checked[7],
        held_model_errors, held_grant_errors);
    $display(
        "tb_txbuf_txsched: grants past 32 pool pages of classes 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d, %0d with fewer than 8 pool pages free after, %0d offers in a CTRL window",
        keep_grants[0], keep_grants[1], keep_grants[2], keep_grants[3], keep_grants[4],
        keep_grants[5], keep_grants[6], keep_grants[7], keep_errors, window_offers);
    $display("tb_txbuf_txsched: pages in use outside the model's range in %0d cycles",
             level_errors);
    $display("tb_txbuf_txsched: line idle %0d cycles while class %0d had frames posted",
             stream_idle_cycles, stream_class);
    $display("tb_txbuf_txsched: peak pages of classes 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
             class_peak[0], class_peak[1], class_peak[2], class_peak[3], class_peak[4],
             class_peak[5], class_peak[6], class_peak[7]);
    share_running = 1'b0;
    check_held("drained");
    check_all_free("share");
  endtask

  // Error records with and without lines
  task automatic run_discard(int count);
    for (int i = 0; i < count; i++) begin
      int cls;
      int len;
      cls = $urandom_range(0, 7);
      len = $urandom_range(60, 1996);
      case ($urandom_range(
          0, 3
      ))
        0: post(cls, len, TX_ST_BUS_ERROR, $urandom_range(0, (len + 31) / 32), 1'b0, 0);
        1: post(cls, 0, TX_ST_DESC_ERROR, 0, 1'b0, 0);
        default: post(cls, len, TX_ST_OK, -1, 1'b0, 0);
      endcase
    end
    wait_drained();
    check_all_free("discard");
  endtask

  // Stop, drain, clear for one cycle, and reserve in the first cycle after
  task automatic soft_reset();
    writer_hold = 1'b1;
    while (writer_busy) begin
      @(posedge clk);
    end
    cfg.tx_stop <= 1'b1;
    while (!cfg.txsched_idle || lines_due.size() > 0) begin
      @(posedge clk);
    end
    @(negedge clk);
    cfg.tx_clear = 1'b1;
    @(negedge clk);
    cfg.tx_clear   = 1'b0;
    page.rsv_valid = 1'b1;
    page.rsv_class = 3'd5;
    page.rsv_pages = 4'd8;
    settle_half();
    if (!page.rsv_ready) begin
      $error("reservation refused in the first cycle after the clear");
      errors++;
    end
    @(negedge clk);
    page.rsv_valid = 1'b0;
    check_flush();

    // Clear once more to drop the probe reservation
    @(negedge clk);
    cfg.tx_clear = 1'b1;
    @(negedge clk);
    cfg.tx_clear = 1'b0;
    cfg.tx_stop <= 1'b0;
    writer_hold = 1'b0;
  endtask

  // Frames still queued at the clear never complete
  task automatic check_flush();
    int flushed;
    flushed = frames_total - frames_done - frames_flushed - pending.size();
    frames_flushed += flushed;
    $display("tb_txbuf_txsched: soft reset at cycle %0d flushed %0d queued frames", cycle, flushed);
  endtask

  task automatic run_reset(int count);
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < count; i++) begin
        post($urandom_range(0, 7), $urandom_range(60, 1996), TX_ST_OK, -1, 1'b0, 0);
      end
      wait_cycles($urandom_range(200, 2000));
      soft_reset();
      check_all_free("reset");
    end
    for (int i = 0; i < count; i++) begin
      post($urandom_range(0, 7), $urandom_range(60, 1996), TX_ST_OK, -1, 1'b0, 0);
    end
    wait_drained();
    check_all_free("after reset");
  endtask

  initial begin
    int count;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "stream";
    end
    if (!$value$plusargs("name=%s", run_name)) begin
      run_name = {"txbuf_", test_name};
    end
    if (!$value$plusargs("rate10=%d", count)) begin
      count = 0;
    end
    rate10 = (count != 0);
    if (!$value$plusargs("ready=%d", cpl_ready_pct)) begin
      cpl_ready_pct = 100;
    end
    if (!$value$plusargs("count=%d", count)) begin
      count = 100;
    end

    incr_now = INCR_NOMINAL;
    cycle = 0;
    phase_offset = $urandom_range(0, 4);
    ahead_now = (flat_t'(64'd77777777) * flat_t'(64'd1000000000) << 32) + flat_t'($urandom());
    ahead_hist[0] = ahead_now;
    frames_total = 0;
    frames_done = 0;
    frames_flushed = 0;
    errors = 0;
    lines_seen = 0;
    writer_hold = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rsv_grants[c] = 0;
      held_early[c] = 0;
      held_late[c] = 0;
      model_used[c] = 0;
      model_records[c] = 0;
      grants_class[c] = 0;
      refusals_class[c] = 0;
      room_expected[c] = 0;
      room_alternative[c] = 0;
      timed_last[c] = 1'b0;
      class_peak[c] = 0;
      outcome_model[c] = 0;
      outcome_pin[c] = -1;
      capable_age[c] = int'(CAPABLE_CYCLES) + 1;
      head_age[c] = 3;
      held_model_checked[c] = 0;
      held_grants[c] = 0;
      enqueued_class[c] = 0;
      decided_class[c] = 0;
      released_class[c] = 0;
      last_release_class[c] = 0;
      keep_grants[c] = 0;
      scheduled_change_cycle[c] = -100;
      change_grant[c] = -1;
      for (int k = 0; k < 4; k++) begin
        change_room[c][k] = -1;
      end
      admin_gate_cycle[c] = -int'(GATE_MOVE_CYCLES) - 1;
    end
    for (int i = 0; i < 4; i++) begin
      terms_seen[i] = '0;
    end
    for (int i = 0; i < 3; i++) begin
      scheduled_seen[i] = '0;
    end
    window_offers = 0;
    keep_errors = 0;
    gates_last = '0;
    qbv_base = '0;
    held_known_q = '0;
    held_value_q = '0;
    held_known_qq = '0;
    held_value_qq = '0;
    held_model_errors = 0;
    held_grant_errors = 0;
    fall_class = 0;
    fall_armed = 1'b0;
    fall_cycle = -1;
    fall_release = -1;
    line_rate_expected = 1'b1;
    refill_on = 1'b0;
    stream_wire_bytes = 0;
    stream_frames_sent = 0;
    stream_end = 0.0;
    share_running = 1'b0;
    share_writing = 1'b0;
    share_hold = 1'b0;
    clear_cycle = -1;
    clear_grant = -1;
    share_next_class = 0;
    stream_class = -1;
    stream_unreleased = 0;
    stream_first_release = -1;
    stream_peak = 0;
    offers_checked = 0;
    stream_idle_cycles = 0;
    rule_errors = 0;
    room_errors = 0;
    clear_room_errors = 0;
    room_over = 0;
    held_errors = 0;
    free_shift = 0;
    last_release = 0;
    last_release_wire = 0;
    last_release_streaming = 1'b0;
    wire_idle_cycles = 0;
    wire_busy_cycles = 0;
    wire_gaps = 0;
    unwritten_pages = 0;
    level_errors = 0;
    if (!$value$plusargs("latency_min=%d", latency_min)) begin
      latency_min = (test_name == "share") ? 390 : 78;
    end
    if (!$value$plusargs("latency_max=%d", latency_max)) begin
      latency_max = 390;
    end

    cfg.tx_enable       = 1'b1;
    cfg.sweep_busy      = 1'b0;
    cfg.rate_10g        = rate10;
    cfg.tx_stop         = 1'b0;
    cfg.tx_clear        = 1'b0;
    cfg.launch_enable   = '0;
    cfg.qbv_enable      = '0;
    cfg.cbs_enable      = '0;
    cfg.tx_sa_exhausted = '0;

    // Shapers idle, no gate list and every gate closed while no list runs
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
      cfg.tx_sc[s] = '0;
      cfg.tx_sc[s].enable = 1'b1;
      cfg.tx_sc[s].include_sci = s[1];
      cfg.tx_sc_next[s] = cfg.tx_sc[s];
    end
    for (int s = 0; s < TX_SAS; s++) begin
      cfg.tx_sa[s].in_use = 1'b1;
      cfg.tx_sa[s].suite  = SUITE_GCM_AES_256;
      cfg.tx_sa_next[s]   = cfg.tx_sa[s];
    end
    page.rsv_valid = 1'b0;
    page.rsv_class = '0;
    page.rsv_pages = '0;
    page.rsv_timed = 1'b0;
    page.wr_valid = 1'b0;
    page.wr_class = '0;
    page.wr_data = '0;
    page.fr_valid = 1'b0;
    page.fr_class = '0;
    page.fr = '0;
    page.fr_rsv_pages = '0;
    release_bus.pn_valid = 1'b0;
    sfd.valid = 1'b0;
    sfd.preempt = 1'b0;
    tx_cpl.ready = 1'b0;

    // Check the rule and the room of the pool share test from the first cycle after the reset.
    // CTRL holds its reset values through the reset, and CTRL.LAUNCH of classes 4 to 7 is set
    // from the second cycle after it.
    open_must = '0;
    held_must = '0;
    grant_banned = '0;
    held_last = '0;
    room_known = 1'b0;
    share_running = (test_name == "share");
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg.launch_enable <= 8'hF0;
    @(posedge clk);
    $display("tb_txbuf_txsched: %s at %s, phase %0d", test_name, rate10 ? "10G" : "25G",
             phase_offset);

    case (test_name)
      "stream":  run_stream(count);
      "full":    run_full();
      "pool":    run_pool();
      "discard": run_discard(count);
      "reset":   run_reset(count);
      "share":   run_share(count);
      default:   $fatal(1, "unknown test %s", test_name);
    endcase

    $display("tb_txbuf_txsched: %0d frames, %0d completed, %0d flushed, %0d lines checked",
             frames_total, frames_done, frames_flushed, lines_seen);
    if (errors == 0) begin
      $display("TEST PASSED %s", run_name);
    end else begin
      $display("tb_txbuf_txsched: %0d checks failed", errors);
      $error("TEST FAILED %s", run_name);
    end
    $finish;
  end

endmodule
