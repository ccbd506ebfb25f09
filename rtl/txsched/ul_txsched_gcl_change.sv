// Gate-list change: commit, change time, lock and cancel

module ul_txsched_gcl_change
  import ul_pkg::*;
  import ul_txsched_gcl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          ul_cfg_if.txsched cfg,

    // Time ahead of this cycle, and the registered lead time with its margins
    input logic [FLAT_NS_W-1:0] ahead_ns,
    input logic [FLAT_NS_W-1:0] ahead_q,
    input logic [FLAT_NS_W-1:0] lead,
    input logic [FLAT_NS_W-1:0] lead_guard,
    input logic [FLAT_NS_W-1:0] commit_ref,
    input logic                 stepped,

    // Engine side
    input  logic                 swap,
    input  logic [FLAT_NS_W-1:0] ext_lead,
    output logic                 change_wait,
    input  logic                 change_go,
    input  logic                 search_done,
    input  logic                 search_for_sync,
    input  logic [FLAT_NS_W-1:0] search_ceil,

    // Change state
    output logic                                  known,
    output logic                                  unknown,
    output logic                                  queued,
    output logic                                  passed,
    output logic                                  cancel,
    output logic                                  withdraw,
    output logic                                  refuse,
    output logic [            1:0]                change_id,
    output logic [  FLAT_NS_W-1:0]                ref_time,
    output logic [  FLAT_NS_W-1:0]                change_time,
    output logic [NUM_CLASSES-1:0][FLAT_NS_W-1:0] new_close,
    output logic                                  pending,

    // Pending list
    output ptp_time_t                               pend_base,
    output logic      [ CYCLE_NS_W-1:0]             pend_cycle,
    output logic      [ INTERVAL_W-1:0]             pend_ext,
    output logic      [      LEN_W-1:0]             pend_len,
    output logic      [  FLAT_NS_W-1:0]             pend_base_flat,
    output logic      [      LEN_W-1:0]             pend_exec_len,
    output logic      [NUM_CLASSES-1:0][OPEN_W-1:0] pend_window,
    output logic                                    pend_building,
    output logic                                    pend_window_valid,

    // Pending bank writes
    output logic                         build_busy,
    output logic                         build_wr_en,
    output logic       [GCL_INDEX_W-1:0] build_wr_addr,
    output gcl_entry_t                   build_wr_data
);

  typedef enum logic [2:0] {
    CHANGE_IDLE,
    CHANGE_BUILD,
    CHANGE_BASE,
    CHANGE_WAIT,
    CHANGE_SEARCH,
    CHANGE_CHECK,
    CHANGE_SET,
    CHANGE_REFUSE
  } change_state_e;

  change_state_e                                              change_state;
  logic                                                       reached;
  logic                                                       passed_q;
  logic                                                       locked;
  logic                                                       commit_now;
  logic                                                       status_passed;
  logic                                                       status_q;
  logic                                                       swapped_early;
  logic          [                 FLAT_NS_W-1:0]             swapped_time;
  logic          [                 FLAT_NS_W-1:0]             lock_at;
  logic          [                 FLAT_NS_W-1:0]             change_lead;
  logic          [                 FLAT_NS_W-1:0]             candidate;
  logic          [               NUM_CLASSES-1:0][OPEN_W-1:0] pend_first;
  logic                                                       start_queued;
  logic                                                       build_start;
  logic                                                       build_abort;
  logic                                                       build_done;
  logic                                                       build_refused;
  logic          [$clog2(GCL_CHECK_CYCLES+1)-1:0]             check_left;
  logic          [                 FLAT_NS_W-1:0]             build_base_flat;
  logic          [                     LEN_W-1:0]             build_exec_len;
  logic          [               NUM_CLASSES-1:0][OPEN_W-1:0] build_first;
  logic          [               NUM_CLASSES-1:0][OPEN_W-1:0] build_window;

  // Once time ahead reaches the lock time of a known change, admin writes no longer cancel it and
  // commits wait. Frames released before the lock end before the old list could differ from it.
  // The swap comes when the lead time reaches the change, and the lock holds on to time ahead.
  assign known       = (change_state == CHANGE_SET);
  assign reached     = known && (lead >= change_time);
  assign passed      = known && (reached || passed_q);
  assign locked      = passed || (known && (lead >= lock_at));
  assign unknown     = queued || ((change_state != CHANGE_IDLE) && !known);
  assign change_wait = (change_state == CHANGE_WAIT);

  always_ff @(posedge clk) begin
    if (!rst_n || swap) begin
      passed_q <= 1'b0;
    end else if (reached) begin
      passed_q <= 1'b1;
    end
  end

  // Keep the status pending until time ahead reaches the change, also after the swap
  assign status_passed = known && ((ahead_q >= change_time) || status_q);

  always_ff @(posedge clk) begin
    if (!rst_n || swap) begin
      status_q <= 1'b0;
    end else if (status_passed) begin
      status_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swapped_early <= 1'b0;
      swapped_time  <= '0;
    end else if (swap) begin
      swapped_early <= known && !status_passed;
      swapped_time  <= change_time;
    end else if (ahead_q >= swapped_time) begin
      swapped_early <= 1'b0;
    end
  end

  assign pending = unknown || (known && !status_passed) || swapped_early;

  // A commit that meets a locked change waits for the swap
  assign commit_now = cfg.gcl_commit && !locked;
  assign start_queued = queued && !known;
  assign cancel = cfg.gcl_admin_write && (locked ? queued : (unknown || known));

  assign build_start = commit_now || start_queued;

  // A known change that is replaced or cancelled no longer ends the cycle in progress
  assign withdraw = known && (commit_now || (cancel && !locked));
  assign build_abort = cancel && !locked;

  // A refused list is dropped when its check ends, a fixed time after the commit, so that a
  // cancel or a replacement meets it the same way for every list length
  assign refuse = (change_state == CHANGE_REFUSE) && (check_left == 1) && !cancel && !build_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_left <= '0;
    end else if (build_start) begin
      check_left <= $bits(check_left)'(GCL_CHECK_CYCLES);
    end else if (check_left != '0) begin
      check_left <= check_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      change_state <= CHANGE_IDLE;
      queued       <= 1'b0;
      change_id    <= '0;
      ref_time     <= '0;
      candidate    <= '0;
      change_time  <= '0;
      pend_base    <= '0;
      pend_cycle   <= '0;
      pend_ext     <= '0;
      pend_len     <= '0;
    end else begin
      // Take the reference time with each commit. Only a change that is withdrawn makes the
      // snapshots in the close pipeline stale, so only that moves the change number.
      // A commit that waits for a locked change takes its reference from the change time
      if (cfg.gcl_commit) begin
        if (locked && (ahead_ns < change_time)) begin
          ref_time <= change_lead;
        end else if (swapped_early && (ahead_ns < swapped_time)) begin
          ref_time <= change_lead;
        end else begin
          ref_time <= ahead_ns + COMMIT_LEAD_NS;
        end
        if (commit_now && (unknown || known)) begin
          change_id <= change_id + 1'b1;
        end
      end
      if (cfg.gcl_commit && locked) begin
        queued <= 1'b1;
      end

      if (cancel && locked) begin
        queued <= 1'b0;
      end else if (cancel) begin
        change_state <= CHANGE_IDLE;
        queued       <= 1'b0;
        change_id    <= change_id + 1'b1;
      end else if (build_start) begin
        change_state <= CHANGE_BUILD;
        queued       <= 1'b0;
        pend_base    <= cfg.gcl_admin_base;
        pend_cycle   <= CYCLE_NS_W'(cfg.gcl_admin_cycle_ns);
        pend_ext     <= cfg.gcl_admin_ext_ns;
        pend_len     <= cfg.gcl_admin_len;
      end else if (swap) begin
        change_state <= CHANGE_IDLE;
      end else begin
        unique case (change_state)
          CHANGE_BUILD: begin
            if (build_done) begin
              change_state <= build_refused ? CHANGE_REFUSE : CHANGE_BASE;
            end
          end
          CHANGE_REFUSE: begin
            if (refuse) begin
              change_state <= CHANGE_IDLE;
            end
          end

          // A base time at or after the reference time is the change time itself
          CHANGE_BASE: begin
            if (pend_base_flat >= ref_time) begin
              candidate    <= pend_base_flat;
              change_state <= CHANGE_CHECK;
            end else begin
              change_state <= CHANGE_WAIT;
            end
          end

          CHANGE_WAIT: begin
            if (change_go) begin
              change_state <= CHANGE_SEARCH;
            end
          end

          CHANGE_SEARCH: begin
            if (search_done && !search_for_sync) begin
              candidate    <= search_ceil;
              change_state <= CHANGE_CHECK;
            end
          end

          // Search again from a later reference when the lead time has caught up
          CHANGE_CHECK: begin
            if (candidate >= lead_guard) begin
              change_time  <= candidate;
              change_state <= CHANGE_SET;
            end else begin
              ref_time     <= commit_ref;
              change_state <= CHANGE_WAIT;
            end
          end

          default: ;
        endcase

        // A step restarts a search and moves its reference time
        if (stepped && !known && (change_state != CHANGE_IDLE)) begin
          ref_time <= commit_ref;
          if (change_state == CHANGE_SEARCH || change_state == CHANGE_CHECK) begin
            change_state <= CHANGE_WAIT;
          end
        end
      end
    end
  end

  // Keep the build results with the pending list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_base_flat <= '0;
      pend_exec_len  <= '0;
      pend_first     <= '0;
      pend_window    <= '0;
    end else if (build_done) begin
      pend_base_flat <= build_base_flat;
      pend_exec_len  <= build_exec_len;
      pend_first     <= build_first;
      pend_window    <= build_window;
    end
  end

  // Close times of the new list, lock time and the reference for a waiting commit. The lock time
  // is kept on the lead time, which runs LEAD_NS ahead of time ahead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_close   <= '0;
      lock_at     <= '0;
      change_lead <= '0;
    end else if ((change_state == CHANGE_CHECK) && (candidate >= lead_guard)) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        new_close[c] <= add_open(candidate, pend_first[c]);
      end
      lock_at     <= (candidate > ext_lead) ? (candidate - ext_lead) : '0;
      change_lead <= candidate + COMMIT_LEAD_NS;
    end
  end

  ul_txsched_gcl_build u_build (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (build_start),
      .abort      (build_abort),
      .base       (cfg.gcl_admin_base),
      .cycle_ns   (CYCLE_NS_W'(cfg.gcl_admin_cycle_ns)),
      .len        (cfg.gcl_admin_len),
      .rd_index   (cfg.gcl_rd_index),
      .rd_gates   (cfg.gcl_rd_gates),
      .rd_interval(cfg.gcl_rd_interval),
      .wr_en      (build_wr_en),
      .wr_addr    (build_wr_addr),
      .wr_data    (build_wr_data),
      .busy       (build_busy),
      .done       (build_done),
      .base_flat  (build_base_flat),
      .exec_len   (build_exec_len),
      .refused    (build_refused),
      .first_close(build_first),
      .window_max (build_window)
  );

  // While a change is pending the longest windows are those of both lists, and no limit while
  // the pending list is still being built
  assign pend_building = queued || (change_state == CHANGE_BUILD) || (change_state == CHANGE_REFUSE);
  assign pend_window_valid = (change_state != CHANGE_IDLE) && !pend_building;

endmodule
