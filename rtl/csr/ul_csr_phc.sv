// Clock registers

module ul_csr_phc
  import ul_pkg::*;
  import ul_csr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            acc_start,
    input  logic                            acc_write,
    input  logic           [CSR_ADDR_W-1:0] acc_addr,
    input  logic           [CSR_DATA_W-1:0] acc_wdata,
    input  logic           [           3:0] acc_wstrb,
    output logic                            acc_hit,
    output logic                            acc_done,
    output logic           [CSR_DATA_W-1:0] acc_rdata,
    output logic                            acc_error,
    output logic                            adjust_waiting,
           ul_cfg_if.csr                    cfg,
           ul_time_if.user                  time_bus
);

  localparam int signed PPB_LIMIT = 1_000_000;
  localparam logic [NS_W-1:0] NS_PER_SEC = NS_W'(1_000_000_000);
  localparam logic [FRAC_W-1:0] INCR_FRAC_RESET = INCR_NOMINAL[FRAC_W-1:0];
  localparam logic [INCR_NS_W-1:0] INCR_NS_RESET = INCR_NOMINAL[INCR_W-1:FRAC_W];
  localparam int unsigned PERIODIC = 2;
  localparam int unsigned ENABLE_LSB = PHC_CTRL_CAP0_EN;
  localparam int unsigned ENABLE_MSB = PHC_CTRL_PER1_EN;
  localparam int unsigned ENABLE_W = ENABLE_MSB - ENABLE_LSB + 1;
  localparam int unsigned CAPTURES = 2;
  localparam logic [NS_W-1:0] PPS_WIDTH_RESET = NS_W'(PHC_PPS_WIDTH_RESET);

  typedef enum logic [1:0] {
    ADJ_IDLE,
    ADJ_ISSUED,
    ADJ_WAIT
  } adjust_state_e;

  adjust_state_e                  adjust_state;
  logic          [      NS_W-1:0] snapshot_ns;
  logic          [     SEC_W-1:0] snapshot_sec;
  logic          [    FRAC_W-1:0] incr_frac;
  logic          [ INCR_NS_W-1:0] incr_ns;
  logic          [          31:0] slew_cycles;
  logic          [    FRAC_W-1:0] set_frac;
  logic          [      NS_W-1:0] set_ns;
  logic          [     SEC_W-1:0] set_sec;
  logic          [  ENABLE_W-1:0] enables;
  logic          [      NS_W-1:0] per_start_ns    [PERIODIC];
  logic          [     SEC_W-1:0] per_start_sec   [PERIODIC];
  logic          [          31:0] per_period_ns   [PERIODIC];
  logic          [          31:0] per_width_ns    [PERIODIC];
  logic          [      NS_W-1:0] pps_width_ns;
  logic          [  PERIODIC-1:0] per_bad;
  logic          [  PERIODIC-1:0] per_enabled;
  logic          [  PERIODIC-1:0] per_error;
  logic                           periodic_busy;
  logic                           pps_width_bad;
  logic                           incr_frac_bad;
  logic                           incr_ns_bad;
  word_t                          capture_status;
  word_t                          read_value;
  word_t                          merged;
  logic                           hit;
  logic                           any_strobe;
  logic                           write_now;
  logic                           is_adjust;
  logic                           refuse;
  logic                           periodic_hit;
  logic                           periodic_index;
  logic          [           4:0] periodic_offset;
  logic          [CSR_ADDR_W-1:0] periodic_base;
  word_t                          periodic_value;

  // Periodic output blocks at 0x0160 and 0x0180
  assign periodic_index = (acc_addr >= REG_PHC_PER1_START_NS);
  assign periodic_base = periodic_index ? REG_PHC_PER1_START_NS : REG_PHC_PER0_START_NS;
  assign periodic_offset = 5'(acc_addr - periodic_base);
  assign periodic_hit    = (acc_addr >= REG_PHC_PER0_START_NS) && (acc_addr <= REG_PHC_PER1_WIDTH_NS)
                           && (periodic_offset <= 5'h10);

  always_comb begin
    periodic_value = '0;
    unique case (periodic_offset)
      5'h00:   periodic_value = CSR_DATA_W'(per_start_ns[periodic_index]);
      5'h04:   periodic_value = per_start_sec[periodic_index][31:0];
      5'h08:   periodic_value = CSR_DATA_W'(per_start_sec[periodic_index][SEC_W-1:32]);
      5'h0C:   periodic_value = per_period_ns[periodic_index];
      5'h10:   periodic_value = per_width_ns[periodic_index];
      default: ;
    endcase
  end

  // Decode the address
  always_comb begin
    hit        = 1'b1;
    read_value = '0;
    unique case (acc_addr)
      REG_PHC_TIME_FRAC:    read_value = time_bus.now_ptp.frac;
      REG_PHC_TIME_NS:      read_value = CSR_DATA_W'(snapshot_ns);
      REG_PHC_TIME_SEC_L:   read_value = snapshot_sec[31:0];
      REG_PHC_TIME_SEC_H:   read_value = CSR_DATA_W'(snapshot_sec[SEC_W-1:32]);
      REG_PHC_INCR_FRAC:    read_value = incr_frac;
      REG_PHC_INCR_NS:      read_value = CSR_DATA_W'(incr_ns);
      REG_PHC_ADJ_PPB:      read_value = '0;
      REG_PHC_STEP_NS:      read_value = '0;
      REG_PHC_SLEW_NS:      read_value = '0;
      REG_PHC_SLEW_CYCLES:  read_value = slew_cycles;
      REG_PHC_SET_FRAC:     read_value = set_frac;
      REG_PHC_SET_NS:       read_value = CSR_DATA_W'(set_ns);
      REG_PHC_SET_SEC_L:    read_value = set_sec[31:0];
      REG_PHC_SET_SEC_H:    read_value = CSR_DATA_W'(set_sec[SEC_W-1:32]);
      REG_PHC_CTRL:         read_value = CSR_DATA_W'({enables, 4'b0000});
      REG_PHC_STATUS:       read_value = CSR_DATA_W'({per_error, cfg.phc_busy});
      REG_PHC_CAP_STATUS:   read_value = capture_status;
      REG_PHC_PPS_WIDTH_NS: read_value = CSR_DATA_W'(pps_width_ns);
      REG_PHC_CAP0_NS:      read_value = CSR_DATA_W'(cfg.phc_capture[0].ns);
      REG_PHC_CAP0_SEC_L:   read_value = cfg.phc_capture[0].sec[31:0];
      REG_PHC_CAP0_SEC_H:   read_value = CSR_DATA_W'(cfg.phc_capture[0].sec[SEC_W-1:32]);
      REG_PHC_CAP1_NS:      read_value = CSR_DATA_W'(cfg.phc_capture[1].ns);
      REG_PHC_CAP1_SEC_L:   read_value = cfg.phc_capture[1].sec[31:0];
      REG_PHC_CAP1_SEC_H:   read_value = CSR_DATA_W'(cfg.phc_capture[1].sec[SEC_W-1:32]);
      default: begin
        hit        = periodic_hit;
        read_value = periodic_value;
      end
    endcase
  end

  assign acc_hit    = hit;
  assign merged     = merge_write(read_value, acc_wdata, acc_wstrb);
  assign any_strobe = |acc_wstrb;
  assign write_now  = acc_start && acc_write && hit;

  // Classify adjustments and refusals
  always_comb begin
    is_adjust = 1'b0;
    refuse    = 1'b0;
    if (acc_write && any_strobe) begin
      unique case (acc_addr)
        REG_PHC_INCR_FRAC: refuse = incr_frac_bad;
        REG_PHC_INCR_NS: begin
          refuse    = incr_ns_bad;
          is_adjust = !refuse;
        end
        REG_PHC_STEP_NS: is_adjust = 1'b1;
        REG_PHC_SLEW_NS: is_adjust = 1'b1;
        REG_PHC_ADJ_PPB: begin
          refuse    = ($signed(acc_wdata) > PPB_LIMIT) || ($signed(acc_wdata) < -PPB_LIMIT);
          is_adjust = !refuse;
        end
        REG_PHC_CTRL: begin
          refuse    = merged[PHC_CTRL_SET] && (set_ns >= NS_PER_SEC);
          is_adjust = merged[PHC_CTRL_SET] && !refuse;
        end
        REG_PHC_SLEW_CYCLES: refuse = (merged == '0);
        REG_PHC_PPS_WIDTH_NS: refuse = pps_width_bad || enables[PHC_CTRL_PPS_EN-ENABLE_LSB];
        default: refuse = periodic_hit && periodic_busy;
      endcase
    end
  end

  // Keep the increment within the ADJ_PPB range
  assign incr_frac_bad = ({incr_ns, merged} < INCR_LOWEST) || ({incr_ns, merged} > INCR_HIGHEST);
  assign incr_ns_bad = ({merged[INCR_NS_W-1:0], incr_frac} < INCR_LOWEST)
      || ({merged[INCR_NS_W-1:0], incr_frac} > INCR_HIGHEST);

  // Check the time pin settings
  assign periodic_busy = per_enabled[periodic_index];
  assign pps_width_bad = (merged < CSR_DATA_W'(PHC_PIN_MIN_NS))
      || (merged > CSR_DATA_W'(PHC_PPS_WIDTH_MAX));

  for (genvar p = 0; p < PERIODIC; p++) begin : g_periodic_check
    assign per_enabled[p] = enables[PHC_CTRL_PER0_EN-ENABLE_LSB+p];
    assign per_error[p]   = per_enabled[p] && per_bad[p];
  end

  // An enabled output whose settings are out of range stays low
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      per_bad <= '1;
    end else begin
      for (int p = 0; p < PERIODIC; p++) begin
        per_bad[p] <= (per_start_ns[p] >= NS_PER_SEC)
            || (per_start_sec[p][SEC_W-1:TIME_SEC_LIMIT_W] != '0)
            || (per_width_ns[p] < 32'(PHC_PIN_MIN_NS))
            || (33'(per_width_ns[p]) + 33'(PHC_PIN_MIN_NS) > 33'(per_period_ns[p]));
      end
    end
  end

  for (genvar c = 0; c < CAPTURES; c++) begin : g_capture_status
    assign capture_status[PHC_CAP_STATUS_STRIDE*c+PHC_CAP_STATUS_EVENT]   = cfg.phc_cap_event[c];
    assign capture_status[PHC_CAP_STATUS_STRIDE*c+PHC_CAP_STATUS_OVERRUN] = cfg.phc_cap_overrun[c];
  end
  assign capture_status[CSR_DATA_W-1:PHC_CAP_STATUS_STRIDE*CAPTURES] = '0;

  // Update the writable registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      incr_frac     <= INCR_FRAC_RESET;
      incr_ns       <= INCR_NS_RESET;
      slew_cycles   <= 32'd1;
      set_frac      <= '0;
      set_ns        <= '0;
      set_sec       <= '0;
      enables       <= '0;
      per_start_ns  <= '{default: '0};
      per_start_sec <= '{default: '0};
      per_period_ns <= '{default: '0};
      per_width_ns  <= '{default: '0};
      pps_width_ns  <= PPS_WIDTH_RESET;
    end else if (write_now && !refuse) begin
      unique case (acc_addr)
        REG_PHC_INCR_FRAC:    incr_frac <= merged;
        REG_PHC_INCR_NS:      incr_ns <= merged[INCR_NS_W-1:0];
        REG_PHC_SLEW_CYCLES:  slew_cycles <= merged;
        REG_PHC_SET_FRAC:     set_frac <= merged;
        REG_PHC_SET_NS:       set_ns <= merged[NS_W-1:0];
        REG_PHC_SET_SEC_L:    set_sec[31:0] <= merged;
        REG_PHC_SET_SEC_H:    set_sec[SEC_W-1:32] <= merged[SEC_W-33:0];
        REG_PHC_CTRL:         enables <= merged[ENABLE_MSB:ENABLE_LSB];
        REG_PHC_PPS_WIDTH_NS: pps_width_ns <= merged[NS_W-1:0];
        default: begin
          if (periodic_hit) begin
            unique case (periodic_offset)
              5'h00:   per_start_ns[periodic_index] <= merged[NS_W-1:0];
              5'h04:   per_start_sec[periodic_index][31:0] <= merged;
              5'h08:   per_start_sec[periodic_index][SEC_W-1:32] <= merged[SEC_W-33:0];
              5'h0C:   per_period_ns[periodic_index] <= merged;
              5'h10:   per_width_ns[periodic_index] <= merged;
              default: ;
            endcase
          end
        end
      endcase
    end
  end

  // Snapshot time now on a fraction read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_ns  <= '0;
      snapshot_sec <= '0;
    end else if (acc_start && !acc_write && (acc_addr == REG_PHC_TIME_FRAC)) begin
      snapshot_ns  <= time_bus.now_ptp.ns;
      snapshot_sec <= time_bus.now_ptp.sec;
    end
  end

  // Pulse the capture status clears
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.phc_cap_clear_event   <= '0;
      cfg.phc_cap_clear_overrun <= '0;
    end else begin
      for (int c = 0; c < CAPTURES; c++) begin
        cfg.phc_cap_clear_event[c] <= write_now && (acc_addr == REG_PHC_CAP_STATUS)
            && acc_wstrb[0] && acc_wdata[PHC_CAP_STATUS_STRIDE*c+PHC_CAP_STATUS_EVENT];
        cfg.phc_cap_clear_overrun[c] <= write_now && (acc_addr == REG_PHC_CAP_STATUS)
            && acc_wstrb[0] && acc_wdata[PHC_CAP_STATUS_STRIDE*c+PHC_CAP_STATUS_OVERRUN];
      end
    end
  end

  // Pulse adjustments with their values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.phc_wr_incr <= 1'b0;
      cfg.phc_wr_adj  <= 1'b0;
      cfg.phc_wr_step <= 1'b0;
      cfg.phc_wr_slew <= 1'b0;
      cfg.phc_wr_set  <= 1'b0;
      cfg.phc_incr    <= INCR_NOMINAL;
      cfg.phc_adj_ppb <= '0;
      cfg.phc_step_ns <= '0;
      cfg.phc_slew_ns <= '0;
    end else begin
      cfg.phc_wr_incr <= acc_start && is_adjust && (acc_addr == REG_PHC_INCR_NS);
      cfg.phc_wr_adj  <= acc_start && is_adjust && (acc_addr == REG_PHC_ADJ_PPB);
      cfg.phc_wr_step <= acc_start && is_adjust && (acc_addr == REG_PHC_STEP_NS);
      cfg.phc_wr_slew <= acc_start && is_adjust && (acc_addr == REG_PHC_SLEW_NS);
      cfg.phc_wr_set  <= acc_start && is_adjust && (acc_addr == REG_PHC_CTRL);
      if (acc_start && is_adjust) begin
        unique case (acc_addr)
          REG_PHC_INCR_NS: cfg.phc_incr <= {merged[INCR_NS_W-1:0], incr_frac};
          REG_PHC_ADJ_PPB: cfg.phc_adj_ppb <= acc_wdata;
          REG_PHC_STEP_NS: cfg.phc_step_ns <= acc_wdata;
          REG_PHC_SLEW_NS: cfg.phc_slew_ns <= acc_wdata;
          default: ;
        endcase
      end
    end
  end

  assign cfg.phc_slew_cycles = slew_cycles;
  assign cfg.phc_set_time = '{sec: set_sec, ns: set_ns, frac: set_frac};
  assign cfg.phc_ctrl = {
    enables[ENABLE_W-1:ENABLE_W-PERIODIC] & ~per_bad,
    enables[ENABLE_W-PERIODIC-1:0],
    3'b000,
    cfg.phc_wr_set
  };
  assign cfg.phc_pps_width_ns = pps_width_ns;

  for (genvar p = 0; p < PERIODIC; p++) begin : g_periodic
    assign cfg.phc_per_start[p]     = '{sec: per_start_sec[p], ns: per_start_ns[p], frac: '0};
    assign cfg.phc_per_period_ns[p] = per_period_ns[p];
    assign cfg.phc_per_width_ns[p]  = per_width_ns[p];
  end

  // Hold the response of an adjustment until the clock reports it applied
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adjust_state <= ADJ_IDLE;
    end else begin
      unique case (adjust_state)
        ADJ_IDLE: begin
          if (acc_start && is_adjust) begin
            adjust_state <= ADJ_ISSUED;
          end
        end
        ADJ_ISSUED: adjust_state <= ADJ_WAIT;
        ADJ_WAIT: begin
          if (!cfg.phc_busy) begin
            adjust_state <= ADJ_IDLE;
          end
        end
        default: adjust_state <= ADJ_IDLE;
      endcase
    end
  end

  assign adjust_waiting = (adjust_state != ADJ_IDLE);

  // Answer the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_done  <= 1'b0;
      acc_rdata <= '0;
      acc_error <= 1'b0;
    end else begin
      acc_done  <= (acc_start && hit && !is_adjust) || (adjust_state == ADJ_WAIT && !cfg.phc_busy);
      acc_rdata <= (acc_start && hit && !acc_write) ? read_value : '0;
      acc_error <= acc_start && hit && refuse;
    end
  end

endmodule
