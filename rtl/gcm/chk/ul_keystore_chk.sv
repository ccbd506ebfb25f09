// ul_keystore checker

module ul_keystore_chk
  import ul_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  install_valid,
    input logic                  install_ready,
    input logic                  install_done,
    input logic [KEY_SLOT_W-1:0] install_slot,
    input logic [KEY_SLOT_W-1:0] install_done_slot,
    input logic                  hreq_valid,
    input logic [KEY_SLOT_W-1:0] hreq_slot,
    input logic                  hresp_valid,
    input logic [KEY_SLOT_W-1:0] hresp_slot,
    input logic                  wr_req,
    input logic                  wr_grant
);

  logic [KEY_SLOT_W-1:0] pending_slot;

  // Remember the slot being installed
  always_ff @(posedge clk) begin
    if (install_valid && install_ready) begin
      pending_slot <= install_slot;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_done_pulse :
  assert property (install_done |=> !install_done);
  a_done_after_install :
  assert property (install_valid && install_ready |-> ##[4:200] install_done);
  a_done_slot :
  assert property (install_done |-> install_done_slot == pending_slot);
  a_busy_while_installing :
  assert property (install_valid && install_ready |=> !install_ready);
  a_grant_needs_request :
  assert property (wr_grant |-> wr_req);
  a_hreq_stable :
  assert property (hreq_valid && $past(hreq_valid) |-> $stable(hreq_slot));
  a_hresp_matches :
  assert property (hresp_valid |-> hresp_slot == hreq_slot);

endmodule
