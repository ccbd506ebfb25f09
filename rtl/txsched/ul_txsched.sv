// TX scheduler, release core

module ul_txsched
  import ul_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          ul_cfg_if.txsched cfg,
          ul_time_if.sched  time_bus,
          ul_head_if.sched  heads,
          ul_rel_if.sched   release_bus,
          ul_sfd_if.sched   sfd,
          ul_txcpl_if.sched tx_cpl,
          ul_txpace_if.user pace
);

  // Cycles from the time-ahead sample to the command, which the package must match
  localparam int unsigned PIPE_DEPTH = 7;

  // Time differences keep 16 bits of ns and the whole fraction
  localparam int unsigned DELTA_NS_W = 16;
  localparam int unsigned DELTA_W = DELTA_NS_W + FRAC_W;
  localparam int unsigned CHUNK_W = 32;
  localparam int unsigned HALF_CHUNK_W = CHUNK_W / 2;
  localparam int unsigned POS_W = 12;
  localparam int unsigned MPOS_W = 10;
  localparam int unsigned CPL_DEPTH = 16;
  localparam int unsigned CPL_INDEX_W = $clog2(CPL_DEPTH);
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned SETTLE_W = 3;
  localparam int unsigned LENGTH_NS_W = 16;
  localparam int unsigned BYTES_W = 16;

  // Decisions stay stopped this long after a clock change, so every sample in flight is newer
  localparam int unsigned RESUME_CYCLES = 10;
  localparam int unsigned RESUME_W = 4;

  // Span of a frame in time, bounded at +1000 ppm so that the launch barrier is never late
  localparam longint unsigned SPAN_25G = (INCR_BOUND + 1) / 2 + 1;
  localparam longint unsigned SPAN_10G = (5 * INCR_BOUND + 3) / 4 + 1;
  localparam longint unsigned SPAN_10G_BASE = (INCR_BOUND + 1) / 2;

  // The SCI adds whole positions, so its span is a constant of the rate
  localparam int unsigned SCI_POSITIONS = SCI_BYTES / 4;
  localparam longint unsigned SCI_SPAN_25G = SCI_POSITIONS * SPAN_25G;
  localparam longint unsigned SCI_SPAN_10G = SCI_POSITIONS * SPAN_10G;

  // A frame of P positions spans at most floor(P / 2) cycles at 25G and floor(5P / 4) at 10G
  // after its time sample, so a forward slew adds at most that many ns to its end
  localparam int unsigned SLEW_CYCLES_W = MPOS_W + 1;

  // Bias of the slot time in the differences
  localparam logic [DELTA_W-1:0] SLOT_BIAS = DELTA_W'(16) << FRAC_W;

  // Commands in flight this cycle
  logic        [NUM_CLASSES-1:0] kill;

  // Positions of the slot
  logic        [     FRAC_W-1:0] slot_frac;
  logic        [    CHUNK_W-1:0] slot_ns_low;
  logic        [    CHUNK_W-1:0] slot_ns_high;
  logic        [    DELTA_W-1:0] slot_mid_early;
  logic                          slot_valid;
  logic        [    DELTA_W-1:0] off_lo;
  logic        [    DELTA_W-1:0] off_mid;
  logic        [    DELTA_W-1:0] off_hi;
  logic        [    DELTA_W-1:0] off_start4;

  // Gate-list engine and shapers
  logic        [NUM_CLASSES-1:0] gcl_gate_open;
  logic        [  FLAT_NS_W-1:0] gcl_open_ns       [NUM_CLASSES];
  logic        [  FLAT_NS_W-1:0] gcl_close_ns      [NUM_CLASSES];
  logic        [  FLAT_NS_W-1:0] gcl_window_max    [NUM_CLASSES];
  logic                          gcl_settling;
  logic        [NUM_CLASSES-1:0] cbs_waiting;
  logic        [NUM_CLASSES-1:0] cbs_gate_open;
  logic                          cbs_rel_valid;
  logic        [    CLASS_W-1:0] cbs_rel_class;
  logic        [    BYTES_W-1:0] cbs_rel_bytes;
  logic        [NUM_CLASSES-1:0] cbs_allow;

  // Link rate for the span products, registered because it changes only while transmit is off
  logic                          rate_10g_q;
  logic        [    DELTA_W-1:0] sci_span;

  // Clock-change hold
  logic        [   RESUME_W-1:0] resume;
  logic                          pending_last;
  logic                          adjusting;

  // SC and SA tables of the next cycle, per SC and per class head
  logic        [     TX_SCS-1:0] sc_usable;
  logic        [NUM_CLASSES-1:0] head_no_sa;
  logic        [NUM_CLASSES-1:0] head_sci;
  logic        [       AN_W-1:0] head_an           [NUM_CLASSES];

  // Stage 1: samples. Lengths, spans and verdicts that depend on the wire length come in two
  // forms, plain and with the SCI, so the decision picks one with the SecTAG form of its cycle.
  logic        [NUM_CLASSES-1:0] s1_valid;
  logic        [NUM_CLASSES-1:0] s1_launch;
  logic        [NUM_CLASSES-1:0] s1_qbv;
  logic        [SLEW_LEFT_W-1:0] slew_left_a;
  logic        [SLEW_LEFT_W-1:0] slew_left_b;
  logic        [SLEW_LEFT_W-1:0] slew_left_c;
  logic        [NUM_CLASSES-1:0] s1_ok;
  logic        [     MPOS_W-1:0] s1_m              [NUM_CLASSES];
  logic        [     MPOS_W-1:0] s1_m_sci          [NUM_CLASSES];
  logic        [      CHUNK_W:0] s1_d0             [NUM_CLASSES];

  // Stage 2: middle chunk and span
  logic        [NUM_CLASSES-1:0] s2_valid;
  logic        [NUM_CLASSES-1:0] s2_launch;
  logic        [NUM_CLASSES-1:0] s2_ok;
  logic        [     MPOS_W-1:0] s2_m              [NUM_CLASSES];
  logic        [     MPOS_W-1:0] s2_m_sci          [NUM_CLASSES];
  logic        [      CHUNK_W:0] s2_d1             [NUM_CLASSES];
  logic        [    CHUNK_W-1:0] s2_d0             [NUM_CLASSES];
  logic        [    DELTA_W-1:0] s2_span           [NUM_CLASSES];
  logic        [    DELTA_W-1:0] s2_sci_span;
  logic        [NUM_CLASSES-1:0] s2_qbv;
  logic        [    DELTA_W-1:0] s2_slew_span      [NUM_CLASSES];
  logic        [    DELTA_W-1:0] s2_sci_add        [NUM_CLASSES];

  // Stage 3: differences and bounds
  logic        [NUM_CLASSES-1:0] s3_valid;
  logic        [NUM_CLASSES-1:0] s3_launch;
  logic        [NUM_CLASSES-1:0] s3_ok;
  logic        [     MPOS_W-1:0] s3_m              [NUM_CLASSES];
  logic        [     MPOS_W-1:0] s3_m_sci          [NUM_CLASSES];
  logic        [NUM_CLASSES-1:0] s3_neg;
  logic        [NUM_CLASSES-1:0] s3_big;
  logic        [    DELTA_W-1:0] s3_delta          [NUM_CLASSES];
  logic        [    DELTA_W-1:0] s3_key            [NUM_CLASSES];
  logic        [NUM_CLASSES-1:0] s3_key_valid;
  logic        [      DELTA_W:0] s3_thr            [NUM_CLASSES];
  logic        [      DELTA_W:0] s3_thr_sci        [NUM_CLASSES];
  logic        [NUM_CLASSES-1:0] s3_qbv;
  logic        [    DELTA_W-1:0] s3_gate_thr       [NUM_CLASSES];
  logic        [    DELTA_W-1:0] s3_gate_thr_sci   [NUM_CLASSES];
  logic        [LENGTH_NS_W-1:0] s3_length_ns      [NUM_CLASSES];
  logic        [LENGTH_NS_W-1:0] s3_length_sci     [NUM_CLASSES];

  // Stage 4: verdicts, then the form of the decision cycle
  logic        [NUM_CLASSES-1:0] s4_valid;
  logic        [NUM_CLASSES-1:0] s4_launch;
  logic        [NUM_CLASSES-1:0] s4_ok;
  logic        [     MPOS_W-1:0] s4_m_plain        [NUM_CLASSES];
  logic        [     MPOS_W-1:0] s4_m_sci          [NUM_CLASSES];
  logic        [NUM_CLASSES-1:0] s4_early;
  logic        [NUM_CLASSES-1:0] s4_in4;
  logic        [NUM_CLASSES-1:0] s4_in0;
  logic        [NUM_CLASSES-1:0] s4_fit_plain;
  logic        [NUM_CLASSES-1:0] s4_fit_sci;
  logic                          s4_slot;
  logic        [NUM_CLASSES-1:0] s4_qbv;
  logic        [NUM_CLASSES-1:0] s4_fit4_plain;
  logic        [NUM_CLASSES-1:0] s4_fit0_plain;
  logic        [NUM_CLASSES-1:0] s4_too_long_plain;
  logic        [NUM_CLASSES-1:0] s4_fit4_sci;
  logic        [NUM_CLASSES-1:0] s4_fit0_sci;
  logic        [NUM_CLASSES-1:0] s4_too_long_sci;
  logic                          s4_settle;
  logic        [     MPOS_W-1:0] s4_m              [NUM_CLASSES];
  logic        [NUM_CLASSES-1:0] s4_fit;
  logic        [NUM_CLASSES-1:0] s4_gate_fit4;
  logic        [NUM_CLASSES-1:0] s4_gate_fit0;
  logic        [NUM_CLASSES-1:0] s4_too_long;

  // Launch barrier
  logic                          min_valid;
  logic        [    CLASS_W-1:0] min_class;
  logic        [NUM_CLASSES-1:0] key_valid_last;
  logic        [   SETTLE_W-1:0] settle;
  logic                          barrier_ready;
  logic        [    DELTA_W-1:0] barrier;

  // Decision
  logic signed [      POS_W-1:0] remaining;
  logic                          free4;
  logic                          free0;
  logic                          sweep_hold;
  logic                          paused;
  logic                          may_decide;
  logic        [NUM_CLASSES-1:0] live;
  logic        [NUM_CLASSES-1:0] send4;
  logic        [NUM_CLASSES-1:0] send0;
  logic        [NUM_CLASSES-1:0] late;
  logic        [NUM_CLASSES-1:0] gate_miss;
  logic        [NUM_CLASSES-1:0] drop;
  logic        [NUM_CLASSES-1:0] waits;
  logic        [NUM_CLASSES-1:0] waits_own;
  logic        [NUM_CLASSES-1:0] wait_own_next;
  logic        [NUM_CLASSES-1:0] wait_own_q;
  logic        [NUM_CLASSES-1:0] shaped;
  tx_status_e                    drop_status       [NUM_CLASSES];
  logic                          pick_send;
  logic                          pick_drop;
  logic        [    CLASS_W-1:0] pick_class;
  logic                          pick_lane4;
  logic                          pick_sci;
  logic        [    TX_SC_W-1:0] pick_sc;
  logic        [       AN_W-1:0] pick_an;
  // The SC enable and encoding AN are read through the head lookup
  /* verilator lint_off UNUSEDSIGNAL */
  tx_sc_t                        pick_sc_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  tx_status_e                    pick_status;
  // Only the fields a token or a record carries are read
  /* verilator lint_off UNUSEDSIGNAL */
  tx_frame_t                     pick_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  tx_cpl_t                       pick_rec;
  logic signed [      POS_W-1:0] remaining_next;

  // Completion queue
  logic                          cpl_space;
  logic        [CPL_INDEX_W-1:0] cpl_index;
  logic        [CPL_INDEX_W-1:0] cmd_cpl_index;
  logic                          pn_wait;
  logic        [CPL_INDEX_W-1:0] pn_index;
  logic                          ts_waiting;

  if (SCHED_DEPTH != PIPE_DEPTH) begin : g_depth_mismatch
    $error("ul_txsched: SCHED_DEPTH is %0d, the pipeline has %0d stages", SCHED_DEPTH, PIPE_DEPTH);
  end

  if (SCI_BYTES % 4 != 0) begin : g_sci_positions
    $error("ul_txsched: SCI_BYTES is %0d, not a whole number of positions", SCI_BYTES);
  end

  // Mark heads that a command is taking this cycle
  always_comb begin
    kill = '0;
    if (heads.cmd_valid) begin
      kill[heads.cmd_class] = 1'b1;
    end
  end

  // Gate-list engine on time ahead
  ul_txsched_gcl u_gcl (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .ahead_flat   (time_bus.ahead_flat),
      .ahead_stepped(time_bus.ahead_stepped),
      .gate_open    (gcl_gate_open),
      .open_ns      (gcl_open_ns),
      .close_ns     (gcl_close_ns),
      .window_max   (gcl_window_max),
      .settling     (gcl_settling)
  );

  // Shapers see the releases as they leave and the gates of this cycle
  assign cbs_waiting   = heads.head_valid;
  assign cbs_gate_open = gcl_gate_open | ~cfg.qbv_enable;

  always_ff @(posedge clk) begin
    cbs_rel_bytes <= BYTES_W'(heads.head[pick_class].wire_len) +
        (pick_sci ? BYTES_W'(SCI_BYTES) : BYTES_W'(0));
  end

  assign cbs_rel_valid = release_bus.valid;
  assign cbs_rel_class = heads.cmd_class;

  ul_txsched_cbs u_cbs (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .waiting  (cbs_waiting),
      .gate_open(cbs_gate_open),
      .rel_valid(cbs_rel_valid),
      .rel_class(cbs_rel_class),
      .rel_bytes(cbs_rel_bytes),
      .allow    (cbs_allow)
  );

  // Stop deciding while a held adjustment waits, and until its samples have left the pipeline.
  // A rate change pulses ahead_changed without adj_pending and never stops a decision.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resume       <= '0;
      pending_last <= 1'b0;
    end else begin
      pending_last <= time_bus.adj_pending;
      if (time_bus.adj_pending || (time_bus.ahead_changed && pending_last)) begin
        resume <= RESUME_W'(RESUME_CYCLES);
      end else if (resume != '0) begin
        resume <= resume - 1'b1;
      end
    end
  end

  assign adjusting = time_bus.adj_pending || (resume != '0);

  // Grant the adjustment once the last released frame has left the wire at time ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_bus.adj_clear <= 1'b0;
    end else begin
      time_bus.adj_clear <= time_bus.adj_pending && (remaining_next <= 0);
    end
  end

  // Positions of each cycle, sampled two cycles before the heads that meet them
  ul_txsched_slots #(
      .DELTA_W(DELTA_W)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (cfg.tx_clear),
      .rate_10g      (cfg.rate_10g),
      .ahead_flat    (time_bus.ahead_flat),
      .ahead_incr    (time_bus.ahead_incr),
      .phase         (pace.phase),
      .slot_frac     (slot_frac),
      .slot_ns_low   (slot_ns_low),
      .slot_ns_high  (slot_ns_high),
      .slot_mid_early(slot_mid_early),
      .slot_valid    (slot_valid),
      .off_lo        (off_lo),
      .off_mid       (off_mid),
      .off_hi        (off_hi),
      .off_start4    (off_start4)
  );

  // Subtract each 32-bit chunk in two halves, the upper half selected by the lower borrow,
  // because the head fields arrive late in the cycle
  function automatic logic [CHUNK_W:0] chunk_difference(logic [CHUNK_W-1:0] launch,
                                                        logic [CHUNK_W-1:0] slot, logic borrow);
    logic [HALF_CHUNK_W:0] low;
    logic [HALF_CHUNK_W:0] high;
    logic [HALF_CHUNK_W:0] high_borrowed;
    low = {1'b0, launch[HALF_CHUNK_W-1:0]} - {1'b0, slot[HALF_CHUNK_W-1:0]} -
        (HALF_CHUNK_W + 1)'(borrow);
    high = {1'b0, launch[CHUNK_W-1:HALF_CHUNK_W]} - {1'b0, slot[CHUNK_W-1:HALF_CHUNK_W]};
    high_borrowed = {1'b0, launch[CHUNK_W-1:HALF_CHUNK_W]} + {1'b1, ~slot[CHUNK_W-1:HALF_CHUNK_W]};
    return {low[HALF_CHUNK_W] ? high_borrowed : high, low[HALF_CHUNK_W-1:0]};
  endfunction

  // Bound the nanoseconds a forward slew adds before the frame ends
  function automatic logic [SLEW_CYCLES_W-1:0] slew_allowance(
      logic [MPOS_W-1:0] positions, logic [SLEW_LEFT_W-1:0] left, logic rate_10g);
    logic [SLEW_CYCLES_W-1:0] cycles;
    if (rate_10g) begin
      cycles = SLEW_CYCLES_W'(positions) + SLEW_CYCLES_W'(positions >> 2);
    end else begin
      cycles = SLEW_CYCLES_W'(positions >> 1);
    end
    return (left < SLEW_LEFT_W'(cycles)) ? SLEW_CYCLES_W'(left) : cycles;
  endfunction

  // Sample the heads and subtract the fraction
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.tx_clear) begin
      s1_valid <= '0;
    end else begin
      s1_valid <= heads.head_valid & ~kill;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      s1_launch[c] <= cfg.launch_enable[c] && heads.head[c].frame.launch;
      s1_qbv[c] <= cfg.qbv_enable[c];
      s1_ok[c] <= (heads.head[c].frame.status == TX_ST_OK);
      s1_m[c] <= MPOS_W'((heads.head[c].wire_len + WIRE_LEN_W'(3)) >> 2);
      s1_m_sci[c] <= MPOS_W'((heads.head[c].wire_len + WIRE_LEN_W'(SCI_BYTES + 3)) >> 2);
      s1_d0[c] <= chunk_difference(heads.head[c].frame.launch_time.frac, slot_frac, 1'b0);
    end
  end

  // Subtract the low ns word and size each frame's span
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.tx_clear) begin
      s2_valid <= '0;
    end else begin
      s2_valid <= s1_valid & ~kill;
    end
  end

  // Align the slew still to come with the time sample of the slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slew_left_a <= '0;
      slew_left_b <= '0;
      slew_left_c <= '0;
      rate_10g_q  <= 1'b0;
    end else begin
      slew_left_a <= time_bus.ahead_slew_left;
      slew_left_b <= slew_left_a;
      slew_left_c <= slew_left_b;
      rate_10g_q  <= cfg.rate_10g;
    end
  end

  // One span product a class keeps stage 2 short. The SCI form adds the span of the SCI, with
  // its own slew allowance, to the plain span in stage 3.
  assign sci_span = rate_10g_q ? DELTA_W'(SCI_SPAN_10G) : DELTA_W'(SCI_SPAN_25G);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_sci_span <= DELTA_W'(SCI_SPAN_25G);
    end else begin
      s2_sci_span <= sci_span;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [DELTA_W-1:0] slew_sci;
      slew_sci = DELTA_W'(slew_allowance(s1_m_sci[c], slew_left_c, rate_10g_q)) << FRAC_W;
      s2_launch[c] <= s1_launch[c];
      s2_qbv[c] <= s1_qbv[c];
      s2_slew_span[c] <= DELTA_W'(slew_allowance(s1_m[c], slew_left_c, rate_10g_q)) << FRAC_W;
      s2_sci_add[c] <= sci_span + slew_sci;
      s2_ok[c] <= s1_ok[c];
      s2_m[c] <= s1_m[c];
      s2_m_sci[c] <= s1_m_sci[c];
      s2_d0[c] <= s1_d0[c][CHUNK_W-1:0];
      s2_d1[c] <= chunk_difference(
          heads.head[c].frame.launch_time.ns[CHUNK_W-1:0], slot_ns_low, s1_d0[c][CHUNK_W]
      );
      if (rate_10g_q) begin
        s2_span[c] <= DELTA_W'(s1_m[c] * DELTA_W'(SPAN_10G) + DELTA_W'(SPAN_10G_BASE));
      end else begin
        s2_span[c] <= DELTA_W'(s1_m[c] * DELTA_W'(SPAN_25G));
      end
    end
  end

  // Finish the difference and the barrier threshold
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.tx_clear) begin
      s3_valid <= '0;
    end else begin
      s3_valid <= s2_valid & ~kill;
    end
  end

  // The threshold starts from the lane-0 bound for both lanes, which is never below the lane-4
  // bound, so a frame that could start on lane 4 is judged as if it started half a word later.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [CHUNK_W:0] d2;
      logic             neg;
      logic             big;
      d2 = chunk_difference(heads.head[c].frame.launch_time.ns[2*CHUNK_W-1:CHUNK_W], slot_ns_high,
                            s2_d1[c][CHUNK_W]);
      neg = d2[CHUNK_W];
      big = !neg && ((d2[CHUNK_W-1:0] != '0) || (s2_d1[c][CHUNK_W-1:DELTA_NS_W] != '0));
      s3_launch[c] <= s2_launch[c];
      s3_ok[c] <= s2_ok[c];
      s3_m[c] <= s2_m[c];
      s3_m_sci[c] <= s2_m_sci[c];
      s3_neg[c] <= neg;
      s3_big[c] <= big;
      s3_delta[c] <= {s2_d1[c][DELTA_NS_W-1:0], s2_d0[c]};
      s3_key[c] <= neg ? '0 : (big ? '1 : {s2_d1[c][DELTA_NS_W-1:0], s2_d0[c]});
      s3_thr[c] <= (DELTA_W + 1)'(slot_mid_early) + (DELTA_W + 1)'(s2_span[c] + s2_slew_span[c]);
      s3_thr_sci[c] <= (DELTA_W + 1)'(slot_mid_early) + (DELTA_W + 1)'(s2_span[c] + s2_sci_add[c]);
    end
  end

  // Gate threshold and frame length in ns
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      s3_qbv[c]          <= s2_qbv[c];
      s3_gate_thr[c]     <= s2_span[c] + s2_slew_span[c] + SLOT_BIAS;
      s3_gate_thr_sci[c] <= s2_span[c] + s2_sci_add[c] + SLOT_BIAS;
      s3_length_ns[c]    <= s2_span[c][DELTA_W-1:FRAC_W];
      s3_length_sci[c]   <= LENGTH_NS_W'((s2_span[c] + s2_sci_span) >> FRAC_W);
    end
  end

  // Window reported three cycles before the slot against the /S/ of its positions and the end bound
  ul_txsched_gate #(
      .DELTA_NS_W (DELTA_NS_W),
      .DELTA_W    (DELTA_W),
      .LENGTH_NS_W(LENGTH_NS_W),
      .SLOT_BIAS  (SLOT_BIAS)
  ) u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (cfg.tx_clear),
      .rate_10g     (rate_10g_q),
      .gate_open    (gcl_gate_open),
      .open_ns      (gcl_open_ns),
      .close_ns     (gcl_close_ns),
      .window_max   (gcl_window_max),
      .settling     (gcl_settling),
      .ahead_ns     (time_bus.ahead_flat.ns),
      .slot_frac    (slot_frac),
      .slot_ns_low  (slot_ns_low[DELTA_NS_W+1:0]),
      .threshold    (s3_gate_thr),
      .length_ns    (s3_length_ns),
      .threshold_sci(s3_gate_thr_sci),
      .length_ns_sci(s3_length_sci),
      .off_start4   (off_start4),
      .fit4         (s4_fit4_plain),
      .fit0         (s4_fit0_plain),
      .too_long     (s4_too_long_plain),
      .fit4_sci     (s4_fit4_sci),
      .fit0_sci     (s4_fit0_sci),
      .too_long_sci (s4_too_long_sci),
      .settle       (s4_settle)
  );

  // Launch heads that take part in the barrier, with a usable SA in the next cycle
  assign s3_key_valid = s3_valid & s3_launch & s3_ok & ~head_no_sa;

  ul_txsched_minsel #(
      .KEY_W(DELTA_W)
  ) u_minsel (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (cfg.tx_clear),
      .key_valid(s3_key_valid),
      .key      (s3_key),
      .min_valid(min_valid),
      .min_class(min_class)
  );

  // Hold the barrier closed until the tree has seen the current launch heads
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.tx_clear) begin
      key_valid_last <= '0;
      settle         <= SETTLE_W'(SETTLE_CYCLES);
    end else begin
      key_valid_last <= s3_key_valid;
      if (s3_key_valid != key_valid_last) begin
        settle <= SETTLE_W'(SETTLE_CYCLES);
      end else if (settle != '0) begin
        settle <= settle - 1'b1;
      end
    end
  end

  assign barrier_ready = (settle == '0) && (s3_key_valid == key_valid_last);
  assign barrier       = min_valid ? s3_key[min_class] : '1;

  // Place each head against the positions of its slot
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.tx_clear) begin
      s4_valid <= '0;
      s4_slot  <= 1'b0;
    end else begin
      s4_valid <= s3_valid & ~kill;
      s4_slot  <= slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic near;
      near = !s3_neg[c] && !s3_big[c];
      s4_launch[c]    <= s3_launch[c];
      s4_qbv[c]       <= s3_qbv[c];
      s4_ok[c]        <= s3_ok[c];
      s4_m_plain[c]   <= s3_m[c];
      s4_m_sci[c]     <= s3_m_sci[c];
      s4_early[c]     <= s3_neg[c] || (near && (s3_delta[c] < off_lo));
      s4_in4[c]       <= near && (s3_delta[c] >= off_lo) && (s3_delta[c] < off_mid);
      s4_in0[c]       <= near && (s3_delta[c] >= off_mid) && (s3_delta[c] < off_hi);
      s4_fit_plain[c] <= barrier_ready && ((DELTA_W + 1)'(barrier) >= s3_thr[c]);
      s4_fit_sci[c]   <= barrier_ready && ((DELTA_W + 1)'(barrier) >= s3_thr_sci[c]);
    end
  end

  // Hold every decision until the counter sweep has ended. The counter memories drop updates
  // during the sweep, so a release or completion there would go uncounted. The flop resets to 1
  // and keeps the path from ul_csr off the pick logic.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_hold <= 1'b1;
    end else begin
      sweep_hold <= cfg.sweep_busy;
    end
  end

  assign paused = adjusting || sweep_hold;

  // Look up the SC and SA of every head in the active tables of the next cycle, the release cycle
  // of a decision taken now. The decision and the token take every setting from here, so a commit
  // applies whole to the frames released from the cycle in which it shows.
  always_comb begin
    for (int s = 0; s < TX_SCS; s++) begin
      logic [$clog2(TX_SAS)-1:0] slot;
      slot = {TX_SC_W'(s), cfg.tx_sc_next[s].encoding_an};
      sc_usable[s] = cfg.tx_sc_next[s].enable && cfg.tx_sa_next[slot].in_use && !cfg.tx_sa_exhausted[slot];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [TX_SC_W-1:0] sc;
      sc            = heads.head[c].frame.sc[TX_SC_W-1:0];
      head_no_sa[c] = heads.head[c].frame.macsec && !sc_usable[sc];
      head_sci[c]   = heads.head[c].frame.macsec && cfg.tx_sc_next[sc].include_sci;
      head_an[c]    = cfg.tx_sc_next[sc].encoding_an;
    end
  end

  // Pick the verdicts of the SecTAG form
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      s4_m[c]         = head_sci[c] ? s4_m_sci[c] : s4_m_plain[c];
      s4_fit[c]       = head_sci[c] ? s4_fit_sci[c] : s4_fit_plain[c];
      s4_gate_fit4[c] = head_sci[c] ? s4_fit4_sci[c] : s4_fit4_plain[c];
      s4_gate_fit0[c] = head_sci[c] ? s4_fit0_sci[c] : s4_fit0_plain[c];
      s4_too_long[c]  = head_sci[c] ? s4_too_long_sci[c] : s4_too_long_plain[c];
    end
  end

  // Wire occupancy in positions from the lane-4 position of the slot
  assign free4      = (remaining <= 0);
  assign free0      = (remaining <= 1);
  assign may_decide = cfg.tx_enable && !cfg.tx_stop && !cfg.tx_clear && cpl_space && !paused;
  assign live       = s4_valid & ~kill & ~(s4_qbv &{NUM_CLASSES{s4_settle}});

  // Verdicts per class, where a Qbv class without a launch time waits for its gate. Errors take
  // no wire time, so a launch time that has passed retires also in a slot without a 10G word.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic good;
      logic judged;
      logic usable;
      logic gated4;
      logic gated0;
      logic too_long;
      good = s4_ok[c] && !head_no_sa[c];
      too_long = s4_qbv[c] && s4_too_long[c];
      judged = good && !too_long;
      usable = judged && s4_slot;
      gated4 = s4_qbv[c] && !s4_gate_fit4[c];
      gated0 = s4_qbv[c] && !s4_gate_fit0[c];
      if (s4_launch[c]) begin
        send4[c] = usable && !gated4 && s4_in4[c] && free4;
        send0[c] = usable && !gated0 && s4_in0[c] && free0;
      end else begin
        send4[c] = usable && !gated4 && cbs_allow[c] && free4 && s4_fit[c];
        send0[c] = usable && !gated0 && cbs_allow[c] && !send4[c] && free0 && s4_fit[c];
      end
      gate_miss[c] = usable && s4_launch[c] && !s4_early[c] &&
          ((s4_in4[c] && gated4) || (s4_in0[c] && gated0));
      late[c] = judged && s4_launch[c] && (s4_early[c] || (s4_slot &&
          ((s4_in4[c] && !gated4 && !free4) || (s4_in0[c] && !gated0 && !free0))));
      drop[c] = live[c] && (!good || too_long || late[c] || gate_miss[c]);
      waits[c] = live[c] && judged && s4_slot && !drop[c];
      waits_own[c] = !s4_launch[c] && (!cbs_allow[c] || (gated4 && gated0));
      if (!s4_ok[c]) begin
        drop_status[c] = heads.head[c].frame.status;
      end else if (head_no_sa[c]) begin
        drop_status[c] = TX_ST_NO_SA;
      end else if (too_long) begin
        drop_status[c] = TX_ST_TOO_LONG;
      end else if (gate_miss[c]) begin
        drop_status[c] = TX_ST_GATE;
      end else begin
        drop_status[c] = TX_ST_LATE;
      end
    end
  end

  // Release the highest class that can go, else retire the highest that cannot
  always_comb begin
    pick_send  = 1'b0;
    pick_drop  = 1'b0;
    pick_class = '0;
    pick_lane4 = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (live[c] && (send4[c] || send0[c])) begin
        pick_send  = 1'b1;
        pick_class = CLASS_W'(c);
        pick_lane4 = send4[c];
      end
    end
    if (!pick_send) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (drop[c]) begin
          pick_drop  = 1'b1;
          pick_class = CLASS_W'(c);
        end
      end
    end
    pick_send = pick_send && may_decide;
    pick_drop = pick_drop && may_decide;
  end

  always_comb begin
    pick_frame    = heads.head[pick_class].frame;
    pick_sci      = head_sci[pick_class];
    pick_an       = head_an[pick_class];
    pick_sc       = pick_frame.sc[TX_SC_W-1:0];
    pick_sc_entry = cfg.tx_sc_next[pick_sc];
    if (pick_send) begin
      pick_status = TX_ST_OK;
    end else begin
      pick_status = drop_status[pick_class];
    end
    pick_rec            = '0;
    pick_rec.status     = 8'(pick_status);
    pick_rec.ring       = 8'(pick_class);
    pick_rec.sc         = pick_frame.sc;
    pick_rec.an         = 8'(pick_an);
    pick_rec.desc_index = pick_frame.desc_index;
    pick_rec.cookie     = pick_frame.cookie;
  end

  // Advance the wire occupancy by two positions per slot
  always_comb begin
    logic signed [POS_W-1:0] base;
    base = pick_send ? (POS_W'(s4_m[pick_class]) + (pick_lane4 ? POS_W'(0) : POS_W'(1))) :
        remaining;
    remaining_next = base - (s4_slot ? POS_W'(2) : POS_W'(0));
    if (remaining_next < 0) begin
      remaining_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.tx_clear) begin
      remaining <= '0;
    end else begin
      remaining <= remaining_next;
    end
  end

  // Keep the outcome of each class's last wait for its own credit or gate. A release, an
  // error and a cycle without a decision keep it, so it holds between the frames of a class.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (may_decide && waits[c] && !(pick_send && (pick_class == CLASS_W'(c)))) begin
        wait_own_next[c] = waits_own[c];
      end else begin
        wait_own_next[c] = wait_own_q[c];
      end
    end
  end

  // Report a class as held while a shaper serves it, while its gate is closed, or after its
  // head waited for its own credit or gate. The first two hold before any head is judged.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      shaped[c] = cfg.cbs_enable[c] &&
          ((cfg.cbs_class[0] == CLASS_W'(c)) || (cfg.cbs_class[1] == CLASS_W'(c)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.tx_clear) begin
      wait_own_q <= '0;
      heads.held <= '0;
    end else begin
      wait_own_q <= wait_own_next;
      heads.held <= shaped | (cfg.qbv_enable & ~gcl_gate_open) | wait_own_next;
    end
  end

  // Command and release token
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.tx_clear) begin
      heads.cmd_valid   <= 1'b0;
      heads.cmd_class   <= '0;
      heads.cmd_release <= 1'b0;
      heads.cmd_lane4   <= 1'b0;
      release_bus.valid <= 1'b0;
      release_bus.token <= '0;
      cmd_cpl_index     <= '0;
      pn_wait           <= 1'b0;
      pn_index          <= '0;
    end else begin
      heads.cmd_valid                   <= pick_send || pick_drop;
      heads.cmd_class                   <= pick_class;
      heads.cmd_release                 <= pick_send;
      heads.cmd_lane4                   <= pick_send && pick_lane4;
      release_bus.valid                 <= pick_send;
      release_bus.token.class_id        <= pick_class;
      release_bus.token.sc              <= pick_sc;
      release_bus.token.an              <= pick_an;
      release_bus.token.macsec          <= pick_frame.macsec;
      release_bus.token.include_sci     <= pick_sci;
      release_bus.token.lane4           <= pick_lane4;
      release_bus.token.frame_len       <= pick_frame.frame_len;
      release_bus.token.end_station     <= pick_sc_entry.end_station;
      release_bus.token.scb             <= pick_sc_entry.scb;
      release_bus.token.confidentiality <= pick_sc_entry.confidentiality;
      release_bus.token.offset          <= pick_sc_entry.offset;
      release_bus.token.sci             <= pick_sc_entry.sci;
      release_bus.token.suite           <= cfg.tx_sa_next[{pick_sc, pick_an}].suite;
      cmd_cpl_index                     <= cpl_index;
      pn_wait                           <= release_bus.valid;
      pn_index                          <= cmd_cpl_index;
    end
  end

  ul_txsched_cpl #(
      .DEPTH(CPL_DEPTH)
  ) u_cpl (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (cfg.tx_clear),
      .alloc_valid(pick_send || pick_drop),
      .alloc_sent (pick_send),
      .alloc_rec  (pick_rec),
      .alloc_space(cpl_space),
      .alloc_index(cpl_index),
      .pn_valid   (pn_wait && release_bus.pn_valid),
      .pn_index   (pn_index),
      .pn         (release_bus.pn),
      // Keep MP_START timestamps out of the in-order queue, the side record takes them
      .ts_valid   (sfd.valid && !sfd.preempt),
      .ts         (sfd.timestamp),
      .out_valid  (tx_cpl.valid),
      .out_rec    (tx_cpl.rec),
      .out_ready  (tx_cpl.ready),
      .ts_waiting (ts_waiting)
  );

  // Records that wait for ring room do not hold a TX soft reset, which drops them
  assign cfg.txsched_idle = !ts_waiting && !heads.cmd_valid && !pn_wait;

endmodule
