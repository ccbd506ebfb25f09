// Gate close times

module ul_txsched_gcl_close
  import ul_pkg::*;
  import ul_txsched_gcl_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     sample,
    input  logic                                     running,
    input  logic    [NUM_CLASSES-1:0]                admin_gates,
    input  logic    [NUM_CLASSES-1:0]                admin_closing,
    input  logic    [  FLAT_NS_W-1:0]                admin_due,
    input  logic    [NUM_CLASSES-1:0]                gates,
    input  logic    [NUM_CLASSES-1:0][   OPEN_W-1:0] open_after,
    input  logic    [NUM_CLASSES-1:0][FLAT_NS_W-1:0] opening,
    input  logic    [NUM_CLASSES-1:0][FLAT_NS_W-1:0] admin_opening,
    input  logic                                     admin_stepped,
    input  logic                                     last,
    input  logic                                     final_cycle,
    input  logic    [  FLAT_NS_W-1:0]                entry_end,
    input  logic    [  FLAT_NS_W-1:0]                cycle_end,
    input  logic    [  FLAT_NS_W-1:0]                nominal_end,
    input  change_e                                  change_state,
    input  logic    [            1:0]                change_id,
    input  logic                                     pending_unknown,
    input  logic                                     commit,
    input  logic    [  FLAT_NS_W-1:0]                commit_ref,
    input  logic    [  FLAT_NS_W-1:0]                change_time,
    input  logic    [  FLAT_NS_W-1:0]                ref_time,
    input  logic    [NUM_CLASSES-1:0][FLAT_NS_W-1:0] new_close,
    input  logic                                     block,
    output logic    [NUM_CLASSES-1:0]                gate_open,
    output logic    [  FLAT_NS_W-1:0]                open_ns        [NUM_CLASSES],
    output logic    [  FLAT_NS_W-1:0]                close_ns       [NUM_CLASSES]
);

  // Stage 1: effective entry end and the time the change is judged against, sampled only
  // between entry loads so that a wrap never pairs the new cycle with the old entry
  logic    [  FLAT_NS_W-1:0]                s1_end;
  logic    [  FLAT_NS_W-1:0]                s1_boundary;
  logic    [NUM_CLASSES-1:0]                s1_gates;
  logic    [NUM_CLASSES-1:0][   OPEN_W-1:0] s1_open;
  logic    [NUM_CLASSES-1:0][FLAT_NS_W-1:0] s1_opening;
  change_e                                  s1_state;
  logic    [            1:0]                s1_id;

  // Stage 2: close under the running list alone
  logic    [NUM_CLASSES-1:0][FLAT_NS_W-1:0] s2_close;
  logic    [  FLAT_NS_W-1:0]                s2_boundary;
  logic    [NUM_CLASSES-1:0]                s2_gates;
  logic    [NUM_CLASSES-1:0][FLAT_NS_W-1:0] s2_opening;
  change_e                                  s2_state;
  logic    [            1:0]                s2_id;

  // Stage 3: whether the gate stays open up to the change
  logic    [NUM_CLASSES-1:0][FLAT_NS_W-1:0] s3_close;
  logic    [NUM_CLASSES-1:0]                s3_reaches;
  logic    [NUM_CLASSES-1:0]                s3_gates;
  logic    [NUM_CLASSES-1:0][FLAT_NS_W-1:0] s3_opening;
  logic                                     s1_running;
  logic                                     s2_running;
  logic                                     s3_running;
  change_e                                  s3_state;
  logic    [            1:0]                s3_id;

  logic    [NUM_CLASSES-1:0]                open_q;
  logic                                     use_change;
  logic                                     capped;
  logic    [  FLAT_NS_W-1:0]                cap_time;
  logic    [NUM_CLASSES-1:0][FLAT_NS_W-1:0] judged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_end      <= '0;
      s1_boundary <= '0;
      s1_gates    <= '0;
      s1_open     <= '0;
      s1_opening  <= '0;
      s1_running  <= 1'b0;
      s1_state    <= CHANGE_NONE;
      s1_id       <= '0;
    end else if (sample) begin
      if (!running) begin
        s1_end <= admin_due;
      end else if (last || !not_before(cycle_end, entry_end)) begin
        s1_end <= cycle_end;
      end else begin
        s1_end <= entry_end;
      end

      // In the cycle that the change ends, the gate must stay open to the nominal end
      if (running && final_cycle) begin
        s1_boundary <= not_before(nominal_end, cycle_end) ? cycle_end : nominal_end;
      end else begin
        s1_boundary <= change_time;
      end

      s1_gates   <= running ? gates : admin_gates;
      s1_opening <= running ? opening : admin_opening;
      s1_running <= running;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (running) begin
          s1_open[c] <= open_after[c];
        end else begin
          s1_open[c] <= admin_closing[c] ? '0 : OPEN_FOREVER;
        end
      end
      s1_state <= change_state;
      s1_id    <= change_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_close    <= '0;
      s2_boundary <= '0;
      s2_gates    <= '0;
      s2_opening  <= '0;
      s2_running  <= 1'b0;
      s2_state    <= CHANGE_NONE;
      s2_id       <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        s2_close[c] <= add_open(s1_end, s1_open[c]);
      end
      s2_boundary <= s1_boundary;
      s2_gates    <= s1_gates;
      s2_opening  <= s1_opening;
      s2_running  <= s1_running;
      s2_state    <= s1_state;
      s2_id       <= s1_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_close   <= '0;
      s3_reaches <= '0;
      s3_gates   <= '0;
      s3_opening <= '0;
      s3_running <= 1'b0;
      s3_state   <= CHANGE_NONE;
      s3_id      <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        s3_reaches[c] <= (s2_close[c] >= s2_boundary);
      end
      s3_close <= s2_close;
      s3_gates <= s2_gates;
      s3_opening <= s2_opening;
      s3_running <= s2_running;
      s3_state <= s2_state;
      s3_id    <= s2_id;
    end
  end

  // A commit or cancel inside the pipeline makes the snapshot's known change stale
  assign use_change = (s3_state == CHANGE_KNOWN) && (s3_id == change_id);
  assign capped     = (s3_state == CHANGE_UNKNOWN) || pending_unknown || commit;
  assign cap_time   = commit ? commit_ref : ref_time;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      judged[c] = (use_change && s3_reaches[c]) ? new_close[c] : s3_close[c];
    end
  end

  // Stage 4: a change whose time is not known yet closes no later than the reference time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        open_ns[c]  <= '0;
        close_ns[c] <= '0;
      end
    end else begin
      open_q <= s3_gates;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        // No-list openings in flight belong to the time before a step
        open_ns[c] <= (admin_stepped && !s3_running) ? '0 : s3_opening[c];
        if (capped && (cap_time < judged[c])) begin
          close_ns[c] <= cap_time;
        end else begin
          close_ns[c] <= judged[c];
        end
      end
    end
  end

  assign gate_open = block ? '0 : open_q;

endmodule
