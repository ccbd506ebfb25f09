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
    input logic      [            4:0] cpl_level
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

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (cpl_valid && !cpl_ready) |=> (cpl_valid && $stable(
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
