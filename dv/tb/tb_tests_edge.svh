// Step, list-change and SA-commit edge tests

  // Release class of the SA commit tests
  localparam int EDGE_CLASS = 6;
  localparam int EDGE_SC = 2;
  // A commit whose write handshake lies this many cycles or more before the release of a frame
  // is in force for it, one that lies one cycle less before it may be, and a later one is not
  localparam longint EDGE_COMMIT_LEAD = 2;
  // Commit handshakes placed from 8 cycles before the release to 1 cycle after it
  localparam longint EDGE_COMMIT_FIRST = -8;
  localparam longint EDGE_COMMIT_LAST = 1;
  localparam int EDGE_COMMIT_TRIES = 3;
  localparam int EDGE_FRAME_LEN = 150;

  // List of the step test, cycle 25,047 ns, and the lead time past its change time at the step
  localparam longint EDGE_STEP_CYCLE_NS = 25_047;
  localparam longint EDGE_STEP_ENTRY0_NS = 10_489;
  localparam longint EDGE_STEP_ENTRY1_NS = 14_558;
  localparam longint EDGE_STEP_LEAD_NS = 2_028;
  localparam longint EDGE_STEP_NS = -3_282;
  // Time ahead that passes from the call of the step write until the step reaches time ahead
  localparam longint EDGE_STEP_WRITE_NS = 36;
  // Lead time plus this much is where the re-derivation looks for its cycle boundary
  localparam longint EDGE_REDERIVE_REACH_NS = 256;

  `TB_TEST(gcl_step_before_t0)
  `TB_TEST(gcl_change_short_cut)
  `TB_TEST(sa_commit_at_release)

  // Directed frame whose status the rules give exactly
  typedef struct {
    qbv_frame frame;
    int status;
  } edge_expect_t;

  edge_expect_t edge_expects[$];

  task automatic edge_send(int cls, bit launch, mtime_t launch_time, int frame_len, int status,
                           string label);
    qbv_frame f;
    edge_expect_t e;
    qbv_send(cls, launch, launch_time, frame_len, 1'b0, 0, f, status, label);
    e.frame  = f;
    e.status = status;
    edge_expects.push_back(e);
  endtask

  // Every directed frame completed with its status, with no outcome left open
  function automatic void edge_check_expects();
    foreach (edge_expects[i]) begin
      qbv_frame f;
      f = edge_expects[i].frame;
      if (!f.post.done) begin
        fail($sformatf("%s: cookie %0d has no completion", f.label, f.post.cookie));
      end else if (f.post.status != edge_expects[i].status) begin
        fail($sformatf("%s: cookie %0d completed %s, expected %s", f.label, f.post.cookie,
                       status_name(f.post.status), status_name(edge_expects[i].status)));
      end else begin
        $display("%s: %s: %s as expected", name, f.label, status_name(f.post.status));
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Backward step to before the first change time of a list
  // ---------------------------------------------------------------------
  // A list whose change time T0 lies less than one cycle after time zero runs, and a step takes
  // the lead time back to before T0 - 256 ns, so the cycle boundary that the re-derivation
  // finds is T0 - C, below time zero. The list must run on from there with entry 1 in force,
  // settling must end within its bound, and every gated class must go on sending.
  task automatic test_gcl_step_before_t0();
    ul_gate_list l;
    mtime_t base;
    mtime_t change;
    mtime_t stepped_to;
    mtime_t lead;
    mtime_t settled;
    mtime_t entry1;
    qbv_adjustment a;
    set_memory_random(0);
    qbv_start();
    edge_expects.delete();
    qbv_rate_from_plusarg();

    // Classes 1, 2 and 5 with launch times, 3 and 4 without, all gated
    qbv_ring(1, 1'b1, 1'b1);
    qbv_ring(2, 1'b1, 1'b1);
    qbv_ring(3, 1'b0, 1'b1);
    qbv_ring(4, 1'b0, 1'b1);
    qbv_ring(5, 1'b1, 1'b1);
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);

    // Entry 0 opens classes 0 to 4, 6 and 7, entry 1 classes 0, 2, 3, 5 and 6
    base = ns_after(qbv_now(), 8_000);
    base = {base[95:32], 32'h0};
    l = qbv_list(base, EDGE_STEP_CYCLE_NS, '{8'hDF, 8'h6D}, '{EDGE_STEP_ENTRY0_NS,
                                                              EDGE_STEP_ENTRY1_NS});
    qbv_install(l, change);
    $display("%s: list of cycle %0d ns from T0 = %s, so T0 - C is %0d ns", name,
             EDGE_STEP_CYCLE_NS, mtime_str(change), longint'(change[95:32]) - EDGE_STEP_CYCLE_NS);
    if (change[95:32] >= 64'(EDGE_STEP_CYCLE_NS)) begin
      fail($sformatf("T0 %s leaves no cycle boundary below time zero", mtime_str(change)));
    end

    // Frames before the step, sent in the first cycle of entry 0
    edge_send(3, 1'b0, '0, 200, TX_ST_OK, "class 3 posted before T0");
    edge_send(4, 1'b0, '0, 200, TX_ST_OK, "class 4 posted before T0");
    edge_send(1, 1'b1, ns_after(change, 500), EDGE_FRAME_LEN, TX_ST_OK, "class 1 due at T0 + 500");
    edge_send(2, 1'b1, ns_after(change, 900), EDGE_FRAME_LEN, TX_ST_OK, "class 2 due at T0 + 900");

    // Step back on the idle wire, with receive frames to time it
    qbv_wait_ahead(ns_after(change, EDGE_STEP_LEAD_NS - GCL_LEAD_NS - 600));
    qbv_rx_load(rate10 ? 20 : 40);
    qbv_wait_ahead(ns_after(change, EDGE_STEP_LEAD_NS - GCL_LEAD_NS - EDGE_STEP_WRITE_NS));
    qbv_adjust("step", EDGE_STEP_NS);
    a = qbv_adjustments[$];
    stepped_to = clock_model.now(a.ahead_cycle + AHEAD_CYCLES);
    lead = ns_after(stepped_to, GCL_LEAD_NS);
    $display("%s: lead time %s after the step, the list runs from the boundary at %0d ns", name,
             mtime_str(lead), longint'(change[95:32]) - EDGE_STEP_CYCLE_NS);
    if (ns_after(lead, EDGE_REDERIVE_REACH_NS) >= change) begin
      fail($sformatf("lead time %s after the step is not 256 ns or more before T0", mtime_str(lead)));
    end

    // Entry 1 is in force from the first decision that settling allows to T0: class 5 open,
    // class 1 closed
    settled = clock_model.now(a.latest + GCL_SETTLE_DECISIONS + AHEAD_CYCLES);
    settled = ns_after(settled, 10);
    if (ns_after(settled, 80) + span_of(EDGE_FRAME_LEN) >= change) begin
      fail($sformatf("no time in entry 1 between the settling bound %s and T0", mtime_str(settled)));
    end
    edge_send(1, 1'b1, settled, EDGE_FRAME_LEN, TX_ST_GATE, "class 1 due in entry 1 after the step");
    edge_send(5, 1'b1, ns_after(settled, 60), EDGE_FRAME_LEN, TX_ST_OK,
              "class 5 due in entry 1 after the step");
    edge_send(3, 1'b0, '0, 200, TX_ST_OK, "class 3 posted after the step");
    edge_send(4, 1'b0, '0, 200, TX_ST_OK, "class 4 posted after the step");

    // Entry 0 from T0, then entry 1 again
    entry1 = ns_after(change, EDGE_STEP_ENTRY0_NS);
    edge_send(1, 1'b1, ns_after(change, 300), EDGE_FRAME_LEN, TX_ST_OK, "class 1 due at T0 + 300");
    edge_send(2, 1'b1, ns_after(change, 700), EDGE_FRAME_LEN, TX_ST_OK, "class 2 due at T0 + 700");
    edge_send(4, 1'b0, '0, 600, TX_ST_OK, "class 4 posted after the step, second frame");
    edge_send(1, 1'b1, ns_after(entry1, 300), EDGE_FRAME_LEN, TX_ST_GATE,
              "class 1 due in entry 1 of the next cycle");
    edge_send(5, 1'b1, ns_after(entry1, 600), EDGE_FRAME_LEN, TX_ST_OK,
              "class 5 due in entry 1 of the next cycle");
    edge_send(2, 1'b1, ns_after(entry1, 900), EDGE_FRAME_LEN, TX_ST_OK,
              "class 2 due in entry 1 of the next cycle");

    qbv_check_all();
    edge_check_expects();
    qbv_check_oper("after the step to before T0");
  endtask

  // ---------------------------------------------------------------------
  // List change that leaves a cut part shorter than one clock step
  // ---------------------------------------------------------------------
  // No cycle has a lead time in [start, start + cut), so the lead time steps over the whole
  // cut part of a cycle that starts at start
  function automatic bit edge_lead_skips(mtime_t start, longint cut);
    longint first;
    first = clock_model.cycle_before(ns_after(start, -GCL_LEAD_NS)) - longint'(AHEAD_CYCLES);
    for (longint c = first - 2; c <= first + 4; c++) begin
      mtime_t ahead;
      longint unsigned lead;
      ahead = clock_model.now(c + longint'(AHEAD_CYCLES));
      lead = ahead[95:32] + 64'(GCL_LEAD_NS);
      if (lead >= start[95:32] && lead < start[95:32] + 64'(cut)) return 0;
    end
    return 1;
  endfunction

  // List A opens every gate in one entry of 2,046 ns. List B (class 5 open for 770 ns, then
  // closed for 984 ns) takes over 1 to 3 ns after a cycle start of A. Class 5 is open in A up to
  // the change and in B's entry 0 for 770 ns after it, so every launch-time frame from the
  // change to 200 ns after it is sent at its position. For cuts of 1 and 2 ns the cycle start
  // of A is picked so that the lead time steps over the whole cut part, which a cut of 3 ns
  // never allows without a slew.
  task automatic test_gcl_change_short_cut();
    ul_gate_list a;
    ul_gate_list b;
    mtime_t change;
    longint cuts[3] = '{1, 2, 3};
    longint spacing;
    set_memory_random(0);
    qbv_start();
    edge_expects.delete();
    qbv_rate_from_plusarg();
    qbv_ring(5, 1'b1, 1'b1);
    // Frames of a round lie this far apart, so that each ends before the next is due
    spacing = rate10 ? 160 : 80;

    a = qbv_list(round_us(ns_after(qbv_now(), 10_000)), 2_046, '{8'hFF}, '{2_046});
    qbv_install(a, change);
    qbv_wait_change(change);

    foreach (cuts[k]) begin
      for (longint first = 0; first < spacing; first += 20) begin
        mtime_t start_a;
        mtime_t t;
        bit skips;
        int tries;
        start_a = ul_gate_schedule::first_boundary(a, ns_after(qbv_now(), 9_000));
        skips = edge_lead_skips(start_a, cuts[k]);
        for (tries = 0; tries < 100 && cuts[k] < 3 && !skips; tries++) begin
          start_a = ns_after(start_a, longint'(a.cycle_ns));
          skips = edge_lead_skips(start_a, cuts[k]);
        end
        if (cuts[k] < 3 && !skips) begin
          fail($sformatf("no cycle start of list A in %0d tries lets the lead time step over a cut of %0d ns",
                         tries, cuts[k]));
        end
        t = ns_after(start_a, cuts[k]);
        b = qbv_list(t, 1_754, '{8'h21, 8'hDE}, '{770, 984});
        qbv_install(b, change);
        $display("%s: list B from %s, %0d ns after a cycle start of A, the lead time %s", name,
                 mtime_str(t), cuts[k], skips ? "steps over the cut part" : "lands in the cut part");
        if (change != t) begin
          fail($sformatf("list B changes at %s, expected its base %s", mtime_str(change),
                         mtime_str(t)));
        end

        // Launch-time frames from the change on
        for (longint at = first; at <= 200; at += spacing) begin
          edge_send(5, 1'b1, ns_after(t, at), EDGE_FRAME_LEN, TX_ST_OK, $sformatf(
                    "cut of %0d ns, class 5 due at T + %0d", cuts[k], at));
        end
        qbv_wait_until(ns_after(change, 1_000));

        // Back to list A from a cycle start of B
        a = qbv_list(ul_gate_schedule::first_boundary(b, ns_after(qbv_now(), 9_000)), 2_046, '{
                     8'hFF}, '{2_046});
        qbv_install(a, change);
        qbv_wait_change(change);
      end
    end

    qbv_check_all();
    edge_check_expects();
  endtask

  // ---------------------------------------------------------------------
  // SA commit a few cycles before the release of a frame
  // ---------------------------------------------------------------------
  // Cycle of the last AXI4-Lite address handshake, because the manager keeps only the cycle of
  // the data handshake and a write counts from the later of the two
  longint edge_aw_cycle = -1;

  always @(posedge clk) begin
    if (tb_top.s_axil_awvalid === 1'b1 && tb_top.s_axil_awready === 1'b1) begin
      edge_aw_cycle <= tb_top.cycle;
    end
  end

  // Settings of the SC in the active table, with the IN_USE bit of its AN 0 SA
  typedef struct packed {
    tx_sc_t sc;
    logic   in_use;
  } edge_setting_t;

  function automatic logic [31:0] edge_sc_word(tx_sc_t s);
    return 32'(s.enable) | (32'(s.encoding_an) << 1) | (32'(s.include_sci) << 3)
        | (32'(s.end_station) << 4) | (32'(s.scb) << 5) | (32'(s.confidentiality) << 6)
        | (32'(s.offset) << 8);
  endfunction

  // Write a setting into the shadow tables
  task automatic edge_shadow(edge_setting_t s, suite_e suite);
    logic [15:0] base;
    base = REG_TX_SC_TABLE + 16'(TX_SC_STRIDE * EDGE_SC);
    tb_top.sw.csr_write_list('{base, base + 4, base + 8}, '{edge_sc_word(s.sc), s.sc.sci[31:0],
                                                           s.sc.sci[63:32]});
    tb_top.sw.csr_write(REG_TX_SA_TABLE + 16'(TX_SA_STRIDE * (4 * EDGE_SC)),
                        32'(s.in_use) | (32'(suite) << 4));
  endtask

  // Put a setting into the model
  function automatic void edge_model(edge_setting_t s);
    secy_model.tx_sc[EDGE_SC] = s.sc;
    secy_model.tx_in_use[4*EDGE_SC] = s.in_use;
  endfunction

  function automatic string edge_setting_text(edge_setting_t s);
    return $sformatf("ENABLE %0d AN %0d INCLUDE_SCI %0d ES %0d OFFSET %0d, SA IN_USE %0d",
                     s.sc.enable, s.sc.encoding_an, s.sc.include_sci, s.sc.end_station,
                     s.sc.offset, s.in_use);
  endfunction

  // The wire frame whose SFD time a completion gives, null when none
  task automatic edge_wire_frame(tb_tx_post p, output tb_wire_frame w);
    w = null;
    for (int i = 0; i < 2000 && w == null; i++) begin
      foreach (tb_top.pcs_tx.frames[k]) begin
        if (tb_top.pcs_tx.frames[k].sfd_time == p.cpl_time) w = tb_top.pcs_tx.frames[k];
      end
      if (w == null) @(posedge clk);
    end
  endtask

  // One round: old settings active, new ones in the shadow tables, and SA_COMMIT with its
  // handshake aimed at target cycles after the release of a launch-time frame of the SC.
  // Returns the offset the write actually had.
  task automatic edge_commit_round(string kind, edge_setting_t old_setting,
                                   edge_setting_t new_setting, suite_e suite, longint target,
                                   inout longint lag, output longint offset);
    longint planned;
    longint release_cycle;
    mtime_t launch;
    byte unsigned frame[$];
    tb_tx_post post;
    logic [1:0] resp;
    edge_setting_t allowed[$];
    int statuses[$];
    bit expected;
    longint written;
    string label;

    // Old settings active, new ones written but not committed
    edge_shadow(old_setting, suite);
    tb_top.sw.sa_commit();
    edge_shadow(new_setting, suite);

    // A frame at the head of its class, released in a known cycle on a valid word
    planned = tb_top.cycle + 1_500;
    release_cycle = planned + lag - target;
    while (!word_valid(release_cycle + longint'(TX_LATENCY), rate10, tb_top.pcs_tx.phase0)) begin
      planned++;
      release_cycle++;
    end
    launch = position_sfd(clock_model, release_cycle + longint'(TX_LATENCY), 7, rate10);
    random_frame(EDGE_FRAME_LEN, -1, 0, frame);
    tb_top.sw.tx_send(EDGE_CLASS, 1'b1, launch, EDGE_SC, 1'b1, frame, -1, post);

    // Commit with the handshake aimed at the release plus target
    while (tb_top.cycle < planned) @(posedge clk);
    tb_top.csr.write(REG_SA_COMMIT, 1, resp);
    if (resp !== AXI_RESP_OKAY) fail($sformatf("SA_COMMIT returned %0d", resp));
    written = (edge_aw_cycle > tb_top.csr.write_cycle) ? edge_aw_cycle : tb_top.csr.write_cycle;
    lag = written - planned;
    offset = written - release_cycle;
    label = $sformatf("%s, commit %0d cycles after the release in cycle %0d (cookie %0d)", kind,
                      offset, release_cycle, post.cookie);

    // Settings the frame may be built with
    if (offset <= -EDGE_COMMIT_LEAD) allowed.push_back(new_setting);
    if (offset >= -EDGE_COMMIT_LEAD + 1) allowed.push_back(old_setting);
    foreach (allowed[i]) begin
      edge_model(allowed[i]);
      statuses.push_back(secy_model.tx_usable(EDGE_SC) ? TX_ST_OK : TX_ST_NO_SA);
    end

    // Completion
    for (int i = 0; i < 400 && !post.done; i++) begin
      tb_top.sw.tx_poll();
      repeat (20) @(posedge clk);
    end
    if (!post.done) begin
      fail($sformatf("%s: no completion", label));
      return;
    end
    expected = 0;
    foreach (statuses[i]) if (post.status == statuses[i]) expected = 1;
    if (!expected) begin
      fail($sformatf("%s: completed %s, expected %s%s", label, status_name(post.status),
                     status_name(statuses[0]), (statuses.size() > 1) ? $sformatf(
                     " or %s", status_name(statuses[1])) : ""));
    end

    // The wire frame must be built wholly with one allowed setting
    if (post.status == TX_ST_OK) begin
      tb_wire_frame w;
      logic [7:0] tci;
      int claimed;
      edge_wire_frame(post, w);
      if (w == null) begin
        fail($sformatf("%s: no frame on the wire with SFD time %s", label, mtime_str(
                       post.cpl_time)));
      end else if (w.sfd_cycle - longint'(TX_LATENCY) != release_cycle) begin
        fail($sformatf("%s: released in cycle %0d, not in the planned cycle", label,
                       w.sfd_cycle - longint'(TX_LATENCY)));
      end else if (w.data.size() < 28 || w.data[12] != 8'h88 || w.data[13] != 8'hE5) begin
        fail($sformatf("%s: the frame on the wire carries no SecTAG", label));
      end else begin
        tci = w.data[14];
        if (tci[5] && tci[6]) fail($sformatf("%s: TCI %02h has SC and ES both set", label, tci));
        claimed = -1;
        foreach (allowed[i]) begin
          if (tci[5] == allowed[i].sc.include_sci && tci[6] == allowed[i].sc.end_station
              && tci[4] == allowed[i].sc.scb && tci[3] == allowed[i].sc.confidentiality
              && tci[2] == allowed[i].sc.confidentiality
              && tci[1:0] == allowed[i].sc.encoding_an && post.an == int'(tci[1:0])
              && statuses[i] == TX_ST_OK) begin
            claimed = i;
          end
        end
        if (claimed < 0) begin
          edge_setting_t used;
          fail($sformatf("%s: TCI %02h and completion AN %0d match no usable setting in force (%s)",
                         label, tci, post.an, edge_setting_text(allowed[0])));
          // Follow the SA and SecTAG form that the frame used, so that later rounds are judged
          // on their own
          used = (tci[5] == new_setting.sc.include_sci && tci[1:0] == new_setting.sc.encoding_an)
              ? new_setting : old_setting;
          used.sc.enable = 1;
          used.in_use = 1;
          edge_model(used);
        end else begin
          edge_model(allowed[claimed]);
          // The post-run check decrypts the frame with the offset of the setting it claims
          tb_top.sw.key_lines.push_back($sformatf(
                                        "framesc %0d %0d %0d %0d %0d %0d %016h",
                                        post.cookie,
                                        allowed[claimed].sc.include_sci,
                                        allowed[claimed].sc.end_station,
                                        allowed[claimed].sc.scb,
                                        allowed[claimed].sc.confidentiality,
                                        int'(allowed[claimed].sc.offset),
                                        allowed[claimed].sc.sci
                                        ));
          $display("%s: %s: sent with TCI %02h, AN %0d, PN %0h, built with %s", name, label, tci,
                   post.an, post.pn, (allowed[claimed] == new_setting) ? "the new settings" :
                   "the old settings");
        end
      end
    end else begin
      $display("%s: %s: completed %s", name, label, status_name(post.status));
    end

    // Wire place, length and PN against the model with the claimed setting
    tx_check_all(1'b0);
    tb_top.pcs_tx.clear();
    edge_model(old_setting);
  endtask

  // A frame of SC 2 at the head of its class meets an SA commit placed from 8 cycles before its
  // release to 1 cycle after it. +case picks the change: es (INCLUDE_SCI 1 to ES 1), offset
  // (INCLUDE_SCI 1 and OFFSET 50 to INCLUDE_SCI 0 and OFFSET 30), an (ENCODING_AN 0 to 1),
  // in_use (IN_USE of the AN 0 SA to 0) or enable (ENABLE to 0).
  task automatic test_sa_commit_at_release();
    string kind;
    suite_e suite;
    edge_setting_t old_setting;
    edge_setting_t new_setting;
    longint lag;
    kind = "es";
    void'($value$plusargs("case=%s", kind));
    set_memory_random(0);
    start();
    while (rate_10g && tb_top.pcs_tx.phase0 < 0) @(posedge clk);
    tb_top.sw.setup_tx_ring(EDGE_CLASS, 1'b1);

    // Old and new settings of the case
    old_setting.sc = '0;
    old_setting.sc.enable = 1;
    old_setting.sc.encoding_an = 0;
    old_setting.sc.include_sci = 1;
    old_setting.sc.confidentiality = 1;
    old_setting.sc.offset = OFFSET_0;
    old_setting.sc.sci = {48'h0200_0000_0A00 | 48'(EDGE_SC), 16'h0001};
    old_setting.in_use = 1;
    suite = SUITE_GCM_AES_128;
    if (kind == "offset") begin
      old_setting.sc.offset = OFFSET_50;
      suite = SUITE_GCM_AES_256;
    end
    new_setting = old_setting;
    if (kind == "es") begin
      new_setting.sc.include_sci = 0;
      new_setting.sc.end_station = 1;
    end else if (kind == "offset") begin
      new_setting.sc.include_sci = 0;
      new_setting.sc.offset = OFFSET_30;
    end else if (kind == "an") begin
      new_setting.sc.encoding_an = 1;
      suite = SUITE_XPN_128;
    end else if (kind == "in_use") begin
      new_setting.in_use = 0;
      suite = SUITE_XPN_256;
    end else if (kind == "enable") begin
      new_setting.sc.enable = 0;
    end else begin
      fail($sformatf("unknown case %s", kind));
      return;
    end
    $display("%s: case %s, old settings %s, new settings %s", name, kind, edge_setting_text(
             old_setting), edge_setting_text(new_setting));

    // Keys of AN 0 and AN 1, and the SC with its key line for the post-run check
    for (int an = 0; an < 2; an++) begin
      tb_top.sw.sa_install(1'b0, EDGE_SC, an, suite, random_key(), $urandom, {$urandom, $urandom,
                                                                              $urandom});
      tb_top.sw.tx_sa_config(EDGE_SC, an, 1'b1, suite);
    end
    tb_top.sw.tx_sc_config(EDGE_SC, 0, old_setting.sc.include_sci, 1'b1, old_setting.sc.offset,
                           old_setting.sc.sci);
    tb_top.sw.sa_commit();

    // Each commit offset, run again up to twice when the write missed its cycle
    lag = 4;
    for (longint target = EDGE_COMMIT_FIRST; target <= EDGE_COMMIT_LAST; target++) begin
      longint offset;
      offset = target - 1;
      for (int attempt = 0; attempt < EDGE_COMMIT_TRIES && offset != target; attempt++) begin
        edge_commit_round(kind, old_setting, new_setting, suite, target, lag, offset);
      end
      if (offset != target) begin
        fail($sformatf("no SA_COMMIT handshake landed %0d cycles after the release_cycle", target));
      end
    end
  endtask
