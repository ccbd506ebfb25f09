// TX page store checker

module ul_txbuf_chk
  import ul_pkg::*;
#(
    parameter int unsigned USED_W = $clog2(
        TXBUF_RESERVED_PAGES + TXBUF_POOL_PAGES - TXBUF_POOL_KEEP + 1
    ),
    parameter int unsigned POOL_W = $clog2(TXBUF_POOL_PAGES + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic [NUM_CLASSES-1:0] head_valid,
    input logic [NUM_CLASSES-1:0] held_in,
    input logic [NUM_CLASSES-1:0] held,
    input logic [NUM_CLASSES-1:0] unscheduled_in,
    input logic                   cmd_valid,
    input logic [    CLASS_W-1:0] cmd_class,
    input logic                   cmd_release,
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic                   fr_valid,
    input logic [    CLASS_W-1:0] fr_class,
    input logic                   fr_ready,
    input logic [NUM_CLASSES-1:0] enq_space,
    input logic                   alloc,
    input logic [ TXBUF_PAGE_W:0] free_level,
    input logic                   rd_active,
    input logic                   rd_issue,
    input logic [ TXBUF_PAGE_W:0] used_total,
    input logic                   rsv_valid,
    input logic [    CLASS_W-1:0] rsv_class,
    input logic [            3:0] rsv_pages,
    input logic                   rsv_timed,
    input logic [NUM_CLASSES-1:0] timed_last,
    input logic                   rsv_ready,
    input logic [NUM_CLASSES-1:0] record_free,
    input logic [     USED_W-1:0] used          [NUM_CLASSES],
    input logic [     POOL_W-1:0] pool_free,
    input logic [            3:0] room_pages    [NUM_CLASSES]
);

  // Pool pages held for a page count
  function automatic int pool_of(int pages);
    return (pages > int'(TXBUF_RESERVED_PAGES)) ? pages - int'(TXBUF_RESERVED_PAGES) : 0;
  endfunction

  // Admission rule on the counts of the cycle
  function automatic logic rule_admits(int held_pages, int pages, int free_pool, logic class_held,
                                       logic class_unscheduled, logic timed);
    int held_before;
    int after;
    int grant;
    int share;
    held_before = pool_of(held_pages);
    after = pool_of(held_pages + pages);
    grant = after - held_before;
    if (class_held) begin
      share = int'(TXBUF_HELD_SHARE);
    end else if (timed) begin
      share = ((free_pool - grant) / 2 > int'(TXBUF_HELD_SHARE)) ? (free_pool - grant) / 2 :
          int'(TXBUF_HELD_SHARE);
    end else begin
      share = int'(TXBUF_OPEN_SHARE);
      if (class_unscheduled && (free_pool - grant >= int'(TXBUF_POOL_KEEP))) begin
        share = after;
      end
    end
    return (grant == 0) || ((grant <= free_pool) && (after <= share));
  endfunction

  // Pool pages held by all classes, and any room shown
  int   pool_held;
  logic room_shown;

  always_comb begin
    pool_held  = 0;
    room_shown = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pool_held += pool_of(int'(used[c]));
      room_shown |= (room_pages[c] != '0);
    end
  end

  // Previous cycle's grant, counts and held bits, for the checks that look one cycle back
  logic                   checked_q;
  logic                   grant_q;
  logic [    CLASS_W-1:0] grant_class_q;
  logic                   grant_held_q;
  logic [NUM_CLASSES-1:0] held_q;
  logic [NUM_CLASSES-1:0] held_in_q;
  logic [NUM_CLASSES-1:0] unscheduled;
  logic [     USED_W-1:0] used_q        [NUM_CLASSES];

  int                     granted_pool;

  always_ff @(posedge clk) begin
    checked_q <= rst_n && !clear;
    grant_q <= rsv_valid && rsv_ready;
    grant_class_q <= rsv_class;
    grant_held_q <= held[rsv_class];
    held_q <= held;
    held_in_q <= held_in;
    unscheduled <= rst_n ? unscheduled_in : '1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      used_q[c] <= used[c];
    end
  end

  assign granted_pool = pool_of(int'(used[grant_class_q]));

  // Handshakes hold until taken. The clear is in the antecedent because disable iff sees
  // the current value, which has already dropped when the attempt that samples it starts.
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_ready && !clear) |=> (wr_valid || clear))
  else $error("ul_txbuf: line write withdrawn");

  a_fr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fr_valid && !fr_ready && !clear) |=> (fr_valid || clear))
  else $error("ul_txbuf: enqueue withdrawn");

  a_wr_not_on_read :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rd_issue |-> !wr_ready)
  else $error("ul_txbuf: write accepted in a read cycle");

  // Admission took a record, so an enqueue never waits for queue space
  a_enqueue_has_space :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fr_valid |-> enq_space[fr_class])
  else $error("ul_txbuf: enqueue on class %0d without a free record", fr_class);

  a_ready_low_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> !(wr_valid && wr_ready) && !(fr_valid && fr_ready))
  else $error("ul_txbuf: transfer accepted during clear");

  // Pages
  a_alloc_has_page :
  assert property (@(posedge clk) disable iff (!rst_n || clear) alloc |-> (free_level != '0))
  else $error("ul_txbuf: page taken from an empty free list");

  a_free_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_level) <= TXBUF_PAGES)
  else $error("ul_txbuf: %0d free pages", free_level);

  a_accounting :
  assert property (@(posedge clk) disable iff (!rst_n) int'(used_total) <= TXBUF_PAGES)
  else $error("ul_txbuf: %0d pages accounted", used_total);

  // Pool accounting
  a_pool_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pool_held + int'(pool_free) == TXBUF_POOL_PAGES))
  else $error("ul_txbuf: %0d pool pages held and %0d free", pool_held, pool_free);

  a_pages_off_list_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (TXBUF_PAGES - int'(free_level)) <= int'(used_total))
  else
    $error("ul_txbuf: %0d pages off the free list, %0d held", TXBUF_PAGES - free_level, used_total);

  a_grant_rule :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (rsv_valid && rsv_ready) |-> rule_admits(
      int'(used[rsv_class]),
      int'(rsv_pages),
      int'(pool_free),
      held[rsv_class],
      unscheduled[rsv_class],
      rsv_timed
  ))
  else
    $error(
        "ul_txbuf: class %0d granted %0d pages with %0d held and %0d pool pages free",
        rsv_class,
        rsv_pages,
        used[rsv_class],
        pool_free
    );

  a_refusal_rule :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (rsv_valid && record_free[rsv_class] && rule_admits(
      int'(used[rsv_class]),
      int'(rsv_pages),
      int'(pool_free),
      held[rsv_class],
      unscheduled[rsv_class],
      rsv_timed
  )) |-> rsv_ready)
  else
    $error(
        "ul_txbuf: class %0d refused %0d pages with %0d held and %0d pool pages free",
        rsv_class,
        rsv_pages,
        used[rsv_class],
        pool_free
    );

  // Grants stay within the share the class had in the grant cycle. Returned pages only
  // lower the count, so the count after the grant is bounded by the grant alone.
  a_held_grant_share :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (checked_q && grant_q && grant_held_q) |-> (granted_pool <= TXBUF_HELD_SHARE))
  else $error("ul_txbuf: held class %0d above its pool share", grant_class_q);

  a_open_grant_share :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (checked_q && grant_q) |-> (granted_pool <= TXBUF_POOL_PAGES - TXBUF_POOL_KEEP))
  else $error("ul_txbuf: class %0d above the pool pages a class may hold", grant_class_q);

  // A grant past the open share leaves the kept pool pages free
  a_open_grant_keep :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (checked_q && grant_q && (granted_pool > TXBUF_OPEN_SHARE))
      |-> (pool_held <= TXBUF_POOL_PAGES - TXBUF_POOL_KEEP))
  else
    $error("ul_txbuf: class %0d went past the open share into the kept pool pages", grant_class_q);

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_ready |-> rsv_valid && !clear)
  else $error("ul_txbuf: reservation ready without a request");

  a_ready_needs_record :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rsv_ready |-> record_free[rsv_class])
  else $error("ul_txbuf: class %0d granted without a free record", rsv_class);

  // The store judges on the scheduler's bit of the previous cycle
  a_held_delay :
  assert property (@(posedge clk) disable iff (!rst_n || clear) checked_q |-> (held == held_in_q))
  else $error("ul_txbuf: held copy does not follow the scheduler");

  a_room_zero_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (checked_q && grant_q) |-> !room_shown)
  else $error("ul_txbuf: room shown in the cycle after a grant");

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    a_class_pages :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(used[c]) <= TXBUF_RESERVED_PAGES + TXBUF_POOL_PAGES - TXBUF_POOL_KEEP)
    else $error("ul_txbuf: class %0d holds %0d pages", c, used[c]);

    // A class grows only by a grant of its own
    a_class_grows_by_grant :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        (checked_q && (used[c] > used_q[c])) |-> (grant_q && (grant_class_q == CLASS_W'(c))))
    else $error("ul_txbuf: class %0d gained pages without a grant", c);

    a_room_zero_after_held_change :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        (checked_q && (held[c] != held_q[c])) |-> (room_pages[c] == '0))
    else $error("ul_txbuf: class %0d shows room right after its held bit changed", c);

    // The published room is a hint a cycle old, and must never promise more than the rule
    a_room_not_optimistic :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        (room_pages[c] != '0) |-> rule_admits(
        int'(used[c]), int'(room_pages[c]), int'(pool_free), held[c], unscheduled[c], timed_last[c]
    ))
    else
      $error(
          "ul_txbuf: class %0d shows room for %0d pages with %0d held and %0d free",
          c,
          room_pages[c],
          used[c],
          pool_free
      );
  end

  // Commands and the read stream
  a_cmd_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n || clear) cmd_valid |-> head_valid[cmd_class])
  else $error("ul_txbuf: command for class %0d with no head", cmd_class);

  a_head_drops :
  assert property (@(posedge clk) disable iff (!rst_n || clear) cmd_valid |=> !head_valid[$past(
      cmd_class
  )])
  else $error("ul_txbuf: head still valid after its command");

  a_release_idle_stream :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (cmd_valid && cmd_release) |-> !rd_active)
  else $error("ul_txbuf: release while the previous frame is still being read");

  // A lane-4 start followed by a lane-0 start brings two frames' reads 3 cycles apart
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rd_issue |=> !rd_issue [* 2])
  else $error("ul_txbuf: reads closer than 3 cycles");

endmodule
