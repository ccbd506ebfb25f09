// Gate list admin registers and admin list

module ul_csr_gcl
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
    output logic                          acc_hit,
    output logic                          acc_done,
    output logic         [CSR_DATA_W-1:0] acc_rdata,
    output logic                          acc_error,
    output logic                          commit_refused,
           ul_cfg_if.csr                  cfg
);

  localparam int unsigned GATES_W = NUM_CLASSES;
  localparam int unsigned INTERVAL_W = 32;
  localparam int unsigned ENTRY_W = GATES_W + INTERVAL_W;
  localparam int unsigned LEN_W = GCL_INDEX_W + 1;
  localparam logic [31:0] CYCLE_MAX = 32'd1_000_000_000;
  localparam logic [NS_W-1:0] NS_PER_SEC = NS_W'(1_000_000_000);
  localparam logic [CSR_ADDR_W-1:0] LIST_BYTES = CSR_ADDR_W'(GCL_ENTRIES * 8);
  localparam logic [CSR_ADDR_W-1:0] ADMIN_LIST_END = REG_GCL_ADMIN_LIST + LIST_BYTES;
  localparam logic [CSR_ADDR_W-1:0] OPER_LIST_END = REG_GCL_OPER_LIST + LIST_BYTES;

  typedef enum logic [1:0] {
    LIST_IDLE,
    LIST_READ,
    LIST_OPER
  } list_state_e;

  // Admin values
  logic        [       NS_W-1:0] base_ns;
  logic        [      SEC_W-1:0] base_sec;
  logic        [           31:0] cycle_ns;
  logic        [           31:0] ext_ns;
  logic        [      LEN_W-1:0] admin_len;
  logic        [    GATES_W-1:0] admin_gates;
  logic                          cancelled;
  logic                          error;

  // List storage and its sequencing
  list_state_e                   list_state;
  logic                          init_busy;
  logic        [GCL_INDEX_W-1:0] init_index;
  logic                          held;
  logic                          go;
  logic                          in_admin_list;
  logic                          in_oper_list;
  logic                          oper_read;
  logic                          oper_word;
  logic        [GCL_INDEX_W-1:0] entry;
  logic                          interval_word;
  logic                          bus_rd_en;
  logic        [    ENTRY_W-1:0] bus_rd_data;
  logic                          wr_en;
  logic        [GCL_INDEX_W-1:0] wr_addr;
  logic        [    ENTRY_W-1:0] wr_data;
  logic        [    ENTRY_W-1:0] sched_rd_data;
  word_t                         list_value;
  word_t                         list_merged;
  logic        [    ENTRY_W-1:0] list_updated;

  // Register access
  word_t                         read_value;
  word_t                         merged;
  logic                          hit;
  logic                          register_hit;
  logic                          admin_write;
  logic                          commit_request;
  logic                          values_bad;

  assign in_admin_list = (acc_addr >= REG_GCL_ADMIN_LIST) && (acc_addr < ADMIN_LIST_END);
  assign in_oper_list  = (acc_addr >= REG_GCL_OPER_LIST) && (acc_addr < OPER_LIST_END);
  assign entry         = acc_addr[3+:GCL_INDEX_W];
  assign interval_word = acc_addr[2];

  // Decode, the operational values come from the scheduler
  always_comb begin
    register_hit = 1'b1;
    read_value   = '0;
    unique case (acc_addr)
      REG_GCL_ADMIN_BASE_NS:    read_value = CSR_DATA_W'(base_ns);
      REG_GCL_ADMIN_BASE_SEC_L: read_value = base_sec[31:0];
      REG_GCL_ADMIN_BASE_SEC_H: read_value = CSR_DATA_W'(base_sec[SEC_W-1:32]);
      REG_GCL_ADMIN_CYCLE_NS:   read_value = cycle_ns;
      REG_GCL_ADMIN_EXT_NS:     read_value = ext_ns;
      REG_GCL_ADMIN_LEN:        read_value = CSR_DATA_W'(admin_len);
      REG_GCL_ADMIN_GATES:      read_value = CSR_DATA_W'(admin_gates);
      REG_GCL_COMMIT:           read_value = '0;
      REG_GCL_STATUS: begin
        read_value[GCL_STATUS_PENDING]   = cfg.gcl_pending;
        read_value[GCL_STATUS_CANCELLED] = cancelled;
        read_value[GCL_STATUS_ERROR]     = error;
        read_value[GCL_STATUS_RUNNING]   = cfg.gcl_running;
      end
      REG_GCL_OPER_BASE_NS:     read_value = CSR_DATA_W'(cfg.gcl_oper_base.ns);
      REG_GCL_OPER_BASE_SEC_L:  read_value = cfg.gcl_oper_base.sec[31:0];
      REG_GCL_OPER_BASE_SEC_H:  read_value = CSR_DATA_W'(cfg.gcl_oper_base.sec[SEC_W-1:32]);
      REG_GCL_OPER_CYCLE_NS:    read_value = cfg.gcl_oper_cycle_ns;
      REG_GCL_OPER_LEN:         read_value = CSR_DATA_W'(cfg.gcl_oper_len);
      default:                  register_hit = in_oper_list;
    endcase
  end

  assign hit     = register_hit || in_admin_list;
  assign acc_hit = hit;
  assign merged  = merge_write(read_value, acc_wdata, acc_wstrb);

  // Hold every access until the list has been cleared after reset
  assign go      = ((acc_start && hit) || held) && !init_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else if (acc_start && hit && init_busy) begin
      held <= 1'b1;
    end else if (!init_busy) begin
      held <= 1'b0;
    end
  end

  // Check the admin values at commit
  assign values_bad = (admin_len == '0) || (admin_len > LEN_W'(GCL_ENTRIES))
                      || (cycle_ns == '0) || (cycle_ns > CYCLE_MAX)
                      || (base_sec[SEC_W-1:TIME_SEC_LIMIT_W] != '0) || (base_ns >= NS_PER_SEC);

  assign commit_request = go && acc_write && register_hit && (acc_addr == REG_GCL_COMMIT)
                          && acc_wdata[0] && acc_wstrb[0];

  assign admin_write = go && acc_write && register_hit && (acc_addr >= REG_GCL_ADMIN_BASE_NS)
                       && (acc_addr <= REG_GCL_ADMIN_GATES);

  // Update the admin registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_ns     <= '0;
      base_sec    <= '0;
      cycle_ns    <= '0;
      ext_ns      <= '0;
      admin_len   <= '0;
      admin_gates <= '0;
    end else if (admin_write) begin
      unique case (acc_addr)
        REG_GCL_ADMIN_BASE_NS:    base_ns <= merged[NS_W-1:0];
        REG_GCL_ADMIN_BASE_SEC_L: base_sec[31:0] <= merged;
        REG_GCL_ADMIN_BASE_SEC_H: base_sec[SEC_W-1:32] <= merged[SEC_W-33:0];
        REG_GCL_ADMIN_CYCLE_NS:   cycle_ns <= merged;
        REG_GCL_ADMIN_EXT_NS:     ext_ns <= merged;
        REG_GCL_ADMIN_LEN:        admin_len <= merged[LEN_W-1:0];
        REG_GCL_ADMIN_GATES:      admin_gates <= merged[GATES_W-1:0];
        default:                  ;
      endcase
    end
  end

  // Set and clear the sticky bits, an event wins over a clear in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancelled <= 1'b0;
      error     <= 1'b0;
    end else begin
      if (go && acc_write && (acc_addr == REG_GCL_STATUS)) begin
        if (acc_wdata[GCL_STATUS_CANCELLED] && acc_wstrb[0]) begin
          cancelled <= 1'b0;
        end
        if (acc_wdata[GCL_STATUS_ERROR] && acc_wstrb[0]) begin
          error <= 1'b0;
        end
      end
      if (cfg.ev_gcl_cancel) begin
        cancelled <= 1'b1;
      end
      if ((commit_request && values_bad) || cfg.ev_gcl_refused) begin
        error <= 1'b1;
      end
    end
  end

  // Pulse commit and admin write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.gcl_commit      <= 1'b0;
      cfg.gcl_admin_write <= 1'b0;
      commit_refused      <= 1'b0;
    end else begin
      cfg.gcl_commit      <= commit_request && !values_bad;
      cfg.gcl_admin_write <= admin_write || (list_state == LIST_READ && acc_write);
      commit_refused      <= (commit_request && values_bad) || cfg.ev_gcl_refused;
    end
  end

  // Clear the list after reset, one entry a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_busy  <= 1'b1;
      init_index <= '0;
    end else if (init_busy) begin
      init_index <= init_index + 1'b1;
      if (init_index == GCL_INDEX_W'(GCL_ENTRIES - 1)) begin
        init_busy <= 1'b0;
      end
    end
  end

  // Read the entry, then merge and write it back to both copies
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_state <= LIST_IDLE;
    end else begin
      unique case (list_state)
        LIST_IDLE: begin
          if (go && in_admin_list) begin
            list_state <= LIST_READ;
          end else if (oper_read) begin
            list_state <= LIST_OPER;
          end
        end
        LIST_READ: list_state <= LIST_IDLE;
        LIST_OPER: begin
          if (cfg.gcl_oper_rd_valid) begin
            list_state <= LIST_IDLE;
          end
        end
        default:   list_state <= LIST_IDLE;
      endcase
    end
  end

  // Gate the enables with reset so the RAMs see known values from the first edge
  assign bus_rd_en = rst_n && (list_state == LIST_IDLE) && go && in_admin_list;
  assign list_value = interval_word ? bus_rd_data[INTERVAL_W-1:0] : CSR_DATA_W'(bus_rd_data[ENTRY_W-1:INTERVAL_W]);
  assign list_merged = merge_write(list_value, acc_wdata, acc_wstrb);
  assign list_updated = interval_word ? {bus_rd_data[ENTRY_W-1:INTERVAL_W], list_merged}
                                      : {list_merged[GATES_W-1:0], bus_rd_data[INTERVAL_W-1:0]};

  always_comb begin
    if (!rst_n) begin
      wr_en   = 1'b0;
      wr_addr = init_index;
      wr_data = '0;
    end else if (init_busy) begin
      wr_en   = 1'b1;
      wr_addr = init_index;
      wr_data = '0;
    end else begin
      wr_en   = (list_state == LIST_READ) && acc_write;
      wr_addr = entry;
      wr_data = list_updated;
    end
  end

  // Software copy, read over the register port
  ul_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(GCL_ENTRIES)
  ) u_list_bus (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (bus_rd_en),
      .rd_addr(entry),
      .rd_data(bus_rd_data)
  );

  // Scheduler copy, read every cycle
  ul_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(GCL_ENTRIES)
  ) u_list_sched (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (1'b1),
      .rd_addr(cfg.gcl_rd_index),
      .rd_data(sched_rd_data)
  );

  assign cfg.gcl_rd_gates    = sched_rd_data[ENTRY_W-1:INTERVAL_W];
  assign cfg.gcl_rd_interval = sched_rd_data[INTERVAL_W-1:0];

  // Read an operational entry through the scheduler, which answers when its list is free
  assign oper_read = go && in_oper_list && !acc_write && (list_state == LIST_IDLE);
  assign oper_word = acc_addr[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.gcl_oper_rd_req   <= 1'b0;
      cfg.gcl_oper_rd_index <= '0;
    end else begin
      cfg.gcl_oper_rd_req <= oper_read;
      if (oper_read) begin
        cfg.gcl_oper_rd_index <= entry;
      end
    end
  end

  // Answer the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_done  <= 1'b0;
      acc_rdata <= '0;
      acc_error <= 1'b0;
    end else begin
      acc_done  <= (go && !in_admin_list && !oper_read) || (list_state == LIST_READ)
                   || ((list_state == LIST_OPER) && cfg.gcl_oper_rd_valid);
      acc_rdata <= '0;
      if (go && !in_admin_list && !oper_read && !acc_write) begin
        acc_rdata <= read_value;
      end else if (list_state == LIST_READ && !acc_write) begin
        acc_rdata <= list_value;
      end else if (list_state == LIST_OPER) begin
        acc_rdata <= oper_word ? cfg.gcl_oper_rd_interval : CSR_DATA_W'(cfg.gcl_oper_rd_gates);
      end
      acc_error <= commit_request && values_bad;
    end
  end

  assign cfg.gcl_admin_base     = '{sec: base_sec, ns: base_ns, frac: '0};
  assign cfg.gcl_admin_cycle_ns = cycle_ns;
  assign cfg.gcl_admin_ext_ns   = ext_ns;
  assign cfg.gcl_admin_len      = admin_len;
  assign cfg.gcl_admin_gates    = admin_gates;

endmodule
