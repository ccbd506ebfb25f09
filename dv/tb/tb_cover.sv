// Top-level cover points

module tb_cover
  import ul_pkg::*;
  import ul_model_pkg::*;
  import tb_pkg::*;
(
    input logic clk
);

  // Slack beyond the previous frame's wire bytes that still counts as back to back
  localparam int BACK_TO_BACK_SLACK = 8;
  // Two words of byte times: a frame whose span ends this close before the close ends at it
  localparam int GATE_END_SLACK = 16;
  // Cycles between polls of the gate-list model
  localparam int SCHEDULE_POLL = 16;

  // ---------------------------------------------------------------------
  // Transmit completions
  // ---------------------------------------------------------------------
  covergroup cg_tx_mode with function sample (
      suite_e suite, conf_offset_e offset, bit include_sci, bit rate_10g
  );
    cp_suite: coverpoint suite {
      bins gcm_128 = {SUITE_GCM_AES_128};
      bins gcm_256 = {SUITE_GCM_AES_256};
      bins xpn_128 = {SUITE_XPN_128};
      bins xpn_256 = {SUITE_XPN_256};
    }
    cp_offset: coverpoint offset {
      bins off_0 = {OFFSET_0}; bins off_30 = {OFFSET_30}; bins off_50 = {OFFSET_50};
    }
    cp_sci: coverpoint include_sci {bins with_sci = {1'b1}; bins no_sci = {1'b0};}
    cp_rate: coverpoint rate_10g {bins rate_25g = {1'b0}; bins rate_10g = {1'b1};}
    x_tx_mode: cross cp_suite, cp_offset, cp_sci, cp_rate;
  endgroup

  // LATE and GATE only exist for launch-time frames, so a plain cross would hold bins that no
  // frame can reach
  covergroup cg_tx_status with function sample (tx_status_e status, bit launch);
    cp_status_launch: coverpoint {
      status, launch
    } {
      bins ok_plain = {{TX_ST_OK, 1'b0}};
      bins ok_launch = {{TX_ST_OK, 1'b1}};
      bins late_launch = {{TX_ST_LATE, 1'b1}};
      bins gate_launch = {{TX_ST_GATE, 1'b1}};
      bins too_long_plain = {{TX_ST_TOO_LONG, 1'b0}};
      bins too_long_launch = {{TX_ST_TOO_LONG, 1'b1}};
      bins no_sa_plain = {{TX_ST_NO_SA, 1'b0}};
      bins no_sa_launch = {{TX_ST_NO_SA, 1'b1}};
      bins bus_error_plain = {{TX_ST_BUS_ERROR, 1'b0}};
      bins bus_error_launch = {{TX_ST_BUS_ERROR, 1'b1}};
      bins desc_error_plain = {{TX_ST_DESC_ERROR, 1'b0}};
      bins desc_error_launch = {{TX_ST_DESC_ERROR, 1'b1}};
      bins aborted_plain = {{TX_ST_ABORTED, 1'b0}};
      bins aborted_launch = {{TX_ST_ABORTED, 1'b1}};
    }
  endgroup

  cg_tx_mode   tx_mode = new();
  cg_tx_status tx_status = new();

  tb_tx_post   open_posts                    [$];
  tb_tx_post   last_on_wire;
  int          posts_seen = 0;
  int          completions_seen = 0;
  logic        an_switch_back_to_back = 1'b0;
  logic        offset_50_short = 1'b0;

  // Frames on the wire one after the other, with no more idle than alignment adds
  function automatic bit back_to_back(tb_tx_post first, tb_tx_post second);
    int bytes;
    longint limit;
    bytes = wire_bytes(first.frame.size(), first.macsec,
                       first.macsec && secy_model.tx_sc[first.sc].include_sci);
    limit = longint'(bytes + BACK_TO_BACK_SLACK) *
        longint'(byte_time(clock_model.incr_at(tb_top.cycle), rate10));
    return mtime_diff(second.cpl_time, first.cpl_time) <= limit;
  endfunction

  // Sample the completions read since the last call, in record order
  function automatic void take_completions(output bit an_switch, output bit short_50);
    tb_tx_post done[$];
    tb_tx_post waiting[$];

    // Split the open posts
    foreach (open_posts[i]) begin
      if (open_posts[i].done) done.push_back(open_posts[i]);
      else waiting.push_back(open_posts[i]);
    end
    open_posts = waiting;
    done.sort() with (item.cpl_serial);
    an_switch = 0;
    short_50  = 0;

    foreach (done[i]) begin
      tb_tx_post p;
      p = done[i];
      tx_status.sample(tx_status_e'(p.status), p.launch);
      if (p.status != TX_ST_OK) continue;

      // Mode of a frame sent with confidentiality
      if (p.macsec && secy_model.tx_sc[p.sc].confidentiality) begin
        tx_mode.sample(secy_model.tx_suite[4*p.sc+p.an], secy_model.tx_sc[p.sc].offset,
                       secy_model.tx_sc[p.sc].include_sci, rate10);
        if (secy_model.tx_sc[p.sc].offset == OFFSET_50 && p.frame.size() + FCS_BYTES <= 64) begin
          short_50 = 1;
        end
      end

      // Encoding AN changed between back-to-back frames of one SC
      if (last_on_wire != null && p.macsec && last_on_wire.macsec && p.sc == last_on_wire.sc
          && p.an != last_on_wire.an && back_to_back(
              last_on_wire, p
          )) begin
        an_switch = 1;
      end
      last_on_wire = p;
    end
  endfunction

  always @(posedge clk) begin
    an_switch_back_to_back <= 1'b0;
    offset_50_short <= 1'b0;

    // Follow the posts, and start over when a test drops them
    if (tb_top.sw.posts.size() < posts_seen) begin
      posts_seen = 0;
      open_posts.delete();
      last_on_wire = null;
    end
    while (posts_seen < tb_top.sw.posts.size()) begin
      open_posts.push_back(tb_top.sw.posts[posts_seen]);
      posts_seen++;
    end

    if (tb_top.sw.tx_completions != completions_seen) begin
      bit an_switch;
      bit short_50;
      completions_seen = tb_top.sw.tx_completions;
      take_completions(an_switch, short_50);
      an_switch_back_to_back <= an_switch;
      offset_50_short <= short_50;
    end
  end

  cov_tx_an_switch_back_to_back :
  cover property (@(posedge clk) an_switch_back_to_back);

  cov_tx_offset_50_64_bytes :
  cover property (@(posedge clk) offset_50_short);

  // ---------------------------------------------------------------------
  // Launch-time frames pending at a schedule swap or a clock step
  // ---------------------------------------------------------------------
  function automatic int launch_pending(mtime_t after);
    int count;
    count = 0;
    foreach (open_posts[i]) begin
      if (open_posts[i].launch && !open_posts[i].done && open_posts[i].launch_time > after) count++;
    end
    return count;
  endfunction

  int   changes_seen = 0;
  logic swap_launch_pending = 1'b0;
  logic extension_taken = 1'b0;

  // Every change of the gate-list model that time ahead has passed
  always @(posedge clk) begin
    ul_gate_schedule schedule;
    swap_launch_pending <= 1'b0;
    extension_taken <= 1'b0;
    schedule = tb_top.tests.qbv_sched;
    if (tb_top.cycle >= 0 && tb_top.cycle % SCHEDULE_POLL == 0 && schedule != null) begin
      mtime_t ahead;
      ahead = clock_model.now(tb_top.cycle + AHEAD_CYCLES);
      if (schedule.changes.size() < changes_seen) changes_seen = 0;
      while (changes_seen < schedule.changes.size() && schedule.changes[changes_seen] <= ahead) begin
        int k;
        k = changes_seen;
        if (launch_pending(schedule.changes[k]) > 0) swap_launch_pending <= 1'b1;

        // The last cycle of the old list runs past its nominal end
        if (k > 0) begin
          mtime_t period;
          period = {schedule.lists[k-1].cycle_ns, 32'h0};
          if (schedule.changes[k] - schedule.last_cycle_start(k - 1) > period) begin
            extension_taken <= 1'b1;
          end
        end
        changes_seen++;
      end
    end
  end

  cov_gcl_swap_launch_pending :
  cover property (@(posedge clk) swap_launch_pending);

  cov_gcl_extension_taken :
  cover property (@(posedge clk) extension_taken);

  // ---------------------------------------------------------------------
  // Register writes: clock steps and soft resets
  // ---------------------------------------------------------------------
  logic [CSR_ADDR_W-1:0] write_addr;
  logic [CSR_DATA_W-1:0] write_data;
  bit                    addr_seen = 0;
  bit                    data_seen = 0;
  logic                  step_launch_pending = 1'b0;
  logic                  tx_soft_reset_traffic = 1'b0;
  logic                  rx_soft_reset_traffic = 1'b0;

  // Traffic in each direction as the testbench sees it. The monitor's idle state is its first
  // enumeration value.
  function automatic bit tx_traffic();
    return open_posts.size() != 0 || int'(tb_top.pcs_tx.state) != 0;
  endfunction

  function automatic bit rx_traffic();
    return tb_top.pcs_rx.busy();
  endfunction

  always @(posedge clk) begin
    step_launch_pending   <= 1'b0;
    tx_soft_reset_traffic <= 1'b0;
    rx_soft_reset_traffic <= 1'b0;
    if (tb_top.rst_n) begin
      if (tb_top.s_axil_awvalid && tb_top.s_axil_awready) begin
        write_addr = tb_top.s_axil_awaddr;
        addr_seen  = 1;
      end
      if (tb_top.s_axil_wvalid && tb_top.s_axil_wready) begin
        write_data = tb_top.s_axil_wdata;
        data_seen  = 1;
      end

      // Judge a write once both halves are in
      if (addr_seen && data_seen) begin
        if (write_addr == REG_PHC_STEP_NS && launch_pending(
                clock_model.now(tb_top.cycle)
            ) > 0) begin
          step_launch_pending <= 1'b1;
        end
        if (write_addr == REG_CTRL && write_data[CTRL_TX_SOFT_RESET] && tx_traffic()) begin
          tx_soft_reset_traffic <= 1'b1;
        end
        if (write_addr == REG_CTRL && write_data[CTRL_RX_SOFT_RESET] && rx_traffic()) begin
          rx_soft_reset_traffic <= 1'b1;
        end
        addr_seen = 0;
        data_seen = 0;
      end
    end else begin
      addr_seen = 0;
      data_seen = 0;
    end
  end

  cov_phc_step_launch_pending :
  cover property (@(posedge clk) step_launch_pending);

  cov_tx_soft_reset_traffic :
  cover property (@(posedge clk) tx_soft_reset_traffic);

  cov_rx_soft_reset_traffic :
  cover property (@(posedge clk) rx_soft_reset_traffic);

  // ---------------------------------------------------------------------
  // Hard reset under traffic
  // ---------------------------------------------------------------------
  logic reset_level = 1'b0;
  logic hard_reset_tx_traffic = 1'b0;
  logic hard_reset_rx_traffic = 1'b0;

  always @(posedge clk) begin
    hard_reset_tx_traffic <= 1'b0;
    hard_reset_rx_traffic <= 1'b0;
    if (reset_level && !tb_top.rst_n) begin
      hard_reset_tx_traffic <= tx_traffic();
      hard_reset_rx_traffic <= rx_traffic();

      // Posts cut off by the reset never complete
      open_posts.delete();
      last_on_wire = null;
    end
    reset_level <= tb_top.rst_n;
  end

  cov_hard_reset_tx_traffic :
  cover property (@(posedge clk) hard_reset_tx_traffic);

  cov_hard_reset_rx_traffic :
  cover property (@(posedge clk) hard_reset_rx_traffic);

  // ---------------------------------------------------------------------
  // Interrupt causes
  // ---------------------------------------------------------------------
  // Take the events where the block raises them. The register block's own testbench drives
  // these inputs directly, so a checker bound to it would count causes that nothing raised.
  cov_irq_tx_completion :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_tx_cpl);
  cov_irq_tx_bus_error :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_tx_bus_error);
  cov_irq_tx_ring_full :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_tx_cpl_ring_full);
  cov_irq_rx_completion :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_rx_cpl);
  cov_irq_rx_bus_error :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_rx_bus_error);
  cov_irq_rx_no_buffer :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_rx_no_buffer);
  cov_irq_rx_overrun :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_rx_overrun);
  cov_irq_sys_pn_exhausted :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_pn_exhausted);
  cov_irq_sys_gcl_cancel :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_gcl_cancel);
  cov_irq_sys_gcl_error :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.u_csr.gcl_refused);
  cov_irq_sys_key_refused :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.u_csr.key_refused);
  cov_irq_sys_capture_0 :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_capture[0]);
  cov_irq_sys_capture_1 :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_capture[1]);
  cov_irq_sys_pps :
  cover property (@(posedge clk) disable iff (!tb_top.rst_n) tb_top.dut.cfg.ev_pps);

  // ---------------------------------------------------------------------
  // Gate closing at the end of a frame's gap
  // ---------------------------------------------------------------------
  covergroup cg_gate_close with function sample (bit at_gap_end);
    cp_gap_end: coverpoint at_gap_end {bins at_close = {1'b1};}
  endgroup

  cg_gate_close gate_close = new();

  // Launch-time frames at the first position of a window and at the one before it
  covergroup cg_gate_opening with function sample (int place);
    cp_place: coverpoint place {bins first_position_ok = {1}; bins position_before_gate = {2};}
  endgroup

  cg_gate_opening gate_opening = new();

  // Gate-list commits refused by the list check, by reason
  covergroup cg_gcl_refusal with function sample (list_refusal_e reason);
    cp_reason: coverpoint reason {
      bins short_entry = {LIST_SHORT_ENTRY};
      bins short_cycle = {LIST_SHORT_CYCLE};
      bins zero_run = {LIST_ZERO_RUN};
    }
  endgroup

  cg_gcl_refusal gcl_refusal = new();

  // Judge the gated frames of the test once it has ended, with the wire and the schedule model
  final begin
    tb_wire_frame by_time[string];
    ul_gate_schedule schedule;
    schedule = tb_top.tests.qbv_sched;
    foreach (tb_top.tests.qbv_refusals[i]) gcl_refusal.sample(tb_top.tests.qbv_refusals[i]);
    foreach (tb_top.pcs_tx.frames[i]) begin
      by_time[$sformatf("%h", tb_top.pcs_tx.frames[i].sfd_time)] = tb_top.pcs_tx.frames[i];
    end
    foreach (tb_top.tests.qbv_frames[i]) begin
      tb_tx_post p;
      tb_wire_frame w;
      mtime_t first;
      mtime_t span;
      mtime_t close;
      longint slack;
      string key;
      p = tb_top.tests.qbv_frames[i].post;
      if (p.done && p.status == TX_ST_OK
          && tb_top.tests.qbv_frames[i].opening_case == OPENING_FIRST)
        gate_opening.sample(1);
      if (p.done && p.status == TX_ST_GATE
          && tb_top.tests.qbv_frames[i].opening_case == OPENING_BEFORE)
        gate_opening.sample(2);
      if (!p.done || p.status != TX_ST_OK || tb_top.tests.qbv_frames[i].gated != 1) continue;
      key = $sformatf("%h", p.cpl_time);
      if (!by_time.exists(key)) continue;
      w = by_time[key];
      first = clock_model.now(w.start_cycle) +
          96'(w.start_lane) * 96'(byte_time(clock_model.incr_at(w.start_cycle), rate10));
      span = 96'(wire_units(
          wire_bytes(
              p.frame.size(), p.macsec, p.macsec && secy_model.tx_sc[p.sc].include_sci
          ),
          rate10
      ));
      slack = longint'(GATE_END_SLACK) *
          longint'(byte_time(clock_model.incr_at(w.end_cycle), rate10));
      close = schedule.close_after(p.cls, first, mtime_add(first + span, slack + 1));
      if (close >= first + span && mtime_diff(close, first + span) <= slack)
        gate_close.sample(1'b1);
    end
  end

  // ---------------------------------------------------------------------
  // Receive clears against frame buffer reads
  // ---------------------------------------------------------------------
  logic buffer_read;
  logic buffer_read_before = 1'b0;

  // Count clears in the cycle of a read or the one after, both of which drop its data
  assign buffer_read = tb_top.dut.rx_buffer.rd_valid === 1'b1
                    && tb_top.dut.rx_buffer.rd_ready === 1'b1;

  always @(posedge clk) begin
    if (tb_top.rst_n && tb_top.dut.cfg.rx_clear === 1'b1) begin
      rx_clears_seen++;
      if (buffer_read || buffer_read_before) rx_clears_on_read++;
    end
    buffer_read_before <= buffer_read;
  end

endmodule

bind tb_top tb_cover u_cover (.clk(clk));
