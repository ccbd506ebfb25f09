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

  int errors = 0;
  string name;
  bit rate_10g = 0;
  rx_stim_frame stim_frames[$];
  rx_stim_key stim_keys[$];
  logic [63:0] stim_sci[int];
  conf_offset_e stim_offset[int];
  rx_stim_frame rx_expected[RX_RINGS][$];
  int tx_frames_checked = 0;
  int rx_frames_checked = 0;
  longint worst_launch_error = 0;
  logic [7:0] qbv_classes = '0;
  bit run_tx_post_check = 0;
  bit pn_order_by_record = 0;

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
    logic [ 95:0] salt;
    key  = random_key();
    salt = {$urandom, $urandom, $urandom};
    tb_top.sw.sa_install(1'b0, sc, an, suite, key, $urandom, salt);
    tb_top.sw.tx_sa_config(sc, an, 1'b1, suite);
    tb_top.sw.tx_sc_config(sc, an, include_sci, confidentiality, offset, {
                           48'h0200_0000_0A00 | 48'(sc), 16'h0001});
  endtask

  // The eight transmit SCs cover every suite, both SecTAG forms, every offset and integrity only
  task automatic tx_macsec_all_scs();
    int an[8] = '{0, 1, 2, 3, 1, 0, 3, 2};
    bit sci[8] = '{1, 0, 1, 0, 0, 1, 0, 1};
    bit conf[8] = '{1, 1, 1, 1, 0, 1, 1, 0};
    conf_offset_e offset[8] = '{
        OFFSET_0,
        OFFSET_30,
        OFFSET_50,
        OFFSET_0,
        OFFSET_0,
        OFFSET_50,
        OFFSET_30,
        OFFSET_0
    };
    for (int sc = 0; sc < 8; sc++)
      tx_macsec_sc(sc, an[sc], suite_e'(sc % 4), sci[sc], conf[sc], offset[sc]);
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
    fd   = $fopen(path, "r");
    stim_frames.delete();
    stim_keys.delete();
    stim_sci.delete();
    stim_offset.delete();
    if (fd == 0) begin
      fail($sformatf("cannot open receive stimulus %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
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
        int offset;
        logic [63:0] sci;
        n = $sscanf(line, "rxsc %d %h %d", sc, sci, offset);
        if (n != 3) fail($sformatf("bad rxsc line in %s: %s", path, line));
        stim_sci[sc] = sci;
        stim_offset[sc] = conf_offset_e'(offset);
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
        n = $sscanf(
            line,
            "frame %d %d %h %h %d %d %d %d %d %s %s",
            f.info.sc,
            f.info.an,
            f.info.pn_low,
            f.info.sender_pn,
            has_tag,
            c_bit,
            e_bit,
            icv,
            f.ring,
            plain,
            wire_text
        );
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
    foreach (stim_sci[sc]) tb_top.sw.rx_sc_config(sc, stim_sci[sc], 1'b1, stim_offset[sc]);
    foreach (stim_keys[i])
      tb_top.sw.rx_sa_config(stim_keys[i].sc, stim_keys[i].an, 1'b0, stim_keys[i].suite);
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
                                                 int ring, int start_lane = -1, bit bad_fcs = 0,
                                                 int error_at = -1);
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
    rx_collect_expected(polls);
    rx_check_quiet();
  endtask

  // Collect the expected receive frames of every ring
  task automatic rx_collect_expected(int polls);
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
          fail($sformatf(
               "ring %0d: no completion for the frame sent in cycle %0d (%0d bytes, SC %0d AN %0d PN %0h, verdict %s)",
               r,
               f.sent.sfd_cycle,
               f.wire_bytes.size(),
               f.info.sc,
               f.info.an,
               f.info.sender_pn,
               f.verdict.name()
               ));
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
            fail($sformatf(
                 "ring %0d: frame sent in cycle %0d (%0d bytes, SC %0d AN %0d PN %0h, verdict %s) is missing",
                 r,
                 f.sent.sfd_cycle,
                 f.wire_bytes.size(),
                 f.info.sc,
                 f.info.an,
                 f.info.sender_pn,
                 f.verdict.name()
                 ));
            for (int k = 0; k < later; k++) begin
              fail($sformatf(
                   "ring %0d: frame sent in cycle %0d (%0d bytes, SC %0d AN %0d PN %0h, verdict %s) is missing",
                   r,
                   rx_expected[r][0].sent.sfd_cycle,
                   rx_expected[r][0].wire_bytes.size(),
                   rx_expected[r][0].info.sc,
                   rx_expected[r][0].info.an,
                   rx_expected[r][0].info.sender_pn,
                   rx_expected[r][0].verdict.name()
                   ));
              void'(rx_expected[r].pop_front());
            end
            f = rx_expected[r].pop_front();
          end
        end
        rx_compare(f, got);
      end
    end
  endtask

  // Nothing else may arrive, 20 polls of each ring in turn
  task automatic rx_check_quiet();
    for (int r = 0; r < RX_RINGS; r++) begin
      tb_rx_result got;
      bit found;
      tb_top.sw.rx_expect(r, got, found, 20);
      if (found) rx_report_unexpected(got);
    end
  endtask

  function automatic void rx_report_unexpected(tb_rx_result got);
    fail($sformatf(
         "ring %0d: unexpected frame of %0d bytes, verdict %0d, SC %0d AN %0d PN %0h, timestamp %s",
         got.ring,
         got.record.length,
         got.record.verdict,
         got.record.sc,
         got.record.an,
         got.record.pn,
         mtime_str(
             got.timestamp
         )
         ));
  endfunction

  function automatic void rx_compare(rx_stim_frame f, tb_rx_result got);
    string where;
    where = $sformatf(
        "ring %0d frame with SFD in cycle %0d lane %0d (SC %0d AN %0d PN %0h)",
        got.ring,
        f.sent.sfd_cycle,
        f.sent.sfd_lane,
        f.info.sc,
        f.info.an,
        f.info.sender_pn
    );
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
      fail($sformatf(
           "%s: data differs, length %0d expected %0d, first difference at byte %0d (%s)",
           where,
           got.frame.size(),
           f.plain.size(),
           first_diff,
           first_diff >= 0 && first_diff < got.frame.size() ? $sformatf(
               "got %02h, expected %02h", got.frame[first_diff], f.plain[first_diff]
           ) : "length"
           ));
    end
    if (int'(got.record.verdict) != int'(f.verdict)) begin
      fail($sformatf(
           "%s: verdict %0d, model %0d (%s)", where, got.record.verdict, f.verdict, f.verdict.name()
           ));
    end
    if (got.timestamp != f.sent.sfd_time) begin
      fail($sformatf(
           "%s: timestamp %s, model %s (difference %0d units)",
           where,
           mtime_str(
               got.timestamp
           ),
           mtime_str(
               f.sent.sfd_time
           ),
           mtime_diff(
               got.timestamp, f.sent.sfd_time
           )
           ));
    end
  endfunction

  // ---------------------------------------------------------------------
  // Transmit checks
  // ---------------------------------------------------------------------
  // Post random frames over classes; MACsec on the SCs set up before
  task automatic tx_random_frames(int count, int min_len, int max_len, bit macsec, int classes = 8,
                                  bit gather = 1);
    for (int i = 0; i < count; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      int length;
      int buffers;
      int pick;
      pick = int'($urandom_range(9));
      length = (pick == 0) ?
          min_len : (pick == 1) ? max_len : min_len + int'($urandom_range(max_len - min_len));
      random_frame(length, (i % 3 == 0) ? int'($urandom_range(7)) : -1, i % 5 == 0, frame);
      buffers = -1;
      if (gather && ($urandom_range(2) == 0 || length > INLINE_MAX))
        buffers = 1 + int'($urandom_range(3));
      tb_top.sw.tx_send(int'($urandom_range(classes - 1)), 1'b0, '0, int'($urandom_range(7)),
                        macsec, frame, buffers, post);
    end
  endtask

  // Check completions against the wire and the model after every post completed
  task automatic tx_check_all(bit expect_all_ok = 1);
    string sfd_index[string];
    tb_top.sw.tx_wait_all();
    // A record can be written before its frame reaches the pins, so wait for the frames
    for (int i = 0; i < 20000 && tb_top.pcs_tx.frames.size() < count_ok(); i++) @(posedge clk);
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
          fail($sformatf(
               "cookie %0d (class %0d, %0d bytes) completed with status %0d%s",
               p.cookie,
               p.cls,
               p.frame.size(),
               p.status,
               p.launch ? $sformatf(
                   ", launch %s, posted at %s",
                   mtime_str(
                       p.launch_time
                   ),
                   mtime_str(
                       clock_model.now(p.post_cycle)
                   )
               ) : ""
               ));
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
          fail($sformatf(
               "cookie %0d: completion timestamp %s, no frame on the wire",
               p.cookie,
               mtime_str(
                   p.cpl_time
               )
               ));
          continue;
        end
        fail($sformatf(
             {
               "cookie %0d: completion timestamp %s matches no SFD on the wire, nearest ",
               "is %s (SFD cycle %0d lane %0d, %0d units, %.2f cycles away)"
             },
             p.cookie,
             mtime_str(
                 p.cpl_time
             ),
             mtime_str(
                 tb_top.pcs_tx.frames[pick].sfd_time
             ),
             tb_top.pcs_tx.frames[pick].sfd_cycle,
             tb_top.pcs_tx.frames[pick].sfd_lane,
             mtime_diff(
                 p.cpl_time, tb_top.pcs_tx.frames[pick].sfd_time
             ),
             real'(mtime_diff(
                 p.cpl_time, tb_top.pcs_tx.frames[pick].sfd_time
             )) / real'(INCR_NOMINAL)
             ));
        // Check the rest against the nearest frame when it is within a few cycles
        if (nearest < 16 * longint'(INCR_NOMINAL)) tx_check_frame(p, tb_top.pcs_tx.frames[pick]);
        continue;
      end
      tx_check_frame(p, tb_top.pcs_tx.frames[sfd_index[key].atoi()]);
    end
    tx_check_pn_order();
    if (tb_top.pcs_tx.frames.size() != count_ok()) begin
      fail($sformatf(
           "%0d frames on the wire, %0d completions with status OK",
           tb_top.pcs_tx.frames.size(),
           count_ok()
           ));
    end
    foreach (tb_top.sw.posts[i]) if (tb_top.sw.posts[i].done) tb_top.sw.posts[i].checked = 1;
    run_tx_post_check = 1;
  endtask

  function automatic int count_ok();
    int n;
    n = 0;
    foreach (tb_top.sw.posts[i]) begin
      if (tb_top.sw.posts[i].done && !tb_top.sw.posts[i].checked
          && tb_top.sw.posts[i].status == TX_ST_OK)
        n++;
    end
    return n;
  endfunction

  // Widen the launch bound by half a nanosecond for every nanosecond that a forward slew adds
  // between the words around an SFD, because each one moves the boundary between two
  // positions that much further out. Valid words lie at most one cycle apart at 25 Gb/s and
  // three at 10 Gb/s.
  function automatic longint launch_slew_allowance(longint sfd_cycle);
    longint reach;
    longint added;
    reach = rate10 ? 3 : 1;
    added = clock_model.slewed(sfd_cycle + reach) - clock_model.slewed(sfd_cycle - reach);
    return (added > 0) ? added <<< 31 : 0;
  endfunction

  function automatic void tx_check_frame(tb_tx_post p, tb_wire_frame w);
    byte unsigned data[$];
    tx_frames_checked++;
    data = w.data;
    repeat (4) void'(data.pop_back());
    if (!p.macsec && data != p.frame) begin
      fail($sformatf(
           "cookie %0d: plain frame on the wire differs (%0d bytes, posted %0d)",
           p.cookie,
           data.size(),
           p.frame.size()
           ));
    end
    if (p.macsec) begin
      int extra;
      extra = SECTAG_BYTES + ICV_BYTES + (secy_model.tx_sc[p.sc].include_sci ? SCI_BYTES : 0);
      if (data.size() != p.frame.size() + extra) begin
        fail($sformatf(
             "cookie %0d: MACsec frame is %0d bytes, expected %0d",
             p.cookie,
             data.size(),
             p.frame.size() + extra
             ));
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
        fail($sformatf(
             "cookie %0d: launch %s, SFD in cycle %0d lane %0d (%s), model cycle %0d lane %0d",
             p.cookie,
             mtime_str(
                 p.launch_time
             ),
             w.sfd_cycle,
             w.sfd_lane,
             mtime_str(
                 w.sfd_time
             ),
             expect_cycle,
             expect_lane
             ));
      end
      // At 25 Gb/s a lane-0 position owns up to T' + b', which is 2b plus the remainder of
      // incr / 8 past its SFD time, so the bound is that rather than a plain quarter increment
      tolerance = rate10 ? LAUNCH_TOL_10G : LAUNCH_TOL_25G;
      if (!rate10) begin
        longint b;
        longint incr;
        incr = longint'(clock_model.incr_at(w.sfd_cycle));
        b = longint'(byte_time(clock_model.incr_at(w.sfd_cycle), 1'b0));
        tolerance = 2 * b + (incr - 8 * b);
      end
      tolerance += launch_slew_allowance(w.sfd_cycle);
      if (diff > tolerance) begin
        fail($sformatf(
             "cookie %0d: SFD %.4f ns from its launch time, bound %.4f ns",
             p.cookie,
             units_to_ns(
                 diff
             ),
             units_to_ns(
                 tolerance
             )
             ));
      end
    end
  endfunction

  // Every byte from /S/ to the end of the gap lies in one open window of the class
  function automatic void tx_check_gate(tb_tx_post p, tb_wire_frame w);
    mtime_t start;
    mtime_t first;
    mtime_t last;
    mtime_t close;
    start = clock_model.now(w.start_cycle) +
        96'(w.start_lane) * 96'(byte_time(clock_model.incr_at(w.start_cycle), rate10));
    first = {start[95:32], 32'h0};
    last = clock_model.now(w.end_cycle) +
        96'(w.end_lane + GAP_BYTES) * 96'(byte_time(clock_model.incr_at(w.end_cycle), rate10));
    if (!gcl_model.open_at(p.cls, first)) begin
      fail($sformatf(
           "cookie %0d: class %0d frame, /S/ in cycle %0d lane %0d at %s, its gate is closed",
           p.cookie,
           p.cls,
           w.start_cycle,
           w.start_lane,
           mtime_str(
               start
           )
           ));
      return;
    end
    close = gcl_model.close_after(p.cls, first, last + 96'(64'd1 << 40));
    if (close < last) begin
      fail($sformatf(
           "cookie %0d: class %0d frame ends at %s, after its gate closes at %s",
           p.cookie,
           p.cls,
           mtime_str(
               last
           ),
           mtime_str(
               close
           )
           ));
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
    // Timestamps repeat after a backward step, so such tests take the completion record order
    if (pn_order_by_record) sorted.sort() with (item.cpl_serial);
    else sorted.sort() with (item.cpl_time);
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
        fail($sformatf(
             "cookie %0d: sent on SC %0d AN %0d with PN %0h, model PN %0h",
             p.cookie,
             p.sc,
             p.an,
             p.pn,
             pn
             ));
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
        launch = mtime_add(
            now,
            20_000 * 64'sd4294967296 + longint'(i) * 2_000 * 64'sd4294967296 + longint'($urandom)
        );
        tb_top.sw.tx_send(7, 1'b1, launch, i % 8, 1'b1, frame, (length > 192) ? 1 + i % 4 : -1,
                          post);
      end
      rx_send_stim();
    join
    rx_check_all();
    tx_check_all();
    $display("%s: worst SFD distance from launch time %.4f ns", name, units_to_ns(
             worst_launch_error));
  endtask

  // Launch times between grid points at -1000, 0 and +1000 ppm
  task automatic test_launch_exact();
    longint rates  [3] = '{-1_000_000, 0, 1_000_000};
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
      $display("%s: rate %0d ppb, worst SFD distance %.5f ns", name, rates[r], units_to_ns(
               worst_launch_error));
      tb_top.pcs_tx.clear();
    end
  endtask

  // Wire rate of transmitted frames from one index to another, frame start to frame start
  function automatic real tx_rate(int first, int last);
    longint bytes;
    longint cycles;
    bytes = 0;
    if (last <= first) return 0.0;
    for (int i = first; i < last; i++) begin
      bytes += tb_top.pcs_tx.frames[i].data.size() + PREAMBLE_BYTES + GAP_BYTES;
    end
    cycles = tb_top.pcs_tx.frames[last].start_cycle - tb_top.pcs_tx.frames[first].start_cycle;
    if (cycles <= 0) return 0.0;
    return real'(bytes) * 8.0 / (real'(cycles) * real'(CLK_PERIOD_PS) / 1000.0);
  endfunction

  // Offered receive rate of stimulus frames, SFD to SFD
  function automatic real rx_rate(int first, int last);
    longint bytes;
    longint cycles;
    bytes = 0;
    if (last <= first) return 0.0;
    for (int i = first; i < last; i++)
    bytes += stim_frames[i].wire_bytes.size() + 4 + PREAMBLE_BYTES + GAP_BYTES;
    cycles = stim_frames[last].sent.sfd_cycle - stim_frames[first].sent.sfd_cycle;
    if (cycles <= 0) return 0.0;
    return real'(bytes) * 8.0 / (real'(cycles) * real'(CLK_PERIOD_PS) / 1000.0);
  endfunction

  // Post frames with TAIL held, then start every class and the receive stream together
  task automatic throughput_phase(int tx_count, bit short_frames, int rx_first, int rx_count,
                                  output int wire_first, output int wire_last,
                                  output longint tail_cycle);
    tb_top.sw.hold_tail = 1;
    if (short_frames) begin
      for (int i = 0; i < tx_count; i++) begin
        byte unsigned frame[$];
        tb_tx_post post;
        random_frame(60, -1, 0, frame);
        tb_top.sw.tx_send(i % 8, 1'b0, '0, (i % 4) + 1, 1'b1, frame, -1, post);
      end
    end else begin
      tx_random_frames(tx_count, 60, 1996, 1'b1);
    end
    tb_top.sw.hold_tail = 0;
    wire_first = tb_top.pcs_tx.frames.size();
    tail_cycle = tb_top.cycle;
    fork
      tb_top.sw.tx_flush_tails();
      rx_send_stim(rx_first, rx_count);
    join
    tb_top.sw.tx_wait_all();
    while (tb_top.pcs_rx.busy()) @(posedge clk);
    repeat (400) @(posedge clk);
    wire_last = tb_top.pcs_tx.frames.size() - 1;
  endtask

  // Start-to-start span of a transmit window at line rate, in bytes. Frames back to back start
  // every roundup(wire length, 4) bytes, because a frame starts only in lane 0 or lane 4.
  function automatic longint tx_line_span(int first, int last);
    longint span;
    span = 0;
    for (int i = first; i < last; i++) begin
      span += (tb_top.pcs_tx.frames[i].data.size() + PREAMBLE_BYTES + GAP_BYTES + 3) / 4 * 4;
    end
    return span;
  endfunction

  // Computed lower bound of the start-up interval, 3.61 us at 2.56 ns (see "Transmit reads and
  // line rate" in the specification), which throughput holds its streams to
  localparam longint TX_START_CYCLES = 1411;

  // First frame of a stream whose /S/ lies at or after the start-up interval, counted from the
  // cycle before the first TAIL write
  function automatic int tx_first_after(int first, int last, longint from_cycle,
                                        longint interval = TX_START_CYCLES);
    for (int i = first; i <= last; i++) begin
      if (tb_top.pcs_tx.frames[i].start_cycle >= from_cycle + interval) return i;
    end
    return last;
  endfunction

  // Line-rate MACsec in both directions at random memory latency, short frames then random lengths
  localparam int THROUGHPUT_SHORT = 400;
  localparam int THROUGHPUT_SHORT_TX = 320;
  localparam int THROUGHPUT_RANDOM_TX = 212;
  localparam int THROUGHPUT_EDGE_BYTES = 4;
  localparam int THROUGHPUT_MIN_WINDOW = 200;

  task automatic test_throughput();
    int short_first;
    int short_last;
    int random_first;
    int random_last;
    real tx_short;
    real tx_random;
    real rx_short;
    real rx_random;
    longint short_span;
    longint random_span;
    longint short_cycles;
    longint random_cycles;
    longint short_tail;
    longint random_tail;
    int short_from;
    int random_from;
    logic [31:0] drops;
    logic [31:0] cause;
    set_memory_random(1);
    tb_top.mem.stall_r = 0;
    tb_top.mem.stall_w = 0;
    start();
    tx_macsec_all_scs();
    load_stim("throughput");
    rx_install_stim_keys();
    tb_top.sw.rx_secy_config(VALIDATE_STRICT, 1'b1, 0);

    $display("%s: 64-byte stream, %0d transmit and %0d receive frames", name, THROUGHPUT_SHORT_TX,
             THROUGHPUT_SHORT);
    throughput_phase(THROUGHPUT_SHORT_TX, 1'b1, 0, THROUGHPUT_SHORT, short_first, short_last,
                     short_tail);
    $display("%s: random-length stream, %0d transmit and %0d receive frames", name,
             THROUGHPUT_RANDOM_TX, stim_frames.size() - THROUGHPUT_SHORT);
    throughput_phase(THROUGHPUT_RANDOM_TX, 1'b0, THROUGHPUT_SHORT,
                     stim_frames.size() - THROUGHPUT_SHORT, random_first, random_last, random_tail);

    // Measure each stream from the lower bound of its start-up interval
    short_from  = tx_first_after(short_first, short_last, short_tail);
    random_from = tx_first_after(random_first, random_last, random_tail);
    $display(
        "%s: measured from %0d cycles after each TAIL write, streams measured from frames %0d and %0d",
        name, TX_START_CYCLES, short_from, random_from);
    if (short_last - short_from < THROUGHPUT_MIN_WINDOW
        || random_last - random_from < THROUGHPUT_MIN_WINDOW) begin
      fail($sformatf(
           "measured windows of %0d and %0d frames, below %0d",
           short_last - short_from,
           random_last - random_from,
           THROUGHPUT_MIN_WINDOW
           ));
    end
    tx_short  = tx_rate(short_from, short_last);
    tx_random = tx_rate(random_from, random_last);
    rx_short  = rx_rate(0, THROUGHPUT_SHORT - 1);
    rx_random = rx_rate(THROUGHPUT_SHORT, stim_frames.size() - 1);
    $display(
        "%s: 64-byte stream: transmit %.3f Gb/s over frames %0d to %0d, receive offered %.3f Gb/s",
        name, tx_short, short_from, short_last, rx_short);
    $display(
        "%s: random-length stream: transmit %.3f Gb/s over frames %0d to %0d, receive offered %.3f Gb/s",
        name, tx_random, random_from, random_last, rx_random);
    // The window is counted in whole cycles from /S/ to /S/, so a lane-4 start at either edge
    // can add half a cycle (4 bytes) to the line-rate span and nothing else. The bound is
    // 8 x cycles <= span + 4 bytes, which one start position (4 bytes) lost in every hundred
    // frames exceeds on windows of 200 frames or more.
    short_span = tx_line_span(short_from, short_last);
    random_span = tx_line_span(random_from, random_last);
    short_cycles = tb_top.pcs_tx.frames[short_last].start_cycle
                 - tb_top.pcs_tx.frames[short_from].start_cycle;
    random_cycles = tb_top.pcs_tx.frames[random_last].start_cycle
                  - tb_top.pcs_tx.frames[random_from].start_cycle;
    $display("%s: 64-byte stream: %0d cycles for a line-rate span of %0d bytes", name,
             short_cycles, short_span);
    $display("%s: random-length stream: %0d cycles for a line-rate span of %0d bytes", name,
             random_cycles, random_span);
    if (8 * short_cycles > short_span + THROUGHPUT_EDGE_BYTES) begin
      fail($sformatf(
           "64-byte transmit took %0d cycles, line rate allows %0d",
           short_cycles,
           (short_span + THROUGHPUT_EDGE_BYTES) / 8
           ));
    end
    if (8 * random_cycles > random_span + THROUGHPUT_EDGE_BYTES) begin
      fail($sformatf(
           "random-length transmit took %0d cycles, line rate allows %0d",
           random_cycles,
           (random_span + THROUGHPUT_EDGE_BYTES) / 8
           ));
    end
    if (rx_short < 24.75 || rx_random < 24.75) begin
      fail($sformatf(
           "the receive stimulus was offered at %.3f and %.3f Gb/s, below 25 Gb/s",
           rx_short,
           rx_random
           ));
    end

    // Every receive frame delivered, none dropped or overrun
    rx_check_all(6000);
    tx_check_all();
    for (int r = 0; r < RX_RINGS; r++) begin
      tb_top.sw.csr_read(REG_RXR_BASE + 16'(RXR_STRIDE * r) + RXR_DROPS, drops);
      if (drops != 0) fail($sformatf("ring %0d dropped %0d frames", r, drops));
    end
    tb_top.sw.csr_read(REG_IRQ_RX_CAUSE, cause);
    if (cause[3]) fail("IRQ_RX_CAUSE shows a receive overrun");
  endtask

  // Receive timestamps bit for bit, both start lanes, error frames between
  task automatic test_rx_timestamp();
    set_memory_random(0);
    start();
    tb_top.sw.rx_secy_config(VALIDATE_CHECK, 1'b1, 0);
    for (int i = 0; i < 40; i++) begin
      tb_top.pcs_rx.extra_gap = int'($urandom_range(3)) * (i % 2);
      void'(rx_send_plain(
          60 + int'($urandom_range(
              300
          )),
          int'($urandom_range(
              7
          )),
          i % 7 == 0,
          1,
          -1,
          i % 2 == 0 ? 0 : 4
      ));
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
    for (int i = 0; i < 16; i++)
      void'(rx_send_plain(60 + 17 * i, -1, 0, 1, -1, i % 2 == 0 ? 0 : 4));
    rx_check_all();
    tb_top.sw.phc_adjust(-1_000_000);
    for (int i = 0; i < 16; i++)
      void'(rx_send_plain(60 + 13 * i, -1, 0, 1, -1, i % 2 == 0 ? 4 : 0));
    rx_check_all();

    // SFD words in the last cycle of the old increment
    if (rate10) begin
      // The valid words at 10 Gb/s cannot be aligned with the write, so only 25 Gb/s places them
      $display("%s: no SFD word placed at a rate change at 10 Gb/s", name);
    end else begin
      rx_sfd_before_rate(1_000_000, 0);
      rx_sfd_before_rate(-1_000_000, 4);
      rx_check_all();
    end
  endtask

  // Write ADJ_PPB and send a frame whose SFD word is at the pins in cycle w + 9 + A, the last
  // cycle before the new increment reaches time now, whose byte time is already the new one
  task automatic rx_sfd_before_rate(longint ppb, int start_lane);
    tb_wire_frame probe;
    tb_wire_frame frame;
    longint send_cycle;
    longint delay;
    longint previous_write;
    longint target;
    longint unsigned byte_units;

    // Measure the cycles from a send on an idle stream to its SFD word
    while (tb_top.pcs_rx.busy()) @(posedge clk);
    repeat (4) @(posedge clk);
    @(negedge clk);
    send_cycle = tb_top.cycle;
    probe = rx_send_plain(60, -1, 0, 1, -1, start_lane);
    while (probe.driven_cycle == 0) @(negedge clk);
    delay = probe.sfd_cycle - send_cycle;
    repeat (4) @(posedge clk);

    // Send the frame while the write is in flight
    previous_write = tb_top.csr.write_cycle;
    fork
      tb_top.sw.phc_adjust(ppb);
      begin
        do @(negedge clk); while (tb_top.csr.write_cycle == previous_write);
        target = tb_top.csr.write_cycle + ADJUST_DELAY - 1 + AHEAD_CYCLES;
        if (tb_top.cycle > target - delay) begin
          fail($sformatf("rate %0d: write seen too late for cycle %0d", ppb, target));
        end
        while (tb_top.cycle < target - delay) @(negedge clk);
        frame = rx_send_plain(60, -1, 0, 1, -1, start_lane);
      end
    join
    while (frame.driven_cycle == 0) @(negedge clk);

    // Time the frame with the model that now holds the rate change
    frame.sfd_time = clock_model.sfd_time(frame.sfd_cycle, frame.sfd_lane, rate10);
    if (frame.sfd_cycle != target) begin
      fail($sformatf("rate %0d: SFD word in cycle %0d, not %0d", ppb, frame.sfd_cycle, target));
    end
    byte_units = byte_time(clock_model.incr_at(frame.sfd_cycle), rate10);
    $display("%s: rate %0d written in cycle %0d, SFD word in cycle %0d lane %0d, byte time %0d",
             name, ppb, tb_top.csr.write_cycle, frame.sfd_cycle, frame.sfd_lane, byte_units);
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
      tb_top.sw.sa_install(1'b0, 3, 2, SUITE_XPN_256, key, $urandom, {$urandom, $urandom, $urandom
                           });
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
          for (int i = 0; i < 40; i++)
          void'(rx_send_plain(60 + int'($urandom_range(1400)), -1, 0, 1, 0));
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
    $display("%s: read after reset handshake in cycle %0d (cycle 0 is the first out of reset)",
             name, handshake);
    if (value !== ID_VALUE || resp !== AXI_RESP_OKAY) begin
      fail($sformatf("read in the first cycle after reset returned %08h, response %0d", value, resp
           ));
    end
    // Offered in cycle 0, the first with rst_n high; ready comes from a flop, so cycle 1
    if (handshake != 1)
      fail($sformatf("ID read handshake in cycle %0d, expected cycle 1", handshake));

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

  // A time snapshot is time now of the cycle after the read's address handshake
  task automatic check_time_read();
    mtime_t value;
    longint first;
    longint last;
    tb_top.sw.phc_read(value, first, last);
    if (value != clock_model.now(first + 1)) begin
      fail($sformatf(
           "time read %s, model %s (address handshake in cycle %0d, %.2f cycles apart)",
           mtime_str(
               value
           ),
           mtime_str(
               clock_model.now(first + 1)
           ),
           first,
           real'(mtime_diff(
               value, clock_model.now(first + 1)
           )) / real'(clock_model.incr_at(
               first + 1
           ))
           ));
    end else begin
      $display("%s: time read %s equals the model, address handshake in cycle %0d", name,
               mtime_str(value), first);
    end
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
      if (value != clock_model.now(first + 1)) begin
        fail($sformatf(
             "step %0d ns: time read %s, model %s (address handshake in cycle %0d)",
             steps[i],
             mtime_str(
                 value
             ),
             mtime_str(
                 clock_model.now(first + 1)
             ),
             first
             ));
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

  // Poll STATUS until a soft reset has finished; return the cycle of the read that saw it end
  task automatic wait_soft_reset(int status_bit, output longint seen_cycle);
    logic [31:0] status;
    for (int i = 0; i < 20000; i++) begin
      tb_top.sw.csr_read(REG_STATUS, status);
      if (!status[status_bit]) begin
        seen_cycle = tb_top.csr.r_cycle;
        return;
      end
    end
    fail($sformatf("STATUS bit %0d stayed set", status_bit));
    seen_cycle = -1;
  endtask

  // TX soft reset at a random point of plain and MACsec traffic
  task automatic test_tx_soft_reset();
    int reset_after;
    longint seen;
    logic [31:0] value;
    logic [31:0] ctrl;
    tx_cpl_t records[$];
    int ok_records;
    bit seen_cookie[int];
    set_memory_random(1);
    start();
    tx_macsec_all_scs();
    reset_after = 1000 + int'($urandom_range(4000));
    $display("%s: TX soft reset after %0d cycles of traffic", name, reset_after);
    fork
      begin
        fork
          tx_random_frames(80, 60, 1996, 1'b1);
        join_none
        repeat (reset_after) @(posedge clk);
        disable fork;
      end
    join
    tb_top.sw.csr_read(REG_CTRL, ctrl);
    tb_top.sw.csr_write(REG_CTRL, ctrl | (1 << CTRL_TX_SOFT_RESET));
    wait_soft_reset(STATUS_TX_IN_RESET, seen);
    $display("%s: STATUS shows the TX soft reset ended, read in cycle %0d", name, seen);

    // Registers that the reset clears, read at once
    tb_top.sw.csr_read(REG_CTRL, value);
    if (value[CTRL_TX_SOFT_RESET]) fail("CTRL.TX_SOFT_RESET still reads 1 after STATUS cleared");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      tb_top.sw.csr_read(REG_TXR_BASE + 16'(TXR_STRIDE * c) + TXR_HEAD, value);
      if (value[15:0] != 0)
        fail($sformatf("class %0d HEAD %0d after the TX soft reset", c, value[15:0]));
      tb_top.sw.csr_read(REG_TXR_BASE + 16'(TXR_STRIDE * c) + TXR_TAIL, value);
      if (value[15:0] != 0)
        fail($sformatf("class %0d TAIL %0d after the TX soft reset", c, value[15:0]));
    end
    tb_top.sw.csr_read(REG_TXC_TAIL, value);
    if (value[15:0] != 0) fail($sformatf("TXC_TAIL %0d after the TX soft reset", value[15:0]));

    // Records written before the reset belong to posted frames, once each, OK ones on the wire
    repeat (200) @(posedge clk);
    tb_top.sw.tx_records_in_memory(records);
    ok_records = 0;
    foreach (records[i]) begin
      tb_tx_post p;
      if (!tb_top.sw.by_cookie.exists(int'(records[i].cookie))) begin
        fail($sformatf("record %0d has unknown cookie %0d", i, records[i].cookie));
        continue;
      end
      if (seen_cookie.exists(int'(records[i].cookie)))
        fail($sformatf("cookie %0d completed twice", records[i].cookie));
      seen_cookie[int'(records[i].cookie)] = 1;
      if (records[i].status == TX_ST_OK) ok_records++;
      else
        fail($sformatf("cookie %0d completed with status %0d", records[i].cookie, records[i].status
             ));
    end
    if (tb_top.pcs_tx.frames.size() < ok_records) begin
      fail($sformatf(
           "%0d OK records but only %0d frames on the wire", ok_records, tb_top.pcs_tx.frames.size()
           ));
    end
    $display(
        "%s: %0d frames posted, %0d completed before the reset, %0d on the wire, the rest cleared",
        name, tb_top.sw.posts.size(), records.size(), tb_top.pcs_tx.frames.size());

    // Fresh traffic after the reset; the PN model follows the frames that were sent
    foreach (tb_top.sw.posts[i]) begin
      tb_tx_post p;
      p = tb_top.sw.posts[i];
      if (seen_cookie.exists(p.cookie)) begin
        tx_cpl_t c;
        foreach (records[k]) if (int'(records[k].cookie) == p.cookie) c = records[k];
        p.done = 1;
        p.status = int'(c.status);
        p.pn = c.pn;
        p.an = int'(c.an);
      end
    end
    tx_model_pn_after_reset();
    tb_top.pcs_tx.pcap_close();
    tb_top.pcs_tx.pcap_open({tb_top.out_dir, "/tx.pcap"});
    tb_top.sw.posts.delete();
    tb_top.sw.by_cookie.delete();
    tb_top.sw.tx_after_soft_reset();
    tb_top.sw.tx_clear_record_memory();
    tb_top.pcs_tx.clear();
    tb_top.sw.csr_write(REG_TXC_HEAD, 0);
    tx_random_frames(24, 60, 1996, 1'b1);
    tx_check_all();
  endtask

  // Frames that went on the wire before a TX soft reset used PNs without a readable record;
  // take each SA's next PN from the block (SA_PN_SELECT), which software may read
  task automatic tx_model_pn_after_reset();
    for (int slot = 0; slot < TX_SAS; slot++) begin
      logic [31:0] low;
      logic [31:0] high;
      if (!secy_model.tx_installed[slot]) continue;
      tb_top.sw.csr_write(REG_SA_PN_SELECT, slot);
      tb_top.sw.csr_read(REG_SA_PN_L, low);
      tb_top.sw.csr_read(REG_SA_PN_H, high);
      if ({high, low} < secy_model.tx_next_pn[slot]) begin
        fail($sformatf(
             "SA slot %0d next PN %0h went back from %0h",
             slot,
             {
               high, low
             },
             secy_model.tx_next_pn[slot]
             ));
      end
      secy_model.tx_next_pn[slot] = {high, low};
    end
  endtask

  // RX soft reset in the middle of receive traffic
  task automatic test_rx_soft_reset();
    int reset_after;
    longint seen;
    logic [31:0] value;
    logic [31:0] ctrl;
    set_memory_random(1);
    start();
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    for (int i = 0; i < 60; i++)
      void'(rx_send_plain(60 + int'($urandom_range(1900)), int'($urandom_range(7)), 0, 1, -1));
    reset_after = 500 + int'($urandom_range(3000));
    $display("%s: RX soft reset after %0d cycles of traffic", name, reset_after);
    repeat (reset_after) @(posedge clk);
    tb_top.sw.csr_read(REG_CTRL, ctrl);
    tb_top.sw.csr_write(REG_CTRL, ctrl | (1 << CTRL_RX_SOFT_RESET));
    wait_soft_reset(STATUS_RX_IN_RESET, seen);
    $display("%s: STATUS shows the RX soft reset ended, read in cycle %0d", name, seen);
    tb_top.sw.csr_read(REG_CTRL, value);
    if (value[CTRL_RX_SOFT_RESET]) fail("CTRL.RX_SOFT_RESET still reads 1 after STATUS cleared");
    for (int r = 0; r < RX_RINGS; r++) begin
      logic [15:0] base;
      base = REG_RXR_BASE + 16'(RXR_STRIDE * r);
      tb_top.sw.csr_read(base + RXR_BUF_HEAD, value);
      if (value[15:0] != 0)
        fail($sformatf("ring %0d BUF_HEAD %0d after the RX soft reset", r, value[15:0]));
      tb_top.sw.csr_read(base + RXR_BUF_TAIL, value);
      if (value[15:0] != 0)
        fail($sformatf("ring %0d BUF_TAIL %0d after the RX soft reset", r, value[15:0]));
      tb_top.sw.csr_read(base + RXR_CPL_TAIL, value);
      if (value[15:0] != 0)
        fail($sformatf("ring %0d CPL_TAIL %0d after the RX soft reset", r, value[15:0]));
      // Frames that end after the reset and before buffers are posted again are dropped and
      // counted, so DROPS can only be bounded by the frames still to come
      tb_top.sw.csr_read(base + RXR_DROPS, value);
      if (value > 32'd60) fail($sformatf("ring %0d DROPS %0d after the RX soft reset", r, value));
    end

    // Let the rest of the stream pass, then post buffers again and check fresh frames
    while (tb_top.pcs_rx.busy()) @(posedge clk);
    repeat (200) @(posedge clk);
    for (int r = 0; r < RX_RINGS; r++) rx_expected[r].delete();
    for (int r = 0; r < RX_RINGS; r++) begin
      tb_top.sw.csr_write(REG_RXR_BASE + 16'(RXR_STRIDE * r) + RXR_CTRL, 0);
      tb_top.sw.setup_rx_ring(r);
    end
    for (int i = 0; i < 24; i++)
      void'(rx_send_plain(
          60 + int'($urandom_range(1900)), int'($urandom_range(7)), i % 5 == 0, 1, -1
      ));
    rx_check_all();
  endtask

  // A transmit SA taken out of use and put back keeps counting its PNs
  task automatic test_sa_reenable_pn();
    localparam int SC = 3;
    localparam int AN = 1;
    int first_count;
    logic [31:0] low;
    logic [31:0] high;
    set_memory_random(0);
    start();
    tx_macsec_sc(SC, AN, SUITE_GCM_AES_128, 1'b1, 1'b1, OFFSET_0);
    tb_top.sw.sa_commit();
    first_count = 6 + int'($urandom_range(10));
    for (int i = 0; i < first_count; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(60 + int'($urandom_range(400)), -1, 0, frame);
      tb_top.sw.tx_send(0, 1'b0, '0, SC, 1'b1, frame, -1, post);
    end
    tx_check_all();
    foreach (tb_top.sw.posts[i]) begin
      if (tb_top.sw.posts[i].pn != 64'(i + 1)) begin
        fail($sformatf(
             "frame %0d of the first run sent with PN %0h, expected %0h",
             i,
             tb_top.sw.posts[i].pn,
             i + 1
             ));
      end
    end

    tb_top.pcs_tx.clear();

    // Out of use and back, without a key install
    $display("%s: %0d frames sent, SA out of use and back in use", name, first_count);
    tb_top.sw.tx_sa_config(SC, AN, 1'b0, SUITE_GCM_AES_128);
    tb_top.sw.sa_commit();
    tb_top.sw.tx_sa_config(SC, AN, 1'b1, SUITE_GCM_AES_128);
    tb_top.sw.sa_commit();
    tb_top.sw.csr_write(REG_SA_PN_SELECT, 4 * SC + AN);
    tb_top.sw.csr_read(REG_SA_PN_L, low);
    tb_top.sw.csr_read(REG_SA_PN_H, high);
    if ({high, low} != 64'(first_count + 1)) begin
      fail($sformatf(
           "next PN reads %0h after the SA came back, expected %0h", {high, low}, first_count + 1));
    end
    for (int i = 0; i < 8; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(60 + int'($urandom_range(400)), -1, 0, frame);
      tb_top.sw.tx_send(0, 1'b0, '0, SC, 1'b1, frame, -1, post);
    end
    tx_check_all();
    foreach (tb_top.sw.posts[i]) begin
      if (i >= first_count && tb_top.sw.posts[i].pn != 64'(i + 1)) begin
        fail($sformatf(
             "frame %0d after the SA came back sent with PN %0h, expected %0h",
             i - first_count,
             tb_top.sw.posts[i].pn,
             i + 1
             ));
      end
    end
  endtask

  // Post one launch-time frame and return its completion status, -1 when none came
  task automatic post_launch(int cls, logic [63:0] sec, logic [31:0] ns, output tb_tx_post post);
    byte unsigned frame[$];
    random_frame(100, -1, 0, frame);
    tb_top.sw.tx_send(cls, 1'b1, '0, 0, 1'b0, frame, -1, post);
    // tx_send writes a launch time from mtime; overwrite the seconds and nanoseconds as given
    begin
      tx_desc_t d;
      logic [39:0] addr;
      addr = 40'h01_0000_0000 + 40'h00_0001_0000 * 40'(cls) + 40'(64 * post.desc_index);
      d = tx_desc_t'(tb_top.mem.read_word(addr, 64));
      d.launch_sec = sec;
      d.launch_ns = ns;
      d.launch_frac = '0;
      tb_top.mem.write_word(addr, 64, 512'(d));
    end
  endtask

  // Launch and gate-list base seconds at and beyond 2^33
  task automatic test_time_range();
    tb_tx_post far;
    tb_tx_post beyond;
    tb_tx_post bad_ns;
    logic [31:0] status;
    logic [31:0] cause;
    logic [7:0] gates[$];
    longint unsigned intervals[$];
    ptp_time_t base;
    set_memory_random(0);
    start();
    tb_top.sw.setup_tx_ring(6, 1'b1);
    tb_top.sw.setup_tx_ring(5, 1'b1);
    tb_top.sw.setup_tx_ring(4, 1'b1);
    tb_top.sw.hold_tail = 1;
    post_launch(6, (64'd1 << TIME_SEC_LIMIT_W) - 1, 0, far);
    post_launch(5, 64'd1 << TIME_SEC_LIMIT_W, 0, beyond);
    post_launch(4, 0, 1_000_000_000, bad_ns);
    tb_top.sw.hold_tail = 0;
    tb_top.sw.tx_flush_tails();
    for (int i = 0; i < 200 && !(beyond.done && bad_ns.done); i++) begin
      tb_top.sw.tx_poll();
      repeat (20) @(posedge clk);
    end
    if (!beyond.done) fail("launch seconds 2^33: no completion");
    else if (beyond.status != TX_ST_DESC_ERROR)
      fail($sformatf(
           "launch seconds 2^33 completed with status %0d, expected DESC_ERROR", beyond.status));
    if (!bad_ns.done) fail("launch nanoseconds 10^9: no completion");
    else if (bad_ns.status != TX_ST_DESC_ERROR)
      fail($sformatf(
           "launch nanoseconds 10^9 completed with status %0d, expected DESC_ERROR", bad_ns.status
           ));
    if (far.done)
      fail(
          $sformatf(
          "launch seconds 2^33 - 1 completed with status %0d; it must wait for its time", far.status
          ));
    else $display("%s: launch seconds 2^33 - 1 accepted and waiting", name);

    // Plain frames of another class still flow past the waiting one
    for (int i = 0; i < 8; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(60 + 20 * i, -1, 0, frame);
      tb_top.sw.tx_send(0, 1'b0, '0, 0, 1'b0, frame, -1, post);
    end
    for (int i = 0; i < 400; i++) begin
      int open;
      open = 0;
      foreach (tb_top.sw.posts[k])
      if (tb_top.sw.posts[k].cls == 0 && !tb_top.sw.posts[k].done) open++;
      if (open == 0) break;
      tb_top.sw.tx_poll();
      repeat (20) @(posedge clk);
    end
    foreach (tb_top.sw.posts[k]) begin
      if (tb_top.sw.posts[k].cls == 0 && !(tb_top.sw.posts[k].done && tb_top.sw.posts[k].status == TX_ST_OK)) begin
        fail($sformatf(
             "class 0 cookie %0d did not complete OK behind the far launch time",
             tb_top.sw.posts[k].cookie
             ));
      end
    end

    // Gate-list base seconds: 2^33 is refused with ERROR, 2^33 - 1 is taken
    gates = '{8'hFF};
    intervals = '{1000};
    base.sec = SEC_W'(64'd1 << TIME_SEC_LIMIT_W);
    base.ns = '0;
    base.frac = '0;
    tb_top.sw.gcl_load(base, 1000, gates, intervals);
    tb_top.sw.csr_write(REG_GCL_COMMIT, 1, AXI_RESP_SLVERR);
    tb_top.sw.csr_read(REG_GCL_STATUS, status);
    if (!status[GCL_STATUS_ERROR])
      fail($sformatf("GCL_STATUS %08h after a commit with base seconds 2^33, ERROR not set", status
           ));
    if (status[GCL_STATUS_PENDING])
      fail($sformatf("GCL_STATUS %08h, a refused commit is pending", status));
    tb_top.sw.csr_read(REG_IRQ_SYS_CAUSE, cause);
    if (!cause[2]) fail($sformatf("IRQ_SYS_CAUSE %08h, gate-list error bit not set", cause));
    tb_top.sw.csr_write(REG_GCL_STATUS, 1 << GCL_STATUS_ERROR);
    base.sec = SEC_W'((64'd1 << TIME_SEC_LIMIT_W) - 1);
    tb_top.sw.gcl_load(base, 1000, gates, intervals);
    tb_top.sw.csr_write(REG_GCL_COMMIT, 1);
    tb_top.sw.csr_read(REG_GCL_STATUS, status);
    if (status[GCL_STATUS_ERROR])
      fail($sformatf("GCL_STATUS %08h after a commit with base seconds 2^33 - 1", status));
  endtask

  // Ring 3 without buffers drops its frames while the other rings keep receiving
  task automatic test_rx_ring_starved();
    int starved;
    logic [31:0] drops;
    logic [31:0] cause;
    set_memory_random(0);
    tb_top.sw.rx_ring_no_buffers[3] = 1;
    start();
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    starved = 0;
    for (int i = 0; i < 60; i++) begin
      case (i % 4)
        // PCP 3 goes to ring 3, which has no buffer
        0: begin
          rx_stim_frame f;
          tb_wire_frame w;
          f = new();
          f.info = new();
          random_frame(60 + int'($urandom_range(600)), 3, 0, f.wire_bytes);
          w = new();
          w.data = f.wire_bytes;
          void'(tb_top.pcs_rx.send(w));
          starved++;
        end
        1: void'(rx_send_plain(60 + int'($urandom_range(600)), 3, 1, 1, -1));
        2: void'(rx_send_plain(60 + int'($urandom_range(600)), 1, 0, 1, -1));
        default: void'(rx_send_plain(60 + int'($urandom_range(600)), 2, 0, 1, -1));
      endcase
    end
    rx_check_all();
    tb_top.sw.csr_read(REG_RXR_BASE + 16'(RXR_STRIDE * 3) + RXR_DROPS, drops);
    if (drops != 32'(starved))
      fail($sformatf("ring 3 DROPS %0d, %0d frames sent to it", drops, starved));
    for (int r = 0; r < 3; r++) begin
      tb_top.sw.csr_read(REG_RXR_BASE + 16'(RXR_STRIDE * r) + RXR_DROPS, drops);
      if (drops != 0) fail($sformatf("ring %0d DROPS %0d", r, drops));
    end
    tb_top.sw.csr_read(REG_IRQ_RX_CAUSE, cause);
    if (!cause[2]) fail($sformatf("IRQ_RX_CAUSE %08h, the dropped-frame bit is not set", cause));
    $display("%s: %0d frames to the starved ring dropped, the others delivered", name, starved);
  endtask

  // An error response on a gather buffer read completes that frame as BUS_ERROR
  task automatic test_tx_bus_error();
    tb_tx_post bad;
    logic [39:0] region;
    logic [31:0] cause;
    set_memory_random(0);
    start();
    tx_random_frames(6, 60, 600, 1'b0);
    region = 40'h03_0200_0000;
    tb_top.sw.gather_next = region;
    begin
      byte unsigned frame[$];
      random_frame(900, -1, 0, frame);
      tb_top.sw.tx_send(2, 1'b0, '0, 0, 1'b0, frame, 1, bad);
    end
    tb_top.mem.add_error_range(region, region + 40'h0FFF, 1'b1);
    tb_top.sw.gather_next = region + 40'h0001_0000;
    tx_random_frames(16, 60, 1500, 1'b0);
    tx_check_all(1'b0);
    if (bad.status != TX_ST_BUS_ERROR)
      fail($sformatf(
           "cookie %0d completed with status %0d, expected BUS_ERROR", bad.cookie, bad.status));
    foreach (tb_top.sw.posts[i]) begin
      if (tb_top.sw.posts[i] != bad && tb_top.sw.posts[i].status != TX_ST_OK) begin
        fail($sformatf(
             "cookie %0d completed with status %0d",
             tb_top.sw.posts[i].cookie,
             tb_top.sw.posts[i].status
             ));
      end
    end
    tb_top.sw.csr_read(REG_IRQ_TX_CAUSE, cause);
    if (!cause[1]) fail($sformatf("IRQ_TX_CAUSE %08h, the bus-error bit is not set", cause));
  endtask

  // Each test runs in a process of its own, started by run. The tasks that a
  // test calls are inlined into its process, and one process holding every
  // test made a function too large for the C++ compiler of the Verilator build.
  string selected;
  event start_test;
  bit started = 0;

  `define TB_TEST(test) \
    initial begin \
      @(start_test); \
      if (selected == `"test`") begin \
        started = 1'b1; \
        test_``test(); \
        finish(); \
      end \
    end

  `include "tb_tests_qbv.svh"
  `include "tb_tests_cbs.svh"
  `include "tb_tests_cnt.svh"
  `include "tb_tests_time.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_ring.svh"
  `include "tb_tests_pool.svh"
  `include "tb_tests_rx.svh"
  `include "tb_tests_pool2.svh"
  `include "tb_tests_reset.svh"
  `include "tb_tests_edge.svh"
  `include "tb_tests_mix.svh"

  // ---------------------------------------------------------------------
  // Run and finish
  // ---------------------------------------------------------------------
  `TB_TEST(smoke)
  `TB_TEST(macsec_bidir)
  `TB_TEST(latency)
  `TB_TEST(launch_exact)
  `TB_TEST(throughput)
  `TB_TEST(rx_timestamp)
  `TB_TEST(b2b_sc_an)
  `TB_TEST(ghash_density)
  `TB_TEST(last_beat_stall)
  `TB_TEST(hard_reset)
  `TB_TEST(step_read)
  `TB_TEST(rx_replay)
  `TB_TEST(tx_soft_reset)
  `TB_TEST(rx_soft_reset)
  `TB_TEST(sa_reenable_pn)
  `TB_TEST(time_range)
  `TB_TEST(rx_ring_starved)
  `TB_TEST(tx_bus_error)
  `TB_TEST(ring_resize)
  `TB_TEST(desc_error_no_pages)

  // Start the selected test, and fail a name that no process takes
  task automatic run(string test, string list_name);
    name = list_name;
    selected = test;
    // Wait for one edge, so every test process waits on the event
    @(posedge clk);
    ->start_test;
    @(posedge clk);
    if (!started) begin
      fail($sformatf("unknown test %s", test));
      finish();
    end
  endtask

  task automatic finish();
    int total;
    tb_top.pcs_tx.pcap_close();
    if (run_tx_post_check) post_run_check();
    total = errors + tb_top.sw.errors + tb_top.csr.errors + tb_top.mem.protocol_errors
          + tb_top.pcs_tx.error_count + tb_top.pcs_tx.valid_pattern_errors
          + tb_top.mem.region_errors;
    $display("%s: %0d transmit and %0d receive frames checked, %0d errors", name,
             tx_frames_checked, rx_frames_checked, total);
    if (total == 0) $display("TEST PASSED %s", name);
    else $fatal(1, "TEST FAILED %s", name);
    $finish;
  endtask

  // Decrypt the capture and decode it with tshark
  task automatic post_run_check();
    string command;
    int status;
    tb_top.sw.write_tx_expect({tb_top.out_dir, "/tx_expect.txt"});
    command = $sformatf(
        "%s %s/tx_check.py --pcap %s/tx.pcap --expect %s/tx_expect.txt --out %s",
        tb_top.python,
        tb_top.py_dir,
        tb_top.out_dir,
        tb_top.out_dir,
        tb_top.out_dir
    );
    $display("%s: running %s", name, command);
    status = $system(command);
    if (status != 0) fail($sformatf("post-run check exited with %0d", status));
  endtask

endmodule
