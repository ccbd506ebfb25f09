// Top-level tests

module tb_tests
  import ul_pkg::*;
  import ul_model_pkg::*;
  import tb_pkg::*;
(
  input logic clk
);

  // One receive stimulus frame from the generator
  class rx_stim_frame;
    ul_rx_frame_info info;
    byte unsigned wire_bytes[$];
    byte unsigned plain[$];
    int ring;
    // Filled at send and decision
    tb_wire_frame sent;
    rx_verdict_e verdict;
    bit deliver;
  endclass

  class rx_stim_key;
    int sc;
    int an;
    suite_e suite;
    logic [255:0] key;
    logic [31:0] ssci;
    logic [95:0] salt;
    logic [63:0] init_pn;
  endclass

  int errors;
  string name;
  bit rate_10g;
  rx_stim_frame stim_frames[$];
  rx_stim_key stim_keys[$];
  logic [63:0] stim_sci[int];
  rx_stim_frame rx_expected[RX_RINGS][$];
  int tx_frames_checked;
  int rx_frames_checked;
  longint worst_launch_error;
  logic [7:0] qbv_classes;
  bit run_tx_post_check;

  function automatic void fail(string message);
    $error("%s: %s", name, message);
    errors++;
  endfunction

  // ---------------------------------------------------------------------
  // Common set-up
  // ---------------------------------------------------------------------
  task automatic start();
    rate_10g = $test$plusargs("rate10");
    tb_top.pcs_tx.pcap_open({tb_top.out_dir, "/tx.pcap"});
    tb_top.hard_reset(8);
    rate10 = rate_10g;
    tb_top.sw.init_block(rate_10g);
    // PCP p goes to ring p mod 4, untagged frames to ring 0
    tb_top.sw.csr_write(REG_RX_PCP_MAP, 32'hE4E4);
    tb_top.sw.csr_write(REG_RX_DEFAULT_RING, 0);
    for (int c = 0; c < NUM_CLASSES; c++) tb_top.sw.setup_tx_ring(c, 1'b0);
  endtask

  task automatic set_memory_random(bit on);
    if (on) begin
      tb_top.mem.latency_min = 79;
      tb_top.mem.latency_max = 390;
      tb_top.mem.stall_aw = 10;
      tb_top.mem.stall_w = 10;
      tb_top.mem.stall_ar = 10;
      tb_top.mem.stall_r = 10;
      tb_top.mem.stall_b = 10;
    end else begin
      tb_top.mem.latency_min = 4;
      tb_top.mem.latency_max = 12;
      tb_top.mem.stall_aw = 0;
      tb_top.mem.stall_w = 0;
      tb_top.mem.stall_ar = 0;
      tb_top.mem.stall_r = 0;
      tb_top.mem.stall_b = 0;
    end
  endtask

  function automatic logic [255:0] random_key();
    logic [255:0] k;
    for (int i = 0; i < 8; i++) k[32*i+:32] = $urandom;
    return k;
  endfunction

  // Transmit SC with its encoding SA installed and in use
  task automatic tx_macsec_sc(int sc, int an, suite_e suite, bit include_sci, bit confidentiality,
                              conf_offset_e offset);
    logic [255:0] key;
    logic [95:0] salt;
    key = random_key();
    salt = {$urandom, $urandom, $urandom};
    tb_top.sw.sa_install(1'b0, sc, an, suite, key, $urandom, salt);
    tb_top.sw.tx_sa_config(sc, an, 1'b1, suite);
    tb_top.sw.tx_sc_config(sc, an, include_sci, confidentiality, offset, {48'h0200_0000_0A00 | 48'(sc), 16'h0001});
  endtask

  // The eight transmit SCs cover every suite, both SecTAG forms, every offset and integrity only
  task automatic tx_macsec_all_scs();
    int an[8] = '{0, 1, 2, 3, 1, 0, 3, 2};
    bit sci[8] = '{1, 0, 1, 0, 0, 1, 0, 1};
    bit conf[8] = '{1, 1, 1, 1, 0, 1, 1, 0};
    conf_offset_e offset[8] = '{OFFSET_0, OFFSET_30, OFFSET_50, OFFSET_0, OFFSET_0, OFFSET_50,
                                OFFSET_30, OFFSET_0};
    for (int sc = 0; sc < 8; sc++) tx_macsec_sc(sc, an[sc], suite_e'(sc % 4), sci[sc], conf[sc], offset[sc]);
    tb_top.sw.sa_commit();
  endtask

  // ---------------------------------------------------------------------
  // Receive stimulus from the generator
  // ---------------------------------------------------------------------
  task automatic load_stim(string case_name);
    string path;
    string line;
    int fd;
    path = {tb_top.case_dir, "/", case_name, ".stim"};
    fd = $fopen(path, "r");
    stim_frames.delete();
    stim_keys.delete();
    stim_sci.delete();
    if (fd == 0) begin
      fail($sformatf("cannot open receive stimulus %s", path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      string kind;
      int n;
      if (line.len() == 0 || line[0] == "#") continue;
      n = $sscanf(line, "%s", kind);
      if (kind == "key") begin
        rx_stim_key k;
        int suite;
        k = new();
        n = $sscanf(line, "key %d %d %d %h %h %h %h", k.sc, k.an, suite, k.key, k.ssci, k.salt,
                    k.init_pn);
        k.suite = suite_e'(suite);
        if (n != 7) fail($sformatf("bad key line in %s: %s", path, line));
        stim_keys.push_back(k);
      end else if (kind == "rxsc") begin
        int sc;
        logic [63:0] sci;
        n = $sscanf(line, "rxsc %d %h", sc, sci);
        if (n != 2) fail($sformatf("bad rxsc line in %s: %s", path, line));
        stim_sci[sc] = sci;
      end else if (kind == "frame") begin
        rx_stim_frame f;
        int has_tag;
        int c_bit;
        int e_bit;
        int icv;
        string plain;
        string wire_text;
        f = new();
        f.info = new();
        n = $sscanf(line, "frame %d %d %h %h %d %d %d %d %d %s %s", f.info.sc, f.info.an,
                    f.info.pn_low, f.info.sender_pn, has_tag, c_bit, e_bit, icv, f.ring, plain,
                    wire_text);
        if (n != 11) fail($sformatf("bad frame line in %s: %s", path, line));
        f.info.has_sectag = has_tag != 0;
        f.info.c_bit = c_bit != 0;
        f.info.e_bit = e_bit != 0;
        f.info.icv_intact = icv != 0;
        parse_hex(plain, f.plain);
        parse_hex(wire_text, f.wire_bytes);
        stim_frames.push_back(f);
      end else begin
        fail($sformatf("unparsed line in %s: %s", path, line));
      end
    end
    $fclose(fd);
    $display("%s: loaded %0d receive frames and %0d keys from %s", name, stim_frames.size(),
             stim_keys.size(), path);
  endtask

  // Install the stimulus keys and put their SAs in use
  task automatic rx_install_stim_keys();
    foreach (stim_sci[sc]) tb_top.sw.rx_sc_config(sc, stim_sci[sc]);
    foreach (stim_keys[i]) tb_top.sw.rx_sa_config(stim_keys[i].sc, stim_keys[i].an, 1'b0, stim_keys[i].suite);
    tb_top.sw.sa_commit();
    foreach (stim_keys[i]) begin
      rx_stim_key k;
      k = stim_keys[i];
      tb_top.sw.sa_install(1'b1, k.sc, k.an, k.suite, k.key, k.ssci, k.salt, k.init_pn);
      tb_top.sw.rx_sa_config(k.sc, k.an, 1'b1, k.suite);
    end
    tb_top.sw.sa_commit();
  endtask

  // Send stimulus frames, deciding each in arrival order with the model
  task automatic rx_send_stim(int first = 0, int count = -1, int start_lane = -1);
    if (count < 0) count = stim_frames.size() - first;
    for (int i = first; i < first + count; i++) begin
      rx_stim_frame f;
      tb_wire_frame w;
      f = stim_frames[i];
      w = new();
      w.data = f.wire_bytes;
      w.force_start_lane = start_lane;
      f.sent = w;
      void'(tb_top.pcs_rx.send(w));
      f.verdict = secy_model.rx_decide(f.info, f.deliver);
      if (f.deliver) rx_expected[f.ring].push_back(f);
    end
  endtask

  // Send a plain frame with optional error injection
  function automatic tb_wire_frame rx_send_plain(int length, int pcp, bit ptp, bit deliver,
                                                 int ring, int start_lane = -1,
                                                 bit bad_fcs = 0, int error_at = -1);
    rx_stim_frame f;
    tb_wire_frame w;
    f = new();
    f.info = new();
    f.info.has_sectag = 0;
    f.info.mac_error = !deliver;
    random_frame(length, pcp, ptp, f.wire_bytes);
    f.plain = f.wire_bytes;
    f.ring = (ring < 0) ? ring_of(f.plain) : ring;
    w = new();
    w.data = f.wire_bytes;
    w.force_start_lane = start_lane;
    w.inject_bad_fcs = bad_fcs;
    w.inject_error_at = error_at;
    f.sent = w;
    void'(tb_top.pcs_rx.send(w));
    f.verdict = secy_model.rx_decide(f.info, f.deliver);
    if (f.deliver) rx_expected[f.ring].push_back(f);
    return w;
  endfunction

  // Collect every expected receive frame and compare it with the model
  task automatic rx_check_all(int polls = 3000);
    // Wait for the driver to finish first
    while (tb_top.pcs_rx.busy()) @(posedge clk);
    for (int r = 0; r < RX_RINGS; r++) begin
      while (rx_expected[r].size() != 0) begin
        rx_stim_frame f;
        tb_rx_result got;
        bit found;
        f = rx_expected[r].pop_front();
        tb_top.sw.rx_expect(r, got, found, polls);
        if (!found) begin
          fail($sformatf("ring %0d: no completion for the frame sent in cycle %0d (%0d bytes, SC %0d AN %0d PN %0h, verdict %s)",
                         r, f.sent.sfd_cycle, f.wire_bytes.size(), f.info.sc, f.info.an,
                         f.info.sender_pn, f.verdict.name()));
          rx_expected[r].delete();
          break;
        end
        // A delivered frame that matches a later expected one means the frames between are missing
        if (got.frame != f.plain) begin
          int later;
          later = -1;
          foreach (rx_expected[r][k]) begin
            if (rx_expected[r][k].plain == got.frame) begin
              later = k;
              break;
            end
          end
          if (later >= 0) begin
            fail($sformatf("ring %0d: frame sent in cycle %0d (%0d bytes, SC %0d AN %0d PN %0h, verdict %s) is missing",
                           r, f.sent.sfd_cycle, f.wire_bytes.size(), f.info.sc, f.info.an,
                           f.info.sender_pn, f.verdict.name()));
            for (int k = 0; k < later; k++) begin
              fail($sformatf("ring %0d: frame sent in cycle %0d (%0d bytes, SC %0d AN %0d PN %0h, verdict %s) is missing",
                             r, rx_expected[r][0].sent.sfd_cycle,
                             rx_expected[r][0].wire_bytes.size(), rx_expected[r][0].info.sc,
                             rx_expected[r][0].info.an, rx_expected[r][0].info.sender_pn,
                             rx_expected[r][0].verdict.name()));
              void'(rx_expected[r].pop_front());
            end
            f = rx_expected[r].pop_front();
          end
        end
        rx_compare(f, got);
      end
    end
    // Nothing else may arrive
    for (int r = 0; r < RX_RINGS; r++) begin
      tb_rx_result got;
      bit found;
      tb_top.sw.rx_expect(r, got, found, 20);
      if (found) begin
        fail($sformatf("ring %0d: unexpected frame of %0d bytes, verdict %0d, SC %0d AN %0d PN %0h, timestamp %s",
                       r, got.record.length, got.record.verdict, got.record.sc, got.record.an,
                       got.record.pn, mtime_str(got.timestamp)));
      end
    end
  endtask

  function automatic void rx_compare(rx_stim_frame f, tb_rx_result got);
    string where;
    where = $sformatf("ring %0d frame with SFD in cycle %0d lane %0d (SC %0d AN %0d PN %0h)", got.ring,
                      f.sent.sfd_cycle, f.sent.sfd_lane, f.info.sc, f.info.an, f.info.sender_pn);
    rx_frames_checked++;
    if (got.frame != f.plain) begin
      int first_diff;
      first_diff = -1;
      foreach (f.plain[i]) begin
        if (i >= got.frame.size() || got.frame[i] != f.plain[i]) begin
          first_diff = i;
          break;
        end
      end
      fail($sformatf("%s: data differs, length %0d expected %0d, first difference at byte %0d (%s)",
                     where, got.frame.size(), f.plain.size(), first_diff,
                     first_diff >= 0 && first_diff < got.frame.size()
                     ? $sformatf("got %02h, expected %02h", got.frame[first_diff], f.plain[first_diff])
                     : "length"));
    end
    if (int'(got.record.verdict) != int'(f.verdict)) begin
      fail($sformatf("%s: verdict %0d, model %0d (%s)", where, got.record.verdict, f.verdict,
                     f.verdict.name()));
    end
    if (got.timestamp != f.sent.sfd_time) begin
      fail($sformatf("%s: timestamp %s, model %s (difference %0d units)", where,
                     mtime_str(got.timestamp), mtime_str(f.sent.sfd_time),
                     mtime_diff(got.timestamp, f.sent.sfd_time)));
    end
  endfunction

  // ---------------------------------------------------------------------
  // Transmit checks
  // ---------------------------------------------------------------------
  // Post random frames over classes; MACsec on the SCs set up before
  task automatic tx_random_frames(int count, int min_len, int max_len, bit macsec,
                                  int classes = 8, bit gather = 1);
    for (int i = 0; i < count; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      int length;
      int buffers;
      int pick;
      pick = int'($urandom_range(9));
      length = (pick == 0) ? min_len : (pick == 1) ? max_len
             : min_len + int'($urandom_range(max_len - min_len));
      random_frame(length, (i % 3 == 0) ? int'($urandom_range(7)) : -1, i % 5 == 0, frame);
      buffers = -1;
      if (gather && ($urandom_range(2) == 0 || length > INLINE_MAX)) buffers = 1 + int'($urandom_range(3));
      tb_top.sw.tx_send(int'($urandom_range(classes - 1)), 1'b0, '0, int'($urandom_range(7)), macsec,
                 frame, buffers, post);
    end
  endtask

  // Check completions against the wire and the model after every post completed
  task automatic tx_check_all(bit expect_all_ok = 1);
    string sfd_index[string];
    tb_top.sw.tx_wait_all();
    repeat (200) @(posedge clk);
    foreach (tb_top.pcs_tx.frames[i]) begin
      sfd_index[$sformatf("%h", tb_top.pcs_tx.frames[i].sfd_time)] = $sformatf("%0d", i);
    end

    foreach (tb_top.sw.posts[i]) begin
      tb_tx_post p;
      string key;
      p = tb_top.sw.posts[i];
      if (!p.done || p.checked) continue;
      if (p.status != TX_ST_OK) begin
        if (expect_all_ok) begin
          fail($sformatf("cookie %0d (class %0d, %0d bytes) completed with status %0d%s", p.cookie,
                         p.cls, p.frame.size(), p.status,
                         p.launch ? $sformatf(", launch %s, posted at %s", mtime_str(p.launch_time),
                                              mtime_str(clock_model.now(p.post_cycle))) : ""));
        end
        continue;
      end
      key = $sformatf("%h", p.cpl_time);
      if (!sfd_index.exists(key)) begin
        longint nearest;
        int pick;
        pick = -1;
        foreach (tb_top.pcs_tx.frames[k]) begin
          longint d;
          d = mtime_diff(p.cpl_time, tb_top.pcs_tx.frames[k].sfd_time);
          if (d < 0) d = -d;
          if (pick < 0 || d < nearest) begin
            nearest = d;
            pick = k;
          end
        end
        if (pick < 0) begin
          fail($sformatf("cookie %0d: completion timestamp %s, no frame on the wire", p.cookie,
                         mtime_str(p.cpl_time)));
          continue;
        end
        fail($sformatf({"cookie %0d: completion timestamp %s matches no SFD on the wire, nearest ",
                        "is %s (SFD cycle %0d lane %0d, %0d units, %.2f cycles away)"}, p.cookie,
                       mtime_str(p.cpl_time), mtime_str(tb_top.pcs_tx.frames[pick].sfd_time),
                       tb_top.pcs_tx.frames[pick].sfd_cycle, tb_top.pcs_tx.frames[pick].sfd_lane,
                       mtime_diff(p.cpl_time, tb_top.pcs_tx.frames[pick].sfd_time),
                       real'(mtime_diff(p.cpl_time, tb_top.pcs_tx.frames[pick].sfd_time))
                       / real'(INCR_NOMINAL)));
        // Check the rest against the nearest frame when it is within a few cycles
        if (nearest < 16 * longint'(INCR_NOMINAL)) tx_check_frame(p, tb_top.pcs_tx.frames[pick]);
        continue;
      end
      tx_check_frame(p, tb_top.pcs_tx.frames[sfd_index[key].atoi()]);
    end
    tx_check_pn_order();
    if (tb_top.pcs_tx.frames.size() != count_ok()) begin
      fail($sformatf("%0d frames on the wire, %0d completions with status OK",
                     tb_top.pcs_tx.frames.size(), count_ok()));
    end
    foreach (tb_top.sw.posts[i]) if (tb_top.sw.posts[i].done) tb_top.sw.posts[i].checked = 1;
    run_tx_post_check = 1;
  endtask

  function automatic int count_ok();
    int n;
    n = 0;
    foreach (tb_top.sw.posts[i]) begin
      if (tb_top.sw.posts[i].done && !tb_top.sw.posts[i].checked
          && tb_top.sw.posts[i].status == TX_ST_OK) n++;
    end
    return n;
  endfunction

  function automatic void tx_check_frame(tb_tx_post p, tb_wire_frame w);
    byte unsigned data[$];
    tx_frames_checked++;
    data = w.data;
    repeat (4) void'(data.pop_back());
    if (!p.macsec && data != p.frame) begin
      fail($sformatf("cookie %0d: plain frame on the wire differs (%0d bytes, posted %0d)",
                     p.cookie, data.size(), p.frame.size()));
    end
    if (p.macsec) begin
      int extra;
      extra = SECTAG_BYTES + ICV_BYTES + (secy_model.tx_sc[p.sc].include_sci ? SCI_BYTES : 0);
      if (data.size() != p.frame.size() + extra) begin
        fail($sformatf("cookie %0d: MACsec frame is %0d bytes, expected %0d", p.cookie,
                       data.size(), p.frame.size() + extra));
      end
    end
    if (qbv_classes[p.cls]) tx_check_gate(p, w);
    if (p.launch) begin
      longint expect_cycle;
      int expect_lane;
      longint diff;
      longint tolerance;
      launch_position(clock_model, p.launch_time, rate10, tb_top.pcs_tx.phase0, expect_cycle,
                      expect_lane);
      diff = mtime_diff(w.sfd_time, p.launch_time);
      if (diff < 0) diff = -diff;
      if (diff > worst_launch_error) worst_launch_error = diff;
      if (w.sfd_cycle != expect_cycle || w.sfd_lane != expect_lane) begin
        fail($sformatf("cookie %0d: launch %s, SFD in cycle %0d lane %0d (%s), model cycle %0d lane %0d",
                       p.cookie, mtime_str(p.launch_time), w.sfd_cycle, w.sfd_lane,
                       mtime_str(w.sfd_time), expect_cycle, expect_lane));
      end
      tolerance = rate10 ? LAUNCH_TOL_10G : LAUNCH_TOL_25G;
      if (!rate10 && clock_model.incr_at(w.sfd_cycle) > INCR_NOMINAL) begin
        tolerance = longint'(clock_model.incr_at(w.sfd_cycle) >> 2);
      end
      if (diff > tolerance) begin
        fail($sformatf("cookie %0d: SFD %.4f ns from its launch time, bound %.4f ns", p.cookie,
                       units_to_ns(diff), units_to_ns(tolerance)));
      end
    end
  endfunction

  // Every byte from /S/ to the end of the gap lies in one open window of the class
  function automatic void tx_check_gate(tb_tx_post p, tb_wire_frame w);
    mtime_t first;
    mtime_t last;
    mtime_t close;
    logic [63:0] b;
    b = byte_time(clock_model.incr_at(w.start_cycle), rate10);
    first = clock_model.now(w.start_cycle) + 96'(w.start_lane) * 96'(b);
    last = clock_model.now(w.end_cycle) + 96'(w.end_lane + GAP_BYTES) * 96'(b);
    if (!gcl_model.open_at(p.cls, first)) begin
      fail($sformatf("cookie %0d: class %0d frame starts at %s while its gate is closed", p.cookie,
                     p.cls, mtime_str(first)));
      return;
    end
    close = gcl_model.close_after(p.cls, first, last + 96'(64'd1 << 40));
    if (close < last) begin
      fail($sformatf("cookie %0d: class %0d frame ends at %s, after its gate closes at %s",
                     p.cookie, p.cls, mtime_str(last), mtime_str(close)));
    end
  endfunction

  // PNs per SA follow the model in completion order
  function automatic void tx_check_pn_order();
    tb_tx_post sorted[$];
    foreach (tb_top.sw.posts[i]) begin
      if (tb_top.sw.posts[i].done && !tb_top.sw.posts[i].checked && tb_top.sw.posts[i].macsec) begin
        sorted.push_back(tb_top.sw.posts[i]);
      end
    end
    sorted.sort() with (item.cpl_time);
    foreach (sorted[i]) begin
      tb_tx_post p;
      int an;
      logic [63:0] pn;
      bit ok;
      p = sorted[i];
      if (p.status != TX_ST_OK) continue;
      ok = secy_model.tx_allocate(p.sc, an, pn);
      // The AN may have been switched by a commit between posts
      if (an != p.an) begin
        int slot;
        slot = 4 * p.sc + p.an;
        if (secy_model.tx_installed[slot]) begin
          pn = secy_model.tx_next_pn[slot];
          secy_model.tx_next_pn[slot] = pn + 1;
          ok = 1;
          an = p.an;
        end
      end
      if (!ok || pn != p.pn) begin
        fail($sformatf("cookie %0d: sent on SC %0d AN %0d with PN %0h, model PN %0h", p.cookie, p.sc,
                       p.an, p.pn, pn));
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  task automatic test_smoke();
    byte unsigned frame[$];
    tb_tx_post post;
    set_memory_random(0);
    start();
    check_time_read();
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    random_frame(60, -1, 0, frame);
    tb_top.sw.tx_send(0, 1'b0, '0, 0, 1'b0, frame, -1, post);
    void'(rx_send_plain(60, -1, 0, 1, 0));
    rx_check_all();
    tx_check_all();
  endtask

  task automatic test_macsec_bidir();
    set_memory_random(1);
    start();
    tx_macsec_all_scs();
    load_stim("macsec_bidir");
    rx_install_stim_keys();
    tb_top.sw.rx_secy_config(VALIDATE_STRICT, 1'b1, 0);
    fork
      tx_random_frames(64, 60, 1996, 1'b1);
      rx_send_stim();
    join
    rx_check_all();
    tx_check_all();
  endtask

  // Launch-time frames in every mode with receive load; SFD placement measures the latency
  task automatic test_latency();
    logic [31:0] value;
    mtime_t now;
    set_memory_random(0);
    start();
    tb_top.sw.csr_read(REG_TX_LATENCY, value);
    $display("%s: TX_LATENCY %0d cycles", name, value);
    tx_macsec_all_scs();
    tb_top.sw.setup_tx_ring(7, 1'b1);
    load_stim("macsec_bidir");
    rx_install_stim_keys();
    tb_top.sw.rx_secy_config(VALIDATE_STRICT, 1'b1, 0);
    now = clock_model.now(tb_top.cycle);
    fork
      for (int i = 0; i < 48; i++) begin
        byte unsigned frame[$];
        tb_tx_post post;
        mtime_t launch;
        int length;
        length = (i % 6 == 0) ? 60 : (i % 6 == 1) ? 1996 : 60 + int'($urandom_range(1936));
        random_frame(length, -1, 0, frame);
        launch = mtime_add(now, 20_000 * 64'sd4294967296 + longint'(i) * 2_000 * 64'sd4294967296
                           + longint'($urandom));
        tb_top.sw.tx_send(7, 1'b1, launch, i % 8, 1'b1, frame, (length > 192) ? 1 + i % 4 : -1, post);
      end
      rx_send_stim();
    join
    rx_check_all();
    tx_check_all();
    $display("%s: worst SFD distance from launch time %.4f ns", name,
             units_to_ns(worst_launch_error));
  endtask

  // Launch times between grid points at -1000, 0 and +1000 ppm
  task automatic test_launch_exact();
    longint rates[3] = '{-1_000_000, 0, 1_000_000};
    longint forced;
    // +launch_ppb=N runs all three rounds at one rate, to separate rate changes from the rest
    if ($value$plusargs("launch_ppb=%d", forced)) rates = '{forced, forced, forced};
    set_memory_random(0);
    start();
    tb_top.sw.setup_tx_ring(6, 1'b1);
    foreach (rates[r]) begin
      longint base_cycle;
      longint worst_before;
      worst_launch_error = 0;
      tb_top.sw.phc_adjust(rates[r]);
      check_time_read();
      base_cycle = tb_top.cycle + 4_000;
      for (int i = 0; i < 40; i++) begin
        byte unsigned frame[$];
        tb_tx_post post;
        mtime_t t;
        mtime_t b;
        mtime_t launch;
        longint c;
        c = base_cycle + 300 * i;
        t = clock_model.now(c);
        b = 96'(byte_time(clock_model.incr_at(c), rate10));
        case (i % 6)
          0: launch = t + b;
          1: launch = t + b - 1;
          2: launch = t + 5 * b;
          3: launch = t + 5 * b - 1;
          4: launch = t + 9 * b - 1;
          default: launch = t + 96'($urandom_range(32'hFFFF_FFFF) % 32'(8 * b));
        endcase
        random_frame(60 + int'($urandom_range(200)), -1, 0, frame);
        tb_top.sw.tx_send(6, 1'b1, launch, 0, 1'b0, frame, -1, post);
      end
      tx_check_all();
      $display("%s: rate %0d ppb, worst SFD distance %.5f ns", name, rates[r],
               units_to_ns(worst_launch_error));
      tb_top.pcs_tx.clear();
    end
  endtask

  // Line-rate MACsec in both directions at random memory latency
  task automatic test_throughput();
    longint first_cycle;
    longint last_cycle;
    longint wire_bytes;
    real tx_gbps;
    real rx_gbps;
    logic [31:0] drops;
    set_memory_random(1);
    tb_top.mem.stall_r = 0;
    tb_top.mem.stall_w = 0;
    start();
    tx_macsec_all_scs();
    load_stim("throughput");
    rx_install_stim_keys();
    tb_top.sw.rx_secy_config(VALIDATE_STRICT, 1'b1, 0);
    fork
      begin
        for (int i = 0; i < 320; i++) begin
          byte unsigned frame[$];
          tb_tx_post post;
          random_frame(60, -1, 0, frame);
          tb_top.sw.tx_send(i % 8, 1'b0, '0, (i % 4) + 1, 1'b1, frame, -1, post);
        end
        tx_random_frames(60, 60, 1996, 1'b1);
      end
      rx_send_stim();
    join
    rx_check_all(6000);
    tx_check_all();

    // Transmit rate over the fixed-length part, skipping the pipeline fill
    first_cycle = 0;
    last_cycle = 0;
    wire_bytes = 0;
    foreach (tb_top.pcs_tx.frames[i]) begin
      if (i == 20) first_cycle = tb_top.pcs_tx.frames[i].start_cycle;
      if (i > 20 && i < 300) begin
        wire_bytes += tb_top.pcs_tx.frames[i-1].data.size() + PREAMBLE_BYTES + GAP_BYTES;
        last_cycle = tb_top.pcs_tx.frames[i].start_cycle;
      end
    end
    tx_gbps = (last_cycle > first_cycle)
            ? real'(wire_bytes) * 8.0 / (real'(last_cycle - first_cycle) * 2.56) : 0.0;
    rx_gbps = 0.0;
    if (stim_frames.size() > 1) begin
      longint bytes;
      bytes = 0;
      foreach (stim_frames[i]) if (i > 0) bytes += stim_frames[i-1].wire_bytes.size() + 4 + 20;
      rx_gbps = real'(bytes) * 8.0
              / (real'(stim_frames[$].sent.sfd_cycle - stim_frames[0].sent.sfd_cycle) * 2.56);
    end
    $display("%s: transmit %.3f Gb/s on the wire (64-byte MACsec frames), receive offered %.3f Gb/s",
             name, tx_gbps, rx_gbps);
    if (tx_gbps < 24.75) fail($sformatf("transmit rate %.3f Gb/s is below 25 Gb/s", tx_gbps));
    for (int r = 0; r < RX_RINGS; r++) begin
      tb_top.sw.csr_read(REG_RXR_BASE + 16'(RXR_STRIDE * r) + RXR_DROPS, drops);
      if (drops != 0) fail($sformatf("ring %0d dropped %0d frames", r, drops));
    end
  endtask

  // Receive timestamps bit for bit, both start lanes, error frames between
  task automatic test_rx_timestamp();
    set_memory_random(0);
    start();
    tb_top.sw.rx_secy_config(VALIDATE_CHECK, 1'b1, 0);
    for (int i = 0; i < 40; i++) begin
      tb_top.pcs_rx.extra_gap = int'($urandom_range(3)) * (i % 2);
      void'(rx_send_plain(60 + int'($urandom_range(300)), int'($urandom_range(7)), i % 7 == 0, 1,
                          -1, i % 2 == 0 ? 0 : 4));
      case (i % 10)
        3: void'(rx_send_plain(80, -1, 0, 0, 0, -1, 1));
        5: void'(rx_send_plain(100, -1, 0, 0, 0, -1, 0, 30));
        7: void'(rx_send_plain(40, -1, 0, 0, 0));
        9: void'(rx_send_plain(2100, -1, 0, 0, 0));
        default: ;
      endcase
    end
    rx_check_all();

    // Again with the clock running fast, then slow
    while (tb_top.pcs_rx.busy()) @(posedge clk);
    tb_top.sw.phc_adjust(1_000_000);
    for (int i = 0; i < 16; i++) void'(rx_send_plain(60 + 17 * i, -1, 0, 1, -1, i % 2 == 0 ? 0 : 4));
    rx_check_all();
    tb_top.sw.phc_adjust(-1_000_000);
    for (int i = 0; i < 16; i++) void'(rx_send_plain(60 + 13 * i, -1, 0, 1, -1, i % 2 == 0 ? 4 : 0));
    rx_check_all();
  endtask

  // Ring of a delivered frame: PTP to ring 0, PCP p to ring p mod 4, untagged to ring 0
  function automatic int ring_of(const ref byte unsigned frame[$]);
    if (frame[12] == 8'h88 && frame[13] == 8'hF7) return 0;
    if (frame[12] == 8'h81 && frame[13] == 8'h00) begin
      if (frame[16] == 8'h88 && frame[17] == 8'hF7) return 0;
      return int'(frame[14] >> 5) % 4;
    end
    return 0;
  endfunction

  // Back-to-back frames across SCs and an AN switch
  task automatic test_b2b_sc_an();
    set_memory_random(0);
    start();
    for (int sc = 0; sc < 4; sc++) tx_macsec_sc(sc, 1, suite_e'(sc), sc % 2, 1, OFFSET_0);
    begin
      logic [255:0] key;
      key = random_key();
      tb_top.sw.sa_install(1'b0, 3, 2, SUITE_XPN_256, key, $urandom, {$urandom, $urandom, $urandom});
      tb_top.sw.tx_sa_config(3, 2, 1'b1, SUITE_XPN_256);
    end
    tb_top.sw.sa_commit();
    load_stim("b2b_sc_an");
    rx_install_stim_keys();
    tb_top.sw.rx_secy_config(VALIDATE_STRICT, 1'b1, 0);
    fork
      begin
        for (int i = 0; i < 48; i++) begin
          byte unsigned frame[$];
          tb_tx_post post;
          random_frame((i % 2 == 0) ? 60 : 996, -1, 0, frame);
          tb_top.sw.tx_send(0, 1'b0, '0, i % 4, 1'b1, frame, -1, post);
          if (i == 24) begin
            tb_top.sw.tx_sc_config(3, 2, 1'b1, 1'b1, OFFSET_0, {48'h0200_0000_0A03, 16'h0001});
            tb_top.sw.sa_commit();
          end
        end
      end
      rx_send_stim();
    join
    rx_check_all();
    tx_check_all();
  endtask

  // Back-to-back frames at offset 30 and the lengths that load GHASH most
  task automatic test_ghash_density();
    int lengths[8] = '{60, 75, 76, 252, 60, 75, 76, 1996};
    conf_offset_e offset[4] = '{OFFSET_30, OFFSET_30, OFFSET_0, OFFSET_50};
    set_memory_random(0);
    start();
    for (int sc = 0; sc < 4; sc++) tx_macsec_sc(sc, 0, suite_e'(sc), sc % 2, 1, offset[sc]);
    tb_top.sw.sa_commit();
    load_stim("ghash_density");
    rx_install_stim_keys();
    tb_top.sw.rx_secy_config(VALIDATE_STRICT, 1'b1, 0);
    fork
      for (int i = 0; i < 96; i++) begin
        byte unsigned frame[$];
        tb_tx_post post;
        random_frame(lengths[i%8], -1, 0, frame);
        tb_top.sw.tx_send(i % 8, 1'b0, '0, (i / 8) % 4, 1'b1, frame, -1, post);
      end
      rx_send_stim();
    join
    rx_check_all();
    tx_check_all();
  endtask

  // Every last beat held for several cycles
  task automatic test_last_beat_stall();
    set_memory_random(0);
    tb_top.mem.last_beat_stall = 4;
    start();
    tx_macsec_all_scs();
    load_stim("ghash_density");
    rx_install_stim_keys();
    tb_top.sw.rx_secy_config(VALIDATE_STRICT, 1'b1, 0);
    fork
      tx_random_frames(32, 60, 1996, 1'b1);
      rx_send_stim();
    join
    rx_check_all();
    tx_check_all();
  endtask

  // Hard reset in mid-traffic, a register read from the cycle reset ends
  task automatic test_hard_reset();
    logic [31:0] value;
    logic [1:0] resp;
    longint handshake;
    set_memory_random(1);
    start();
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    fork
      begin
        fork
          tx_random_frames(40, 60, 1500, 1'b0);
          for (int i = 0; i < 40; i++) void'(rx_send_plain(60 + int'($urandom_range(1400)), -1, 0, 1, 0));
        join
      end
      begin
        repeat (3000) @(posedge clk);
      end
    join_any
    disable fork;

    // Reset with the access waiting for its end
    tb_top.pcs_tx.enable_checks = 0;
    tb_top.csr.abort();
    fork
      tb_top.hard_reset(8);
      begin
        wait (!tb_top.rst_n);
        tb_top.csr.read_at_reset_end(REG_ID, value, resp, handshake);
      end
    join
    $display("%s: read after reset handshake in cycle %0d (cycle 0 is the first out of reset)", name,
             handshake);
    if (value !== ID_VALUE || resp !== AXI_RESP_OKAY) begin
      fail($sformatf("read in the first cycle after reset returned %08h, response %0d", value, resp));
    end
    // Offered as rst_n rises, so the handshake is in the first cycle out of reset
    if (handshake != 0) fail($sformatf("ID read handshake in cycle %0d, expected cycle 0", handshake));

    // Clean traffic after the reset, in a fresh capture
    tb_top.pcs_tx.pcap_close();
    tb_top.pcs_tx.pcap_open({tb_top.out_dir, "/tx.pcap"});
    tb_top.sw.posts.delete();
    tb_top.sw.by_cookie.delete();
    for (int r = 0; r < RX_RINGS; r++) rx_expected[r].delete();
    tb_top.pcs_rx.pending.delete();
    repeat (40) @(posedge clk);
    tb_top.pcs_tx.clear();
    tb_top.pcs_tx.enable_checks = 1;
    rate10 = rate_10g;
    tb_top.sw.init_block(rate_10g);
    tb_top.sw.csr_write(REG_RX_PCP_MAP, 32'hE4E4);
    for (int c = 0; c < NUM_CLASSES; c++) tb_top.sw.setup_tx_ring(c, 1'b0);
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    tx_random_frames(8, 60, 400, 1'b0);
    for (int i = 0; i < 8; i++) void'(rx_send_plain(60 + 10 * i, -1, 0, 1, 0));
    rx_check_all();
    tx_check_all();
  endtask

  // A time snapshot lies between the model's time at the read's address and data handshakes
  task automatic check_time_read();
    mtime_t value;
    longint first;
    longint last;
    tb_top.sw.phc_read(value, first, last);
    if (value < clock_model.now(first) || value > clock_model.now(last)) begin
      fail($sformatf("time read %s lies outside the model's %s to %s (cycles %0d to %0d), %.2f cycles from the first",
                     mtime_str(value), mtime_str(clock_model.now(first)),
                     mtime_str(clock_model.now(last)), first, last,
                     real'(mtime_diff(value, clock_model.now(first)))
                     / real'(clock_model.incr_at(first))));
    end else begin
      $display("%s: time read %s within the model's window, cycles %0d to %0d", name,
               mtime_str(value), first, last);
    end
  endtask

  // A gate list on one class, frames of several lengths throughout its windows
  task automatic test_qbv_gate();
    logic [7:0] gates[$];
    longint unsigned intervals[$];
    logic [31:0] status;
    mtime_t base;
    set_memory_random(0);
    start();
    qbv_classes = 8'h20;
    tb_top.sw.setup_tx_ring(5, 1'b0, 1'b1);
    gates = '{8'h21, 8'h01, 8'h20, 8'h01};
    intervals = '{8000, 4000, 6000, 2000};
    base = clock_model.now(tb_top.cycle);
    base = mtime_of_ns(base[95:32] + 30_000);
    tb_top.sw.gcl_load(ptp_of_mtime(base), 20_000, gates, intervals);
    tb_top.sw.gcl_commit();
    for (int i = 0; i < 40; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame((i % 4 == 0) ? 60 : 60 + int'($urandom_range(1440)), -1, 0, frame);
      tb_top.sw.tx_send((i % 3 == 0) ? 0 : 5, 1'b0, '0, 0, 1'b0, frame, -1, post);
    end
    tx_check_all();
    tb_top.sw.csr_read(REG_GCL_STATUS, status);
    if (!status[GCL_STATUS_RUNNING]) fail($sformatf("GCL_STATUS %08h, the list is not running", status));
  endtask

  // A time read right after a step sees the step
  task automatic test_step_read();
    longint steps[4] = '{40, -1000, 1_000_000, -7};
    set_memory_random(0);
    start();
    foreach (steps[i]) begin
      mtime_t value;
      longint first;
      longint last;
      tb_top.sw.phc_step(steps[i]);
      tb_top.sw.phc_read(value, first, last);
      if (value < clock_model.now(first) || value > clock_model.now(last)) begin
        fail($sformatf("step %0d ns: time read %s, model %s to %s over the read", steps[i],
                       mtime_str(value), mtime_str(clock_model.now(first)),
                       mtime_str(clock_model.now(last))));
      end
    end
    tb_top.sw.csr_write(REG_PHC_ADJ_PPB, 32'(2_000_000), AXI_RESP_SLVERR);
  endtask

  // 802.1AE receive rules in every validateFrames mode
  task automatic test_rx_replay();
    validate_e modes[3] = '{VALIDATE_STRICT, VALIDATE_CHECK, VALIDATE_DISABLED};
    set_memory_random(0);
    start();
    load_stim("rx_replay");
    foreach (modes[m]) begin
      for (int protect = 1; protect >= 0; protect--) begin
        $display("%s: validateFrames %s, replay protection %0d", name, modes[m].name(), protect);
        rx_install_stim_keys();
        tb_top.sw.rx_secy_config(modes[m], protect[0], 0);
        rx_send_stim();
        rx_check_all();
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Run and finish
  // ---------------------------------------------------------------------
  task automatic run(string test, string list_name);
    name = list_name;
    case (test)
      "smoke": test_smoke();
      "macsec_bidir": test_macsec_bidir();
      "latency": test_latency();
      "launch_exact": test_launch_exact();
      "throughput": test_throughput();
      "rx_timestamp": test_rx_timestamp();
      "b2b_sc_an": test_b2b_sc_an();
      "ghash_density": test_ghash_density();
      "last_beat_stall": test_last_beat_stall();
      "hard_reset": test_hard_reset();
      "step_read": test_step_read();
      "qbv_gate": test_qbv_gate();
      "rx_replay": test_rx_replay();
      default: fail($sformatf("unknown test %s", test));
    endcase
    finish();
  endtask

  task automatic finish();
    int total;
    tb_top.pcs_tx.pcap_close();
    if (run_tx_post_check) post_run_check();
    total = errors + tb_top.sw.errors + tb_top.csr.errors + tb_top.mem.protocol_errors
          + tb_top.pcs_tx.error_count + tb_top.pcs_tx.valid_pattern_errors;
    $display("%s: %0d transmit and %0d receive frames checked, %0d errors", name, tx_frames_checked,
             rx_frames_checked, total);
    if (total == 0) $display("TEST PASSED %s", name);
    else $fatal(1, "TEST FAILED %s", name);
    $finish;
  endtask

  // Decrypt the capture and decode it with tshark
  task automatic post_run_check();
    string command;
    int status;
    tb_top.sw.write_tx_expect({tb_top.out_dir, "/tx_expect.txt"});
    command = $sformatf("%s %s/tx_check.py --pcap %s/tx.pcap --expect %s/tx_expect.txt --out %s",
                        tb_top.python, tb_top.py_dir, tb_top.out_dir, tb_top.out_dir,
                        tb_top.out_dir);
    $display("%s: running %s", name, command);
    status = $system(command);
    if (status != 0) fail($sformatf("post-run check exited with %0d", status));
  endtask

endmodule
