// Unit testbench of ul_secy_tx and ul_txmac

`timescale 1ns / 10ps

module tb_secy_tx;
  import ul_pkg::*;

  localparam int unsigned MEM_BYTES = 1 << 20;
  localparam int unsigned MAX_FRAMES = 512;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam logic [NS_W-1:0] START_NS = NS_W'(999_999_000);
  localparam longint NS_PER_SEC = 1_000_000_000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.28 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  ul_cfg_if cfg ();
  ul_rel_if release_bus ();
  ul_txrd_if tx_read ();
  ul_ks_if ks ();
  ul_gh_if gh ();
  ul_txs_if tx_stream ();
  ul_sfd_if sfd ();
  ul_txpace_if pace ();
  ul_time_if time_bus ();
  ul_txcpl_if tx_cpl ();

  logic [63:0] xgmii_txd;
  logic [ 7:0] xgmii_txc;
  logic        xgmii_tx_valid;

  ul_secy_tx u_secy_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg.secy_tx),
      .release_bus(release_bus.secy),
      .tx_read    (tx_read.secy),
      .ks         (ks.client),
      .gh         (gh.client),
      .tx_stream  (tx_stream.secy),
      .pace       (pace.user),
      .counters   (cfg.tx_counters),
      .tx_cpl     (tx_cpl.monitor)
  );

  ul_txmac u_txmac (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg.txmac),
      .time_bus      (time_bus.user),
      .tx_stream     (tx_stream.mac),
      .sfd           (sfd.mac),
      .pace          (pace.mac),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .xgmii_tx_valid(xgmii_tx_valid)
  );

  // Engine and key store, receive side idle
  ul_ks_if rx_ks ();
  ul_gh_if rx_gh ();
  ul_keyrd_if key_port ();

  logic                    install_valid = 1'b0;
  logic                    install_ready;
  logic   [KEY_SLOT_W-1:0] install_slot = '0;
  suite_e                  install_suite = SUITE_GCM_AES_128;
  logic   [         255:0] install_key = '0;
  logic   [          31:0] install_ssci = '0;
  logic   [          95:0] install_salt = '0;
  logic                    install_done;
  logic   [KEY_SLOT_W-1:0] install_done_slot;

  assign rx_ks.start       = 1'b0;
  assign rx_ks.start_ctx   = 1'b0;
  assign rx_ks.start_slot  = '0;
  assign rx_ks.start_suite = SUITE_GCM_AES_128;
  assign rx_ks.start_sci   = '0;
  assign rx_ks.start_pn    = '0;
  assign rx_ks.blk_valid   = 1'b0;
  assign rx_ks.blk_ctx     = 1'b0;
  assign rx_ks.blk_counter = '0;
  assign rx_gh.valid       = 1'b0;
  assign rx_gh.ctx         = 1'b0;
  assign rx_gh.data        = '0;
  assign rx_gh.first       = 1'b0;
  assign rx_gh.last        = 1'b0;
  assign rx_gh.len_a_bits  = '0;
  assign rx_gh.len_c_bits  = '0;

  ul_gcm u_gcm (
      .clk     (clk),
      .rst_n   (rst_n),
      .rx_clear(1'b0),
      .tx_ks   (ks.engine),
      .tx_gh   (gh.engine),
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

  // Test vectors
  logic  [7:0] memory      [MEM_BYTES];
  string       test_name;
  string       vector_base;
  int          errors = 0;

  typedef struct {
    int          sc;
    int          an;
    int          macsec;
    int          include_sci;
    int          lane4;
    int          length;
    int          gap;
    int          in_offset;
    int          out_offset;
    int          out_length;
    logic [63:0] pn;
    longint      release_cycle;
  } frame_t;

  frame_t                      frames               [MAX_FRAMES];
  tx_sc_t                      sc_loaded            [    TX_SCS];
  bit                          scramble = 1'b0;
  int                          frame_count = 0;
  int                          frames_done = 0;
  int                          timestamps_done = 0;
  int                          exhaust_expected = 0;
  int                          exhaust_seen = 0;
  logic                        rate_10g = 1'b0;
  suite_e                      suites               [    TX_SAS];
  logic      [           63:0] expected_next_pn     [    TX_SAS];
  logic                        slot_used            [    TX_SAS];

  int                          rekey_at             [int]        [$];
  logic      [          255:0] rekey_key            [int]        [$];
  int                          rekey_suite          [int]        [$];
  logic      [           31:0] rekey_ssci           [int]        [$];
  logic      [           95:0] rekey_salt           [int]        [$];
  logic      [           63:0] rekey_pn             [int]        [$];

  logic      [KEY_SLOT_W+63:0] pending_init         [         $];
  logic      [          255:0] pending_keys         [         $];
  logic      [           31:0] pending_sscis        [         $];
  logic      [           95:0] pending_salts        [         $];
  suite_e                      pending_suites       [         $];

  // Time now, kept per cycle for the timestamp check
  ptp_time_t                   now = '0;
  logic      [     INCR_W-1:0] incr = INCR_NOMINAL;
  ptp_time_t                   now_history          [longint];
  bit                          near_second = 1'b0;
  int                          second_carries = 0;
  logic      [     INCR_W-1:0] incr_history         [longint];

  assign time_bus.now_ptp       = now;
  assign time_bus.now_incr      = incr;
  assign time_bus.now_flat      = '0;
  assign time_bus.ahead_ptp     = '0;
  assign time_bus.ahead_flat    = '0;
  assign time_bus.ahead_incr    = '0;
  assign time_bus.ahead_changed = 1'b0;
  assign time_bus.now_changed   = 1'b0;

  always @(posedge clk) begin
    logic [NS_W+FRAC_W:0] sum;
    sum = {1'b0, now.ns, now.frac} + (NS_W + FRAC_W + 1)'(incr);
    if (sum[NS_W+FRAC_W:FRAC_W] >= (NS_W + 1)'(NS_PER_SEC)) begin
      now.sec <= now.sec + 1'b1;
      now.ns  <= NS_W'(sum[NS_W+FRAC_W:FRAC_W] - (NS_W + 1)'(NS_PER_SEC));
    end else begin
      now.ns <= sum[NS_W+FRAC_W-1:FRAC_W];
    end
    now.frac <= sum[FRAC_W-1:0];

    // Move time now to just below a second boundary in every other cycle, so that SFD lane
    // offsets carry into the seconds. The clock stays monotonic.
    if (near_second && (cycle % 2) == 0) begin
      now.ns   <= NS_W'(NS_PER_SEC - 1 - longint'($urandom_range(1, 0)));
      now.frac <= FRAC_W'($urandom);
    end
  end

  always @(negedge clk) begin
    now_history[cycle]  = now;
    incr_history[cycle] = incr;
  end

  // Release and line schedule, driven on the falling edge
  typedef struct {
    logic [LINE_W-1:0] data;
    logic              first;
    logic              last;
  } line_t;

  line_t           line_at               [longint];
  tx_token_t       token_at              [longint];

  // Counter model, row n of the transmit memory is counter CNT_TX_FIRST + n
  longint unsigned counter_model         [CNT_TX_ROWS];
  bit              completions_on = 1'b0;
  int unsigned     completions = 0;

  function automatic void count_release(tx_token_t token);
    int sc_row;
    int sa_row;
    int wire_bytes;
    sc_row = CNT_TX_SC_BASE - CNT_TX_FIRST + CNT_TX_SC_STRIDE * token.sc;
    sa_row = CNT_TX_SA_BASE - CNT_TX_FIRST + CNT_TX_SA_STRIDE * (NUM_AN * token.sc + token.an);
    wire_bytes = token.frame_len + FCS_BYTES;
    if (token.macsec) begin
      wire_bytes += SECTAG_BYTES + ICV_BYTES + (token.include_sci ? SCI_BYTES : 0);
      if (token.confidentiality) begin
        counter_model[sa_row+CNT_OUT_PKTS_ENCRYPTED]++;
        counter_model[sc_row+CNT_OUT_OCTETS_ENCRYPTED] += token.frame_len - 12;
      end else begin
        counter_model[sa_row+CNT_OUT_PKTS_PROTECTED]++;
        counter_model[sc_row+CNT_OUT_OCTETS_PROTECTED] += token.frame_len - 12;
      end
    end else begin
      counter_model[CNT_OUT_PKTS_UNTAGGED-CNT_TX_FIRST]++;
    end
    counter_model[CNT_TX_FRAMES_OK-CNT_TX_FIRST]++;
    counter_model[CNT_TX_OCTETS_OK-CNT_TX_FIRST] += wire_bytes;
  endfunction

  // Completion records with random class and status, in bursts and alone
  always @(negedge clk) begin
    if (completions_on && (($urandom_range(0, 99) < 10) || (cycle % 2000 < 40))) begin
      tx_cpl.valid          <= 1'b1;
      tx_cpl.ready          <= $urandom_range(0, 3) != 0;
      tx_cpl.rec            <= '0;
      tx_cpl.rec.ring       <= 8'($urandom_range(0, NUM_CLASSES - 1));
      tx_cpl.rec.status     <= 8'($urandom_range(0, 7));
      tx_cpl.rec.desc_index <= 16'($urandom);
    end else begin
      tx_cpl.valid <= 1'b0;
      tx_cpl.ready <= $urandom_range(0, 1);
      tx_cpl.rec <= tx_cpl_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
    end
  end

  always @(posedge clk) begin
    if (tx_cpl.valid && tx_cpl.ready) begin
      counter_model[CNT_TX_CLASS_BASE-CNT_TX_FIRST+CNT_TX_CLASS_STRIDE*tx_cpl.rec.ring+tx_cpl.rec.status]++;
      completions++;
    end
  end

  // Read every transmit counter through the read port and compare
  task automatic check_counters();
    int unsigned mismatches;
    mismatches = 0;
    for (int n = 0; n < CNT_TX_ROWS; n++) begin
      int unsigned waited;
      @(negedge clk);
      cfg.cnt_tx_rd_en = 1'b1;
      cfg.cnt_rd_addr  = 12'(CNT_TX_FIRST + n);
      @(negedge clk);
      cfg.cnt_tx_rd_en = 1'b0;
      waited = 0;
      while (!cfg.cnt_tx_rd_valid) begin
        @(negedge clk);
        waited++;
        if (waited > 64) begin
          $fatal(1, "counter 0x%03h read got no answer", CNT_TX_FIRST + n);
        end
      end
      if (cfg.cnt_tx_rd_data != counter_model[n]) begin
        $error("counter 0x%03h reads %0d, expected %0d", CNT_TX_FIRST + n, cfg.cnt_tx_rd_data,
               counter_model[n]);
        errors++;
        mismatches++;
      end
    end
    $display("[%0d] %0d transmit counters read, %0d mismatches, %0d frames, %0d completions", cycle,
             CNT_TX_ROWS, mismatches, counter_model[CNT_TX_FRAMES_OK-CNT_TX_FIRST], completions);
  endtask

  always @(negedge clk) begin
    // Show the settings of each token in the tables of the cycle before its release, and garble
    // every SC and SA setting but the usability from the release cycle on, so that a SecY that
    // reads a table instead of the token builds a wrong frame
    if (scramble && token_at.exists(cycle) && token_at[cycle].macsec) begin
      tx_token_t token;
      token = token_at[cycle];
      cfg.tx_sc[token.sc] = tx_sc_t'($bits(tx_sc_t)'({$urandom, $urandom, $urandom}));
      cfg.tx_sc[token.sc].enable = 1'b1;
      if (cfg.tx_sc[token.sc].offset == conf_offset_e'(2'd3)) begin
        cfg.tx_sc[token.sc].offset = OFFSET_30;
      end
      cfg.tx_sa[{token.sc, token.an}].suite = suite_e'(~token.suite);
    end
    if (token_at.exists(cycle + 1) && token_at[cycle+1].macsec) begin
      tx_token_t token;
      token = token_at[cycle+1];
      cfg.tx_sc[token.sc] = sc_loaded[token.sc];
      cfg.tx_sc[token.sc].encoding_an = token.an;
      cfg.tx_sc[token.sc].include_sci = token.include_sci;
      cfg.tx_sa[{token.sc, token.an}].suite = token.suite;
    end
    if (token_at.exists(cycle)) begin
      release_bus.valid <= 1'b1;
      release_bus.token <= token_at[cycle];
    end else begin
      release_bus.valid <= 1'b0;
      release_bus.token <= '0;
    end
    if (line_at.exists(cycle)) begin
      tx_read.valid <= 1'b1;
      tx_read.data  <= line_at[cycle].data;
      tx_read.first <= line_at[cycle].first;
      tx_read.last  <= line_at[cycle].last;
    end else begin
      tx_read.valid <= 1'b0;
      tx_read.data  <= '0;
      tx_read.first <= 1'b0;
      tx_read.last  <= 1'b0;
    end
  end

  // Wire position of a start, counting word slots at 10 Gb/s
  int phase_offset = 0;

  function automatic logic slot_valid(longint at);
    int phase;
    phase = int'((at + longint'(phase_offset)) % 5);
    return !rate_10g || phase == 0 || phase == 2;
  endfunction

  function automatic longint slot_index(longint at);
    longint shifted;
    longint rem;
    if (!rate_10g) return at;
    shifted = at + longint'(phase_offset);
    rem     = shifted % 5;
    return 2 * (shifted / 5) + ((rem >= 2) ? 1 : 0);
  endfunction

  function automatic longint start_position(longint release_at, int lane4);
    return 8 * slot_index(release_at + TX_LATENCY) - (lane4 ? 4 : 0);
  endfunction

  // Reference CRC-32, bit serial
  function automatic logic [31:0] crc32(int offset, int length, ref logic [7:0] bytes[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < length; i++) begin
      crc ^= 32'(bytes[offset+i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // Expected SFD time from the definition
  function automatic ptp_time_t sfd_time(longint at, int lane);
    ptp_time_t              base;
    logic      [INCR_W-1:0] step;
    logic      [     127:0] total;
    logic      [     127:0] byte_time;
    ptp_time_t              result;
    base = now_history[at];
    step = incr_history[at];
    byte_time = rate_10g ? (128'(step) * 5) / 16 : 128'(step) / 8;
    total = ((128'(base.ns) << 32) | 128'(base.frac)) + 128'(lane) * byte_time;
    result.frac = total[31:0];
    result.ns = NS_W'((total >> 32) % NS_PER_SEC);
    result.sec = base.sec + SEC_W'((total >> 32) / NS_PER_SEC);
    return result;
  endfunction

  // Configuration and frame list
  task automatic load_vectors();
    int    fd;
    string keyword;
    int    code;
    fd = $fopen({vector_base, ".txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s.txt", vector_base);
    $readmemh({vector_base, ".memh"}, memory);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", keyword);
      if (code != 1) break;
      if (keyword == "#") begin
        string rest;
        void'($fgets(rest, fd));
      end else if (keyword == "rate") begin
        int value;
        void'($fscanf(fd, "%d", value));
        rate_10g = value[0];
      end else if (keyword == "sc") begin
        int number, end_station, scb, conf, offset;
        logic [63:0] sci;
        void'($fscanf(fd, "%d %h %d %d %d %d", number, sci, end_station, scb, conf, offset));
        cfg.tx_sc[number].enable          = 1'b1;
        cfg.tx_sc[number].encoding_an     = '0;
        cfg.tx_sc[number].include_sci     = 1'b0;
        cfg.tx_sc[number].end_station     = end_station[0];
        cfg.tx_sc[number].scb             = scb[0];
        cfg.tx_sc[number].confidentiality = conf[0];
        cfg.tx_sc[number].offset          = conf_offset_e'(offset);
        cfg.tx_sc[number].sci             = sci;
        sc_loaded[number]                 = cfg.tx_sc[number];
      end else if (keyword == "sa" || keyword == "resa") begin
        int slot, suite;
        logic [255:0] key;
        logic [ 31:0] ssci;
        logic [ 95:0] salt;
        logic [ 63:0] init_pn;
        void'($fscanf(fd, "%d %d %h %h %h %h", slot, suite, key, ssci, salt, init_pn));
        if (keyword == "resa") begin
          rekey_at[frame_count].push_back(slot);
          rekey_key[slot].push_back(key);
          rekey_suite[slot].push_back(suite);
          rekey_ssci[slot].push_back(ssci);
          rekey_salt[slot].push_back(salt);
          rekey_pn[slot].push_back(init_pn);
        end else begin
          install(slot, suite, key, ssci, salt, init_pn);
        end
      end else if (keyword == "frame") begin
        frame_t f;
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %h",
            f.sc,
            f.an,
            f.macsec,
            f.include_sci,
            f.lane4,
            f.length,
            f.gap,
            f.in_offset,
            f.out_offset,
            f.out_length,
            f.pn
        ));
        f.release_cycle     = -100;
        frames[frame_count] = f;
        frame_count++;
      end else if (keyword == "end") begin
        break;
      end
    end
    $fclose(fd);
    $display("[%0d] loaded %0d frames from %s, rate %s", cycle, frame_count, vector_base,
             rate_10g ? "10G" : "25G");
  endtask

  task automatic install(int slot, int suite, logic [255:0] key, logic [31:0] ssci,
                         logic [95:0] salt, logic [63:0] init_pn);
    pending_keys.push_back(key);
    pending_sscis.push_back(ssci);
    pending_salts.push_back(salt);
    pending_suites.push_back(suite_e'(suite));
    suites[slot]           = suite_e'(suite);
    slot_used[slot]        = 1'b1;
    expected_next_pn[slot] = init_pn;
    cfg.tx_sa[slot].in_use = 1'b1;
    cfg.tx_sa[slot].suite  = suite_e'(suite);
    pending_init.push_back({KEY_SLOT_W'(slot), init_pn});
  endtask

  // Install each key through the key store, then its nextPN
  task automatic flush_installs();
    while (pending_init.size() != 0) begin
      logic   [KEY_SLOT_W+63:0] entry;
      longint                   deadline;
      entry = pending_init.pop_front();
      @(negedge clk);
      while (!install_ready) @(negedge clk);
      install_valid = 1'b1;
      install_slot  = entry[KEY_SLOT_W+63:64];
      install_suite = pending_suites.pop_front();
      install_key   = pending_keys.pop_front();
      install_ssci  = pending_sscis.pop_front();
      install_salt  = pending_salts.pop_front();
      @(negedge clk);
      install_valid = 1'b0;
      deadline = cycle + 2000;
      while (!(install_done && install_done_slot == entry[KEY_SLOT_W+63:64])) begin
        if (cycle > deadline) $fatal(1, "key install of slot %0d did not finish", install_slot);
        @(negedge clk);
      end
      cfg.tx_pn_init    <= 1'b1;
      cfg.pn_init_slot  <= entry[KEY_SLOT_W+63:64];
      cfg.pn_init_value <= entry[63:0];
      @(negedge clk);
      cfg.tx_pn_init <= 1'b0;
      if (cfg.tx_sa_exhausted[entry[KEY_SLOT_W+63:64]] !== 1'b0) begin
        $error("slot %0d still exhausted after install", entry[KEY_SLOT_W+63:64]);
        errors++;
      end
    end
  endtask

  // Release every frame at the earliest position its predecessor allows
  task automatic run_releases();
    longint next_start = 0;
    longint at;
    for (int i = 0; i < frame_count; i++) begin
      frame_t    f;
      longint    wire_bytes;
      int        lines;
      tx_token_t token;
      if (rekey_at.exists(i)) begin
        // Let the frames of the old key leave before it is replaced
        at = cycle;
        while (frames_done < i) @(negedge clk);
        for (int k = 0; k < rekey_at[i].size(); k++) begin
          int slot;
          slot = rekey_at[i][k];
          install(slot, rekey_suite[slot].pop_front(), rekey_key[slot].pop_front(),
                  rekey_ssci[slot].pop_front(), rekey_salt[slot].pop_front(),
                  rekey_pn[slot].pop_front());
        end
        flush_installs();
        next_start = 0;
      end
      f    = frames[i];
      wire_bytes = longint'(PREAMBLE_BYTES + f.out_length + FCS_BYTES + GAP_BYTES + f.gap);
      at   = cycle + 4;
      while (!slot_valid(
          at + TX_LATENCY
      ) || start_position(
          at, f.lane4
      ) < next_start) begin
        at++;
      end
      next_start              = start_position(at, f.lane4) + wire_bytes;
      frames[i].release_cycle = at;
      token.class_id          = CLASS_W'(i % NUM_CLASSES);
      token.sc                = TX_SC_W'(f.sc);
      token.an                = AN_W'(f.an);
      token.macsec            = f.macsec[0];
      token.include_sci       = f.include_sci[0];
      token.lane4             = f.lane4[0];
      token.frame_len         = FRAME_LEN_W'(f.length);
      token.end_station       = sc_loaded[f.sc].end_station;
      token.scb               = sc_loaded[f.sc].scb;
      token.confidentiality   = sc_loaded[f.sc].confidentiality;
      token.offset            = sc_loaded[f.sc].offset;
      token.sci               = sc_loaded[f.sc].sci;
      token.suite             = suites[4*f.sc+f.an];
      token_at[at]            = token;
      count_release(token);
      lines = (f.length + LINE_BYTES - 1) / LINE_BYTES;
      for (int k = 0; k < lines; k++) begin
        line_t  line;
        longint line_cycle;
        line.data = '0;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (k * LINE_BYTES + b < f.length) begin
            line.data[8*b+:8] = memory[f.in_offset+k*LINE_BYTES+b];
          end else begin
            line.data[8*b+:8] = 8'($urandom);
          end
        end
        line.first = (k == 0);
        line.last  = (k == lines - 1);
        line_cycle = at + TXRD_LATENCY + longint'(k) * (rate_10g ? 10 : 4);
        if (line_at.exists(line_cycle)) begin
          $error("line streams of two frames meet in cycle %0d", line_cycle);
          errors++;
        end
        line_at[line_cycle] = line;
      end
      while (cycle < at) @(negedge clk);
    end
  endtask

  // PN returned one cycle after each release, and exhaustion
  always @(negedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < frame_count; i++) begin
        if (frames[i].release_cycle + 1 == cycle) begin
          check_pn(i);
        end
      end
      if (cfg.ev_pn_exhausted === 1'b1) begin
        exhaust_seen++;
      end
    end
  end

  task automatic check_pn(int i);
    frame_t f;
    int     slot;
    logic   last_pn;
    f    = frames[i];
    slot = 4 * f.sc + f.an;
    if (!f.macsec) begin
      if (release_bus.pn_valid !== 1'b0) begin
        $error("frame %0d: PN returned for a plain frame", i);
        errors++;
      end
      return;
    end
    if (release_bus.pn_valid !== 1'b1 || release_bus.pn !== f.pn) begin
      $error("frame %0d: PN %h valid %b, expected %h", i, release_bus.pn, release_bus.pn_valid,
             f.pn);
      errors++;
    end
    expected_next_pn[slot] = f.pn + 1;
    last_pn = suite_is_xpn(suites[slot]) ?
        (f.pn == 64'hFFFF_FFFF_FFFF_FFFF) : (f.pn == 64'hFFFF_FFFF);
    if (last_pn) begin
      exhaust_expected++;
      if (cfg.ev_pn_exhausted !== 1'b1 || cfg.tx_sa_exhausted[slot] !== 1'b1) begin
        $error("frame %0d: last PN of slot %0d did not exhaust the SA", i, slot);
        errors++;
      end else begin
        $display("[%0d] slot %0d exhausted after PN %h", cycle, slot, f.pn);
      end
    end else if (cfg.tx_sa_exhausted[slot] !== 1'b0) begin
      $error("frame %0d: slot %0d exhausted early", i, slot);
      errors++;
    end
  endtask

  // XGMII monitor
  typedef enum {
    MON_IDLE,
    MON_PREAMBLE,
    MON_DATA
  } monitor_state_e;

  monitor_state_e       monitor_state = MON_IDLE;
  int                   preamble_count;
  logic           [7:0] received                 [$];
  ptp_time_t            expected_ts              [$];

  always @(negedge clk) begin
    if (rst_n && xgmii_tx_valid) begin
      for (int lane = 0; lane < 8; lane++) begin
        logic [7:0] char;
        logic       is_ctrl;
        char    = xgmii_txd[8*lane+:8];
        is_ctrl = xgmii_txc[lane];
        unique case (monitor_state)
          MON_IDLE: begin
            if (is_ctrl && char == 8'hFB) begin
              if (lane != 0 && lane != 4) begin
                $error("[%0d] /S/ in lane %0d", cycle, lane);
                errors++;
              end
              monitor_state  = MON_PREAMBLE;
              preamble_count = 1;
            end else if (!(is_ctrl && char == 8'h07)) begin
              $error("[%0d] lane %0d carries %h ctrl %b between frames", cycle, lane, char,
                     is_ctrl);
              errors++;
            end
          end
          MON_PREAMBLE: begin
            if (preamble_count < 7) begin
              if (is_ctrl || char != 8'h55) begin
                $error("[%0d] bad preamble byte %h", cycle, char);
                errors++;
              end
              preamble_count++;
            end else begin
              if (is_ctrl || char != 8'hD5) begin
                $error("[%0d] bad SFD byte %h", cycle, char);
                errors++;
              end
              sfd_seen(lane);
              monitor_state = MON_DATA;
              received.delete();
            end
          end
          MON_DATA: begin
            if (is_ctrl) begin
              if (char != 8'hFD) begin
                $error("[%0d] frame ends with %h", cycle, char);
                errors++;
              end
              frame_seen();
              monitor_state = MON_IDLE;
            end else begin
              received.push_back(char);
            end
          end
          default: ;
        endcase
      end
    end
  end

  task automatic sfd_seen(int lane);
    frame_t f;
    if (frames_done >= frame_count) begin
      $error("[%0d] unexpected frame on the wire", cycle);
      errors++;
      return;
    end
    f = frames[frames_done];
    if (cycle != f.release_cycle + TX_LATENCY) begin
      $error("frame %0d: SFD word in cycle %0d, release %0d, latency %0d instead of %0d",
             frames_done, cycle, f.release_cycle, cycle - f.release_cycle, TX_LATENCY);
      errors++;
    end
    if (lane != (f.lane4 ? 3 : 7)) begin
      $error("frame %0d: SFD in lane %0d for a lane-%0d start", frames_done, lane, f.lane4 ? 4 : 0);
      errors++;
    end
    expected_ts.push_back(sfd_time(cycle, lane));
    if (expected_ts[$].sec != now_history[cycle].sec) second_carries++;
  endtask

  task automatic frame_seen();
    frame_t        f;
    logic   [31:0] fcs;
    logic   [31:0] expected_fcs;
    int            mismatches = 0;
    f = frames[frames_done];
    if (received.size() != f.out_length + FCS_BYTES) begin
      $error("frame %0d: %0d bytes on the wire, expected %0d", frames_done, received.size(),
             f.out_length + FCS_BYTES);
      errors++;
    end else begin
      expected_fcs = crc32(0, f.out_length, received);
      fcs = {
        received[f.out_length+3],
        received[f.out_length+2],
        received[f.out_length+1],
        received[f.out_length]
      };
      if (fcs !== expected_fcs) begin
        $error("frame %0d: FCS %h, expected %h", frames_done, fcs, expected_fcs);
        errors++;
      end
      for (int i = 0; i < f.out_length; i++) begin
        if (received[i] !== memory[f.out_offset+i]) begin
          if (mismatches < 8) begin
            $error("frame %0d byte %0d: %h, expected %h", frames_done, i, received[i],
                   memory[f.out_offset+i]);
          end
          mismatches++;
        end
      end
      if (mismatches != 0) errors++;
    end
    if ((frames_done % 16) == 0 || frames_done == frame_count - 1) begin
      $display("[%0d] frame %0d done: sc %0d an %0d macsec %0d sci %0d lane%0d len %0d", cycle,
               frames_done, f.sc, f.an, f.macsec, f.include_sci, f.lane4 ? 4 : 0, f.length);
    end
    frames_done++;
  endtask

  // SFD timestamps in wire order
  always @(negedge clk) begin
    if (rst_n && sfd.valid === 1'b1) begin
      ptp_time_t expected;
      if (expected_ts.size() == 0) begin
        $error("[%0d] timestamp without an SFD", cycle);
        errors++;
      end else begin
        expected = expected_ts.pop_front();
        if (sfd.timestamp !== expected) begin
          $error("[%0d] timestamp %0d.%09d+%h, expected %0d.%09d+%h", cycle, sfd.timestamp.sec,
                 sfd.timestamp.ns, sfd.timestamp.frac, expected.sec, expected.ns, expected.frac);
          errors++;
        end
        timestamps_done++;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d of %0d frames after %0d cycles", frames_done, frame_count, cycle);
    end
  end

  initial begin
    if (!$value$plusargs("name=%s", test_name)) test_name = "secy_tx";
    if (!$value$plusargs("vectors=%s", vector_base)) begin
      $fatal(1, "+vectors=<path without extension> is required");
    end
    begin
      int ppb;
      if ($value$plusargs("ppb=%d", ppb)) begin
        incr = INCR_W'(longint'(INCR_NOMINAL) + longint'(INCR_NOMINAL) * ppb / 1_000_000_000);
      end
    end
    void'($value$plusargs("near_second=%d", near_second));
    void'($value$plusargs("scramble=%d", scramble));
    now.sec           = 48'd7;
    now.ns            = START_NS;
    now.frac          = $urandom;

    release_bus.valid = 1'b0;
    release_bus.token = '0;
    tx_read.valid     = 1'b0;
    cfg.rate_10g      = 1'b0;
    cfg.tx_clear      = 1'b0;
    cfg.tx_pn_init    = 1'b0;
    cfg.pn_init_slot  = '0;
    cfg.pn_init_value = '0;
    cfg.pn_rd_slot    = '0;
    for (int i = 0; i < TX_SCS; i++) begin
      cfg.tx_sc[i] = '0;
      sc_loaded[i] = '0;
    end
    cfg.sweep_busy   = 1'b1;
    cfg.cnt_tx_rd_en = 1'b0;
    cfg.cnt_rd_addr  = '0;
    tx_cpl.valid     = 1'b0;
    tx_cpl.ready     = 1'b0;
    tx_cpl.rec       = '0;
    for (int n = 0; n < CNT_TX_ROWS; n++) counter_model[n] = 0;
    for (int i = 0; i < TX_SAS; i++) begin
      cfg.tx_sa[i] = '0;
      slot_used[i] = 1'b0;
      suites[i]    = SUITE_GCM_AES_128;
    end

    load_vectors();
    cfg.rate_10g = rate_10g;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // Counter sweep as the register block runs it
    repeat (1024) @(negedge clk);
    cfg.sweep_busy = 1'b0;
    completions_on = 1'b1;
    @(negedge clk);
    phase_offset = (int'(pace.phase) - int'(cycle % 5) + 5) % 5;
    flush_installs();
    $display("[%0d] %s: releasing %0d frames, TX_LATENCY %0d", cycle, test_name, frame_count,
             TX_LATENCY);
    run_releases();
    while (frames_done < frame_count || timestamps_done < frame_count) @(negedge clk);
    completions_on = 1'b0;
    repeat (20) @(negedge clk);
    check_counters();

    // nextPN read back for every installed slot
    for (int slot = 0; slot < TX_SAS; slot++) begin
      if (slot_used[slot]) begin
        cfg.pn_rd_slot = KEY_SLOT_W'(slot);
        #0.1;
        if (cfg.tx_pn_rd_data !== expected_next_pn[slot]) begin
          $error("slot %0d nextPN %h, expected %h", slot, cfg.tx_pn_rd_data,
                 expected_next_pn[slot]);
          errors++;
        end
      end
    end
    if (exhaust_seen != exhaust_expected) begin
      $error("%0d exhaustion events, expected %0d", exhaust_seen, exhaust_expected);
      errors++;
    end
    if (cfg.txmac_idle !== 1'b1) begin
      $error("ul_txmac not idle after the last frame");
      errors++;
    end
    if (near_second) begin
      $display("%0d timestamps carried into the seconds", second_carries);
      if (second_carries == 0) begin
        $error("no timestamp carried into the seconds");
        errors++;
      end
    end
    $display("[%0d] %0d frames and %0d timestamps checked, %0d exhaustion events, %0d errors",
             cycle, frames_done, timestamps_done, exhaust_seen, errors);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED %s", test_name);
    end
    $finish;
  end

endmodule
