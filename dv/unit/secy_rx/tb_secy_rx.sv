// ul_secy_rx unit testbench with the GCM engine and key store

`timescale 1ns / 1ps

module tb_secy_rx;
  import ul_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_BYTES = 2048;

  logic clk = 1'b0;
  logic rst_n;

  always #1.28 clk = ~clk;

  ul_cfg_if cfg ();
  ul_rxs_if rx_stream ();
  ul_ks_if tx_ks ();
  ul_gh_if tx_gh ();
  ul_ks_if rx_ks ();
  ul_gh_if rx_gh ();
  ul_keyrd_if key_port ();
  ul_rxbuf_if rx_buffer ();

  // Key store install port
  logic                    install_valid;
  logic                    install_ready;
  logic   [KEY_SLOT_W-1:0] install_slot;
  suite_e                  install_suite;
  logic   [         255:0] install_key;
  logic   [          31:0] install_ssci;
  logic   [          95:0] install_salt;
  logic                    install_done;
  logic   [KEY_SLOT_W-1:0] install_done_slot;

  ul_secy_rx dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg.secy_rx),
      .counters (cfg.counters),
      .rx_stream(rx_stream.secy),
      .ks       (rx_ks.client),
      .gh       (rx_gh.client),
      .rx_buffer(rx_buffer.secy)
  );

  ul_gcm u_gcm (
      .clk     (clk),
      .rst_n   (rst_n),
      .rx_clear(cfg.rx_clear),
      .tx_ks   (tx_ks.engine),
      .tx_gh   (tx_gh.engine),
      .rx_ks   (rx_ks.engine),
      .rx_gh   (rx_gh.engine),
      .key_port(key_port.engine)
  );

  ul_keystore u_keystore (
      .clk              (clk),
      .rst_n            (rst_n),
      .key_port         (key_port.store),
      .install_valid    (install_valid),
      .install_ready    (install_ready),
      .install_slot     (install_slot),
      .install_suite    (install_suite),
      .install_key      (install_key),
      .install_ssci     (install_ssci),
      .install_salt     (install_salt),
      .install_done     (install_done),
      .install_done_slot(install_done_slot)
  );

  // The TX side of the engine stays idle
  assign tx_ks.start = 1'b0;
  assign tx_ks.start_ctx = 1'b0;
  assign tx_ks.start_slot = '0;
  assign tx_ks.start_suite = SUITE_GCM_AES_128;
  assign tx_ks.start_sci = '0;
  assign tx_ks.start_pn = '0;
  assign tx_ks.blk_valid = 1'b0;
  assign tx_ks.blk_ctx = 1'b0;
  assign tx_ks.blk_counter = '0;
  assign tx_gh.valid = 1'b0;
  assign tx_gh.ctx = 1'b0;
  assign tx_gh.data = '0;
  assign tx_gh.first = 1'b0;
  assign tx_gh.last = 1'b0;
  assign tx_gh.len_a_bits = '0;
  assign tx_gh.len_c_bits = '0;

  // Expected records
  // Counter model: SC, AN, E bit and user data octets of each frame, taken from its bytes
  typedef struct {
    int sc;
    int an;
    int encrypted;
    int octets;
    int length;
  } frame_info_t;

  typedef struct {
    int           verdict;
    int           discard;
    int           length;
    byte unsigned data[$];
    frame_info_t  info;
  } expect_t;

  expect_t                          expected           [          $];

  frame_info_t                      frame_infos        [          $];
  longint unsigned                  counter_model      [CNT_RX_ROWS];
  // Counts of frames dropped by a clear, which may or may not have committed before it
  longint unsigned                  counter_slack      [CNT_RX_ROWS];
  int unsigned                      clears = 0;
  logic            [RXBUF_LINE_W:0] free_ptr;
  int unsigned                      counter_reads = 0;
  int unsigned                      errors = 0;
  string                            test_name;
  int unsigned                      records = 0;
  int unsigned                      frames_sent = 0;
  bit                               input_done = 1'b0;
  bit                               line_rate = 1'b0;
  bit                               record_hold = 1'b0;
  int unsigned                      overruns = 0;

  // Engine starts in frame order, each with the key slot of the frame's own SA
  int unsigned                      expected_starts    [          $];
  int unsigned                      starts = 0;

  always @(posedge clk) begin
    if (rst_n && rx_ks.start) begin
      if (expected_starts.size() == 0) begin
        $error("engine start %0d with slot %0d for a frame that needs no SA key", starts,
               rx_ks.start_slot);
        errors++;
      end else begin
        int unsigned slot;
        slot = expected_starts.pop_front();
        if (int'(rx_ks.start_slot) != slot) begin
          $error("engine start %0d: slot %0d, expected %0d", starts, rx_ks.start_slot, slot);
          errors++;
        end
      end
      starts++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && cfg.ev_rx_overrun) begin
      overruns++;
      $error("overrun: frame dropped");
      errors++;
    end
  end

  // Parse a hex string into bytes
  function automatic void hex_bytes(string text, ref byte unsigned data[$]);
    data.delete();
    for (int i = 0; i + 1 < text.len(); i += 2) begin
      int unsigned value;
      void'($sscanf(text.substr(i, i + 1), "%h", value));
      data.push_back(8'(value));
    end
  endfunction

  task automatic send_frame(byte unsigned data[$], bit fcs_error = 0, bit len_error = 0,
                            bit code_error = 0);
    int unsigned words;
    count_mac(data.size(), fcs_error, len_error, code_error);
    words = (data.size() + 7) / 8;
    for (int w = 0; w < int'(words); w++) begin
      @(negedge clk);
      rx_stream.valid  = 1'b1;
      rx_stream.first  = w == 0;
      rx_stream.last   = w == int'(words) - 1;
      rx_stream.nbytes = (w == int'(words) - 1) ? 4'(data.size() - 8 * w) : 4'd8;
      rx_stream.data   = '0;
      for (int b = 0; b < 8; b++) begin
        if (8 * w + b < data.size()) begin
          rx_stream.data[8*b+:8] = data[8*w+b];
        end
      end
      rx_stream.timestamp  = {48'(frames_sent), 30'(frames_sent * 7), 32'hABCD_0000};
      rx_stream.fcs_error  = fcs_error;
      rx_stream.len_error  = len_error;
      rx_stream.code_error = code_error;
    end
    @(negedge clk);
    rx_stream.valid = 1'b0;
    frames_sent++;
    // Preamble, SFD, FCS and gap: 2.5 words at line rate with the FCS already removed
    if (line_rate) begin
      @(negedge clk);
      if (frames_sent % 2 == 0) begin
        @(negedge clk);
      end
    end else begin
      repeat ($urandom_range(3, 12)) @(negedge clk);
    end
  endtask

  task automatic install(int slot, int suite, string key, string ssci, string salt, string pn,
                         int in_use, int generation);
    @(negedge clk);
    install_valid = 1'b1;
    install_slot  = KEY_SLOT_W'(slot);
    install_suite = suite_e'(suite);
    void'($sscanf(key, "%h", install_key));
    void'($sscanf(ssci, "%h", install_ssci));
    void'($sscanf(salt, "%h", install_salt));
    do @(posedge clk); while (!install_ready);
    @(negedge clk);
    install_valid = 1'b0;
    do @(posedge clk); while (!install_done);
    @(negedge clk);
    cfg.rx_pn_init   = 1'b1;
    cfg.pn_init_slot = KEY_SLOT_W'(slot);
    void'($sscanf(pn, "%h", cfg.pn_init_value));
    @(negedge clk);
    cfg.rx_pn_init = 1'b0;
    cfg.rx_sa[slot-RX_SLOT_BASE].in_use = in_use[0];
    cfg.rx_sa[slot-RX_SLOT_BASE].suite = suite_e'(suite);
    cfg.rx_sa[slot-RX_SLOT_BASE].generation = SA_GEN_W'(generation);
  endtask

  // SecTAG fields and the receive SC the frame belongs to
  function automatic frame_info_t frame_info(byte unsigned data[$]);
    frame_info_t        info;
    logic        [63:0] sci;
    int                 tci;
    info.sc = -1;
    info.an = 0;
    info.encrypted = 0;
    info.octets = 0;
    info.length = data.size();
    if (data.size() < 16 || {data[12], data[13]} != 16'h88E5) begin
      return info;
    end
    tci = data[14];
    info.an = tci & 3;
    info.encrypted = (tci >> 3) & 1;
    info.octets = data.size() - 12 - SECTAG_BYTES - ICV_BYTES - (((tci >> 5) & 1) ? SCI_BYTES : 0);
    if ((tci >> 5) & 1) begin
      for (int b = 0; b < 8; b++) begin
        sci[63-8*b-:8] = data[20+b];
      end
    end else begin
      for (int b = 0; b < 6; b++) begin
        sci[63-8*b-:8] = data[6+b];
      end
      sci[15:0] = 16'h0001;
    end
    for (int sc = 0; sc < RX_SCS && info.sc < 0; sc++) begin
      if (cfg.rx_sc[sc].enable && (((tci >> 5) & 1) || ((tci >> 6) & 1)) && cfg.rx_sc[sc].sci == sci) begin
        info.sc = sc;
      end
      if (cfg.rx_sc[sc].enable && !((tci >> 5) & 1) && !((tci >> 6) & 1)) begin
        info.sc = sc;
      end
    end
    return info;
  endfunction

  // MAC counters of one frame as the MAC passes it on
  function automatic void count_mac(int length, bit fcs_error, bit len_error, bit code_error);
    if (code_error) begin
      counter_model[CNT_RX_CODE_ERRORS]++;
    end else if (len_error) begin
      counter_model[CNT_RX_LENGTH_ERRORS]++;
      counter_model[length<FRAME_MIN?CNT_RX_UNDERSIZE : CNT_RX_OVERSIZE]++;
    end else if (fcs_error) begin
      counter_model[CNT_RX_FCS_ERRORS]++;
    end else begin
      counter_model[CNT_RX_FRAMES_OK]++;
      counter_model[CNT_RX_OCTETS_OK] += length + FCS_BYTES;
    end
  endfunction

  // Frames without SecTAG, some with MAC errors, after the case file
  task automatic send_mac_frames(int unsigned count);
    $display("[%0t] %0d frames with and without MAC errors", $time, count);
    for (int unsigned i = 0; i < count; i++) begin
      byte unsigned data       [$];
      expect_t      e;
      int           kind;
      int           length;
      bit           fcs_error;
      bit           len_error;
      bit           code_error;
      kind = $urandom_range(0, 5);
      fcs_error = kind == 1 || kind == 5;
      len_error = kind == 2 || kind == 3;
      code_error = kind == 4 || (kind == 5 && $urandom_range(0, 1) == 1);
      if (kind == 2) begin
        length = $urandom_range(1, FRAME_MIN - 1);
      end else if (kind == 3) begin
        length = $urandom_range(2029, 2036);
      end else begin
        length = $urandom_range(FRAME_MIN, 300);
      end
      for (int b = 0; b < length; b++) begin
        data.push_back(8'($urandom));
      end
      if (length > 13) begin
        data[12] = 8'h08;
        data[13] = 8'h00;
      end
      e.length = length;
      if (fcs_error || len_error || code_error) begin
        e.verdict = RX_V_MAC_ERROR;
        e.discard = 1;
      end else if (cfg.validate_frames == VALIDATE_STRICT) begin
        e.verdict = RX_V_NO_TAG;
        e.discard = 1;
        counter_model[CNT_IN_PKTS_NO_TAG]++;
      end else begin
        e.verdict = RX_V_UNTAGGED;
        e.discard = 0;
        e.data = data;
        counter_model[CNT_IN_PKTS_UNTAGGED]++;
      end
      expected.push_back(e);
      send_frame(data, fcs_error, len_error, code_error);
    end
  endtask

  // Counters that one frame's verdict increments
  function automatic void bump(bit slack, int row, longint unsigned amount);
    if (slack) begin
      counter_slack[row] += amount;
    end else begin
      counter_model[row] += amount;
    end
  endfunction

  function automatic void count_frame(frame_info_t info, int verdict, int discard, bit slack = 0);
    int sc_row;
    int sa_row;
    sc_row = CNT_RX_SC_BASE + CNT_RX_SC_STRIDE * info.sc;
    sa_row = CNT_RX_SA_BASE + CNT_RX_SA_STRIDE * (4 * info.sc + info.an);
    case (verdict)
      RX_V_UNTAGGED: bump(slack, CNT_IN_PKTS_UNTAGGED, 1);
      RX_V_NO_TAG: bump(slack, CNT_IN_PKTS_NO_TAG, 1);
      RX_V_BAD_TAG: bump(slack, CNT_IN_PKTS_BAD_TAG, 1);
      RX_V_NO_SA: bump(slack, discard ? CNT_IN_PKTS_NO_SCI : CNT_IN_PKTS_UNKNOWN_SCI, 1);
      RX_V_UNCHECKED: bump(slack, sc_row + CNT_IN_PKTS_UNCHECKED, 1);
      RX_V_DELAYED: bump(slack, sc_row + CNT_IN_PKTS_DELAYED, 1);
      RX_V_LATE: bump(slack, sc_row + CNT_IN_PKTS_LATE, 1);
      RX_V_OK: bump(slack, sa_row + CNT_IN_PKTS_OK, 1);
      RX_V_INVALID: bump(slack, sa_row + CNT_IN_PKTS_INVALID, 1);
      RX_V_NOT_VALID: bump(slack, sa_row + CNT_IN_PKTS_NOT_VALID, 1);
      RX_V_NOT_USING_SA: bump(slack, sa_row + CNT_IN_PKTS_NOT_USING_SA, 1);
      RX_V_UNUSED_SA: bump(slack, sa_row + CNT_IN_PKTS_UNUSED_SA, 1);
      default: ;
    endcase
    if (verdict == RX_V_OK || verdict == RX_V_DELAYED) begin
      bump(slack, sc_row + (info.encrypted ? CNT_IN_OCTETS_DECRYPTED : CNT_IN_OCTETS_VALIDATED),
           info.octets);
    end
  endfunction

  // Read every receive counter through the read port and compare
  task automatic check_counters();
    int unsigned mismatches;
    mismatches = 0;
    for (int n = 0; n < CNT_RX_ROWS; n++) begin
      int unsigned waited;
      @(negedge clk);
      cfg.cnt_rd_en   = 1'b1;
      cfg.cnt_rd_addr = 12'(n);
      @(negedge clk);
      cfg.cnt_rd_en = 1'b0;
      waited = 0;
      while (!cfg.cnt_rd_valid) begin
        @(negedge clk);
        waited++;
        if (waited > 64) begin
          $fatal(1, "counter %0d read got no answer", n);
        end
      end
      counter_reads++;
      if (cfg.cnt_rd_data > counter_model[n] ||
          cfg.cnt_rd_data < counter_model[n] - counter_slack[n]) begin
        $error("counter 0x%03h reads %0d, expected %0d (less at most %0d)", n, cfg.cnt_rd_data,
               counter_model[n], counter_slack[n]);
        errors++;
        mismatches++;
      end
    end
    $display("[%0t] %0d receive counters read, %0d mismatches, frames OK %0d, octets %0d", $time,
             counter_reads, mismatches, counter_model[CNT_RX_FRAMES_OK],
             counter_model[CNT_RX_OCTETS_OK]);
  endtask

  // Drive the case file
  task automatic run_cases(string path);
    int fd;
    string line;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fgets(
        line, fd
    )) begin
      void'($sscanf(line, "%s", kind));
      if (kind == "C") begin
        int validate, protect, window;
        void'($sscanf(line, "%s %d %d %d", kind, validate, protect, window));
        // Change modes only between frames with nothing in flight
        wait (expected.size() == 0);
        @(negedge clk);
        cfg.validate_frames = validate_e'(validate);
        cfg.replay_protect  = protect[0];
        cfg.replay_window   = 32'(window);
        $display("[%0t] validateFrames %0d, replayProtect %0d, window %0d", $time, validate,
                 protect, window);
      end else if (kind == "S") begin
        int sc, enable, offset;
        logic [63:0] sci;
        void'($sscanf(line, "%s %d %d %h %d", kind, sc, enable, sci, offset));
        cfg.rx_sc[sc].enable = enable[0];
        cfg.rx_sc[sc].sci = sci;
        cfg.rx_sc[sc].offset = conf_offset_e'(offset);
      end else if (kind == "K") begin
        int slot, suite, in_use, generation;
        string key, ssci, salt, pn;
        void'($sscanf(
            line,
            "%s %d %d %s %s %s %s %d %d",
            kind,
            slot,
            suite,
            key,
            ssci,
            salt,
            pn,
            in_use,
            generation
        ));
        install(slot, suite, key, ssci, salt, pn, in_use, generation);
        $display("[%0t] installed key slot %0d suite %0d", $time, slot, suite);
      end else if (kind == "A") begin
        int slot, in_use, suite, generation;
        void'($sscanf(line, "%s %d %d %d %d", kind, slot, in_use, suite, generation));
        cfg.rx_sa[slot-RX_SLOT_BASE].in_use = in_use[0];
        cfg.rx_sa[slot-RX_SLOT_BASE].suite = suite_e'(suite);
        cfg.rx_sa[slot-RX_SLOT_BASE].generation = SA_GEN_W'(generation);
        @(negedge clk);
      end else if (kind == "B") begin
        int on;
        void'($sscanf(line, "%s %d", kind, on));
        line_rate = on[0];
        $display("[%0t] line rate %0d", $time, on);
      end else if (kind == "R") begin
        int on;
        void'($sscanf(line, "%s %d", kind, on));
        if (!on[0]) begin
          // Check that every frame sent so far waits in the record queue
          wait (dut.frame_count == '0);
          // The commit pushes the last record a few cycles after its frame leaves the table
          repeat (8) @(negedge clk);
          $display("[%0t] record queue holds %0d records", $time, dut.rec_level);
          if (int'(dut.rec_level) != expected.size()) begin
            $error("record queue holds %0d records, %0d frames outstanding", dut.rec_level,
                   expected.size());
            errors++;
          end
        end
        record_hold = on[0];
        $display("[%0t] record hold %0d", $time, on);
      end else if (kind == "F") begin
        int length;
        string text;
        byte unsigned data[$];
        void'($sscanf(line, "%s %d %s", kind, length, text));
        hex_bytes(text, data);
        if (data.size() != length) begin
          $fatal(1, "bad frame line: %0d bytes, expected %0d", data.size(), length);
        end
        frame_infos.push_back(frame_info(data));
        send_frame(data);
      end else if (kind == "W") begin
        // Let every frame sent so far come out
        wait (expected.size() == 0);
        repeat (8) @(negedge clk);
      end else if (kind == "X" || kind == "Y") begin
        int delay;
        int waited;
        int sa;
        logic [63:0] pn_before;
        delay = 0;
        void'($sscanf(line, "%s %d", kind, delay));
        repeat (delay) @(negedge clk);
        // Y aims the clear at the cycle in which the commit decides an ICV-valid frame
        if (kind == "Y") begin
          waited = 0;
          while (int'(dut.u_commit.state) != 2 && waited < 5000) begin
            @(negedge clk);
            waited++;
          end
          sa = int'(dut.u_commit.sa_index);
          pn_before = dut.u_commit.next_pn[sa];
          if (!dut.u_commit.valid_frame || dut.u_commit.check_full < dut.u_commit.sa_next) begin
            $error("clear in the decide cycle: the frame would not move nextPN");
            errors++;
          end
        end
        $display(
            "[%0t] clear %0d cycles after the last frame, %0d frames in the table, %0d records dropped",
            $time, delay, dut.frame_count, expected.size());
        cfg.rx_clear = 1'b1;
        @(negedge clk);
        cfg.rx_clear = 1'b0;
        if (kind == "Y") begin
          cfg.pn_rd_slot = KEY_SLOT_W'(RX_SLOT_BASE + sa);
          repeat (2) @(negedge clk);
          $display("[%0t] SA %0d nextPN %h after the clear, %h before", $time, sa,
                   cfg.rx_pn_rd_data, pn_before);
          if (cfg.rx_pn_rd_data != pn_before) begin
            $error("SA %0d nextPN moved from %h to %h for a frame dropped by the clear", sa,
                   pn_before, cfg.rx_pn_rd_data);
            errors++;
          end
        end
        // Frames without a record may have been counted before the clear
        foreach (expected[i]) begin
          count_frame(expected[i].info, expected[i].verdict, expected[i].discard, 1'b1);
        end
        expected.delete();
        expected_starts.delete();
        free_ptr = '0;
        record_hold = 1'b0;
        clears++;
      end else if (kind == "P") begin
        int slot;
        logic [63:0] pn;
        void'($sscanf(line, "%s %d %h", kind, slot, pn));
        // Read the next PN back once every frame so far has committed
        wait (expected.size() == 0);
        repeat (8) @(negedge clk);
        cfg.pn_rd_slot = KEY_SLOT_W'(slot);
        repeat (2) @(negedge clk);
        $display("[%0t] slot %0d nextPN reads %h, expected %h", $time, slot, cfg.rx_pn_rd_data, pn);
        if (cfg.rx_pn_rd_data != pn) begin
          $error("slot %0d nextPN reads %h, expected %h", slot, cfg.rx_pn_rd_data, pn);
          errors++;
        end
      end else if (kind == "G") begin
        int slot;
        void'($sscanf(line, "%s %d", kind, slot));
        expected_starts.push_back(slot);
      end else if (kind == "E") begin
        expect_t e;
        string   text;
        void'($sscanf(line, "%s %d %d %d %s", kind, e.verdict, e.discard, e.length, text));
        if (text != "-") begin
          hex_bytes(text, e.data);
        end
        if (frame_infos.size() == 0) begin
          $fatal(1, "result line without a frame");
        end
        e.info = frame_infos.pop_front();
        count_frame(e.info, e.verdict, e.discard);
        expected.push_back(e);
      end
    end
    $fclose(fd);
    input_done = 1'b1;
  endtask

  // DMA model: take records, read delivered frames, free lines

  // A clear drops the read, and the DMA drops the record with it
  task automatic read_line(logic [RXBUF_LINE_W-1:0] line, output logic [LINE_W-1:0] data,
                           output bit dropped);
    @(negedge clk);
    rx_buffer.rec_ready = 1'b0;
    rx_buffer.rd_valid = 1'b1;
    rx_buffer.rd_line = line;
    dropped = 1'b0;
    do begin
      @(posedge clk);
      dropped = dropped || cfg.rx_clear;
    end while (!rx_buffer.rd_ready && !dropped);
    @(negedge clk);
    rx_buffer.rd_valid = 1'b0;
    while (!dropped) begin
      @(posedge clk);
      dropped = cfg.rx_clear;
      if (rx_buffer.rd_data_valid) break;
    end
    data = rx_buffer.rd_data;
  endtask

  initial begin : consumer
    rx_rec_t rec;
    expect_t e;
    logic [LINE_W-1:0] line_data;
    int lines;
    bit dropped;
    rx_buffer.rd_valid = 1'b0;
    rx_buffer.rec_ready = 1'b0;
    rx_buffer.free_valid = 1'b0;
    rx_buffer.free_line = '0;
    free_ptr = '0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      rx_buffer.free_valid = 1'b0;
      rx_buffer.rec_ready  = !record_hold && $urandom_range(0, 7) != 0;
      @(posedge clk);
      if (rx_buffer.rec_valid && rx_buffer.rec_ready) begin
        rec = rx_buffer.rec;
        if (expected.size() == 0) begin
          $error("record with nothing expected");
          errors++;
          continue;
        end
        e = expected.pop_front();
        if ((rec.verdict == RX_V_UNTAGGED || rec.verdict == RX_V_NO_SA) &&
            (rec.sc != '0 || rec.an != '0 || rec.pn != '0)) begin
          $error("record %0d: verdict %0d with SC %0d, AN %0d, PN %h, expected zeros", records,
                 rec.verdict, rec.sc, rec.an, rec.pn);
          errors++;
        end
        if (int'(rec.verdict) != e.verdict || int'(rec.discard) != e.discard) begin
          $error("record %0d: verdict %0d discard %0d, expected %0d %0d", records, rec.verdict,
                 rec.discard, e.verdict, e.discard);
          errors++;
        end
        lines   = 0;
        dropped = 1'b0;
        if (!rec.discard && !e.discard) begin
          if (int'(rec.length) != e.length) begin
            $error("record %0d: length %0d, expected %0d", records, rec.length, e.length);
            errors++;
          end
          lines = (int'(rec.length) + LINE_BYTES - 1) / LINE_BYTES;
          for (int l = 0; l < lines && !dropped; l++) begin
            read_line(RXBUF_LINE_W'(rec.start_line + l), line_data, dropped);
            if (dropped) begin
              $display("[%0t] record %0d: read dropped by a clear", $time, records);
              break;
            end
            for (int b = 0; b < LINE_BYTES; b++) begin
              if (l * LINE_BYTES + b < e.length &&
                  line_data[8*b+:8] != e.data[l*LINE_BYTES+b]) begin
                $error("record %0d: byte %0d is %h, expected %h", records, l * LINE_BYTES + b,
                       line_data[8*b+:8], e.data[l*LINE_BYTES+b]);
                errors++;
                break;
              end
            end
          end
        end
        if (dropped) begin
          continue;
        end
        // Free everything before this frame, and the frame itself once read
        if (lines == 0) begin
          @(negedge clk);
          rx_buffer.rec_ready = 1'b0;
        end
        free_ptr = free_ptr + (RXBUF_LINE_W + 1)'(RXBUF_LINE_W'(rec.start_line - free_ptr[RXBUF_LINE_W-1:0])) +
                   (RXBUF_LINE_W + 1)'(lines);
        rx_buffer.free_valid = 1'b1;
        rx_buffer.free_line = free_ptr;
        records++;
        if (records % 10 == 0) begin
          $display("[%0t] %0d records checked", $time, records);
        end
      end
    end
  end

  // Watchdog
  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles, %0d records, %0d expected left", cycles, records,
             expected.size());
    end
  end

  initial begin
    string path;
    int unsigned mac_frames;
    rst_n = 1'b0;
    rx_stream.valid = 1'b0;
    rx_stream.first = 1'b0;
    rx_stream.last = 1'b0;
    install_valid = 1'b0;
    cfg.rx_clear = 1'b0;
    cfg.sa_commit = 1'b0;
    cfg.validate_frames = VALIDATE_STRICT;
    cfg.replay_protect = 1'b1;
    cfg.replay_window = '0;
    cfg.rx_pn_init = 1'b0;
    cfg.pn_init_slot = '0;
    cfg.pn_init_value = '0;
    cfg.pn_rd_slot = '0;
    cfg.cnt_rd_en = 1'b0;
    cfg.cnt_rd_addr = '0;
    cfg.sweep_busy = 1'b1;
    for (int n = 0; n < CNT_RX_ROWS; n++) begin
      counter_model[n] = 0;
      counter_slack[n] = 0;
    end
    for (int sc = 0; sc < RX_SCS; sc++) begin
      cfg.rx_sc[sc] = '0;
      cfg.rx_sc[sc].offset = OFFSET_0;
    end
    for (int sa = 0; sa < RX_SAS; sa++) begin
      cfg.rx_sa[sa] = '0;
    end
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = "secy_rx_cases";
    end
    if (!$value$plusargs("cases=%s", path)) begin
      path = "dv/tests/cases/secy_rx/secy_rx_cases.txt";
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    // Counter sweep as the register block runs it
    repeat (CNT_RX_ROWS) @(negedge clk);
    cfg.sweep_busy = 1'b0;
    repeat (5) @(negedge clk);
    $display("[%0t] running %s", $time, path);
    run_cases(path);
    if ($value$plusargs("mac_frames=%d", mac_frames)) begin
      send_mac_frames(mac_frames);
    end
    wait (expected.size() == 0);
    repeat (50) @(negedge clk);
    check_counters();
    $display("[%0t] %0d frames sent, %0d records checked, %0d engine starts, %0d clears", $time,
             frames_sent, records, starts, clears);
    if (expected_starts.size() != 0) begin
      $error("%0d expected engine starts never came", expected_starts.size());
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
