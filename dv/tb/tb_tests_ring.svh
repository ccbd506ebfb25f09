// Ring size writes and malformed descriptors

  // Places that the ring tests move rings to, clear of every other region
  localparam logic [39:0] RING_MOVED_BASE = 40'h01_0008_0000;
  localparam logic [39:0] RING_MOVED_TXC_BASE = 40'h01_0018_0000;
  // Cycles a lone record may wait to join a burst while the completion ring is probed
  localparam int RING_LONG_COALESCE = 20_000;
  localparam int RING_CLASS_RECORDS = 32;

  function automatic logic [15:0] ring_reg(int cls, logic [15:0] offset);
    return REG_TXR_BASE + 16'(TXR_STRIDE * cls) + offset;
  endfunction

  // Give the memory model the regions that the block may read and write, as configured now
  function automatic void ring_allow_regions();
    logic [39:0] rx_base;
    tb_top.mem.allowed_ranges.delete();

    // Descriptor rings, gather buffers and receive buffer rings are read
    for (int c = 0; c < NUM_CLASSES; c++) begin
      tb_top.mem.allow_range(tb_top.sw.tx_ring_addr[c],
                             tb_top.sw.tx_ring_addr[c] + 40'(64 * tb_top.sw.tx_ring_size[c]) - 1,
                             1'b1);
    end
    tb_top.mem.allow_range(tb_top.sw.GATHER_BASE, tb_top.sw.GATHER_BASE + 40'h0401_0000, 1'b1);
    tb_top.mem.allow_range(tb_top.sw.RX_BUFRING_BASE,
                           tb_top.sw.RX_BUFRING_BASE
                           + 40'(RX_RINGS * tb_top.sw.RX_BUF_RING_SIZE * RX_BUFDESC_BYTES) - 1,
                           1'b1);

    // Completion rings and receive buffers are written
    tb_top.mem.allow_range(tb_top.sw.txc_ring_addr,
                           tb_top.sw.txc_ring_addr + 40'(32 * tb_top.sw.txc_ring_size) - 1, 1'b0);
    for (int r = 0; r < RX_RINGS; r++) begin
      rx_base = tb_top.sw.RX_CPLRING_BASE + tb_top.sw.RX_CPLRING_STRIDE * 40'(r);
      tb_top.mem.allow_range(rx_base, rx_base + 40'(32 * tb_top.sw.RX_CPL_RING_SIZE) - 1, 1'b0);
      rx_base = tb_top.sw.rx_buffer_addr(r, 0);
      tb_top.mem.allow_range(
          rx_base, rx_base + 40'(tb_top.sw.RX_BUF_RING_SIZE * tb_top.sw.RX_BUFFER_BYTES) - 1, 1'b0);
    end
    tb_top.mem.check_regions = 1;
  endfunction

  // CTRL with TX_ENABLE as given and receive on
  task automatic ring_tx_enable(bit on);
    tb_top.sw.csr_write(REG_CTRL, (32'(rate_10g) << CTRL_RATE_10G) | (32'(on) << CTRL_TX_ENABLE)
                        | (1 << CTRL_RX_ENABLE));
  endtask

  // Write a register that must answer SLVERR
  task automatic ring_refused(logic [15:0] addr, logic [31:0] data, string what,
                              logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    tb_top.csr.write(addr, data, resp, strb);
    if (resp !== AXI_RESP_SLVERR) begin
      fail($sformatf("%s: write of %08h with strobes %04b to %04h answered %0d, expected SLVERR",
                     what, data, strb, addr, resp));
    end else begin
      $display("%s: %s refused", name, what);
    end
  endtask

  // Write a register that must answer OKAY
  task automatic ring_accepted(logic [15:0] addr, logic [31:0] data, string what,
                               logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    tb_top.csr.write(addr, data, resp, strb);
    if (resp !== AXI_RESP_OKAY) begin
      fail($sformatf("%s: write of %08h with strobes %04b to %04h answered %0d, expected OKAY",
                     what, data, strb, addr, resp));
    end
  endtask

  task automatic ring_expect_reg(logic [15:0] addr, logic [31:0] want, string what);
    logic [31:0] value;
    tb_top.sw.csr_read(addr, value);
    if (value !== want) begin
      fail($sformatf("%s: register %04h reads %08h, expected %08h", what, addr, value, want));
    end
  endtask

  // Every ring register of a class and of the completion ring holds what software configured
  task automatic ring_check_state(int cls, int head, int txc_tail, string what);
    logic [39:0] ring;
    logic [39:0] txc;
    ring = tb_top.sw.tx_ring_addr[cls];
    txc  = tb_top.sw.txc_ring_addr;
    ring_expect_reg(ring_reg(cls, TXR_ADDR_L), {ring[31:6], 6'h0}, what);
    ring_expect_reg(ring_reg(cls, TXR_ADDR_H), 32'(ring[39:32]), what);
    ring_expect_reg(ring_reg(cls, TXR_SIZE), 32'(tb_top.sw.tx_ring_size[cls]), what);
    ring_expect_reg(ring_reg(cls, TXR_HEAD), 32'(head), what);
    ring_expect_reg(ring_reg(cls, TXR_TAIL), 32'(tb_top.sw.tx_tail[cls]), what);
    ring_expect_reg(REG_TXC_ADDR_L, {txc[31:5], 5'h0}, what);
    ring_expect_reg(REG_TXC_ADDR_H, 32'(txc[39:32]), what);
    ring_expect_reg(REG_TXC_SIZE, 32'(tb_top.sw.txc_ring_size), what);
    ring_expect_reg(REG_TXC_HEAD, 32'(tb_top.sw.txc_head), what);
    ring_expect_reg(REG_TXC_TAIL, 32'(txc_tail), what);
  endtask

  // Post plain frames of one descriptor entry each, two thirds on one class and the rest on
  // another, and collect every completion after each batch
  task automatic ring_traffic(int cls, int other, int count, int batch);
    for (int i = 0; i < count; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(60 + int'($urandom_range(400)), -1, 0, frame);
      tb_top.sw.tx_send(i % 3 == 2 ? other : cls, 1'b0, '0, 0, 1'b0, frame, 1, post);
      if (i % batch == batch - 1) tb_top.sw.tx_wait_all();
    end
    tx_check_all();
    tb_top.pcs_tx.clear();
  endtask

  task automatic ring_read(logic [15:0] addr, output int value);
    logic [31:0] data;
    tb_top.sw.csr_read(addr, data);
    value = int'(data[15:0]);
  endtask

  // Shrink and grow a descriptor ring and the completion ring around their indices
  task automatic test_ring_resize();
    localparam int CLS = 2;
    localparam int OTHER = 6;
    int head;
    int txc_tail;
    int size;
    int seen;
    logic [39:0] moved;
    set_memory_random(0);
    start();

    // Class 2 ring of 64 entries and a completion ring of 48 records
    tb_top.sw.csr_write(ring_reg(CLS, TXR_CTRL), 0);
    ring_accepted(ring_reg(CLS, TXR_SIZE), 64, "descriptor ring size 64 on an idle ring");
    tb_top.sw.tx_ring_size[CLS] = 64;
    tb_top.sw.csr_write(ring_reg(CLS, TXR_CTRL), 1 << TXR_CTRL_ENABLE);
    ring_tx_enable(1'b0);
    ring_accepted(REG_TXC_SIZE, 48, "completion ring size 48 on an idle ring");
    tb_top.sw.txc_ring_size = 48;
    ring_tx_enable(1'b1);
    ring_allow_regions();

    // Traffic until both rings have wrapped and their indices lie well inside
    $display("%s: 156 frames on rings of 64 entries and 48 records", name);
    ring_traffic(CLS, OTHER, 156, 30);
    txc_tail = tb_top.sw.txc_head;
    ring_check_state(CLS, tb_top.sw.tx_tail[CLS], txc_tail, "after the first traffic");
    $display("%s: ring TAIL %0d of 64, TXC_TAIL %0d of 48", name, tb_top.sw.tx_tail[CLS],
             txc_tail);

    // Descriptor ring writes while the ring is enabled
    ring_refused(ring_reg(CLS, TXR_SIZE), 100, "SIZE while ENABLE is 1");
    ring_refused(ring_reg(CLS, TXR_ADDR_L), RING_MOVED_BASE[31:0], "ADDR_L while ENABLE is 1");
    ring_refused(ring_reg(CLS, TXR_ADDR_H), 2, "ADDR_H while ENABLE is 1");
    ring_check_state(CLS, tb_top.sw.tx_tail[CLS], txc_tail, "after writes while ENABLE is 1");

    // Sizes at or below TAIL with the ring stopped and empty
    tb_top.sw.csr_write(ring_reg(CLS, TXR_CTRL), 0);
    size = tb_top.sw.tx_tail[CLS];
    ring_refused(ring_reg(CLS, TXR_SIZE), 32'(size), "SIZE equal to TAIL");
    ring_refused(ring_reg(CLS, TXR_SIZE), 32'(size - 1), "SIZE one below TAIL");
    ring_refused(ring_reg(CLS, TXR_SIZE), 2, "SIZE 2 below TAIL");
    ring_refused(ring_reg(CLS, TXR_SIZE), 1, "SIZE 1");

    // Write single bytes of SIZE, judged on the value they leave
    ring_refused(ring_reg(CLS, TXR_SIZE), 32'h100 | 32'(size), "SIZE byte 0 equal to TAIL",
                 4'b0001);
    ring_accepted(ring_reg(CLS, TXR_SIZE), 32'(size), "SIZE byte 1 alone", 4'b0010);

    // Refuse a TAIL at or above SIZE
    ring_refused(ring_reg(CLS, TXR_TAIL), 32'(tb_top.sw.tx_ring_size[CLS]), "TAIL equal to SIZE");
    ring_refused(ring_reg(CLS, TXR_TAIL), 200, "TAIL above SIZE");
    ring_check_state(CLS, tb_top.sw.tx_tail[CLS], txc_tail, "after SIZE writes at or below TAIL");

    // Post one frame more than a class has records while no decision is taken
    // The class takes at most 32 of them, so HEAD stays behind TAIL whatever a stopped ring does.
    ring_tx_enable(1'b0);
    for (int i = 0; i < RING_CLASS_RECORDS + 1; i++) begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(100, -1, 0, frame);
      tb_top.sw.tx_send(CLS, 1'b0, '0, 0, 1'b0, frame, 1, post);
    end
    repeat (500) @(posedge clk);
    ring_read(ring_reg(CLS, TXR_HEAD), head);
    $display("%s: HEAD %0d and TAIL %0d with %0d frames posted on the stopped ring", name, head,
             tb_top.sw.tx_tail[CLS], RING_CLASS_RECORDS + 1);
    if (head == tb_top.sw.tx_tail[CLS]) begin
      fail($sformatf("HEAD reached TAIL %0d with %0d frames posted and no decision taken", head,
                     RING_CLASS_RECORDS + 1));
    end else begin
      ring_refused(ring_reg(CLS, TXR_SIZE), 100, "SIZE while HEAD differs from TAIL");
      ring_refused(ring_reg(CLS, TXR_ADDR_L), RING_MOVED_BASE[31:0],
                   "ADDR_L while HEAD differs from TAIL");
      ring_refused(ring_reg(CLS, TXR_ADDR_H), 2, "ADDR_H while HEAD differs from TAIL");
      ring_check_state(CLS, head, txc_tail, "after writes while HEAD differs from TAIL");
    end
    tb_top.sw.csr_write(ring_reg(CLS, TXR_CTRL), 1 << TXR_CTRL_ENABLE);
    ring_tx_enable(1'b1);
    tx_check_all();
    tb_top.pcs_tx.clear();
    txc_tail = tb_top.sw.txc_head;

    // Completion ring writes while transmission is enabled
    ring_refused(REG_TXC_SIZE, 100, "TXC_SIZE while TX_ENABLE is 1");
    ring_refused(REG_TXC_ADDR_L, RING_MOVED_TXC_BASE[31:0], "TXC_ADDR_L while TX_ENABLE is 1");
    ring_refused(REG_TXC_ADDR_H, 2, "TXC_ADDR_H while TX_ENABLE is 1");

    // Completion ring sizes at or below TXC_TAIL with transmission stopped
    ring_tx_enable(1'b0);
    ring_refused(REG_TXC_SIZE, 32'(txc_tail), "TXC_SIZE equal to TXC_TAIL");
    ring_refused(REG_TXC_SIZE, 32'(txc_tail - 1), "TXC_SIZE one below TXC_TAIL");
    ring_refused(REG_TXC_SIZE, 2, "TXC_SIZE 2 below TXC_TAIL");
    ring_refused(REG_TXC_SIZE, 0, "TXC_SIZE 0");

    // Write single bytes of TXC_SIZE, judged on the value they leave
    ring_refused(REG_TXC_SIZE, 32'h100 | 32'(txc_tail), "TXC_SIZE byte 0 equal to TXC_TAIL",
                 4'b0001);
    ring_accepted(REG_TXC_SIZE, 32'(txc_tail), "TXC_SIZE byte 1 alone", 4'b0010);

    // Refuse a TXC_HEAD at or above TXC_SIZE
    ring_refused(REG_TXC_HEAD, 32'(tb_top.sw.txc_ring_size), "TXC_HEAD equal to TXC_SIZE");
    ring_refused(REG_TXC_HEAD, 300, "TXC_HEAD above TXC_SIZE");
    ring_check_state(CLS, tb_top.sw.tx_tail[CLS], txc_tail,
                     "after TXC_SIZE writes at or below TXC_TAIL");

    // A record taken by the block that waits to join a burst
    ring_tx_enable(1'b1);
    tb_top.sw.csr_write(REG_TXC_COALESCE, RING_LONG_COALESCE);
    begin
      byte unsigned frame[$];
      tb_tx_post post;
      random_frame(80, -1, 0, frame);
      tb_top.sw.tx_send(OTHER, 1'b0, '0, 0, 1'b0, frame, 1, post);
    end
    for (int i = 0; i < 4000 && tb_top.pcs_tx.frames.size() == 0; i++) @(posedge clk);
    if (tb_top.pcs_tx.frames.size() == 0) fail("the probe frame did not reach the wire");
    // The record carries the SFD time, so it is taken some cycles after the frame has left
    repeat (300) @(posedge clk);
    ring_tx_enable(1'b0);
    ring_refused(REG_TXC_SIZE, 100, "TXC_SIZE while a record waits");
    ring_refused(REG_TXC_ADDR_L, RING_MOVED_TXC_BASE[31:0], "TXC_ADDR_L while a record waits");
    ring_refused(REG_TXC_ADDR_H, 2, "TXC_ADDR_H while a record waits");
    ring_read(REG_TXC_TAIL, seen);
    if (seen != txc_tail) begin
      fail($sformatf("TXC_TAIL moved to %0d before the writes with a waiting record were done",
                     seen));
    end
    ring_check_state(CLS, tb_top.sw.tx_tail[CLS], txc_tail, "after writes while a record waits");

    // The record is written, and TXC_HEAD stays behind TXC_TAIL
    for (int i = 0; i < RING_LONG_COALESCE / 50 + 200 && seen == txc_tail; i++) begin
      repeat (50) @(posedge clk);
      ring_read(REG_TXC_TAIL, seen);
    end
    if (seen == txc_tail) fail("the waiting record was never written");
    txc_tail = seen;
    tb_top.sw.csr_write(REG_TXC_COALESCE, 16);
    ring_refused(REG_TXC_SIZE, 100, "TXC_SIZE while TXC_HEAD differs from TXC_TAIL");
    ring_refused(REG_TXC_ADDR_L, RING_MOVED_TXC_BASE[31:0],
                 "TXC_ADDR_L while TXC_HEAD differs from TXC_TAIL");
    ring_refused(REG_TXC_ADDR_H, 2, "TXC_ADDR_H while TXC_HEAD differs from TXC_TAIL");
    ring_check_state(CLS, tb_top.sw.tx_tail[CLS], txc_tail,
                     "after writes while TXC_HEAD differs from TXC_TAIL");
    tx_check_all();
    tb_top.pcs_tx.clear();

    // Both rings grow to 100 around their indices and wrap again
    $display("%s: rings grow to 100 entries and 100 records at TAIL %0d and TXC_TAIL %0d", name,
             tb_top.sw.tx_tail[CLS], tb_top.sw.txc_head);
    tb_top.sw.csr_write(ring_reg(CLS, TXR_CTRL), 0);
    ring_accepted(ring_reg(CLS, TXR_SIZE), 100, "descriptor ring grows to 100");
    tb_top.sw.tx_ring_size[CLS] = 100;
    ring_accepted(REG_TXC_SIZE, 100, "completion ring grows to 100");
    tb_top.sw.txc_ring_size = 100;
    ring_allow_regions();
    ring_check_state(CLS, tb_top.sw.tx_tail[CLS], tb_top.sw.txc_head, "after the rings grew");
    tb_top.sw.csr_write(ring_reg(CLS, TXR_CTRL), 1 << TXR_CTRL_ENABLE);
    ring_tx_enable(1'b1);
    ring_traffic(CLS, OTHER, 120, 40);

    // Both rings shrink just above their indices and move, then wrap several times
    tb_top.sw.csr_write(ring_reg(CLS, TXR_CTRL), 0);
    ring_tx_enable(1'b0);
    size = tb_top.sw.tx_tail[CLS] + 8;
    moved = RING_MOVED_BASE;
    $display("%s: descriptor ring shrinks to %0d at TAIL %0d and moves to %h", name, size,
             tb_top.sw.tx_tail[CLS], moved);
    ring_accepted(ring_reg(CLS, TXR_ADDR_L), moved[31:0], "descriptor ring moves");
    ring_accepted(ring_reg(CLS, TXR_ADDR_H), 32'(moved[39:32]), "descriptor ring moves");
    ring_accepted(ring_reg(CLS, TXR_SIZE), 32'(size), "descriptor ring shrinks");
    tb_top.sw.tx_ring_addr[CLS] = moved;
    tb_top.sw.tx_ring_size[CLS] = size;
    size  = tb_top.sw.txc_head + 6;
    moved = RING_MOVED_TXC_BASE;
    $display("%s: completion ring shrinks to %0d at TXC_TAIL %0d and moves to %h", name, size,
             tb_top.sw.txc_head, moved);
    ring_accepted(REG_TXC_ADDR_L, moved[31:0], "completion ring moves");
    ring_accepted(REG_TXC_ADDR_H, 32'(moved[39:32]), "completion ring moves");
    ring_accepted(REG_TXC_SIZE, 32'(size), "completion ring shrinks");
    tb_top.sw.txc_ring_addr = moved;
    tb_top.sw.txc_ring_size = size;
    ring_allow_regions();
    ring_check_state(CLS, tb_top.sw.tx_tail[CLS], tb_top.sw.txc_head, "after the rings shrank");
    tb_top.sw.csr_write(ring_reg(CLS, TXR_CTRL), 1 << TXR_CTRL_ENABLE);
    ring_tx_enable(1'b1);
    ring_traffic(CLS, OTHER, 90, 30);
    ring_check_state(CLS, tb_top.sw.tx_tail[CLS], tb_top.sw.txc_head, "at the end");
    $display("%s: %0d memory accesses outside the configured regions", name,
             tb_top.mem.region_errors);
  endtask

  // Malformed descriptors take no pages, so they pass a class that has none left
  task automatic test_desc_error_no_pages();
    localparam int TARGET = 3;
    localparam int CONTROL = 2;
    tb_tx_post bad_length;
    tb_tx_post bad_sum;
    tb_tx_post control;
    tb_tx_post target_posts[$];
    tx_cpl_t records[$];
    int head;
    logic [31:0] value;
    set_memory_random(0);
    start();

    // Every class under the gates, which stay closed, so every class is held
    for (int c = 0; c < NUM_CLASSES; c++) tb_top.sw.setup_tx_ring(c, 1'b0, 1'b1);
    ring_allow_regions();
    tb_top.sw.csr_read(REG_GCL_ADMIN_GATES, value);
    if (value[7:0] != 0) fail($sformatf("GCL_ADMIN_GATES reads %02h after reset", value[7:0]));
    repeat (20) @(posedge clk);

    // Two frames of 8 pages on every ring: 8 own and 8 pool pages per class fill the store
    $display("%s: two 1996-byte frames on every ring behind closed gates", name);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int k = 0; k < 2; k++) begin
        byte unsigned frame[$];
        tb_tx_post post;
        random_frame(1996, -1, 0, frame);
        tb_top.sw.tx_send(c, 1'b0, '0, 0, 1'b0, frame, 1, post);
        if (c == TARGET) target_posts.push_back(post);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      head = 0;
      for (int i = 0; i < 200 && head != 2; i++) begin
        ring_read(ring_reg(c, TXR_HEAD), head);
        if (head != 2) repeat (20) @(posedge clk);
      end
      if (head != 2) fail($sformatf("class %0d admitted its frames up to HEAD %0d, not 2", c, head));
    end

    // A one-page frame of another held class finds no page
    begin
      byte unsigned frame[$];
      random_frame(100, -1, 0, frame);
      tb_top.sw.tx_send(CONTROL, 1'b0, '0, 0, 1'b0, frame, 1, control);
    end

    // Malformed descriptors on the target ring, then frames that wait for pages
    tb_top.sw.hold_tail = 1;
    begin
      byte unsigned frame[$];
      tb_tx_post post;
      tx_desc_t d;
      logic [39:0] addr;
      random_frame(1500, -1, 0, frame);
      tb_top.sw.tx_send(TARGET, 1'b0, '0, 9, 1'b0, frame, 1, bad_length);
      target_posts.push_back(bad_length);
      random_frame(400, -1, 0, frame);
      tb_top.sw.tx_send(TARGET, 1'b0, '0, 0, 1'b0, frame, 2, bad_sum);
      target_posts.push_back(bad_sum);
      addr = tb_top.sw.tx_ring_addr[TARGET] + 40'(64 * bad_sum.desc_index);
      d = tx_desc_t'(tb_top.mem.read_word(addr, 64));
      d.buf1_len = d.buf1_len + 1;
      tb_top.mem.write_word(addr, 64, 512'(d));
      random_frame(300, -1, 0, frame);
      tb_top.sw.tx_send(TARGET, 1'b0, '0, 0, 1'b0, frame, 1, post);
      target_posts.push_back(post);
      random_frame(120, -1, 0, frame);
      tb_top.sw.tx_send(TARGET, 1'b0, '0, 0, 1'b0, frame, -1, post);
      target_posts.push_back(post);
    end
    tb_top.sw.hold_tail = 0;
    tb_top.sw.tx_flush_tails();
    $display("%s: SC 9 with FRAME_LEN 1500 at index %0d, buffer sum %0d for FRAME_LEN 400 at %0d",
             name, bad_length.desc_index, 401, bad_sum.desc_index);

    // HEAD passes both malformed descriptors and stops at the next frame
    head = 0;
    for (int i = 0; i < 100 && head != 4; i++) begin
      ring_read(ring_reg(TARGET, TXR_HEAD), head);
      if (head != 4) repeat (20) @(posedge clk);
    end
    if (head != 4) begin
      fail($sformatf("class %0d HEAD %0d with the store full, expected 4 past the malformed %s",
                     TARGET, head, "descriptors"));
    end
    repeat (1000) @(posedge clk);
    ring_expect_reg(ring_reg(TARGET, TXR_HEAD), 4, "frame after the malformed descriptors");
    ring_expect_reg(ring_reg(CONTROL, TXR_HEAD), 2, "one-page frame with the store full");
    ring_expect_reg(REG_TXC_TAIL, 0, "no record while every gate is closed");

    // Open every gate and let everything leave
    $display("%s: gates open", name);
    tb_top.sw.csr_write(REG_GCL_ADMIN_GATES, 32'hFF);
    tx_check_all(1'b0);
    expect_status(bad_length, TX_ST_DESC_ERROR, "FRAME_LEN 1500 with SC 9");
    expect_status(bad_sum, TX_ST_DESC_ERROR, "buffer lengths that miss FRAME_LEN");
    foreach (tb_top.sw.posts[i]) begin
      tb_tx_post p;
      p = tb_top.sw.posts[i];
      if (p != bad_length && p != bad_sum) expect_status(p, TX_ST_OK, "well-formed frame");
    end

    // The target ring completes in ring order
    for (int i = 1; i < target_posts.size(); i++) begin
      if (target_posts[i].cpl_serial < target_posts[i-1].cpl_serial) begin
        fail($sformatf("class %0d: index %0d completed as record %0d, before index %0d (record %0d)",
                       TARGET, target_posts[i].desc_index, target_posts[i].cpl_serial,
                       target_posts[i-1].desc_index, target_posts[i-1].cpl_serial));
      end
    end

    // The error records carry the whole SC byte, no PN and no timestamp
    tb_top.sw.tx_records_in_memory(records);
    foreach (records[i]) begin
      if (int'(records[i].cookie) == bad_length.cookie || int'(records[i].cookie) == bad_sum.cookie)
      begin
        tx_cpl_t r;
        r = records[i];
        $display("%s: record %0d: status %0d ring %0d SC %0d index %0d cookie %0d", name, i,
                 r.status, r.ring, r.sc, r.desc_index, r.cookie);
        if (int'(r.ring) != TARGET) fail($sformatf("cookie %0d record has RING %0d", r.cookie, r.ring));
        if (int'(r.cookie) == bad_length.cookie && r.sc != 8'd9)
          fail($sformatf("FRAME_LEN 1500 record has SC %0d, the descriptor has 9", r.sc));
        if (r.pn != 0 || r.ts_sec != 0 || r.ts_ns != 0 || r.ts_frac != 0) begin
          fail($sformatf("cookie %0d error record has PN %0h and timestamp %0d.%09d", r.cookie,
                         r.pn, r.ts_sec, r.ts_ns));
        end
      end
    end
  endtask
