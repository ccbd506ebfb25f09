// Configuration and status between ul_csr and the units

interface ul_cfg_if;
  import ul_pkg::*;

  // Global control
  logic                          tx_enable;
  logic                          rx_enable;
  logic                          rate_10g;
  logic      [             15:0] max_frame;

  // Soft reset sequence: stop, wait for drained, clear for one cycle
  logic                          tx_stop;
  logic                          tx_clear;
  logic                          rx_stop;
  logic                          rx_clear;
  logic                          txdma_idle;
  logic                          txsched_idle;
  logic                          txmac_idle;
  logic                          rxdma_idle;
  logic                          sweep_busy;

  // TX rings
  logic      [   AXI_ADDR_W-1:0] txr_base              [NUM_CLASSES];
  logic      [   RING_IDX_W-1:0] txr_size              [NUM_CLASSES];
  logic      [   RING_IDX_W-1:0] txr_tail              [NUM_CLASSES];
  logic      [  NUM_CLASSES-1:0] txr_enable;
  logic      [   RING_IDX_W-1:0] txr_head              [NUM_CLASSES];

  // TX completion ring
  logic      [   AXI_ADDR_W-1:0] txc_base;
  logic      [   RING_IDX_W-1:0] txc_size;
  logic      [   RING_IDX_W-1:0] txc_head;
  logic      [             15:0] txc_coalesce;
  logic      [   RING_IDX_W-1:0] txc_tail;
  logic                          txc_busy;

  // Per-class scheduling enables and shaper
  logic      [  NUM_CLASSES-1:0] launch_enable;
  logic      [  NUM_CLASSES-1:0] qbv_enable;
  logic      [  NUM_CLASSES-1:0] cbs_enable;
  logic      [      CLASS_W-1:0] cbs_class             [          2];
  logic      [             31:0] cbs_idle_slope        [          2];
  logic      [             31:0] cbs_send_slope        [          2];
  logic      [             31:0] cbs_hi_credit         [          2];
  logic      [             31:0] cbs_lo_credit         [          2];

  // Gate list admin values, list read port and commit handshake
  ptp_time_t                     gcl_admin_base;
  logic      [             31:0] gcl_admin_cycle_ns;
  logic      [             31:0] gcl_admin_ext_ns;
  logic      [    GCL_INDEX_W:0] gcl_admin_len;
  logic      [  NUM_CLASSES-1:0] gcl_admin_gates;
  logic                          gcl_commit;
  logic                          gcl_admin_write;
  logic      [  GCL_INDEX_W-1:0] gcl_rd_index;
  logic      [  NUM_CLASSES-1:0] gcl_rd_gates;
  logic      [             31:0] gcl_rd_interval;
  logic                          gcl_pending;
  logic                          gcl_running;
  ptp_time_t                     gcl_oper_base;
  logic      [             31:0] gcl_oper_cycle_ns;
  logic      [    GCL_INDEX_W:0] gcl_oper_len;
  logic                          gcl_oper_rd_req;
  logic      [  GCL_INDEX_W-1:0] gcl_oper_rd_index;
  logic                          gcl_oper_rd_valid;
  logic      [  NUM_CLASSES-1:0] gcl_oper_rd_gates;
  logic      [             31:0] gcl_oper_rd_interval;

  // Active SA tables. The transmit SC table is read by the bound checkers only, because the
  // scheduler takes the table of the next cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  tx_sc_t                        tx_sc                 [     TX_SCS];
  /* verilator lint_on UNUSEDSIGNAL */
  tx_sa_t                        tx_sa                 [     TX_SAS];

  // Active transmit tables of the next cycle, which include a commit that copies in this cycle
  tx_sc_t                        tx_sc_next            [     TX_SCS];
  tx_sa_t                        tx_sa_next            [     TX_SAS];
  rx_sc_t                        rx_sc                 [     RX_SCS];
  rx_sa_t                        rx_sa                 [     RX_SAS];
  logic                          sa_commit;
  validate_e                     validate_frames;
  logic                          replay_protect;
  logic      [             31:0] replay_window;

  // MAC merge settings and status, and the key slot of a suspended preemptable frame
  logic                          mm_enable;
  logic                          mm_verify_disable;
  logic      [   ADD_FRAG_W-1:0] mm_add_frag;
  logic      [  NUM_CLASSES-1:0] mm_preemptable;
  logic      [VERIFY_TIME_W-1:0] mm_verify_time_ms;
  logic      [   OVERTAKE_W-1:0] mm_overtake_limit;
  logic                          mm_active;
  logic                          tx_suspended;
  logic      [   KEY_SLOT_W-1:0] tx_suspended_slot;

  // Packet number state, loaded only at key install
  logic                          tx_pn_init;
  logic                          rx_pn_init;
  logic      [   KEY_SLOT_W-1:0] pn_init_slot;
  logic      [             63:0] pn_init_value;
  logic      [       TX_SAS-1:0] tx_sa_exhausted;
  logic      [   KEY_SLOT_W-1:0] pn_rd_slot;
  logic      [             63:0] tx_pn_rd_data;
  logic      [             63:0] rx_pn_rd_data;

  // RX rings and steering
  logic      [   AXI_ADDR_W-1:0] rxr_buf_base          [   RX_RINGS];
  logic      [   RING_IDX_W-1:0] rxr_buf_size          [   RX_RINGS];
  logic      [   RING_IDX_W-1:0] rxr_buf_tail          [   RX_RINGS];
  logic      [   RING_IDX_W-1:0] rxr_buf_head          [   RX_RINGS];
  logic      [   AXI_ADDR_W-1:0] rxr_cpl_base          [   RX_RINGS];
  logic      [   RING_IDX_W-1:0] rxr_cpl_size          [   RX_RINGS];
  logic      [   RING_IDX_W-1:0] rxr_cpl_head          [   RX_RINGS];
  logic      [   RING_IDX_W-1:0] rxr_cpl_tail          [   RX_RINGS];
  logic      [     RX_RINGS-1:0] rxr_enable;
  logic      [             31:0] rxr_drops             [   RX_RINGS];
  logic      [     RX_RINGS-1:0] rxr_buf_busy;
  logic      [     RX_RINGS-1:0] rxr_cpl_busy;
  logic      [    RX_RING_W-1:0] pcp_map               [          8];
  logic      [    RX_RING_W-1:0] default_ring;
  logic      [             15:0] wc_timeout;

  // Clock adjustments, phc_busy holds the write response
  logic                          phc_wr_adj;
  logic      [             31:0] phc_adj_ppb;
  logic                          phc_wr_incr;
  logic      [       INCR_W-1:0] phc_incr;
  logic                          phc_wr_step;
  logic      [             31:0] phc_step_ns;
  logic                          phc_wr_slew;
  logic      [             31:0] phc_slew_ns;
  logic      [             31:0] phc_slew_cycles;
  logic                          phc_wr_set;
  ptp_time_t                     phc_set_time;
  logic      [              8:0] phc_ctrl;
  ptp_time_t                     phc_per_start         [          2];
  logic      [             31:0] phc_per_period_ns     [          2];
  logic      [             31:0] phc_per_width_ns      [          2];
  logic                          phc_busy;
  ptp_time_t                     phc_capture           [          2];

  // Time pins: PPS width, capture status and its W1C clears
  logic      [         NS_W-1:0] phc_pps_width_ns;
  logic      [              1:0] phc_cap_event;
  logic      [              1:0] phc_cap_overrun;
  logic      [              1:0] phc_cap_clear_event;
  logic      [              1:0] phc_cap_clear_overrun;

  // Counter read ports, receive memory and transmit memory
  logic                          cnt_rd_en;
  logic      [             11:0] cnt_rd_addr;
  logic                          cnt_rd_valid;
  logic      [             63:0] cnt_rd_data;
  logic                          cnt_tx_rd_en;
  logic                          cnt_tx_rd_valid;
  logic      [             63:0] cnt_tx_rd_data;

  // Interrupt events, one-cycle pulses
  logic                          ev_tx_cpl;
  logic                          ev_tx_bus_error;
  logic                          ev_tx_cpl_ring_full;
  logic                          ev_rx_cpl;
  logic                          ev_rx_bus_error;
  logic                          ev_rx_no_buffer;
  logic                          ev_rx_overrun;
  logic                          ev_pn_exhausted;
  logic                          ev_gcl_cancel;
  logic                          ev_gcl_refused;
  logic                          ev_capture            [          2];
  logic                          ev_pps;

  modport csr(
      output tx_enable,
      output rx_enable,
      output rate_10g,
      output max_frame,
      output tx_stop,
      output tx_clear,
      output rx_stop,
      output rx_clear,
      input txdma_idle,
      input txsched_idle,
      input txmac_idle,
      input rxdma_idle,
      output sweep_busy,
      output txr_base,
      output txr_size,
      output txr_tail,
      output txr_enable,
      input txr_head,
      output txc_base,
      output txc_size,
      output txc_head,
      output txc_coalesce,
      input txc_tail,
      input txc_busy,
      output launch_enable,
      output qbv_enable,
      output cbs_enable,
      output cbs_class,
      output cbs_idle_slope,
      output cbs_send_slope,
      output cbs_hi_credit,
      output cbs_lo_credit,
      output gcl_admin_base,
      output gcl_admin_cycle_ns,
      output gcl_admin_ext_ns,
      output gcl_admin_len,
      output gcl_admin_gates,
      output gcl_commit,
      output gcl_admin_write,
      input gcl_rd_index,
      output gcl_rd_gates,
      output gcl_rd_interval,
      input gcl_pending,
      input gcl_running,
      input gcl_oper_base,
      input gcl_oper_cycle_ns,
      input gcl_oper_len,
      output gcl_oper_rd_req,
      output gcl_oper_rd_index,
      input gcl_oper_rd_valid,
      input gcl_oper_rd_gates,
      input gcl_oper_rd_interval,
      output tx_sc,
      output tx_sa,
      output tx_sc_next,
      output tx_sa_next,
      output rx_sc,
      output rx_sa,
      output sa_commit,
      output validate_frames,
      output replay_protect,
      output replay_window,
      output mm_enable,
      output mm_verify_disable,
      output mm_add_frag,
      output mm_preemptable,
      output mm_verify_time_ms,
      output mm_overtake_limit,
      output mm_active,
      input tx_suspended,
      input tx_suspended_slot,
      output tx_pn_init,
      output rx_pn_init,
      output pn_init_slot,
      output pn_init_value,
      input tx_sa_exhausted,
      output pn_rd_slot,
      input tx_pn_rd_data,
      input rx_pn_rd_data,
      output rxr_buf_base,
      output rxr_buf_size,
      output rxr_buf_tail,
      input rxr_buf_head,
      output rxr_cpl_base,
      output rxr_cpl_size,
      output rxr_cpl_head,
      input rxr_cpl_tail,
      output rxr_enable,
      input rxr_drops,
      input rxr_buf_busy,
      input rxr_cpl_busy,
      output pcp_map,
      output default_ring,
      output wc_timeout,
      output phc_wr_adj,
      output phc_adj_ppb,
      output phc_wr_incr,
      output phc_incr,
      output phc_wr_step,
      output phc_step_ns,
      output phc_wr_slew,
      output phc_slew_ns,
      output phc_slew_cycles,
      output phc_wr_set,
      output phc_set_time,
      output phc_ctrl,
      output phc_per_start,
      output phc_per_period_ns,
      output phc_per_width_ns,
      input phc_busy,
      input phc_capture,
      output phc_pps_width_ns,
      input phc_cap_event,
      input phc_cap_overrun,
      output phc_cap_clear_event,
      output phc_cap_clear_overrun,
      output cnt_rd_en,
      output cnt_rd_addr,
      input cnt_rd_valid,
      input cnt_rd_data,
      output cnt_tx_rd_en,
      input cnt_tx_rd_valid,
      input cnt_tx_rd_data,
      input ev_tx_cpl,
      input ev_tx_bus_error,
      input ev_tx_cpl_ring_full,
      input ev_rx_cpl,
      input ev_rx_bus_error,
      input ev_rx_no_buffer,
      input ev_rx_overrun,
      input ev_pn_exhausted,
      input ev_gcl_cancel,
      input ev_gcl_refused,
      input ev_capture,
      input ev_pps
  );

  modport phc(
      input phc_wr_adj,
      input phc_adj_ppb,
      input phc_wr_incr,
      input phc_incr,
      input phc_wr_step,
      input phc_step_ns,
      input phc_wr_slew,
      input phc_slew_ns,
      input phc_slew_cycles,
      input phc_wr_set,
      input phc_set_time,
      input phc_ctrl,
      input phc_per_start,
      input phc_per_period_ns,
      input phc_per_width_ns,
      output phc_busy,
      output phc_capture,
      input phc_pps_width_ns,
      output phc_cap_event,
      output phc_cap_overrun,
      input phc_cap_clear_event,
      input phc_cap_clear_overrun,
      output ev_capture,
      output ev_pps
  );

  modport txdma(
      input tx_enable,
      input tx_stop,
      input tx_clear,
      output txdma_idle,
      input txr_base,
      input txr_size,
      input txr_tail,
      input txr_enable,
      input launch_enable,
      output txr_head,
      input txc_base,
      input txc_size,
      input txc_head,
      input txc_coalesce,
      output txc_tail,
      output txc_busy,
      output ev_tx_cpl,
      output ev_tx_bus_error,
      output ev_tx_cpl_ring_full
  );

  modport txbuf(
      input tx_stop,
      input tx_clear,
      input launch_enable,
      input qbv_enable,
      input cbs_enable
  );

  modport txsched(
      input tx_enable,
      input rate_10g,
      input tx_stop,
      input tx_clear,
      input sweep_busy,
      output txsched_idle,
      input launch_enable,
      input qbv_enable,
      input cbs_enable,
      input cbs_class,
      input cbs_idle_slope,
      input cbs_send_slope,
      input cbs_hi_credit,
      input cbs_lo_credit,
      input gcl_admin_base,
      input gcl_admin_cycle_ns,
      input gcl_admin_ext_ns,
      input gcl_admin_len,
      input gcl_admin_gates,
      input gcl_commit,
      input gcl_admin_write,
      output gcl_rd_index,
      input gcl_rd_gates,
      input gcl_rd_interval,
      output gcl_pending,
      output gcl_running,
      output gcl_oper_base,
      output gcl_oper_cycle_ns,
      output gcl_oper_len,
      input gcl_oper_rd_req,
      input gcl_oper_rd_index,
      output gcl_oper_rd_valid,
      output gcl_oper_rd_gates,
      output gcl_oper_rd_interval,
      input tx_sc,
      input tx_sa,
      input tx_sc_next,
      input tx_sa_next,
      input tx_sa_exhausted,
      output ev_gcl_cancel,
      output ev_gcl_refused
  );

  modport secy_tx(
      input rate_10g,
      input tx_sc,
      input tx_sa,
      input tx_pn_init,
      input pn_init_slot,
      input pn_init_value,
      input pn_rd_slot,
      output tx_sa_exhausted,
      output tx_pn_rd_data,
      output tx_suspended,
      output tx_suspended_slot,
      output ev_pn_exhausted
  );

  modport txmac(input rate_10g, input tx_clear, output txmac_idle);

  modport rxmac(input rx_enable, input rate_10g, input max_frame, input rx_clear, input sweep_busy);

  modport secy_rx(
      input rx_clear,
      input rx_sc,
      input rx_sa,
      input sa_commit,
      input validate_frames,
      input replay_protect,
      input replay_window,
      input rx_pn_init,
      input pn_init_slot,
      input pn_init_value,
      input pn_rd_slot,
      output rx_pn_rd_data,
      output ev_rx_overrun
  );

  modport rxdma(
      input rx_enable,
      input rx_stop,
      input rx_clear,
      output rxdma_idle,
      input rxr_buf_base,
      input rxr_buf_size,
      input rxr_buf_tail,
      output rxr_buf_head,
      input rxr_cpl_base,
      input rxr_cpl_size,
      input rxr_cpl_head,
      output rxr_cpl_tail,
      input rxr_enable,
      output rxr_drops,
      output rxr_buf_busy,
      output rxr_cpl_busy,
      input pcp_map,
      input default_ring,
      input wc_timeout,
      output ev_rx_cpl,
      output ev_rx_bus_error,
      output ev_rx_no_buffer
  );

  modport counters(
      input sweep_busy,
      input cnt_rd_en,
      input cnt_rd_addr,
      output cnt_rd_valid,
      output cnt_rd_data
  );

  modport tx_counters(
      input sweep_busy,
      input cnt_tx_rd_en,
      input cnt_rd_addr,
      output cnt_tx_rd_valid,
      output cnt_tx_rd_data
  );
endinterface
