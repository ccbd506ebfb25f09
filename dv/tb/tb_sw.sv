// Driver tasks over the bus-functional models

module tb_sw
  import ul_pkg::*;
  import ul_model_pkg::*;
  import tb_pkg::*;
(
    input logic clk
);

  // Host memory layout
  localparam logic [39:0] TX_RING_BASE = 40'h01_0000_0000;
  localparam logic [39:0] TX_RING_STRIDE = 40'h00_0001_0000;
  localparam logic [39:0] TXC_RING_BASE = 40'h01_0010_0000;
  localparam logic [39:0] RX_BUFRING_BASE = 40'h01_0020_0000;
  localparam logic [39:0] RX_CPLRING_BASE = 40'h01_0030_0000;
  localparam logic [39:0] RX_CPLRING_STRIDE = 40'h00_0001_0000;
  localparam logic [39:0] RX_BUFFER_BASE = 40'h02_0000_0000;
  localparam logic [39:0] RX_BUFFER_STRIDE = 40'h00_0100_0000;
  localparam logic [39:0] GATHER_BASE = 40'h03_0000_0000;
  localparam int TX_RING_SIZE = 256;
  localparam int TXC_RING_SIZE = 1024;
  localparam int RX_BUF_RING_SIZE = 64;
  localparam int RX_CPL_RING_SIZE = 1024;
  localparam int RX_BUFFER_BYTES = 4096;

  // Ring places and sizes that software has configured
  logic [39:0] tx_ring_addr[NUM_CLASSES];
  int tx_ring_size[NUM_CLASSES] = '{default: TX_RING_SIZE};
  logic [39:0] txc_ring_addr = TXC_RING_BASE;
  int txc_ring_size = TXC_RING_SIZE;

  initial foreach (tx_ring_addr[c]) tx_ring_addr[c] = TX_RING_BASE + TX_RING_STRIDE * 40'(c);

  int tx_tail[NUM_CLASSES];
  int tx_head[NUM_CLASSES];
  int txc_head;
  int rx_buf_tail[RX_RINGS];
  int rx_cpl_head[RX_RINGS];
  int rx_last_buf[RX_RINGS];
  logic [39:0] gather_next = GATHER_BASE;
  // Start every gather buffer on a multiple of this many bytes when it is above 0
  int gather_align = 0;
  // Cut gather buffers at most this many bytes long when above 0
  int gather_piece_max = 0;
  // Cut gather buffers of equal length, the first ones a byte longer
  bit gather_even = 0;
  // Move a gather buffer that would cross a 4 KB boundary to start on that boundary
  bit gather_within_4k = 0;
  int next_cookie = 1;
  int errors;
  // Set to post descriptors without moving TAIL, for tx_flush_tails to start them at once
  bit hold_tail;
  // Rings that init_block leaves without posted buffers
  bit rx_ring_no_buffers[RX_RINGS];

  tb_tx_post posts[$];
  tb_tx_post by_cookie[int];
  int tx_completions;
  int rx_completions;

  // Key material kept for the post-run decryption
  string key_lines[$];

  // Registers
  task automatic csr_write(logic [15:0] addr, logic [31:0] data,
                           logic [1:0] expect_resp = AXI_RESP_OKAY);
    logic [1:0] resp;
    tb_top.csr.write(addr, data, resp);
    if (resp !== expect_resp) begin
      $error("csr: write %08h to %04h returned %0d, expected %0d", data, addr, resp, expect_resp);
      errors++;
    end
  endtask

  task automatic csr_read(logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] expect_resp = AXI_RESP_OKAY);
    logic [1:0] resp;
    tb_top.csr.read(addr, data, resp);
    if (resp !== expect_resp) begin
      $error("csr: read of %04h returned %0d, expected %0d", addr, resp, expect_resp);
      errors++;
    end
  endtask

  // Write registers in order; config tasks use this so that one write call site serves them all
  task automatic csr_write_list(logic [15:0] addrs[$], logic [31:0] values[$],
                                logic [1:0] last_resp = AXI_RESP_OKAY);
    foreach (addrs[i]) begin
      csr_write(addrs[i], values[i], (i == addrs.size() - 1) ? last_resp : AXI_RESP_OKAY);
    end
  endtask

  // Poll a register until (value & mask) == want
  task automatic csr_poll(logic [15:0] addr, logic [31:0] mask, logic [31:0] want,
                          int max_reads = 5000);
    logic [31:0] value;
    for (int i = 0; i < max_reads; i++) begin
      csr_read(addr, value);
      if ((value & mask) == want) return;
    end
    $error("csr: %04h stayed at %08h, waiting for %08h under mask %08h", addr, value, want, mask);
    errors++;
  endtask

  // ---------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------
  task automatic init_block(bit rate_10g);
    logic [31:0] value;
    csr_read(REG_ID, value);
    if (value !== ID_VALUE) begin
      $error("init: ID reads %08h, expected %08h", value, ID_VALUE);
      errors++;
    end
    csr_poll(REG_STATUS, 32'(1 << STATUS_SWEEP_BUSY), 32'h0);
    csr_read(REG_TX_LATENCY, value);
    if (value !== TX_LATENCY) begin
      $error("init: TX_LATENCY reads %0d, the package says %0d", value, TX_LATENCY);
      errors++;
    end
    rate10 = rate_10g;
    csr_write(REG_CTRL, 32'(rate_10g) << CTRL_RATE_10G);
    setup_txc();
    for (int r = 0; r < RX_RINGS; r++) setup_rx_ring(r, !rx_ring_no_buffers[r]);
    csr_write(REG_CTRL,
              (32'(rate_10g) << CTRL_RATE_10G) | (1 << CTRL_TX_ENABLE) | (1 << CTRL_RX_ENABLE));
  endtask

  // Transmit ring of a class
  task automatic setup_tx_ring(int cls, bit launch, bit qbv = 0, bit cbs = 0);
    logic [15:0] base;
    logic [39:0] ring;
    base = REG_TXR_BASE + 16'(TXR_STRIDE * cls);
    ring = TX_RING_BASE + TX_RING_STRIDE * 40'(cls);
    tx_ring_addr[cls] = ring;
    tx_ring_size[cls] = TX_RING_SIZE;
    tx_tail[cls] = 0;
    tx_head[cls] = 0;
    csr_write_list(
        '{base + TXR_CTRL, base + TXR_ADDR_L, base + TXR_ADDR_H, base + TXR_SIZE, base + TXR_CTRL},
        '{
            0,
            ring[31:0],
            32'(ring[39:32]),
            TX_RING_SIZE,
            (
            1 << TXR_CTRL_ENABLE
            ) | (
            32'(launch) << TXR_CTRL_LAUNCH
            ) | (
            32'(qbv) << TXR_CTRL_QBV
            ) | (
            32'(cbs) << TXR_CTRL_CBS
            )
        });
  endtask

  task automatic setup_txc();
    csr_write_list('{REG_TXC_ADDR_L, REG_TXC_ADDR_H, REG_TXC_SIZE, REG_TXC_HEAD, REG_TXC_COALESCE},
                   '{TXC_RING_BASE[31:0], 32'(TXC_RING_BASE[39:32]), TXC_RING_SIZE, 0, 16});
    txc_ring_addr = TXC_RING_BASE;
    txc_ring_size = TXC_RING_SIZE;
    txc_head = 0;
  endtask

  // Receive ring with every buffer but one posted, or none
  task automatic setup_rx_ring(int r, bit post_buffers = 1);
    logic [15:0] base;
    logic [39:0] bufring;
    logic [39:0] cplring;
    base = REG_RXR_BASE + 16'(RXR_STRIDE * r);
    bufring = RX_BUFRING_BASE + 40'(r * RX_BUF_RING_SIZE * RX_BUFDESC_BYTES);
    cplring = RX_CPLRING_BASE + RX_CPLRING_STRIDE * 40'(r);
    for (int i = 0; i < RX_BUF_RING_SIZE; i++) begin
      rx_bufdesc_t d;
      d = '0;
      d.buf_addr = 64'(rx_buffer_addr(r, i));
      d.buf_len = RX_BUFFER_BYTES;
      tb_top.mem.write_word(bufring + 40'(16 * i), 16, 512'(d));
    end
    rx_cpl_head[r] = 0;
    rx_last_buf[r] = 0;
    rx_buf_tail[r] = post_buffers ? RX_BUF_RING_SIZE - 1 : 0;
    csr_write_list(
        '{
            base + RXR_CTRL,
            base + RXR_BUF_ADDR_L,
            base + RXR_BUF_ADDR_H,
            base + RXR_BUF_SIZE,
            base + RXR_CPL_ADDR_L,
            base + RXR_CPL_ADDR_H,
            base + RXR_CPL_SIZE,
            base + RXR_CPL_HEAD,
            base + RXR_CTRL,
            base + RXR_BUF_TAIL
        },
        '{
            0,
            bufring[31:0],
            32'(bufring[39:32]),
            RX_BUF_RING_SIZE,
            cplring[31:0],
            32'(cplring[39:32]),
            RX_CPL_RING_SIZE,
            0,
            1 << RXR_CTRL_ENABLE,
            rx_buf_tail[r]
        });
  endtask

  function automatic logic [39:0] rx_buffer_addr(int r, int index);
    return RX_BUFFER_BASE + RX_BUFFER_STRIDE * 40'(r) + 40'(index * RX_BUFFER_BYTES);
  endfunction

  // ---------------------------------------------------------------------
  // MACsec
  // ---------------------------------------------------------------------
  // Key bytes are given first byte first, as the AES key is written
  task automatic sa_install(bit rx, int sc, int an, suite_e suite, logic [255:0] key,
                            logic [31:0] ssci, logic [95:0] salt, logic [63:0] init_pn = 64'd1,
                            bit expect_refused = 0);
    int slot;
    logic [255:0] aligned;
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    slot = rx ? RX_SLOT_BASE + 4 * sc + an : 4 * sc + an;
    // A 128-bit key sits in bits [127:0] with its first byte at [127:120]
    aligned = suite_is_256(suite) ? key : {128'h0, key[255:128]};
    addrs.delete();
    values.delete();
    for (int i = 0; i < 8; i++) begin
      addrs.push_back(REG_KEY_WORD + 16'(4 * i));
      values.push_back(aligned[32*i+:32]);
    end
    addrs.push_back(REG_KEY_SSCI);
    values.push_back(ssci);
    for (int i = 0; i < 3; i++) begin
      addrs.push_back(REG_KEY_SALT + 16'(4 * i));
      values.push_back(salt[32*i+:32]);
    end
    addrs  = {addrs, REG_KEY_INIT_PN_L, REG_KEY_INIT_PN_H, REG_KEY_INSTALL};
    values = {values, init_pn[31:0], init_pn[63:32], 32'(slot) | (32'(suite) << 8)};
    csr_write_list(addrs, values, expect_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY);
    if (expect_refused) return;
    csr_poll(REG_KEY_STATUS, 32'h3, 32'h2);
    csr_write(REG_KEY_STATUS, 32'h2);
    secy_model.install(slot, suite, init_pn);
    key_lines.push_back($sformatf(
                        "key %s %0d %0d %0d %0d %064h %08h %024h",
                        rx ? "rx" : "tx",
                        sc,
                        an,
                        int'(suite),
                        slot,
                        key,
                        ssci,
                        salt
                        ));
  endtask

  task automatic tx_sc_config(int sc, int encoding_an, bit include_sci, bit confidentiality,
                              conf_offset_e offset, logic [63:0] sci, bit enable = 1);
    logic [15:0] base;
    tx_sc_t s;
    base = REG_TX_SC_TABLE + 16'(TX_SC_STRIDE * sc);
    csr_write_list('{base, base + 4, base + 8},
                   '{
                       32'(
                       enable
                       ) | (
                       32'(encoding_an) << 1
                       ) | (
                       32'(include_sci) << 3
                       ) | (
                       32'(confidentiality) << 6
                       ) | (
                       32'(offset) << 8
                       ),
                       sci[31:0],
                       sci[63:32]
                   });
    s = '0;
    s.enable = enable;
    s.encoding_an = AN_W'(encoding_an);
    s.include_sci = include_sci;
    s.confidentiality = confidentiality;
    s.offset = offset;
    s.sci = sci;
    secy_model.tx_sc[sc] = s;
    key_lines.push_back($sformatf(
                        "txsc %0d %0d %0d %0d %0d %016h",
                        sc,
                        encoding_an,
                        include_sci,
                        confidentiality,
                        int'(offset),
                        sci
                        ));
  endtask

  task automatic tx_sa_config(int sc, int an, bit in_use, suite_e suite);
    csr_write(REG_TX_SA_TABLE + 16'(TX_SA_STRIDE * (4 * sc + an)), 32'(in_use) | (32'(suite) << 4));
    secy_model.tx_in_use[4*sc+an] = in_use;
  endtask

  task automatic rx_sc_config(int sc, logic [63:0] sci, bit enable = 1,
                              conf_offset_e offset = OFFSET_0);
    logic [15:0] base;
    base = REG_RX_SC_TABLE + 16'(RX_SC_STRIDE * sc);
    csr_write_list('{base, base + 4, base + 8},
                   '{32'(enable) | (32'(offset) << 8), sci[31:0], sci[63:32]});
    secy_model.rx_sc[sc].enable = enable;
    secy_model.rx_sc[sc].sci = sci;
  endtask

  task automatic rx_sa_config(int sc, int an, bit in_use, suite_e suite);
    csr_write(REG_RX_SA_TABLE + 16'(RX_SA_STRIDE * (4 * sc + an)), 32'(in_use) | (32'(suite) << 4));
    secy_model.rx_in_use[4*sc+an] = in_use;
  endtask

  task automatic sa_commit();
    csr_write(REG_SA_COMMIT, 1);
    csr_poll(REG_SA_STATUS, 32'h3, 32'h0);
  endtask

  task automatic rx_secy_config(validate_e validate, bit replay_protect, int window);
    csr_write_list('{REG_RX_SECY_CTRL, REG_RX_REPLAY_WINDOW},
                   '{32'(validate) | (32'(replay_protect) << 4), window});
    secy_model.validate = validate;
    secy_model.replay_protect = replay_protect;
    secy_model.replay_window = longint'(window);
  endtask

  // ---------------------------------------------------------------------
  // Gate list
  // ---------------------------------------------------------------------
  ul_gcl_list admin = new();

  task automatic gcl_load(ptp_time_t base_time, longint unsigned cycle_ns, logic [7:0] gates[$],
                          longint unsigned intervals[$]);
    logic [15:0] addrs [$];
    logic [31:0] values[$];
    addrs = '{
        REG_GCL_ADMIN_BASE_NS,
        REG_GCL_ADMIN_BASE_SEC_L,
        REG_GCL_ADMIN_BASE_SEC_H,
        REG_GCL_ADMIN_CYCLE_NS,
        REG_GCL_ADMIN_EXT_NS,
        REG_GCL_ADMIN_LEN
    };
    values = '{
        32'(base_time.ns),
        base_time.sec[31:0],
        32'(base_time.sec[47:32]),
        32'(cycle_ns),
        0,
        gates.size()
    };
    foreach (gates[i]) begin
      addrs = {addrs, REG_GCL_ADMIN_LIST + 16'(8 * i), REG_GCL_ADMIN_LIST + 16'(8 * i + 4)};
      values = {values, 32'(gates[i]), 32'(intervals[i])};
      admin.gates[i] = gates[i];
      admin.interval_ns[i] = intervals[i];
    end
    csr_write_list(addrs, values);
    admin.base = mtime_of_ptp(base_time);
    admin.cycle_ns = cycle_ns;
    admin.length = gates.size();
  endtask

  task automatic gcl_commit();
    logic [31:0] status;
    csr_write(REG_GCL_COMMIT, 1);
    gcl_model.commit(admin, clock_model.now(tb_top.cycle + AHEAD_CYCLES));
    csr_read(REG_GCL_STATUS, status);
    if (status[GCL_STATUS_ERROR]) begin
      $error("gcl: commit set ERROR, status %08h", status);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------
  logic [1:0] resp_scratch;

  task automatic phc_adjust(longint ppb);
    tb_top.csr.write(REG_PHC_ADJ_PPB, 32'(ppb), resp_scratch);
    check_adjust("ADJ_PPB");
    if (resp_scratch == AXI_RESP_OKAY)
      clock_model.write_incr(tb_top.csr.write_cycle, incr_of_ppb(ppb));
  endtask

  task automatic phc_step(longint ns);
    tb_top.csr.write(REG_PHC_STEP_NS, 32'(ns), resp_scratch);
    check_adjust("STEP_NS");
    clock_model.write_step(tb_top.csr.write_cycle, ns);
  endtask

  // Slew by a signed number of nanoseconds over at least a number of cycles
  task automatic phc_slew(longint ns, int unsigned cycles);
    csr_write(REG_PHC_SLEW_CYCLES, cycles);
    tb_top.csr.write(REG_PHC_SLEW_NS, 32'(ns), resp_scratch);
    check_adjust("SLEW_NS");
    clock_model.write_slew(tb_top.csr.write_cycle, ns, longint'(cycles));
  endtask

  // The response of an adjustment must wait until it has reached time now
  function automatic void check_adjust(string name);
    longint applied;
    applied = clock_model.apply_cycle(tb_top.csr.write_cycle);
    if (resp_scratch !== AXI_RESP_OKAY) begin
      $error("phc: %s write returned %0d", name, resp_scratch);
      errors++;
    end
    if (tb_top.csr.b_cycle < applied) begin
      $error("phc: %s response in cycle %0d, before the change reaches time now in cycle %0d",
             name, tb_top.csr.b_cycle, applied);
      errors++;
    end
  endfunction

  // Time now snapshot, with the cycles of the read's address and data handshakes
  task automatic phc_read(output mtime_t value, output longint first_cycle,
                          output longint last_cycle);
    logic [31:0] frac;
    logic [31:0] ns;
    logic [31:0] sec_l;
    logic [31:0] sec_h;
    ptp_time_t t;
    csr_read(REG_PHC_TIME_FRAC, frac);
    first_cycle = tb_top.csr.ar_cycle;
    last_cycle  = tb_top.csr.r_cycle;
    csr_read(REG_PHC_TIME_NS, ns);
    csr_read(REG_PHC_TIME_SEC_L, sec_l);
    csr_read(REG_PHC_TIME_SEC_H, sec_h);
    t.sec  = {sec_h[15:0], sec_l};
    t.ns   = ns[NS_W-1:0];
    t.frac = frac;
    value  = mtime_of_ptp(t);
  endtask

  // ---------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------
  // Post a frame; inline when at most 192 bytes unless buffers (1 to 4) is given
  task automatic tx_send(int queue, bit launch, mtime_t launch_time, int sc, bit macsec,
                         const ref byte unsigned frame[$], input int buffers = -1,
                         output tb_tx_post post);
    tx_desc_t d;
    int entries;
    int size;
    logic [39:0] ring;
    logic [39:0] entry_addr;
    ptp_time_t lt;
    post = new();
    post.cookie = next_cookie;
    next_cookie = (next_cookie == 65535) ? 1 : next_cookie + 1;
    post.cls = queue;
    post.sc = sc;
    post.macsec = macsec;
    post.launch = launch;
    post.launch_time = launch_time;
    post.frame = frame;
    if (buffers < 0) buffers = (frame.size() <= INLINE_MAX) ? 0 : 1;
    post.buffers = buffers;
    entries = 1 + ((buffers == 0) ? (frame.size() + 63) / 64 : 0);

    // Wait for room in the ring
    size = tx_ring_size[queue];
    while ((tx_tail[queue] - tx_head[queue] + size) % size + entries >= size) begin
      logic [31:0] head;
      csr_read(REG_TXR_BASE + 16'(TXR_STRIDE * queue) + TXR_HEAD, head);
      tx_head[queue] = int'(head[15:0]);
      if ((tx_tail[queue] - tx_head[queue] + size) % size + entries >= size)
        repeat (50) @(posedge clk);
    end

    // Descriptor
    d = '0;
    d.frame_len = 16'(frame.size());
    d.sc = 8'(sc);
    d.cookie = 16'(post.cookie);
    d.flags = 8'((32'(launch) << TXD_FLAG_LAUNCH) | (32'(macsec) << TXD_FLAG_MACSEC)
                 | (32'(buffers == 0) << TXD_FLAG_INLINE));
    d.num_buffers = 8'(buffers);
    if (launch) begin
      lt = ptp_of_mtime(launch_time);
      d.launch_sec = 64'(lt.sec);
      d.launch_ns = 32'(lt.ns);
      d.launch_frac = lt.frac;
    end
    if (buffers > 0) begin
      int lengths[4];
      int remaining;
      logic [63:0] addrs[4];
      remaining = frame.size();
      for (int i = 0; i < buffers; i++) begin
        if (gather_even) begin
          lengths[i] = remaining / (buffers - i) + ((remaining % (buffers - i) != 0) ? 1 : 0);
        end else if (gather_piece_max > 0) begin
          int shortest;
          int longest;
          shortest = remaining - gather_piece_max * (buffers - 1 - i);
          if (shortest < 1) shortest = 1;
          longest = remaining - (buffers - 1 - i);
          if (longest > gather_piece_max) longest = gather_piece_max;
          lengths[i] = shortest + int'($urandom_range(longest - shortest));
        end else begin
          lengths[i] = (i == buffers - 1) ? remaining :
              1 + int'($urandom_range(remaining - (buffers - i)) % 700);
          if (lengths[i] > remaining - (buffers - 1 - i))
            lengths[i] = remaining - (buffers - 1 - i);
        end
        remaining -= lengths[i];
        gather_next += 40'($urandom_range(63));
        if (gather_align > 0)
          gather_next = (gather_next + 40'(gather_align - 1)) / 40'(gather_align) * 40'(gather_align);
        if (gather_within_4k && gather_next[11:0] + 40'(lengths[i]) > 40'h1000)
          gather_next = {gather_next[39:12] + 28'd1, 12'h000};
        if (gather_next > GATHER_BASE + 40'h0400_0000) gather_next = GATHER_BASE;
        addrs[i] = 64'(gather_next);
        gather_next += 40'(lengths[i]);
      end
      remaining = 0;
      for (int i = 0; i < buffers; i++) begin
        for (int k = 0; k < lengths[i]; k++) begin
          tb_top.mem.write_byte(addrs[i][39:0] + 40'(k), frame[remaining+k]);
        end
        remaining += lengths[i];
      end
      d.buf0_addr = addrs[0];
      d.buf0_len  = 16'(lengths[0]);
      if (buffers > 1) begin
        d.buf1_addr = addrs[1];
        d.buf1_len  = 16'(lengths[1]);
      end
      if (buffers > 2) begin
        d.buf2_addr = addrs[2];
        d.buf2_len  = 16'(lengths[2]);
      end
      if (buffers > 3) begin
        d.buf3_addr = addrs[3];
        d.buf3_len  = 16'(lengths[3]);
      end
    end
    ring = tx_ring_addr[queue];
    post.desc_index = tx_tail[queue];
    entry_addr = ring + 40'(64 * tx_tail[queue]);
    tb_top.mem.write_word(entry_addr, 64, 512'(d));
    if (buffers == 0) begin
      for (int i = 0; i < frame.size(); i++) begin
        int entry;
        entry = (tx_tail[queue] + 1 + i / 64) % size;
        tb_top.mem.write_byte(ring + 40'(64 * entry + i % 64), frame[i]);
      end
    end
    tx_tail[queue]  = (tx_tail[queue] + entries) % size;
    post.post_cycle = tb_top.cycle;
    posts.push_back(post);
    by_cookie[post.cookie] = post;
    if (!hold_tail) csr_write(REG_TXR_BASE + 16'(TXR_STRIDE * queue) + TXR_TAIL, tx_tail[queue]);
  endtask

  // Move every class's TAIL to what has been posted
  task automatic tx_flush_tails();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      csr_write(REG_TXR_BASE + 16'(TXR_STRIDE * c) + TXR_TAIL, tx_tail[c]);
    end
  endtask

  // Completion records in host memory from the ring start, up to the first empty slot
  function automatic void tx_records_in_memory(output tx_cpl_t records[$]);
    records.delete();
    for (int i = 0; i < txc_ring_size; i++) begin
      tx_cpl_t c;
      c = tx_cpl_t'(tb_top.mem.read_word(txc_ring_addr + 40'(32 * i), 32));
      if (c.cookie == 0) break;
      records.push_back(c);
    end
  endfunction

  // Clear the completion ring memory so that old records are not read again
  function automatic void tx_clear_record_memory();
    for (int i = 0; i < txc_ring_size; i++)
    tb_top.mem.write_word(txc_ring_addr + 40'(32 * i), 32, '0);
  endfunction

  // Forget ring positions after a TX soft reset, which sets HEAD, TAIL, TXC_HEAD and TXC_TAIL to 0
  function automatic void tx_after_soft_reset();
    foreach (tx_tail[c]) begin
      tx_tail[c] = 0;
      tx_head[c] = 0;
    end
    txc_head = 0;
  endfunction

  // Read every new transmit completion record
  task automatic tx_poll();
    logic [31:0] tail;
    csr_read(REG_TXC_TAIL, tail);
    while (txc_head != int'(tail[15:0])) begin
      tx_cpl_t   c;
      tb_tx_post post;
      ptp_time_t t;
      c = tx_cpl_t'(tb_top.mem.read_word(txc_ring_addr + 40'(32 * txc_head), 32));
      txc_head = (txc_head + 1) % txc_ring_size;
      tx_completions++;
      if ($isunknown(c)) begin
        $error("tx: completion record %0d has unknown bits: %h", tx_completions, c);
        errors++;
      end
      if (!by_cookie.exists(int'(c.cookie))) begin
        $error("tx: completion with unknown cookie %0d (status %0d ring %0d)", c.cookie, c.status,
               c.ring);
        errors++;
        continue;
      end
      post = by_cookie[int'(c.cookie)];
      if (post.done) begin
        $error("tx: second completion for cookie %0d", c.cookie);
        errors++;
      end
      post.done = 1;
      post.cpl_serial = tx_completions;
      post.status = int'(c.status);
      post.an = int'(c.an);
      post.pn = c.pn;
      t.sec = c.ts_sec[SEC_W-1:0];
      t.ns = c.ts_ns[NS_W-1:0];
      t.frac = c.ts_frac;
      post.cpl_time = mtime_of_ptp(t);
      if (int'(c.ring) != post.cls || int'(c.sc) != post.sc
          || int'(c.desc_index) != post.desc_index) begin
        $error("tx: completion of cookie %0d has ring %0d sc %0d index %0d, posted %0d %0d %0d",
               c.cookie, c.ring, c.sc, c.desc_index, post.cls, post.sc, post.desc_index);
        errors++;
      end
    end
    csr_write(REG_TXC_HEAD, txc_head);
  endtask

  // Wait until every posted frame has its completion
  task automatic tx_wait_all(int max_polls = 4000);
    for (int i = 0; i < max_polls; i++) begin
      int open;
      open = 0;
      foreach (posts[k]) if (!posts[k].done) open++;
      if (open == 0) return;
      tx_poll();
      repeat (20) @(posedge clk);
    end
    foreach (posts[k]) begin
      if (!posts[k].done) begin
        $error("tx: no completion for cookie %0d (class %0d, %0d bytes)", posts[k].cookie,
               posts[k].cls, posts[k].frame.size());
        errors++;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------
  // Next delivered frame of a ring, with its record; 0 on time-out
  task automatic rx_expect(int queue, output tb_rx_result result, output bit found,
                           input int max_polls = 2000);
    logic [15:0] base;
    logic [31:0] tail;
    logic [39:0] record_addr;
    ptp_time_t t;
    base   = REG_RXR_BASE + 16'(RXR_STRIDE * queue);
    found  = 0;
    result = null;
    for (int i = 0; i < max_polls; i++) begin
      csr_read(base + RXR_CPL_TAIL, tail);
      if (int'(tail[15:0]) != rx_cpl_head[queue]) begin
        found = 1;
        break;
      end
      repeat (10) @(posedge clk);
    end
    if (!found) return;
    result = new();
    result.ring = queue;
    record_addr = RX_CPLRING_BASE + RX_CPLRING_STRIDE * 40'(queue) + 40'(32 * rx_cpl_head[queue]);
    result.record = rx_cpl_t'(tb_top.mem.read_word(record_addr, 32));
    if ($isunknown(result.record)) begin
      $error("rx: completion record of ring %0d has unknown bits: %h", queue, result.record);
      errors++;
    end
    tb_top.mem.read_bytes(rx_buffer_addr(queue, int'(result.record.buf_index)
                          ) + 40'(result.record.buf_offset), int'(result.record.length),
                          result.frame);
    t.sec = result.record.ts_sec[SEC_W-1:0];
    t.ns = result.record.ts_ns[NS_W-1:0];
    t.frac = result.record.ts_frac;
    result.timestamp = mtime_of_ptp(t);
    rx_cpl_head[queue] = (rx_cpl_head[queue] + 1) % RX_CPL_RING_SIZE;
    csr_write(base + RXR_CPL_HEAD, rx_cpl_head[queue]);
    rx_completions++;

    // Give back buffers the DMA has left
    if (int'(result.record.buf_index) != rx_last_buf[queue]) begin
      int moved;
      moved = (int'(result.record.buf_index) - rx_last_buf[queue] + RX_BUF_RING_SIZE)
              % RX_BUF_RING_SIZE;
      rx_last_buf[queue] = int'(result.record.buf_index);
      rx_buf_tail[queue] = (rx_buf_tail[queue] + moved) % RX_BUF_RING_SIZE;
      csr_write(base + RXR_BUF_TAIL, rx_buf_tail[queue]);
    end
  endtask

  // ---------------------------------------------------------------------
  // Files for the post-run check
  // ---------------------------------------------------------------------
  task automatic write_tx_expect(string path);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $error("sw: cannot write %s", path);
      errors++;
      return;
    end
    foreach (key_lines[i]) $fdisplay(fd, "%s", key_lines[i]);
    foreach (posts[i]) begin
      tb_tx_post p;
      p = posts[i];
      $fdisplay(fd, "frame %0d %0d %0d %0d %0d %0d %016h %s", p.cookie, p.cls, p.sc, p.macsec,
                p.status, p.an, p.pn, (p.done && p.status == TX_ST_OK) ? hex_bytes(p.frame) : "-");
    end
    $fclose(fd);
  endtask

endmodule
