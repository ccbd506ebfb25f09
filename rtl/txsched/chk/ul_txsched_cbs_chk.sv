// Credit-based shaper checker

module ul_txsched_cbs_chk
  import ul_pkg::*;
#(
    parameter int unsigned SHAPERS  = 2,
    parameter int unsigned CYCLES_W = 16,
    parameter int unsigned CREDIT_W = 50
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rel_valid,
    input logic        [           15:0] rel_bytes,
    input logic        [NUM_CLASSES-1:0] allow,
    input logic        [    SHAPERS-1:0] hit,
    input logic        [    SHAPERS-1:0] active,
    input logic        [    SHAPERS-1:0] clear,
    input logic        [    CLASS_W-1:0] shaper_class[SHAPERS],
    input logic        [   CYCLES_W-1:0] wire_left   [SHAPERS],
    input logic        [   CYCLES_W-1:0] debit_left  [SHAPERS],
    input logic signed [   CREDIT_W-1:0] credit      [SHAPERS],
    input logic signed [   CREDIT_W-1:0] hi_limit    [SHAPERS],
    input logic signed [   CREDIT_W-1:0] lo_limit    [SHAPERS]
);

  // A frame of a class never overlaps the previous one by more than a few cycles
  localparam int unsigned OVERLAP_MAX = 8;
  localparam int unsigned WIRE_MIN = FRAME_MIN + FCS_BYTES + PREAMBLE_BYTES + GAP_BYTES;

  logic [NUM_CLASSES-1:0] shaped;

  always_comb begin
    shaped = '0;
    for (int s = 0; s < SHAPERS; s++) begin
      if (active[s] && !clear[s]) begin
        shaped[shaper_class[s]] = 1'b1;
      end
    end
  end

  // Releases carry a real wire length
  a_rel_length :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> (rel_bytes >= 16'(WIRE_MIN)))
  else $error("cbs: release of %0d wire bytes", $sampled(rel_bytes));

  a_allow_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(allow))
  else $error("cbs: allow is unknown");

  // Check each shaper's counters
  for (genvar s = 0; s < SHAPERS; s++) begin : g_shaper
    a_debit_in_frame :
    assert property (@(posedge clk) disable iff (!rst_n) debit_left[s] <= wire_left[s])
    else
      $error(
          "cbs: shaper %0d owes %0d debit cycles in %0d frame cycles",
          s,
          $sampled(
              debit_left[s]
          ),
          $sampled(
              wire_left[s]
          )
      );

    a_overlap :
    assert property (@(posedge clk) disable iff (!rst_n)
        hit[s] |-> (wire_left[s] <= CYCLES_W'(OVERLAP_MAX)))
    else
      $error(
          "cbs: shaper %0d released with %0d cycles of its last frame left",
          s,
          $sampled(
              wire_left[s]
          )
      );

    a_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) clear[s] |-> (wire_left[s] == '0) &&
        (debit_left[s] == '0) ##1 (credit[s] == '0))
    else $error("cbs: shaper %0d kept credit or a frame across a clear", s);

    c_negative :
    cover property (@(posedge clk) disable iff (!rst_n) active[s] && (credit[s] < 0));
  end

  // Credit held at each nonzero limit, per shaper
  cov_cbs0_credit_at_hi :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[0] && hi_limit[0] != '0 && credit[0] == hi_limit[0]);
  cov_cbs0_credit_at_lo :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[0] && lo_limit[0] != '0 && credit[0] == lo_limit[0]);
  cov_cbs1_credit_at_hi :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[1] && hi_limit[1] != '0 && credit[1] == hi_limit[1]);
  cov_cbs1_credit_at_lo :
  cover property (@(posedge clk) disable iff (!rst_n)
      active[1] && lo_limit[1] != '0 && credit[1] == lo_limit[1]);

  // Classes without an active shaper are never held
  a_unshaped_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) (allow | $past(shaped)) == '1)
  else $error("cbs: unshaped class held, allow %b", $sampled(allow));

endmodule
