// Tests for cover points that other tests leave open

  `TB_TEST(cover_tx_modes)
  `TB_TEST(cover_an_switch)
  `TB_TEST(cover_tx_errors)
  `TB_TEST(cover_tx_ring_full)
  `TB_TEST(cover_rx_bus_error)
  `TB_TEST(cover_rx_short_buffers)
  `TB_TEST(cover_second_wrap)

  // Eight of the 24 suite, offset and SecTAG forms with confidentiality, one per SC. The post-run
  // check takes one configuration per SC, so +round picks the eight forms of one run.
  task automatic test_cover_tx_modes();
    int round;
    round = 0;
    void'($value$plusargs("round=%d", round));
    set_memory_random(0);
    start();

    // Give SC s the form 8 x round + s, and use AN round for it
    for (int sc = 0; sc < 8; sc++) begin
      int form;
      suite_e suite;
      conf_offset_e offset;
      bit include_sci;
      form = 8 * round + sc;
      suite = suite_e'(form % 4);
      offset = conf_offset_e'((form / 4) % 3);
      include_sci = form / 12 != 0;
      $display("%s: SC %0d AN %0d suite %s offset %s SCI %0d", name, sc, round, suite.name(),
               offset.name(), include_sci);
      tx_macsec_sc(sc, round, suite, include_sci, 1'b1, offset);
    end
    tb_top.sw.sa_commit();

    // Send the shortest frame, one of 64 bytes with its FCS and a few longer ones on every SC
    for (int i = 0; i < 6; i++) begin
      for (int sc = 0; sc < 8; sc++) begin
        byte unsigned frame[$];
        tb_tx_post post;
        int length;
        case (i)
          0: length = 60;
          1: length = 60 + int'($urandom_range(4));
          2: length = 64 + int'($urandom_range(64));
          3: length = 200 + int'($urandom_range(800));
          4: length = 1000 + int'($urandom_range(996));
          default: length = 60 + int'($urandom_range(1936));
        endcase
        random_frame(length, (i % 2 == 0) ? int'($urandom_range(7)) : -1, i == 5, frame);
        tb_top.sw.tx_send(sc, 1'b0, '0, sc, 1'b1, frame, (length > INLINE_MAX) ? 1 + i % 4 : -1,
                          post);
      end
    end
    tx_check_all();
  endtask

  // The encoding AN of an SC changes while its frames leave back to back
  task automatic test_cover_an_switch();
    set_memory_random(0);
    start();

    // SC 0 with SAs on AN 0 and AN 1, AN 0 encoding
    begin
      logic [255:0] key;
      tx_macsec_sc(0, 0, SUITE_GCM_AES_128, 1'b1, 1'b1, OFFSET_0);
      key = random_key();
      tb_top.sw.sa_install(1'b0, 0, 1, SUITE_GCM_AES_128, key, $urandom,
                           {$urandom, $urandom, $urandom});
      tb_top.sw.tx_sa_config(0, 1, 1'b1, SUITE_GCM_AES_128);
      tb_top.sw.sa_commit();
    end

    // Queue long frames on one class, and switch to AN 1 and back to AN 0 while a few of them
    // have left and the rest wait in the buffer. Posting is far faster than the wire.
    for (int i = 0; i < 48; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(800 + int'($urandom_range(400)), -1, 0, frame);
      tb_top.sw.tx_send(0, 1'b0, '0, 0, 1'b1, frame, 1, post);
      if (i == 15 || i == 31) begin
        while (tb_top.pcs_tx.frames.size() < i - 11) @(posedge clk);
        $display("%s: encoding AN %0d with %0d frames on the wire and %0d posted", name,
                 (i == 15) ? 1 : 0, tb_top.pcs_tx.frames.size(), i + 1);
        tb_top.sw.tx_sc_config(0, (i == 15) ? 1 : 0, 1'b1, 1'b1, OFFSET_0,
                               {48'h0200_0000_0A00, 16'h0001});
        tb_top.sw.sa_commit();
      end
    end
    check_an_switch_frames();
  endtask

  // Wire, PNs and switches of the AN switch test. The PN of each frame comes from the model's
  // SA of the AN in its record, because the common order check takes every frame from the
  // encoding SA as it is at the end of the test.
  task automatic check_an_switch_frames();
    tb_wire_frame by_time[string];
    tb_tx_post sorted[$];
    int switches;
    tb_top.sw.tx_wait_all();
    for (int i = 0; i < 20000 && tb_top.pcs_tx.frames.size() < tb_top.sw.posts.size(); i++) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    foreach (tb_top.pcs_tx.frames[i]) begin
      by_time[$sformatf("%h", tb_top.pcs_tx.frames[i].sfd_time)] = tb_top.pcs_tx.frames[i];
    end
    if (tb_top.pcs_tx.frames.size() != tb_top.sw.posts.size()) begin
      fail($sformatf("%0d frames on the wire, %0d posted", tb_top.pcs_tx.frames.size(),
                     tb_top.sw.posts.size()));
    end

    // Every frame sent and on the wire
    foreach (tb_top.sw.posts[i]) begin
      tb_tx_post p;
      string key;
      p = tb_top.sw.posts[i];
      key = $sformatf("%h", p.cpl_time);
      if (p.status != TX_ST_OK) fail($sformatf("cookie %0d completed with status %0d", p.cookie, p.status));
      else if (!by_time.exists(key)) fail($sformatf("cookie %0d: no SFD on the wire at %s", p.cookie, mtime_str(p.cpl_time)));
      else tx_check_frame(p, by_time[key]);
      if (p.status == TX_ST_OK) sorted.push_back(p);
      p.checked = 1;
    end
    sorted.sort() with (item.cpl_serial);

    // PNs per SA from the model, and each switch between frames that left back to back
    switches = 0;
    foreach (sorted[i]) begin
      int slot;
      logic [63:0] pn;
      slot = 4 * sorted[i].sc + sorted[i].an;
      pn = secy_model.tx_next_pn[slot];
      secy_model.tx_next_pn[slot] = pn + 1;
      if (!secy_model.tx_in_use[slot] || sorted[i].pn != pn) begin
        fail($sformatf("cookie %0d: sent on SC %0d AN %0d with PN %0h, model PN %0h%s",
                       sorted[i].cookie, sorted[i].sc, sorted[i].an, sorted[i].pn, pn,
                       secy_model.tx_in_use[slot] ? "" : ", SA not in use"));
      end
      if (i > 0 && sorted[i].an != sorted[i-1].an) begin
        longint gap;
        longint limit;
        switches++;
        gap = mtime_diff(sorted[i].cpl_time, sorted[i-1].cpl_time);
        limit = longint'(wire_bytes(sorted[i-1].frame.size(), 1'b1, 1'b1) + 8)
              * longint'(byte_time(INCR_NOMINAL, rate10));
        $display("%s: AN %0d to %0d between cookies %0d and %0d, SFDs %.2f ns apart", name,
                 sorted[i-1].an, sorted[i].an, sorted[i-1].cookie, sorted[i].cookie,
                 units_to_ns(gap));
        if (gap > limit) begin
          fail($sformatf("the AN switch at cookie %0d came after an idle wire", sorted[i].cookie));
        end
      end
    end
    if (switches != 2) fail($sformatf("%0d AN switches on the wire, expected 2", switches));
    run_tx_post_check = 1;
  endtask

  function automatic void expect_status(tb_tx_post p, tx_status_e status, string what);
    if (!p.done) fail($sformatf("cookie %0d (%s): no completion", p.cookie, what));
    else if (p.status != int'(status)) begin
      fail($sformatf("cookie %0d (%s): status %0d, expected %s", p.cookie, what, p.status,
                     status.name()));
    end
  endfunction

  // Error completions with and without a launch time, a refused key install and PN exhaustion
  task automatic test_cover_tx_errors();
    logic [255:0] key;
    logic [31:0] value;
    logic [39:0] region;
    mtime_t launch;
    tb_tx_post late_sa;
    tb_tx_post plain_sa;
    tb_tx_post bus_error;
    tb_tx_post bad_desc;
    tb_tx_post post_ok;
    set_memory_random(0);
    start();
    tb_top.sw.setup_tx_ring(7, 1'b1);

    // SC 0 in use, SC 1 with the last two PNs of a 32-bit suite
    tx_macsec_sc(0, 0, SUITE_GCM_AES_128, 1'b1, 1'b1, OFFSET_0);
    key = random_key();
    tb_top.sw.sa_install(1'b0, 1, 0, SUITE_GCM_AES_256, key, $urandom,
                         {$urandom, $urandom, $urandom}, 64'hFFFF_FFFE);
    tb_top.sw.tx_sa_config(1, 0, 1'b1, SUITE_GCM_AES_256);
    tb_top.sw.tx_sc_config(1, 0, 1'b1, 1'b1, OFFSET_30, {48'h0200_0000_0A01, 16'h0001});
    tb_top.sw.sa_commit();

    // Install into the slot of an SA in use
    $display("%s: key install into an SA in use", name);
    tb_top.sw.sa_install(1'b0, 0, 0, SUITE_GCM_AES_128, random_key(), $urandom,
                         {$urandom, $urandom, $urandom}, 64'd1, 1'b1);
    tb_top.sw.csr_read(REG_KEY_STATUS, value);
    if (!value[2]) fail($sformatf("KEY_STATUS %08h after a refused install, REFUSED is clear", value));
    tb_top.sw.csr_read(REG_IRQ_SYS_CAUSE, value);
    if (!value[IRQ_SYS_SA_ERROR]) fail($sformatf("IRQ_SYS_CAUSE %08h after a refused install", value));

    // Use up SC 1, with traffic on SC 0 around it
    $display("%s: last two PNs of SC 1", name);
    for (int i = 0; i < 4; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(60 + int'($urandom_range(300)), -1, 0, frame);
      tb_top.sw.tx_send(i % 2, 1'b0, '0, i % 2, 1'b1, frame, -1, post);
    end
    tb_top.sw.tx_wait_all();
    tb_top.sw.csr_read(REG_IRQ_SYS_CAUSE, value);
    if (!value[IRQ_SYS_PN_EXHAUSTED]) fail($sformatf("IRQ_SYS_CAUSE %08h after the last PN of SC 1", value));

    // NO_SA with and without a launch time, BUS_ERROR with one, DESC_ERROR without one
    $display("%s: error completions", name);
    launch = mtime_add(clock_model.now(tb_top.cycle), 30_000 * 64'sd4294967296);
    begin
      byte unsigned frame[$];
      random_frame(200, -1, 0, frame);
      tb_top.sw.tx_send(7, 1'b1, launch, 1, 1'b1, frame, -1, late_sa);
      random_frame(200, -1, 0, frame);
      tb_top.sw.tx_send(2, 1'b0, '0, 1, 1'b1, frame, -1, plain_sa);
      region = 40'h03_0300_0000;
      tb_top.sw.gather_next = region;
      random_frame(700, -1, 0, frame);
      tb_top.sw.tx_send(7, 1'b1, mtime_add(launch, 5_000 * 64'sd4294967296), 0, 1'b0, frame, 1,
                        bus_error);
      tb_top.mem.add_error_range(region, region + 40'h0FFF, 1'b1);
      tb_top.sw.gather_next = region + 40'h0001_0000;
      random_frame(40, -1, 0, frame);
      tb_top.sw.tx_send(3, 1'b0, '0, 0, 1'b0, frame, -1, bad_desc);
      random_frame(300, -1, 0, frame);
      tb_top.sw.tx_send(7, 1'b1, mtime_add(launch, 10_000 * 64'sd4294967296), 0, 1'b1, frame, -1,
                        post_ok);
    end
    for (int i = 0; i < 12; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(60 + int'($urandom_range(1440)), -1, 0, frame);
      tb_top.sw.tx_send(i % 4, 1'b0, '0, 0, 1'b1, frame, -1, post);
    end
    tx_check_all(1'b0);
    expect_status(late_sa, TX_ST_NO_SA, "launch time, SA out of PNs");
    expect_status(plain_sa, TX_ST_NO_SA, "no launch time, SA out of PNs");
    expect_status(bus_error, TX_ST_BUS_ERROR, "launch time, gather buffer read error");
    expect_status(bad_desc, TX_ST_DESC_ERROR, "no launch time, FRAME_LEN 40");
    foreach (tb_top.sw.posts[i]) begin
      tb_tx_post p;
      p = tb_top.sw.posts[i];
      if (p != late_sa && p != plain_sa && p != bus_error && p != bad_desc) begin
        expect_status(p, TX_ST_OK, "frame without an error");
      end
    end
    tb_top.sw.csr_read(REG_IRQ_TX_CAUSE, value);
    if (!value[IRQ_TX_BUS_ERROR]) fail($sformatf("IRQ_TX_CAUSE %08h after a bus error", value));
  endtask

  // More records than the completion ring holds, read only at the end
  task automatic test_cover_tx_ring_full();
    logic [31:0] value;
    set_memory_random(0);
    start();
    $display("%s: posting 1040 frames without reading a completion", name);
    for (int i = 0; i < 1040; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(60 + int'($urandom_range(40)), -1, 0, frame);
      tb_top.sw.tx_send(i % 8, 1'b0, '0, 0, 1'b0, frame, 1, post);
    end

    // Let the wire run until it stops for lack of room in the completion ring
    begin
      int seen;
      int still;
      seen = 0;
      still = 0;
      while (tb_top.pcs_tx.frames.size() < 1040 && still < 4000) begin
        @(posedge clk);
        still = (tb_top.pcs_tx.frames.size() == seen) ? still + 1 : 0;
        seen = tb_top.pcs_tx.frames.size();
      end
      $display("%s: %0d frames on the wire before the first completion read", name, seen);
    end
    tx_check_all();
    tb_top.sw.csr_read(REG_IRQ_TX_CAUSE, value);
    if (!value[IRQ_TX_CPL_RING_FULL]) fail($sformatf("IRQ_TX_CAUSE %08h, ring full is clear", value));
  endtask

  // Write errors on the first buffer of ring 0 flag the frames in it and nothing else
  task automatic test_cover_rx_bus_error();
    logic [31:0] value;
    int flagged;
    set_memory_random(0);
    start();
    tb_top.sw.rx_secy_config(VALIDATE_CHECK, 1'b1, 0);
    tb_top.mem.add_error_range(tb_top.sw.rx_buffer_addr(0, 0),
                               tb_top.sw.rx_buffer_addr(0, 0) + 40'(tb_top.sw.RX_BUFFER_BYTES - 1),
                               1'b0);
    for (int i = 0; i < 40; i++) void'(rx_send_plain(100 + int'($urandom_range(300)), -1, 0, 1, 0));
    while (tb_top.pcs_rx.busy()) @(posedge clk);
    flagged = 0;
    while (rx_expected[0].size() != 0) begin
      rx_stim_frame f;
      tb_rx_result got;
      bit found;
      bit expect_flag;
      f = rx_expected[0].pop_front();
      tb_top.sw.rx_expect(0, got, found);
      if (!found) begin
        fail($sformatf("no completion for the frame sent in cycle %0d", f.sent.sfd_cycle));
        break;
      end
      expect_flag = got.record.buf_index == 0;

      // The memory drops the data of a burst that it answers with an error
      if (expect_flag) begin
        rx_frames_checked++;
        if (int'(got.record.length) != f.plain.size() || got.timestamp != f.sent.sfd_time) begin
          fail($sformatf("flagged frame of %0d bytes sent in cycle %0d: length %0d, timestamp %s, model %s",
                         f.plain.size(), f.sent.sfd_cycle, got.record.length,
                         mtime_str(got.timestamp), mtime_str(f.sent.sfd_time)));
        end
      end else begin
        rx_compare(f, got);
      end
      if (got.record.flags[RXC_FLAG_BUS_ERROR] != expect_flag) begin
        fail($sformatf("frame in buffer %0d at offset %0d: BUS_ERROR flag %0d", got.record.buf_index,
                       got.record.buf_offset, got.record.flags[RXC_FLAG_BUS_ERROR]));
      end
      if (expect_flag) flagged++;
    end
    $display("%s: %0d frames flagged in buffer 0", name, flagged);
    if (flagged == 0) fail("no frame landed in buffer 0");
    tb_top.sw.csr_read(REG_IRQ_RX_CAUSE, value);
    if (!value[IRQ_RX_BUS_ERROR]) fail($sformatf("IRQ_RX_CAUSE %08h after a write error", value));
  endtask

  // Buffers of 256 bytes on ring 0: a longer frame is dropped and counted, the buffer is kept
  task automatic test_cover_rx_short_buffers();
    localparam int SHORT_BUFFER = 256;
    logic [31:0] value;
    int lengths[$];
    int dropped;
    set_memory_random(0);

    // Start ring 0 with no buffers, so that the DMA fetches only the short descriptors
    tb_top.sw.rx_ring_no_buffers[0] = 1;
    start();
    tb_top.sw.rx_ring_no_buffers[0] = 0;
    tb_top.sw.rx_secy_config(VALIDATE_CHECK, 1'b1, 0);
    for (int i = 0; i < tb_top.sw.RX_BUF_RING_SIZE; i++) begin
      rx_bufdesc_t d;
      d = '0;
      d.buf_addr = 64'(tb_top.sw.rx_buffer_addr(0, i));
      d.buf_len = SHORT_BUFFER;
      tb_top.mem.write_word(tb_top.sw.RX_BUFRING_BASE + 40'(16 * i), 16, 512'(d));
    end
    tb_top.sw.rx_buf_tail[0] = tb_top.sw.RX_BUF_RING_SIZE - 1;
    tb_top.sw.csr_write(REG_RXR_BASE + RXR_BUF_TAIL, tb_top.sw.rx_buf_tail[0]);

    // Frames that fit, exactly fill and overrun a buffer, and two long ones in a row
    lengths = '{100, SHORT_BUFFER, SHORT_BUFFER + 1, 60, 900, 200, 1500, 600, SHORT_BUFFER, 120, 400, 64};
    dropped = 0;
    foreach (lengths[i]) begin
      if (lengths[i] <= SHORT_BUFFER) begin
        void'(rx_send_plain(lengths[i], -1, 0, 1, 0));
      end else begin
        byte unsigned frame[$];
        tb_wire_frame w;
        random_frame(lengths[i], -1, 0, frame);
        w = new();
        w.data = frame;
        void'(tb_top.pcs_rx.send(w));
        dropped++;
      end
    end
    rx_check_all();
    tb_top.sw.csr_read(REG_RXR_BASE + RXR_DROPS, value);
    $display("%s: DROPS %0d, %0d frames longer than a buffer", name, value, dropped);
    if (int'(value) != dropped) fail($sformatf("DROPS %0d, expected %0d", value, dropped));
    tb_top.sw.csr_read(REG_IRQ_RX_CAUSE, value);
    if (!value[IRQ_RX_NO_BUFFER]) fail($sformatf("IRQ_RX_CAUSE %08h after dropped frames", value));
  endtask

  // Frames in both directions whose SFD times cross a second boundary
  task automatic test_cover_second_wrap();
    longint unsigned now_ns;
    longint step;
    set_memory_random(0);
    start();
    tb_top.sw.rx_secy_config(VALIDATE_CHECK, 1'b1, 0);

    // Step to 15 us before the next second
    now_ns = longint'(clock_model.now(tb_top.cycle) >> 32);
    step = longint'(NS_PER_SEC - now_ns % NS_PER_SEC) - 15_000;
    $display("%s: step of %0d ns from %0d ns", name, step, now_ns);
    tb_top.sw.phc_step(step);

    // About 30 us of traffic each way
    fork
      for (int i = 0; i < 90; i++) begin
        byte unsigned frame[$];
        tb_tx_post post;
        random_frame(700 + int'($urandom_range(500)), -1, 0, frame);
        tb_top.sw.tx_send(i % 8, 1'b0, '0, 0, 1'b0, frame, -1, post);
      end
      for (int i = 0; i < 60; i++) void'(rx_send_plain(600 + int'($urandom_range(600)), -1, 0, 1, 0));
    join
    rx_check_all();
    tx_check_all();
    begin
      int crossed;
      crossed = 0;
      foreach (tb_top.sw.posts[i]) begin
        if (tb_top.sw.posts[i].done && (tb_top.sw.posts[i].cpl_time >> 32) % NS_PER_SEC < 100_000) crossed++;
      end
      $display("%s: %0d transmit frames after the second boundary", name, crossed);
      if (crossed == 0) fail("no transmit frame left after the second boundary");
    end
  endtask
