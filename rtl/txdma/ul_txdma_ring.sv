// TX ring pointers and descriptor prefetch

module ul_txdma_ring
  import ul_pkg::*;
  import ul_txdma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic fetch_enable,

    input  logic [ AXI_ADDR_W-1:0] ring_base  [NUM_CLASSES],
    input  logic [ RING_IDX_W-1:0] ring_size  [NUM_CLASSES],
    input  logic [ RING_IDX_W-1:0] ring_tail  [NUM_CLASSES],
    input  logic [NUM_CLASSES-1:0] ring_enable,
    output logic [ RING_IDX_W-1:0] ring_head  [NUM_CLASSES],

    // Prefetch request, accepted when loaded into the AR register
    output logic                        pf_valid,
    output logic [      AXI_ADDR_W-1:0] pf_addr,
    output logic [PF_ENTRY_COUNT_W-1:0] pf_entries,
    output logic [      PF_BLOCK_W-1:0] pf_block,
    output logic                        pf_urgent,
    input  logic                        pf_accept,

    // Prefetch burst complete
    input logic                  fill_valid,
    input logic [PF_BLOCK_W-1:0] fill_block,
    input logic                  fail_valid,
    input logic [PF_BLOCK_W-1:0] fail_block,
    input logic [PF_ENTRY_W-1:0] fail_slot,

    // Next unconsumed entry of each ring
    output logic [     NUM_CLASSES-1:0] entry_ready,
    output logic [      PF_BLOCK_W-1:0] entry_block[NUM_CLASSES],
    output logic [      PF_ENTRY_W-1:0] entry_slot [NUM_CLASSES],
    output logic [     NUM_CLASSES-1:0] entry_error,
    output logic [PF_ENTRY_COUNT_W-1:0] entry_run  [NUM_CLASSES],
    input  logic                        pop_valid,
    input  logic [         CLASS_W-1:0] pop_ring,

    // Rings passed over by admission fetch no further blocks
    input logic [NUM_CLASSES-1:0] ring_hold,

    // Classes with a free record
    input logic [NUM_CLASSES-1:0] class_room,

    // Rings whose next frame needs entries that no returned block holds
    input logic [NUM_CLASSES-1:0] ring_short,

    // Admitted frames, to tell rings whose frames need data reads
    input logic               admit_valid,
    input logic [CLASS_W-1:0] admit_ring,
    input logic               admit_gather,

    // Data read waiting for an ID
    input logic data_waiting
);

  localparam int unsigned BLOCK_COUNT_W = PF_BLOCK_W + 1;
  localparam int unsigned QUEUE_COUNT_W = RING_QUEUE_W + 1;
  localparam int unsigned ENTRY_ADDR_SHIFT = 6;
  localparam int unsigned PAGE_ENTRIES_W = 6;
  localparam int unsigned GATHER_IDS_MAX = 8;
  localparam int unsigned GATHER_IDS_W = 5;
  localparam int unsigned FEW_BLOCKS = 3;
  localparam int unsigned FULL_CLASS_BLOCKS = 8;

  // Ring state
  logic [      RING_IDX_W-1:0] fetch_index      [NUM_CLASSES];
  logic [      RING_IDX_W-1:0] head_index       [NUM_CLASSES];
  logic [      PF_ENTRY_W-1:0] head_slot        [NUM_CLASSES];
  logic [      PF_BLOCK_W-1:0] queue            [NUM_CLASSES] [RING_QUEUE_DEPTH];
  logic [    RING_QUEUE_W-1:0] queue_wr         [NUM_CLASSES];
  logic [    RING_QUEUE_W-1:0] queue_rd         [NUM_CLASSES];
  logic [   QUEUE_COUNT_W-1:0] queue_count      [NUM_CLASSES];
  logic [      PF_BLOCK_W-1:0] head_block       [NUM_CLASSES];
  logic [PF_ENTRY_COUNT_W-1:0] head_entries     [NUM_CLASSES];

  // Block state
  logic [       PF_BLOCKS-1:0] block_free;
  logic [   BLOCK_COUNT_W-1:0] free_count;
  logic [       PF_BLOCKS-1:0] block_filled;
  logic [PF_BLOCK_ENTRIES-1:0] entry_failed     [  PF_BLOCKS];
  logic [PF_ENTRY_COUNT_W-1:0] block_entries    [  PF_BLOCKS];
  logic [         CLASS_W-1:0] block_ring       [  PF_BLOCKS];
  logic [       PF_BLOCKS-1:0] block_gather;
  logic [   QUEUE_COUNT_W-1:0] filled_count     [NUM_CLASSES];
  logic [     NUM_CLASSES-1:0] ring_gather;
  logic [    GATHER_IDS_W-1:0] gather_ids;
  logic                        gather_room;
  logic                        data_waiting_q;

  // Registered candidates
  logic [     NUM_CLASSES-1:0] cand_work;
  logic [      AXI_ADDR_W-1:0] cand_addr        [NUM_CLASSES];
  logic [PF_ENTRY_COUNT_W-1:0] cand_entries     [NUM_CLASSES];
  logic [     NUM_CLASSES-1:0] just_issued;

  // Look-ahead of the returned entries
  logic [      PF_BLOCK_W-1:0] look_block       [NUM_CLASSES] [PF_BLOCK_ENTRIES];
  logic [PF_BLOCK_ENTRIES-1:0] look_held        [NUM_CLASSES];
  logic [      PF_ENTRY_W-1:0] look_slot        [NUM_CLASSES];

  // Selection
  logic [     NUM_CLASSES-1:0] ring_empty;
  logic [     NUM_CLASSES-1:0] ring_starved;
  logic [     NUM_CLASSES-1:0] ring_needy;
  logic [     NUM_CLASSES-1:0] ring_low;
  logic [     NUM_CLASSES-1:0] ring_few;
  logic [     NUM_CLASSES-1:0] ring_waiting;
  logic [     NUM_CLASSES-1:0] eligible;
  logic [     NUM_CLASSES-1:0] eligible_starved;
  logic [     NUM_CLASSES-1:0] eligible_low;
  logic [   BLOCK_COUNT_W-1:0] empty_rings;
  logic                        shared_ok;
  logic                        select_found;
  logic [         CLASS_W-1:0] select_ring;
  logic [      PF_BLOCK_W-1:0] alloc_block;
  logic                        alloc_found;
  logic                        issue;
  logic [      PF_BLOCK_W-1:0] pop_block;
  logic                        pop_last;

  // Compute each ring's next prefetch
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cand_work <= '0;
      for (int r = 0; r < NUM_CLASSES; r++) begin
        cand_addr[r]    <= '0;
        cand_entries[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        logic [      RING_IDX_W-1:0] to_end;
        logic [    PAGE_ENTRIES_W:0] to_page;
        logic [  PAGE_ENTRIES_W-1:0] page_entry;
        logic [PF_ENTRY_COUNT_W-1:0] end_limit;
        logic [PF_ENTRY_COUNT_W-1:0] page_limit;
        logic [PF_ENTRY_COUNT_W-1:0] space_limit;
        logic                        tail_ahead;
        logic [      RING_IDX_W-1:0] compare_tail;
        logic [PF_BLOCK_ENTRIES-1:0] posted_is;
        logic [PF_ENTRY_COUNT_W-1:0] count;
        logic                        whole;

        to_end = ring_size[r] - fetch_index[r];
        page_entry = ring_base[r][ENTRY_ADDR_SHIFT+:PAGE_ENTRIES_W]
                   + fetch_index[r][PAGE_ENTRIES_W-1:0];
        to_page = (PAGE_ENTRIES_W + 1)'(1 << PAGE_ENTRIES_W) - {1'b0, page_entry};

        // Clamp each limit to a block in parallel, then take the smaller
        end_limit = (to_end < RING_IDX_W'(PF_BLOCK_ENTRIES))
                  ? PF_ENTRY_COUNT_W'(to_end) : PF_ENTRY_COUNT_W'(PF_BLOCK_ENTRIES);
        page_limit = (to_page < (PAGE_ENTRIES_W + 1)'(PF_BLOCK_ENTRIES))
                   ? PF_ENTRY_COUNT_W'(to_page) : PF_ENTRY_COUNT_W'(PF_BLOCK_ENTRIES);
        space_limit = (page_limit < end_limit) ? page_limit : end_limit;

        // Match small posted counts against the tail, raised by the ring size when it lies
        // behind, because the offsets of the fetch index are ready before the late tail
        tail_ahead = (ring_tail[r] >= fetch_index[r]);
        compare_tail = tail_ahead ? ring_tail[r] : ring_tail[r] + ring_size[r];
        for (int k = 0; k < PF_BLOCK_ENTRIES; k++) begin
          logic [RING_IDX_W-1:0] fetch_offset;
          fetch_offset = fetch_index[r] + RING_IDX_W'(k);
          posted_is[k] = (compare_tail == fetch_offset);
        end

        // Pick the count and the whole-block flag for the matching posted count
        count = space_limit;
        whole = 1'b1;
        for (int k = PF_BLOCK_ENTRIES - 1; k >= 0; k--) begin
          if (posted_is[k]) begin
            count = (PF_ENTRY_COUNT_W'(k) < space_limit) ? PF_ENTRY_COUNT_W'(k) : space_limit;
            whole = (PF_ENTRY_COUNT_W'(k) >= space_limit);
          end
        end

        // Fetch a part block only for a ring close to running dry. Each read holds an ID
        // for a whole memory latency whatever its length, and a ring kept full by software
        // would otherwise fetch every posted entry alone.
        cand_work[r] <= ring_enable[r] && !posted_is[0] && (fetch_index[r] < ring_size[r])
                      && (queue_count[r] != QUEUE_COUNT_W'(RING_QUEUE_DEPTH))
                      && (whole || ring_low[r]);
        cand_entries[r] <= count;
        cand_addr[r] <= ring_base[r]
                      + {{(AXI_ADDR_W - RING_IDX_W - ENTRY_ADDR_SHIFT){1'b0}},
                         fetch_index[r], {ENTRY_ADDR_SHIFT{1'b0}}};
      end
    end
  end

  // Keep one block per ring in reserve
  always_comb begin
    empty_rings = '0;
    for (int r = 0; r < NUM_CLASSES; r++) begin
      ring_empty[r] = (queue_count[r] == '0);
      ring_starved[r] = ring_empty[r] || ring_needy[r];
      ring_low[r] = (queue_count[r] <= QUEUE_COUNT_W'(1)) || ring_needy[r];
      ring_few[r] = ring_low[r] || (queue_count[r] <= QUEUE_COUNT_W'(FEW_BLOCKS));
      ring_waiting[r] = !ring_empty[r] && (filled_count[r] == '0) && !data_waiting_q;
      empty_rings = empty_rings + BLOCK_COUNT_W'(ring_starved[r]);
    end
    shared_ok = (free_count > empty_rings);
  end

  // Serve starved rings first, then rings with one block, then by class. Rings with one block go
  // ahead because the read port holds back prefetches of fuller rings while data reads wait.
  assign gather_room = (gather_ids < GATHER_IDS_W'(GATHER_IDS_MAX));

  // A ring whose class has no free record stops at a few blocks, because its frames wait for
  // the scheduler and more blocks would only take the store from rings that can send.
  always_comb begin
    select_found = 1'b0;
    select_ring  = '0;
    for (int r = 0; r < NUM_CLASSES; r++) begin
      eligible[r] = fetch_enable && cand_work[r] && !just_issued[r] && !ring_hold[r]
                  && (!ring_gather[r] || (gather_room && !ring_waiting[r]))
                  && (queue_count[r] != QUEUE_COUNT_W'(RING_QUEUE_DEPTH))
                  && (ring_starved[r] || shared_ok)
                  && (class_room[r] || (queue_count[r] < QUEUE_COUNT_W'(FULL_CLASS_BLOCKS)));
      eligible_starved[r] = eligible[r] && ring_starved[r];
      eligible_low[r] = eligible[r] && ring_low[r];
    end
    for (int r = 0; r < NUM_CLASSES; r++) begin
      if (eligible[r]) begin
        select_found = 1'b1;
        select_ring  = CLASS_W'(r);
      end
    end
    for (int r = 0; r < NUM_CLASSES; r++) begin
      if (eligible_low[r]) begin
        select_ring = CLASS_W'(r);
      end
    end
    for (int r = 0; r < NUM_CLASSES; r++) begin
      if (eligible_starved[r]) begin
        select_ring = CLASS_W'(r);
      end
    end
  end

  // Take the lowest free block
  always_comb begin
    alloc_found = 1'b0;
    alloc_block = '0;
    for (int b = PF_BLOCKS - 1; b >= 0; b--) begin
      if (block_free[b]) begin
        alloc_found = 1'b1;
        alloc_block = PF_BLOCK_W'(b);
      end
    end
  end

  assign pf_valid   = select_found && alloc_found;
  assign pf_addr    = cand_addr[select_ring];
  assign pf_entries = cand_entries[select_ring];
  assign pf_block   = alloc_block;
  // Let a ring with a few blocks alternate with data reads rather than wait until it holds one,
  // because data reads can keep every ID for a round trip while its parser empties the rest
  assign pf_urgent  = ring_few[select_ring];
  assign issue      = pf_valid && pf_accept;

  // Entry view for the parser
  always_comb begin
    for (int r = 0; r < NUM_CLASSES; r++) begin
      entry_block[r] = head_block[r];
      entry_slot[r]  = head_slot[r];
      entry_ready[r] = !ring_empty[r] && block_filled[entry_block[r]];
      entry_error[r] = entry_failed[entry_block[r]][head_slot[r]];
      ring_head[r]   = head_index[r];
    end
  end

  // Count the returned entries from each head, up to one frame of four, in two stages. The
  // first registers the next four blocks of each ring and the second counts their entries. The
  // count is two cycles old, and the parser reads it only for a ring that has not moved its
  // head for longer than that.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        look_held[r] <= '0;
        look_slot[r] <= '0;
        for (int k = 0; k < PF_BLOCK_ENTRIES; k++) begin
          look_block[r][k] <= '0;
        end
      end
    end else begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        look_slot[r] <= head_slot[r];
        for (int k = 0; k < PF_BLOCK_ENTRIES; k++) begin
          look_held[r][k]  <= (QUEUE_COUNT_W'(k) < queue_count[r]);
          look_block[r][k] <= queue[r][queue_rd[r]+RING_QUEUE_W'(k)];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        entry_run[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        logic [PF_ENTRY_COUNT_W+1:0] run;
        logic                        gap;
        run = '0;
        gap = 1'b0;
        for (int k = 0; k < PF_BLOCK_ENTRIES; k++) begin
          if (!look_held[r][k] || !block_filled[look_block[r][k]]) begin
            gap = 1'b1;
          end
          if (!gap) begin
            run = run + (PF_ENTRY_COUNT_W + 2)'(block_entries[look_block[r][k]])
                - ((k == 0) ? (PF_ENTRY_COUNT_W + 2)'(look_slot[r]) : '0);
          end
        end
        entry_run[r] <= (run > (PF_ENTRY_COUNT_W + 2)'(PF_BLOCK_ENTRIES))
                      ? PF_ENTRY_COUNT_W'(PF_BLOCK_ENTRIES) : PF_ENTRY_COUNT_W'(run);
      end
    end
  end

  assign pop_block = head_block[pop_ring];
  assign pop_last  = ({1'b0, head_slot[pop_ring]} + 1'b1) == head_entries[pop_ring];

  // Advance fetch and consume pointers
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      just_issued <= '0;
      for (int r = 0; r < NUM_CLASSES; r++) begin
        fetch_index[r] <= '0;
        head_index[r]  <= '0;
        head_slot[r]   <= '0;
        queue_wr[r]    <= '0;
        queue_rd[r]    <= '0;
        queue_count[r] <= '0;
      end
    end else begin
      just_issued <= '0;
      if (issue) begin
        just_issued[select_ring] <= 1'b1;
        fetch_index[select_ring] <=
          (fetch_index[select_ring] + RING_IDX_W'(pf_entries) == ring_size[select_ring])
          ? '0 : fetch_index[select_ring] + RING_IDX_W'(pf_entries);
        queue_wr[select_ring] <= queue_wr[select_ring] + 1'b1;
      end
      if (pop_valid) begin
        head_index[pop_ring] <= (head_index[pop_ring] + 1'b1 == ring_size[pop_ring])
                              ? '0 : head_index[pop_ring] + 1'b1;
        head_slot[pop_ring] <= pop_last ? '0 : head_slot[pop_ring] + 1'b1;
        if (pop_last) begin
          queue_rd[pop_ring] <= queue_rd[pop_ring] + 1'b1;
        end
      end
      for (int r = 0; r < NUM_CLASSES; r++) begin
        logic add;
        logic remove;
        add = issue && (select_ring == CLASS_W'(r));
        remove = pop_valid && pop_last && (pop_ring == CLASS_W'(r));
        if (add && !remove) begin
          queue_count[r] <= queue_count[r] + 1'b1;
        end else if (remove && !add) begin
          queue_count[r] <= queue_count[r] - 1'b1;
        end
      end
    end
  end

  // Keep each ring's head block and its entry count in registers, so that no pop reads the
  // queue through the head pointer. A block becomes the head when it is added to a ring that
  // is empty after this cycle's pop, or when the pop moves on to it.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        head_block[r]   <= '0;
        head_entries[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        logic                    add;
        logic                    remove;
        logic [RING_QUEUE_W-1:0] next_rd;
        add = issue && (select_ring == CLASS_W'(r));
        remove = pop_valid && pop_last && (pop_ring == CLASS_W'(r));
        next_rd = queue_rd[r] + 1'b1;
        if (add && (queue_count[r] == QUEUE_COUNT_W'(remove))) begin
          head_block[r]   <= alloc_block;
          head_entries[r] <= pf_entries;
        end else if (remove) begin
          head_block[r]   <= queue[r][next_rd];
          head_entries[r] <= block_entries[queue[r][next_rd]];
        end
      end
    end
  end

  // Record the block in the ring queue
  always_ff @(posedge clk) begin
    if (issue) begin
      queue[select_ring][queue_wr[select_ring]] <= alloc_block;
      block_entries[alloc_block] <= pf_entries;
      block_ring[alloc_block] <= select_ring;
    end
  end

  // Track the kind of each ring's last admitted frame and the IDs of gathered rings' blocks
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ring_gather  <= '1;
      block_gather <= '0;
      gather_ids   <= '0;
    end else begin
      logic taken;
      logic returned;
      if (admit_valid) begin
        ring_gather[admit_ring] <= admit_gather;
      end
      if (issue) begin
        block_gather[alloc_block] <= ring_gather[select_ring];
      end
      taken = issue && ring_gather[select_ring];
      returned = fill_valid && block_gather[fill_block];
      if (taken && !returned) begin
        gather_ids <= gather_ids + 1'b1;
      end else if (returned && !taken) begin
        gather_ids <= gather_ids - 1'b1;
      end
    end
  end

  // Count the returned blocks that each ring holds
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        filled_count[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        logic add;
        logic remove;
        add = fill_valid && (block_ring[fill_block] == CLASS_W'(r));
        remove = pop_valid && pop_last && (pop_ring == CLASS_W'(r));
        if (add && !remove) begin
          filled_count[r] <= filled_count[r] + 1'b1;
        end else if (remove && !add) begin
          filled_count[r] <= filled_count[r] - 1'b1;
        end
      end
    end
  end

  // Mark a ring whose next frame waits for entries while none of its blocks is in flight and
  // its class could take the frame. The issue of its own block clears the mark at once.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ring_needy <= '0;
    end else begin
      for (int r = 0; r < NUM_CLASSES; r++) begin
        ring_needy[r] <= ring_short[r] && (filled_count[r] == queue_count[r]) && class_room[r]
                       && !ring_hold[r] && !(issue && (select_ring == CLASS_W'(r)));
      end
    end
  end

  // Register the waiting data read
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      data_waiting_q <= 1'b0;
    end else begin
      data_waiting_q <= data_waiting;
    end
  end

  // Track free, filled and failed entries
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      block_free   <= '1;
      free_count   <= BLOCK_COUNT_W'(PF_BLOCKS);
      block_filled <= '0;
      for (int b = 0; b < PF_BLOCKS; b++) begin
        entry_failed[b] <= '0;
      end
    end else begin
      if (issue) begin
        block_free[alloc_block]   <= 1'b0;
        block_filled[alloc_block] <= 1'b0;
        entry_failed[alloc_block] <= '0;
      end
      if (fill_valid) begin
        block_filled[fill_block] <= 1'b1;
      end
      if (fail_valid) begin
        entry_failed[fail_block][fail_slot] <= 1'b1;
      end
      if (pop_valid && pop_last) begin
        block_free[pop_block]   <= 1'b1;
        block_filled[pop_block] <= 1'b0;
      end
      if (issue && !(pop_valid && pop_last)) begin
        free_count <= free_count - 1'b1;
      end else if (!issue && pop_valid && pop_last) begin
        free_count <= free_count + 1'b1;
      end
    end
  end


endmodule
