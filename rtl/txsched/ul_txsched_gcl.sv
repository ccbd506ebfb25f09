// Gate-list engine

module ul_txsched_gcl
  import ul_pkg::*;
  import ul_txsched_gcl_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
           ul_cfg_if.txsched                   cfg,
    input  flat_time_t                         ahead_flat,
    input  logic                               ahead_stepped,
    output logic             [NUM_CLASSES-1:0] gate_open,
    output logic             [  FLAT_NS_W-1:0] open_ns      [NUM_CLASSES],
    output logic             [  FLAT_NS_W-1:0] close_ns     [NUM_CLASSES],
    output logic             [  FLAT_NS_W-1:0] window_max   [NUM_CLASSES],
    output logic                               settling
);

  // Cycles the next-cycle values need after any of their inputs changed
  localparam int unsigned NEXT_SETTLE = 4;
  // Cycles the close pipeline holds snapshots from before a re-derivation
  localparam int unsigned PIPE_FLUSH = 5;

  typedef enum logic [1:0] {
    EXEC_ARM,
    EXEC_LOAD
  } exec_state_e;

  typedef enum logic [1:0] {
    SYNC_IDLE,
    SYNC_START,
    SYNC_WAIT,
    SYNC_SEARCH
  } sync_state_e;

  // Lead time and time ahead, registered
  logic        [                FLAT_NS_W-1:0]                lead;
  logic        [                FLAT_NS_W-1:0]                ahead_q;
  logic        [                FLAT_NS_W-1:0]                lead_guard;
  logic        [                FLAT_NS_W-1:0]                commit_lead;
  logic        [                FLAT_NS_W-1:0]                lead_sync;

  // Operational list
  logic                                                       running;
  logic                                                       oper_bank;
  ptp_time_t                                                  oper_base;
  logic        [                FLAT_NS_W-1:0]                oper_base_flat;
  logic        [               CYCLE_NS_W-1:0]                oper_cycle;
  logic        [               INTERVAL_W-1:0]                oper_ext;
  logic        [                    LEN_W-1:0]                oper_len;
  logic        [                    LEN_W-1:0]                oper_exec_len;
  logic        [              NUM_CLASSES-1:0][   OPEN_W-1:0] oper_window;

  // Pending list
  ptp_time_t                                                  pend_base;
  logic        [               CYCLE_NS_W-1:0]                pend_cycle;
  logic        [               INTERVAL_W-1:0]                pend_ext;
  logic        [                    LEN_W-1:0]                pend_len;
  logic        [                FLAT_NS_W-1:0]                pend_base_flat;
  logic        [                    LEN_W-1:0]                pend_exec_len;
  logic        [              NUM_CLASSES-1:0][   OPEN_W-1:0] pend_window;

  // List change
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                       queued;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                       passed;
  logic        [                FLAT_NS_W-1:0]                ext_lead;
  logic        [                          1:0]                change_id;
  logic        [                FLAT_NS_W-1:0]                ref_time;
  logic        [                FLAT_NS_W-1:0]                change_time;
  logic        [              NUM_CLASSES-1:0][FLAT_NS_W-1:0] new_close;
  logic                                                       known;
  logic                                                       unknown;
  change_e                                                    change_view;
  logic                                                       cancel;
  logic                                                       withdraw;
  logic                                                       refuse;
  logic                                                       change_wait;
  logic                                                       pending;

  // Cycle timer and list execute
  exec_state_e                                                exec_state;
  logic        [                FLAT_NS_W-1:0]                cycle_end;
  logic        [                FLAT_NS_W-1:0]                nominal_end;
  logic        [                FLAT_NS_W-1:0]                cycle_start;
  logic        [                FLAT_NS_W-1:0]                entry_end;
  logic                                                       final_cycle;
  logic        [              GCL_INDEX_W-1:0]                index;
  logic                                                       last;
  logic        [              NUM_CLASSES-1:0]                cur_gates;
  logic        [              NUM_CLASSES-1:0][   OPEN_W-1:0] cur_open;
  logic        [              NUM_CLASSES-1:0][FLAT_NS_W-1:0] cur_opening;
  logic                                                       run_joins;
  logic                                                       wrap_due;
  logic                                                       advance_due;
  logic                                                       do_cut;
  logic                                                       do_wrap;
  logic                                                       do_advance;
  logic                                                       swap_at_wrap;
  logic                                                       swap_now;
  logic                                                       swap;
  logic                                                       lagging;
  logic                                                       jump;

  // Next cycle, computed ahead of the wrap
  logic        [                FLAT_NS_W-1:0]                next_nominal;
  logic        [                FLAT_NS_W-1:0]                next_nominal_q;
  logic        [                FLAT_NS_W-1:0]                next_extended;
  logic        [                FLAT_NS_W-1:0]                next_end;
  logic                                                       next_final;
  logic        [                FLAT_NS_W-1:0]                current_extended;
  logic                                                       change_in_reach;
  logic                                                       cut_early;
  logic                                                       cut_ready;
  logic        [                          2:0]                next_wait;
  logic                                                       disturb;

  // Re-derivation
  sync_state_e                                                sync_state;
  logic                                                       settle;
  logic        [                          2:0]                blank;
  logic                                                       jumped;
  logic                                                       catching;
  logic        [$clog2(CATCH_UP_CYCLES+1)-1:0]                catch_left;
  logic        [                          2:0]                flush;
  logic                                                       stepped;

  // Banks
  logic                                                       rd_en;
  logic        [              GCL_INDEX_W-1:0]                rd_addr;
  gcl_entry_t                                                 bank_data         [2];
  gcl_entry_t                                                 loaded;
  logic                                                       bank_wr_en        [2];

  // Operational entry reads from the register block
  logic                                                       oper_rd_waiting;
  logic        [              GCL_INDEX_W-1:0]                oper_rd_index;
  logic                                                       oper_rd_go;
  logic                                                       oper_rd_done;
  logic                                                       oper_rd_bank;
  logic                                                       oper_rd_inside;

  // Gates while no list runs
  logic        [              NUM_CLASSES-1:0]                admin_force_q;
  logic        [              NUM_CLASSES-1:0]                admin_closing_q;
  logic        [                FLAT_NS_W-1:0]                admin_due;
  logic        [              NUM_CLASSES-1:0][FLAT_NS_W-1:0] admin_open;
  logic                                                       admin_stepped;

  // Longest windows while a change is pending
  logic                                                       pend_window_valid;
  logic                                                       pend_building;

  // Commit build
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                       build_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                       build_wr_en;
  logic        [              GCL_INDEX_W-1:0]                build_wr_addr;
  gcl_entry_t                                                 build_wr_data;

  // Boundary search, shared by the list change and the re-derivation
  logic                                                       search_start;
  logic                                                       search_abort;
  logic                                                       search_busy;
  logic                                                       search_done;
  logic        [                FLAT_NS_W-1:0]                search_at;
  logic        [                FLAT_NS_W-1:0]                search_base;
  logic        [               CYCLE_NS_W-1:0]                search_cycle;
  logic        [                FLAT_NS_W-1:0]                search_floor;
  logic        [                FLAT_NS_W-1:0]                search_ceil;
  logic                                                       search_for_sync;
  logic                                                       sync_go;
  logic                                                       change_go;

  // Register the lead time, time ahead and the margins taken from them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead        <= '0;
      ahead_q     <= '0;
      lead_guard  <= '0;
      commit_lead <= '0;
      lead_sync   <= '0;
      stepped     <= 1'b0;
    end else begin
      lead        <= ahead_flat.ns + LEAD_NS;
      ahead_q     <= ahead_flat.ns;
      lead_guard  <= ahead_flat.ns + (LEAD_NS + CHANGE_GUARD_NS);
      commit_lead <= ahead_flat.ns + COMMIT_LEAD_NS;
      lead_sync   <= ahead_flat.ns + (LEAD_NS + SYNC_LEAD_NS);
      stepped     <= ahead_stepped;
    end
  end

  // List config: commit, change time, lock and cancel
  ul_txsched_gcl_change u_change (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .ahead_ns         (ahead_flat.ns),
      .ahead_q          (ahead_q),
      .lead             (lead),
      .lead_guard       (lead_guard),
      .commit_ref       (commit_lead),
      .stepped          (stepped),
      .swap             (swap),
      .ext_lead         (ext_lead),
      .change_wait      (change_wait),
      .change_go        (change_go),
      .search_done      (search_done),
      .search_for_sync  (search_for_sync),
      .search_ceil      (search_ceil),
      .known            (known),
      .unknown          (unknown),
      .queued           (queued),
      .passed           (passed),
      .cancel           (cancel),
      .withdraw         (withdraw),
      .refuse           (refuse),
      .change_id        (change_id),
      .ref_time         (ref_time),
      .change_time      (change_time),
      .new_close        (new_close),
      .pending          (pending),
      .pend_base        (pend_base),
      .pend_cycle       (pend_cycle),
      .pend_ext         (pend_ext),
      .pend_len         (pend_len),
      .pend_base_flat   (pend_base_flat),
      .pend_exec_len    (pend_exec_len),
      .pend_window      (pend_window),
      .pend_building    (pend_building),
      .pend_window_valid(pend_window_valid),
      .build_busy       (build_busy),
      .build_wr_en      (build_wr_en),
      .build_wr_addr    (build_wr_addr),
      .build_wr_data    (build_wr_data)
  );

  // Boundary search

  // A re-derivation goes first, a change search waits for the unit
  assign sync_go = !search_busy && !stepped && (sync_state == SYNC_WAIT);
  assign change_go    = !search_busy && !stepped && (sync_state == SYNC_IDLE) && change_wait;
  assign search_start = sync_go || change_go;
  assign search_at = sync_go ? lead_sync : ref_time;
  assign search_base = sync_go ? oper_base_flat : pend_base_flat;
  assign search_cycle = sync_go ? oper_cycle : pend_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_for_sync <= 1'b0;
    end else if (search_start) begin
      search_for_sync <= sync_go;
    end
  end

  assign search_abort = stepped && search_busy;

  ul_txsched_gcl_search u_search (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (search_start),
      .abort     (search_abort),
      .at_time   (search_at),
      .base_time (search_base),
      .cycle_ns  (search_cycle),
      .busy      (search_busy),
      .done      (search_done),
      .floor_time(search_floor),
      .ceil_time (search_ceil)
  );

  // Re-derivation after a step, or when the engine has fallen a cycle behind

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_state <= SYNC_IDLE;
    end else if (stepped) begin
      sync_state <= (running || known) ? SYNC_START : SYNC_IDLE;
    end else begin
      unique case (sync_state)
        SYNC_IDLE: begin
          if (do_wrap && lagging) begin
            sync_state <= SYNC_START;
          end
        end
        SYNC_START: sync_state <= (running || swap_now) ? SYNC_WAIT : SYNC_IDLE;
        SYNC_WAIT: begin
          if (sync_go) begin
            sync_state <= SYNC_SEARCH;
          end
        end
        SYNC_SEARCH: begin
          if (search_done && search_for_sync) begin
            sync_state <= SYNC_IDLE;
          end
        end
        default: sync_state <= SYNC_IDLE;
      endcase
    end
  end

  // Make a reached change before the position is derived again
  assign swap_now = (sync_state == SYNC_START) && !stepped && known
                    && (passed || (lead >= change_time));
  assign jump = (sync_state == SYNC_SEARCH) && search_done && search_for_sync && !stepped;

  // Hold the gates closed from the step until the pipeline shows the new position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jumped <= 1'b0;
    end else if (jump) begin
      jumped <= 1'b1;
    end else if (exec_state == EXEC_LOAD) begin
      jumped <= 1'b0;
    end
  end

  // Keep settling after the restart until the engine has caught up with the lead time, or for
  // at most CATCH_UP_CYCLES, after which the outputs are late but still safe
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle     <= 1'b0;
      catching   <= 1'b0;
      catch_left <= '0;
      flush      <= '0;
    end else begin
      if ((ahead_stepped || stepped) && (running || known)) begin
        settle   <= 1'b1;
        catching <= 1'b0;
      end else if (settle && jumped && (exec_state == EXEC_LOAD) && !catching) begin
        catching   <= 1'b1;
        catch_left <= $bits(catch_left)'(CATCH_UP_CYCLES);
      end else if (settle && catching && ((catch_left == '0) || ((exec_state == EXEC_ARM)
                   && !jumped && (sync_state == SYNC_IDLE) && !wrap_due && !advance_due))) begin
        settle   <= 1'b0;
        catching <= 1'b0;
        flush    <= 3'(PIPE_FLUSH);
      end else if (settle && (sync_state == SYNC_IDLE) && !running) begin
        settle <= 1'b0;
        flush  <= 3'(PIPE_FLUSH);
      end else if (flush != '0) begin
        flush <= flush - 1'b1;
      end
      if (catching && (catch_left != '0)) begin
        catch_left <= catch_left - 1'b1;
      end
    end
  end

  assign settling = settle || (flush != '0);

  // Snapshots in the close pipeline that still end their cycle at a withdrawn change are dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blank <= '0;
    end else if (withdraw) begin
      blank <= 3'(PIPE_FLUSH);
    end else if (blank != '0) begin
      blank <= blank - 1'b1;
    end
  end

  // Cycle timer and list execute

  assign wrap_due    = (running || final_cycle) && not_before(lead, cycle_end);
  assign advance_due = running && !last && not_before(lead, entry_end);

  always_comb begin
    do_cut     = 1'b0;
    do_wrap    = 1'b0;
    do_advance = 1'b0;
    if ((exec_state == EXEC_ARM) && (sync_state == SYNC_IDLE) && !stepped) begin
      if (wrap_due && (next_wait == '0) && !withdraw) begin
        do_wrap = 1'b1;
      end else begin
        do_cut     = cut_ready && !wrap_due && !withdraw;
        do_advance = advance_due && !wrap_due;
      end
    end
  end

  assign swap_at_wrap = do_wrap && final_cycle;
  assign swap         = swap_at_wrap || swap_now;

  // A cycle that a change cuts short can end before the wrap into it. The change is then taken at
  // the next wrap, up to five cycles late like any short cut, and needs no re-derivation.
  assign lagging      = not_before(lead, next_end) && !next_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_state  <= EXEC_ARM;
      running     <= 1'b0;
      cycle_start <= '0;
      cycle_end   <= '0;
      nominal_end <= '0;
      entry_end   <= '0;
      final_cycle <= 1'b0;
      index       <= '0;
      last        <= 1'b0;
      cur_gates   <= '0;
      cur_open    <= '0;
      cur_opening <= '0;
      run_joins   <= 1'b0;
    end else begin
      unique case (exec_state)
        EXEC_ARM: begin
          if (do_cut) begin
            cycle_end   <= change_time;
            final_cycle <= 1'b1;
          end
          // A wrap that leaves entries of the cycle unloaded breaks every run of open entries
          if (do_wrap) begin
            run_joins   <= last || not_before(entry_end, cycle_end);
            cycle_start <= cycle_end;
            cycle_end   <= next_end;
            nominal_end <= next_nominal_q;
            final_cycle <= next_final;
            index       <= '0;
            running     <= 1'b1;
            exec_state  <= EXEC_LOAD;
          end else if (do_advance) begin
            run_joins  <= 1'b1;
            index      <= index + 1'b1;
            exec_state <= EXEC_LOAD;
          end else if (jump) begin
            // Restart as if a cycle ended at the boundary found, which can lie ahead or before
            // time zero, with the gates closed and no advance until entry 0 of that cycle loads
            cycle_start <= search_floor;
            cycle_end   <= search_floor;
            nominal_end <= search_floor;
            final_cycle <= 1'b0;
            cur_gates   <= '0;
            last        <= 1'b1;
          end else if (!running) begin
            cycle_end   <= change_time;
            final_cycle <= known;
          end
        end

        EXEC_LOAD: begin
          // A window opens where its run of open entries starts, also across a cycle start or a
          // list change, because the previous entry's gates are still held here
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (loaded.gates[c] && !(cur_gates[c] && run_joins)) begin
              cur_opening[c] <= from_zero((index == '0) ? cycle_start : entry_end);
            end
          end
          cur_gates  <= loaded.gates;
          cur_open   <= loaded.open_after;
          entry_end  <= cycle_start + FLAT_NS_W'(loaded.end_offset);
          last       <= (LEN_W'(index) + 1'b1 == oper_exec_len);
          exec_state <= EXEC_ARM;
        end

        default: exec_state <= EXEC_ARM;
      endcase

      if (withdraw && running) begin
        cycle_end   <= nominal_end;
        final_cycle <= 1'b0;
      end

      // The old entry means nothing once the change is made outside a wrap
      if (swap_now) begin
        running   <= 1'b1;
        cur_gates <= '0;
      end
    end
  end

  // Swap the lists
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oper_bank      <= 1'b0;
      oper_base      <= '0;
      oper_base_flat <= '0;
      oper_cycle     <= '0;
      oper_ext       <= '0;
      oper_len       <= '0;
      oper_exec_len  <= '0;
      oper_window    <= {NUM_CLASSES{OPEN_FOREVER}};
      ext_lead       <= CHANGE_LOCK_NS;
    end else if (swap) begin
      oper_bank      <= !oper_bank;
      oper_base      <= pend_base;
      oper_base_flat <= pend_base_flat;
      oper_cycle     <= pend_cycle;
      oper_ext       <= pend_ext;
      oper_len       <= pend_len;
      oper_exec_len  <= pend_exec_len;
      oper_window    <= pend_window;
      ext_lead       <= FLAT_NS_W'(pend_ext) + CHANGE_LOCK_NS;
    end
  end

  // Compute the next cycle while the current one runs. A newly known change time needs no
  // wait, because the cut check fixes up a wrap that missed it.
  assign disturb = do_cut || do_wrap || jump || swap || withdraw
                   || (!running && (exec_state == EXEC_ARM) && (cycle_end != change_time));

  assign change_in_reach = not_before(current_extended, change_time);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_nominal     <= '0;
      next_nominal_q   <= '0;
      next_extended    <= '0;
      next_end         <= '0;
      next_final       <= 1'b0;
      current_extended <= '0;
      cut_early        <= 1'b0;
      next_wait        <= 3'(NEXT_SETTLE);
    end else begin
      next_nominal     <= cycle_end + FLAT_NS_W'(final_cycle ? pend_cycle : oper_cycle);
      current_extended <= cycle_end + FLAT_NS_W'(oper_ext);
      cut_early        <= running && known && !final_cycle && change_in_reach;
      next_nominal_q   <= next_nominal;
      next_extended    <= next_nominal + FLAT_NS_W'(oper_ext);
      if (known && !final_cycle && not_before(next_extended, change_time)) begin
        next_final <= 1'b1;
        next_end   <= change_time;
      end else begin
        next_final <= 1'b0;
        next_end   <= next_nominal_q;
      end
      if (disturb) begin
        next_wait <= 3'(NEXT_SETTLE);
      end else if (next_wait != '0) begin
        next_wait <= next_wait - 1'b1;
      end
    end
  end

  // The cycle in progress ends at the change when it lies within the extension
  assign cut_ready  = cut_early && (next_wait == '0);

  // Banks

  assign oper_rd_go = oper_rd_waiting && !do_wrap && !do_advance;
  assign rd_en      = rst_n && (do_wrap || do_advance || oper_rd_go);

  always_comb begin
    if (do_wrap) begin
      rd_addr = '0;
    end else if (do_advance) begin
      rd_addr = index + 1'b1;
    end else begin
      rd_addr = oper_rd_index;
    end
  end

  always_comb begin
    bank_wr_en[0] = build_wr_en && oper_bank;
    bank_wr_en[1] = build_wr_en && !oper_bank;
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    ul_ram_1r1w #(
        .WIDTH(ENTRY_W),
        .DEPTH(GCL_ENTRIES)
    ) u_bank (
        .clk    (clk),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(build_wr_addr),
        .wr_data(build_wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(bank_data[b])
    );
  end

  assign loaded = bank_data[oper_bank];

  // Serve operational entry reads in cycles the engine leaves free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oper_rd_waiting <= 1'b0;
      oper_rd_index   <= '0;
      oper_rd_done    <= 1'b0;
      oper_rd_bank    <= 1'b0;
      oper_rd_inside  <= 1'b0;
    end else begin
      oper_rd_done <= oper_rd_go;
      if (cfg.gcl_oper_rd_req) begin
        oper_rd_waiting <= 1'b1;
        oper_rd_index   <= cfg.gcl_oper_rd_index;
      end else if (oper_rd_go) begin
        oper_rd_waiting <= 1'b0;
      end
      if (oper_rd_go) begin
        oper_rd_bank   <= oper_bank;
        oper_rd_inside <= running && (LEN_W'(oper_rd_index) < oper_len);
      end
    end
  end

  assign cfg.gcl_oper_rd_valid    = oper_rd_done;
  assign cfg.gcl_oper_rd_gates    = oper_rd_inside ? bank_data[oper_rd_bank].gates : '0;
  assign cfg.gcl_oper_rd_interval = oper_rd_inside ? bank_data[oper_rd_bank].interval : '0;

  // Gates while no list runs
  ul_txsched_gcl_nolist u_nolist (
      .clk          (clk),
      .rst_n        (rst_n),
      .gates        (cfg.gcl_admin_gates),
      .ahead_ns     (ahead_flat.ns),
      .lead         (lead),
      .ahead_stepped(ahead_stepped),
      .stepped      (stepped),
      .force_gates  (admin_force_q),
      .closing      (admin_closing_q),
      .due          (admin_due),
      .opening      (admin_open),
      .step_recent  (admin_stepped)
  );

  // Gate outputs

  always_comb begin
    if (known) begin
      change_view = CHANGE_KNOWN;
    end else if (unknown) begin
      change_view = CHANGE_UNKNOWN;
    end else begin
      change_view = CHANGE_NONE;
    end
  end

  ul_txsched_gcl_close u_close (
      .clk            (clk),
      .rst_n          (rst_n),
      .sample         (exec_state == EXEC_ARM),
      .running        (running),
      .admin_gates    (admin_force_q),
      .admin_closing  (admin_closing_q),
      .admin_due      (admin_due),
      .gates          (cur_gates),
      .open_after     (cur_open),
      .opening        (cur_opening),
      .admin_opening  (admin_open),
      .admin_stepped  (admin_stepped),
      .last           (last),
      .final_cycle    (final_cycle),
      .entry_end      (entry_end),
      .cycle_end      (cycle_end),
      .nominal_end    (nominal_end),
      .change_state   (change_view),
      .change_id      (change_id),
      .pending_unknown(unknown),
      .commit         (cfg.gcl_commit),
      .commit_ref     (commit_lead),
      .change_time    (change_time),
      .ref_time       (ref_time),
      .new_close      (new_close),
      .block          (ahead_stepped || stepped || settling || (blank != '0)),
      .gate_open      (gate_open),
      .open_ns        (open_ns),
      .close_ns       (close_ns)
  );

  // While a change is pending report the larger of both longest windows, and no limit while the
  // pending list is still being built, so that no frame that fits the new list is refused

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        window_max[c] <= NEVER_NS;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!running || (oper_window[c] == OPEN_FOREVER) || pend_building) begin
          window_max[c] <= NEVER_NS;
        end else if (pend_window_valid && ((pend_window[c] == OPEN_FOREVER)
                                           || (pend_window[c] > oper_window[c]))) begin
          window_max[c] <= add_open('0, pend_window[c]);
        end else begin
          window_max[c] <= FLAT_NS_W'(oper_window[c]);
        end
      end
    end
  end

  // Status and readback

  assign cfg.gcl_pending       = pending;
  assign cfg.gcl_running       = running;
  assign cfg.gcl_oper_base     = running ? oper_base : '0;
  assign cfg.gcl_oper_cycle_ns = running ? 32'(oper_cycle) : '0;
  assign cfg.gcl_oper_len      = running ? oper_len : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.ev_gcl_cancel  <= 1'b0;
      cfg.ev_gcl_refused <= 1'b0;
    end else begin
      cfg.ev_gcl_cancel  <= cancel;
      cfg.ev_gcl_refused <= refuse;
    end
  end

  // The fraction of time ahead and the interval of a loaded entry have no use here
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{ahead_flat.frac, loaded.interval};
  // verilator lint_on UNUSEDSIGNAL

endmodule
