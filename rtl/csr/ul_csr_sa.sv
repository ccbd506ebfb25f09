// SA tables, shadow and active copies

module ul_csr_sa
  import ul_pkg::*;
  import ul_csr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          acc_start,
    input  logic                          acc_write,
    input  logic         [CSR_ADDR_W-1:0] acc_addr,
    input  logic         [CSR_DATA_W-1:0] acc_wdata,
    input  logic         [           3:0] acc_wstrb,
    input  logic                          next_write,
    input  logic         [CSR_ADDR_W-1:0] next_addr,
    input  logic                          next_bit0,
    output logic                          acc_hit,
    output logic                          acc_done,
    output logic         [CSR_DATA_W-1:0] acc_rdata,
    output logic                          acc_error,
    input  logic         [ KEY_SLOTS-1:0] key_installed,
           ul_cfg_if.csr                  cfg
);

  localparam int unsigned TX_SC_SLOT = $clog2(TX_SC_STRIDE);
  localparam int unsigned RX_SC_SLOT = $clog2(RX_SC_STRIDE);
  localparam int unsigned TX_SA_W = $clog2(TX_SAS);
  localparam int unsigned RX_SA_W = $clog2(RX_SAS);
  localparam logic [CSR_ADDR_W-1:0] TX_SC_END = REG_TX_SC_TABLE + CSR_ADDR_W'(TX_SCS * TX_SC_STRIDE);
  localparam logic [CSR_ADDR_W-1:0] TX_SA_END = REG_TX_SA_TABLE + CSR_ADDR_W'(TX_SAS * TX_SA_STRIDE);
  localparam logic [CSR_ADDR_W-1:0] RX_SC_END = REG_RX_SC_TABLE + CSR_ADDR_W'(RX_SCS * RX_SC_STRIDE);
  localparam logic [CSR_ADDR_W-1:0] RX_SA_END = REG_RX_SA_TABLE + CSR_ADDR_W'(RX_SAS * RX_SA_STRIDE);

  // Word offsets inside an SC block
  localparam logic [3:0] SC_CTRL = 4'h0;
  localparam logic [3:0] SC_SCI_L = 4'h4;
  localparam logic [3:0] SC_SCI_H = 4'h8;

  // TX_SC_CTRL fields
  localparam int unsigned SC_ENABLE = 0;
  localparam int unsigned SC_AN_LSB = 1;
  localparam int unsigned SC_INCLUDE_SCI = 3;
  localparam int unsigned SC_ES = 4;
  localparam int unsigned SC_SCB = 5;
  localparam int unsigned SC_CONFIDENTIALITY = 6;
  localparam int unsigned SC_OFFSET_LSB = 8;

  // SA entry fields
  localparam int unsigned SA_IN_USE = 0;
  localparam int unsigned SA_SUITE_LSB = 4;

  // RX_SECY_CTRL fields
  localparam int unsigned SECY_VALIDATE_LSB = 0;
  localparam int unsigned SECY_REPLAY_PROTECT = 4;

  typedef struct packed {
    logic   in_use;
    suite_e suite;
  } sa_entry_t;

  localparam tx_sc_t TX_SC_RESET = '0;
  localparam sa_entry_t SA_RESET = '0;
  localparam rx_sc_t RX_SC_RESET = '0;
  localparam tx_sa_t TX_SA_RESET = '0;
  localparam rx_sa_t RX_SA_RESET = '0;

  // Shadow copies and dirty marks
  tx_sc_t                  tx_sc_shadow        [TX_SCS];
  sa_entry_t               tx_sa_shadow        [TX_SAS];
  rx_sc_t                  rx_sc_shadow        [RX_SCS];
  sa_entry_t               rx_sa_shadow        [RX_SAS];
  logic      [ TX_SCS-1:0] tx_sc_dirty;
  logic      [ TX_SAS-1:0] tx_sa_dirty;
  logic      [ RX_SCS-1:0] rx_sc_dirty;
  logic      [ RX_SAS-1:0] rx_sa_dirty;

  // Active copies
  tx_sc_t                  tx_sc_active        [TX_SCS];
  tx_sa_t                  tx_sa_active        [TX_SAS];
  rx_sc_t                  rx_sc_active        [RX_SCS];
  rx_sa_t                  rx_sa_active        [RX_SAS];

  // Other SecY controls
  validate_e               validate_frames;
  logic                    replay_protect;
  logic      [       31:0] replay_window;
  logic                    commit_refused;

  // Decoded access
  logic                    in_tx_sc;
  logic                    in_tx_sa;
  logic                    in_rx_sc;
  logic                    in_rx_sa;
  logic      [TX_SC_W-1:0] tx_sc_index;
  logic      [RX_SC_W-1:0] rx_sc_index;
  logic      [TX_SA_W-1:0] tx_sa_index;
  logic      [RX_SA_W-1:0] rx_sa_index;
  logic      [        3:0] sc_word;
  word_t                   read_value;
  word_t                   merged;
  logic                    hit;
  logic                    refuse;
  logic                    write_now;
  logic                    commit_request;
  logic                    commit_blocked;
  logic                    commit_blocked_q;
  logic                    commit_coming;
  logic                    commit_next;
  logic                    commit_now;
  logic      [ TX_SAS-1:0] tx_sa_in_use_shadow;
  logic      [ RX_SAS-1:0] rx_sa_in_use_shadow;

  assign in_tx_sc    = (acc_addr >= REG_TX_SC_TABLE) && (acc_addr < TX_SC_END);
  assign in_tx_sa    = (acc_addr >= REG_TX_SA_TABLE) && (acc_addr < TX_SA_END);
  assign in_rx_sc    = (acc_addr >= REG_RX_SC_TABLE) && (acc_addr < RX_SC_END);
  assign in_rx_sa    = (acc_addr >= REG_RX_SA_TABLE) && (acc_addr < RX_SA_END);
  assign tx_sc_index = acc_addr[TX_SC_SLOT+:TX_SC_W];
  assign rx_sc_index = acc_addr[RX_SC_SLOT+:RX_SC_W];
  assign tx_sa_index = acc_addr[2+:TX_SA_W];
  assign rx_sa_index = acc_addr[2+:RX_SA_W];
  assign sc_word     = acc_addr[3:0];

  // Field packing, the SCI has words of its own
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t tx_sc_ctrl_word(tx_sc_t sc);
    word_t value;
    value                     = '0;
    value[SC_ENABLE]          = sc.enable;
    value[SC_AN_LSB+:AN_W]    = sc.encoding_an;
    value[SC_INCLUDE_SCI]     = sc.include_sci;
    value[SC_ES]              = sc.end_station;
    value[SC_SCB]             = sc.scb;
    value[SC_CONFIDENTIALITY] = sc.confidentiality;
    value[SC_OFFSET_LSB+:2]   = sc.offset;
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic word_t sa_word(sa_entry_t sa);
    word_t value;
    value                  = '0;
    value[SA_IN_USE]       = sa.in_use;
    value[SA_SUITE_LSB+:2] = sa.suite;
    return value;
  endfunction

  // Decode, reads return the shadow copy
  always_comb begin
    hit        = 1'b1;
    read_value = '0;
    if (in_tx_sc) begin
      unique case (sc_word)
        SC_CTRL:  read_value = tx_sc_ctrl_word(tx_sc_shadow[tx_sc_index]);
        SC_SCI_L: read_value = tx_sc_shadow[tx_sc_index].sci[31:0];
        SC_SCI_H: read_value = tx_sc_shadow[tx_sc_index].sci[63:32];
        default:  hit = 1'b0;
      endcase
    end else if (in_rx_sc) begin
      unique case (sc_word)
        SC_CTRL: begin
          read_value                   = CSR_DATA_W'(rx_sc_shadow[rx_sc_index].enable);
          read_value[SC_OFFSET_LSB+:2] = rx_sc_shadow[rx_sc_index].offset;
        end
        SC_SCI_L: read_value = rx_sc_shadow[rx_sc_index].sci[31:0];
        SC_SCI_H: read_value = rx_sc_shadow[rx_sc_index].sci[63:32];
        default:  hit = 1'b0;
      endcase
    end else if (in_tx_sa) begin
      read_value = sa_word(tx_sa_shadow[tx_sa_index]);
    end else if (in_rx_sa) begin
      read_value = sa_word(rx_sa_shadow[rx_sa_index]);
    end else begin
      unique case (acc_addr)
        REG_SA_COMMIT:        read_value = '0;
        REG_SA_STATUS:        read_value = CSR_DATA_W'({commit_refused, 1'b0});
        REG_RX_SECY_CTRL: begin
          read_value[SECY_VALIDATE_LSB+:2] = validate_frames;
          read_value[SECY_REPLAY_PROTECT]  = replay_protect;
        end
        REG_RX_REPLAY_WINDOW: read_value = replay_window;
        REG_TX_PN_EXHAUSTED:  read_value = CSR_DATA_W'(cfg.tx_sa_exhausted);
        default:              hit = 1'b0;
      endcase
    end
  end

  assign acc_hit   = hit;
  assign merged    = merge_write(read_value, acc_wdata, acc_wstrb);
  assign write_now = acc_start && acc_write && hit;

  // Refuse the unused encodings of the offset and validateFrames
  always_comb begin
    refuse = 1'b0;
    if (acc_write && (in_tx_sc || in_rx_sc) && (sc_word == SC_CTRL)) begin
      refuse = (merged[SC_OFFSET_LSB+:2] == 2'd3);
    end else if (acc_write && (acc_addr == REG_RX_SECY_CTRL)) begin
      refuse = (merged[SECY_VALIDATE_LSB+:2] == 2'd3);
    end
  end

  // Refuse a commit that would put an SA in use without an installed key
  for (genvar k = 0; k < TX_SAS; k++) begin : g_tx_in_use
    assign tx_sa_in_use_shadow[k] = tx_sa_shadow[k].in_use;
  end
  for (genvar k = 0; k < RX_SAS; k++) begin : g_rx_in_use
    assign rx_sa_in_use_shadow[k] = rx_sa_shadow[k].in_use;
  end

  assign commit_request = write_now && (acc_addr == REG_SA_COMMIT) && acc_wdata[0] && acc_wstrb[0];
  assign commit_blocked = |(tx_sa_dirty & tx_sa_in_use_shadow & ~key_installed[TX_SAS-1:0])
                          || |(rx_sa_dirty & rx_sa_in_use_shadow & ~key_installed[KEY_SLOTS-1:RX_SLOT_BASE]);
  assign commit_coming = next_write && (next_addr == REG_SA_COMMIT) && next_bit0;

  // Judge a commit one cycle before it copies, so that the scheduler sees the tables of the next
  // cycle. The copy uses the same registered verdict, so the look-ahead is exact.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_blocked_q <= 1'b0;
      commit_next      <= 1'b0;
    end else begin
      commit_blocked_q <= commit_blocked;
      commit_next      <= commit_coming && !commit_blocked;
    end
  end

  assign commit_now = commit_request && !commit_blocked_q;

  // Write the shadow and mark the entry dirty, a commit clears the marks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_sc_shadow <= '{default: TX_SC_RESET};
      tx_sa_shadow <= '{default: SA_RESET};
      rx_sc_shadow <= '{default: RX_SC_RESET};
      rx_sa_shadow <= '{default: SA_RESET};
      tx_sc_dirty  <= '0;
      tx_sa_dirty  <= '0;
      rx_sc_dirty  <= '0;
      rx_sa_dirty  <= '0;
    end else if (commit_now) begin
      tx_sc_dirty <= '0;
      tx_sa_dirty <= '0;
      rx_sc_dirty <= '0;
      rx_sa_dirty <= '0;
    end else if (write_now && !refuse) begin
      if (in_tx_sc) begin
        tx_sc_dirty[tx_sc_index] <= 1'b1;
        unique case (sc_word)
          SC_CTRL: begin
            tx_sc_shadow[tx_sc_index].enable          <= merged[SC_ENABLE];
            tx_sc_shadow[tx_sc_index].encoding_an     <= merged[SC_AN_LSB+:AN_W];
            tx_sc_shadow[tx_sc_index].include_sci     <= merged[SC_INCLUDE_SCI];
            tx_sc_shadow[tx_sc_index].end_station     <= merged[SC_ES];
            tx_sc_shadow[tx_sc_index].scb             <= merged[SC_SCB];
            tx_sc_shadow[tx_sc_index].confidentiality <= merged[SC_CONFIDENTIALITY];
            tx_sc_shadow[tx_sc_index].offset          <= conf_offset_e'(merged[SC_OFFSET_LSB+:2]);
          end
          SC_SCI_L: tx_sc_shadow[tx_sc_index].sci[31:0] <= merged;
          SC_SCI_H: tx_sc_shadow[tx_sc_index].sci[63:32] <= merged;
          default:  ;
        endcase
      end else if (in_rx_sc) begin
        rx_sc_dirty[rx_sc_index] <= 1'b1;
        unique case (sc_word)
          SC_CTRL: begin
            rx_sc_shadow[rx_sc_index].enable <= merged[SC_ENABLE];
            rx_sc_shadow[rx_sc_index].offset <= conf_offset_e'(merged[SC_OFFSET_LSB+:2]);
          end
          SC_SCI_L: rx_sc_shadow[rx_sc_index].sci[31:0] <= merged;
          SC_SCI_H: rx_sc_shadow[rx_sc_index].sci[63:32] <= merged;
          default:  ;
        endcase
      end else if (in_tx_sa) begin
        tx_sa_dirty[tx_sa_index]         <= 1'b1;
        tx_sa_shadow[tx_sa_index].in_use <= merged[SA_IN_USE];
        tx_sa_shadow[tx_sa_index].suite  <= suite_e'(merged[SA_SUITE_LSB+:2]);
      end else if (in_rx_sa) begin
        rx_sa_dirty[rx_sa_index]         <= 1'b1;
        rx_sa_shadow[rx_sa_index].in_use <= merged[SA_IN_USE];
        rx_sa_shadow[rx_sa_index].suite  <= suite_e'(merged[SA_SUITE_LSB+:2]);
      end
    end
  end

  // Copy the dirty entries at a commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_sc_active <= '{default: TX_SC_RESET};
      tx_sa_active <= '{default: TX_SA_RESET};
      rx_sc_active <= '{default: RX_SC_RESET};
      rx_sa_active <= '{default: RX_SA_RESET};
    end else if (commit_now) begin
      for (int s = 0; s < TX_SCS; s++) begin
        if (tx_sc_dirty[s]) begin
          tx_sc_active[s] <= tx_sc_shadow[s];
        end
      end
      for (int k = 0; k < TX_SAS; k++) begin
        if (tx_sa_dirty[k]) begin
          tx_sa_active[k].in_use <= tx_sa_shadow[k].in_use;
          tx_sa_active[k].suite  <= tx_sa_shadow[k].suite;
        end
      end
      for (int s = 0; s < RX_SCS; s++) begin
        if (rx_sc_dirty[s]) begin
          rx_sc_active[s] <= rx_sc_shadow[s];
        end
      end
      for (int k = 0; k < RX_SAS; k++) begin
        if (rx_sa_dirty[k] && (rx_sa_shadow[k] != {rx_sa_active[k].in_use, rx_sa_active[k].suite})) begin
          rx_sa_active[k].in_use     <= rx_sa_shadow[k].in_use;
          rx_sa_active[k].suite      <= rx_sa_shadow[k].suite;
          rx_sa_active[k].generation <= rx_sa_active[k].generation + 1'b1;
        end
      end
    end
  end

  // Update SecY controls and status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      validate_frames <= VALIDATE_STRICT;
      replay_protect  <= 1'b1;
      replay_window   <= '0;
      commit_refused  <= 1'b0;
    end else begin
      if (write_now && !refuse) begin
        unique case (acc_addr)
          REG_RX_SECY_CTRL: begin
            validate_frames <= validate_e'(merged[SECY_VALIDATE_LSB+:2]);
            replay_protect  <= merged[SECY_REPLAY_PROTECT];
          end
          REG_RX_REPLAY_WINDOW: replay_window <= merged;
          REG_SA_STATUS: begin
            if (acc_wdata[SA_STATUS_COMMIT_REFUSED] && acc_wstrb[0]) begin
              commit_refused <= 1'b0;
            end
          end
          default: ;
        endcase
      end
      if (commit_request && commit_blocked_q) begin
        commit_refused <= 1'b1;
      end
    end
  end

  // Pulse commit in the first cycle the new tables are visible
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.sa_commit <= 1'b0;
    end else begin
      cfg.sa_commit <= commit_now;
    end
  end

  // Answer one cycle after the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_done  <= 1'b0;
      acc_rdata <= '0;
      acc_error <= 1'b0;
    end else begin
      acc_done  <= acc_start && hit;
      acc_rdata <= (acc_start && hit && !acc_write) ? read_value : '0;
      acc_error <= acc_start && hit && (refuse || (commit_request && commit_blocked_q));
    end
  end

  // Drive the units
  assign cfg.tx_sc = tx_sc_active;

  // Transmit tables as they are in the next cycle
  always_comb begin
    for (int s = 0; s < TX_SCS; s++) begin
      cfg.tx_sc_next[s] = (commit_next && tx_sc_dirty[s]) ? tx_sc_shadow[s] : tx_sc_active[s];
    end
    for (int k = 0; k < TX_SAS; k++) begin
      cfg.tx_sa_next[k] = tx_sa_active[k];
      if (commit_next && tx_sa_dirty[k]) begin
        cfg.tx_sa_next[k].in_use = tx_sa_shadow[k].in_use;
        cfg.tx_sa_next[k].suite  = tx_sa_shadow[k].suite;
      end
    end
  end
  assign cfg.tx_sa           = tx_sa_active;
  assign cfg.rx_sc           = rx_sc_active;
  assign cfg.rx_sa           = rx_sa_active;
  assign cfg.validate_frames = validate_frames;
  assign cfg.replay_protect  = replay_protect;
  assign cfg.replay_window   = replay_window;

endmodule
