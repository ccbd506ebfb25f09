// Line rate of mixed inline and gathered streams

  // Tests of this group, one process each
  `TB_TEST(tx_mix)

  // Rings from 0 up are kept full: a ring that holds no more than MIX_RING_LOW frames ahead of
  // its HEAD gets MIX_BATCH more and one TAIL write
  localparam int MIX_RINGS_MAX = 2;
  localparam int MIX_RING_LOW = 24;
  localparam int MIX_BATCH = 16;
  localparam int MIX_BATCHES = 24;
  localparam int MIX_SHORT_LEN = 64;
  localparam int MIX_PIECE_MAX = 700;
  localparam int MIX_LONG_PIECES = 3;
  localparam int MIX_LONG_ALIGN = 256;
  // One transmit SC without an SCI, GCM-AES-128 with confidentiality at offset 0
  localparam int MIX_SC = 3;
  localparam int MIX_AN = 1;

  // Start-up interval that "Transmit reads and line rate" allows these streams, whose rings
  // start with inline frames and do not count as gathered
  localparam longint MIX_START_CYCLES = 3200;

  // Post one frame of a mixed stream. The random stream follows the mixed rows of "Transmit reads
  // and line rate", and the periodic one sends 15 short frames, then one of FRAME_MAX bytes.
  // Every frame that is not a short inline one is gathered in the fewest pieces of at most
  // MIX_PIECE_MAX bytes.
  task automatic mix_post(int cls, bit periodic, int inline_share, int index);
    byte unsigned frame[$];
    tb_tx_post post;
    int length;
    int buffers;
    int pick;
    length  = MIX_SHORT_LEN;
    buffers = 0;
    if (periodic) begin
      if (index % MIX_BATCH == MIX_BATCH - 1) begin
        length  = FRAME_MAX;
        buffers = MIX_LONG_PIECES;
      end
    end else if (int'($urandom_range(99)) >= inline_share) begin
      pick = int'($urandom_range(9));
      length = (pick == 0) ? 60 : (pick == 1) ? FRAME_MAX : 60 + int'($urandom_range(
          FRAME_MAX - 60));
      buffers = (length + MIX_PIECE_MAX - 1) / MIX_PIECE_MAX;
    end
    random_frame(length, -1, 0, frame);
    tb_top.sw.tx_send(cls, 1'b0, '0, MIX_SC, 1'b1, frame, buffers, post);
  endtask

  // Frames of a ring that the DMA has not yet parsed, those from HEAD up to TAIL
  task automatic mix_waiting(int cls, output int waiting);
    logic [31:0] head;
    int size;
    int ahead;
    tb_top.sw.csr_read(REG_TXR_BASE + 16'(TXR_STRIDE * cls) + TXR_HEAD, head);
    size = tb_top.sw.tx_ring_size[cls];
    ahead = (tb_top.sw.tx_tail[cls] - int'(head[15:0]) + size) % size;
    waiting = 0;
    // Skip completed posts, which include those of earlier laps of the ring at the same indices
    foreach (tb_top.sw.posts[i]) begin
      if (tb_top.sw.posts[i].cls == cls && !tb_top.sw.posts[i].done
          && (tb_top.sw.posts[i].desc_index - int'(head[15:0]) + size) % size < ahead)
        waiting++;
    end
  endtask

  // Post a batch on a ring and move its TAIL once
  task automatic mix_batch(int cls, bit periodic, int inline_share, inout int posted);
    for (int i = 0; i < MIX_BATCH; i++) begin
      mix_post(cls, periodic, inline_share, posted);
      posted++;
    end
    tb_top.sw.csr_write(REG_TXR_BASE + 16'(TXR_STRIDE * cls) + TXR_TAIL, tb_top.sw.tx_tail[cls]);
  endtask

  // Streams of 64-byte inline frames mixed with gathered frames of up to FRAME_MAX bytes on one
  // or two full rings. Every start position after the start-up interval must be taken.
  task automatic test_tx_mix();
    int rings;
    int inline_share;
    int latency;
    int batch_count;
    bit periodic;
    int posted[MIX_RINGS_MAX];
    int batches[MIX_RINGS_MAX];
    bit open;
    tb_tx_post by_time[string];
    longint tail_cycle;
    longint stop_cycle;
    int wire_first;
    int wire_last;
    int first;
    int last;
    int lost_count;
    longint lost_bytes;
    longint lost_largest;
    longint lost_earliest;
    longint lost_latest;
    longint span;
    longint cycles;

    // Read the stream, latency and run length
    rings = MIX_RINGS_MAX;
    inline_share = 85;
    latency = 0;
    batch_count = MIX_BATCHES;
    void'($value$plusargs("mix_inline=%d", inline_share));
    void'($value$plusargs("mix_latency=%d", latency));
    void'($value$plusargs("mix_batches=%d", batch_count));
    void'($value$plusargs("mix_rings=%d", rings));
    if (rings < 1 || rings > MIX_RINGS_MAX) begin
      fail($sformatf("mix_rings=%0d, not 1 to %0d", rings, MIX_RINGS_MAX));
      return;
    end
    periodic = $test$plusargs("mix_periodic");
    set_memory_random(1);
    tb_top.mem.stall_r = 0;
    tb_top.mem.stall_w = 0;
    if (latency > 0) begin
      tb_top.mem.latency_min = latency;
      tb_top.mem.latency_max = latency;
    end
    start();
    tx_macsec_sc(MIX_SC, MIX_AN, SUITE_GCM_AES_128, 1'b0, 1'b1, OFFSET_0);
    tb_top.sw.sa_commit();
    tb_top.sw.gather_piece_max = MIX_PIECE_MAX;
    tb_top.sw.gather_even = 1;
    tb_top.sw.gather_within_4k = 1;
    tb_top.sw.gather_align = periodic ? MIX_LONG_ALIGN : 0;
    $display("%s: %s stream on %0d ring(s), read latency %0d to %0d cycles, %0d batches", name,
             periodic ? "periodic" : $sformatf("%0d %% inline", inline_share), rings,
             tb_top.mem.latency_min, tb_top.mem.latency_max, batch_count);

    // Fill the rings, then start them
    tb_top.sw.hold_tail = 1;
    for (int r = 0; r < rings; r++) begin
      posted[r] = 0;
      for (int i = 0; i < 2 * MIX_BATCH; i++) begin
        mix_post(r, periodic, inline_share, posted[r]);
        posted[r]++;
      end
      batches[r] = 2;
    end
    wire_first = tb_top.pcs_tx.frames.size();
    tail_cycle = tb_top.cycle;
    tb_top.sw.tx_flush_tails();

    // Keep the rings full, and end the measure when the first ring gets its last batch
    stop_cycle = 0;
    open = 1;
    while (open) begin
      tb_top.sw.tx_poll();
      for (int r = 0; r < rings; r++) begin
        int waiting;
        if (batches[r] == batch_count) continue;
        mix_waiting(r, waiting);
        if (waiting <= MIX_RING_LOW) begin
          mix_batch(r, periodic, inline_share, posted[r]);
          batches[r]++;
          if (batches[r] == batch_count && stop_cycle == 0) stop_cycle = tb_top.cycle;
          $display("%s: batch %0d of ring %0d posted in cycle %0d", name, batches[r], r,
                   tb_top.cycle - tail_cycle);
        end
      end
      open = 0;
      for (int r = 0; r < rings; r++) open |= batches[r] < batch_count;
      repeat (20) @(posedge clk);
    end
    tb_top.sw.hold_tail = 0;
    tx_check_all();

    // Measure from the end of the start-up interval
    wire_last = tb_top.pcs_tx.frames.size() - 1;
    while (wire_last > wire_first && tb_top.pcs_tx.frames[wire_last].start_cycle >= stop_cycle)
      wire_last--;
    first = tx_first_after(wire_first, wire_last, tail_cycle, MIX_START_CYCLES);
    last = wire_last;
    if (last - first < THROUGHPUT_MIN_WINDOW) begin
      fail($sformatf("measured window of %0d frames, below %0d", last - first,
                     THROUGHPUT_MIN_WINDOW));
      return;
    end
    span = tx_line_span(first, last);
    cycles = tb_top.pcs_tx.frames[last].start_cycle - tb_top.pcs_tx.frames[first].start_cycle;
    $display("%s", $sformatf(
             {"%s: %.3f Gb/s over frames %0d to %0d from %0d cycles after the first TAIL write, ",
              "%0d cycles for a line-rate span of %0d bytes"},
             name,
             tx_rate(first, last),
             first,
             last,
             tb_top.pcs_tx.frames[first].start_cycle - tail_cycle,
             cycles,
             span
             ));

    // List every lost start position with the frame after it
    foreach (tb_top.sw.posts[i]) begin
      if (tb_top.sw.posts[i].done && tb_top.sw.posts[i].status == TX_ST_OK)
        by_time[$sformatf("%h", tb_top.sw.posts[i].cpl_time)] = tb_top.sw.posts[i];
    end
    lost_count = 0;
    lost_bytes = 0;
    lost_largest = 0;
    lost_earliest = 0;
    lost_latest = 0;
    for (int i = first; i < last; i++) begin
      tb_wire_frame w;
      tb_wire_frame next;
      tb_tx_post post;
      string key;
      longint lost;
      longint after_tail;
      w = tb_top.pcs_tx.frames[i];
      next = tb_top.pcs_tx.frames[i+1];
      lost = 8 * (next.start_cycle - w.start_cycle) + next.start_lane - w.start_lane
           - (w.data.size() + PREAMBLE_BYTES + GAP_BYTES + 3) / 4 * 4;
      if (lost <= 0) continue;
      after_tail = next.start_cycle - tail_cycle;
      if (lost_count == 0) lost_earliest = after_tail;
      lost_latest = after_tail;
      lost_count++;
      lost_bytes += lost;
      if (lost > lost_largest) lost_largest = lost;
      key = $sformatf("%h", next.sfd_time);
      if (by_time.exists(key)) begin
        post = by_time[key];
        $display("%s: %0d bytes idle before frame %0d, %0d cycles after the first TAIL write, %s",
                 name, lost, i + 1, after_tail, $sformatf(
                 "class %0d, FRAME_LEN %0d, %0d buffers", post.cls, post.frame.size(), post.buffers
                 ));
      end else begin
        $display("%s: %0d bytes idle before frame %0d, %0d cycles after the first TAIL write",
                 name, lost, i + 1, after_tail);
      end
    end
    if (lost_count != 0 || 8 * cycles > span + THROUGHPUT_EDGE_BYTES) begin
      fail($sformatf(
           {"%0d start positions lost after the start-up interval, %0d bytes in all and at most ",
            "%0d in one, %0d to %0d cycles after the first TAIL write"},
           lost_count,
           lost_bytes,
           lost_largest,
           lost_earliest,
           lost_latest
           ));
    end else begin
      $display("%s: no start position lost over %0d frames", name, last - first + 1);
    end
  endtask
