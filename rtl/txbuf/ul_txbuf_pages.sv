// TX page free list and class accounting

module ul_txbuf_pages
  import ul_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Classes whose head the scheduler holds back, registered there
    input logic [NUM_CLASSES-1:0] held,

    // Classes with no launch time, gate or shaper
    input logic [NUM_CLASSES-1:0] unscheduled,

    // Reservation check
    input  logic                    rsv_valid,
    input  logic [     CLASS_W-1:0] rsv_class,
    input  logic [PAGE_COUNT_W-1:0] rsv_pages,
    input  logic                    rsv_timed,
    output logic                    rsv_fits,
    input  logic                    rsv_take,

    // Page taken by the write path, linked behind its previous page
    input  logic                    alloc,
    output logic [TXBUF_PAGE_W-1:0] alloc_page,
    input  logic                    link,
    input  logic [TXBUF_PAGE_W-1:0] link_from,

    // Reserved pages an enqueued record did not use
    input logic                    unused_valid,
    input logic [     CLASS_W-1:0] unused_class,
    input logic [PAGE_COUNT_W-1:0] unused_pages,

    // Page finished by the read stream
    input logic                    read_free,
    input logic [     CLASS_W-1:0] read_free_class,
    input logic [TXBUF_PAGE_W-1:0] read_free_page,

    // Chain of a discarded record
    input logic                    chain_free,
    input logic [     CLASS_W-1:0] chain_free_class,
    input logic [TXBUF_PAGE_W-1:0] chain_first,
    input logic [TXBUF_PAGE_W-1:0] chain_last,
    input logic [PAGE_COUNT_W-1:0] chain_pages,

    // Successor of a page, for the read stream
    input  logic [TXBUF_PAGE_W-1:0] next_of,
    output logic [TXBUF_PAGE_W-1:0] next_page,
    output logic [  TXBUF_PAGE_W:0] free_count,

    // Pages each class could still reserve, at most 15
    output logic [PAGE_COUNT_W-1:0] room_pages[NUM_CLASSES]
);

  localparam int unsigned USED_W = $clog2(
      TXBUF_RESERVED_PAGES + TXBUF_POOL_PAGES - TXBUF_POOL_KEEP + 1
  );
  localparam int unsigned POOL_W = $clog2(TXBUF_POOL_PAGES + 1);
  localparam int unsigned COUNT_W = TXBUF_PAGE_W + 1;
  localparam int unsigned ROOM_MAX = 15;

  logic [TXBUF_PAGE_W-1:0] next_table         [TXBUF_PAGES];
  logic [TXBUF_PAGE_W-1:0] free_head;
  logic [TXBUF_PAGE_W-1:0] free_tail;
  logic [     COUNT_W-1:0] free_level;
  logic [     COUNT_W-1:0] level_after_alloc;
  logic                    appending;
  logic [TXBUF_PAGE_W-1:0] append_first;
  logic [TXBUF_PAGE_W-1:0] append_last;

  // Accounting: pages held per class and pool pages still free
  logic [      USED_W-1:0] used               [NUM_CLASSES];
  logic [      USED_W-1:0] returned           [NUM_CLASSES];
  logic [      POOL_W-1:0] pool_free;
  logic [  TXBUF_PAGE_W:0] used_total;

  // Admission
  logic [ NUM_CLASSES-1:0] held_q;
  logic [ NUM_CLASSES-1:0] unscheduled_q;
  logic [ NUM_CLASSES-1:0] timed_last;
  logic [      POOL_W-1:0] room_plain         [NUM_CLASSES];
  logic [      POOL_W-1:0] room_timed         [NUM_CLASSES];
  logic [      POOL_W-1:0] room_now           [NUM_CLASSES];

  // Next counts
  logic [      USED_W-1:0] used_released      [NUM_CLASSES];
  logic [      POOL_W-1:0] pool_free_released;
  logic [        USED_W:0] grant_used;
  logic [      POOL_W-1:0] grant_pool;

  assign next_page  = next_table[next_of];
  assign free_count = free_level;
  assign alloc_page = free_head;

  // Take a third by multiplying by 43 / 128, which is exact up to 127
  function automatic logic [POOL_W-1:0] third_of(logic [POOL_W-1:0] value);
    logic [POOL_W+5:0] scaled;
    scaled = (POOL_W + 6)'(value) * (POOL_W + 6)'(43);
    return POOL_W'(scaled >> 7);
  endfunction

  function automatic logic [POOL_W-1:0] pool_part(logic [USED_W:0] pages);
    return (pages > (USED_W + 1)'(TXBUF_RESERVED_PAGES)) ?
        POOL_W'(pages - (USED_W + 1)'(TXBUF_RESERVED_PAGES)) : '0;
  endfunction

  // Room of each class from the registered counts. A plain request of an unscheduled class that
  // is not held may go past the open share while TXBUF_POOL_KEEP pool pages stay free. A timed request
  // of a class that is not held may take pool pages up to the held share, or more while
  // G <= (F - 2Q) / 3.
  always_comb begin
    used_total = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [POOL_W-1:0] own_room;
      logic [POOL_W-1:0] pool_held;
      logic [POOL_W-1:0] share;
      logic [POOL_W-1:0] pool_room;
      logic [POOL_W-1:0] held_room;
      logic [POOL_W-1:0] spare;
      logic [POOL_W-1:0] beyond;
      own_room = (used[c] < USED_W'(TXBUF_RESERVED_PAGES)) ?
          POOL_W'(USED_W'(TXBUF_RESERVED_PAGES) - used[c]) : '0;
      pool_held = pool_part((USED_W + 1)'(used[c]));

      share = held_q[c] ? POOL_W'(TXBUF_HELD_SHARE) : POOL_W'(TXBUF_OPEN_SHARE);
      pool_room = (pool_held < share) ? share - pool_held : '0;
      pool_room = (pool_room < pool_free) ? pool_room : pool_free;
      beyond = (unscheduled_q[c] && !held_q[c] && (pool_free > POOL_W'(TXBUF_POOL_KEEP))) ?
          pool_free - POOL_W'(TXBUF_POOL_KEEP) : '0;
      pool_room = (beyond > pool_room) ? beyond : pool_room;
      room_plain[c] = own_room + pool_room;

      held_room = (pool_held < POOL_W'(TXBUF_HELD_SHARE)) ?
          POOL_W'(TXBUF_HELD_SHARE) - pool_held : '0;
      held_room = (held_room < pool_free) ? held_room : pool_free;
      spare = (pool_free > (pool_held << 1)) ? third_of(pool_free - (pool_held << 1)) : '0;
      room_timed[c] = held_q[c] ? room_plain[c] : own_room + ((spare > held_room) ? spare : held_room);

      room_now[c] = timed_last[c] ? room_timed[c] : room_plain[c];
      used_total = used_total + (TXBUF_PAGE_W + 1)'(used[c]);
    end
  end

  assign rsv_fits = !clear &&
      (POOL_W'(rsv_pages) <= (rsv_timed ? room_timed[rsv_class] : room_plain[rsv_class]));

  // Take the held bits a cycle later, so that a class whose bit changes can show no room, and
  // keep the timed flag of each class's last request for its published room
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held_q     <= '0;
      timed_last <= '0;
    end else begin
      held_q <= held;
      if (rsv_valid) begin
        timed_last[rsv_class] <= rsv_timed;
      end
    end
  end

  // Follow the configuration through a TX soft reset, which leaves it as it is. Every class is
  // unscheduled with the CTRL reset values.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unscheduled_q <= '1;
    end else begin
      unscheduled_q <= unscheduled;
    end
  end

  // Publish the room a cycle late. A grant, a change of the held or unscheduled bit or of the
  // timed flag in the previous cycle is not in it yet, so show no room then to keep the
  // published value at or below the true one.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        room_pages[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (rsv_take || (held[c] != held_q[c]) || (unscheduled[c] != unscheduled_q[c]) ||
            (rsv_valid && (rsv_class == CLASS_W'(c)) && (rsv_timed != timed_last[c]))) begin
          room_pages[c] <= '0;
        end else begin
          room_pages[c] <= (room_now[c] > POOL_W'(ROOM_MAX)) ? PAGE_COUNT_W'(ROOM_MAX) : room_now[c][PAGE_COUNT_W-1:0];
        end
      end
    end
  end

  // Collect the pages each class returns this cycle. They are counted a cycle later to keep
  // the chain and enqueue inputs out of the pool sum.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        returned[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [USED_W-1:0] returning;
        returning = '0;
        if (unused_valid && unused_class == CLASS_W'(c)) begin
          returning = returning + USED_W'(unused_pages);
        end
        if (read_free && read_free_class == CLASS_W'(c)) begin
          returning = returning + USED_W'(1);
        end
        if (chain_free && chain_free_class == CLASS_W'(c)) begin
          returning = returning + USED_W'(chain_pages);
        end
        returned[c] <= returning;
      end
    end
  end

  // Apply the returned pages, then the grant on top of them
  always_comb begin
    logic [POOL_W+2:0] pool_sum;
    pool_sum = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      used_released[c] = used[c] - returned[c];
      pool_sum = pool_sum + (POOL_W + 3)'(pool_part((USED_W + 1)'(used_released[c])));
    end
    pool_free_released = POOL_W'(TXBUF_POOL_PAGES) - POOL_W'(pool_sum);
    grant_used = (USED_W + 1)'(used_released[rsv_class]) + (USED_W + 1)'(rsv_pages);
    grant_pool = pool_part(grant_used) - pool_part((USED_W + 1)'(used_released[rsv_class]));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pool_free <= POOL_W'(TXBUF_POOL_PAGES);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        used[c] <= '0;
      end
    end else begin
      pool_free <= pool_free_released - (rsv_take ? grant_pool : '0);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        used[c] <= used_released[c] +
            ((rsv_take && rsv_class == CLASS_W'(c)) ? USED_W'(rsv_pages) : '0);
      end
    end
  end

  // Order the pages returned this cycle: the read page, then the chain
  always_comb begin
    appending    = read_free || chain_free;
    append_first = read_free ? read_free_page : chain_first;
    append_last  = chain_free ? chain_last : read_free_page;
    level_after_alloc = free_level - COUNT_W'(alloc);
  end

  // Pop at the head, append at the tail
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      free_head  <= '0;
      free_tail  <= TXBUF_PAGE_W'(TXBUF_PAGES - 1);
      free_level <= COUNT_W'(TXBUF_PAGES);
    end else begin
      if (appending && level_after_alloc == '0) begin
        free_head <= append_first;
      end else if (alloc) begin
        free_head <= next_table[free_head];
      end
      if (appending) begin
        free_tail <= append_last;
      end
      free_level <= level_after_alloc + COUNT_W'(read_free) +
          (chain_free ? COUNT_W'(chain_pages) : '0);
    end
  end

  // Link table, with the free list threaded through it
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int p = 0; p < TXBUF_PAGES; p++) begin
        next_table[p] <= TXBUF_PAGE_W'(p + 1);
      end
    end else begin
      if (link) begin
        next_table[link_from] <= free_head;
      end
      if (read_free && chain_free) begin
        next_table[read_free_page] <= chain_first;
      end
      if (appending && level_after_alloc != '0) begin
        next_table[free_tail] <= append_first;
      end
    end
  end

endmodule
