// Receive soft reset, ring resize, implicit SCI, long frame and minimum gap tests

  `TB_TEST(rx_soft_reset_macsec)
  `TB_TEST(rx_ring_resize)
  `TB_TEST(rx_sc0_es0)
  `TB_TEST(rx_max_frame_long)
  `TB_TEST(rx_min_gap)

  // Rounds of rx_soft_reset_macsec, as dv/py/gen_rx_stim.py places them
  localparam int RXV_RESET_ROUNDS = 6;
  localparam int RXV_RESET_BEFORE = 2;
  localparam int RXV_RESET_AFTER = 5;
  localparam int RXV_RESET_OFFSETS[RXV_RESET_ROUNDS] = '{0, 3, 6, 10, 20, 60};

  // Longest receive frame on the wire, FCS included, and the largest MAX_FRAME that the
  // register header's field mask allows
  localparam int RXV_CUT_BYTES = 2040;
  localparam int RXV_MAX_FRAME_LARGEST = 65535;

  // Groups of rx_min_gap, one SC each, as dv/py/gen_rx_stim.py places them
  localparam int RXV_MIN_GAP_GROUPS = 8;
  localparam int RXV_MIN_GAP_FRAMES = 600;
  localparam string RXV_MIN_GAP_NAMES[RXV_MIN_GAP_GROUPS] = '{
      "GCM-AES-128 with SCI",
      "GCM-AES-256 with SCI",
      "GCM-AES-128 without SCI",
      "GCM-AES-XPN-128 without SCI",
      "GCM-AES-XPN-256 with SCI",
      "GCM-AES-256 without SCI, offset 30",
      "GCM-AES-XPN-128 with SCI, offset 50",
      "GCM-AES-128 integrity only, without SCI"
  };

  // Host memory that rx_ring_resize gives the block after its rings move
  localparam logic [39:0] RXV_CPL_MOVED = 40'h01_0038_0000;
  localparam logic [39:0] RXV_BUFRING_MOVED = 40'h01_0028_0000;
  localparam logic [39:0] RXV_BUFFER_MOVED = 40'h02_4000_0000;
  localparam int RXV_BUFFER_BYTES = 4096;

  // ---------------------------------------------------------------------
  // Host memory regions that the block may write
  // ---------------------------------------------------------------------
  typedef struct {
    logic [39:0] low;
    logic [39:0] high;
    string what;
  } rxv_region_t;

  rxv_region_t rxv_regions[$];
  bit rxv_watch_writes = 0;
  int rxv_outside_writes = 0;

  // Cycle of the last /T/ on the receive pins
  longint rxv_last_term_cycle = -1;

  // Every AXI write burst lies within one region that the test gave the block
  always @(posedge clk) begin
    if (tb_top.rst_n && rxv_watch_writes && tb_top.m_axi_awvalid === 1'b1
        && tb_top.m_axi_awready === 1'b1) begin
      logic [39:0] first;
      logic [39:0] last;
      bit contained;
      first  = tb_top.m_axi_awaddr;
      last   = first + 40'(16 * (int'(tb_top.m_axi_awlen) + 1)) - 40'd1;
      contained = 0;
      foreach (rxv_regions[i]) begin
        if (first >= rxv_regions[i].low && last <= rxv_regions[i].high) contained = 1;
      end
      if (!contained) begin
        rxv_outside_writes++;
        fail($sformatf("write burst id %0h at %010h to %010h in cycle %0d lies outside every region given to the block",
                       tb_top.m_axi_awid, first, last, tb_top.cycle));
      end
    end
  end

  // Watch the receive pins for the terminate character
  always @(posedge clk) begin
    if (tb_top.rst_n && tb_top.xgmii_rx_valid === 1'b1) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (tb_top.xgmii_rxc[lane] === 1'b1 && tb_top.xgmii_rxd[8*lane+:8] === 8'hFD) begin
          rxv_last_term_cycle = tb_top.cycle;
        end
      end
    end
  end

  function automatic void rxv_region_add(logic [39:0] low, longint unsigned bytes, string what);
    rxv_region_t r;
    r.low  = low;
    r.high = low + 40'(bytes) - 40'd1;
    r.what = what;
    rxv_regions.push_back(r);
  endfunction

  function automatic void rxv_region_remove(string what);
    for (int i = rxv_regions.size() - 1; i >= 0; i--) begin
      if (rxv_regions[i].what == what) rxv_regions.delete(i);
    end
  endfunction

  // Regions of start(): every receive ring's buffers and completion ring, and the transmit records
  function automatic void rxv_regions_of_start();
    rxv_regions.delete();
    for (int r = 0; r < RX_RINGS; r++) begin
      rxv_region_add(tb_top.sw.rx_buffer_addr(r, 0),
                     longint'(tb_top.sw.RX_BUF_RING_SIZE) * tb_top.sw.RX_BUFFER_BYTES,
                     $sformatf("buffers %0d", r));
      rxv_region_add(tb_top.sw.RX_CPLRING_BASE + tb_top.sw.RX_CPLRING_STRIDE * 40'(r),
                     longint'(tb_top.sw.RX_CPL_RING_SIZE) * RX_CPL_BYTES,
                     $sformatf("completion ring %0d", r));
    end
    rxv_region_add(tb_top.sw.TXC_RING_BASE, longint'(tb_top.sw.TXC_RING_SIZE) * 32,
                   "transmit records");
  endfunction

  // ---------------------------------------------------------------------
  // Shared helpers
  // ---------------------------------------------------------------------
  // Counters of the receive SecY, MAC, SCs and SAs
  task automatic rxv_compare_rx_counters(string where);
    int indexes[$];
    int listed[$];
    cnt_listed_indexes(listed);
    foreach (listed[i]) if (listed[i] < COUNT_OUT_PKTS_UNTAGGED) indexes.push_back(listed[i]);
    cnt_compare(indexes, where);
  endtask

  // Collect the expected frames of every ring, checking the record's SC, AN and PN as well
  task automatic rxv_collect(string where, int polls = 3000);
    int unexpected;
    unexpected = 0;
    while (tb_top.pcs_rx.busy()) @(posedge clk);
    for (int r = 0; r < RX_RINGS; r++) begin
      while (rx_expected[r].size() != 0) begin
        rx_stim_frame f;
        tb_rx_result got;
        bit found;
        f = rx_expected[r].pop_front();
        tb_top.sw.rx_expect(r, got, found, polls);
        if (!found) begin
          fail($sformatf("%s: ring %0d has no record for the frame of SC %0d AN %0d PN %0h (%0d bytes, model %s)",
                         where, r, f.info.sc, f.info.an, f.info.sender_pn, f.wire_bytes.size(),
                         f.verdict.name()));
          rx_expected[r].delete();
          break;
        end
        // A frame that matches a later expected one means the frames between are missing, and
        // one that matches none was not expected at all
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
            rxv_report_missing(f, r, where);
            for (int k = 0; k < later; k++) rxv_report_missing(rx_expected[r].pop_front(), r, where);
            f = rx_expected[r].pop_front();
          end else if (unexpected < 64) begin
            unexpected++;
            rx_report_unexpected(got);
            rx_expected[r].push_front(f);
            continue;
          end
        end
        rx_compare(f, got);
        rxv_check_record(f, got, where);
      end
    end
    rx_check_quiet();
  endtask

  function automatic void rxv_report_missing(rx_stim_frame f, int r, string where);
    fail($sformatf("%s: ring %0d: the frame of SC %0d AN %0d PN %0h (%0d bytes, model %s) is missing",
                   where, r, f.info.sc, f.info.an, f.info.sender_pn, f.wire_bytes.size(),
                   f.verdict.name()));
  endfunction

  function automatic void rxv_check_record(rx_stim_frame f, tb_rx_result got, string where);
    // UNTAGGED and NO_SA records carry no SC, AN or PN
    if (!f.info.has_sectag || f.verdict == RX_V_NO_SA) begin
      if (got.record.sc != 0 || got.record.an != 0 || got.record.pn != 0
          || got.record.flags[RXC_FLAG_MACSEC] != f.info.has_sectag) begin
        fail($sformatf("%s: %s record of %0d bytes has SC %0d AN %0d PN %0h FLAGS %02h", where,
                       f.verdict.name(), got.record.length, got.record.sc, got.record.an,
                       got.record.pn, got.record.flags));
      end
      return;
    end
    if (int'(got.record.sc) != f.info.sc || int'(got.record.an) != f.info.an
        || got.record.pn != f.info.pn_low) begin
      fail($sformatf("%s: record of the frame of SC %0d AN %0d PN %0h names SC %0d AN %0d PN %0h",
                     where, f.info.sc, f.info.an, f.info.pn_low, got.record.sc, got.record.an,
                     got.record.pn));
    end
    if (!got.record.flags[RXC_FLAG_MACSEC] || got.record.flags[RXC_FLAG_DECRYPTED] != f.info.e_bit) begin
      fail($sformatf("%s: record of the frame of SC %0d PN %0h has FLAGS %02h, E is %0d",
                     where, f.info.sc, f.info.pn_low, got.record.flags, f.info.e_bit));
    end
  endfunction

  // Cycles from a register write call on an idle bus to its data handshake
  task automatic rxv_write_delay(output longint delay);
    longint called;
    delay = 0;
    repeat (2) begin
      @(negedge clk);
      called = tb_top.cycle;
      tb_top.sw.csr_write(REG_IRQ_RX_MASK, 0);
      if (tb_top.csr.write_cycle - called > delay) delay = tb_top.csr.write_cycle - called;
    end
  endtask

  // Every register of a receive ring
  task automatic rxv_ring_regs(int r, output logic [31:0] regs[12]);
    logic [CSR_ADDR_W-1:0] addrs[$];
    logic [31:0] words[$];
    logic [1:0] resps[$];
    for (int i = 0; i < 12; i++) addrs.push_back(REG_RXR_BASE + 16'(RXR_STRIDE * r + 4 * i));
    tb_top.csr.read_batch(addrs, words, resps);
    foreach (regs[i]) begin
      regs[i] = words[i];
      if (resps[i] !== AXI_RESP_OKAY) begin
        fail($sformatf("ring %0d register +%02h read returned %0d", r, 4 * i, resps[i]));
      end
    end
  endtask

  // A refused ring write answers SLVERR and leaves every register of the ring as it was
  task automatic rxv_refused(int r, logic [15:0] offset, logic [31:0] value, string why);
    logic [31:0] old_regs[12];
    logic [31:0] new_regs[12];
    string names[12] = '{"BUF_ADDR_L", "BUF_ADDR_H", "BUF_SIZE", "BUF_HEAD", "BUF_TAIL",
                         "CPL_ADDR_L", "CPL_ADDR_H", "CPL_SIZE", "CPL_HEAD", "CPL_TAIL", "CTRL",
                         "DROPS"};
    logic [1:0] resp;
    rxv_ring_regs(r, old_regs);
    tb_top.csr.write(REG_RXR_BASE + 16'(RXR_STRIDE * r) + offset, value, resp);
    rxv_ring_regs(r, new_regs);
    if (resp !== AXI_RESP_SLVERR) begin
      fail($sformatf("ring %0d: %s write of %0h (%s) answered %0d, not SLVERR", r,
                     names[offset/4], value, why, resp));
    end
    // Put a taken write back, so that the rest of the test still runs on the rings it set up
    if (new_regs[offset/4] !== old_regs[offset/4]) begin
      tb_top.csr.write(REG_RXR_BASE + 16'(RXR_STRIDE * r) + offset, old_regs[offset/4], resp);
    end
    foreach (old_regs[i]) begin
      if (old_regs[i] !== new_regs[i]) begin
        fail($sformatf("ring %0d: refused %s write of %0h (%s) changed %s from %0h to %0h", r,
                       names[offset/4], value, why, names[i], old_regs[i], new_regs[i]));
      end
    end
    $display("%s: ring %0d %s write of %0h refused (%s)", name, r, names[offset/4], value, why);
  endtask

  // An accepted ring write answers OKAY and reads back
  task automatic rxv_accepted(int r, logic [15:0] offset, logic [31:0] value, logic [31:0] mask);
    logic [31:0] back;
    tb_top.sw.csr_write(REG_RXR_BASE + 16'(RXR_STRIDE * r) + offset, value);
    tb_top.sw.csr_read(REG_RXR_BASE + 16'(RXR_STRIDE * r) + offset, back);
    if ((back & mask) !== (value & mask)) begin
      fail($sformatf("ring %0d: register +%02h reads %0h after a write of %0h", r, offset, back,
                     value));
    end
  endtask

  // Plain frame on a chosen start lane, counted in the model with MAX_FRAME as set
  task automatic rxv_send_plain(int length, int start_lane);
    rx_stim_frame f;
    tb_wire_frame w;
    cnt_mac_e mac;
    f = new();
    f.info = new();
    f.info.has_sectag = 0;
    random_frame(length, -1, 0, f.wire_bytes);
    f.plain = f.wire_bytes;
    f.ring = ring_of(f.plain);
    mac = cnt_mac_outcome(length + FCS_BYTES, 1'b0, 1'b0, cnt_max_frame);
    f.info.mac_error = mac != COUNT_MAC_OK;
    w = new();
    w.data = f.wire_bytes;
    w.force_start_lane = start_lane;
    f.sent = w;
    void'(tb_top.pcs_rx.send(w));
    f.verdict = secy_model.rx_decide(f.info, f.deliver);
    if (f.deliver) rx_expected[f.ring].push_back(f);
    cnt_model.rx_frame(f.info, f.verdict, f.deliver, mac, length + FCS_BYTES, f.plain.size());
  endtask

  // ---------------------------------------------------------------------
  // RX soft reset after encrypted frames
  // ---------------------------------------------------------------------
  task automatic test_rx_soft_reset_macsec();
    validate_e mode;
    string mode_name;
    longint delay;
    int per_round;
    int forced_offset;
    mode = VALIDATE_STRICT;
    // +reset_offset=N places every reset N cycles after its frame instead
    forced_offset = -1;
    void'($value$plusargs("reset_offset=%d", forced_offset));
    if ($value$plusargs("validate=%s", mode_name) && mode_name == "check") mode = VALIDATE_CHECK;
    set_memory_random(1);
    start();
    cnt_after_hard_reset();
    load_stim("rx_soft_reset_macsec");
    per_round = RXV_RESET_BEFORE + 1 + RXV_RESET_AFTER;
    if (stim_frames.size() != RXV_RESET_ROUNDS * per_round) begin
      fail($sformatf("stimulus has %0d frames, expected %0d", stim_frames.size(),
                     RXV_RESET_ROUNDS * per_round));
      return;
    end
    rx_install_stim_keys();
    tb_top.sw.rx_secy_config(mode, 1'b1, 0);
    rxv_write_delay(delay);
    $display("%s: validateFrames %s, register writes take %0d cycles to their data handshake",
             name, mode.name(), delay);

    for (int round = 0; round < RXV_RESET_ROUNDS; round++) begin
      int first;
      first = round * per_round;

      // Frames before the reset, all delivered and counted
      rx_send_stim(first, RXV_RESET_BEFORE);
      cnt_count_stim(first, RXV_RESET_BEFORE);
      rxv_collect($sformatf("round %0d before the reset", round));
      repeat (COUNT_APPLY_CYCLES) @(posedge clk);
      rxv_compare_rx_counters($sformatf("round %0d before the reset", round));

      rxv_reset_after_frame(round, first + RXV_RESET_BEFORE,
                            forced_offset >= 0 ? forced_offset : RXV_RESET_OFFSETS[round], delay);

      // Encrypted frames after the reset and the ring set-up
      rx_send_stim(first + RXV_RESET_BEFORE + 2, RXV_RESET_AFTER - 1);
      cnt_count_stim(first + RXV_RESET_BEFORE + 2, RXV_RESET_AFTER - 1);
      rxv_collect($sformatf("round %0d after the reset", round));
      repeat (COUNT_APPLY_CYCLES) @(posedge clk);
      rxv_compare_rx_counters($sformatf("round %0d after the reset", round));
      for (int i = 0; i < 3; i++) cnt_check_rx_pn(i, i, $sformatf("round %0d", round));
    end
  endtask

  // Send one stimulus frame, write RX_SOFT_RESET a number of cycles after its /T/, send the next
  // stimulus frame as soon as the reset has ended, then set the rings up again. The first frame
  // may or may not be counted, so its outcome is read from the counters and the SA's next PN, and
  // must be one that the specification allows.
  task automatic rxv_reset_after_frame(int round, int index, int offset, longint delay);
    rx_stim_frame f;
    tb_wire_frame w;
    longint end_cycle;
    longint achieved;
    longint seen;
    logic [31:0] ctrl;
    logic [31:0] value;
    logic [63:0] frames_ok;
    logic [63:0] next_pn;
    bit ok;
    bit mac_counted;
    bit committed;
    int sa;
    rx_stim_frame early;
    tb_wire_frame early_wire;

    f = stim_frames[index];
    sa = 4 * f.info.sc + f.info.an;
    if (index + 1 >= stim_frames.size() || stim_frames[index+1].info.sc == f.info.sc) begin
      fail($sformatf("round %0d: frame %0d needs a frame of another SC after it", round, index));
      return;
    end
    tb_top.sw.csr_read(REG_CTRL, ctrl);
    w = new();
    w.data = f.wire_bytes;
    f.sent = w;
    void'(tb_top.pcs_rx.send(w));

    // Place the data handshake of the write offset cycles after the word that holds /T/
    @(negedge clk);
    while (w.driven_cycle == 0) @(negedge clk);
    end_cycle = w.sfd_cycle + longint'((w.sfd_lane + 1 + f.wire_bytes.size() + FCS_BYTES) / 8);
    if (tb_top.cycle > end_cycle + offset - delay) begin
      fail($sformatf("round %0d: SFD seen in cycle %0d, too late to write in cycle %0d", round,
                     tb_top.cycle, end_cycle + offset));
    end
    while (tb_top.cycle < end_cycle + offset - delay) @(negedge clk);
    tb_top.sw.csr_write(REG_CTRL, ctrl | (1 << CTRL_RX_SOFT_RESET));
    achieved = tb_top.csr.write_cycle - rxv_last_term_cycle;
    $display("%s: round %0d: SC %0d PN %0h, %0d bytes, /T/ in cycle %0d, RX_SOFT_RESET written in cycle %0d (%0d cycles after)",
             name, round, f.info.sc, f.info.sender_pn, f.wire_bytes.size(), rxv_last_term_cycle,
             tb_top.csr.write_cycle, achieved);
    if (rxv_last_term_cycle != end_cycle) begin
      fail($sformatf("round %0d: /T/ seen in cycle %0d, expected in cycle %0d", round,
                     rxv_last_term_cycle, end_cycle));
    end
    if (achieved != longint'(offset)) begin
      fail($sformatf("round %0d: the write came %0d cycles after /T/, not %0d", round, achieved,
                     offset));
    end
    wait_soft_reset(STATUS_RX_IN_RESET, seen);

    // The next frame starts at once. No ring has a posted buffer, so it is counted and dropped.
    early = stim_frames[index+1];
    early_wire = new();
    early_wire.data = early.wire_bytes;
    early.sent = early_wire;
    void'(tb_top.pcs_rx.send(early_wire));
    tb_top.sw.csr_read(REG_CTRL, value);
    if (value[CTRL_RX_SOFT_RESET]) fail("CTRL.RX_SOFT_RESET still reads 1 after STATUS cleared");
    for (int r = 0; r < RX_RINGS; r++) begin
      logic [31:0] regs[12];
      rxv_ring_regs(r, regs);
      if (regs[3][15:0] != 0 || regs[4][15:0] != 0 || regs[8][15:0] != 0 || regs[9][15:0] != 0
          || (regs[11] != 0 && r != early.ring)) begin
        fail($sformatf("round %0d: ring %0d after the RX soft reset: BUF_HEAD %0d BUF_TAIL %0d CPL_HEAD %0d CPL_TAIL %0d DROPS %0d",
                       round, r, regs[3][15:0], regs[4][15:0], regs[8][15:0], regs[9][15:0],
                       regs[11]));
      end
    end

    // Outcome of the frame: not passed on, counted by the MAC only, or committed. The frame sent
    // after the reset belongs to another SA and is counted by the MAC in every case.
    repeat (RX_COMMIT_CYCLES + COUNT_APPLY_CYCLES) @(posedge clk);
    $display("%s: round %0d: STATUS showed the reset ended in cycle %0d, the next frame's SFD came in cycle %0d",
             name, round, seen, early_wire.sfd_cycle);
    cnt_read(COUNT_RX_FRAMES_OK, frames_ok, ok);
    frames_ok -= 64'd1;
    cnt_read_rx_pn(f.info.sc, f.info.an, next_pn);
    mac_counted = frames_ok == cnt_model.get(COUNT_RX_FRAMES_OK) + 64'd1;
    committed = next_pn == f.info.sender_pn + 64'd1;
    if (!mac_counted && frames_ok != cnt_model.get(COUNT_RX_FRAMES_OK)) begin
      fail($sformatf("round %0d: RxFramesOK %0d, model %0d before the frame", round, frames_ok,
                     cnt_model.get(COUNT_RX_FRAMES_OK)));
    end
    if (!committed && next_pn != secy_model.rx_pn_readback(sa)) begin
      fail($sformatf("round %0d: SC %0d AN %0d next PN %0h, neither %0h nor %0h", round,
                     f.info.sc, f.info.an, next_pn, secy_model.rx_pn_readback(sa),
                     f.info.sender_pn + 64'd1));
    end
    if (committed && !mac_counted) begin
      fail($sformatf("round %0d: the frame moved the next PN but RxFramesOK did not count it", round));
    end
    $display("%s: round %0d: the frame was %s", name, round,
             committed ? "committed" : mac_counted ? "passed on by the MAC and cleared" : "dropped");
    if (committed) begin
      bit deliver;
      f.verdict = secy_model.rx_decide(f.info, deliver);
      cnt_model.rx_frame(f.info, f.verdict, deliver, COUNT_MAC_OK, f.wire_bytes.size() + FCS_BYTES,
                         f.plain.size());
    end else if (mac_counted) begin
      cnt_model.add(COUNT_RX_FRAMES_OK, 1);
      cnt_model.add(COUNT_RX_OCTETS_OK, longint'(f.wire_bytes.size() + FCS_BYTES));
    end

    // The early frame is decided and counted, and dropped on its ring for lack of a buffer
    begin
      bit deliver;
      early.verdict = secy_model.rx_decide(early.info, deliver);
      cnt_model.rx_frame(early.info, early.verdict, deliver, COUNT_MAC_OK,
                         early.wire_bytes.size() + FCS_BYTES, early.plain.size());
    end
    rxv_compare_rx_counters($sformatf("round %0d after the RX soft reset", round));
    cnt_check_rx_pn(early.info.sc, early.info.an, $sformatf("round %0d frame after the reset", round));
    tb_top.sw.csr_read(REG_RXR_BASE + 16'(RXR_STRIDE * early.ring) + RXR_DROPS, value);
    if (value != 32'd1) begin
      fail($sformatf("round %0d: ring %0d DROPS %0d after the frame sent before its buffers were posted",
                     round, early.ring, value));
    end

    // Post buffers again on every ring
    for (int r = 0; r < RX_RINGS; r++) begin
      rx_expected[r].delete();
      tb_top.sw.csr_write(REG_RXR_BASE + 16'(RXR_STRIDE * r) + RXR_CTRL, 0);
      tb_top.sw.setup_rx_ring(r);
    end
  endtask

  // ---------------------------------------------------------------------
  // Receive ring resize
  // ---------------------------------------------------------------------
  // Ring 0 as rx_ring_resize drives it
  logic [39:0] rxv_cpl_base;
  int rxv_cpl_size;
  int rxv_cpl_head;
  logic [39:0] rxv_buf_base;
  int rxv_buf_size;
  int rxv_buf_tail;
  int rxv_last_buf;
  logic [39:0] rxv_buffers[int];

  // Next record of ring 0, checked against the frame expected next
  task automatic rxv_take(string where);
    rx_stim_frame f;
    tb_rx_result got;
    logic [31:0] tail;
    logic [39:0] record_addr;
    ptp_time_t t;
    bit found;
    found = 0;
    for (int i = 0; i < 3000; i++) begin
      tb_top.sw.csr_read(REG_RXR_BASE + RXR_CPL_TAIL, tail);
      if (int'(tail[15:0]) != rxv_cpl_head) begin
        found = 1;
        break;
      end
      repeat (10) @(posedge clk);
    end
    if (rx_expected[0].size() == 0) begin
      fail($sformatf("%s: take called with no frame expected", where));
      return;
    end
    f = rx_expected[0].pop_front();
    if (!found) begin
      fail($sformatf("%s: no record for the frame of %0d bytes", where, f.plain.size()));
      return;
    end
    if (int'(tail[15:0]) >= rxv_cpl_size) begin
      fail($sformatf("%s: CPL_TAIL %0d is outside the ring of %0d records", where, tail[15:0],
                     rxv_cpl_size));
    end
    record_addr = rxv_cpl_base + 40'(RX_CPL_BYTES * rxv_cpl_head);
    got = new();
    got.ring = 0;
    got.record = rx_cpl_t'(tb_top.mem.read_word(record_addr, RX_CPL_BYTES));
    if ($isunknown(got.record) || !rxv_buffers.exists(int'(got.record.buf_index))) begin
      fail($sformatf("%s: record %0d at %010h names buffer %0d", where, rxv_cpl_head, record_addr,
                     got.record.buf_index));
      return;
    end
    tb_top.mem.read_bytes(rxv_buffers[int'(got.record.buf_index)] + 40'(got.record.buf_offset),
                          int'(got.record.length), got.frame);
    t.sec = got.record.ts_sec[SEC_W-1:0];
    t.ns = got.record.ts_ns[NS_W-1:0];
    t.frac = got.record.ts_frac;
    got.timestamp = mtime_of_ptp(t);
    rx_compare(f, got);
    rxv_check_record(f, got, where);
    // Clear the record, so that a record the block did not write cannot pass for a new one
    tb_top.mem.write_word(record_addr, RX_CPL_BYTES, '0);
    rxv_cpl_head = (rxv_cpl_head + 1) % rxv_cpl_size;
    tb_top.sw.csr_write(REG_RXR_BASE + RXR_CPL_HEAD, rxv_cpl_head);

    // Give back the buffers that the DMA has left
    if (int'(got.record.buf_index) != rxv_last_buf) begin
      int moved;
      moved = (int'(got.record.buf_index) - rxv_last_buf + rxv_buf_size) % rxv_buf_size;
      rxv_last_buf = int'(got.record.buf_index);
      rxv_buf_tail = (rxv_buf_tail + moved) % rxv_buf_size;
      tb_top.sw.csr_write(REG_RXR_BASE + RXR_BUF_TAIL, rxv_buf_tail);
    end
  endtask

  // Untagged frames to ring 0 in batches that the completion ring can hold, each taken in turn
  task automatic rxv_resize_traffic(int frames, int batch, string where);
    int sent;
    sent = 0;
    while (sent < frames) begin
      int count;
      count = (frames - sent < batch) ? frames - sent : batch;
      for (int i = 0; i < count; i++) begin
        int length;
        length = (i % 3 == 0) ? 60 : 60 + int'($urandom_range(1400));
        void'(rx_send_plain(length, -1, 0, 1, 0, (sent + i) % 2 == 0 ? 0 : 4));
      end
      while (tb_top.pcs_rx.busy()) @(posedge clk);
      for (int i = 0; i < count; i++) rxv_take(where);
      sent += count;
    end
    $display("%s: %s: %0d frames delivered, records within the ring of %0d at %010h", name, where,
             frames, rxv_cpl_size, rxv_cpl_base);
  endtask

  task automatic rxv_wait_cpl_tail(int want);
    logic [31:0] tail;
    for (int i = 0; i < 3000; i++) begin
      tb_top.sw.csr_read(REG_RXR_BASE + RXR_CPL_TAIL, tail);
      if (int'(tail[15:0]) == want) return;
      repeat (10) @(posedge clk);
    end
    fail($sformatf("CPL_TAIL of ring 0 stayed at %0d, waiting for %0d", tail[15:0], want));
  endtask

  task automatic test_rx_ring_resize();
    localparam int WAITING = 5;
    localparam int SHRUNK = 8;
    localparam int MOVED_BUFFERS = 4;
    localparam int MOVED_RECORDS = 3;
    logic [39:0] cpl0;
    logic [39:0] bufring0;
    longint seen;
    logic [31:0] ctrl;
    set_memory_random(0);
    start();
    rxv_regions_of_start();
    rxv_watch_writes = 1;
    tb_top.sw.rx_secy_config(VALIDATE_CHECK, 1'b1, 0);
    cpl0 = tb_top.sw.RX_CPLRING_BASE;
    bufring0 = tb_top.sw.RX_BUFRING_BASE;
    rxv_cpl_base = cpl0;
    rxv_cpl_size = tb_top.sw.RX_CPL_RING_SIZE;
    rxv_cpl_head = 0;
    rxv_buf_base = bufring0;
    rxv_buf_size = tb_top.sw.RX_BUF_RING_SIZE;
    rxv_buf_tail = tb_top.sw.RX_BUF_RING_SIZE - 1;
    rxv_last_buf = 0;
    for (int i = 0; i < rxv_buf_size; i++) rxv_buffers[i] = tb_top.sw.rx_buffer_addr(0, i);

    // Ring enabled: no base or size write is taken
    $display("%s: ring 0 enabled", name);
    rxv_refused(0, RXR_BUF_ADDR_L, 32'h0050_0000, "ring enabled");
    rxv_refused(0, RXR_BUF_ADDR_H, 32'h2, "ring enabled");
    rxv_refused(0, RXR_BUF_SIZE, 16, "ring enabled");
    rxv_refused(0, RXR_CPL_ADDR_L, 32'h0050_0000, "ring enabled");
    rxv_refused(0, RXR_CPL_ADDR_H, 32'h2, "ring enabled");
    rxv_refused(0, RXR_CPL_SIZE, 16, "ring enabled");
    rxv_refused(0, RXR_BUF_TAIL, rxv_buf_size, "BUF_TAIL at BUF_SIZE");
    rxv_refused(0, RXR_CPL_HEAD, rxv_cpl_size, "CPL_HEAD at CPL_SIZE");

    // Records waiting and buffers posted while the ring is disabled
    for (int i = 0; i < WAITING; i++) void'(rx_send_plain(60 + 100 * i, -1, 0, 1, 0));
    rxv_wait_cpl_tail(WAITING);
    rxv_accepted(0, RXR_CTRL, 0, 32'h1);
    repeat (100) @(posedge clk);
    $display("%s: ring 0 disabled with %0d records waiting and buffers posted", name, WAITING);
    rxv_refused(0, RXR_BUF_ADDR_L, 32'h0050_0000, "buffers posted");
    rxv_refused(0, RXR_BUF_ADDR_H, 32'h2, "buffers posted");
    rxv_refused(0, RXR_BUF_SIZE, 16, "buffers posted");
    rxv_refused(0, RXR_BUF_SIZE, 1, "buffers posted, size below 2");
    rxv_refused(0, RXR_CPL_ADDR_L, 32'h0050_0000, "records waiting");
    rxv_refused(0, RXR_CPL_ADDR_H, 32'h2, "records waiting");
    rxv_refused(0, RXR_CPL_SIZE, 16, "records waiting");
    rxv_refused(0, RXR_CPL_SIZE, 0, "records waiting, size below 2");

    // Completion ring empty at CPL_TAIL 5: sizes at or below the tail are refused
    for (int i = 0; i < WAITING; i++) rxv_take("records taken while disabled");
    repeat (100) @(posedge clk);
    $display("%s: ring 0 disabled with an empty completion ring at CPL_TAIL %0d", name, WAITING);
    rxv_refused(0, RXR_CPL_SIZE, WAITING, "size at CPL_TAIL");
    rxv_refused(0, RXR_CPL_SIZE, WAITING - 1, "size below CPL_TAIL");
    rxv_refused(0, RXR_CPL_SIZE, 2, "size below CPL_TAIL");
    rxv_refused(0, RXR_CPL_SIZE, 1, "size below 2");
    rxv_refused(0, RXR_CPL_SIZE, 32'h1_0000, "size above 65535");
    rxv_refused(0, RXR_BUF_SIZE, 16, "buffers still posted");

    // Shrink the completion ring in place; records wrap within its first SHRUNK entries
    rxv_accepted(0, RXR_CPL_SIZE, SHRUNK, 32'hFFFF);
    rxv_cpl_size = SHRUNK;
    rxv_region_remove("completion ring 0");
    rxv_region_add(cpl0, longint'(SHRUNK) * RX_CPL_BYTES, "completion ring 0");
    rxv_refused(0, RXR_CPL_HEAD, SHRUNK, "CPL_HEAD at the new CPL_SIZE");
    rxv_accepted(0, RXR_CTRL, 1, 32'h1);
    rxv_resize_traffic(3 * SHRUNK, SHRUNK - 1, "shrunk in place");

    // Move both rings after an RX soft reset, which leaves them empty
    tb_top.sw.csr_read(REG_CTRL, ctrl);
    tb_top.sw.csr_write(REG_CTRL, ctrl | (1 << CTRL_RX_SOFT_RESET));
    wait_soft_reset(STATUS_RX_IN_RESET, seen);
    rxv_accepted(0, RXR_CTRL, 0, 32'h1);
    repeat (100) @(posedge clk);
    $display("%s: ring 0 disabled and empty after an RX soft reset", name);
    rxv_refused(0, RXR_BUF_SIZE, 1, "size below 2");
    rxv_refused(0, RXR_CPL_SIZE, 0, "size below 2");
    for (int i = 0; i < MOVED_BUFFERS; i++) begin
      rx_bufdesc_t d;
      d = '0;
      rxv_buffers[i] = RXV_BUFFER_MOVED + 40'(i * RXV_BUFFER_BYTES);
      d.buf_addr = 64'(rxv_buffers[i]);
      d.buf_len = RXV_BUFFER_BYTES;
      tb_top.mem.write_word(RXV_BUFRING_MOVED + 40'(RX_BUFDESC_BYTES * i), RX_BUFDESC_BYTES, 512'(d));
    end
    for (int i = MOVED_BUFFERS; i < tb_top.sw.RX_BUF_RING_SIZE; i++) rxv_buffers.delete(i);
    rxv_regions_of_start();
    rxv_region_remove("buffers 0");
    rxv_region_remove("completion ring 0");
    rxv_region_add(RXV_BUFFER_MOVED, longint'(MOVED_BUFFERS) * RXV_BUFFER_BYTES, "buffers 0");
    rxv_region_add(RXV_CPL_MOVED, longint'(MOVED_RECORDS) * RX_CPL_BYTES, "completion ring 0");
    rxv_accepted(0, RXR_BUF_ADDR_L, RXV_BUFRING_MOVED[31:0], 32'hFFFF_FFF0);
    rxv_accepted(0, RXR_BUF_ADDR_H, 32'(RXV_BUFRING_MOVED[39:32]), 32'hFF);
    rxv_accepted(0, RXR_BUF_SIZE, MOVED_BUFFERS, 32'hFFFF);
    rxv_accepted(0, RXR_CPL_ADDR_L, RXV_CPL_MOVED[31:0], 32'hFFFF_FFE0);
    rxv_accepted(0, RXR_CPL_ADDR_H, 32'(RXV_CPL_MOVED[39:32]), 32'hFF);
    rxv_accepted(0, RXR_CPL_SIZE, MOVED_RECORDS, 32'hFFFF);
    rxv_accepted(0, RXR_CPL_HEAD, 0, 32'hFFFF);
    rxv_cpl_base = RXV_CPL_MOVED;
    rxv_cpl_size = MOVED_RECORDS;
    rxv_cpl_head = 0;
    rxv_buf_base = RXV_BUFRING_MOVED;
    rxv_buf_size = MOVED_BUFFERS;
    rxv_buf_tail = MOVED_BUFFERS - 1;
    rxv_last_buf = 0;
    rxv_accepted(0, RXR_BUF_TAIL, rxv_buf_tail, 32'hFFFF);
    rxv_accepted(0, RXR_CTRL, 1, 32'h1);

    // The other rings were emptied by the reset, so post their buffers again
    for (int r = 1; r < RX_RINGS; r++) begin
      tb_top.sw.csr_write(REG_RXR_BASE + 16'(RXR_STRIDE * r) + RXR_CTRL, 0);
      tb_top.sw.setup_rx_ring(r);
    end
    rxv_resize_traffic(24, MOVED_RECORDS - 1, "moved after the reset");
    rxv_refused(0, RXR_BUF_TAIL, MOVED_BUFFERS, "BUF_TAIL at the new BUF_SIZE");
    rxv_refused(0, RXR_CPL_HEAD, MOVED_RECORDS, "CPL_HEAD at the new CPL_SIZE");
    repeat (200) @(posedge clk);
    rxv_watch_writes = 0;
    if (rxv_outside_writes != 0) fail($sformatf("%0d write bursts outside the given regions", rxv_outside_writes));
  endtask

  // ---------------------------------------------------------------------
  // Frames without an SCI and with ES = 0
  // ---------------------------------------------------------------------
  task automatic test_rx_sc0_es0();
    set_memory_random(0);
    start();
    cnt_after_hard_reset();
    load_stim("rx_sc0_es0");
    if (stim_frames.size() != 16) begin
      fail($sformatf("stimulus has %0d frames, expected 16", stim_frames.size()));
      return;
    end
    rx_install_stim_keys();
    tb_top.sw.rx_secy_config(VALIDATE_STRICT, 1'b1, 0);

    // SCs 0 and 2 enabled, so the frames belong to SC 0 whatever their source address
    tb_top.sw.rx_sc_config(1, stim_sci[1], 1'b0, stim_offset[1]);
    tb_top.sw.sa_commit();
    $display("%s: receive SCs 0 and 2 enabled, frames from the source address of SC 2's SCI", name);
    rx_send_stim(0, 8);
    cnt_count_stim(0, 8);
    rxv_collect("SCs 0 and 2");
    repeat (COUNT_APPLY_CYCLES) @(posedge clk);
    rxv_compare_rx_counters("SCs 0 and 2");

    // SCs 1 and 2 enabled, so they belong to SC 1
    tb_top.sw.rx_sc_config(0, stim_sci[0], 1'b0, stim_offset[0]);
    tb_top.sw.rx_sc_config(1, stim_sci[1], 1'b1, stim_offset[1]);
    tb_top.sw.sa_commit();
    $display("%s: receive SCs 1 and 2 enabled", name);
    rx_send_stim(8, 8);
    cnt_count_stim(8, 8);
    rxv_collect("SCs 1 and 2");
    repeat (COUNT_APPLY_CYCLES) @(posedge clk);
    rxv_compare_rx_counters("SCs 1 and 2");

    // SC 0 enabled again: frames protected for SC 1 now belong to SC 0 and are discarded there
    tb_top.sw.rx_sc_config(0, stim_sci[0], 1'b1, stim_offset[0]);
    tb_top.sw.sa_commit();
    $display("%s: receive SCs 0, 1 and 2 enabled, frames protected for SC 1", name);
    for (int i = 8; i < 16; i++) begin
      rx_stim_frame source;
      rx_stim_frame f;
      source = stim_frames[i];
      if (source.info.sc != 1) continue;
      f = new();
      f.info = new();
      f.info.has_sectag = 1;
      f.info.sc = 0;
      f.info.an = source.info.an;
      f.info.c_bit = source.info.c_bit;
      f.info.e_bit = source.info.e_bit;
      f.info.pn_low = source.info.pn_low;
      f.info.sender_pn = source.info.sender_pn;
      f.info.icv_intact = 0;
      f.wire_bytes = source.wire_bytes;
      f.plain = source.plain;
      f.ring = source.ring;
      stim_frames.push_back(f);
    end
    rx_send_stim(16, stim_frames.size() - 16);
    cnt_count_stim(16, stim_frames.size() - 16);
    rxv_collect("SCs 0, 1 and 2");
    repeat (COUNT_APPLY_CYCLES) @(posedge clk);
    rxv_compare_rx_counters("SCs 0, 1 and 2");
  endtask

  // ---------------------------------------------------------------------
  // Frames longer than the receive MAC takes
  // ---------------------------------------------------------------------
  task automatic test_rx_max_frame_long();
    int settings[3] = '{2037, RXV_CUT_BYTES, RXV_MAX_FRAME_LARGEST};
    set_memory_random(0);
    start();
    cnt_after_hard_reset();
    tb_top.sw.rx_secy_config(VALIDATE_CHECK, 1'b1, 0);
    foreach (settings[s]) begin
      logic [31:0] value;
      tb_top.sw.csr_write(REG_MAX_FRAME, settings[s]);
      tb_top.sw.csr_read(REG_MAX_FRAME, value);
      if (value != 32'(settings[s])) fail($sformatf("MAX_FRAME reads %0d after a write of %0d", value, settings[s]));
      cnt_max_frame = settings[s];
      $display("%s: MAX_FRAME %0d, frames of 2,041 to 2,050 bytes with FCS on lanes 0 and 4", name,
               settings[s]);
      for (int bytes = RXV_CUT_BYTES + 1; bytes <= RXV_CUT_BYTES + 10; bytes++) begin
        for (int lane = 0; lane <= 4; lane += 4) begin
          // A legal frame just below the cut, the long one, and a short one right behind it
          rxv_send_plain(RXV_CUT_BYTES - FCS_BYTES - (bytes - RXV_CUT_BYTES - 1), 4 - lane);
          rxv_send_plain(bytes - FCS_BYTES, lane);
          rxv_send_plain(60 + int'($urandom_range(100)), -1);
        end
      end
      rxv_collect($sformatf("MAX_FRAME %0d", settings[s]));
      repeat (RX_COMMIT_CYCLES + COUNT_APPLY_CYCLES) @(posedge clk);
      rxv_compare_rx_counters($sformatf("MAX_FRAME %0d", settings[s]));
    end
  endtask

  // ---------------------------------------------------------------------
  // Shortest MACsec frames back to back at the minimum gap
  // ---------------------------------------------------------------------
  // +groups lists the stimulus groups to send, as digits, and +validate=strict picks Strict mode
  task automatic test_rx_min_gap();
    string groups;
    string mode_name;
    validate_e mode;
    real line_rate;
    mode = VALIDATE_CHECK;
    if ($value$plusargs("validate=%s", mode_name) && mode_name == "strict") mode = VALIDATE_STRICT;
    groups = "01";
    void'($value$plusargs("groups=%s", groups));
    set_memory_random(1);
    tb_top.mem.latency_min = 20;
    tb_top.mem.latency_max = 78;
    tb_top.mem.stall_r = 0;
    tb_top.mem.stall_w = 0;
    start();
    cnt_after_hard_reset();
    load_stim("rx_min_gap");
    if (stim_frames.size() != RXV_MIN_GAP_GROUPS * RXV_MIN_GAP_FRAMES) begin
      fail($sformatf("stimulus has %0d frames, expected %0d", stim_frames.size(),
                     RXV_MIN_GAP_GROUPS * RXV_MIN_GAP_FRAMES));
      return;
    end
    rx_install_stim_keys();
    tb_top.sw.rx_secy_config(mode, 1'b1, 0);
    line_rate = rate_10g ? 10.0 : 25.0;

    for (int i = 0; i < groups.len(); i++) begin
      int group;
      int first;
      string where;
      real offered;
      logic [63:0] overruns_before;
      logic [63:0] overruns;
      logic [31:0] cause;
      logic [31:0] drops;
      bit ok;
      group = groups[i] - "0";
      if (group < 0 || group >= RXV_MIN_GAP_GROUPS) begin
        fail($sformatf("no stimulus group %0d", group));
        continue;
      end
      first = group * RXV_MIN_GAP_FRAMES;
      where = $sformatf("group %0d (%s)", group, RXV_MIN_GAP_NAMES[group]);
      $display("%s: %s: %0d frames of 64 bytes with FCS, validateFrames %s, %0.0f Gb/s", name,
               where, RXV_MIN_GAP_FRAMES, mode.name(), line_rate);

      // Send the whole group at the minimum gap, then collect it
      cnt_read(COUNT_IN_PKTS_OVERRUN, overruns_before, ok);
      rx_send_stim(first, RXV_MIN_GAP_FRAMES);
      cnt_count_stim(first, RXV_MIN_GAP_FRAMES);
      while (tb_top.pcs_rx.busy()) @(posedge clk);
      offered = rx_rate(first, first + RXV_MIN_GAP_FRAMES - 1);
      $display("%s: %s: offered at %.3f Gb/s", name, where, offered);
      if (offered < 0.99 * line_rate) begin
        fail($sformatf("%s: offered at %.3f Gb/s, below line rate", where, offered));
      end
      rxv_collect(where, 6000);
      repeat (RX_COMMIT_CYCLES + COUNT_APPLY_CYCLES) @(posedge clk);

      // No frame overrun, dropped or counted apart from the model
      cnt_read(COUNT_IN_PKTS_OVERRUN, overruns, ok);
      overruns -= overruns_before;
      $display("%s: %s: InPktsOverrun counted %0d of %0d frames", name, where, overruns,
               RXV_MIN_GAP_FRAMES);
      if (overruns != 0) fail($sformatf("%s: InPktsOverrun counted %0d frames", where, overruns));
      tb_top.sw.csr_read(REG_IRQ_RX_CAUSE, cause);
      if (cause[3]) fail($sformatf("%s: IRQ_RX_CAUSE shows a receive overrun", where));
      for (int r = 0; r < RX_RINGS; r++) begin
        tb_top.sw.csr_read(REG_RXR_BASE + 16'(RXR_STRIDE * r) + RXR_DROPS, drops);
        if (drops != 0) fail($sformatf("%s: ring %0d dropped %0d frames", where, r, drops));
      end
      rxv_compare_rx_counters(where);
      cnt_check_rx_pn(group, group % 4, where);
    end
  endtask
