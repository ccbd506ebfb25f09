// Transmit packet number state

module ul_secy_tx_pn
  import ul_pkg::*;
#(
    parameter int unsigned SA_W = TX_SC_W + AN_W
) (
    input logic clk,
    input logic rst_n,

    // Allocation in the release cycle
    input  logic            alloc,
    input  logic [SA_W-1:0] alloc_sa,
    input  logic            alloc_xpn,
    output logic [    63:0] alloc_pn,

    // Key install and software read
    input  logic                  init,
    input  logic [KEY_SLOT_W-1:0] init_slot,
    input  logic [          63:0] init_value,
    input  logic [KEY_SLOT_W-1:0] read_slot,
    output logic [          63:0] read_pn,

    output logic [TX_SAS-1:0] exhausted,
    output logic              exhausted_event
);

  localparam logic [63:0] LAST_PN = 64'hFFFF_FFFF;
  localparam logic [63:0] LAST_XPN = 64'hFFFF_FFFF_FFFF_FFFF;

  logic [63:0] next_pn    [TX_SAS];
  logic        init_tx;
  logic        alloc_last;

  assign init_tx    = init && (init_slot < KEY_SLOT_W'(TX_SAS));
  assign alloc_pn   = next_pn[alloc_sa];
  assign alloc_last = alloc_xpn ? (alloc_pn == LAST_XPN) : (alloc_pn == LAST_PN);

  // Read port for software
  always_comb begin
    read_pn = '0;
    if (read_slot < KEY_SLOT_W'(TX_SAS)) begin
      read_pn = next_pn[read_slot[SA_W-1:0]];
    end
  end

  // Advance nextPN; install wins over a same-cycle allocation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int sa = 0; sa < TX_SAS; sa++) begin
        next_pn[sa] <= 64'd1;
      end
    end else begin
      if (alloc) begin
        next_pn[alloc_sa] <= alloc_pn + 64'd1;
      end
      if (init_tx) begin
        next_pn[init_slot[SA_W-1:0]] <= init_value;
      end
    end
  end

  // Exhaustion flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exhausted       <= '0;
      exhausted_event <= 1'b0;
    end else begin
      exhausted_event <= alloc && alloc_last;
      if (alloc && alloc_last) begin
        exhausted[alloc_sa] <= 1'b1;
      end
      if (init_tx) begin
        exhausted[init_slot[SA_W-1:0]] <= 1'b0;
      end
    end
  end

endmodule
