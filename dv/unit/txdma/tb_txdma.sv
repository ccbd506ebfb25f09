// TX DMA unit testbench

`timescale 1ns / 1ps

module tb_txdma;
  import ul_pkg::*;

  localparam realtime CLK_PERIOD = 2.56ns;
  localparam int unsigned WATCHDOG_IDLE = 100000;
  localparam longint unsigned RING_REGION = 64'h10_0000_0000;
  localparam longint unsigned ARENA_REGION = 64'h20_0000_0000;
  localparam longint unsigned CPL_REGION = 64'h30_0000_0000;
  localparam longint unsigned ARENA_BYTES = 4 * 1024 * 1024;
  localparam int unsigned LINE_LIMIT = 8;
  localparam int unsigned BLOCK_BYTES = 256;

  // Expected frame
  class expected_frame;
    int unsigned            ring;
    int unsigned            index;
    byte unsigned           bytes       [$];
    tx_status_e             status;
    logic            [15:0] cookie;
    logic            [ 7:0] sc;
    logic                   macsec;
    logic                   launch;
    logic            [63:0] launch_ns;
    logic            [31:0] launch_frac;
    longint unsigned        error_lines [$];
    string                  layout;
    int unsigned            rsv_pages;
    bit                     rsv_timed;
  endclass

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle;

  always #(CLK_PERIOD / 2) clk = !clk;

  ul_cfg_if cfg ();
  ul_axi_if #(.ID_W(DMA_ID_W)) axi ();
  ul_page_if page ();
  ul_txcpl_if tx_cpl ();

  ul_txdma u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.txdma),
      .axi   (axi.manager),
      .page  (page.dma),
      .tx_cpl(tx_cpl.dma)
  );

  // Test knobs
  string                   test_name;
  string                   report_name;
  int unsigned             frame_total;
  int unsigned             lat_min;
  int unsigned             lat_max;
  int unsigned             ar_stall_pct;
  int unsigned             aw_stall_pct;
  int unsigned             w_stall_pct;
  int unsigned             r_gap_pct;
  int unsigned             wr_stall_pct;
  int unsigned             fr_stall_pct;
  int unsigned             rsv_stall_pct;
  bit                      last_stall;
  int unsigned             last_stall_cycles;
  bit                      rsv_block_windows;
  logic            [  7:0] ring_mask;
  int unsigned             ring_size_cfg;
  int unsigned             inline_pct;
  int unsigned             len_min;
  int unsigned             len_max;
  int unsigned             bad_pct;
  int unsigned             data_err_pct;
  int unsigned             desc_err_pct;
  int unsigned             cpl_pct;
  int unsigned             cpl_size_cfg;
  int unsigned             cpl_head_delay;
  int unsigned             coalesce_cfg;
  int unsigned             soft_resets;
  bit                      measure;
  bit                      enable_toggle;
  int unsigned             b_err_pct;
  real                     rate_target;
  bit                      line_sink;
  logic            [  7:0] inline_rings;
  int unsigned             inline_share;
  int unsigned             inline_len;
  logic            [  7:0] mixed_rings;
  logic            [  7:0] hold_mask;
  int unsigned             hold_from;
  int unsigned             hold_until;
  int unsigned             hold_cycles;
  bit                      rate_check;
  bit                      block_frames;
  int unsigned             blocks_max;
  bit                      hold_open;
  int unsigned             launch_pct;
  logic            [  7:0] launch_rings;
  int unsigned             sink_sci_bytes;
  bit                      directed;

  // Memory and error marks
  bit              [127:0] mem                 [longint unsigned];
  bit                      bad_line            [longint unsigned];

  // Software state
  int unsigned             sw_tail             [NUM_CLASSES];
  longint unsigned         arena_ptr           [NUM_CLASSES];
  expected_frame           pending             [NUM_CLASSES]      [$];
  int unsigned             posted;
  int unsigned             received;
  int unsigned             received_ok;
  int unsigned             received_bytes;
  longint unsigned         wire_bytes;
  longint unsigned         first_fr_cycle;
  longint unsigned         last_fr_cycle;
  longint unsigned         last_progress;
  bit                      producer_pause;
  bit                      producer_done;
  int unsigned             bad_kind_seen       [         10];
  bit                      pool_full;
  bit                      cpl_resize;
  int unsigned             cpl_resizes;
  int unsigned             cpl_resizes_offered;

  // Completion state
  tx_cpl_t                 cpl_expected        [          $];
  int unsigned             cpl_sent;
  int unsigned             cpl_checked;
  int unsigned             sw_cpl_head;
  int unsigned             ring_full_events;
  int unsigned             cpl_events;
  bit                      cpl_enable;

  // AXI statistics
  int unsigned             ar_count;
  int unsigned             aw_count;
  int unsigned             error_bursts;
  int unsigned             bus_error_events;

  // Delivery window of the block stream
  bit                      delivery_open;
  longint unsigned         delivery_start;
  longint unsigned         delivery_end;
  longint unsigned         delivery_wire;
  longint unsigned         delivery_frames;
  longint unsigned         delivery_cycles;
  longint unsigned         delivery_id_sum;
  longint unsigned         delivery_desc_reads;
  longint unsigned         delivery_data_reads;
  longint unsigned         delivery_read_beats;
  longint unsigned         delivery_retired;
  longint unsigned         delivery_hold_sum;

  // Count every failure so the run never reports a pass after one
  int unsigned             errors;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Byte access to the sparse memory
  function automatic void mem_write_byte(longint unsigned addr, byte unsigned value);
    longint unsigned line = addr >> 4;
    bit [127:0] word = mem.exists(line) ? mem[line] : '0;
    word[8*(addr%16)+:8] = value;
    mem[line] = word;
  endfunction

  function automatic byte unsigned mem_read_byte(longint unsigned addr);
    longint unsigned line = addr >> 4;
    bit [127:0] word = mem.exists(line) ? mem[line] : '0;
    return word[8*(addr%16)+:8];
  endfunction

  // Choose the test
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "inline";
    if (!$value$plusargs("test_name=%s", report_name)) report_name = test_name;
    if (!$value$plusargs("frames=%d", frame_total)) frame_total = 400;
    lat_min = 78;
    lat_max = 390;
    ar_stall_pct = 20;
    aw_stall_pct = 20;
    w_stall_pct = 20;
    r_gap_pct = 10;
    wr_stall_pct = 30;
    fr_stall_pct = 20;
    rsv_stall_pct = 10;
    last_stall = 1'b0;
    last_stall_cycles = 0;
    rsv_block_windows = 1'b0;
    ring_mask = 8'h01;
    ring_size_cfg = 64;
    inline_pct = 0;
    len_min = FRAME_MIN;
    len_max = FRAME_MAX;
    bad_pct = 0;
    data_err_pct = 0;
    desc_err_pct = 0;
    cpl_pct = 5;
    cpl_size_cfg = 64;
    cpl_head_delay = 0;
    coalesce_cfg = 16;
    soft_resets = 0;
    measure = 1'b0;
    enable_toggle = 1'b0;
    b_err_pct = 0;
    rate_target = 0.0;
    line_sink = 1'b0;
    inline_rings = '0;
    inline_share = 0;
    inline_len = 64;
    mixed_rings = '0;
    hold_mask = '0;
    hold_from = 0;
    hold_until = 0;
    hold_cycles = 0;
    rate_check = 1'b1;
    block_frames = 1'b0;
    blocks_max = 7;
    hold_open = 1'b0;
    launch_pct = 40;
    launch_rings = '1;
    sink_sci_bytes = SCI_BYTES;
    directed = 1'b0;
    pool_full = 1'b0;
    cpl_resize = 1'b0;
    case (test_name)
      "inline": begin
        inline_pct = 100;
        len_max = INLINE_MAX;
      end
      "gather": begin
        inline_pct = 0;
      end
      "wrap": begin
        inline_pct = 50;
        ring_size_cfg = 7;
        cpl_size_cfg = 5;
        ring_mask = 8'h05;
      end
      "all_rings": begin
        inline_pct = 40;
        ring_mask = 8'hFF;
        ring_size_cfg = 24;
      end
      "malformed": begin
        inline_pct = 40;
        bad_pct = 35;
        ring_mask = 8'h93;
      end
      "malformed_pool_full": begin
        inline_pct = 0;
        len_min = 1500;
        len_max = 1500;
        bad_pct = 100;
        ring_mask = 8'h2C;
        pool_full = 1'b1;
      end
      "cpl_resize": begin
        inline_pct = 40;
        ring_mask = 8'h0F;
        cpl_pct = 3;
        cpl_size_cfg = 9;
        cpl_resize = 1'b1;
      end
      "bus_error": begin
        inline_pct = 40;
        data_err_pct = 10;
        desc_err_pct = 10;
        ring_mask = 8'h31;
        b_err_pct = 5;
      end
      "page_full": begin
        inline_pct = 30;
        rsv_block_windows = 1'b1;
        ring_mask = 8'h0F;
      end
      "cpl_full": begin
        inline_pct = 50;
        cpl_pct = 60;
        cpl_size_cfg = 16;
        cpl_head_delay = 400;
      end
      "last_stall": begin
        inline_pct = 40;
        last_stall = 1'b1;
        last_stall_cycles = 6;
        ring_mask = 8'h03;
        cpl_pct = 20;
      end
      "enable": begin
        inline_pct = 40;
        ring_mask = 8'h55;
        enable_toggle = 1'b1;
      end
      "soft_reset": begin
        inline_pct = 40;
        ring_mask = 8'hC3;
        soft_resets = 3;
        cpl_pct = 20;
      end
      "rate_inline": begin
        inline_pct = 100;
        len_min = 64;
        len_max = 64;
        ring_size_cfg = 1024;
        ar_stall_pct = 0;
        aw_stall_pct = 0;
        w_stall_pct = 0;
        r_gap_pct = 0;
        wr_stall_pct = 25;
        fr_stall_pct = 0;
        rsv_stall_pct = 0;
        cpl_pct = 0;
        measure = 1'b1;
        rate_target = 25.0e9 / (8.0 * (64 + 4 + 24 + 20));
      end
      "rate_random": begin
        inline_pct = 0;
        len_min = 64;
        len_max = 2000 - FCS_BYTES;
        ring_size_cfg = 256;
        ar_stall_pct = 0;
        aw_stall_pct = 0;
        w_stall_pct = 0;
        r_gap_pct = 0;
        wr_stall_pct = 25;
        fr_stall_pct = 0;
        rsv_stall_pct = 0;
        cpl_pct = 0;
        measure = 1'b1;
      end
      "rate_blocks": begin
        // Every read is a full 256-byte burst that holds its ID for at least 391 + 16 cycles
        // (1.04 us), so 16 IDs carry 31.4 Gb/s. A frame of k blocks needs k reads plus a quarter
        // of a descriptor block for 256k + 48 wire bytes, which leaves 29.9 Gb/s of wire time at
        // k = 1 and more for longer frames.
        block_frames = 1'b1;
        inline_pct = 0;
        ring_size_cfg = 1024;
        lat_min = 391;
        lat_max = 391;
        ar_stall_pct = 0;
        aw_stall_pct = 0;
        w_stall_pct = 0;
        r_gap_pct = 0;
        wr_stall_pct = 0;
        fr_stall_pct = 0;
        rsv_stall_pct = 0;
        cpl_pct = 0;
        measure = 1'b1;
      end
      "rate_mixed": begin
        line_sink = 1'b1;
        ring_mask = 8'hFF;
        inline_rings = 8'h0F;
        inline_share = 70;
        len_min = 64;
        len_max = 2000 - FCS_BYTES;
        ring_size_cfg = 64;
        ar_stall_pct = 0;
        aw_stall_pct = 0;
        w_stall_pct = 0;
        r_gap_pct = 0;
        wr_stall_pct = 25;
        fr_stall_pct = 0;
        rsv_stall_pct = 0;
        cpl_pct = 0;
        measure = 1'b1;
      end
      "isolate", "isolate_release", "isolate_reset", "isolate_errors", "all_full": begin
        // Class 6 is held by a stalled consumer while classes 0 to 5 stream
        line_sink = 1'b1;
        ring_mask = 8'h7F;
        inline_rings = 8'h0F;
        mixed_rings = 8'h40;
        inline_share = 60;
        len_min = 64;
        len_max = 2000 - FCS_BYTES;
        ring_size_cfg = 64;
        ar_stall_pct = 0;
        aw_stall_pct = 0;
        w_stall_pct = 0;
        r_gap_pct = 0;
        wr_stall_pct = 25;
        fr_stall_pct = 0;
        rsv_stall_pct = 0;
        cpl_pct = 0;
        measure = 1'b1;
        hold_mask = 8'h40;
        hold_from = 0;
        hold_until = frame_total;
        if (test_name == "isolate_release") hold_until = frame_total / 2;
        if (test_name == "isolate_reset") begin
          soft_resets = 2;
          cpl_pct = 10;
        end
        if (test_name == "isolate_errors") begin
          // Error records take a record and give back their pages. Their reads take DMA time
          // but no wire time, so the line rate is reported and not checked.
          rate_check = 1'b0;
          bad_pct = 8;
          data_err_pct = 4;
          desc_err_pct = 4;
          hold_until = frame_total / 2;
        end
        if (test_name == "all_full") begin
          // Every class is held for a while, then all are let go
          ring_mask = 8'hFF;
          inline_rings = 8'h00;
          mixed_rings = 8'hFF;
          hold_mask = 8'hFF;
          hold_from = frame_total / 4;
          hold_until = frame_total;
          hold_cycles = 20000;
          rate_check = 1'b0;
        end
      end
      "full_class_blocks": begin
        // Class 7 is kept back with 64 one-page untimed frames, which the share of an
        // unscheduled class admits (8 own and 56 pool pages). A held class would run out of its
        // 16 pages first, and a timed one or one with CTRL.LAUNCH, CTRL.QBV or CTRL.CBS of its
        // pool share, and be refused rather than lack a record. No ring has CTRL.LAUNCH.
        // Ring 0 streams 64-byte inline frames, timed at 112 wire bytes each.
        line_sink = 1'b1;
        ring_mask = 8'h81;
        inline_rings = 8'h81;
        inline_len = 64;
        ring_size_cfg = 1024;
        ar_stall_pct = 0;
        aw_stall_pct = 0;
        w_stall_pct = 0;
        r_gap_pct = 0;
        wr_stall_pct = 25;
        fr_stall_pct = 0;
        rsv_stall_pct = 0;
        cpl_pct = 0;
        measure = 1'b1;
        hold_mask = 8'h80;
        hold_open = 1'b1;
        hold_from = 0;
        hold_until = frame_total;
        sink_sci_bytes = 0;
        launch_pct = 0;
        launch_rings = '0;
      end
      "deferred_disable", "deferred_errors": begin
        directed  = 1'b1;
        ring_mask = 8'h07;
        cpl_pct   = 0;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("inline_share=%d", inline_share));
    void'($value$plusargs("blocks_max=%d", blocks_max));
    if ((blocks_max < 1) || (BLOCK_BYTES * blocks_max > FRAME_MAX)) begin
      $fatal(1, "blocks_max %0d outside 1 to %0d", blocks_max, FRAME_MAX / BLOCK_BYTES);
    end
    $display("[tb_txdma] test %s, %0d frames, read latency %0d to %0d cycles", test_name,
             frame_total, lat_min, lat_max);
  end

  // Clock count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !producer_pause && (cycle - last_progress > WATCHDOG_IDLE)) begin
      $fatal(1, "watchdog: no progress for %0d cycles (posted %0d received %0d)", WATCHDOG_IDLE,
             posted, received);
    end
  end

  // ------------------------------------------------------------------
  // AXI read subordinate
  // ------------------------------------------------------------------
  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     beat;
    longint unsigned ready_at;
    longint unsigned issued;
    int unsigned     stall;
    bit              failed;
  } read_job_t;

  read_job_t          read_jobs [$];
  bit          [15:0] read_busy;
  int                 r_job;
  int unsigned        ar_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.ar_ready <= 1'b0;
      axi.r_valid <= 1'b0;
      axi.r_id <= '0;
      axi.r_data <= '0;
      axi.r_resp <= '0;
      axi.r_last <= 1'b0;
      read_jobs.delete();
      read_busy = '0;
      r_job = -1;
      ar_hold = 0;
    end else begin
      // Accept an address
      if (axi.ar_valid && axi.ar_ready) begin
        read_job_t job;
        longint unsigned last_addr;
        job.id = axi.ar_id;
        job.addr = axi.ar_addr;
        job.beats = axi.ar_len + 1;
        job.beat = 0;
        job.ready_at = cycle + rand_range(lat_min, lat_max);
        job.issued = cycle;
        job.stall = last_stall ? last_stall_cycles : 0;
        job.failed = 1'b0;
        last_addr = job.addr + 16 * job.beats - 1;
        if (job.id >= TX_READ_IDS) fail($sformatf("AR ID %0d outside the TX read range", job.id));
        if (read_busy[job.id]) fail($sformatf("AR ID %0d reused while outstanding", job.id));
        if (job.beats > AXI_MAX_BEATS) fail($sformatf("AR burst of %0d beats", job.beats));
        if ((job.addr >> 12) != (last_addr >> 12))
          fail($sformatf("AR at %h crosses 4 KB", job.addr));
        if (job.addr % 16 != 0) fail($sformatf("AR at %h not beat aligned", job.addr));
        read_busy[job.id] = 1'b1;
        read_jobs.push_back(job);
        ar_count++;
        if (delivery_open) begin
          if (job.addr < ARENA_REGION) delivery_desc_reads++;
          else delivery_data_reads++;
          delivery_read_beats += job.beats;
        end
        ar_hold = last_stall ? last_stall_cycles : 0;
      end
      if (ar_hold != 0) begin
        axi.ar_ready <= 1'b0;
        ar_hold--;
      end else begin
        axi.ar_ready <= !chance(ar_stall_pct);
      end

      // Retire the beat just taken
      if (axi.r_valid && axi.r_ready) begin
        read_jobs[r_job].beat++;
        if (axi.r_last) begin
          if (read_jobs[r_job].failed) error_bursts++;
          if (delivery_open) begin
            delivery_hold_sum += cycle - read_jobs[r_job].issued;
            delivery_retired++;
          end
          read_busy[read_jobs[r_job].id] = 1'b0;
          read_jobs.delete(r_job);
        end
      end else if (axi.r_valid) begin
        fail($sformatf("r_ready low"));
      end
      axi.r_valid <= 1'b0;
      axi.r_last  <= 1'b0;
      r_job = -1;
      if (delivery_open) begin
        delivery_cycles++;
        delivery_id_sum += $countones(read_busy);
      end

      // Pick any ready burst and send its next beat
      if (!chance(r_gap_pct)) begin
        int candidates[$];
        candidates.delete();
        foreach (read_jobs[j]) begin
          if (read_jobs[j].ready_at <= cycle) begin
            if ((read_jobs[j].beat + 1 == read_jobs[j].beats) && (read_jobs[j].stall != 0)) begin
              read_jobs[j].stall--;
            end else begin
              candidates.push_back(j);
            end
          end
        end
        if (candidates.size() != 0) begin
          automatic int pick = candidates[$urandom%candidates.size()];
          automatic longint unsigned line = (read_jobs[pick].addr >> 4) + read_jobs[pick].beat;
          automatic bit failing = bad_line.exists(line);
          r_job = pick;
          axi.r_valid <= 1'b1;
          axi.r_id <= DMA_ID_W'(read_jobs[pick].id);
          axi.r_data <= mem.exists(line) ? mem[line] : {4{32'hDEAD_BEEF}};
          axi.r_resp <= failing ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          axi.r_last <= (read_jobs[pick].beat + 1 == read_jobs[pick].beats);
          if (failing) read_jobs[pick].failed = 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // AXI write subordinate
  // ------------------------------------------------------------------
  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     beat;
  } write_job_t;

  typedef struct {
    int unsigned     id;
    longint unsigned ready_at;
  } write_resp_t;

  write_job_t         write_jobs [$];
  write_resp_t        write_resps[$];
  bit          [31:0] write_busy;
  int                 b_pick;
  int unsigned        aw_hold;
  int unsigned        w_hold;
  bit                 w_stalled;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.aw_ready <= 1'b0;
      axi.w_ready <= 1'b0;
      axi.b_valid <= 1'b0;
      axi.b_id <= '0;
      axi.b_resp <= '0;
      write_jobs.delete();
      write_resps.delete();
      write_busy = '0;
      b_pick = -1;
      aw_hold = 0;
      w_hold = 0;
      w_stalled = 1'b0;
    end else begin
      if (axi.aw_valid && axi.aw_ready) begin
        write_job_t job;
        longint unsigned last_addr;
        job.id = axi.aw_id;
        job.addr = axi.aw_addr;
        job.beats = axi.aw_len + 1;
        job.beat = 0;
        last_addr = job.addr + 16 * job.beats - 1;
        if (job.id < 16) fail($sformatf("AW ID %0d outside the completion range", job.id));
        if (write_busy[job.id]) fail($sformatf("AW ID %0d reused while outstanding", job.id));
        if (job.beats > AXI_MAX_BEATS) fail($sformatf("AW burst of %0d beats", job.beats));
        if ((job.addr >> 12) != (last_addr >> 12))
          fail($sformatf("AW at %h crosses 4 KB", job.addr));
        if ((job.addr < cfg.txc_base) || (last_addr >= cfg.txc_base + 32 * cpl_size_cfg))
          fail($sformatf(
               "AW at %h outside the completion ring of %0d records", job.addr, cpl_size_cfg));
        write_busy[job.id] = 1'b1;
        write_jobs.push_back(job);
        aw_count++;
        aw_hold = last_stall ? last_stall_cycles : 0;
      end
      if (aw_hold != 0) begin
        axi.aw_ready <= 1'b0;
        aw_hold--;
      end else begin
        axi.aw_ready <= !chance(aw_stall_pct);
      end

      if (axi.w_valid && axi.w_ready) begin
        if (write_jobs.size() == 0) begin
          fail($sformatf("W beat without a burst"));
        end else begin
          automatic longint unsigned line = (write_jobs[0].addr >> 4) + write_jobs[0].beat;
          if (axi.w_strb != '1) fail($sformatf("partial write strobe"));
          mem[line] = axi.w_data;
          write_jobs[0].beat++;
          if (axi.w_last != (write_jobs[0].beat == write_jobs[0].beats)) begin
            fail($sformatf(
                 "w_last wrong at beat %0d of %0d", write_jobs[0].beat, write_jobs[0].beats));
          end
          if (write_jobs[0].beat == write_jobs[0].beats) begin
            write_resp_t resp;
            resp.id = write_jobs[0].id;
            resp.ready_at = cycle + rand_range(lat_min / 2, lat_max / 2);
            write_resps.push_back(resp);
            write_jobs.pop_front();
          end
        end
      end
      if (axi.w_valid && axi.w_ready) w_stalled = 1'b0;
      if (!w_stalled && last_stall && axi.w_valid && axi.w_last) begin
        w_hold = last_stall_cycles;
        w_stalled = 1'b1;
      end
      if (w_hold != 0) begin
        axi.w_ready <= 1'b0;
        w_hold--;
      end else begin
        axi.w_ready <= !chance(w_stall_pct);
      end

      if (axi.b_valid && axi.b_ready) begin
        write_busy[write_resps[b_pick].id] = 1'b0;
        write_resps.delete(b_pick);
        axi.b_valid <= 1'b0;
        b_pick = -1;
      end
      if (b_pick < 0) begin
        int candidates[$];
        candidates.delete();
        foreach (write_resps[j]) begin
          if (write_resps[j].ready_at <= cycle) candidates.push_back(j);
        end
        if (candidates.size() != 0) begin
          b_pick = candidates[$urandom%candidates.size()];
          axi.b_valid <= 1'b1;
          axi.b_id <= DMA_ID_W'(write_resps[b_pick].id);
          if (chance(b_err_pct)) begin
            axi.b_resp <= AXI_RESP_SLVERR;
            error_bursts++;
          end else begin
            axi.b_resp <= AXI_RESP_OKAY;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Page store model
  // ------------------------------------------------------------------
  // Admissions per class, since frames of different classes may be written out of order
  int unsigned              rsv_pages_q      [NUM_CLASSES] [$];
  bit                       rsv_timed_q      [NUM_CLASSES] [$];
  logic        [LINE_W-1:0] lines            [          $];
  int                       line_class;
  int unsigned              rsv_window;
  int unsigned              wr_hold;
  bit                       wr_stalled;
  logic                     rsv_ready_random;
  logic                     wr_ready_random;
  logic                     fr_ready_random;
  logic                     sink_fits;
  logic        [       7:0] window_hint_mask;

  // Take the readies from the line-rate sink when it is on
  // A full pool, with every class holding its own pages, admits only frames of 0 pages
  assign page.rsv_ready = line_sink ? (page.rsv_valid && sink_fits)
                        : pool_full ? (page.rsv_valid && (page.rsv_pages == '0))
                        : rsv_ready_random;
  assign page.wr_ready = wr_ready_random;
  assign page.fr_ready = line_sink ? 1'b1 : fr_ready_random;

  function automatic int unsigned expected_lines(int unsigned ring);
    if (pending[ring].size() == 0) return 0;
    if (pending[ring][0].status != TX_ST_OK) return 0;
    return (pending[ring][0].bytes.size() + LINE_BYTES - 1) / LINE_BYTES;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rsv_ready_random <= 1'b0;
      wr_ready_random  <= 1'b0;
      fr_ready_random  <= 1'b0;
      foreach (rsv_pages_q[c]) rsv_pages_q[c].delete();
      foreach (rsv_timed_q[c]) rsv_timed_q[c].delete();
      lines.delete();
      line_class = -1;
      rsv_window = 0;
      wr_hold = 0;
      wr_stalled = 1'b0;
    end else if (cfg.tx_clear) begin
      // Drop what the page store held, as the DUT does in this cycle
      for (int r = 0; r < NUM_CLASSES; r++) begin
        foreach (pending[r][i]) begin
          foreach (pending[r][i].error_lines[k]) bad_line.delete(pending[r][i].error_lines[k]);
        end
        pending[r].delete();
      end
      foreach (rsv_pages_q[c]) rsv_pages_q[c].delete();
      foreach (rsv_timed_q[c]) rsv_timed_q[c].delete();
      lines.delete();
    end else begin
      // Admissions
      if (page.rsv_valid && page.rsv_ready) begin
        if (page.rsv_pages > FRAME_PAGES_MAX) begin
          fail($sformatf("admission with %0d pages", page.rsv_pages));
        end
        rsv_pages_q[page.rsv_class].push_back(page.rsv_pages);
        rsv_timed_q[page.rsv_class].push_back(page.rsv_timed);
      end
      if (rsv_block_windows && (rsv_window == 0) && chance(1)) begin
        rsv_window = rand_range(500, 3000);
        window_hint_mask <= 8'($urandom);
      end
      if (rsv_window != 0) begin
        rsv_window--;
        rsv_ready_random <= 1'b0;
      end else begin
        rsv_ready_random <= !chance(rsv_stall_pct);
      end

      // Lines
      if (page.wr_valid && page.wr_ready) begin
        if (rsv_pages_q[page.wr_class].size() == 0) fail($sformatf("line without a reservation"));
        if (lines.size() == 0) line_class = page.wr_class;
        else if (line_class != int'(page.wr_class))
          fail($sformatf("lines of two classes interleaved"));
        lines.push_back(page.wr_data);
        if ((rsv_pages_q[page.wr_class].size() != 0)
            && (lines.size() > rsv_pages_q[page.wr_class][0] * LINE_LIMIT)) begin
          fail($sformatf("more lines than reserved pages hold"));
        end
      end
      if (page.wr_valid && page.wr_ready) wr_stalled = 1'b0;
      if (!wr_stalled && last_stall && page.wr_valid && (lines.size() + 1 == expected_lines(
              page.wr_class
          ))) begin
        wr_hold = last_stall_cycles;
        wr_stalled = 1'b1;
      end
      if (wr_hold != 0) begin
        wr_ready_random <= 1'b0;
        wr_hold--;
      end else begin
        wr_ready_random <= !chance(wr_stall_pct);
      end

      // Frames
      if (page.fr_valid && page.fr_ready) begin
        check_frame(page.fr_class, page.fr, page.fr_rsv_pages);
      end
      fr_ready_random <= !chance(fr_stall_pct);
    end
  end

  task automatic check_frame(input int unsigned ring, input tx_frame_t fr,
                             input int unsigned fr_pages);
    expected_frame exp;
    last_progress = cycle;
    if (pending[ring].size() == 0) begin
      fail($sformatf("frame on class %0d with nothing expected", ring));
      return;
    end
    exp = pending[ring].pop_front();
    if (fr.status != exp.status) begin
      fail($sformatf(
           "class %0d index %0d: status %0d, expected %0d", ring, exp.index, fr.status, exp.status
           ));
    end
    if (fr.desc_index != exp.index[RING_IDX_W-1:0]) begin
      fail($sformatf("class %0d: desc_index %0d, expected %0d", ring, fr.desc_index, exp.index));
    end
    if (fr.cookie != exp.cookie) begin
      fail($sformatf(
           "class %0d index %0d: cookie %h, expected %h", ring, exp.index, fr.cookie, exp.cookie));
    end
    if (exp.status == TX_ST_OK) begin
      int unsigned count = (exp.bytes.size() + LINE_BYTES - 1) / LINE_BYTES;
      if (fr.frame_len != exp.bytes.size()) begin
        fail($sformatf(
             "class %0d index %0d: frame_len %0d, expected %0d",
             ring,
             exp.index,
             fr.frame_len,
             exp.bytes.size()
             ));
      end
      if ((fr.sc != exp.sc) || (fr.macsec != exp.macsec) || (fr.launch != exp.launch)) begin
        fail($sformatf("class %0d index %0d: sc/macsec/launch differ", ring, exp.index));
      end
      if (exp.launch && ((fr.launch_time.ns != exp.launch_ns) || (fr.launch_time.frac != exp.launch_frac))) begin
        fail($sformatf(
             "class %0d index %0d: launch time %0d.%h, expected %0d.%h",
             ring,
             exp.index,
             fr.launch_time.ns,
             fr.launch_time.frac,
             exp.launch_ns,
             exp.launch_frac
             ));
      end
      if (lines.size() != count) begin
        fail($sformatf(
             "class %0d index %0d: %0d lines, expected %0d", ring, exp.index, lines.size(), count));
      end else begin
        for (int i = 0; i < count * LINE_BYTES; i++) begin
          byte unsigned want = (i < exp.bytes.size()) ? exp.bytes[i] : 8'h00;
          byte unsigned got = lines[i/LINE_BYTES][8*(i%LINE_BYTES)+:8];
          if (got != want) begin
            fail($sformatf(
                 "class %0d index %0d: byte %0d is %h, expected %h (buffers%s)",
                 ring,
                 exp.index,
                 i,
                 got,
                 want,
                 exp.layout
                 ));
            break;
          end
        end
      end
      received_ok++;
      received_bytes += exp.bytes.size();
      wire_bytes += exp.bytes.size() + FCS_BYTES + SECTAG_BYTES + ICV_BYTES + PREAMBLE_BYTES + GAP_BYTES;
    end else if (fr.frame_len != 0) begin
      fail($sformatf("error record with frame_len %0d", fr.frame_len));
    end
    if ((exp.status == TX_ST_DESC_ERROR) && (fr.sc != exp.sc)) begin
      fail($sformatf(
           "class %0d index %0d: error record SC %0d, expected %0d", ring, exp.index, fr.sc, exp.sc
           ));
    end
    // Every frame, error records included, was admitted in the frame order of its class
    if (rsv_pages_q[ring].size() == 0) begin
      fail($sformatf("class %0d index %0d: frame without an admission", ring, exp.index));
    end else begin
      if (rsv_pages_q[ring][0] != exp.rsv_pages) begin
        fail($sformatf(
             "class %0d index %0d: %0d pages reserved, expected %0d",
             ring,
             exp.index,
             rsv_pages_q[ring][0],
             exp.rsv_pages
             ));
      end
      if (rsv_timed_q[ring][0] != exp.rsv_timed) begin
        fail($sformatf(
             "class %0d index %0d: admitted with timed %0d, expected %0d",
             ring,
             exp.index,
             rsv_timed_q[ring][0],
             exp.rsv_timed
             ));
      end
      void'(rsv_pages_q[ring].pop_front());
      void'(rsv_timed_q[ring].pop_front());
    end
    if (fr_pages != exp.rsv_pages) begin
      fail($sformatf(
           "class %0d index %0d: record carries %0d reserved pages, expected %0d",
           ring,
           exp.index,
           fr_pages,
           exp.rsv_pages
           ));
    end
    foreach (exp.error_lines[i]) bad_line.delete(exp.error_lines[i]);
    lines.delete();

    // Time the block stream from a tenth of the frames to the last one
    if (block_frames && (received == frame_total / 10)) begin
      delivery_open  = 1'b1;
      delivery_start = cycle;
    end else if (delivery_open) begin
      if (exp.status == TX_ST_OK) begin
        delivery_wire += exp.bytes.size() + FCS_BYTES + SECTAG_BYTES + ICV_BYTES + PREAMBLE_BYTES +
            GAP_BYTES;
      end
      delivery_frames++;
      delivery_end = cycle;
      if (received + 1 == frame_total) delivery_open = 1'b0;
    end
    if (received == 0) first_fr_cycle = cycle;
    last_fr_cycle = cycle;
    received++;
  endtask

  // ------------------------------------------------------------------
  // Line-rate sink: class queues drained in strict priority
  // ------------------------------------------------------------------
  localparam int unsigned SINK_QUEUE_FRAMES = 64;
  localparam int unsigned SINK_HELD_SHARE = TXBUF_HELD_SHARE;
  localparam int unsigned SINK_OPEN_SHARE = TXBUF_OPEN_SHARE;
  localparam int unsigned SINK_POOL_KEEP = TXBUF_POOL_KEEP;
  localparam int unsigned WIRE_OVERHEAD = SECTAG_BYTES + SCI_BYTES + ICV_BYTES + FCS_BYTES +
      PREAMBLE_BYTES + GAP_BYTES;
  localparam int unsigned WIRE_BYTES_PER_CYCLE = 8;
  localparam int unsigned ROOM_MAX = 15;

  typedef struct {
    int unsigned len;
    int unsigned pages;
  } sink_frame_t;

  sink_frame_t                       sink_queue      [NUM_CLASSES] [$];
  // Counts that feed the readies change only by nonblocking assignment. A record is held from
  // admission until the link takes the frame, as in the page store.
  int unsigned                       sink_count      [NUM_CLASSES];
  int unsigned                       sink_used       [NUM_CLASSES];
  int unsigned                       sink_lines;
  logic            [NUM_CLASSES-1:0] sink_hold;
  logic            [NUM_CLASSES-1:0] sink_share_hold;
  logic            [NUM_CLASSES-1:0] sink_held;
  logic            [NUM_CLASSES-1:0] sink_timed;
  bit                                link_busy;
  int unsigned                       link_class;
  int unsigned                       link_left;
  int unsigned                       link_done;
  int unsigned                       link_pages;
  int unsigned                       link_freed;
  bit                                window_open;
  bit                                window_closed;
  longint unsigned                   window_cycles;
  longint unsigned                   window_sent;
  longint unsigned                   window_idle;
  longint unsigned                   window_frames;
  longint unsigned                   window_ids;
  longint unsigned                   window_rsv_wait;
  int unsigned                       link_started;

  // Admission rule of the page store on the model's own counts. A timed request of a class
  // that is not held may take pool pages up to 8, or beyond while no more than half of those
  // that stay free. Any other request of a class that is not held takes up to 32 when its ring
  // has CTRL.LAUNCH, CTRL.QBV or CTRL.CBS, and otherwise up to max(32, Q + F - 8). The
  // configuration does not change during a test, so the store's copy of it is not modelled.
  function automatic bit sink_admits(int unsigned c, int unsigned pages, bit timed);
    int pool_free = TXBUF_POOL_PAGES;
    int held_before;
    int after;
    int grant;
    int share;
    int keep_share;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (sink_used[k] > TXBUF_RESERVED_PAGES) pool_free -= sink_used[k] - TXBUF_RESERVED_PAGES;
    end
    held_before = (sink_used[c] > TXBUF_RESERVED_PAGES) ? sink_used[c] - TXBUF_RESERVED_PAGES : 0;
    after = (sink_used[c] + pages > TXBUF_RESERVED_PAGES) ?
        sink_used[c] + pages - TXBUF_RESERVED_PAGES : 0;
    grant = after - held_before;
    if (sink_held[c]) begin
      share = SINK_HELD_SHARE;
    end else if (timed) begin
      share = ((pool_free - grant) / 2 > SINK_HELD_SHARE) ? (pool_free - grant) / 2 : SINK_HELD_SHARE;
    end else if (cfg.launch_enable[c] || cfg.qbv_enable[c] || cfg.cbs_enable[c]) begin
      share = SINK_OPEN_SHARE;
    end else begin
      keep_share = held_before + pool_free - int'(SINK_POOL_KEEP);
      share = (keep_share > int'(SINK_OPEN_SHARE)) ? keep_share : SINK_OPEN_SHARE;
    end
    return (grant == 0) || ((grant <= pool_free) && (after <= share));
  endfunction

  // Report the classes the sink holds back as held, as the scheduler would for a head waiting
  // on its own credit or gate. The store judges on a copy a cycle later, and keeps the timed
  // flag of each class's last request for its room.
  always @(posedge clk) begin
    if (!rst_n || cfg.tx_clear) begin
      sink_held  <= '0;
      sink_timed <= '0;
    end else begin
      sink_held <= sink_share_hold;
      if (page.rsv_valid) sink_timed[page.rsv_class] <= page.rsv_timed;
    end
  end

  // A class kept back without being held takes the open share
  assign sink_share_hold = hold_open ? '0 : sink_hold;

  // Pages class c could still reserve, at most ROOM_MAX
  function automatic int unsigned sink_room_pages(int unsigned c);
    int unsigned room = 0;
    while (room < ROOM_MAX && sink_admits(c, room + 1, sink_timed[c])) room++;
    return room;
  endfunction

  // Grant an admission as the page store would
  always_comb begin
    sink_fits = sink_admits(page.rsv_class, page.rsv_pages, page.rsv_timed) &&
        (sink_count[page.rsv_class] < SINK_QUEUE_FRAMES);
  end

  // Show the room of each class a cycle late, as the page store does
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!rst_n || cfg.tx_clear) begin
        page.room_pages[c]  <= '0;
        page.room_record[c] <= 1'b0;
      end else if (line_sink) begin
        if ((page.rsv_valid && (page.rsv_ready || ((page.rsv_class == CLASS_W'(c))
            && (page.rsv_timed != sink_timed[c])))) || (sink_share_hold[c] != sink_held[c])) begin
          page.room_pages[c] <= '0;
        end else begin
          page.room_pages[c] <= 4'(sink_room_pages(c));
        end
        page.room_record[c] <= (sink_count[c] < SINK_QUEUE_FRAMES);
      end else begin
        page.room_pages[c]  <= pool_full ? '0 : PAGE_COUNT_W'(ROOM_MAX);
        page.room_record[c] <= pool_full || (rsv_window == 0) || window_hint_mask[c];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || cfg.tx_clear) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        sink_queue[c].delete();
        sink_count[c] <= 0;
        sink_used[c]  <= 0;
      end
      sink_lines = 0;
      link_busy = 1'b0;
      link_started = 0;
      window_open = 1'b0;
      window_closed = 1'b0;
      window_cycles = 0;
      window_sent = 0;
      window_idle = 0;
      window_frames = 0;
      window_ids = 0;
      window_rsv_wait = 0;
    end else if (line_sink) begin
      automatic int unsigned used_next[NUM_CLASSES] = sink_used;
      automatic int unsigned count_next[NUM_CLASSES] = sink_count;
      automatic int unsigned budget = WIRE_BYTES_PER_CYCLE;

      // Take admissions, lines and records
      if (page.rsv_valid && page.rsv_ready) begin
        used_next[page.rsv_class] += page.rsv_pages;
        count_next[page.rsv_class]++;
      end
      if (page.wr_valid && page.wr_ready) sink_lines++;
      if (page.fr_valid && page.fr_ready) begin
        sink_frame_t entry;
        int unsigned written;
        written = (sink_lines + LINE_LIMIT - 1) / LINE_LIMIT;
        if (written > page.fr_rsv_pages) begin
          fail($sformatf(
               "class %0d wrote %0d pages under %0d reserved",
               page.fr_class,
               written,
               page.fr_rsv_pages
               ));
        end else begin
          used_next[page.fr_class] -= page.fr_rsv_pages - written;
        end
        entry.len   = (page.fr.status == TX_ST_OK) ? page.fr.frame_len : 0;
        entry.pages = written;
        sink_queue[page.fr_class].push_back(entry);
        if (sink_queue[page.fr_class].size() > sink_count[page.fr_class]) begin
          fail($sformatf(
               "class %0d queued %0d records with %0d admitted",
               page.fr_class,
               sink_queue[page.fr_class].size(),
               sink_count[page.fr_class]
               ));
        end
        sink_lines = 0;
      end

      // Measure between the warm-up and the end of posting
      if (!window_open && (link_started >= frame_total / 10)) window_open = 1'b1;
      if (window_open && producer_done) window_closed = 1'b1;
      if (window_open && !window_closed) begin
        window_cycles++;
        window_ids += $countones(read_busy);
        if (page.rsv_valid && !page.rsv_ready) window_rsv_wait++;
      end

      // Send eight wire bytes, starting the highest queued class that is not held
      while (budget != 0) begin
        automatic int unsigned step;
        if (!link_busy) begin
          for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
            while (!link_busy && !sink_hold[c] && (sink_queue[c].size() != 0)) begin
              automatic sink_frame_t head = sink_queue[c].pop_front();
              count_next[c]--;
              if (head.len == 0) begin
                // An error record leaves no wire time and gives back its pages
                used_next[c] -= head.pages;
              end else begin
                link_busy  = 1'b1;
                link_class = c;
                link_left  = head.len + WIRE_OVERHEAD - SCI_BYTES + sink_sci_bytes;
                link_done  = 0;
                link_pages = head.pages;
                link_freed = 0;
                link_started++;
                if (window_open && !window_closed) window_frames++;
              end
            end
          end
        end
        if (!link_busy) begin
          if (window_open && !window_closed) window_idle += budget;
          break;
        end
        step = (budget < link_left) ? budget : link_left;
        link_left -= step;
        link_done += step;
        budget -= step;
        if (window_open && !window_closed) window_sent += step;
        // Return each page once its bytes have gone
        while ((link_freed + 1 < link_pages) && (link_done >= (link_freed + 1) * TXBUF_PAGE_BYTES)) begin
          used_next[link_class]--;
          link_freed++;
        end
        if (link_left == 0) begin
          used_next[link_class] -= link_pages - link_freed;
          link_busy = 1'b0;
        end
      end

      sink_used  <= used_next;
      sink_count <= count_next;
    end
  end

  // ------------------------------------------------------------------
  // Stalled consumers
  // ------------------------------------------------------------------
  bit              hold_active;
  bit              hold_done;
  longint unsigned hold_start;
  bit              full_seen   [NUM_CLASSES];
  int unsigned     held_reads;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_active = 1'b0;
      hold_done   = 1'b0;
      hold_start  = 0;
      held_reads  = 0;
      foreach (full_seen[c]) full_seen[c] = 1'b0;
      sink_hold <= '0;
    end else if (hold_mask != '0) begin
      // Hold the chosen classes from a frame count until a later count or for a time
      if (!hold_active && !hold_done && (posted >= hold_from)) begin
        hold_active = 1'b1;
        hold_start  = cycle;
        $display("[tb_txdma] holding classes %b at cycle %0d, posted %0d", hold_mask, cycle,
                 posted);
      end
      if (hold_active && ((hold_cycles != 0) ? (cycle - hold_start >= hold_cycles)
                                             : (posted >= hold_until))) begin
        hold_active = 1'b0;
        hold_done   = 1'b1;
        $display("[tb_txdma] releasing classes %b at cycle %0d, received %0d", hold_mask, cycle,
                 received);
      end
      sink_hold <= hold_active ? hold_mask : '0;

      // Note each held class once it cannot take its next frame
      for (int c = 0; c < NUM_CLASSES; c++) begin
        automatic int next = int'(sink_count[c]) - sink_queue[c].size();
        automatic
        bit
        pages_short = (next >= 0) && (next < pending[c].size())
            && (pending[c][next].rsv_pages > sink_room_pages(
            c
        ));
        if (hold_active && hold_mask[c] && !full_seen[c]
            && ((sink_count[c] == SINK_QUEUE_FRAMES) || pages_short)) begin
          full_seen[c] = 1'b1;
          $display("[tb_txdma] class %0d full at cycle %0d: %0d records, %0d pages", c, cycle,
                   sink_count[c], sink_used[c]);
        end
      end

      // With every class held, buffer reads must stop once the admitted frames are in
      if (hold_active && (hold_mask == '1) && (cycle - hold_start > hold_cycles / 2)
          && axi.ar_valid && axi.ar_ready && (axi.ar_addr >= ARENA_REGION)
          && (axi.ar_addr < CPL_REGION)) begin
        held_reads++;
      end
    end
  end

  // ------------------------------------------------------------------
  // Driver: descriptors and buffers
  // ------------------------------------------------------------------
  function automatic longint unsigned ring_base(int unsigned ring);
    // Start each ring one entry before a 4 KB boundary
    return RING_REGION + ring * 40'h10_0000 + 40'hFC0;
  endfunction

  function automatic longint unsigned arena_take(int unsigned ring, int unsigned len);
    longint unsigned addr;
    if (arena_ptr[ring] + len + 64 > ARENA_BYTES) arena_ptr[ring] = 0;
    if (chance(20)) begin
      // Put the buffer across a 4 KB boundary
      longint unsigned next = ((arena_ptr[ring] >> 12) + 1) << 12;
      longint unsigned start;
      if ((next + len + 64 <= ARENA_BYTES) && (len > 1)) begin
        start = next - rand_range(1, len - 1);
        if (start > arena_ptr[ring]) arena_ptr[ring] = start;
      end
    end
    addr = ARENA_REGION + ring * 40'h100_0000 + arena_ptr[ring];
    arena_ptr[ring] += len + rand_range(32, 72);
    return addr;
  endfunction

  function automatic longint unsigned arena_take_blocks(int unsigned ring, int unsigned len);
    longint unsigned addr;
    arena_ptr[ring] = (arena_ptr[ring] + BLOCK_BYTES - 1) / BLOCK_BYTES * BLOCK_BYTES;
    if (arena_ptr[ring] + len > ARENA_BYTES) arena_ptr[ring] = 0;
    addr = ARENA_REGION + ring * 40'h100_0000 + arena_ptr[ring];
    arena_ptr[ring] += len + BLOCK_BYTES * rand_range(0, 1);
    return addr;
  endfunction

  function automatic void write_entry_bytes(int unsigned ring, int unsigned index,
                                            int unsigned offset, byte unsigned value);
    mem_write_byte(ring_base(ring) + 64 * index + offset, value);
  endfunction

  function automatic int unsigned ring_used(int unsigned ring);
    int unsigned head = cfg.txr_head[ring];
    return (sw_tail[ring] + ring_size_cfg - head) % ring_size_cfg;
  endfunction

  // Post one frame, returns after the tail moves
  task automatic post_frame(input int unsigned ring);
    expected_frame exp = new();
    tx_desc_t desc;
    int unsigned len;
    int unsigned entries;
    int unsigned bad_kind;
    bit inline_frame;
    bit desc_fail;
    bit data_fail;
    int unsigned nbuf;
    int unsigned lens[4];
    longint unsigned addrs[4];
    logic [63:0] sec;
    logic [31:0] ns;
    longint unsigned now;

    if (block_frames) begin
      inline_frame = 1'b0;
      len = BLOCK_BYTES * rand_range(1, blocks_max);
    end else if (mixed_rings[ring]) begin
      inline_frame = chance(50);
      len = rand_range(len_min, inline_frame ? INLINE_MAX : len_max);
    end else if (inline_rings != '0) begin
      inline_frame = inline_rings[ring];
      len = inline_frame ? inline_len : rand_range(len_min, len_max);
    end else begin
      inline_frame = chance(inline_pct);
      len = rand_range(len_min, inline_frame && (len_max > INLINE_MAX) ? INLINE_MAX : len_max);
    end
    bad_kind = chance(bad_pct) ? rand_range(1, 9) : 0;
    // A full pool takes only frames of 0 pages, so post a bad sum or SC 9 on a 1,500-byte frame
    if (pool_full) bad_kind = chance(50) ? 4 : 7;
    desc_fail = !inline_frame && chance(desc_err_pct) && (bad_kind == 0);
    data_fail = chance(data_err_pct) && (bad_kind == 0) && !desc_fail;

    exp.ring = ring;
    exp.index = sw_tail[ring];
    exp.cookie = 16'($urandom);
    exp.sc = 8'($urandom % TX_SCS);
    exp.macsec = block_frames || chance(50);
    exp.launch = chance(launch_pct);
    sec = {31'd0, 33'($urandom) | {$urandom} << 1};
    sec = sec & 64'h1_FFFF_FFFF;
    ns = $urandom % 1_000_000_000;
    exp.launch_frac = $urandom;
    exp.launch_ns = sec * 64'd1_000_000_000 + 64'(ns);
    for (int i = 0; i < len; i++) exp.bytes.push_back(8'($urandom));
    exp.status = TX_ST_OK;

    desc = '0;
    desc.cookie = exp.cookie;
    desc.sc = exp.sc;
    desc.flags[TXD_FLAG_MACSEC] = exp.macsec;
    desc.flags[TXD_FLAG_LAUNCH] = exp.launch;
    desc.launch_sec = sec;
    desc.launch_ns = ns;
    desc.launch_frac = exp.launch_frac;
    desc.frame_len = 16'(len);

    if (inline_frame) begin
      desc.flags[TXD_FLAG_INLINE] = 1'b1;
      desc.num_buffers = 0;
    end else if (block_frames) begin
      // Split the blocks over up to four buffers, none empty
      int unsigned blocks = len / BLOCK_BYTES;
      int unsigned left = blocks;
      nbuf = rand_range(1, (blocks < 4) ? blocks : 4);
      for (int b = 0; b < nbuf; b++) begin
        int unsigned take = (b == nbuf - 1) ? left : rand_range(1, left - (nbuf - 1 - b));
        lens[b] = BLOCK_BYTES * take;
        left -= take;
        addrs[b] = arena_take_blocks(ring, lens[b]);
      end
    end else begin
      int unsigned left = len;
      nbuf = rand_range(1, 4);
      for (int b = 0; b < nbuf; b++) begin
        lens[b] = (b == nbuf - 1) ? left : rand_range(0, left);
        if (chance(10) && (b != nbuf - 1)) lens[b] = 0;
        left -= lens[b];
      end
      for (int b = 0; b < nbuf; b++) begin
        addrs[b] = arena_take(ring, lens[b]);
      end
    end
    if (!inline_frame) begin
      desc.num_buffers = 8'(nbuf);
      for (int b = 0; b < nbuf; b++)
      exp.layout = {exp.layout, $sformatf(" %h+%0d", addrs[b], lens[b])};
      desc.buf0_addr = addrs[0];
      desc.buf0_len  = 16'(lens[0]);
      desc.buf1_addr = (nbuf > 1) ? addrs[1] : 64'h0;
      desc.buf1_len  = (nbuf > 1) ? 16'(lens[1]) : 16'h0;
      desc.buf2_addr = (nbuf > 2) ? addrs[2] : 64'h0;
      desc.buf2_len  = (nbuf > 2) ? 16'(lens[2]) : 16'h0;
      desc.buf3_addr = (nbuf > 3) ? addrs[3] : 64'h0;
      desc.buf3_len  = (nbuf > 3) ? 16'(lens[3]) : 16'h0;
    end

    // Break the descriptor on purpose
    case (bad_kind)
      1: begin
        desc.flags[TXD_FLAG_INLINE] = 1'b0;
        desc.num_buffers = 0;
      end
      2: desc.num_buffers = 8'(rand_range(5, 255));
      3: begin
        desc.flags[TXD_FLAG_INLINE] = 1'b1;
        desc.num_buffers = 0;
        desc.frame_len = 16'(rand_range(INLINE_MAX + 1, 4000));
      end
      4: begin
        if (inline_frame) begin
          desc.sc = 8'(rand_range(TX_SCS, 255));
        end else begin
          desc.buf0_len = desc.buf0_len + 16'(rand_range(1, 3));
        end
      end
      5: desc.frame_len = 16'(rand_range(0, FRAME_MIN - 1));
      6: desc.frame_len = 16'(rand_range(FRAME_MAX + 1, 5000));
      7: desc.sc = pool_full ? 8'd9 : 8'(rand_range(TX_SCS, 255));
      8: begin
        desc.flags[TXD_FLAG_LAUNCH] = 1'b1;
        desc.launch_sec = 64'h2_0000_0000 + {$urandom, $urandom} % 64'hFFFF_0000_0000;
      end
      9: begin
        desc.flags[TXD_FLAG_LAUNCH] = 1'b1;
        desc.launch_ns = 1_000_000_000 + ($urandom % 100);
      end
      default: begin
      end
    endcase
    if (bad_kind != 0) begin
      exp.status = TX_ST_DESC_ERROR;
      bad_kind_seen[bad_kind]++;
    end
    exp.sc = desc.sc;
    if (desc_fail) exp.status = TX_ST_BUS_ERROR;
    if (data_fail) exp.status = TX_ST_BUS_ERROR;

    // Pages the frame is admitted with, none for a malformed descriptor or a failed entry read
    if (desc_fail || (bad_kind != 0)) begin
      exp.rsv_pages = 0;
    end else begin
      exp.rsv_pages = (desc.frame_len + TXBUF_PAGE_BYTES - 1) / TXBUF_PAGE_BYTES;
    end
    exp.rsv_timed = desc.flags[TXD_FLAG_LAUNCH] && cfg.launch_enable[ring] && !desc_fail;

    // Entries this descriptor takes
    if (desc.flags[TXD_FLAG_INLINE] && (desc.num_buffers == 0) && !desc_fail) begin
      int unsigned carried = (desc.frame_len > INLINE_MAX) ? INLINE_MAX : desc.frame_len;
      entries = 1 + (carried + 63) / 64;
    end else begin
      entries = 1;
    end

    // Wait for room in the ring
    now = cycle;
    while (ring_used(
        ring
    ) + entries > ring_size_cfg - 1) begin
      @(posedge clk);
      if (producer_pause) return;
    end

    // Clear failure marks left on reused entries
    for (int e = 0; e < entries; e++) begin
      longint unsigned first = (ring_base(ring) + 64 * ((sw_tail[ring] + e) % ring_size_cfg)) / 16;
      for (int k = 0; k < 4; k++) bad_line.delete(first + k);
    end
    for (int i = 0; i < TX_DESC_BYTES; i++) begin
      write_entry_bytes(ring, sw_tail[ring], i, desc[8*i+:8]);
    end
    for (int e = 1; e < entries; e++) begin
      int unsigned index = (sw_tail[ring] + e) % ring_size_cfg;
      for (int i = 0; i < TX_DESC_BYTES; i++) begin
        int unsigned pos = 64 * (e - 1) + i;
        write_entry_bytes(ring, index, i, (pos < len) ? exp.bytes[pos] : 8'($urandom));
      end
    end
    if (!inline_frame && (bad_kind == 0)) begin
      for (int b = 0; b < nbuf; b++) begin
        int unsigned base = 0;
        for (int k = 0; k < b; k++) base += lens[k];
        for (int i = 0; i < lens[b]; i++) mem_write_byte(addrs[b] + i, exp.bytes[base+i]);
      end
    end

    // Mark a line that will fail; marks on ring entries are cleared when the entry is reused
    if (desc_fail) begin
      longint unsigned line = (ring_base(ring) + 64 * sw_tail[ring]) / 16 + rand_range(0, 3);
      bad_line[line] = 1'b1;
    end
    if (data_fail) begin
      longint unsigned line;
      if (inline_frame) begin
        int unsigned e = rand_range(1, entries - 1);
        line = (ring_base(ring) + 64 * ((sw_tail[ring] + e) % ring_size_cfg)) / 16 +
            rand_range(0, 3);
      end else begin
        int unsigned b;
        do b = rand_range(0, nbuf - 1); while (lens[b] == 0);
        line = (addrs[b] + rand_range(0, lens[b] - 1)) / 16;
        exp.error_lines.push_back(line);
      end
      bad_line[line] = 1'b1;
    end

    pending[ring].push_back(exp);
    sw_tail[ring] = (sw_tail[ring] + entries) % ring_size_cfg;
    cfg.txr_tail[ring] = RING_IDX_W'(sw_tail[ring]);
    posted++;
  endtask

  // ------------------------------------------------------------------
  // Completion source and reader
  // ------------------------------------------------------------------
  int unsigned cpl_head_wait;
  bit          cpl_reader_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_cpl.valid <= 1'b0;
      tx_cpl.rec   <= '0;
    end else if (cfg.tx_clear) begin
      cpl_expected.delete();
    end else begin
      if (tx_cpl.valid && tx_cpl.ready) begin
        cpl_expected.push_back(tx_cpl.rec);
        tx_cpl.valid <= 1'b0;
        cpl_sent++;
      end
      if ((!tx_cpl.valid || tx_cpl.ready) && cpl_enable && chance(cpl_pct)) begin
        tx_cpl_t rec;
        rec = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        tx_cpl.valid <= 1'b1;
        tx_cpl.rec   <= rec;
      end
      if (tx_cpl.valid && !tx_cpl.ready) begin
        // Keep the record stable until it is taken
        tx_cpl.valid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sw_cpl_head   = 0;
      cpl_head_wait = 0;
    end else begin
      if (cfg.ev_tx_cpl_ring_full) ring_full_events++;
      if (cfg.ev_tx_cpl) cpl_events++;
      if (cfg.ev_tx_bus_error) bus_error_events++;
      if (cpl_head_wait != 0) begin
        cpl_head_wait--;
      end else if (!cpl_reader_hold && (sw_cpl_head != cfg.txc_tail)) begin
        // Read every new record
        while (sw_cpl_head != cfg.txc_tail) begin
          automatic longint unsigned addr = CPL_REGION + 40'hF00 + 32 * sw_cpl_head;
          automatic tx_cpl_t got = {mem[(addr>>4)+1], mem[addr>>4]};
          if (cpl_expected.size() == 0) begin
            fail($sformatf("completion record with nothing expected"));
          end else begin
            automatic tx_cpl_t want = cpl_expected.pop_front();
            if (got != want) fail($sformatf("completion %0d differs", cpl_checked));
          end
          cpl_checked++;
          sw_cpl_head = (sw_cpl_head + 1) % cpl_size_cfg;
        end
        cfg.txc_head <= RING_IDX_W'(sw_cpl_head);
        cpl_head_wait = cpl_head_delay;
      end
    end
  end

  // Every tail move comes with one event
  logic [RING_IDX_W-1:0] prev_tail;
  logic                  prev_clear;
  always @(posedge clk) begin
    prev_tail  <= cfg.txc_tail;
    prev_clear <= cfg.tx_clear;
    if (rst_n && !prev_clear && ((prev_tail != cfg.txc_tail) != cfg.ev_tx_cpl)) begin
      fail($sformatf("txc_tail moved without ev_tx_cpl or the reverse"));
    end
  end

  // The writer shows busy in every cycle in which a record is taken or not yet written, as
  // counted from the records taken and the moves of TXC_TAIL
  longint unsigned                  cpl_taken;
  longint unsigned                  cpl_retired;
  logic            [RING_IDX_W-1:0] busy_tail_seen;
  bit                               cpl_quiet;
  always @(posedge clk) begin
    if (!rst_n || cfg.tx_clear) begin
      cpl_taken = 0;
      cpl_retired = 0;
      busy_tail_seen = '0;
      cpl_quiet = 1'b0;
    end else begin
      cpl_retired += (int'(cfg.txc_tail) + cpl_size_cfg - int'(busy_tail_seen)) % cpl_size_cfg;
      busy_tail_seen = cfg.txc_tail;
      if (tx_cpl.valid && tx_cpl.ready && !cfg.txc_busy) begin
        fail($sformatf("completion record taken while the writer shows idle"));
      end
      if ((cpl_taken != cpl_retired) && !cfg.txc_busy) begin
        fail($sformatf("%0d records unwritten while the writer shows idle", cpl_taken - cpl_retired
             ));
      end
      // With nothing unwritten and nothing offered in the last cycle, the writer is idle
      if (cpl_quiet && cfg.txc_busy) fail($sformatf("writer busy with every record written"));
      cpl_quiet = (cpl_taken == cpl_retired) && !tx_cpl.valid;
      if (tx_cpl.valid && tx_cpl.ready) cpl_taken++;
    end
  end

  // Resize the completion ring whenever the register block would take the write: the writer
  // idle and every record read. Prefer cycles in which a record is offered, since it is taken
  // in the next cycle under the new size. Sizes down to TXC_TAIL + 1 are used.
  always @(posedge clk) begin
    if (rst_n && cpl_resize && !cfg.tx_clear && !cfg.txc_busy && (cfg.txc_head == cfg.txc_tail)
        && (sw_cpl_head == int'(cfg.txc_tail)) && (tx_cpl.valid || chance(
            2
        ))) begin
      automatic int unsigned low = (int'(cfg.txc_tail) + 1 < 2) ? 2 : int'(cfg.txc_tail) + 1;
      automatic int unsigned size = chance(40) ? low : rand_range(low, 40);
      cfg.txc_size <= RING_IDX_W'(size);
      cpl_size_cfg = size;
      cpl_resizes++;
      if (tx_cpl.valid) cpl_resizes_offered++;
    end
  end

  // ------------------------------------------------------------------
  // Transmit enable and per-ring enable
  // ------------------------------------------------------------------
  int unsigned enable_wait;
  int unsigned disabled_cycles;
  logic [NUM_CLASSES-1:0] rings_off;
  logic [NUM_CLASSES-1:0] rings_on_before[3];
  logic ar_valid_before;
  logic ar_ready_before;
  logic ar_new;

  // A request is new when the previous one was taken or none was shown
  assign ar_new = axi.ar_valid && (!ar_valid_before || ar_ready_before);

  always @(posedge clk) begin
    ar_valid_before <= axi.ar_valid;
    ar_ready_before <= axi.ar_ready;
    rings_on_before[0] <= cfg.txr_enable;
    rings_on_before[1] <= rings_on_before[0];
    rings_on_before[2] <= rings_on_before[1];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_wait = 0;
      disabled_cycles = 0;
      rings_off = '0;
    end else if (enable_toggle && !producer_done) begin
      // Check that nothing is read while transmit is disabled
      if (!cfg.tx_enable) disabled_cycles++;
      else disabled_cycles = 0;
      if ((disabled_cycles > 2) && ar_new) begin
        fail($sformatf("read issued %0d cycles into tx_enable low", disabled_cycles));
      end
      if (enable_wait != 0) begin
        enable_wait--;
      end else begin
        enable_wait = rand_range(200, 1500);
        cfg.tx_enable <= !cfg.tx_enable;
        rings_off = chance(50) ? NUM_CLASSES'($urandom) : '0;
        cfg.txr_enable <= ring_mask & ~rings_off;
      end
    end else if (enable_toggle && producer_done) begin
      cfg.tx_enable  <= 1'b1;
      cfg.txr_enable <= ring_mask;
    end
  end

  // Check that a disabled ring is not prefetched
  always @(posedge clk) begin
    if (rst_n && (enable_toggle || directed) && ar_new) begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        if ((axi.ar_addr >= ring_base(
                r
            )) && (axi.ar_addr < ring_base(
                r
            ) + 64 * ring_size_cfg) && !cfg.txr_enable[r] && !rings_on_before[0][r] &&
                !rings_on_before[1][r] && !rings_on_before[2][r]) begin
          fail($sformatf("ring %0d prefetched while disabled", r));
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Soft reset under traffic
  // ------------------------------------------------------------------
  task automatic soft_reset();
    int unsigned waited = 0;
    $display("[tb_txdma] soft reset at cycle %0d, received %0d", cycle, received);
    producer_pause = 1'b1;
    cpl_enable = 1'b0;
    cpl_reader_hold = 1'b1;
    @(posedge clk);
    cfg.tx_stop <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    while (!cfg.txdma_idle) begin
      @(posedge clk);
      waited++;
      if (waited > 100000) $fatal(1, "txdma_idle never came");
    end
    if (axi.ar_valid || axi.aw_valid) fail($sformatf("AXI request while stopped and idle"));
    cfg.tx_clear <= 1'b1;
    @(posedge clk);
    cfg.tx_clear <= 1'b0;
    // Restart the software rings
    for (int r = 0; r < NUM_CLASSES; r++) begin
      sw_tail[r] = 0;
      cfg.txr_tail[r] = '0;
    end
    sw_cpl_head = 0;
    cfg.txc_head <= '0;
    @(posedge clk);
    if (cfg.txc_tail != 0) fail($sformatf("txc_tail not cleared"));
    for (int r = 0; r < NUM_CLASSES; r++) begin
      if (cfg.txr_head[r] != 0) fail($sformatf("txr_head[%0d] not cleared", r));
    end
    cfg.tx_stop <= 1'b0;
    cpl_reader_hold = 1'b0;
    cpl_enable = 1'b1;
    producer_pause = 1'b0;
    last_progress = cycle;
  endtask

  // ------------------------------------------------------------------
  // Prefetch blocks of a full class
  // ------------------------------------------------------------------
  localparam int unsigned FULL_RING = 7;
  localparam int unsigned FULL_BLOCK_LIMIT = 8;
  // Cycles the class must have lacked a record before a fetch is judged against the limit
  localparam int unsigned FULL_SETTLE = 8;

  // Ends of the issued reads of the ring, in entries counted from reset
  longint unsigned full_block_ends[$];
  longint unsigned full_issued;
  longint unsigned full_consumed;
  int unsigned     full_head_seen;
  int unsigned     full_cycles;
  int unsigned     full_reads;
  int unsigned     full_held_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      full_block_ends.delete();
      full_issued = 0;
      full_consumed = 0;
      full_head_seen = 0;
      full_cycles = 0;
      full_reads = 0;
      full_held_max = 0;
    end else if (test_name == "full_class_blocks") begin
      automatic longint unsigned base = ring_base(FULL_RING);

      // Retire blocks whose entries HEAD has passed
      full_consumed += (int'(cfg.txr_head[FULL_RING]) + ring_size_cfg - full_head_seen) %
          ring_size_cfg;
      full_head_seen = cfg.txr_head[FULL_RING];
      while ((full_block_ends.size() != 0) && (full_block_ends[0] <= full_consumed)) begin
        void'(full_block_ends.pop_front());
      end

      // Count the cycles the class has had no free record
      if (sink_count[FULL_RING] >= SINK_QUEUE_FRAMES) full_cycles++;
      else full_cycles = 0;

      // Judge each read of the ring against the blocks it already holds
      if (axi.ar_valid && axi.ar_ready && (axi.ar_addr >= base)
          && (axi.ar_addr < base + 64 * ring_size_cfg)) begin
        automatic int unsigned entries = (axi.ar_len + 1) * 16 / TX_DESC_BYTES;
        if (full_cycles > FULL_SETTLE) begin
          full_reads++;
          if (full_block_ends.size() >= FULL_BLOCK_LIMIT) begin
            fail($sformatf(
                 "ring %0d fetched a block at cycle %0d while holding %0d with its class full",
                 FULL_RING,
                 cycle,
                 full_block_ends.size()
                 ));
          end
        end
        full_issued += entries;
        full_block_ends.push_back(full_issued);
      end
      // Track the blocks held while the sink keeps the class back
      if (sink_hold[FULL_RING] && (full_cycles > FULL_SETTLE)
          && (full_block_ends.size() > full_held_max)) begin
        full_held_max = full_block_ends.size();
      end
    end
  end

  // Fill class 7, then keep its ring full while ring 0 streams
  task automatic produce_full_class();
    $display("[tb_txdma] posting %0d frames on ring %0d to fill its class", SINK_QUEUE_FRAMES,
             FULL_RING);
    repeat (SINK_QUEUE_FRAMES) post_frame(FULL_RING);
    wait (sink_count[FULL_RING] == SINK_QUEUE_FRAMES);
    $display("[tb_txdma] class %0d has no free record at cycle %0d, HEAD %0d", FULL_RING, cycle,
             cfg.txr_head[FULL_RING]);
    repeat (2 * FULL_SETTLE) @(posedge clk);
    while (ring_used(FULL_RING) + 2 < ring_size_cfg) post_frame(FULL_RING);
    $display("[tb_txdma] ring %0d full with %0d entries, streaming ring 0", FULL_RING, ring_used(
             FULL_RING));
    while (posted < frame_total) begin
      post_frame(0);
      if (posted % 500 == 0) $display("[tb_txdma] posted %0d, received %0d", posted, received);
    end
  endtask

  // ------------------------------------------------------------------
  // Frames that wait for entries fetched after their descriptor
  // ------------------------------------------------------------------
  localparam int unsigned DEFERRED_TIMEOUT = 20000;
  // Cycles to watch a disabled ring, more than two round trips
  localparam int unsigned DEFERRED_QUIET = 2000;

  int              deferred_ring;
  longint unsigned deferred_ar_cycle[$];

  // Note every read of the watched ring. The check of disabled rings above fails any of them
  // while the ring is disabled.
  always @(posedge clk) begin
    if (!rst_n) begin
      deferred_ring = -1;
      deferred_ar_cycle.delete();
    end else if (directed && (deferred_ring >= 0) && axi.ar_valid && axi.ar_ready) begin
      automatic longint unsigned base = ring_base(deferred_ring);
      if ((axi.ar_addr >= base) && (axi.ar_addr < base + 64 * ring_size_cfg)) begin
        automatic int unsigned first = (axi.ar_addr - base) / TX_DESC_BYTES;
        automatic int unsigned last = first + ((axi.ar_len + 1) * 16 - 1) / TX_DESC_BYTES;
        deferred_ar_cycle.push_back(cycle);
        $display("[tb_txdma] ring %0d read of entries %0d to %0d at cycle %0d, ENABLE %0d",
                 deferred_ring, first, last, cycle, cfg.txr_enable[deferred_ring]);
      end
    end
  end

  task automatic wait_head(input int unsigned ring, input int unsigned index, input string what);
    int unsigned waited = 0;
    while (cfg.txr_head[ring] != RING_IDX_W'(index)) begin
      @(posedge clk);
      waited++;
      if (waited > DEFERRED_TIMEOUT) begin
        fail($sformatf(
             "ring %0d HEAD %0d never reached %0d (%s)", ring, cfg.txr_head[ring], index, what));
        return;
      end
    end
    $display("[tb_txdma] ring %0d HEAD at %0d at cycle %0d (%s)", ring, index, cycle, what);
  endtask

  task automatic wait_received(input int unsigned count);
    int unsigned waited = 0;
    while (received < count) begin
      @(posedge clk);
      waited++;
      if (waited > DEFERRED_TIMEOUT) begin
        fail($sformatf("frame %0d never reached the page store", count));
        return;
      end
    end
  endtask

  // Clear ENABLE of a ring at the AR of its first descriptor block
  task automatic disable_at_first_read(input int unsigned ring);
    longint unsigned cleared_at;
    while (!(axi.ar_valid && axi.ar_ready && (axi.ar_addr == ring_base(ring)))) @(posedge clk);
    cfg.txr_enable[ring] <= 1'b0;
    cleared_at = cycle;
    @(posedge clk);
    $display("[tb_txdma] ring %0d ENABLE cleared after the descriptor AR at cycle %0d", ring,
             cleared_at);
  endtask

  // Check that a disabled ring has kept HEAD on its first descriptor and sent nothing
  task automatic check_ring_waits(input int unsigned ring, input int unsigned base_received);
    repeat (DEFERRED_QUIET) @(posedge clk);
    if (cfg.txr_head[ring] != RING_IDX_W'(0)) begin
      fail($sformatf("ring %0d HEAD %0d moved while disabled, 0 expected", ring, cfg.txr_head[ring]
           ));
    end
    if (received != base_received) fail($sformatf("ring %0d sent while disabled", ring));
  endtask

  // One round on a fresh ring: a 192-byte inline frame whose descriptor is alone in the first
  // block, since the ring starts one entry before a 4 KB boundary, and whose three data entries
  // come in a later block. With disable_ring set, ENABLE is cleared in the cycle after the AR of the
  // first block, and the frame must wait, unfetched and with HEAD on its descriptor, until ENABLE
  // is set again. A 64-byte inline frame follows at entries 4 and 5.
  task automatic deferred_round(input int unsigned ring, input bit disable_ring, input bit error);
    longint unsigned enabled_at;
    int unsigned base_received = received;
    $display("[tb_txdma] round on ring %0d: ENABLE cleared %0d, data entries failing %0d", ring,
             disable_ring, error);
    deferred_ring = ring;
    deferred_ar_cycle.delete();

    // Post the long frame and, with the ring left enabled, the next one with it
    inline_rings = NUM_CLASSES'(1) << ring;
    inline_len   = INLINE_MAX;
    data_err_pct = error ? 100 : 0;
    post_frame(ring);
    data_err_pct = 0;
    inline_len   = 64;
    if (!disable_ring) post_frame(ring);

    // Check that the frame waits while the ring is disabled, also with a frame posted behind it
    if (disable_ring) begin
      disable_at_first_read(ring);
      post_frame(ring);
      check_ring_waits(ring, base_received);
      if (deferred_ar_cycle.size() != 1) begin
        fail($sformatf(
             "ring %0d: %0d reads while disabled, none expected", ring, deferred_ar_cycle.size() - 1
             ));
      end
      $display("[tb_txdma] ring %0d waits while disabled, enabling at cycle %0d", ring, cycle);
      cfg.txr_enable[ring] <= 1'b1;
      enabled_at = cycle;
    end

    wait_head(ring, 4, "long frame taken");
    wait_received(base_received + 1);
    if (disable_ring && ((deferred_ar_cycle.size() < 2) || (deferred_ar_cycle[1] <= enabled_at)))
    begin
      fail($sformatf("ring %0d: data entries not read after ENABLE was set again", ring));
    end
    wait_head(ring, 6, "next frame taken");
    wait_received(base_received + 2);
    deferred_ring = -1;
  endtask

  // Two 192-byte inline frames and a 64-byte one posted together, with ENABLE cleared at the AR
  // of the first descriptor. Nothing more of the ring may be read while it is disabled, and every
  // frame must go once ENABLE is set again.
  task automatic deferred_chain(input int unsigned ring);
    int unsigned base_received = received;
    $display("[tb_txdma] chain on ring %0d: three inline frames, ENABLE cleared", ring);
    deferred_ring = ring;
    deferred_ar_cycle.delete();

    // Post the three frames at once
    inline_rings = NUM_CLASSES'(1) << ring;
    inline_len   = INLINE_MAX;
    post_frame(ring);
    post_frame(ring);
    inline_len = 64;
    post_frame(ring);

    // Check that the ring waits, then that every frame goes
    disable_at_first_read(ring);
    check_ring_waits(ring, base_received);
    cfg.txr_enable[ring] <= 1'b1;
    wait_head(ring, 10, "every frame taken");
    wait_received(base_received + 3);
    deferred_ring = -1;
  endtask

  task automatic produce_deferred();
    if (test_name == "deferred_disable") begin
      deferred_round(0, 1'b1, 1'b0);
      deferred_round(1, 1'b1, 1'b0);
      deferred_chain(2);
    end else begin
      deferred_round(0, 1'b0, 1'b1);
      deferred_round(1, 1'b1, 1'b1);
    end
    frame_total = posted;
  endtask

  // ------------------------------------------------------------------
  // Main sequence
  // ------------------------------------------------------------------
  initial begin
    static int unsigned resets_done = 0;
    cycle = 0;
    last_progress = 0;
    posted = 0;
    received = 0;
    received_ok = 0;
    delivery_open = 1'b0;
    delivery_start = 0;
    delivery_end = 0;
    delivery_wire = 0;
    delivery_frames = 0;
    delivery_cycles = 0;
    delivery_id_sum = 0;
    delivery_desc_reads = 0;
    delivery_data_reads = 0;
    delivery_read_beats = 0;
    delivery_retired = 0;
    delivery_hold_sum = 0;
    producer_pause = 1'b0;
    producer_done = 1'b0;
    cpl_enable = 1'b0;
    cpl_reader_hold = 1'b0;
    rst_n = 1'b0;
    cfg.tx_enable = 1'b0;
    cfg.tx_stop = 1'b0;
    cfg.tx_clear = 1'b0;
    cfg.txr_enable = '0;
    cfg.launch_enable = '0;
    cfg.qbv_enable = '0;
    cfg.cbs_enable = '0;
    for (int r = 0; r < NUM_CLASSES; r++) begin
      cfg.txr_base[r] = ring_base(r);
      cfg.txr_size[r] = RING_IDX_W'(ring_size_cfg);
      cfg.txr_tail[r] = '0;
      sw_tail[r] = 0;
      arena_ptr[r] = 0;
    end
    cfg.txc_base = CPL_REGION + 40'hF00;
    cfg.txc_size = RING_IDX_W'(cpl_size_cfg);
    cfg.txc_head = '0;
    cfg.txc_coalesce = 16'(coalesce_cfg);
    repeat (10) @(posedge clk);

    // Every ring has CTRL.LAUNCH unless the test clears it. A class that the sink reports held
    // waits for its gate, so it has CTRL.QBV, and every other class has neither gate nor shaper.
    cfg.launch_enable = launch_rings;
    cfg.qbv_enable = hold_open ? '0 : hold_mask;
    rst_n <= 1'b1;
    @(posedge clk);
    // Program and start in the first cycle after reset
    cfg.tx_enable  <= 1'b1;
    cfg.txr_enable <= ring_mask;
    cpl_enable = 1'b1;

    fork
      if (directed) begin
        produce_deferred();
        producer_done = 1'b1;
      end else if (test_name == "full_class_blocks") begin
        produce_full_class();
        producer_done = 1'b1;
      end else begin
        while (posted < frame_total) begin
          int unsigned ring;
          if (producer_pause) begin
            @(posedge clk);
            continue;
          end
          if (line_sink) begin
            // Keep the inline share, but post to a ring of the chosen kind that has room, so a
            // ring that waits for the line never stalls the producer
            automatic logic [NUM_CLASSES-1:0] pool;
            automatic logic [NUM_CLASSES-1:0] open;
            pool = chance(inline_share) ? (ring_mask & inline_rings) : (ring_mask & ~inline_rings);
            if (pool == '0) pool = ring_mask;
            do begin
              open = '0;
              for (int r = 0; r < NUM_CLASSES; r++) begin
                open[r] = pool[r] &&
                    (ring_used(r) + 1 + INLINE_MAX / TX_DESC_BYTES < ring_size_cfg - 1);
              end
              if (open == '0) @(posedge clk);
            end while ((open == '0) && !producer_pause);
            if (open == '0) continue;
            do ring = $urandom % NUM_CLASSES; while (!open[ring]);
          end else if (inline_rings != '0) begin
            // Post inline and gather frames in the chosen share
            automatic logic [NUM_CLASSES-1:0] pool;
            pool = chance(inline_share) ? (ring_mask & inline_rings) : (ring_mask & ~inline_rings);
            do ring = $urandom % NUM_CLASSES; while (!pool[ring]);
          end else begin
            do ring = $urandom % NUM_CLASSES; while (!ring_mask[ring]);
          end
          post_frame(ring);
          if (!measure && chance(30)) @(posedge clk);
          if ((soft_resets != 0) && (resets_done < soft_resets)
              && (posted == (resets_done + 1) * frame_total / (soft_resets + 1))) begin
            resets_done++;
            soft_reset();
          end
        end
        producer_done = 1'b1;
      end
    join_none

    // Wait for every frame
    wait (producer_done);
    while (1) begin
      automatic int unsigned left = 0;
      for (int r = 0; r < NUM_CLASSES; r++) left += pending[r].size();
      if (left == 0) break;
      @(posedge clk);
    end
    cpl_enable = 1'b0;
    repeat (20) @(posedge clk);
    while (tx_cpl.valid || (cpl_expected.size() != 0)) @(posedge clk);
    repeat (2000) @(posedge clk);
    if (!cfg.txdma_idle) fail($sformatf("DMA not idle at the end"));

    report();
    if (errors == 0) begin
      $display("TEST PASSED %s", report_name);
    end else begin
      $display("[tb_txdma] %0d failures", errors);
    end
    $finish;
  end

  task automatic report();
    real seconds = real'(last_fr_cycle - first_fr_cycle) * 2.56e-9;
    real frame_rate = (seconds > 0.0) ? real'(received) / seconds : 0.0;
    real read_rate = (seconds > 0.0) ? real'(ar_count) / seconds : 0.0;
    real line_rate = (seconds > 0.0) ? real'(wire_bytes) * 8.0 / seconds : 0.0;
    $display("[tb_txdma] frames %0d (ok %0d), reads %0d, completion bursts %0d, records %0d",
             received, received_ok, ar_count, aw_count, cpl_checked);
    $display("[tb_txdma] ring-full events %0d, bus-error events %0d (failed bursts %0d)",
             ring_full_events, bus_error_events, error_bursts);
    // A read error and a write error in one cycle share one pulse
    if ((b_err_pct == 0) ? (bus_error_events != error_bursts)
        : ((bus_error_events > error_bursts) || ((bus_error_events == 0) != (error_bursts == 0)))) begin
      fail("bus-error events do not match failed bursts");
    end
    if (cpl_resize) begin
      $display("[tb_txdma] completion ring resized %0d times, %0d with a record offered",
               cpl_resizes, cpl_resizes_offered);
      if (cpl_resizes_offered == 0) fail("no resize in a cycle with a record offered");
    end
    if ((test_name == "cpl_full") && (ring_full_events == 0))
      fail($sformatf("completion ring never filled"));
    if (pool_full && ((bad_kind_seen[4] == 0) || (bad_kind_seen[7] == 0))) begin
      fail("both malformed kinds were not posted under the full pool");
    end
    if (test_name == "malformed") begin
      for (int k = 1; k <= 9; k++) begin
        if (bad_kind_seen[k] == 0) fail($sformatf("malformed kind %0d never posted", k));
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (hold_mask[c] && !full_seen[c]) fail($sformatf("held class %0d never became full", c));
    end
    if (test_name == "full_class_blocks") begin
      $display("[tb_txdma] ring %0d: %0d reads with its class full, %0d blocks held at most %s",
               FULL_RING, full_reads, full_held_max, "in the hold");
      if (full_reads == 0) fail($sformatf("ring %0d never fetched with its class full", FULL_RING));
    end
    if (hold_mask == '1) begin
      $display("[tb_txdma] buffer reads in the second half of the hold: %0d", held_reads);
      if (held_reads != 0) fail($sformatf("%0d buffer reads with every class full", held_reads));
    end
    if (line_sink) begin
      real window_s = real'(window_cycles) * 2.56e-9;
      real sink_frames = (window_s > 0.0) ? real'(window_frames) / window_s : 0.0;
      real sink_rate = (window_sent + window_idle != 0) ?
          25.0e9 * real'(window_sent) / real'(window_sent + window_idle) : 0.0;
      $display(
          "[tb_txdma] window %0d cycles, %0d frames started, line idle %0.3f%%", window_cycles,
          window_frames,
          (window_sent + window_idle != 0) ? 100.0 * real'(window_idle) / real'(window_sent + window_idle) : 100.0);
      $display("[tb_txdma] read IDs busy %0.2f on average, reservation held %0.1f%% of cycles",
               (window_cycles != 0) ? real'(window_ids) / real'(window_cycles) : 0.0,
               (window_cycles != 0) ? 100.0 * real'(window_rsv_wait) / real'(window_cycles) : 0.0);
      $display("[tb_txdma] sustained %0.2f M frames/s, %0.2f Gb/s of wire time",
               sink_frames / 1.0e6, sink_rate / 1.0e9);
      if (window_cycles == 0) fail("no measurement window");
      // Compare at the printed precision
      if (rate_check && (sink_rate < 24.995e9)) begin
        fail($sformatf(
             "below 25 Gb/s line rate with MACsec overhead (%0.2f Gb/s)", sink_rate / 1.0e9));
      end
    end else if (block_frames) begin
      real span = real'(delivery_end - delivery_start) * 2.56e-9;
      real rate = (span > 0.0) ? real'(delivery_wire) * 8.0 / span : 0.0;
      longint unsigned reads = delivery_desc_reads + delivery_data_reads;
      $display("[tb_txdma] window %0d frames over %0d cycles, %0d descriptor and %0d data reads",
               delivery_frames, delivery_end - delivery_start, delivery_desc_reads,
               delivery_data_reads);
      $display("[tb_txdma] %0.1f bytes a read, %0.3f reads a frame, ID held %0.1f cycles a read",
               (reads != 0) ? 16.0 * real'(delivery_read_beats) / real'(reads) : 0.0,
               (delivery_frames != 0) ? real'(reads) / real'(delivery_frames) : 0.0,
               (delivery_retired != 0) ? real'(delivery_hold_sum) / real'(delivery_retired) : 0.0);
      $display("[tb_txdma] read IDs busy %0.2f on average, delivered %0.2f Gb/s of wire time",
               (delivery_cycles != 0) ? real'(delivery_id_sum) / real'(delivery_cycles) : 0.0,
               rate / 1.0e9);
      if (delivery_frames == 0) fail("no measurement window");
      if (rate < 25.0e9) begin
        fail($sformatf("below 25 Gb/s line rate with MACsec overhead (%0.2f Gb/s)", rate / 1.0e9));
      end
    end else if (measure) begin
      $display("[tb_txdma] sustained %0.2f M frames/s, %0.2f M reads/s, %0.2f Gb/s of wire time",
               frame_rate / 1.0e6, read_rate / 1.0e6, line_rate / 1.0e9);
      if (line_rate < 25.0e9) begin
        fail($sformatf(
             "below 25 Gb/s line rate with MACsec overhead (%0.2f Gb/s)", line_rate / 1.0e9));
      end
    end
  endtask

endmodule
