// Transmit SecY assertions

module ul_secy_tx_chk
  import ul_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic release_valid,
    input tx_token_t token,
    input tx_sc_t tx_sc[TX_SCS],
    input tx_sa_t tx_sa[TX_SAS],
    input logic [TX_SAS-1:0] exhausted,
    input logic pn_alloc,
    input logic pins_slot,
    input logic pn_valid,
    input logic read_valid,
    input logic read_first,
    input logic stream_valid,
    input logic stream_first,
    input logic line_overflow,
    input logic line_underflow,
    input logic request_overrun,
    input logic ks_overflow,
    input logic ks_late,
    input logic gh_overflow,
    input logic former_clash,
    input logic tag_missing
);

  localparam int unsigned STREAM_OFFSET = TX_LATENCY - 2;
  localparam int unsigned MARKER_DEPTH = STREAM_OFFSET + 1;

  // Release marker, bit k set k cycles after a release
  logic [MARKER_DEPTH-1:0] released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released <= '0;
    end else begin
      released <= {released[MARKER_DEPTH-2:0], release_valid};
    end
  end

  // Active tables of the release cycle
  tx_sc_t sc_released;
  tx_sa_t sa_released;
  logic   exhausted_released;

  assign sc_released        = tx_sc[token.sc];
  assign sa_released        = tx_sa[{token.sc, token.an}];
  assign exhausted_released = exhausted[{token.sc, token.an}];

  // Releases the scheduler may make: a usable SA in the release cycle
  a_sa_usable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pn_alloc |-> sc_released.enable && sa_released.in_use && !exhausted_released);

  a_release_on_slot :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> pins_slot);

  // The counter queue takes four updates per release and drains one a cycle
  a_release_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |=> !release_valid [* 3]);

  a_pn_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pn_alloc |=> pn_valid);

  a_pn_only_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) pn_valid |-> $past(pn_alloc));

  // Line 0 of every frame exactly TXRD_LATENCY cycles after its release
  a_line_first_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_valid && read_first) == released[TXRD_LATENCY-1]);

  a_line_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !line_overflow);

  a_line_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !line_underflow);

  // Keystream and tag in time for a fixed latency
  a_request_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !request_overrun);

  a_keystream_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !ks_late);

  a_keystream_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !ks_overflow);

  a_ghash_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !gh_overflow);

  a_ghash_one_block :
  assert property (@(posedge clk) disable iff (!rst_n) !former_clash);

  a_tag_before_icv :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_missing);

  // The DA word leaves exactly TX_LATENCY - 2 cycles after the release
  a_stream_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stream_valid && stream_first) == released[STREAM_OFFSET-1]);

endmodule
