// Soft and hard resets against waiting records, buffer reads and AXI responses

  `TB_TEST(tx_soft_reset_cpl_full)
  `TB_TEST(rx_soft_reset_read)
  `TB_TEST(hard_reset_axi_ready)

  // Frames posted in each round of tx_soft_reset_cpl_full, and the completion ring sizes
  localparam int RST_CPL_FRAMES = 12;
  localparam int RST_CPL_SIZE_FIRST = 2;
  localparam int RST_CPL_SIZE_LAST = 7;

  // Status reads that a soft reset may take to end when nothing is outstanding
  localparam int RST_END_POLLS = 200;

  // Trials of rx_soft_reset_read, as dv/py/gen_rx_stim.py places them, and the frame of each
  // trial whose SFD the reset write follows
  localparam int RST_READ_TRIALS = 32;
  localparam int RST_READ_PER_TRIAL = 8;
  localparam int RST_READ_FINAL = 16;
  localparam int RST_READ_FRAME = 4;

  // Rounds of hard_reset_axi_ready and the length of each reset
  localparam int RST_HARD_ROUNDS = 4;
  localparam int RST_HARD_CYCLES = 4;

  // ---------------------------------------------------------------------
  // AXI response readies through the hard reset
  // ---------------------------------------------------------------------
  // Cycles that follow an edge sampling rst_n low, and those with a response ready high
  int rst_cycles_watched = 0;
  int rst_ready_high = 0;
  logic rst_low_sampled = 1'b0;

  always @(posedge clk) begin
    if (rst_low_sampled) begin
      rst_cycles_watched++;
      if (tb_top.m_axi_rready !== 1'b0 || tb_top.m_axi_bready !== 1'b0) begin
        rst_ready_high++;
        fail($sformatf("m_axi_rready %b m_axi_bready %b after an edge that sampled rst_n low",
                       tb_top.m_axi_rready, tb_top.m_axi_bready));
      end
    end
    rst_low_sampled <= !tb_top.rst_n;
  end

  // Poll STATUS for the end of a soft reset, failing after a bounded number of reads
  task automatic rst_wait_soft_reset(int status_bit, string what, output bit ended);
    logic [31:0] status;
    ended = 0;
    for (int i = 0; i < RST_END_POLLS; i++) begin
      tb_top.sw.csr_read(REG_STATUS, status);
      if (!status[status_bit]) begin
        ended = 1;
        $display("%s: %s ended, seen by the STATUS read of cycle %0d", name, what,
                 tb_top.csr.r_cycle);
        return;
      end
    end
    fail($sformatf("%s: STATUS bit %0d still set after %0d reads", what, status_bit,
                   RST_END_POLLS));
  endtask

  // ---------------------------------------------------------------------
  // TX soft reset while completion records wait for ring room
  // ---------------------------------------------------------------------
  task automatic test_tx_soft_reset_cpl_full();
    logic [31:0] ctrl;
    logic [31:0] value;
    set_memory_random(0);
    start();
    for (int size = RST_CPL_SIZE_FIRST; size <= RST_CPL_SIZE_LAST; size++) begin
      logic [63:0] sent_before[NUM_CLASSES];
      logic [63:0] sent_after[NUM_CLASSES];
      logic [63:0] frames_before;
      logic [63:0] frames_after;
      int records_of_class[NUM_CLASSES];
      int wire_before;
      tx_cpl_t records[$];
      bit seen_cookie[int];
      bit ok;
      bit ended;
      string what;
      what = $sformatf("ring of %0d records", size);

      // Shrink the completion ring while transmission is off
      tb_top.sw.csr_read(REG_CTRL, ctrl);
      tb_top.sw.csr_write(REG_CTRL, ctrl & ~(32'(1) << CTRL_TX_ENABLE));
      tb_top.sw.txc_ring_size = tb_top.sw.TXC_RING_SIZE;
      tb_top.sw.tx_clear_record_memory();
      tb_top.sw.csr_write(REG_TXC_SIZE, size);
      tb_top.sw.txc_ring_size = size;
      tb_top.sw.csr_write(REG_CTRL, ctrl | (32'(1) << CTRL_TX_ENABLE));

      // Read the counters that the round moves
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cnt_read(COUNT_TX_CLASS_BASE + 8 * c + TX_ST_OK, sent_before[c], ok);
        records_of_class[c] = 0;
      end
      cnt_read(COUNT_TX_FRAMES_OK, frames_before, ok);

      // Post frames and never move TXC_HEAD
      wire_before = tb_top.pcs_tx.frames.size();
      for (int i = 0; i < RST_CPL_FRAMES; i++) begin
        byte unsigned frame[$];
        tb_tx_post post;
        random_frame(60 + int'($urandom_range(340)), -1, 0, frame);
        tb_top.sw.tx_send(int'($urandom_range(NUM_CLASSES - 1)), 1'b0, '0, 0, 1'b0, frame, -1,
                          post);
      end
      for (int i = 0; i < 20000 && tb_top.pcs_tx.frames.size() < wire_before + RST_CPL_FRAMES; i++)
        @(posedge clk);
      repeat (200) @(posedge clk);
      if (tb_top.pcs_tx.frames.size() != wire_before + RST_CPL_FRAMES)
        fail($sformatf("%s: %0d of %0d frames on the wire", what,
                       tb_top.pcs_tx.frames.size() - wire_before, RST_CPL_FRAMES));
      tb_top.sw.csr_read(REG_TXC_TAIL, value);
      if (int'(value[15:0]) != size - 1)
        fail($sformatf("%s: TXC_TAIL %0d before the reset, expected %0d", what, value[15:0],
                       size - 1));
      $display("%s: %s: %0d frames sent, TXC_TAIL %0d, the rest wait in the block", name, what,
               RST_CPL_FRAMES, value[15:0]);

      // Reset the transmit direction
      tb_top.sw.csr_read(REG_CTRL, ctrl);
      tb_top.sw.csr_write(REG_CTRL, ctrl | (32'(1) << CTRL_TX_SOFT_RESET));
      rst_wait_soft_reset(STATUS_TX_IN_RESET, $sformatf("TX soft reset with a %s", what), ended);
      if (!ended) return;
      tb_top.sw.csr_read(REG_CTRL, value);
      if (value[CTRL_TX_SOFT_RESET])
        fail($sformatf("%s: CTRL.TX_SOFT_RESET reads 1 after STATUS cleared", what));
      tb_top.sw.csr_read(REG_TXC_TAIL, value);
      if (value[15:0] != 0)
        fail($sformatf("%s: TXC_TAIL %0d after the TX soft reset", what, value[15:0]));

      // Only the records that the ring took were written, each once with status OK
      repeat (COUNT_APPLY_CYCLES) @(posedge clk);
      tb_top.sw.tx_records_in_memory(records);
      if (records.size() != size - 1)
        fail($sformatf("%s: %0d records in memory, expected %0d", what, records.size(), size - 1));
      foreach (records[i]) begin
        if (!tb_top.sw.by_cookie.exists(int'(records[i].cookie)) ||
            seen_cookie.exists(int'(records[i].cookie)) || records[i].status != TX_ST_OK) begin
          fail($sformatf("%s: record %0d has cookie %0d status %0d", what, i, records[i].cookie,
                         records[i].status));
          continue;
        end
        seen_cookie[int'(records[i].cookie)] = 1;
        if (int'(records[i].ring) < NUM_CLASSES) records_of_class[records[i].ring]++;
      end

      // Cleared records are not counted, and every frame sent is
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cnt_read(COUNT_TX_CLASS_BASE + 8 * c + TX_ST_OK, sent_after[c], ok);
        if (sent_after[c] - sent_before[c] != 64'(records_of_class[c]))
          fail($sformatf("%s: TxClassSent of class %0d moved by %0d, %0d records written", what, c,
                         sent_after[c] - sent_before[c], records_of_class[c]));
      end
      cnt_read(COUNT_TX_FRAMES_OK, frames_after, ok);
      if (frames_after - frames_before != 64'(RST_CPL_FRAMES))
        fail($sformatf("%s: TxFramesOK moved by %0d, %0d frames sent", what,
                       frames_after - frames_before, RST_CPL_FRAMES));

      // Forget the round, the ring positions and the capture
      tb_top.sw.posts.delete();
      tb_top.sw.by_cookie.delete();
      tb_top.sw.tx_after_soft_reset();
    end

    // A full-size ring carries fresh traffic to its end
    tb_top.sw.csr_read(REG_CTRL, ctrl);
    tb_top.sw.csr_write(REG_CTRL, ctrl & ~(32'(1) << CTRL_TX_ENABLE));
    tb_top.sw.setup_txc();
    tb_top.sw.tx_clear_record_memory();
    tb_top.sw.csr_write(REG_CTRL, ctrl | (32'(1) << CTRL_TX_ENABLE));
    tb_top.pcs_tx.pcap_close();
    tb_top.pcs_tx.pcap_open({tb_top.out_dir, "/tx.pcap"});
    tb_top.pcs_tx.clear();
    tx_random_frames(24, 60, 1996, 1'b0);
    tx_check_all();
  endtask

  // ---------------------------------------------------------------------
  // RX soft reset swept over the cycles of a MACsec stream
  // ---------------------------------------------------------------------
  // Send frames of the stimulus without expecting them, since the reset may cut any of them
  task automatic rst_send_unexpected(int first, int count, output tb_wire_frame sent[$]);
    sent.delete();
    for (int i = first; i < first + count; i++) begin
      rx_stim_frame f;
      tb_wire_frame w;
      f = stim_frames[i];
      w = new();
      w.data = f.wire_bytes;
      f.sent = w;
      void'(tb_top.pcs_rx.send(w));
      f.verdict = secy_model.rx_decide(f.info, f.deliver);
      sent.push_back(w);
    end
  endtask

  task automatic test_rx_soft_reset_read();
    int expected_frames;
    int clears_before;
    int reads_before;
    set_memory_random(0);
    start();
    load_stim("rx_soft_reset_read");
    expected_frames = RST_READ_TRIALS * RST_READ_PER_TRIAL + RST_READ_FINAL;
    if (stim_frames.size() != expected_frames) begin
      fail($sformatf("stimulus has %0d frames, expected %0d", stim_frames.size(),
                     expected_frames));
      return;
    end
    rx_install_stim_keys();
    tb_top.sw.rx_secy_config(VALIDATE_CHECK, 1'b1, 0);
    clears_before = rx_clears_seen;
    reads_before = rx_clears_on_read;

    for (int trial = 0; trial < RST_READ_TRIALS; trial++) begin
      int first;
      int delivered;
      int next_match;
      tb_wire_frame sent[$];
      logic [31:0] ctrl;
      longint target;
      longint written;
      bit ended;
      first = trial * RST_READ_PER_TRIAL;

      // Write the reset a trial-dependent number of cycles after one frame's SFD
      tb_top.sw.csr_read(REG_CTRL, ctrl);
      rst_send_unexpected(first, RST_READ_PER_TRIAL, sent);
      @(negedge clk);
      while (sent[RST_READ_FRAME].driven_cycle == 0) @(negedge clk);
      target = sent[RST_READ_FRAME].sfd_cycle + longint'(trial);
      while (tb_top.cycle < target) @(negedge clk);
      tb_top.sw.csr_write(REG_CTRL, ctrl | (32'(1) << CTRL_RX_SOFT_RESET));
      written = tb_top.csr.write_cycle;
      rst_wait_soft_reset(STATUS_RX_IN_RESET, $sformatf("trial %0d: RX soft reset", trial), ended);
      if (!ended) return;

      // Post buffers again, then every record must hold a frame of the trial, in order
      for (int r = 0; r < RX_RINGS; r++) begin
        tb_top.sw.csr_write(REG_RXR_BASE + 16'(RXR_STRIDE * r) + RXR_CTRL, 0);
        tb_top.sw.setup_rx_ring(r);
      end
      while (tb_top.pcs_rx.busy()) @(posedge clk);
      repeat (RX_COMMIT_CYCLES) @(posedge clk);
      delivered = 0;
      next_match = 0;
      forever begin
        tb_rx_result got;
        bit found;
        int matched;
        tb_top.sw.rx_expect(0, got, found, 4);
        if (!found) break;
        delivered++;
        matched = -1;
        for (int k = next_match; k < RST_READ_PER_TRIAL; k++) begin
          if (stim_frames[first+k].plain == got.frame) begin
            matched = k;
            break;
          end
        end
        if (matched < 0) begin
          fail($sformatf("trial %0d: a record of %0d bytes holds no later frame of the trial",
                         trial, got.frame.size()));
        end else begin
          next_match = matched + 1;
        end
      end
      $display("%s: trial %0d: reset written in cycle %0d, %0d cycles after an SFD, %0d frames delivered after its end",
               name, trial, written, written - sent[RST_READ_FRAME].sfd_cycle, delivered);
    end

    // The sweep must have put a clear on a buffer read
    $display("%s: %0d clears, %0d of them in the cycle of a frame buffer read or the next", name,
             rx_clears_seen - clears_before, rx_clears_on_read - reads_before);
    if (rx_clears_seen - clears_before != RST_READ_TRIALS)
      fail($sformatf("%0d receive clears seen, %0d resets written", rx_clears_seen - clears_before,
                     RST_READ_TRIALS));
    if (rx_clears_on_read == reads_before) fail("no clear dropped a frame buffer read");

    // Frames after the sweep are all delivered
    rx_send_stim(RST_READ_TRIALS * RST_READ_PER_TRIAL, RST_READ_FINAL);
    rxv_collect("after the sweep");
  endtask

  // ---------------------------------------------------------------------
  // Short hard resets in mid traffic
  // ---------------------------------------------------------------------
  task automatic rst_restart();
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
  endtask

  task automatic test_hard_reset_axi_ready();
    int watched_before;
    set_memory_random(1);
    start();
    tb_top.sw.rx_secy_config(VALIDATE_DISABLED, 1'b1, 0);
    for (int round = 0; round < RST_HARD_ROUNDS; round++) begin
      int traffic_cycles;
      int responses;
      traffic_cycles = 1500 + int'($urandom_range(2000));

      // Traffic both ways, then a short reset with responses on their way
      responses = 0;
      fork
        begin
          fork
            tx_random_frames(40, 60, 1500, 1'b0);
            for (int i = 0; i < 40; i++)
            void'(rx_send_plain(60 + int'($urandom_range(1400)), -1, 0, 1, 0));
          join
        end
        begin
          repeat (traffic_cycles) begin
            @(posedge clk);
            if (tb_top.m_axi_rvalid === 1'b1 || tb_top.m_axi_bvalid === 1'b1) responses++;
          end
        end
      join_any
      disable fork;
      if (responses == 0) fail($sformatf("round %0d: no AXI response before the reset", round));
      tb_top.pcs_tx.enable_checks = 0;
      tb_top.csr.abort();
      watched_before = rst_cycles_watched;
      tb_top.hard_reset(RST_HARD_CYCLES);
      repeat (2) @(posedge clk);
      $display("%s: round %0d: %0d-cycle hard reset after %0d cycles and %0d response cycles, readies watched in %0d cycles",
               name, round, RST_HARD_CYCLES, traffic_cycles, responses,
               rst_cycles_watched - watched_before);
      if (rst_cycles_watched - watched_before != RST_HARD_CYCLES)
        fail($sformatf("round %0d: readies watched in %0d cycles of a %0d-cycle reset", round,
                       rst_cycles_watched - watched_before, RST_HARD_CYCLES));
      rst_restart();
    end

    // Clean traffic after the last reset
    tx_random_frames(8, 60, 400, 1'b0);
    for (int i = 0; i < 8; i++) void'(rx_send_plain(60 + 10 * i, -1, 0, 1, 0));
    rx_check_all();
    tx_check_all();
    if (rst_ready_high != 0) fail($sformatf("%0d reset cycles with a response ready high",
                                            rst_ready_high));
  endtask
