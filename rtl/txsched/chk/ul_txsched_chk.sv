// TX scheduler checker

module ul_txsched_chk
  import ul_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic                        rate_10g,
    input logic      [            2:0] phase,
    input logic      [NUM_CLASSES-1:0] head_valid,
    input logic                        cmd_valid,
    input logic      [    CLASS_W-1:0] cmd_class,
    input logic      [           15:0] cmd_desc_index,
    input logic                        cmd_release,
    input logic                        cmd_lane4,
    input logic                        rel_valid,
    input tx_token_t                   token,
    input logic                        pn_valid,
    input logic                        sfd_valid,
    input logic                        ts_waiting,
    input logic                        cpl_valid,
    input logic                        cpl_ready,
    input tx_cpl_t                     cpl_rec,
    input logic      [            4:0] cpl_level,

    // Gates, clock and hold
    input logic       [NUM_CLASSES-1:0] qbv_enable,
    input logic       [NUM_CLASSES-1:0] gate_open,
    input logic       [  FLAT_NS_W-1:0] open_ns      [NUM_CLASSES],
    input logic       [  FLAT_NS_W-1:0] gcl_lead,
    input logic       [  FLAT_NS_W-1:0] close_ns     [NUM_CLASSES],
    input flat_time_t                   ahead_flat,
    input logic       [     INCR_W-1:0] ahead_incr,
    input logic       [SLEW_LEFT_W-1:0] slew_left,
    input logic                         ahead_stepped,
    input logic                         adjusting,
    input logic                         adj_clear,
    input logic                         sweep_busy,

    // Outcome of each class's last wait, which the held bits carry
    input logic [NUM_CLASSES-1:0] wait_own,

    // Active SA tables
    input tx_sc_t tx_sc[TX_SCS],
    input tx_sa_t tx_sa[TX_SAS]
);

  localparam int unsigned CPL_DEPTH = 16;
  localparam int unsigned POS_W = 32;

  logic [        2:0] sfd_phase;
  logic               sfd_word;
  logic [  POS_W-1:0] word_count;
  logic [  POS_W-1:0] wire_free;
  logic [  POS_W-1:0] start_pos;
  logic [  POS_W-1:0] wire_positions;
  logic [       15:0] order_index    [$];
  logic [CLASS_W-1:0] order_class    [$];

  // Gate sample, slot and decision ages in cycles before the release
  localparam int unsigned GATE_AGE = 10;
  localparam int unsigned SLOT_AGE = 7;
  localparam int unsigned MODE_AGE = 5;
  localparam int unsigned HISTORY = GATE_AGE + 1;
  localparam longint unsigned SPAN_25G = (INCR_BOUND + 1) / 2 + 1;
  localparam longint unsigned SPAN_10G = (5 * INCR_BOUND + 3) / 4 + 1;
  localparam longint unsigned BASE_10G = (INCR_BOUND + 1) / 2;


  // The report a release was judged on belongs to the lead time of cycle r - 17, which the
  // engine's lead register holds in cycle r - 16. Without a forward slew that lead time lies
  // between T + 17 ns and T + 19 ns, and a backward slew moves it up to 10 ns later.
  localparam int unsigned LEAD_AGE = 16;
  localparam longint unsigned LEAD_LOW = 64'd17 << FRAC_W;
  localparam longint unsigned LEAD_HIGH = 64'd29 << FRAC_W;

  typedef logic [FLAT_NS_W+FRAC_W:0] wide_t;

  logic        [  FLAT_NS_W-1:0] lead_history       [LEAD_AGE];
  logic        [SLEW_LEFT_W-1:0] slew_long          [LEAD_AGE];
  wide_t                         report_lead;
  wide_t                         slot_time;
  logic                          lead_slewing;
  logic                          ahead_stepped_seen;
  int unsigned                   step_age;

  flat_time_t                    ahead_history      [ HISTORY];
  logic        [     INCR_W-1:0] incr_history       [ HISTORY];
  logic        [NUM_CLASSES-1:0] open_history       [ HISTORY];
  logic        [  FLAT_NS_W-1:0] close_history      [ HISTORY] [NUM_CLASSES];
  logic        [  FLAT_NS_W-1:0] opening_history    [ HISTORY] [NUM_CLASSES];
  wide_t                         start_time;
  wide_t                         opening_bound;
  logic        [NUM_CLASSES-1:0] qbv_history        [ HISTORY];
  logic        [SLEW_LEFT_W-1:0] slew_history       [ HISTORY];
  wide_t                         end_bound;
  wide_t                         close_bound;
  logic                          release_qbv;
  logic                          release_open;

  // Phase of the word that carries the SFD of a release in this cycle
  always_comb begin
    logic [3:0] sum;
    sum = 4'(phase) + 4'(TX_LATENCY % PHASE10_MOD);
    sfd_phase = (sum >= 4'(PHASE10_MOD)) ? 3'(sum - 4'(PHASE10_MOD)) : 3'(sum);
    sfd_word = !rate_10g || (sfd_phase == 3'(0)) || (sfd_phase == 3'(2));
  end

  // Wire length of the token in 4-byte positions
  always_comb begin
    int bytes;
    bytes = int'(token.frame_len) + FCS_BYTES + PREAMBLE_BYTES + GAP_BYTES;
    if (token.macsec) begin
      bytes = bytes + SECTAG_BYTES + ICV_BYTES + (token.include_sci ? SCI_BYTES : 0);
    end
    wire_positions = POS_W'((bytes + 3) / 4);
    start_pos = 2 * word_count - (token.lane4 ? 1 : 0);
  end

  // Track the wire in positions of the SFD word stream
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      word_count <= 32'd16;
      wire_free  <= '0;
    end else begin
      if (sfd_word) begin
        word_count <= word_count + 1'b1;
      end
      if (rel_valid) begin
        wire_free <= start_pos + wire_positions;
      end
    end
  end

  // Keep the samples each release was decided on
  always_ff @(posedge clk) begin
    ahead_history[0] <= ahead_flat;
    incr_history[0] <= ahead_incr;
    open_history[0] <= gate_open;
    close_history[0] <= close_ns;
    opening_history[0] <= open_ns;
    qbv_history[0] <= qbv_enable;
    slew_history[0] <= slew_left;
    for (int age = 1; age < HISTORY; age++) begin
      ahead_history[age] <= ahead_history[age-1];
      incr_history[age] <= incr_history[age-1];
      open_history[age] <= open_history[age-1];
      close_history[age] <= close_history[age-1];
      opening_history[age] <= opening_history[age-1];
      qbv_history[age] <= qbv_history[age-1];
      slew_history[age] <= slew_history[age-1];
    end
  end

  // End of the released frame's gap, bounded at the largest increment plus the slew still to
  // come within its span, and its gate's close
  always_comb begin
    wide_t  span;
    longint cycles;
    longint slew_ns;
    if (rate_10g) begin
      span   = wide_t'(wire_positions) * wide_t'(SPAN_10G) + wide_t'(BASE_10G);
      cycles = (5 * longint'(wire_positions)) / 4;
    end else begin
      span   = wide_t'(wire_positions) * wide_t'(SPAN_25G);
      cycles = longint'(wire_positions) / 2;
    end
    slew_ns = longint'(slew_history[SLOT_AGE-1]);
    if (slew_ns > cycles) begin
      slew_ns = cycles;
    end
    span = span + (wide_t'(slew_ns) << FRAC_W);
    end_bound    = wide_t'({ahead_history[SLOT_AGE-1].ns, ahead_history[SLOT_AGE-1].frac}) + span;
    close_bound  = wide_t'(close_history[GATE_AGE-1][token.class_id]) << FRAC_W;
    release_qbv  = qbv_history[MODE_AGE-1][token.class_id];
    release_open = open_history[GATE_AGE-1][token.class_id];
  end

  // Lead time of the report and forward slews between it and the slot, and steps in that time
  always_ff @(posedge clk) begin
    if (!rst_n || ahead_stepped) begin
      step_age <= 0;
    end else if (step_age <= LEAD_AGE) begin
      step_age <= step_age + 1;
    end
  end

  assign ahead_stepped_seen = (step_age <= LEAD_AGE);

  always_ff @(posedge clk) begin
    lead_history[0] <= gcl_lead;
    slew_long[0]    <= slew_left;
    for (int age = 1; age < LEAD_AGE; age++) begin
      lead_history[age] <= lead_history[age-1];
      slew_long[age]    <= slew_long[age-1];
    end
  end

  always_comb begin
    lead_slewing = 1'b0;
    for (int age = 0; age < LEAD_AGE; age++) begin
      lead_slewing = lead_slewing || (slew_long[age] != '0);
    end
    report_lead = wide_t'(lead_history[LEAD_AGE-1]) << FRAC_W;
    slot_time   = wide_t'({ahead_history[SLOT_AGE-1].ns, ahead_history[SLOT_AGE-1].frac});
  end

  a_gate_lead :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (rel_valid && release_qbv && !ahead_stepped_seen) |->
      ((lead_slewing || report_lead > slot_time + wide_t'(LEAD_LOW)) &&
       report_lead < slot_time + wide_t'(LEAD_HIGH)))
  else
    $error(
        "ul_txsched: gate report of class %0d belongs to a lead time off its slot",
        $sampled(
            token.class_id
        )
    );

  // /S/ time of the release: the slot time for a lane-0 start, and lane 4 of the previous valid
  // word for a lane-4 start. A 10G SFD word in phase 0 follows its previous word by 3 cycles.
  always_comb begin
    int                      gap;
    flat_time_t              word;
    logic       [INCR_W-1:0] incr;
    wide_t                   byte_time;
    gap = 0;
    if (token.lane4) begin
      gap = (rate_10g && sfd_phase == 3'(0)) ? 3 : (rate_10g ? 2 : 1);
    end
    word = ahead_history[SLOT_AGE-1+gap];
    incr = incr_history[SLOT_AGE-1+gap];
    byte_time = rate_10g ? ((wide_t'(incr) * 5) >> 4) : wide_t'(incr >> 3);
    start_time = wide_t'({word.ns, word.frac}) + (token.lane4 ? 4 * byte_time : '0);
    opening_bound = wide_t'(opening_history[GATE_AGE-1][token.class_id]) << FRAC_W;
  end

  // No byte of a Qbv frame, from /S/ to the end of its gap, may meet a closed gate
  a_gate_release :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (rel_valid && release_qbv) |-> (release_open && end_bound <= close_bound))
  else $error("ul_txsched: class %0d frame ends after its gate closes", $sampled(token.class_id));

  a_gate_opening :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (rel_valid && release_qbv) |-> (opening_bound <= start_time))
  else $error("ul_txsched: class %0d frame starts before its gate opens", $sampled(token.class_id));

  // Clock-change hold
  a_hold_no_decision :
  assert property (@(posedge clk) disable iff (!rst_n || clear) cmd_valid |-> !$past(adjusting))
  else $error("ul_txsched: decision while a clock adjustment is held");

  // Counter sweep after the hard reset
  a_sweep_no_decision :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !$past(sweep_busy))
  else $error("ul_txsched: decision while the counter sweep runs");

  a_sweep_no_record :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> !sweep_busy)
  else $error("ul_txsched: completion record offered while the counter sweep runs");

  a_step_wire_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      ahead_stepped |-> (wire_free <= 2 * word_count + 1))
  else $error("ul_txsched: clock step reaches time ahead with a frame on the wire");

  a_adj_clear_after_frame :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      adj_clear |-> (wire_free <= 2 * word_count + 1))
  else $error("ul_txsched: adjustment granted before the last frame has left the wire");

  // Wait outcomes: a release or error decision and a held adjustment keep them
  logic                   wait_checked;
  logic                   wait_adjusting;
  logic [NUM_CLASSES-1:0] wait_prev;

  always_ff @(posedge clk) begin
    wait_checked <= rst_n && !clear;
    wait_adjusting <= adjusting;
    wait_prev <= wait_own;
  end

  a_wait_kept_by_decision :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (wait_checked && cmd_valid) |-> (wait_own[cmd_class] == wait_prev[cmd_class]))
  else
    $error("ul_txsched: wait outcome of class %0d changed by its own release or error", cmd_class);

  a_wait_kept_while_adjusting :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (wait_checked && wait_adjusting) |-> (wait_own == wait_prev))
  else $error("ul_txsched: wait outcomes changed while decisions were stopped");

  // Commands
  a_cmd_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n || clear) cmd_valid |-> head_valid[cmd_class])
  else $error("ul_txsched: command for class %0d whose head is not valid", cmd_class);

  a_release_matches_cmd :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rel_valid == (cmd_valid && cmd_release))
  else $error("ul_txsched: release token and release command disagree");

  a_release_class :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rel_valid |-> (token.class_id == cmd_class) && (token.lane4 == cmd_lane4))
  else $error("ul_txsched: token class or lane differs from the command");

  // Every SC and SA setting of a MACsec frame is that of the active tables in its release cycle
  a_settings_of_release :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (rel_valid && token.macsec) |->
      (token.an == tx_sc[token.sc].encoding_an) &&
      (token.include_sci == tx_sc[token.sc].include_sci) &&
      (token.end_station == tx_sc[token.sc].end_station) && (token.scb == tx_sc[token.sc].scb) &&
      (token.confidentiality == tx_sc[token.sc].confidentiality) &&
      (token.offset == tx_sc[token.sc].offset) && (token.sci == tx_sc[token.sc].sci) &&
      (token.suite == tx_sa[{token.sc, token.an}].suite))
  else $error("ul_txsched: SC %0d settings differ from the active tables of the release", token.sc);

  a_release_on_word :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rel_valid |-> sfd_word)
  else $error("ul_txsched: release whose SFD word is not a valid word");

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rel_valid |-> (start_pos >= wire_free))
  else
    $error(
        "ul_txsched: release at position %0d before the wire is free at %0d", start_pos, wire_free
    );

  a_pn_after_release :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (rel_valid && token.macsec) |=> pn_valid)
  else $error("ul_txsched: no PN one cycle after the release of a MACsec frame");

  a_pn_only_after_release :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pn_valid |-> $past(rel_valid))
  else $error("ul_txsched: PN with no release in the cycle before");

  // Completion queue
  a_cpl_level :
  assert property (@(posedge clk) disable iff (!rst_n || clear) int'(cpl_level) <= CPL_DEPTH)
  else $error("ul_txsched: completion queue over %0d", CPL_DEPTH);

  a_ts_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n || clear) sfd_valid |-> ts_waiting)
  else $error("ul_txsched: SFD timestamp with no sent frame waiting");

  // A TX soft reset drops records that wait for room, so the clear stands in the antecedent
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (cpl_valid && !cpl_ready && !clear) |=> (cpl_valid && $stable(
      cpl_rec
  )))
  else $error("ul_txsched: completion dropped or changed under backpressure");

  // Keep the decision order and compare each completion against it
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      order_index.delete();
      order_class.delete();
    end else begin
      if (cmd_valid) begin
        order_index.push_back(cmd_desc_index);
        order_class.push_back(cmd_class);
      end
      if (cpl_valid && cpl_ready) begin
        if (order_index.size() == 0) begin
          $error("ul_txsched: completion with no decision");
        end else begin
          if (cpl_rec.desc_index != order_index[0] || cpl_rec.ring != 8'(order_class[0])) begin
            $error("ul_txsched: completion out of decision order");
          end
          void'(order_index.pop_front());
          void'(order_class.pop_front());
        end
      end
    end
  end

endmodule
